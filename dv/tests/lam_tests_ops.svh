// OPERATIONS BEYOND READ, WRITE AND FETCH_ADD

class lam_ops_test extends lam_test;
  // FP operands that meet the special cases: signed zeros, infinities, NaNs,
  // subnormals, the largest finite value and values whose sum ties.
  function logic [63:0] fp_operand(lam_etype_e etype);
    logic [63:0] f64[] = '{64'h0, 64'h8000_0000_0000_0000, 64'h3FF0_0000_0000_0000, 64'hBFF0_0000_0000_0000,
                          64'h7FF0_0000_0000_0000, 64'hFFF0_0000_0000_0000, 64'h7FF8_0000_0000_0001,
                          64'h7FF0_0000_0000_0001, 64'h0000_0000_0000_0001, 64'h7FEF_FFFF_FFFF_FFFF,
                          64'h3CA0_0000_0000_0000, 64'h000F_FFFF_FFFF_FFFF};
    logic [31:0] f32[] = '{32'h0, 32'h8000_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h7F80_0000, 32'hFF80_0000,
                          32'h7FC0_0001, 32'h7F80_0001, 32'h0000_0001, 32'h7F7F_FFFF, 32'h3380_0000,
                          32'h007F_FFFF};
    logic [15:0] f16[] = '{16'h0, 16'h8000, 16'h3C00, 16'hBC00, 16'h7C00, 16'hFC00, 16'h7E01, 16'h7C01,
                          16'h0001, 16'h7BFF, 16'h1400, 16'h03FF};
    logic [15:0] bf16[] = '{16'h0, 16'h8000, 16'h3F80, 16'hBF80, 16'h7F80, 16'hFF80, 16'h7FC1, 16'h7F81,
                           16'h0001, 16'h7F7F, 16'h3B80, 16'h007F};
    bit special = $urandom_range(2) == 0;
    case (etype)
      ET_F64: return special ? f64[$urandom_range(f64.size() - 1)] : {$urandom_range(2), 11'($urandom_range(1030, 1016)), 20'($urandom), $urandom};
      ET_F32: return special ? 64'(f32[$urandom_range(f32.size() - 1)]) : 64'({1'($urandom), 8'($urandom_range(135, 120)), 23'($urandom)});
      ET_F16: return special ? 64'(f16[$urandom_range(f16.size() - 1)]) : 64'({1'($urandom), 5'($urandom_range(18, 12)), 10'($urandom)});
      ET_BF16: return special ? 64'(bf16[$urandom_range(bf16.size() - 1)]) : 64'({1'($urandom), 8'($urandom_range(135, 120)), 7'($urandom)});
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function lam_host_req_t posted_req(lam_op_e op, lam_etype_e etype, line_t line, bit fp_values = 1'b1);
    int unsigned size = 1 << etype_log2_bytes(etype);
    logic [DATA_W-1:0] data;
    logic [MASK_W-1:0] mask = '0;
    for (int offset = 0; offset < LINE_BYTES; offset += size) begin
      logic [63:0] value = fp_values ? fp_operand(etype) : {$urandom, $urandom};
      bit applied = $urandom_range(3) != 0;
      for (int b = 0; b < size; b++) begin
        data[8*(offset+b)+:8] = value[8*b+:8];
        mask[offset+b] = applied;
      end
    end
    return request(op, etype, addr_of(line), mask, data);
  endfunction
endclass

// Fetching atomics of every legal type, with FP special values, and CAS
// with compare values that match and that do not.
class fetching_ops_test extends lam_ops_test;
  virtual task run();
    lam_op_e ops[] = '{OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS};
    lam_etype_e types[] = '{ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64, ET_B128};
    start();
    foreach (ops[o]) begin
      foreach (types[t]) begin
        line_t line = make_line((o + t) % 2, (o * 7 + t) % 32, 4000 + o);
        logic [DATA_W-1:0] known = random_data();
        int unsigned size = 1 << etype_log2_bytes(types[t]);
        if (types[t] == ET_F32 || types[t] == ET_F64) begin
          for (int offset = 0; offset < LINE_BYTES; offset += size) begin
            logic [63:0] value = fp_operand(types[t]);
            for (int b = 0; b < size; b++) known[8*(offset+b)+:8] = value[8*b+:8];
          end
        end
        send(0, write_req(line, known));
        wait_quiet();
        for (int i = 0; i < 16; i++) begin
          int unsigned element = $urandom_range(LINE_BYTES / size - 1);
          logic [127:0] operand = {fp_operand(types[t]), fp_operand(types[t])};
          if (ops[o] == OP_CAS && i < 2) operand = known[8*element*size+:128];
          send(i % NUM_HOSTS, atomic_req(ops[o], types[t], line, element, operand, {$urandom, $urandom, $urandom, $urandom}),
               $urandom_range(3));
        end
        send(1, read_req(line));
        wait_quiet();
      end
    end
  endtask
endclass

// Posted reductions of every type: integer SIMD ops, FP64 adds, and FP32,
// BF16 and F16 adds that accumulate wide and fold on the next other access
// or eviction. Partly masked elements are refused, and an empty mask is a
// no-op.
class posted_ops_test extends lam_ops_test;
  virtual task run();
    lam_op_e int_ops[] = '{OP_ADD_P, OP_MIN_P, OP_MAX_P};
    lam_etype_e fp_types[] = '{ET_F64, ET_F32, ET_BF16, ET_F16};
    line_t lines[$];
    start();

    foreach (int_ops[o]) begin
      for (int t = 0; t <= int'(ET_U64); t++) begin
        line_t line = make_line(t % 2, t, 4100 + o);
        for (int i = 0; i < 16; i++) send(i % NUM_HOSTS, posted_req(int_ops[o], lam_etype_e'(t), line, 1'b0), $urandom_range(2));
        send(0, read_req(line));
        wait_quiet();
      end
    end

    foreach (fp_types[t]) begin
      line_t line = make_line(t % 2, 8 + t, 4200);
      for (int i = 0; i < 40; i++) send(i % NUM_HOSTS, posted_req(OP_FADD_P, fp_types[t], line), $urandom_range(1));
      send(2, read_req(line));
      for (int i = 0; i < 10; i++) send(i % NUM_HOSTS, posted_req(OP_FADD_P, fp_types[t], line));
      send(3, fetch_add_req(line, 1, 1));
      for (int i = 0; i < 10; i++) send(i % NUM_HOSTS, posted_req(OP_FADD_P, fp_types[(t + 1) % 4], line));
      send(4, request(OP_FADD_P, fp_types[t], addr_of(line), '0, random_data()));
      send(5, request(OP_FADD_P, fp_types[t], addr_of(line), 64'h1, random_data()));
      wait_quiet();
    end

    // untouched elements of an accumulating line keep their bits through the fold
    begin
      line_t line = make_line(0, 12, 4300);
      logic [DATA_W-1:0] mixed = random_data();
      mixed[8*32+:32] = 32'hFFFF_FFFF;
      mixed[8*36+:32] = 32'h7F80_0001;
      send(0, write_req(line, mixed));
      send(1, request(OP_FADD_P, ET_F32, addr_of(line), 64'h0000_0000_FFFF_FFFF, random_data()));
      send(2, read_req(line));
      wait_quiet();
    end

    // accumulating lines evicted by other lines of their set
    set_lines(lines, 1, 14, 2 * CACHE_WAYS, 4400);
    foreach (lines[i]) send(i % NUM_HOSTS, posted_req(OP_FADD_P, i % 2 ? ET_F32 : ET_BF16, lines[i]));
    foreach (lines[i]) send((i + 1) % NUM_HOSTS, posted_req(OP_FADD_P, i % 2 ? ET_F32 : ET_BF16, lines[i]));
    wait_quiet();
  endtask
endclass

// Producer and consumer classes with FP and fold slots, one cycle to five
// apart on one line.
class issue_distance_fp_test extends lam_ops_test;
  virtual task run();
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: no fold is made, so only the FP add slots are spaced");
    for (int producer = 0; producer < 4; producer++) begin
      for (int consumer = 0; consumer < 5; consumer++) begin
        for (int distance = 1; distance <= 5; distance++) begin
          line_t line = make_line(distance % 2, 15, 4500 + 32 * producer + consumer);
          lam_host_req_t first = '0;
          lam_host_req_t second = '0;
          send(0, posted_req(OP_FADD_P, ET_F32, line));
          wait_quiet();
          case (producer)
            0: first = atomic_req(OP_FETCH_FADD, ET_F64, line, 1, fp_operand(ET_F64));
            1: first = posted_req(OP_FADD_P, ET_F32, line);
            2: first = posted_req(OP_FADD_P, ET_F64, line);
            default: first = atomic_req(OP_SWAP, ET_U64, line, 2, {$urandom, $urandom});
          endcase
          case (consumer)
            0: second = read_req(line);
            1: second = fetch_add_req(line, 1, 1);
            2: second = write_req(line, random_data(), random_mask());
            3: second = atomic_req(OP_FETCH_FADD, ET_F32, line, 3, fp_operand(ET_F32));
            default: second = posted_req(OP_FADD_P, ET_F32, line);
          endcase
          send(1, first);
          send(2, second, distance);
          wait_quiet();
        end
      end
    end
  endtask
endclass

// FLUSH barriers: ranges over accumulating, dirty and clean lines, a zero
// length, a range off the pool, and FLUSH racing eviction and folds.
class flush_test extends lam_ops_test;
  function lam_host_req_t flush_req(logic [ADDR_W-1:0] base, logic [63:0] length);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, base, '0, random_data());
    req.data[63:0] = length;
    return req;
  endfunction

  virtual task run();
    line_t lines[$];
    start();
    for (int i = 0; i < 32; i++) lines.push_back(make_line(i % 2, i % 8, 4600));
    foreach (lines[i]) send(3, posted_req(OP_FADD_P, ET_F32, lines[i]));
    send(3, flush_req(addr_of(lines[0]), 64'(LINE_BYTES * 64)));
    wait_quiet();
    foreach (lines[i]) send(i % NUM_HOSTS, i % 3 ? posted_req(OP_FADD_P, ET_BF16, lines[i]) : fetch_add_req(lines[i], 0, 1));
    foreach (env.hosts[h]) send(h, flush_req(addr_of(lines[h]), 64'(LINE_BYTES * (h + 1))));
    send(0, flush_req(addr_of(lines[0]), 0));
    send(1, flush_req(ADDR_W'(1) << 45, 64));
    send(2, flush_req(ADDR_W'(1) << (POOL_ADDR_W - 1), 64'hFFFF_FFFF_FFFF));
    wait_quiet();
    set_lines(lines, 0, 3, 2 * CACHE_WAYS, 4700);
    foreach (lines[i]) send(i % NUM_HOSTS, posted_req(OP_FADD_P, ET_F32, lines[i]));
    send(4, flush_req(addr_of(lines[0]), 64'h1_0000_0000));
    send(5, read_req(lines[1]));
    wait_quiet();
  endtask
endclass
