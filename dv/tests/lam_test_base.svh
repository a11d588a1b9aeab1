class lam_test;
  localparam int unsigned PortQueueDepth = 8;  // requests of a host per slice between ingress and grant

  lam_env env;
  int unsigned cache_lines = 256;
  bit back_invalidation = 1'b1;  // build option LAM_BI
  bit read_back = 1'b1;
  bit early_memory;  // memory answers in 1 to 30 cycles
  bit failed;

  virtual task run();
  endtask

  virtual function void report();
  endfunction

  // A test of back-invalidation runs run_without_option() instead of run()
  // on a build without LAM_BI.
  virtual function bit needs_back_invalidation();
    return 1'b0;
  endfunction

  virtual task run_without_option();
    start();
    check_bi_ops_refused();
  endtask

  // Without LAM_BI, READ_S and EVICT are request errors.
  task automatic check_bi_ops_refused();
    line_t line = make_line(0, 6, 5500);
    send(0, request(OP_READ_S, ET_U64, addr_of(line)));
    send(1, request(OP_EVICT, ET_U64, addr_of(line)));
    wait_quiet();
    check(env.sb.status_records[0][ST_REQUEST_ERR] == 2, "READ_S and EVICT not refused without back-invalidation");
  endtask

  // ADDRESSES
  // PA[40:28] extent, PA[27:12] index, PA[11:7] cache set, PA[6] slice
  function line_t make_line(int unsigned slice, int unsigned set, int unsigned index, int unsigned extent = 0);
    line_t line;
    line = {13'(extent), 16'(index), 5'(set), 1'(slice)};
    return line;
  endfunction

  function logic [ADDR_W-1:0] addr_of(line_t line, int unsigned offset = 0);
    return ADDR_W'({line, 6'(offset)});
  endfunction

  function void set_lines(ref line_t lines[$], input int unsigned slice, int unsigned set, int unsigned count,
                          int unsigned first_index = 0, int unsigned extent = 0);
    for (int i = 0; i < count; i++) lines.push_back(make_line(slice, set, first_index + i, extent));
  endfunction

  function logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function logic [MASK_W-1:0] random_mask();
    logic [MASK_W-1:0] mask;
    case ($urandom_range(3))
      0: mask = '1;
      1: mask = {$urandom, $urandom};
      2: mask = MASK_W'(8'hFF) << (8 * $urandom_range(7));
      default: mask = MASK_W'(1) << $urandom_range(MASK_W - 1);
    endcase
    return mask;
  endfunction

  // REQUESTS
  function lam_host_req_t request(lam_op_e op, lam_etype_e etype, logic [ADDR_W-1:0] addr,
                                  logic [MASK_W-1:0] mask = '1, logic [DATA_W-1:0] data = '0, bit poison = 1'b0);
    lam_host_req_t req = '0;
    req.op = op;
    req.etype = etype;
    req.addr = addr;
    req.tag = '0;
    req.poison = poison;
    req.mask = mask;
    req.data = data;
    return req;
  endfunction

  function lam_host_req_t read_req(line_t line);
    return request(OP_READ, ET_U64, addr_of(line));
  endfunction

  function lam_host_req_t write_req(line_t line, logic [DATA_W-1:0] data, logic [MASK_W-1:0] mask = '1,
                                    bit poison = 1'b0);
    return request(OP_WRITE, ET_U64, addr_of(line), mask, data, poison);
  endfunction

  // A fetching atomic names one element, and its operand sits at that
  // element's bytes of the data.
  function lam_host_req_t atomic_req(lam_op_e op, lam_etype_e etype, line_t line, int unsigned element,
                                     logic [127:0] operand, logic [127:0] swap_value = '0);
    int unsigned size = 1 << etype_log2_bytes(etype);
    int unsigned offset = (element * size) % LINE_BYTES;
    logic [DATA_W-1:0] data = random_data();
    for (int i = 0; i < size; i++) begin
      data[8*(offset+i)+:8] = operand[8*i+:8];
      if (op == OP_CAS) data[8*((offset^32)+i)+:8] = swap_value[8*i+:8];
    end
    return request(op, etype, addr_of(line, offset), random_mask(), data);
  endfunction

  // Requests the engine must refuse, one of each error class.
  function lam_host_req_t error_req(line_t line);
    lam_host_req_t req = '0;
    case ($urandom_range(5))
      0: begin
        req = read_req(line);
        req.addr[ADDR_W-1:POOL_ADDR_W] = ($urandom_range(2046) + 1);
      end
      1: req = fetch_add_req(line, 0, 1, ET_F32);
      2: begin
        req = fetch_add_req(line, 0, 1, ET_S64);
        req.addr[2:0] = $urandom_range(7, 1);
      end
      3: begin
        req = fetch_add_req(line, 1, 1, ET_U32);
        req.poison = 1'b1;
      end
      // READ_S and EVICT are legal with back-invalidation
      4: req = request(lam_op_e'(lam_cfg_pkg::LAM_BI ? 15 : $urandom_range(15, 13)), ET_U64, addr_of(line));
      default: req = request(OP_ADD_P, ET_S32, addr_of(line), 64'h0000_0000_0000_0007, random_data());
    endcase
    return req;
  endfunction

  function lam_host_req_t fetch_add_req(line_t line, int unsigned element = 0, logic [63:0] operand = 1,
                                        lam_etype_e etype = ET_S64);
    return atomic_req(OP_FETCH_ADD, etype, line, element, 128'(operand));
  endfunction

  // STIMULUS
  function void send(int unsigned host, lam_host_req_t req, int unsigned gap = 0);
    env.hosts[host].push(req, gap);
  endfunction

  function void send_tagged(int unsigned host, lam_host_req_t req, logic [TAG_W-1:0] tag, int unsigned gap = 0);
    req.tag = tag;
    env.hosts[host].push(req, gap, 1'b0);
  endfunction

  task automatic open_extents(int unsigned first = 0, int unsigned count = 1,
                              logic [NUM_HOSTS-1:0] host_mask = '1, bit atomics_en = 1'b1);
    for (int unsigned e = first; e < first + count; e++) env.set_extent(e, host_mask, atomics_en);
  endtask

  // Opens the extent of each line to every host, with atomics.
  task automatic open_extents_of(line_t lines[$]);
    bit opened[int unsigned];
    foreach (lines[i]) begin
      int unsigned extent = extent_of_line(lines[i]);
      if (opened.exists(extent)) continue;
      opened[extent] = 1'b1;
      env.set_extent(extent, '1, 1'b1);
    end
  endtask

  task automatic start(int unsigned extents = 1);
    env.wait_ready();
    open_extents(0, extents);
  endtask

  task automatic wait_quiet();
    env.wait_quiet();
  endtask

  task automatic wait_cycles(int unsigned count);
    env.wait_cycles(count);
  endtask

  function void backpressure(int unsigned rsp_ready_permille, int unsigned axi_ready_permille);
    foreach (env.hosts[h]) env.hosts[h].rsp_ready_permille = rsp_ready_permille;
    env.mem.arready_permille = axi_ready_permille;
    env.mem.awready_permille = axi_ready_permille;
    env.mem.wready_permille = axi_ready_permille;
  endfunction

  // RANDOM TRAFFIC
  int unsigned weight_read = 30;
  int unsigned weight_write = 30;
  int unsigned weight_fetch_add = 40;
  int unsigned weight_other = 0;
  int unsigned weight_error = 0;
  int unsigned gap_max = 3;

  function lam_host_req_t random_req(line_t line);
    int unsigned pick = $urandom_range(weight_read + weight_write + weight_fetch_add + weight_other + weight_error - 1);
    if (pick < weight_error) return error_req(line);
    pick -= weight_error;
    if (pick < weight_read) return read_req(line);
    pick -= weight_read;
    if (pick < weight_write) return write_req(line, random_data(), random_mask(), $urandom_range(31) == 0);
    pick -= weight_write;
    if (pick < weight_fetch_add) begin
      lam_etype_e etype;
      case ($urandom_range(3))
        0: etype = ET_S64;
        1: etype = ET_U64;
        2: etype = ET_S32;
        default: etype = ET_U32;
      endcase
      return fetch_add_req(line, $urandom_range(15), {$urandom, $urandom}, etype);
    end
    return random_other(line);
  endfunction

  function lam_host_req_t random_other(line_t line);
    lam_op_e ops[] = '{OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS, OP_ADD_P, OP_MIN_P, OP_MAX_P,
                       OP_FADD_P};
    lam_op_e op = ops[$urandom_range(ops.size() - 1)];
    lam_etype_e etype = lam_etype_e'($urandom_range(12));
    if (is_posted(op)) return request(op, etype, addr_of(line), random_mask(), random_data());
    return atomic_req(op, etype, line, $urandom_range(63), {$urandom, $urandom, $urandom, $urandom},
                      {$urandom, $urandom, $urandom, $urandom});
  endfunction

  function void random_traffic(line_t lines[$], int unsigned per_host, logic [NUM_HOSTS-1:0] hosts = '1);
    foreach (env.hosts[h]) begin
      if (!hosts[h]) continue;
      for (int i = 0; i < per_host; i++) begin
        send(h, random_req(lines[$urandom_range(lines.size() - 1)]), $urandom_range(gap_max));
      end
    end
  endfunction

  // REGISTERS
  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    env.apb.read(addr, data);
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    env.apb.write(addr, data);
  endtask

  function logic [APB_ADDR_W-1:0] counter_addr(int unsigned slice, int unsigned index);
    return REG_COUNTERS + APB_ADDR_W'(slice * 'h80 + 4 * index);
  endfunction

  task automatic read_counter(int unsigned slice, int unsigned index, output logic [APB_DATA_W-1:0] data);
    env.apb.read(counter_addr(slice, index), data);
  endtask

  function void check(bit condition, string message);
    if (!condition) begin
      failed = 1'b1;
      $error("%s", message);
    end
  endfunction

endclass
