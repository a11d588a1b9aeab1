// LINE STATES, FP RESULT CLASSES AND RACES

class lam_coverage_test extends lam_ops_test;
  function lam_host_req_t flush_line(line_t line);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(line), '0, random_data());
    req.data[63:0] = LINE_BYTES;
    return req;
  endfunction

  // Every element of the line set to one value
  function lam_host_req_t uniform_req(lam_op_e op, lam_etype_e etype, line_t line, logic [63:0] value);
    int unsigned size = 1 << etype_log2_bytes(etype);
    logic [DATA_W-1:0] data;
    for (int offset = 0; offset < LINE_BYTES; offset += size) begin
      for (int b = 0; b < size; b++) data[8*(offset+b)+:8] = value[8*b+:8];
    end
    return request(op, etype, addr_of(line), '1, data);
  endfunction

  // Request classes: 0 READ, 1 WRITE, 2 fetching, 3 posted
  function lam_host_req_t class_req(int unsigned request_class, line_t line);
    case (request_class)
      0: return read_req(line);
      1: return write_req(line, random_data(), random_mask());
      2: return fetch_add_req(line, $urandom_range(7), {$urandom, $urandom});
      default: return posted_req(OP_ADD_P, ET_S32, line, 1'b0);
    endcase
  endfunction
endclass

// Each request class meets a line that is clean (written back by a FLUSH),
// dirty, or accumulating, and a line that is not cached.
class line_states_test extends lam_coverage_test;
  virtual task run();
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: the FADD_P.F32 leaves its line dirty, so no line is accumulating");
    for (int c = 0; c < 4; c++) begin
      for (int state = 0; state < 4; state++) begin
        line_t line = make_line((c + state) % 2, 4 * c + state, 6000);
        case (state)
          0: begin
            send(c, fetch_add_req(line, 0, 1));
            wait_quiet();
            send(c, flush_line(line));
          end
          1: send(c, fetch_add_req(line, 1, 5));
          2: send(c, posted_req(OP_FADD_P, ET_F32, line));
          default: ;
        endcase
        wait_quiet();
        send((c + 4) % NUM_HOSTS, class_req(c, line));
        wait_quiet();
      end
    end
  endtask
endclass

// FP adds of zeros, subnormals, normals, infinities and NaNs onto the lines'
// initial contents, as fetching adds, posted adds rounded in F64, posted adds
// into the wide accumulator, and the folds that a READ starts afterwards.
// Since the contents are mostly normal values, zero and subnormal results come
// from the directed test below.
class fp_result_classes_test extends lam_coverage_test;
  virtual task run();
    logic [63:0] f64[] = '{64'h0, 64'h8000_0000_0000_0000, 64'h0000_0000_0000_0001, 64'h3FF0_0000_0000_0000,
                          64'h7FF0_0000_0000_0000, 64'h7FF8_0000_0000_0000, 64'h7FF0_0000_0000_0001};
    logic [63:0] f32[] = '{64'h0, 64'h8000_0000, 64'h0000_0001, 64'h3F80_0000, 64'h7F80_0000, 64'h7FC0_0000,
                          64'h7F80_0001};
    logic [63:0] bf16[] = '{64'h0, 64'h8000, 64'h0001, 64'h3F80, 64'h7F80, 64'h7FC0, 64'h7F81};
    logic [63:0] f16[] = '{64'h0, 64'h8000, 64'h0001, 64'h3C00, 64'h7C00, 64'h7E00, 64'h7C01};
    int unsigned index = 6100;
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: posted F32, BF16 and F16 adds round in their format and no fold is made");
    if (!env.sb.half) $display("LAM_HALF is off: the BF16 and F16 adds are refused, and their READs see memory");

    foreach (f64[v]) begin
      line_t line = make_line(v % 2, v, index++);
      send(0, atomic_req(OP_FETCH_FADD, ET_F64, line, 0, 128'(f64[v])));
      line = make_line(v % 2, v, index++);
      send(1, atomic_req(OP_FETCH_FADD, ET_F32, line, 0, 128'(f32[v])));
      line = make_line(v % 2, v, index++);
      send(2, uniform_req(OP_FADD_P, ET_F64, line, f64[v]));
      send(2, read_req(line));
    end
    wait_quiet();

    foreach (f32[v]) begin
      line_t line = make_line(v % 2, 8 + v, index++);
      send(3, uniform_req(OP_FADD_P, ET_F32, line, f32[v]));
      send(3, uniform_req(OP_FADD_P, ET_F32, line, f32[v]));
      send(3, read_req(line));
      line = make_line(v % 2, 8 + v, index++);
      send(4, uniform_req(OP_FADD_P, ET_BF16, line, bf16[v]));
      send(4, read_req(line));
      line = make_line(v % 2, 8 + v, index++);
      send(5, uniform_req(OP_FADD_P, ET_F16, line, f16[v]));
      send(5, read_req(line));
    end
    wait_quiet();
  endtask
endclass

// FP adds onto lines written just before, so that every result class is
// known: a sum with zero gives the operand's own class, and the sums of
// opposite values cancel to a zero or a subnormal.
class fp_results_directed_test extends lam_coverage_test;
  int unsigned index = 6500;

  function void add_to_written(int unsigned host, logic [DATA_W-1:0] contents, lam_op_e op, lam_etype_e etype,
                               logic [63:0] value, bit read_after = 1'b0);
    line_t line = make_line(index % 2, index % 32, index);
    index++;
    send(host, write_req(line, contents));
    if (op == OP_FETCH_FADD) send(host, atomic_req(op, etype, line, 0, 128'(value)));
    else send(host, uniform_req(op, etype, line, value));
    if (read_after) send(host, read_req(line));
  endfunction

  virtual task run();
    logic [63:0] f64[] = '{64'h0, 64'h0000_0000_0000_0001, 64'h3FF0_0000_0000_0000, 64'h7FF0_0000_0000_0000,
                          64'h7FF8_0000_0000_0000};
    logic [63:0] f32[] = '{64'h0, 64'h0000_0001, 64'h3F80_0000, 64'h7F80_0000, 64'h7FC0_0000};
    logic [63:0] bf16[] = '{64'h0, 64'h0001, 64'h3F80, 64'h7F80, 64'h7FC0};
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: posted F32 and BF16 adds round in their format and no fold is made");
    if (!env.sb.half) $display("LAM_HALF is off: the BF16 adds are refused");

    // ADDS TO ZERO
    foreach (f64[v]) begin
      add_to_written(0, '0, OP_FETCH_FADD, ET_F64, f64[v]);
      add_to_written(1, '0, OP_FETCH_FADD, ET_F32, f32[v]);
      add_to_written(2, '0, OP_FADD_P, ET_F64, f64[v]);
      add_to_written(3, '0, OP_FADD_P, ET_F32, f32[v], 1'b1);
      add_to_written(4, '0, OP_FADD_P, ET_BF16, bf16[v], 1'b1);
    end
    wait_quiet();

    // CANCELLATION
    // 1.5 * 2^emin less 2^emin leaves a subnormal, and 1 - 1 a zero.
    add_to_written(0, uniform_req(OP_WRITE, ET_F64, '0, 64'h0018_0000_0000_0000).data, OP_FETCH_FADD, ET_F64,
                   64'h8010_0000_0000_0000);
    add_to_written(1, uniform_req(OP_WRITE, ET_F32, '0, 64'h00C0_0000).data, OP_FETCH_FADD, ET_F32, 64'h8080_0000);
    add_to_written(2, uniform_req(OP_WRITE, ET_F64, '0, 64'h0018_0000_0000_0000).data, OP_FADD_P, ET_F64,
                   64'h8010_0000_0000_0000);
    add_to_written(5, uniform_req(OP_WRITE, ET_F64, '0, 64'h3FF0_0000_0000_0000).data, OP_FETCH_FADD, ET_F64,
                   64'hBFF0_0000_0000_0000);
    add_to_written(6, uniform_req(OP_WRITE, ET_F64, '0, 64'h3FF0_0000_0000_0000).data, OP_FADD_P, ET_F64,
                   64'hBFF0_0000_0000_0000);
    wait_quiet();
  endtask
endclass

// A fill answered with SLVERR, then with DECERR, while eight or more
// requests wait behind the owner on the line.
class fill_error_many_waiters_test extends lam_error_test;
  virtual task run();
    start();
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = make_line(variant % 2, 9, 6200 + variant);
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      env.mem.read_err_lines[line] = 1;
      foreach (env.hosts[h]) send(h, fetch_add_req(line, h, h + 1));
      foreach (env.hosts[h]) send(h, (h % 2) ? read_req(line) : fetch_add_req(line, h + 8, 2));
      wait_quiet();
      send(0, read_req(line));
      wait_quiet();
    end
  endtask
endclass

// CAS on a line that holds posted FP sums, so that it is taken in before the
// fold it starts, or while another access's fold is in flight.
class cas_during_fold_test extends lam_coverage_test;
  virtual task run();
    lam_etype_e formats[] = '{ET_F32, ET_BF16, ET_F16};
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: no line accumulates, so each CAS meets rounded sums");
    if (!env.sb.half) $display("LAM_HALF is off: the BF16 and F16 adds of two rounds in three are refused");
    for (int round = 0; round < 24; round++) begin
      line_t line = make_line(round % 2, (round * 5) % 32, 6300 + round);
      for (int h = 0; h < 3; h++) send(h, posted_req(OP_FADD_P, formats[round % 3], line));
      if (round % 2) send(3, read_req(line));
      send(4, atomic_req(OP_CAS, (round % 4 < 2) ? ET_U64 : ET_U32, line, round % 8,
                         {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom}),
           round % 5);
      wait_quiet();
    end
  endtask
endclass

// Posted reductions to resident lines while misses in the same cache set
// choose those lines as victims.
class reduction_to_victim_test extends lam_coverage_test;
  virtual task run();
    start();
    if (!env.sb.combine) $display("LAM_COMBINE is off: the FADD_P.F32 victims are dirty, not accumulating");
    for (int round = 0; round < 8; round++) begin
      int unsigned set = 12 + round;
      int unsigned slice = round % 2;
      line_t resident[$];
      line_t incoming[$];
      set_lines(resident, slice, set, CACHE_WAYS, 6400 + 64 * round);
      set_lines(incoming, slice, set, 4 * CACHE_WAYS, 6420 + 64 * round);
      foreach (resident[i]) send(i % NUM_HOSTS, fetch_add_req(resident[i], 0, 1));
      wait_quiet();

      // slow write responses keep the victims Evicting while the reductions arrive
      env.mem.latency_min = 200;
      env.mem.latency_max = 260;
      foreach (incoming[i]) begin
        line_t target = resident[$urandom_range(CACHE_WAYS - 1)];
        send(i % 4, fetch_add_req(incoming[i], 1, 1));
        send(4 + i % 4, (i % 2) ? posted_req(OP_FADD_P, ET_F32, target) : posted_req(OP_ADD_P, ET_S32, target, 1'b0));
      end
      wait_quiet();
      env.mem.latency_min = 27;
      env.mem.latency_max = 50;
    end
  endtask
endclass
