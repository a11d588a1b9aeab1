// TWO-LINE OPERATIONS

typedef struct {
  lam_host_req_t half[NUM_SLICES];  // half[0] has PA[6] = 0 and is sent first
} lam_pair_req_t;

class lam_pair_probe;
  int unsigned host;
  lam_probe half[NUM_SLICES];

  function bit done();
    return half[0].responded && half[1].responded;
  endfunction
endclass

// Ways for the message after a first half to spoil the pair
typedef enum {
  PAIR_TAG,                // another tag
  PAIR_OP,                 // another opcode
  PAIR_ETYPE,              // another element type
  PAIR_ADDR,               // another PA[51:7]
  PAIR_NOT_PAIR,           // pair clear
  PAIR_LOW,                // PA[6] = 0
  PAIR_NO_FORM,            // both halves of an element type with no two-line form
  PAIR_MISALIGNED_FIRST,
  PAIR_MISALIGNED_SECOND,
  PAIR_POISON_FIRST,
  PAIR_POISON_SECOND
} lam_pair_fault_e;

class lam_pair_test extends lam_spec_test;
  bit pair_build = lam_cfg_pkg::LAM_PAIR;

  task automatic begin_pair();
    logic [APB_DATA_W-1:0] build;
    begin_spec();
    read_reg(REG_BUILD, build);
    check(build[5] == pair_build && build[3] == env.sb.cas128,
          $sformatf("BUILD reads 0x%08h, the build has LAM_PAIR %b and LAM_CAS128 %b", build, pair_build,
                    env.sb.cas128));
  endtask

  // BUILDING PAIRS
  function line_t half_line(line_t line, int unsigned half);
    line[0] = 1'(half);
    return line;
  endfunction

  // Both halves of op on the block of line. A fetching half's operand sits
  // at its element like a single request's, and the CAS swap value 32 bytes
  // away. READ and WRITE halves get random data and masks.
  function lam_pair_req_t pair_req(lam_op_e op, lam_etype_e etype, line_t line, int unsigned element0 = 0,
                                   int unsigned element1 = 0, logic [127:0] operand0 = 1, logic [127:0] operand1 = 1,
                                   logic [127:0] swap0 = '0, logic [127:0] swap1 = '0);
    lam_pair_req_t pair;
    int unsigned element[NUM_SLICES] = '{element0, element1};
    logic [127:0] operand[NUM_SLICES] = '{operand0, operand1};
    logic [127:0] swap[NUM_SLICES] = '{swap0, swap1};
    for (int h = 0; h < NUM_SLICES; h++) begin
      line_t own = half_line(line, h);
      if (is_fetching(op)) pair.half[h] = atomic_req(op, etype, own, element[h], operand[h], swap[h]);
      else if (op == OP_WRITE) pair.half[h] = request(op, etype, addr_of(own), random_mask(), random_data());
      else pair.half[h] = request(op, etype, addr_of(own), random_mask(), random_data());
      pair.half[h].pair = 1'b1;
    end
    return pair;
  endfunction

  function lam_pair_req_t pair_read(line_t line);
    return pair_req(OP_READ, ET_U64, line);
  endfunction

  function lam_pair_req_t pair_write(line_t line, logic [DATA_W-1:0] data0, logic [DATA_W-1:0] data1,
                                     logic [MASK_W-1:0] mask0 = '1, logic [MASK_W-1:0] mask1 = '1,
                                     bit poison0 = 1'b0, bit poison1 = 1'b0);
    lam_pair_req_t pair = pair_req(OP_WRITE, ET_U64, line);
    pair.half[0].data = data0;
    pair.half[1].data = data1;
    pair.half[0].mask = mask0;
    pair.half[1].mask = mask1;
    pair.half[0].poison = poison0;
    pair.half[1].poison = poison1;
    return pair;
  endfunction

  function lam_pair_req_t pair_cas(lam_etype_e etype, line_t line, int unsigned element0, int unsigned element1,
                                   logic [127:0] compare0, logic [127:0] compare1, logic [127:0] swap0,
                                   logic [127:0] swap1);
    return pair_req(OP_CAS, etype, line, element0, element1, compare0, compare1, swap0, swap1);
  endfunction

  // The pair with one port check broken. PAIR_TAG is made when the pair is
  // sent (see issue_broken).
  function lam_pair_req_t pair_fault(lam_pair_req_t pair, lam_pair_fault_e fault);
    int unsigned size = 1 << etype_log2_bytes(pair.half[0].etype);
    int unsigned address_bit;
    case (fault)
      PAIR_OP: pair.half[1].op = pair.half[1].op == OP_READ ? OP_WRITE : OP_READ;
      PAIR_ETYPE: pair.half[1].etype = pair.half[1].etype == ET_U64 ? ET_S64 : ET_U64;
      PAIR_ADDR: begin
        address_bit = 7 + $urandom_range(POOL_ADDR_W - 8);
        pair.half[1].addr[address_bit] ^= 1'b1;
      end
      PAIR_NOT_PAIR: pair.half[1].pair = 1'b0;
      PAIR_LOW: pair.half[1].addr[SLICE_BIT] = 1'b0;
      PAIR_NO_FORM: begin
        for (int h = 0; h < NUM_SLICES; h++) begin
          if (pair.half[h].op inside {OP_READ, OP_WRITE}) pair.half[h].op = OP_READ_S;
          else pair.half[h].etype = ET_S16;
        end
      end
      PAIR_MISALIGNED_FIRST: pair.half[0].addr[2:0] = pair.half[0].addr[2:0] + 3'(size > 1 ? 1 : 0);
      PAIR_MISALIGNED_SECOND: pair.half[1].addr[2:0] = pair.half[1].addr[2:0] + 3'(size > 1 ? 1 : 0);
      PAIR_POISON_FIRST: pair.half[0].poison = 1'b1;
      PAIR_POISON_SECOND: pair.half[1].poison = 1'b1;
      default: ;
    endcase
    return pair;
  endfunction

  // SENDING
  // The halves follow each other at the port, the second after between idle
  // cycles, with one tag from the host's counter.
  function lam_pair_probe issue_pair(int unsigned host, lam_pair_req_t pair, int unsigned gap = 0,
                                     int unsigned between = 0, bit new_tag = 1'b0);
    lam_pair_probe probe = new();
    probe.host = host;
    for (int h = 0; h < NUM_SLICES; h++) begin
      probe.half[h] = new();
      probe.half[h].host = host;
      probe.half[h].req = pair.half[h];
      monitor.waiting[host].push_back(probe.half[h]);
      if (pair.half[h].op != OP_FLUSH) used.push_back(line_of(pair.half[h].addr));
    end
    env.hosts[host].push_pair(pair.half[0], pair.half[1], gap, between, 1'b1, new_tag);
    return probe;
  endfunction

  // The same with the tags given in the halves
  function lam_pair_probe issue_pair_tagged(int unsigned host, lam_pair_req_t pair, int unsigned gap = 0,
                                            int unsigned between = 0);
    lam_pair_probe probe = new();
    probe.host = host;
    for (int h = 0; h < NUM_SLICES; h++) begin
      probe.half[h] = new();
      probe.half[h].host = host;
      probe.half[h].req = pair.half[h];
      monitor.waiting[host].push_back(probe.half[h]);
      if (pair.half[h].op != OP_FLUSH) used.push_back(line_of(pair.half[h].addr));
    end
    env.hosts[host].push_pair(pair.half[0], pair.half[1], gap, between, 1'b0);
    return probe;
  endfunction

  function lam_pair_probe issue_broken(int unsigned host, lam_pair_req_t pair, lam_pair_fault_e fault,
                                       int unsigned gap = 0, int unsigned between = 0);
    return issue_pair(host, pair_fault(pair, fault), gap, between, fault == PAIR_TAG);
  endfunction

  // A first half and any message after it
  function lam_pair_probe issue_first_then(int unsigned host, lam_host_req_t first, lam_host_req_t next,
                                           int unsigned gap = 0, int unsigned between = 0);
    lam_pair_req_t pair;
    pair.half[0] = first;
    pair.half[1] = next;
    return issue_pair(host, pair, gap, between, 1'b1);
  endfunction

  // WAITING AND CHECKS
  task automatic wait_pair(lam_pair_probe probe, int unsigned limit = 5000);
    for (int h = 0; h < NUM_SLICES; h++) wait_done(probe.half[h], limit);
  endtask

  // Status and the pair fields of one response
  function void expect_half(lam_probe probe, lam_status_e status, int applied = -1, string what = "");
    string name = $sformatf("host %0d %s.%s addr 0x%0h%s", probe.host, probe.req.op.name(), probe.req.etype.name(),
                            probe.req.addr, what == "" ? "" : {" (", what, ")"});
    if (!probe.responded) begin
      check(1'b0, {name, ": no response"});
      return;
    end
    check(probe.rsp.status == status,
          $sformatf("%s: status %s, expected %s", name, probe.rsp.status.name(), status.name()));
    check(probe.rsp.pair == probe.req.pair, $sformatf("%s: response pair %b, request pair %b", name, probe.rsp.pair,
                                                      probe.req.pair));
    check(probe.rsp.half == (probe.req.pair && probe.req.addr[SLICE_BIT]),
          $sformatf("%s: response half %b", name, probe.rsp.half));
    if (applied >= 0)
      check(probe.rsp.applied == 1'(applied), $sformatf("%s: applied %b, expected %0d", name, probe.rsp.applied,
                                                        applied));
  endfunction

  function void expect_pair(lam_pair_probe probe, lam_status_e status0, lam_status_e status1, int applied = -1,
                            string what = "");
    expect_half(probe.half[0], status0, applied, what);
    expect_half(probe.half[1], status1, applied, what);
  endfunction

  // The same, where a build without LAM_PAIR answers every message with
  // pair set as a request error on its own and the others as given in
  // single.
  function void expect_build(lam_pair_probe probe, lam_status_e status0, lam_status_e status1, int applied,
                             string what, lam_status_e single = ST_OK);
    if (pair_build) begin
      expect_pair(probe, status0, status1, applied, what);
      return;
    end
    for (int h = 0; h < NUM_SLICES; h++)
      expect_half(probe.half[h], probe.half[h].req.pair ? ST_REQUEST_ERR : single, 0, {what, ", build without pairs"});
  endfunction

  // RANDOM PAIRS
  function lam_etype_e random_form_etype(lam_op_e op);
    lam_etype_e types[$];
    for (int e = 0; e <= ET_B128; e++) begin
      if (pair_form(op, lam_etype_e'(e), env.sb.cas128)) types.push_back(lam_etype_e'(e));
    end
    return types[$urandom_range(types.size() - 1)];
  endfunction

  function lam_pair_req_t random_pair(line_t line);
    lam_op_e ops[] = '{OP_READ, OP_WRITE, OP_FETCH_ADD, OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS};
    lam_op_e op = ops[$urandom_range(ops.size() - 1)];
    lam_etype_e etype = random_form_etype(op);
    int unsigned count = LINE_BYTES >> etype_log2_bytes(etype);
    return pair_req(op, etype, line, $urandom_range(count - 1), $urandom_range(count - 1),
                    {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom},
                    {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom});
  endfunction

  virtual function void report();
    super.report();
    $display("pairs: %0d replayed, %0d applied, %0d halves replayed alone after an intake error, %0d TR_PROBE records, %0d withdrawals, %0d messages failed the port checks",
             env.sb.pair_steps, env.sb.pairs_applied, env.sb.intake_halves, env.sb.probe_records,
             env.sb.withdrawals_taken, env.sb.port_errors);
  endfunction

  // PAIR COUNTERS
  // Once the engine is idle, counters 22 to 25 of each slice against the
  // TR_OP records of halves since the scoreboard's counts were cleared.
  task automatic check_pair_counters(logic [APB_DATA_W-1:0] base[NUM_SLICES][4], string what);
    logic [APB_DATA_W-1:0] value;
    longint unsigned expected[4];
    wait_quiet();
    for (int s = 0; s < NUM_SLICES; s++) begin
      expected[1] = pair_build ? env.sb.pair_applied_records[s] : 0;
      expected[2] = pair_build ? env.sb.pair_failed_records[s] : 0;
      expected[3] = pair_build ? env.sb.pair_retry_records[s] : 0;
      expected[0] = expected[1] + expected[2];
      for (int i = 0; i < 4; i++) begin
        read_counter(s, 22 + i, value);
        check(value - base[s][i] == expected[i],
              $sformatf("%s: slice %0d counter %0d rose by %0d, %0d expected", what, s, 22 + i, value - base[s][i],
                        expected[i]));
      end
    end
  endtask

  task automatic read_pair_counters(output logic [APB_DATA_W-1:0] base[NUM_SLICES][4]);
    wait_quiet();
    env.sb.clear_counts();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < 4; i++) read_counter(s, 22 + i, base[s][i]);
    end
  endtask
endclass

// Every opcode and element type with a two-line form, applied on a miss and
// on a hit, and not applied because a line is poisoned, a fill fails, a
// compare fails in either half or both, or an intake error. A type without
// a form in the build is a port error.
class pair_ops_test extends lam_pair_test;
  int unsigned turn;

  task automatic run_pair(lam_pair_req_t pair, lam_status_e status0, lam_status_e status1, bit applied,
                          string what);
    lam_pair_probe probe = issue_pair(turn % NUM_HOSTS, pair, 0, turn % 3);
    turn++;
    wait_pair(probe);
    expect_build(probe, status0, status1, applied, what);
  endtask

  function logic [127:0] element_of(logic [DATA_W-1:0] data, lam_host_req_t req);
    int unsigned size = 1 << etype_log2_bytes(req.etype);
    int unsigned offset = req.addr[LINE_OFFSET_W-1:0];
    logic [127:0] value = '0;
    for (int b = 0; b < size; b++) value[8*b+:8] = data[8*(offset+b)+:8];
    return value;
  endfunction

  function lam_pair_req_t with_compare(lam_pair_req_t pair, logic [127:0] compare0, logic [127:0] compare1);
    logic [127:0] compare[NUM_SLICES] = '{compare0, compare1};
    for (int h = 0; h < NUM_SLICES; h++) begin
      int unsigned size = 1 << etype_log2_bytes(pair.half[h].etype);
      int unsigned offset = pair.half[h].addr[LINE_OFFSET_W-1:0];
      for (int b = 0; b < size; b++) pair.half[h].data[8*(offset+b)+:8] = compare[h][8*b+:8];
    end
    return pair;
  endfunction

  function logic [127:0] swap_of(lam_host_req_t req);
    int unsigned size = 1 << etype_log2_bytes(req.etype);
    int unsigned offset = req.addr[LINE_OFFSET_W-1:0] ^ 32;
    logic [127:0] value = '0;
    for (int b = 0; b < size; b++) value[8*b+:8] = req.data[8*(offset+b)+:8];
    return value;
  endfunction

  // A block whose lines hold the data given, untouched so far
  function line_t loaded_block(ref logic [DATA_W-1:0] data[NUM_SLICES], input bit poison0 = 1'b0,
                               input bit poison1 = 1'b0);
    line_t block = fresh_line(0);
    for (int h = 0; h < NUM_SLICES; h++) begin
      data[h] = random_data();
      env.mem.preload(half_line(block, h), data[h], h == 0 ? poison0 : poison1);
    end
    return block;
  endfunction

  function lam_pair_req_t random_of(lam_op_e op, lam_etype_e etype, line_t block);
    int unsigned count = LINE_BYTES >> etype_log2_bytes(etype);
    return pair_req(op, etype, block, $urandom_range(count - 1), $urandom_range(count - 1),
                    {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom},
                    {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic one_type(lam_op_e op, lam_etype_e etype, int unsigned index);
    string name = $sformatf("%s.%s", op.name(), etype.name());
    logic [DATA_W-1:0] data[NUM_SLICES];
    line_t block = loaded_block(data);
    int unsigned bad = index % 2;  // the half that votes no
    lam_pair_req_t pair = random_of(op, etype, block);

    if (!pair_form(op, etype, env.sb.cas128)) begin
      run_pair(pair, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, {name, " without a two-line form"});
      return;
    end

    // applied on a miss, then on a hit
    if (op == OP_CAS) pair = with_compare(pair, element_of(data[0], pair.half[0]), element_of(data[1], pair.half[1]));
    run_pair(pair, ST_OK, ST_OK, 1, {name, " applied, both lines missing"});
    if (op == OP_CAS) begin
      // the same elements again, which now hold the values just swapped in
      lam_pair_req_t again = random_of(op, etype, block);
      for (int h = 0; h < NUM_SLICES; h++) begin
        again.half[h].addr = pair.half[h].addr;
        again.half[h].data = random_data();
        for (int b = 0; b < 16; b++) begin
          int unsigned at = (pair.half[h].addr[LINE_OFFSET_W-1:0] ^ 32) + b;
          if (at < LINE_BYTES) again.half[h].data[8*at+:8] = $urandom;
        end
      end
      pair = with_compare(again, swap_of(pair.half[0]), swap_of(pair.half[1]));
    end else if (op == OP_WRITE) begin
      pair = pair_write(block, random_data(), random_data(), random_mask(), random_mask(), 1'b0, 1'b1);
      pair.half[0].etype = etype;
      pair.half[1].etype = etype;
    end else begin
      pair = random_of(op, etype, block);
    end
    run_pair(pair, ST_OK, ST_OK, 1, {name, " applied, both lines cached"});

    // not applied
    case (op)
      OP_READ: begin
        int unsigned high = POOL_ADDR_W + $urandom_range(3);
        pair = random_of(op, etype, fresh_line(0));
        for (int h = 0; h < NUM_SLICES; h++) pair.half[h].addr[high] = 1'b1;
        run_pair(pair, ST_DECODE_ERR, ST_DECODE_ERR, 0, {name, " with a decode error"});

        block = loaded_block(data);
        env.mem.read_err_lines[half_line(block, bad)] = 1;
        run_pair(random_of(op, etype, block), bad ? ST_OK : ST_MEM_ERR, bad ? ST_MEM_ERR : ST_OK, 1,
                 {name, " with a failed read, still applied"});
      end
      OP_WRITE: begin
        block = loaded_block(data);
        env.mem.read_err_lines[half_line(block, bad)] = 1;
        run_pair(random_of(op, etype, block), bad ? ST_NOT_APPLIED : ST_MEM_ERR, bad ? ST_MEM_ERR : ST_NOT_APPLIED, 0,
                 $sformatf("%s, fill of half %0d failed", name, bad));

        pair = random_of(op, etype, fresh_line(0));
        for (int h = 0; h < NUM_SLICES; h++) pair.half[h].addr[POOL_ADDR_W+1] = 1'b1;
        run_pair(pair, ST_DECODE_ERR, ST_DECODE_ERR, 0, {name, " with a decode error"});
      end
      default: begin
        // the other half's CAS compare holds, so that it votes yes
        block = loaded_block(data, bad == 0, bad == 1);
        pair = random_of(op, etype, block);
        if (op == OP_CAS) pair = with_compare(pair, element_of(data[0], pair.half[0]), element_of(data[1], pair.half[1]));
        run_pair(pair, bad ? ST_NOT_APPLIED : ST_OK, bad ? ST_OK : ST_NOT_APPLIED, 0,
                 $sformatf("%s, line of half %0d poisoned", name, bad));
      end
    endcase

    // double compare and swap that fails in one half or both
    if (op == OP_CAS) begin
      block = loaded_block(data);
      for (int wrong = 1; wrong <= 3; wrong++) begin
        logic [127:0] compare[NUM_SLICES];
        pair = random_of(op, etype, block);
        for (int h = 0; h < NUM_SLICES; h++) begin
          compare[h] = element_of(data[h], pair.half[h]);
          if (wrong[h]) compare[h] = ~compare[h];
        end
        run_pair(with_compare(pair, compare[0], compare[1]), ST_OK, ST_OK, 0,
                 $sformatf("%s, compare of %s failing", name, wrong == 3 ? "both halves" : wrong == 1 ? "half 0" : "half 1"));
      end
    end
  endtask

  virtual task run();
    lam_op_e ops[] = '{OP_READ, OP_WRITE, OP_FETCH_ADD, OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS};
    logic [APB_DATA_W-1:0] base[NUM_SLICES][4];
    int unsigned index = 0;

    begin_pair();
    read_pair_counters(base);
    foreach (ops[o]) begin
      lam_etype_e types[$];
      if (ops[o] inside {OP_READ, OP_WRITE}) begin
        types.push_back(ET_U64);
        types.push_back(ops[o] == OP_READ ? ET_S8 : ET_F16);
      end else begin
        for (int e = 0; e <= ET_B128; e++) begin
          if (pair_form(ops[o], lam_etype_e'(e), 1'b1)) types.push_back(lam_etype_e'(e));
        end
      end
      foreach (types[t]) one_type(ops[o], types[t], index++);
    end
    check_pair_counters(base, "pair_ops");
  endtask
endclass

// The port's pair checks: each way for the message after a first half to
// spoil the pair, other messages after a first half, lone second halves and
// FLUSH with pair set, each followed by a good pair from the same host. A
// first half waits for the next message without holding up other hosts.
class pair_port_checks_test extends lam_pair_test;
  int unsigned turn;

  function int unsigned next_host();
    return turn++ % NUM_HOSTS;
  endfunction

  task automatic good_pair(int unsigned host, string what);
    lam_pair_probe probe = issue_pair(host, pair_read(fresh_line(0)));
    wait_pair(probe);
    expect_build(probe, ST_OK, ST_OK, 1, {"good pair after ", what});
  endtask

  task automatic faults();
    for (int f = PAIR_TAG; f <= PAIR_POISON_SECOND; f++) begin
      lam_pair_fault_e fault = lam_pair_fault_e'(f);
      int unsigned host = next_host();
      lam_pair_req_t pair;
      lam_pair_probe probe;
      if (fault >= PAIR_MISALIGNED_FIRST) begin
        pair = pair_req($urandom_range(1) ? OP_FETCH_ADD : OP_CAS, ET_U64, fresh_line(0), $urandom_range(7),
                        $urandom_range(7));
      end else begin
        pair = random_pair(fresh_line(0));
        if (fault == PAIR_ETYPE && pair.half[0].etype == ET_B128) pair = pair_read(fresh_line(0));
      end
      probe = issue_broken(host, pair, fault, 0, $urandom_range(3));
      wait_pair(probe);
      expect_build(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, {fault.name(), " ", pair.half[0].op.name()},
                   fault == PAIR_NOT_PAIR ? ST_OK : ST_REQUEST_ERR);
      good_pair(host, fault.name());
    end
  endtask

  // A first half and then a message with pair clear, with a tag of its own
  // or the first half's
  task automatic other_messages();
    lam_host_req_t others[$];
    lam_status_e singles[$];
    others.push_back(read_req(fresh_line(1)));
    singles.push_back(ST_OK);
    others.push_back(write_req(fresh_line(0), random_data(), random_mask()));
    singles.push_back(ST_OK);
    others.push_back(fetch_add_req(fresh_line(1), 2, 5));
    singles.push_back(ST_OK);
    others.push_back(request(OP_ADD_P, ET_S32, addr_of(fresh_line(0)), '1, random_data()));
    singles.push_back(ST_OK);
    others.push_back(flush_req(fresh_line(1)));
    singles.push_back(ST_OK);
    others.push_back(request(OP_READ_S, ET_U64, addr_of(fresh_line(1))));
    singles.push_back(back_invalidation ? ST_OK : ST_REQUEST_ERR);
    others.push_back(request(OP_EVICT, ET_U64, addr_of(fresh_line(0))));
    singles.push_back(back_invalidation ? ST_OK : ST_REQUEST_ERR);
    others.push_back(decode_error_req(1));
    singles.push_back(ST_DECODE_ERR);
    others.push_back(fetch_add_req(fresh_line(0), 0, 1, ET_F32));
    singles.push_back(ST_REQUEST_ERR);
    foreach (others[i]) begin
      for (int same = 0; same < 2; same++) begin
        int unsigned host = next_host();
        lam_pair_req_t pair = random_pair(fresh_line(0));
        lam_pair_probe probe;
        pair.half[1] = others[i];
        probe = same ? issue_pair(host, pair, 0, $urandom_range(2)) : issue_first_then(host, pair.half[0], others[i]);
        wait_pair(probe);
        expect_build(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0,
                     $sformatf("first half, then %s with %s tag", others[i].op.name(), same ? "its" : "another"),
                     singles[i]);
        good_pair(host, $sformatf("a first half and %s", others[i].op.name()));
      end
    end
  endtask

  task automatic lone_halves();
    int unsigned host = next_host();
    lam_pair_req_t pair = random_pair(fresh_line(0));
    lam_pair_req_t flushes;
    lam_pair_req_t seconds;
    lam_pair_probe probe;
    lam_probe lone;

    // a second half on its own, twice in a row with one tag
    lone = issue(host, pair.half[1]);
    wait_done(lone);
    expect_half(lone, ST_REQUEST_ERR, 0, "second half on its own");
    good_pair(host, "a lone second half");
    seconds.half[0] = pair.half[1];
    seconds.half[1] = pair.half[1];
    probe = issue_pair(host, seconds);
    wait_pair(probe);
    expect_pair(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "two second halves with one tag");
    good_pair(host, "two lone second halves");

    // FLUSH with pair set: alone as a second half, opening a pair, and both
    flushes.half[0] = flush_req(fresh_line(0));
    flushes.half[1] = flush_req(fresh_line(1));
    flushes.half[0].pair = 1'b1;
    flushes.half[1].pair = 1'b1;
    lone = issue(host, flushes.half[1]);
    wait_done(lone);
    expect_half(lone, ST_REQUEST_ERR, 0, "FLUSH with pair set as a second half");
    probe = issue_pair(host, flushes);
    wait_pair(probe);
    expect_pair(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "FLUSH pair");
    pair = pair_read(half_line(line_of(flushes.half[0].addr), 0));
    pair.half[0] = flushes.half[0];
    probe = issue_pair(host, pair);
    wait_pair(probe);
    expect_pair(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "FLUSH as a first half, then a READ second half");
    good_pair(host, "FLUSH with pair set");
  endtask

  // Intake errors of admitted pairs: both halves get the same status.
  task automatic intake_errors();
    int unsigned host = next_host();
    lam_pair_req_t pair = pair_read(fresh_line(0));
    lam_pair_probe probe;
    line_t closed = make_line(0, 3, 40, 5);
    for (int h = 0; h < NUM_SLICES; h++) pair.half[h].addr[47] = 1'b1;
    probe = issue_pair(host, pair);
    wait_pair(probe);
    expect_build(probe, ST_DECODE_ERR, ST_DECODE_ERR, 0, "READ pair with a decode error");

    env.set_extent(5, 8'hFF, 1'b0);
    probe = issue_pair(host, pair_req(OP_FETCH_ADD, ET_S64, closed, 1, 2));
    wait_pair(probe);
    expect_build(probe, ST_ACCESS_ERR, ST_ACCESS_ERR, 0, "FETCH_ADD pair to an extent without atomics");
    env.set_extent(5, 8'hFF & ~(8'h1 << host), 1'b1);
    probe = issue_pair(host, pair_read(closed));
    wait_pair(probe);
    expect_build(probe, ST_ACCESS_ERR, ST_ACCESS_ERR, 0, "READ pair to an extent closed to the host");
    env.set_extent(5, 8'hFF, 1'b1);
  endtask

  // The first half is not granted before the message after it is accepted,
  // and another host's request passes it meanwhile.
  task automatic first_half_waits();
    lam_pair_probe probe = issue_pair(0, pair_req(OP_FETCH_ADD, ET_U64, fresh_line(0), 3, 4), 0, 300);
    lam_probe other;
    step(20);
    other = issue(1, read_req(fresh_line(0)));
    wait_pair(probe);
    wait_done(other);
    expect_build(probe, ST_OK, ST_OK, 1, "pair with 300 idle cycles between its halves");
    check(other.responded && other.response_cycle < probe.half[1].accept_cycle,
          $sformatf("another host's READ answered at %0d, the second half accepted at %0d", other.response_cycle,
                    probe.half[1].accept_cycle));
    if (pair_build)
      check(probe.half[0].traced && probe.half[0].trace_cycle > probe.half[1].accept_cycle,
            $sformatf("first half's record at %0d, its second half accepted at %0d", probe.half[0].trace_cycle,
                      probe.half[1].accept_cycle));
  endtask

  virtual task run();
    begin_pair();
    good_pair(next_host(), "reset");
    faults();
    other_messages();
    lone_halves();
    intake_errors();
    first_half_waits();
  endtask
endclass

// A reset with pairs in flight and a first half waiting at its port. After
// it the first message with pair set is a first half again, and pairs and
// single requests run as before.
class pair_reset_test extends lam_pair_test;
  line_t blocks[$];
  bit opened;

  function void traffic(int unsigned per_host, int unsigned hosts = NUM_HOSTS);
    for (int h = 0; h < hosts; h++) begin
      for (int i = 0; i < per_host; i++) begin
        line_t block = blocks[$urandom_range(blocks.size() - 1)];
        if ($urandom_range(2) == 0) void'(issue(h, random_req(half_line(block, $urandom_range(1))), $urandom_range(3)));
        else void'(issue_pair(h, random_pair(block), $urandom_range(3), $urandom_range(2)));
      end
    end
  endfunction

  virtual task run();
    begin_pair();
    for (int i = 0; i < 12; i++) blocks.push_back(fresh_line(0));
    for (int round = 0; round < 3; round++) begin
      lam_pair_probe after[NUM_HOSTS];
      lam_pair_req_t waiting = random_pair(blocks[0]);

      // the last host's first half waits at its port from early on
      traffic(12, NUM_HOSTS - 1);
      void'(issue(NUM_HOSTS - 1, waiting.half[0], $urandom_range(20)));
      wait_cycles($urandom_range(400, 100) + 150 * round);
      env.reset($urandom_range(20, 2));
      monitor.reset();

      foreach (env.hosts[h]) after[h] = issue_pair(h, pair_req(OP_FETCH_ADD, ET_U64, blocks[h], h, 7 - h));
      // The monitor runs in a process of this task too, so the extent
      // write is waited for by a flag rather than by wait fork.
      opened = 1'b0;
      fork
        begin
          env.set_extent(0, 8'hFF, 1'b1);
          opened = 1'b1;
        end
      join_none
      env.wait_ready();
      wait (opened);
      foreach (after[h]) begin
        wait_pair(after[h]);
        expect_build(after[h], ST_OK, ST_OK, 1, $sformatf("first pair of host %0d after reset %0d", h, round));
      end
      wait_quiet();
    end
    traffic(20);
    wait_quiet();
  endtask
endclass

// CHECKER CASES
// Hand-made pairs of records and responses fed to a scoreboard of the
// test's own, each case with the number of failures it must give. The
// engine takes no part, and the reference model is reloaded afterwards by
// a reset.
class pair_checker_test extends lam_test;
  lam_scoreboard sb;
  longint unsigned now;
  logic [TAG_W-1:0] next_tag = '0;
  logic [SEQ_W-1:0] next_seq[NUM_SLICES] = '{default: '0};
  line_t block = make_line(0, 4, 91);

  function line_t half_line(int unsigned half);
    line_t line = block;
    line[0] = 1'(half);
    return line;
  endfunction

  function logic [DATA_W-1:0] line_data(int unsigned half);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 64; i++) data[64*i+:64] = 64'h0123_0000_0000_0000 * (half + 1) + 64'(i);
    return data;
  endfunction

  function void fresh(bit pair = 1'b1);
    sb = new(env.sb.combine, env.sb.half, env.sb.ecc, env.sb.cas128);
    sb.sample_ports = 1'b0;
    sb.errors_expected = 1'b1;
    sb.pair = pair;
    sb.reset();
    lam_model_set_extent(0, 'hFF, 1);
    for (int h = 0; h < NUM_SLICES; h++) lam_model_mem_write(half_line(h), line_data(h), 0);
    now = 1000;
  endfunction

  function void advance(int unsigned cycles = 1);
    repeat (cycles) begin
      sb.step(now);
      now++;
    end
  endfunction

  // A U64 message at the byte offset, the CAS swap value 32 bytes away
  function lam_host_req_t message(lam_op_e op, int unsigned half, bit pair = 1'b1, int unsigned offset = 8,
                                  logic [63:0] operand = 64'h5, logic [63:0] swap = 64'h77);
    lam_host_req_t req = '0;
    req.pair = pair;
    req.op = op;
    req.etype = ET_U64;
    req.addr = addr_of(half_line(half), offset);
    req.mask = '1;
    req.data[8*offset+:64] = operand;
    if (op == OP_CAS) req.data[8*(offset^32)+:64] = swap;
    return req;
  endfunction

  function void accept(int unsigned host, ref lam_host_req_t req, input bit same_tag = 1'b0);
    if (!same_tag) next_tag++;
    req.tag = next_tag;
    sb.cycle = now;
    sb.accept(host, req, now);
  endfunction

  function void record(int unsigned host, lam_host_req_t req, lam_trace_kind_e kind, lam_status_e status,
                       bit applied = 1'b0, bit poison = 1'b0, bit pair = 1'b1, int unsigned entry = 3);
    lam_trace_t rec = '0;
    int unsigned slice = req.addr[SLICE_BIT];
    rec.pair = pair;
    rec.pair_entry = pair ? PAIR_IDX_W'(entry) : '0;
    rec.applied = applied;
    rec.kind = kind;
    rec.host = HOST_W'(host);
    rec.tag = req.tag;
    rec.op = req.op;
    rec.etype = req.etype;
    rec.line = line_of(req.addr);
    rec.seq = next_seq[slice];
    if (kind == TR_OP) next_seq[slice]++;
    rec.status = status;
    rec.poison = poison;
    sb.cycle = now;
    sb.trace(slice, rec, now);
  endfunction

  function void respond(int unsigned host, lam_host_req_t req, lam_status_e status, bit applied = 1'b0,
                        logic [DATA_W-1:0] data = '0, bit poison = 1'b0, bit match = 1'b0);
    lam_host_rsp_t rsp = '0;
    rsp.pair = req.pair;
    rsp.half = req.pair && req.addr[SLICE_BIT];
    rsp.applied = applied;
    rsp.tag = req.tag;
    rsp.status = status;
    rsp.poison = poison;
    rsp.match = match;
    rsp.data = data;
    sb.cycle = now;
    sb.response(host, rsp, now, now);
  endfunction

  function logic [DATA_W-1:0] element(int unsigned half, int unsigned offset = 8);
    logic [DATA_W-1:0] data = '0;
    data[8*offset+:64] = line_data(half)[8*offset+:64];
    return data;
  endfunction

  function void expect_failures(string name, int unsigned count);
    advance(2);
    sb.final_check();
    check(sb.errors == count, $sformatf("checker case %s: %0d failures, expected %0d", name, sb.errors, count));
    $display("checker case %s: %0d failures, expected %0d", name, sb.errors, count);
  endfunction

  // WRITE pair through its probes, with the applied bit of each TR_OP
  function void write_pair(lam_host_req_t first, lam_host_req_t second, bit applied0 = 1'b1,
                           bit applied1 = 1'b1, int unsigned entry1 = 3);
    accept(1, first);
    accept(1, second, 1'b1);
    advance();
    record(1, first, TR_PROBE, ST_OK);
    record(1, second, TR_PROBE, ST_OK, 1'b0, 1'b0, 1'b1, entry1);
    advance();
    record(1, first, TR_OP, ST_OK, applied0);
    record(1, second, TR_OP, ST_OK, applied1, 1'b0, 1'b1, entry1);
    advance();
    respond(1, first, ST_OK, 1'b1);
    respond(1, second, ST_OK, 1'b1);
    advance();
  endfunction

  function void read_back(int unsigned half, logic [DATA_W-1:0] data);
    lam_host_req_t read = message(OP_READ, half, 1'b0);
    accept(4, read);
    advance();
    record(4, read, TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
    advance();
    respond(4, read, ST_OK, 1'b0, data);
  endfunction

  virtual task run();
    lam_host_req_t first;
    lam_host_req_t second;
    lam_host_req_t other;
    lam_host_req_t later;

    // applied WRITE pair, read back
    fresh();
    first = message(OP_WRITE, 0);
    second = message(OP_WRITE, 1);
    first.data = random_data();
    second.data = random_data();
    write_pair(first, second);
    read_back(0, first.data);
    read_back(1, second.data);
    expect_failures("WRITE pair applied", 0);

    fresh();
    write_pair(first, second, 1'b1, 1'b0);
    expect_failures("WRITE pair with applied 0 in the TR_OP of one half", 1);

    fresh();
    write_pair(first, second, 1'b1, 1'b1, 4);
    expect_failures("halves of a pair in different entries", 1);

    // double compare and swap failing in the first half
    for (int shown = 0; shown < 2; shown++) begin
      lam_status_e partner = shown ? ST_NOT_APPLIED : ST_OK;
      fresh();
      first = message(OP_CAS, 0, 1'b1, 8, ~line_data(0)[127:64]);
      second = message(OP_CAS, 1, 1'b1, 16, line_data(1)[191:128]);
      accept(2, first);
      accept(2, second, 1'b1);
      advance();
      record(2, second, TR_PROBE, ST_OK);
      record(2, first, TR_PROBE, ST_OK);
      advance();
      record(2, first, TR_OP, ST_OK);
      advance(3);
      record(2, second, TR_OP, partner);
      advance();
      respond(2, second, partner, 1'b0, element(1, 16));
      respond(2, first, ST_OK, 1'b0, element(0));
      read_back(0, line_data(0));
      read_back(1, line_data(1));
      expect_failures(shown ? "failed CAS pair, partner answered ST_NOT_APPLIED" : "failed CAS pair", shown ? 2 : 0);
    end

    // a poisoned line votes no
    fresh();
    lam_model_mem_write(half_line(1), line_data(1), 1);
    first = message(OP_FETCH_ADD, 0);
    second = message(OP_FETCH_ADD, 1);
    accept(3, first);
    accept(3, second, 1'b1);
    advance();
    record(3, first, TR_PROBE, ST_OK);
    record(3, second, TR_PROBE, ST_OK, 1'b0, 1'b1);
    advance();
    record(3, second, TR_OP, ST_OK, 1'b0, 1'b1);
    record(3, first, TR_OP, ST_NOT_APPLIED);
    advance();
    respond(3, first, ST_NOT_APPLIED, 1'b0, element(0));
    respond(3, second, ST_OK, 1'b0, '0, 1'b1);
    read_back(0, line_data(0));
    expect_failures("FETCH_ADD pair with a poisoned line", 0);

    // a probe that gave up its way wait
    fresh();
    first = message(OP_SWAP, 0);
    second = message(OP_SWAP, 1);
    accept(5, first);
    accept(5, second, 1'b1);
    advance();
    record(5, first, TR_PROBE, ST_RETRY);
    record(5, second, TR_PROBE, ST_OK);
    advance();
    record(5, first, TR_OP, ST_RETRY);
    record(5, second, TR_OP, ST_RETRY);
    advance();
    respond(5, first, ST_RETRY);
    respond(5, second, ST_RETRY);
    expect_failures("SWAP pair with a retry", 0);

    // a half that voted yes and withdrew shows only in its TR_OP
    for (int wrong = 0; wrong < 2; wrong++) begin
      fresh();
      first = message(OP_FETCH_ADD, 0);
      second = message(OP_FETCH_ADD, 1);
      accept(5, first);
      accept(5, second, 1'b1);
      advance();
      record(5, first, TR_PROBE, ST_OK);
      record(5, second, TR_PROBE, ST_OK);
      advance();
      record(5, first, TR_OP, ST_RETRY);
      record(5, second, TR_OP, wrong ? ST_OK : ST_RETRY, wrong, 1'b0);
      advance();
      respond(5, first, ST_RETRY);
      respond(5, second, wrong ? ST_OK : ST_RETRY, wrong, wrong ? element(1) : '0);
      expect_failures(wrong ? "withdrawal with the other half applied" : "withdrawal of a half that voted yes",
                      wrong ? 3 : 0);
    end

    // a first half closed by a READ without pair
    for (int wrong = 0; wrong < 2; wrong++) begin
      lam_status_e status = wrong ? ST_OK : ST_REQUEST_ERR;
      fresh();
      first = message(OP_FETCH_ADD, 0);
      other = message(OP_READ, 1, 1'b0);
      accept(6, first);
      accept(6, other);
      advance();
      record(6, first, TR_OP, ST_REQUEST_ERR, 1'b0, 1'b0, 1'b0);
      record(6, other, TR_OP, status, 1'b0, 1'b0, 1'b0);
      advance();
      respond(6, first, ST_REQUEST_ERR);
      respond(6, other, status);
      expect_failures(wrong ? "message closing a pair answered ST_OK" : "first half closed by a READ", wrong ? 2 : 0);
    end

    // another request's record between a probe and its TR_OP
    fresh();
    first = message(OP_WRITE, 0);
    second = message(OP_WRITE, 1);
    other = message(OP_READ, 0, 1'b0);
    accept(1, first);
    accept(1, second, 1'b1);
    accept(2, other);
    advance();
    record(1, first, TR_PROBE, ST_OK);
    record(1, second, TR_PROBE, ST_OK);
    advance();
    record(2, other, TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
    record(1, first, TR_OP, ST_OK, 1'b1);
    record(1, second, TR_OP, ST_OK, 1'b1);
    advance();
    respond(2, other, ST_OK, 1'b0, line_data(0));
    respond(1, first, ST_OK, 1'b1);
    respond(1, second, ST_OK, 1'b1);
    expect_failures("READ recorded between a half's TR_PROBE and TR_OP", 1);

    // READ pair whose second half is recorded after a WRITE to the first
    // line, which the replay holds back
    for (int wrong = 0; wrong < 2; wrong++) begin
      fresh();
      first = message(OP_READ, 0);
      second = message(OP_READ, 1);
      other = message(OP_WRITE, 0, 1'b0);
      other.data = random_data();
      accept(1, first);
      accept(1, second, 1'b1);
      accept(2, other);
      advance();
      record(1, first, TR_OP, ST_OK, 1'b1);
      record(2, other, TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
      advance(3);
      respond(2, other, ST_OK);
      record(1, second, TR_OP, ST_OK, 1'b1);
      advance();
      respond(1, first, ST_OK, 1'b1, wrong ? other.data : line_data(0));
      respond(1, second, ST_OK, 1'b1, line_data(1));
      read_back(0, other.data);
      expect_failures(wrong ? "READ pair that saw a later WRITE" : "READ pair held for its second record", wrong);
    end

    // a READ recorded after the first half's TR_OP waits for the second
    // half's, which decides what it sees
    for (int retry = 0; retry < 2; retry++) begin
      fresh();
      first = message(OP_WRITE, 0);
      second = message(OP_WRITE, 1);
      first.data = random_data();
      other = message(OP_READ, 0, 1'b0);
      accept(1, first);
      accept(1, second, 1'b1);
      accept(2, other);
      advance();
      record(1, first, TR_PROBE, ST_OK);
      record(1, second, TR_PROBE, retry ? ST_RETRY : ST_OK);
      advance();
      record(1, first, TR_OP, retry ? ST_RETRY : ST_OK, !retry);
      record(2, other, TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
      advance(2);
      respond(2, other, ST_OK, 1'b0, retry ? line_data(0) : first.data);
      advance(2);
      record(1, second, TR_OP, retry ? ST_RETRY : ST_OK, !retry);
      advance();
      respond(1, first, retry ? ST_RETRY : ST_OK, !retry);
      respond(1, second, retry ? ST_RETRY : ST_OK, !retry);
      expect_failures(retry ? "READ behind a WRITE half, pair retried" : "READ behind a WRITE half, pair applied", 0);
    end

    // a request with the pair's tag answered between its two halves
    fresh();
    first = message(OP_READ, 0);
    second = message(OP_READ, 1);
    other = message(OP_READ, 1, 1'b0, 0);
    other.addr[20] = 1'b1;
    accept(1, first);
    accept(1, second, 1'b1);
    accept(1, other, 1'b1);
    advance();
    record(1, first, TR_OP, ST_OK, 1'b1);
    record(1, second, TR_OP, ST_OK, 1'b1);
    record(1, other, TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
    advance();
    respond(1, first, ST_OK, 1'b1, line_data(0));
    respond(1, other, ST_OK, 1'b0, '0);
    respond(1, second, ST_OK, 1'b1, line_data(1));
    expect_failures("tag of a pair reused before its second response", 1);

    // one pair entry for two pairs at once
    fresh();
    first = message(OP_READ, 0);
    second = message(OP_READ, 1);
    other = message(OP_READ, 0);
    later = message(OP_READ, 1);
    accept(1, first);
    accept(1, second, 1'b1);
    accept(2, other);
    accept(2, later, 1'b1);
    advance();
    record(1, first, TR_OP, ST_OK, 1'b1);
    record(2, other, TR_OP, ST_OK, 1'b1);
    record(1, second, TR_OP, ST_OK, 1'b1);
    record(2, later, TR_OP, ST_OK, 1'b1);
    advance();
    respond(1, first, ST_OK, 1'b1, line_data(0));
    respond(1, second, ST_OK, 1'b1, line_data(1));
    respond(2, other, ST_OK, 1'b1, line_data(0));
    respond(2, later, ST_OK, 1'b1, line_data(1));
    expect_failures("pair entry taken while in use", 1);

    // two pairs on one block recorded in opposite orders, which also leaves
    // the replay of both lines held for good
    fresh();
    first = message(OP_READ, 0);
    second = message(OP_READ, 1);
    other = message(OP_READ, 0);
    later = message(OP_READ, 1);
    accept(1, first);
    accept(1, second, 1'b1);
    accept(2, other);
    accept(2, later, 1'b1);
    advance();
    record(1, first, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 3);
    record(2, later, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 4);
    record(2, other, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 4);
    record(1, second, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 3);
    advance();
    respond(1, first, ST_OK, 1'b1, line_data(0));
    respond(1, second, ST_OK, 1'b1, line_data(1));
    respond(2, other, ST_OK, 1'b1, line_data(0));
    respond(2, later, ST_OK, 1'b1, line_data(1));
    expect_failures("pairs on one block in opposite orders", 8);

    // intake errors take no lock, so their records may cross
    fresh();
    lam_model_set_extent(0, 'hFD, 1);
    first = message(OP_WRITE, 0);
    second = message(OP_WRITE, 1);
    other = message(OP_READ, 0);
    later = message(OP_READ, 1);
    accept(1, first);
    accept(1, second, 1'b1);
    accept(2, other);
    accept(2, later, 1'b1);
    advance();
    record(1, first, TR_OP, ST_ACCESS_ERR, 1'b0, 1'b0, 1'b1, 3);
    record(2, later, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 4);
    record(2, other, TR_OP, ST_OK, 1'b1, 1'b0, 1'b1, 4);
    record(1, second, TR_OP, ST_ACCESS_ERR, 1'b0, 1'b0, 1'b1, 3);
    advance();
    respond(1, first, ST_ACCESS_ERR);
    respond(1, second, ST_ACCESS_ERR);
    respond(2, other, ST_OK, 1'b1, line_data(0));
    respond(2, later, ST_OK, 1'b1, line_data(1));
    expect_failures("pair with access errors crossing another pair", 0);

    // a WRITE half without its probe, a READ half with one
    fresh();
    first = message(OP_WRITE, 0);
    second = message(OP_WRITE, 1);
    accept(1, first);
    accept(1, second, 1'b1);
    advance();
    record(1, second, TR_PROBE, ST_OK);
    record(1, first, TR_OP, ST_OK, 1'b1);
    record(1, second, TR_OP, ST_OK, 1'b1);
    advance();
    respond(1, first, ST_OK, 1'b1);
    respond(1, second, ST_OK, 1'b1);
    expect_failures("WRITE half without its TR_PROBE", 1);

    fresh();
    first = message(OP_READ, 0);
    second = message(OP_READ, 1);
    accept(1, first);
    accept(1, second, 1'b1);
    advance();
    record(1, first, TR_PROBE, ST_OK);
    record(1, first, TR_OP, ST_OK, 1'b1);
    record(1, second, TR_OP, ST_OK, 1'b1);
    advance();
    respond(1, first, ST_OK, 1'b1, line_data(0));
    respond(1, second, ST_OK, 1'b1, line_data(1));
    expect_failures("READ half with a TR_PROBE", 1);

    // torn blocks, with version numbers in data[63:0]
    for (int torn = 0; torn < 3; torn++) begin
      lam_host_req_t reads[NUM_SLICES];
      fresh();
      sb.torn.watch(block);
      first = message(OP_WRITE, 0, 1'b1, 0, 64'h9);
      second = message(OP_WRITE, 1, 1'b1, 0, 64'h9);
      write_pair(first, second);
      reads[0] = message(OP_READ, 0, torn != 2);
      reads[1] = message(OP_READ, 1, torn != 2);
      accept(3, reads[0]);
      if (torn == 2) begin
        advance();
        record(3, reads[0], TR_OP, ST_OK, 1'b0, 1'b0, 1'b0);
        advance();
        respond(3, reads[0], ST_OK, 1'b0, first.data);
        advance();
      end
      accept(3, reads[1], torn != 2);
      advance();
      for (int h = 0; h < NUM_SLICES; h++) begin
        if (torn == 2 && h == 0) continue;
        record(3, reads[h], TR_OP, ST_OK, torn != 2, 1'b0, torn != 2);
      end
      advance();
      if (torn != 2) respond(3, reads[0], ST_OK, 1'b1, first.data);
      respond(3, reads[1], ST_OK, torn != 2, torn ? line_data(1) : second.data);
      expect_failures(torn == 0 ? "READ pair after a WRITE pair" :
                      torn == 1 ? "READ pair seeing one line of a WRITE pair" : "READ of the old line after a READ of the new",
                      torn ? 2 : 0);
    end

    // without LAM_PAIR the halves are request errors of their own
    for (int wrong = 0; wrong < 2; wrong++) begin
      fresh(1'b0);
      first = message(OP_READ, 0);
      second = message(OP_READ, 1);
      accept(1, first);
      accept(1, second, 1'b1);
      advance();
      record(1, first, TR_OP, ST_REQUEST_ERR, 1'b0, 1'b0, 1'b0);
      advance();
      respond(1, first, ST_REQUEST_ERR);
      record(1, second, TR_OP, wrong ? ST_OK : ST_REQUEST_ERR, 1'b0, 1'b0, wrong);
      advance();
      respond(1, second, ST_REQUEST_ERR);
      expect_failures(wrong ? "build without pairs, second half taken as a pair" : "build without pairs", wrong ? 3 : 0);
    end

    env.reset(16);
    env.wait_ready();
  endtask
endclass

function automatic lam_test create_pair_base_test(string name);
  case (name)
    "pair_ops": begin pair_ops_test t = new(); return t; end
    "pair_port_checks": begin pair_port_checks_test t = new(); return t; end
    "pair_reset": begin pair_reset_test t = new(); return t; end
    "pair_checker": begin pair_checker_test t = new(); return t; end
    default: return null;
  endcase
endfunction
