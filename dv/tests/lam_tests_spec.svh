// OUTCOMES OF THE INTERFACE SPECIFICATION

class lam_spec_test extends lam_model_test;
  localparam logic [63:0] F64_MAX = 64'h7FEF_FFFF_FFFF_FFFF;
  localparam logic [63:0] F64_ONE = 64'h3FF0_0000_0000_0000;

  lam_trace_t flush_records[$];
  int unsigned flush_slices[$];
  longint unsigned flush_cycles[$];
  longint unsigned irq_first;  // first edge that sampled irq high since the last clear

  task automatic begin_spec();
    begin_test();
    fork
      watch();
    join_none
  endtask

  task automatic watch();
    forever begin
      bit irq_now;
      @(posedge env.ctl.clk);
      if (env.in_reset) continue;
      irq_now = env.ctl.irq;
      foreach (env.ctl.trace_valid[s]) begin
        if (env.ctl.trace_valid[s] && env.ctl.trace[s].kind == TR_FLUSH) begin
          flush_records.push_back(env.ctl.trace[s]);
          flush_slices.push_back(s);
        end
      end
      // the monitor counts this edge first
      #1ps;
      while (flush_cycles.size() < flush_records.size()) flush_cycles.push_back(monitor.cycle);
      if (irq_now && irq_first == 0) irq_first = monitor.cycle;
    end
  endtask

  function int unsigned records_of(line_t line, lam_trace_kind_e kind);
    lam_line_history history = monitor.line(line);
    int unsigned count = 0;
    foreach (history.records[i]) count += history.records[i].kind == kind;
    return count;
  endfunction

  function lam_host_req_t flush_of(line_t line, logic [63:0] length = LINE_BYTES);
    return flush_req(line, length);
  endfunction

  function lam_host_req_t uniform_write(line_t line, logic [63:0] value);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 8; e++) data[64*e+:64] = value;
    return write_req(line, data);
  endfunction

  // A request with PA[51:41] not zero, to a line of the given slice
  function lam_host_req_t decode_error_req(int unsigned slice, int unsigned bit_index = 45);
    lam_host_req_t req = read_req(fresh_line(slice));
    req.addr[bit_index] = 1'b1;
    return req;
  endfunction

  // An APB access whose setup cycle ends at the given edge
  task automatic apb_at(longint unsigned cycle, bit write, logic [APB_ADDR_W-1:0] addr,
                        logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata);
    bit slverr;
    while (now() + 1 < cycle) step();
    check(now() + 1 == cycle, $sformatf("APB access for edge %0d started late, at %0d", cycle, now() + 1));
    env.apb.transfer(write, addr, wdata, rdata, slverr);
    check(!slverr, $sformatf("APB access of 0x%04h: PSLVERR", addr));
  endtask

  task automatic read_now(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    wait_quiet();
    read_reg(addr, data);
  endtask
endclass

// A FADD_P with an empty mask makes a plain line accumulate, so every request
// other than a FADD_P of the same format folds it first, with flags 0 and no
// change of its bits. A FLUSH walk folds and writes it in one slot, which the
// fold counter counts. A poisoned line never accumulates.
class fold_triggers_test extends lam_spec_test;
  task automatic fold_counters(output longint unsigned total);
    logic [APB_DATA_W-1:0] value;
    total = 0;
    wait_quiet();
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_counter(s, 8, value);
      total += value;
    end
  endtask

  // empty FADD_P of the format on a plain cached line, then the request
  task automatic one_case(lam_etype_e format, lam_host_req_t trigger, bit folds, string name,
                          bit poisoned = 1'b0);
    line_t line = line_of(trigger.addr);
    int unsigned folds_before;
    int unsigned expected;
    longint unsigned counted_before;
    longint unsigned counted_after;
    lam_probe reader;

    if (poisoned) env.mem.preload(line, random_data(), 1'b1);
    void'(issue(0, fetch_add_req(line, 0, 1)));
    wait_quiet();
    void'(issue(1, request(OP_FADD_P, format, addr_of(line), '0, random_data())));
    wait_quiet();
    folds_before = records_of(line, TR_FOLD);
    fold_counters(counted_before);
    void'(issue(2, trigger));
    wait_quiet();
    expected = folds_before + (folds && env.sb.combine && !poisoned);
    check(records_of(line, TR_FOLD) == expected,
          $sformatf("%s: %0d fold records after the request, %0d expected", name, records_of(line, TR_FOLD) - folds_before,
                    expected - folds_before));
    reader = issue(3, read_req(line));
    wait_quiet();
    fold_counters(counted_after);
    check(counted_after - counted_before == longint'(records_of(line, TR_FOLD)) - folds_before
                                            + (trigger.op == OP_FLUSH && env.sb.combine && !poisoned),
          $sformatf("%s: fold counters rose by %0d, with %0d fold records", name, counted_after - counted_before,
                    records_of(line, TR_FOLD) - folds_before));
  endtask

  virtual task run();
    lam_etype_e widened[$];
    begin_spec();
    widened.push_back(ET_F32);
    if (env.sb.half) begin
      widened.push_back(ET_BF16);
      widened.push_back(ET_F16);
    end

    foreach (widened[w]) begin
      lam_etype_e format = widened[w];
      string prefix = $sformatf("empty FADD_P.%s then", format.name());
      foreach (widened[o]) begin
        line_t line = fresh_line(o % 2);
        if (o == w) begin
          one_case(format, request(OP_FADD_P, widened[o], addr_of(line), '0, random_data()), 1'b0,
                   {prefix, " empty FADD_P of the same format"});
          line = fresh_line(o % 2);
          one_case(format, fadd_req(line, widened[o], widened[o] == ET_F32 ? 64'(F32_ONE) : 64'h3C00), 1'b0,
                   {prefix, " FADD_P of the same format"});
        end else begin
          one_case(format, request(OP_FADD_P, widened[o], addr_of(line), '0, random_data()), 1'b1,
                   $sformatf("%s empty FADD_P.%s", prefix, widened[o].name()));
        end
      end
      one_case(format, fadd_req(fresh_line(0), ET_F64, F64_ONE), 1'b1, {prefix, " FADD_P.F64"});
      one_case(format, request(OP_ADD_P, ET_S32, addr_of(fresh_line(1)), '0, random_data()), 1'b1,
               {prefix, " empty ADD_P"});
      one_case(format, request(OP_MAX_P, ET_U8, addr_of(fresh_line(0)), '1, random_data()), 1'b1,
               {prefix, " MAX_P"});
      one_case(format, read_req(fresh_line(1)), 1'b1, {prefix, " READ"});
      one_case(format, write_req(fresh_line(0), random_data(), '0), 1'b1, {prefix, " empty WRITE"});
      one_case(format, fetch_add_req(fresh_line(1), 3, 1), 1'b1, {prefix, " FETCH_ADD"});
      one_case(format, fetch_fadd_req(fresh_line(0), ET_F32, 64'(F32_ONE), 2), 1'b1, {prefix, " FETCH_FADD"});
      one_case(format, atomic_req(OP_CAS, ET_S64, fresh_line(1), 1, '0, 128'h5), 1'b1, {prefix, " CAS"});
      one_case(format, flush_of(fresh_line(0)), 1'b0, {prefix, " FLUSH"});
      one_case(format, read_req(fresh_line(1)), 1'b1, {prefix, " READ of a poisoned line"}, 1'b1);
    end
  endtask
endclass

// READ and FLUSH ignore the request's poison bit. A WRITE with poison set and
// an empty mask poisons a cached line, and on a miss sends WSTRB 0 with
// WUSER 1, which poisons memory without changing a byte.
class request_poison_bits_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t uncached = fresh_line(s);
      line_t cached = fresh_line(s);
      line_t empty_miss = fresh_line(s);
      line_t empty_clean_miss = fresh_line(s);
      lam_host_req_t req = '0;
      lam_probe probe;
      lam_probe flush;
      logic [DATA_W-1:0] old_data;

      req = read_req(uncached);
      req.poison = 1'b1;
      probe = issue(0, req);
      wait_quiet();
      expect_rsp(probe, ST_OK, 0, "READ miss with poison set");

      void'(issue(1, fetch_add_req(cached, 0, 1)));
      wait_quiet();
      req = read_req(cached);
      req.poison = 1'b1;
      probe = issue(2, req);
      req = flush_of(cached);
      req.poison = 1'b1;
      flush = issue(3, req);
      wait_quiet();
      expect_rsp(probe, ST_OK, 0, "READ hit with poison set");
      expect_rsp(flush, ST_OK, 0, "FLUSH with poison set");
      check(records_of(cached, TR_WRITEBACK) == 1 && monitor.line(cached).w.size() == 1
            && monitor.line(cached).w[0].user == 1'b0,
            $sformatf("line 0x%0h: FLUSH with poison set did not write the line once with WUSER 0", cached));

      probe = issue(4, write_req(cached, random_data(), '0, 1'b1));
      wait_quiet();
      expect_rsp(probe, ST_OK, 0, "empty WRITE hit with poison set");
      probe = issue(5, read_req(cached));
      wait_quiet();
      expect_rsp(probe, ST_OK, 1, "READ after an empty poisoning WRITE hit");

      env.mem.touch(empty_miss);
      old_data = env.mem.image_data[empty_miss];
      probe = issue(6, write_req(empty_miss, random_data(), '0, 1'b1));
      wait_quiet();
      expect_rsp(probe, ST_OK, 0, "empty WRITE miss with poison set");
      check(monitor.line(empty_miss).w.size() == 1 && monitor.line(empty_miss).w[0].user == 1'b1,
            $sformatf("line 0x%0h: empty poisoning WRITE miss not sent once with WUSER 1", empty_miss));
      check(env.mem.image_poison[empty_miss] && env.mem.image_data[empty_miss] == old_data,
            $sformatf("line 0x%0h: memory after an empty poisoning WRITE miss: poison %b, data %s", empty_miss,
                      env.mem.image_poison[empty_miss],
                      env.mem.image_data[empty_miss] == old_data ? "kept" : "changed"));
      probe = issue(7, read_req(empty_miss));
      wait_quiet();
      expect_rsp(probe, ST_OK, 1, "READ after an empty poisoning WRITE miss");

      env.mem.touch(empty_clean_miss);
      old_data = env.mem.image_data[empty_clean_miss];
      probe = issue(0, write_req(empty_clean_miss, random_data(), '0));
      wait_quiet();
      expect_rsp(probe, ST_OK, 0, "empty WRITE miss");
      check(!env.mem.image_poison[empty_clean_miss] && env.mem.image_data[empty_clean_miss] == old_data,
            $sformatf("line 0x%0h: memory changed by an empty WRITE miss", empty_clean_miss));
    end
  endtask
endclass

// Each request that must make a Clean line Dirty without changing its value
// (an empty WRITE, a failing CAS, a min or max that keeps the old value, an
// empty posted op, a SWAP of the same value) is followed by a FLUSH, whose
// walk must write the line again. A READ, and a fetching or posted op on a
// poisoned line, leave it Clean, and the FLUSH writes nothing.
class dirty_without_change_test extends lam_spec_test;
  task automatic one_case(string name, int unsigned kind, bit dirty, bit poisoned = 1'b0);
    line_t line = fresh_line(kind % 2);
    lam_probe reader;
    lam_probe flush;
    lam_host_req_t req = '0;
    logic [63:0] element;
    int unsigned writebacks;

    if (poisoned) env.mem.preload(line, random_data(), 1'b1);
    void'(issue(0, fetch_add_req(line, 0, 1)));
    wait_quiet();
    flush = issue(0, flush_of(line));
    wait_quiet();
    expect_rsp(flush, ST_OK, 0, {name, ", first FLUSH"});
    writebacks = records_of(line, TR_WRITEBACK);
    check(writebacks == 1, $sformatf("%s: first FLUSH wrote line 0x%0h %0d times", name, line, writebacks));
    reader = issue(1, read_req(line));
    wait_quiet();
    element = reader.rsp.data[64+:64];

    case (kind)
      0: req = write_req(line, random_data(), '0);
      1: req = write_req(line, random_data(), '0, 1'b1);
      2: req = atomic_req(OP_CAS, ET_U64, line, 1, 128'(~element), 128'(element + 1));
      3: req = atomic_req(OP_FETCH_MIN, ET_U64, line, 1, 128'(64'hFFFF_FFFF_FFFF_FFFF));
      4: req = atomic_req(OP_FETCH_MAX, ET_U64, line, 1, 128'(0));
      5: req = atomic_req(OP_SWAP, ET_U64, line, 1, 128'(element));
      6: req = atomic_req(OP_FETCH_ADD, ET_U64, line, 1, 128'(0));
      7: req = request(OP_ADD_P, ET_U32, addr_of(line), '0, random_data());
      8: req = request(OP_MIN_P, ET_S8, addr_of(line), '0, random_data());
      9: req = request(OP_FADD_P, ET_F32, addr_of(line), '0, random_data());
      10: req = request(OP_FADD_P, ET_F64, addr_of(line), '0, random_data());
      11: req = read_req(line);
      12: req = fetch_add_req(line, 2, 5);
      13: req = request(OP_ADD_P, ET_U64, addr_of(line), '1, random_data());
      default: req = fadd_req(line, ET_F32, 64'(F32_ONE));
    endcase
    void'(issue(2, req));
    wait_quiet();
    flush = issue(3, flush_of(line));
    wait_quiet();
    expect_rsp(flush, ST_OK, 0, {name, ", second FLUSH"});
    check(records_of(line, TR_WRITEBACK) - writebacks == int'(dirty),
          $sformatf("%s: second FLUSH wrote line 0x%0h %0d times, %0d expected", name, line,
                    records_of(line, TR_WRITEBACK) - writebacks, dirty));
  endtask

  virtual task run();
    begin_spec();
    one_case("empty WRITE", 0, 1'b1);
    one_case("empty WRITE with poison", 1, 1'b1);
    one_case("failing CAS", 2, 1'b1);
    one_case("FETCH_MIN keeping the old value", 3, 1'b1);
    one_case("FETCH_MAX keeping the old value", 4, 1'b1);
    one_case("SWAP of the same value", 5, 1'b1);
    one_case("FETCH_ADD of zero", 6, 1'b1);
    one_case("empty ADD_P", 7, 1'b1);
    one_case("empty MIN_P", 8, 1'b1);
    one_case("empty FADD_P.F32", 9, 1'b1);
    one_case("empty FADD_P.F64", 10, 1'b1);
    one_case("READ", 11, 1'b0);
    one_case("READ of a poisoned line", 11, 1'b0, 1'b1);
    one_case("FETCH_ADD on a poisoned line", 12, 1'b0, 1'b1);
    one_case("ADD_P on a poisoned line", 13, 1'b0, 1'b1);
    one_case("FADD_P.F32 on a poisoned line", 14, 1'b0, 1'b1);
    one_case("empty WRITE on a poisoned line", 0, 1'b1, 1'b1);
  endtask
endclass

// A FLUSH with PA[51:41] not zero has the decode error in both halves: a
// TR_FLUSH record with ST_DECODE_ERR in each slice, one count in request and
// decode_err of each slice, ERR_LOG 0 with the host and full address, and a
// response with poison and flags 0. A FLUSH of length zero writes nothing
// and is counted once per slice too.
class flush_decode_error_test extends lam_spec_test;
  task automatic counters(output logic [APB_DATA_W-1:0] values[NUM_SLICES][2]);
    wait_quiet();
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_counter(s, 0, values[s][0]);
      read_counter(s, 1, values[s][1]);
    end
  endtask

  task automatic one_flush(lam_host_req_t req, int unsigned host, lam_status_e status);
    logic [APB_DATA_W-1:0] earlier[NUM_SLICES][2];
    logic [APB_DATA_W-1:0] after[NUM_SLICES][2];
    logic [APB_DATA_W-1:0] value;
    lam_probe flush;
    int unsigned first;
    int unsigned seen[NUM_SLICES];
    string name = $sformatf("FLUSH of 0x%0h length %0d", req.addr, req.data[63:0]);

    write_reg(REG_ERR_LOG, 32'h1);
    write_reg(REG_IRQ_STATUS, 32'hFF);
    counters(earlier);
    first = flush_records.size();
    flush = issue(host, req);
    wait_quiet();
    counters(after);

    expect_rsp(flush, status, 0, name);
    check(flush.rsp.flags == 0, $sformatf("%s: flags %b", name, flush.rsp.flags));
    for (int i = first; i < flush_records.size(); i++) begin
      lam_trace_t rec = flush_records[i];
      if (rec.host != host || rec.tag != flush.req.tag) continue;
      seen[flush_slices[i]]++;
      check(rec.status == status && rec.op == OP_FLUSH && rec.etype == req.etype && rec.line == line_of(req.addr)
            && !rec.miss && !rec.poison && rec.flags == 0,
            $sformatf("%s: slice %0d TR_FLUSH has %s op %s etype %s line 0x%0h miss %b poison %b flags %b", name,
                      flush_slices[i], rec.status.name(), rec.op.name(), rec.etype.name(), rec.line, rec.miss,
                      rec.poison, rec.flags));
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      check(seen[s] == 1, $sformatf("%s: %0d TR_FLUSH records in slice %0d", name, seen[s], s));
      check(after[s][0] - earlier[s][0] == 1,
            $sformatf("%s: request counter of slice %0d rose by %0d", name, s, after[s][0] - earlier[s][0]));
      check(after[s][1] - earlier[s][1] == (status == ST_DECODE_ERR),
            $sformatf("%s: decode_err counter of slice %0d rose by %0d", name, s, after[s][1] - earlier[s][1]));
    end

    read_reg(REG_IRQ_STATUS, value);
    check(value[0] == (status == ST_DECODE_ERR), $sformatf("%s: IRQ_STATUS 0x%0h", name, value));
    read_reg(REG_ERR_LOG, value);
    check(value[0] == (status == ST_DECODE_ERR), $sformatf("%s: ERR_LOG 0 VALID %0d", name, value[0]));
    if (status == ST_DECODE_ERR) begin
      read_reg(REG_ERR_LOG + 4, value);
      check(value == host, $sformatf("%s: ERR_LOG 0 HOST %0d, expected %0d", name, value, host));
      read_reg(REG_ERR_LOG + 8, value);
      check(value == req.addr[31:0], $sformatf("%s: ERR_LOG 0 ADDR_LO 0x%0h", name, value));
      read_reg(REG_ERR_LOG + 12, value);
      check(value == 32'(req.addr[51:32]), $sformatf("%s: ERR_LOG 0 ADDR_HI 0x%0h", name, value));
    end
  endtask

  virtual task run();
    begin_spec();
    for (int s = 0; s < NUM_SLICES; s++) begin
      lam_host_req_t req = flush_of(fresh_line(s));
      req.addr[5:0] = 6'h24;
      req.addr[41 + 5 * s] = 1'b1;
      req.poison = s;
      one_flush(req, 5 + s, ST_DECODE_ERR);
      req = flush_of(fresh_line(s), 0);
      one_flush(req, 2 + s, ST_OK);
      req = flush_of(fresh_line(s), 64'hFFFF_FFFF_FFFF_FFFF);
      req.addr[51] = 1'b1;
      one_flush(req, 7, ST_DECODE_ERR);
    end
  endtask
endclass

// The walks of two hosts' FLUSHes over one dirty line: the first walk writes
// it and takes its sticky flags, the second finds it Clean, writes nothing
// and answers with flags 0, but only after the first walk's write response.
class two_flushes_one_line_test extends lam_spec_test;
  localparam int unsigned SlowWrite = 150;

  virtual task run();
    begin_spec();
    for (int offset = 0; offset <= 12; offset++) begin
      line_t line = fresh_line(offset % 2);
      lam_probe first;
      lam_probe second;
      lam_probe written;
      lam_probe other;
      int unsigned writebacks;
      lam_line_history history;
      lam_trace_t rec;

      void'(issue(0, uniform_write(line, F64_MAX)));
      wait_quiet();
      void'(issue(1, fetch_add_req(line, 7, 0, ET_U64)));
      wait_quiet();
      void'(issue(1, fadd_req(line, ET_F64, F64_MAX, 2)));
      wait_quiet();
      writebacks = records_of(line, TR_WRITEBACK);

      env.mem.write_extra_latency = SlowWrite;
      first = issue(2, flush_of(line));
      second = issue(3, flush_of(line), offset);
      wait_quiet();
      env.mem.write_extra_latency = 0;

      history = monitor.line(line);
      expect_rsp(first, ST_OK, 0, "first FLUSH");
      expect_rsp(second, ST_OK, 0, "second FLUSH");
      check(records_of(line, TR_WRITEBACK) - writebacks == 1,
            $sformatf("line 0x%0h: two FLUSHes wrote it %0d times, once expected", line,
                      records_of(line, TR_WRITEBACK) - writebacks));
      if (records_of(line, TR_WRITEBACK) - writebacks != 1 || history.b.size() == 0) continue;
      foreach (history.records[i]) if (history.records[i].kind == TR_WRITEBACK) rec = history.records[i];
      written = rec.host == 2 ? first : second;
      other = rec.host == 2 ? second : first;
      check(rec.host inside {2, 3} && rec.op == OP_FLUSH,
            $sformatf("line 0x%0h: walk writeback carries host %0d op %s", line, rec.host, rec.op.name()));
      check(written.rsp.flags == 5'b00101 && other.rsp.flags == 0,
            $sformatf("line 0x%0h: flags %b for the FLUSH that wrote the line, %b for the other", line,
                      written.rsp.flags, other.rsp.flags));
      check(other.response_cycle > history.b[history.b.size()-1].cycle,
            $sformatf("line 0x%0h: host %0d FLUSH answered at %0d, before the other walk's write response at %0d",
                      line, other.host, other.response_cycle, history.b[history.b.size()-1].cycle));
      note("second FLUSH accepted after the first", int'(second.accept_cycle - first.accept_cycle));
    end
  endtask
endclass

// A register write in the cycle in which the block updates the same register.
// The update cycle of a decode error is found first, by reads in repeated
// identical trials, then the write is placed before, in and after it.
class register_races_test extends lam_spec_test;
  localparam int unsigned Lead = 12;  // cycles from the trial start to the error's accept
  localparam int unsigned Window = 48;
  longint unsigned last_accept;

  // one decode error accepted at a known edge, one APB access at lead + offset
  task automatic trial(int unsigned host, int offset, bit write, logic [APB_ADDR_W-1:0] addr,
                       logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                       output lam_host_req_t sent, input int unsigned slice = 0);
    longint unsigned accept;
    lam_probe probe;
    wait_quiet();
    step();
    accept = now() + Lead;
    last_accept = accept;
    sent = decode_error_req(slice);
    irq_first = 0;
    probe = issue_at(host, sent, accept);
    apb_at(accept + longint'(offset), write, addr, wdata, rdata);
    wait_quiet();
    check(probe.accept_cycle == accept, $sformatf("decode error accepted at %0d, %0d planned", probe.accept_cycle,
                                                  accept));
  endtask

  // first offset whose read sees the update, minus one, is the update's edge
  task automatic find_update(string name, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] mask,
                             logic [APB_ADDR_W-1:0] clear_addr, logic [APB_DATA_W-1:0] clear_value,
                             output int update, input int unsigned slice = 0);
    logic [APB_DATA_W-1:0] earlier;
    logic [APB_DATA_W-1:0] value;
    lam_host_req_t sent = '0;
    update = -1;
    for (int offset = -2; offset < int'(Window); offset++) begin
      if (clear_addr != 0 || clear_value != 0) write_reg(clear_addr, clear_value);
      read_now(addr, earlier);
      trial(1, offset, 1'b0, addr, '0, value, sent, slice);
      if ((value & mask) != (earlier & mask)) begin
        update = offset - 1;
        break;
      end
    end
    check(update >= 0, $sformatf("%s: no update seen within %0d cycles of the accept", name, Window));
    $display("%s: updated at accept + %0d", name, update);
  endtask

  virtual task run();
    int update;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] base;
    lam_host_req_t sent = '0;
    logic [APB_ADDR_W-1:0] counter = counter_addr(0, 1);

    begin_spec();

    // counter written in the cycle its event arrives
    find_update("decode_err counter", counter, '1, 0, 0, update);
    if (update >= 0) begin
      for (int k = -2; k <= 2; k++) begin
        logic [APB_DATA_W-1:0] written = 32'h5A00_0000 + 32'(k + 2) * 32'h100;
        trial(1, update + k, 1'b1, counter, written, value, sent);
        read_now(counter, value);
        check(value == written + (k < 0),
              $sformatf("decode_err counter written %0d cycles after its event: 0x%0h, expected 0x%0h", k, value,
                        written + (k < 0)));
      end
    end

    // IRQ_STATUS cleared in the cycle a new error of its class arrives
    write_reg(REG_IRQ_ENABLE, 32'h1);
    find_update("IRQ_STATUS", REG_IRQ_STATUS, 32'h1, REG_IRQ_STATUS, 32'hFF, update);
    if (update >= 0) begin
      check(irq_first == last_accept + update + 1,
            $sformatf("irq first high at accept + %0d, IRQ_STATUS set at accept + %0d", longint'(irq_first) - longint'(last_accept),
                      update));
      for (int k = -1; k <= 1; k++) begin
        write_reg(REG_IRQ_STATUS, 32'hFF);
        read_now(REG_IRQ_STATUS, base);
        check(base == 0, $sformatf("IRQ_STATUS 0x%0h after clearing", base));
        trial(1, update + k, 1'b1, REG_IRQ_STATUS, 32'h1, value, sent);
        read_now(REG_IRQ_STATUS, value);
        check(value[0] == (k <= 0),
              $sformatf("IRQ_STATUS cleared %0d cycles after a decode error arrived: bit 0 reads %0d, expected %0d",
                        k, value[0], k <= 0));
        check(env.ctl.irq == (k <= 0), $sformatf("irq %b after the clear %0d cycles from the error", env.ctl.irq, k));
      end
    end
    write_reg(REG_IRQ_ENABLE, 32'h0);
    write_reg(REG_IRQ_STATUS, 32'hFF);

    // ERR_LOG cleared in the cycle a new error of its class arrives
    find_update("ERR_LOG 0 VALID", REG_ERR_LOG, 32'h1, REG_ERR_LOG, 32'h1, update);
    if (update >= 0) begin
      for (int k = -1; k <= 1; k++) begin
        lam_host_req_t old = decode_error_req(1, 47);
        write_reg(REG_ERR_LOG, 32'h1);
        send(6, old);
        read_now(REG_ERR_LOG + 4, base);
        check(base == 6, $sformatf("ERR_LOG 0 HOST %0d after an error of host 6", base));
        trial(2, update + k, 1'b1, REG_ERR_LOG, 32'h1, value, sent);
        read_now(REG_ERR_LOG, value);
        check(value[0] == (k <= 0),
              $sformatf("ERR_LOG 0 cleared %0d cycles after a decode error arrived: VALID %0d, expected %0d", k,
                        value[0], k <= 0));
        if (k <= 0) begin
          read_reg(REG_ERR_LOG + 4, value);
          check(value == 2, $sformatf("ERR_LOG 0 cleared %0d cycles after the error: HOST %0d, expected 2", k,
                                      value));
          read_reg(REG_ERR_LOG + 8, value);
          check(value == sent.addr[31:0], $sformatf("ERR_LOG 0 cleared %0d cycles after the error: ADDR_LO 0x%0h, expected 0x%0h",
                                                    k, value, sent.addr[31:0]));
        end
      end
    end

    // both slices report an error of one class, in one cycle or one apart
    if (update >= 0) begin
      int other;
      find_update("ERR_LOG 0 VALID from slice 1", REG_ERR_LOG, 32'h1, REG_ERR_LOG, 32'h1, other, 1);
      for (int k = -1; other >= 0 && k <= 1; k++) begin
        longint unsigned accept;
        lam_probe first;
        lam_probe second;
        wait_quiet();
        write_reg(REG_ERR_LOG, 32'h1);
        wait_quiet();
        step();
        accept = now() + Lead + 2;
        // slice 1's error arrives k cycles after slice 0's
        first = issue_at(4, decode_error_req(0), accept);
        second = issue_at(5, decode_error_req(1), accept + longint'(update - other + k));
        wait_quiet();
        check(second.accept_cycle - first.accept_cycle == longint'(update - other + k),
              $sformatf("errors accepted %0d cycles apart, %0d planned", second.accept_cycle - first.accept_cycle,
                        update - other + k));
        read_reg(REG_ERR_LOG + 4, value);
        check(value == (k < 0 ? 5 : 4),
              $sformatf("slice 1's error %0d cycles after slice 0's: ERR_LOG 0 HOST %0d, expected %0d", k, value,
                        k < 0 ? 5 : 4));
      end
    end
  endtask
endclass

// An APB access started while the extent table is cleared after reset waits
// for the clear and then reads STATUS[0] as 1. RREADY and BREADY are low in
// reset and rise at the third edge after release.
class apb_during_clear_test extends lam_spec_test;
  virtual task run();
    logic [APB_DATA_W-1:0] value;
    bit ready_seen[NUM_SLICES][2][8];
    longint unsigned done;
    longint delay;

    lam_probe probes[NUM_SLICES];
    begin_spec();
    void'(issue(0, fetch_add_req(fresh_line(0), 0, 1)));
    void'(issue(1, decode_error_req(1)));
    write_reg(REG_IRQ_ENABLE, 32'hFF);
    wait_quiet();
    check(env.ctl.irq, "irq low with a decode error pending and enabled");

    env.reset(16);
    monitor.reset();
    fork
      for (int edge_number = 1; edge_number <= 8; edge_number++) begin
        @(posedge env.ctl.clk);
        foreach (env.mem.vif[s]) begin
          ready_seen[s][0][edge_number-1] = env.mem.vif[s].rready;
          ready_seen[s][1][edge_number-1] = env.mem.vif[s].bready;
        end
      end
      begin
        env.apb.read(REG_STATUS, value);
        done = env.cycle;
      end
    join
    delay = longint'(done) - 1 - longint'(env.release_cycle);
    check(delay >= 2048 && delay <= 2064,
          $sformatf("APB read started in the clear completed %0d cycles after release, 2048 to 2064 expected", delay));
    check(value == 32'h1, $sformatf("STATUS 0x%0h at the end of the clear, 0x1 expected", value));
    foreach (ready_seen[s]) begin
      for (int channel = 0; channel < 2; channel++) begin
        string name = $sformatf("%s of slice %0d", channel ? "BREADY" : "RREADY", s);
        for (int e = 0; e < 8; e++)
          check(ready_seen[s][channel][e] == (e >= 3),
                $sformatf("%s sampled %b at edge %0d after release, high expected from the edge after the third",
                          name, ready_seen[s][channel][e], e + 1));
      end
    end
    env.wait_ready();

    // reset values, extents closed, sequence numbers from 0
    check(!env.ctl.irq, "irq high after reset");
    read_reg(REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%0h after reset", value));
    read_reg(REG_IRQ_ENABLE, value);
    check(value == 0, $sformatf("IRQ_ENABLE 0x%0h after reset", value));
    read_reg(REG_ERR_LOG, value);
    check(value == 0, $sformatf("ERR_LOG 0 VALID 0x%0h after reset", value));
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_reg(s ? REG_FFLAGS1 : REG_FFLAGS0, value);
      check(value == 0, $sformatf("FFLAGS%0d 0x%0h after reset", s, value));
      for (int i = 0; i < NUM_EVENTS; i++) begin
        read_counter(s, i, value);
        check(value == 0, $sformatf("counter %0d of slice %0d reads 0x%0h after reset", i, s, value));
      end
    end
    read_reg(REG_EXTENT, value);
    check(value == 0, $sformatf("EXTENT 0 reads 0x%0h after reset", value));
    probes[0] = issue(2, read_req(fresh_line(0)));
    wait_quiet();
    expect_rsp(probes[0], ST_ACCESS_ERR, 0, "extent closed by reset");
    open_extents(0, 1);
    probes[1] = issue(0, fetch_add_req(fresh_line(1), 0, 1));
    wait_quiet();
    expect_rsp(probes[1], ST_OK, 0, "first request of slice 1 after reset");
    foreach (probes[s])
      check(probes[s].traced && probes[s].rec.seq == 0,
            $sformatf("first request of slice %0d after reset has seq %0d", s, probes[s].rec.seq));
  endtask
endclass

// FETCH_MIN and FETCH_MAX on F32 and F64 with special values stored in the
// line: a stored NaN gives the canonical NaN, a stored sNaN raises nv, and
// -0 is below +0. The model checks every response and the stored result.
class fp_minmax_stored_operand_test extends lam_spec_test;
  virtual task run();
    logic [63:0] f64_stored[] = '{64'h7FF8_0000_0000_0000, 64'h7FF0_0000_0000_0001, 64'h8000_0000_0000_0000,
                                 64'h0, 64'h7FF0_0000_0000_0000, 64'hFFF0_0000_0000_0000, 64'h0000_0000_0000_0001,
                                 64'hFFF8_0000_0000_1234};
    logic [31:0] f32_stored[] = '{32'h7FC0_0000, 32'h7F80_0001, 32'h8000_0000, 32'h0, 32'h7F80_0000, 32'hFF80_0000,
                                 32'h0000_0001, 32'hFFC0_1234};
    logic [63:0] f64_operands[] = '{64'h3FF0_0000_0000_0000, 64'h0, 64'h8000_0000_0000_0000, 64'h7FF8_0000_0000_0000};
    logic [31:0] f32_operands[] = '{32'h3F80_0000, 32'h0, 32'h8000_0000, 32'h7F80_0001};
    begin_spec();
    foreach (f64_operands[o]) begin
      for (int op = 0; op < 2; op++) begin
        line_t line = fresh_line((o + op) % 2);
        logic [DATA_W-1:0] data = '0;
        foreach (f64_stored[e]) data[64*e+:64] = f64_stored[e];
        for (int e = 0; e < 8; e++) data[256+32*e+:32] = f32_stored[e];
        void'(issue(0, write_req(line, data)));
        wait_quiet();
        for (int e = 0; e < 4; e++)
          void'(issue(1, atomic_req(op ? OP_FETCH_MAX : OP_FETCH_MIN, ET_F64, line, e, 128'(f64_operands[o]))));
        for (int e = 0; e < 8; e++)
          void'(issue(2, atomic_req(op ? OP_FETCH_MAX : OP_FETCH_MIN, ET_F32, line, 8 + e, 128'(f32_operands[o]))));
        wait_quiet();
        void'(issue(3, read_req(line)));
        wait_quiet();
      end
    end
  endtask
endclass

// A FLUSH walk writeback fails once and its reissue poisons memory. The line
// stays cached and Dirty, so a READ hit returns it unpoisoned and a second
// FLUSH writes it again with WUSER 0. The sticky flags go to the first FLUSH.
class flush_writeback_redirty_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = fresh_line(variant % 2);
      lam_probe first;
      lam_probe reader;
      lam_probe second;
      int unsigned writes;

      void'(issue(0, uniform_write(line, F64_MAX)));
      wait_quiet();
      void'(issue(1, fadd_req(line, ET_F64, F64_MAX, 1)));
      wait_quiet();
      env.mem.write_err_lines[line] = 1;
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      first = issue(2, flush_of(line));
      wait_quiet();
      env.mem.decerr_permille = 0;
      expect_rsp(first, ST_MEM_ERR, 0, "FLUSH whose walk writeback failed once");
      check(first.rsp.flags == 5'b00101, $sformatf("line 0x%0h: first FLUSH flags %b, 00101 expected", line,
                                                   first.rsp.flags));
      check(env.mem.image_poison[line], $sformatf("line 0x%0h: memory not poisoned by the reissue", line));
      writes = monitor.line(line).w.size();

      if (variant % 2) begin
        reader = issue(3, read_req(line));
        wait_quiet();
        expect_rsp(reader, ST_OK, 0, "READ hit after the failed walk writeback");
        check(!reader.rec.miss, $sformatf("line 0x%0h: READ after the failed walk writeback missed", line));
      end
      second = issue(4, flush_of(line));
      wait_quiet();
      expect_rsp(second, ST_OK, 0, "second FLUSH");
      check(second.rsp.flags == 0, $sformatf("line 0x%0h: second FLUSH flags %b", line, second.rsp.flags));
      check(monitor.line(line).w.size() == writes + 1 && monitor.line(line).w[writes].user == 1'b0,
            $sformatf("line 0x%0h: second FLUSH sent %0d writes, one with WUSER 0 expected", line,
                      monitor.line(line).w.size() - writes));
      check(!env.mem.image_poison[line], $sformatf("line 0x%0h: memory still poisoned after the second FLUSH", line));
    end
  endtask
endclass

// Nine lines of one set: L0 to L7 fill ways 0 to 7, a FLUSH of L0 has its
// walk writeback held in memory, and a FETCH_ADD hit can make L0 Dirty
// behind it. READs of L1 to L7 leave the tree on way 0, and a FETCH_ADD
// miss to L8 then needs a victim while the walk writeback of L0 is in flight.
class lam_walk_victim_test extends lam_spec_test;
  localparam int unsigned HeldWrite = 400;  // extra cycles on the held write response of L0
  localparam int unsigned Spacing = 20;

  lam_probe flush;
  lam_probe hit;
  lam_probe miss;
  longint unsigned victim_record;  // first eviction record in the set after the miss

  task automatic issue_when(int unsigned host, lam_host_req_t req, longint unsigned cycle, output lam_probe probe);
    while (now() + 1 < cycle) step();
    probe = issue(host, req);
  endtask

  task automatic wait_record(line_t line, lam_trace_kind_e kind, int unsigned limit = 3000);
    int unsigned waited = 0;
    while (monitor.line(line).record_cycle(kind) == 0) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("line 0x%0h: no %s record after %0d cycles", line, kind.name(), limit));
        return;
      end
      step();
    end
  endtask

  // cycle of the write response that ends the line's first walk writeback
  function longint unsigned walk_end(line_t line, bit reissued);
    return event_cycle(line, "b", reissued);
  endfunction

  // eviction records of a line, as cycles
  function void evictions(line_t line, ref longint unsigned cycles[$]);
    lam_line_history history = monitor.line(line);
    cycles.delete();
    foreach (history.records[i])
      if (history.records[i].kind == TR_WRITEBACK && history.records[i].op == lam_op_e'(0))  // op 0 marks an eviction
        cycles.push_back(history.record_cycles[i]);
  endfunction

  // ways 0 to 7 in order
  task automatic fill_set(int unsigned slice, ref line_t lines[$]);
    int unsigned set;
    lam_probe probe;
    take_set(slice, set);
    lines.delete();
    for (int i = 0; i <= CACHE_WAYS; i++) lines.push_back(fresh_line(slice, set));
    for (int i = 0; i < CACHE_WAYS; i++) begin
      probe = issue(0, fetch_add_req(lines[i], 0, i + 1, ET_U64));
      wait_done(probe);
    end
  endtask

  // optional change of L0, tree back on way 0, then the miss
  task automatic steer_and_miss(ref line_t lines[$], input longint unsigned from, bit change);
    lam_probe probe;
    hit = null;
    if (change) issue_when(1, fetch_add_req(lines[0], 1, 5, ET_U64), from, hit);
    for (int i = 1; i < CACHE_WAYS; i++) issue_when(2, read_req(lines[i]), from + Spacing * i, probe);
    issue_when(4, fetch_add_req(lines[CACHE_WAYS], 0, 9, ET_U64), from + Spacing * CACHE_WAYS, miss);
    if (hit != null) wait_done(hit);
    wait_done(miss);
  endtask

  task automatic evict_during_walk(int unsigned slice, int unsigned gap, bit fail_first, bit change,
                                   ref line_t lines[$]);
    longint unsigned record;

    fill_set(slice, lines);

    // walk writeback of L0 held
    env.mem.write_extra_next[lines[0]] = HeldWrite;
    if (fail_first) env.mem.write_err_lines[lines[0]] = 1;
    flush = issue(3, flush_of(lines[0]));
    wait_record(lines[0], TR_WRITEBACK);
    record = monitor.line(lines[0]).record_cycle(TR_WRITEBACK);

    steer_and_miss(lines, record + gap, change);
    if (hit == null) return;
    check(hit.traced && !hit.rec.miss, $sformatf("line 0x%0h: FETCH_ADD after the walk writeback record missed",
                                                 lines[0]));
    if (hit.traced) note("change accepted after walk record", int'(hit.accept_cycle - record));
  endtask

  // The miss takes way 1, which the tree gives once way 0 is no candidate,
  // or it waits and takes way 0 after the walk writeback has its response.
  function void expect_victim(ref line_t lines[$], input bit reissued);
    longint unsigned ended = walk_end(lines[0], reissued);
    longint unsigned cycles[$];
    line_t taken;
    longint unsigned first = 0;

    evictions(lines[0], cycles);
    foreach (cycles[i])
      check(ended != 0 && cycles[i] > ended,
            $sformatf("line 0x%0h: eviction record at %0d, its walk writeback answered at %0d", lines[0], cycles[i],
                      ended));
    for (int w = 0; w < CACHE_WAYS; w++) begin
      evictions(lines[w], cycles);
      foreach (cycles[i]) begin
        if (cycles[i] < miss.accept_cycle || (first != 0 && cycles[i] >= first)) continue;
        first = cycles[i];
        taken = lines[w];
      end
    end
    victim_record = first;
    check(first != 0 && (taken == lines[1] || (taken == lines[0] && first > ended)),
          $sformatf("line 0x%0h: miss in the set evicted line 0x%0h at %0d, line 0x%0h or line 0x%0h after %0d expected",
                    lines[CACHE_WAYS], taken, first, lines[1], lines[0], ended));
    if (ended != 0 && miss.accepted) note("miss accepted before walk response", int'(ended - miss.accept_cycle));
  endfunction

  // After its failed walk attempt L0 is still cached and Dirty, so a READ
  // hits and the next FLUSH of L0 writes it once, unpoisoned.
  task automatic expect_redirtied(ref line_t lines[$]);
    lam_probe reader;
    lam_probe last;
    int unsigned writes;

    reader = issue(7, read_req(lines[0]));
    wait_quiet();
    expect_rsp(reader, ST_OK, 0, "READ of L0");
    check(reader.traced && !reader.rec.miss,
          $sformatf("line 0x%0h: READ after its failed walk writeback missed", lines[0]));
    writes = count_of(lines[0], "w");
    last = issue(3, flush_of(lines[0]));
    wait_quiet();
    expect_rsp(last, ST_OK, 0, "FLUSH of L0 after the failure");
    check(count_of(lines[0], "w") == writes + 1 && monitor.line(lines[0]).w[writes].user == 1'b0,
          $sformatf("line 0x%0h: FLUSH after the failure sent %0d writes, one with WUSER 0 expected", lines[0],
                    count_of(lines[0], "w") - writes));
  endtask
endclass

// A miss needs a victim in a set whose LRU way holds a Dirty line with a
// FLUSH walk writeback in flight. That way is no candidate until the walk
// writeback has its response.
class flush_writeback_victim_test extends lam_walk_victim_test;
  virtual task run();
    line_t lines[$];
    begin_spec();
    env.mem.set_answer_cycles(6, 6);
    for (int variant = 0; variant < 4; variant++) begin
      evict_during_walk(variant % 2, variant < 2 ? 2 : 5, 1'b0, 1'b1, lines);
      wait_quiet();
      expect_rsp(flush, ST_OK, 0, "FLUSH of L0");
      expect_rsp(miss, ST_OK, 0, "miss to L8");
      expect_victim(lines, 1'b0);
    end
    require_some("change accepted after walk record", 2, 5, 4);
    require_some("miss accepted before walk response", 1, HeldWrite, 4);
  endtask
endclass

// As flush_writeback_victim, with the first attempt of L0's walk writeback
// answered SLVERR after a FLUSH of L8 has written L8 back. In variants 0 to
// 3 a FETCH_ADD hit makes L0 Dirty during the first attempt. A second FLUSH
// of L8 then writes nothing, so the failure made no other line Dirty, and a
// READ hit on L0 shows that L0 is still cached. Variants 4 to 7 have no hit,
// so L0 is Clean when the attempt fails. Its READ hits and its next FLUSH
// writes it with WUSER 0 while L8 stays Clean, so the failure made L0 Dirty
// and no other line.
class flush_writeback_redirty_other_test extends lam_walk_victim_test;
  localparam int unsigned OtherFlush = 60;  // from the miss to the FLUSH of L8

  virtual task run();
    line_t lines[$];
    begin_spec();
    env.mem.set_answer_cycles(6, 6);
    for (int variant = 0; variant < 8; variant++) begin
      line_t other;
      lam_probe other_flush;
      lam_probe again;
      int unsigned writes;
      int unsigned records;

      evict_during_walk(variant % 2, variant % 4 < 2 ? 2 : 5, 1'b1, variant < 4, lines);
      other = lines[CACHE_WAYS];
      issue_when(5, flush_of(other), miss.accept_cycle + OtherFlush, other_flush);
      wait_count(lines[0], "b", 1);
      if (count_of(other, "b") > 0)
        note("other walk response before failure", int'(event_cycle(lines[0], "b", 0) - event_cycle(other, "b",
                                                                                                   count_of(other, "b") - 1)));
      wait_quiet();
      env.mem.write_err_lines.delete(lines[0]);
      expect_rsp(flush, ST_MEM_ERR, 0, "FLUSH of L0, first attempt failed");
      expect_rsp(miss, ST_OK, 0, "miss to L8");
      expect_victim(lines, 1'b1);

      // L8 stays Clean
      writes = count_of(other, "aw");
      records = records_of(other, TR_WRITEBACK);
      again = issue(6, flush_of(other));
      wait_quiet();
      expect_rsp(again, ST_OK, 0, "second FLUSH of L8");
      check(count_of(other, "aw") == writes && records_of(other, TR_WRITEBACK) == records,
            $sformatf("line 0x%0h: %0d writes by a FLUSH of the Clean line", other, count_of(other, "aw") - writes));

      expect_redirtied(lines);
    end
    require_some("change accepted after walk record", 2, 5, 4);
    require_some("miss accepted before walk response", 1, HeldWrite, 8);
    require_some("other walk response before failure", 1, HeldWrite, 8);
  endtask
endclass

// As flush_writeback_victim, with the first attempt of L0's walk writeback
// answered SLVERR at normal latency and its reissue (WUSER 1) held in
// memory. The READs and the miss to L8 come after the failed response, so
// the miss needs a victim while the reissue is in flight, and L0 is no
// candidate until the reissue has its response. Variants 0 and 1 have no
// FETCH_ADD of L0, so L0 is Clean when the attempt fails, and the READ hit
// and the FLUSH that writes L0 afterwards show that the failure made it
// Dirty. Variants 2 and 3 make L0 Dirty by a hit after the failure.
class flush_reissue_victim_test extends lam_walk_victim_test;
  virtual task run();
    line_t lines[$];
    begin_spec();
    env.mem.set_answer_cycles(6, 6);
    for (int variant = 0; variant < 4; variant++) begin
      longint unsigned failed;
      longint unsigned ended;

      fill_set(variant % 2, lines);

      // first attempt fails at once, reissue held
      env.mem.write_err_lines[lines[0]] = 1;
      env.mem.write_extra_poisoned[lines[0]] = HeldWrite;
      flush = issue(3, flush_of(lines[0]));
      wait_count(lines[0], "b", 1);
      failed = event_cycle(lines[0], "b", 0);
      steer_and_miss(lines, failed + 2, variant >= 2);
      if (hit != null)
        check(hit.traced && !hit.rec.miss, $sformatf("line 0x%0h: FETCH_ADD after the failed attempt missed",
                                                     lines[0]));
      wait_quiet();
      env.mem.write_err_lines.delete(lines[0]);

      expect_rsp(flush, ST_MEM_ERR, 0, "FLUSH of L0, first attempt failed");
      expect_rsp(miss, ST_OK, 0, "miss to L8");
      check(monitor.line(lines[0]).b.size() == 2 && monitor.line(lines[0]).w[1].user,
            $sformatf("line 0x%0h: %0d write responses, a failed attempt and its reissue expected", lines[0],
                      monitor.line(lines[0]).b.size()));
      expect_victim(lines, 1'b1);
      ended = walk_end(lines[0], 1'b1);
      if (miss.accepted) note("miss accepted after failed response", int'(miss.accept_cycle) - int'(failed));
      if (victim_record != 0 && ended != 0)
        note("victim slot before reissue response", int'(ended) - (int'(victim_record) - int'(RECORD_LEAD)));

      expect_redirtied(lines);
    end
    require_some("miss accepted after failed response", 1, HeldWrite, 4);
    require_some("miss accepted before walk response", 1, HeldWrite, 4);
    require_some("victim slot before reissue response", 1, HeldWrite, 4);
  endtask
endclass

// An eviction writeback fails once before a FLUSH is accepted, and its
// reissue is still in flight when the FLUSH walk ends. The FLUSH waits for
// the reissue's response and answers ST_OK. The failure was answered before
// the FLUSH was accepted, and the line held a fetching op of another host and
// no posted op, so the failure flag of the FLUSH's host stays clear.
class flush_after_failed_eviction_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(45);
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned set;
      line_t line;
      line_t other;
      lam_probe fill;
      lam_probe flush;
      lam_line_history history;

      take_set(slice, set);
      line = fresh_line(slice, set);
      other = fresh_line(slice, set);
      pin_ways(slice, set);
      fill = issue(0, fetch_add_req(line, 1, 5));
      wait_done(fill);

      env.mem.write_err_lines[line] = 1;
      env.mem.write_extra_latency = 120;
      void'(issue(1, fetch_add_req(other, 0, 1)));
      wait_count(line, "b", 1);
      step(variant / 2);
      flush = issue(2, flush_of(variant / 2 < 2 ? line : fresh_line(slice)));
      wait_quiet();
      env.mem.write_extra_latency = 0;

      history = monitor.line(line);
      expect_rsp(flush, ST_OK, 0, "FLUSH after a failed eviction writeback");
      check(history.b.size() == 2 && history.b[0].resp[1] && !history.b[1].resp[1],
            $sformatf("line 0x%0h: %0d write responses, a failed one and its reissue expected", line, history.b.size()));
      if (history.b.size() == 2) begin
        check(flush.accept_cycle > history.b[0].cycle,
              $sformatf("line 0x%0h: FLUSH accepted at %0d, not after the failed response at %0d", line,
                        flush.accept_cycle, history.b[0].cycle));
        check(flush.response_cycle > history.b[1].cycle,
              $sformatf("line 0x%0h: FLUSH answered at %0d, before the reissue's response at %0d", line,
                        flush.response_cycle, history.b[1].cycle));
        note("reissue response after FLUSH accept", int'(history.b[1].cycle) - int'(flush.accept_cycle));
      end
    end
    require_some("reissue response after FLUSH accept", 40, 1000, 8);
  endtask
endclass

// Victims are counted whether Dirty or Clean, and taking an Invalid way is
// not. The writeback counter follows the TR_WRITEBACK records, so a Clean
// victim adds nothing to it.
class eviction_counter_test extends lam_spec_test;
  task automatic counts(int unsigned slice, line_t lines[$], output logic [APB_DATA_W-1:0] evictions,
                        output logic [APB_DATA_W-1:0] writebacks, output int unsigned records);
    wait_quiet();
    read_counter(slice, 6, evictions);
    read_counter(slice, 7, writebacks);
    records = 0;
    foreach (lines[i]) records += records_of(lines[i], TR_WRITEBACK);
  endtask

  virtual task run();
    int unsigned clean_victims;
    int unsigned dirty_victims;
    begin_spec();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned set;
      line_t lines[$];
      logic [APB_DATA_W-1:0] evictions[2];
      logic [APB_DATA_W-1:0] writebacks[2];
      int unsigned records[2];
      lam_probe flush;

      take_set(slice, set);
      for (int i = 0; i < CACHE_WAYS + 6; i++) lines.push_back(fresh_line(slice, set));
      counts(slice, lines, evictions[0], writebacks[0], records[0]);
      for (int i = 0; i < CACHE_WAYS; i++) begin
        void'(issue(i % NUM_HOSTS, fetch_add_req(lines[i], 0, 1)));
        wait_quiet();
      end
      counts(slice, lines, evictions[1], writebacks[1], records[1]);
      check(evictions[1] == evictions[0] && writebacks[1] == writebacks[0],
            $sformatf("slice %0d: filling %0d Invalid ways counted %0d evictions and %0d writebacks", slice,
                      CACHE_WAYS, evictions[1] - evictions[0], writebacks[1] - writebacks[0]));

      // every second line Clean, the others Dirty
      flush = issue(0, flush_of(lines[0], CACHE_WAYS * 4096 * 64));
      wait_quiet();
      expect_rsp(flush, ST_OK, 0, "FLUSH of the set");
      for (int i = 1; i < CACHE_WAYS; i += 2) void'(issue(i % NUM_HOSTS, fetch_add_req(lines[i], 1, 1)));
      counts(slice, lines, evictions[0], writebacks[0], records[0]);

      for (int i = CACHE_WAYS; i < lines.size(); i++) begin
        void'(issue(i % NUM_HOSTS, fetch_add_req(lines[i], 0, 1)));
        counts(slice, lines, evictions[1], writebacks[1], records[1]);
        check(evictions[1] - evictions[0] == 1,
              $sformatf("slice %0d: miss %0d to a full set counted %0d evictions", slice, i - CACHE_WAYS,
                        evictions[1] - evictions[0]));
        check(writebacks[1] - writebacks[0] == records[1] - records[0],
              $sformatf("slice %0d: miss %0d counted %0d writebacks with %0d writeback records", slice,
                        i - CACHE_WAYS, writebacks[1] - writebacks[0], records[1] - records[0]));
        if (records[1] == records[0]) clean_victims++;
        else dirty_victims++;
        evictions[0] = evictions[1];
        writebacks[0] = writebacks[1];
        records[0] = records[1];
      end
    end
    check(clean_victims > 0 && dirty_victims > 0,
          $sformatf("%0d Clean and %0d Dirty victims, some of each needed", clean_victims, dirty_victims));
  endtask
endclass

// FFLAGS cleared in the cycle an eviction's sticky flags arrive. Each trial
// fills a fresh set with lines that hold overflow flags, so the miss that
// follows evicts one of them. The update cycle is found by reads in repeated
// trials around the eviction's TR_WRITEBACK record.
class fflags_race_test extends lam_spec_test;
  localparam int unsigned Lead = 12;
  int unsigned slice_now;

  // returns the record's and the access's edge, relative to the miss's accept
  task automatic trial(int offset, bit write, output logic [APB_DATA_W-1:0] rdata, output int record);
    int unsigned set;
    line_t lines[$];
    line_t miss_line;
    longint unsigned accept;
    lam_probe miss;
    logic [APB_ADDR_W-1:0] fflags = slice_now ? REG_FFLAGS1 : REG_FFLAGS0;

    if (next_set[slice_now] >= sets()) slice_now ^= 1;
    fflags = slice_now ? REG_FFLAGS1 : REG_FFLAGS0;
    take_set(slice_now, set);
    for (int i = 0; i < CACHE_WAYS; i++) lines.push_back(fresh_line(slice_now, set));
    miss_line = fresh_line(slice_now, set);
    foreach (lines[i]) void'(issue(i % NUM_HOSTS, uniform_write(lines[i], F64_MAX)));
    wait_quiet();
    foreach (lines[i]) begin
      void'(issue(i % NUM_HOSTS, fadd_req(lines[i], ET_F64, F64_MAX, 1)));
      wait_quiet();
    end
    write_reg(fflags, 32'h1F);
    read_now(fflags, rdata);
    check(rdata == 0, $sformatf("FFLAGS%0d 0x%0h after clearing", slice_now, rdata));
    step();
    accept = now() + Lead;
    miss = issue_at(0, fetch_add_req(miss_line, 0, 1), accept);
    apb_at(accept + longint'(offset), write, fflags, 32'h1F, rdata);
    wait_quiet();
    check(miss.accept_cycle == accept, $sformatf("miss accepted at %0d, %0d planned", miss.accept_cycle, accept));
    record = -1;
    foreach (lines[i]) begin
      longint unsigned cycle = monitor.line(lines[i]).record_cycle(TR_WRITEBACK);
      if (cycle != 0) record = int'(cycle - accept);
    end
    check(record > 0, "no eviction writeback record");
  endtask

  virtual task run();
    logic [APB_DATA_W-1:0] value;
    int record;
    int update = -1;
    logic [APB_ADDR_W-1:0] fflags;
    begin_spec();

    trial(0, 1'b0, value, record);
    for (int offset = record - 4; record > 0 && offset <= record + 4; offset++) begin
      int seen;
      trial(offset, 1'b0, value, seen);
      check(seen == record, $sformatf("eviction record at accept + %0d, earlier at + %0d", seen, record));
      if (value[2:0] == 3'b101) begin
        update = offset - 1;
        break;
      end
    end
    check(update >= 0, "eviction flags not seen in FFLAGS within four cycles of the record");
    $display("FFLAGS: record at accept + %0d, updated at accept + %0d", record, update);
    if (update < 0) return;

    for (int k = -1; k <= 1; k++) begin
      int seen;
      trial(update + k, 1'b1, value, seen);
      fflags = slice_now ? REG_FFLAGS1 : REG_FFLAGS0;
      read_now(fflags, value);
      check(value == (k <= 0 ? 32'h5 : 32'h0),
            $sformatf("FFLAGS%0d cleared %0d cycles after the eviction's flags arrived: 0x%0h, expected 0x%0h",
                      slice_now, k, value, k <= 0 ? 32'h5 : 32'h0));
    end
  endtask
endclass

// A FLUSH of the whole pool writes the dirty lines of each slice in set
// order from set 0, and within a set lowest way first. Lines filled into a
// fresh set take its ways in fill order.
class flush_walk_order_test extends lam_spec_test;
  virtual task run();
    int unsigned sets_used[] = '{17, 3, 29, 8, 0, 12, 31, 21};
    line_t lines[NUM_SLICES][$];
    lam_probe flush;
    begin_spec();
    foreach (sets_used[i]) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int way = 0; way < 1 + i % 3; way++) begin
          line_t line = fresh_line(s, sets_used[i]);
          void'(issue(way, fetch_add_req(line, 0, 1)));
          wait_quiet();
          lines[s].push_back(line);
        end
      end
    end
    flush = issue(3, flush_req(make_line(0, 0, 0), 64'h0000_0200_0000_0000));
    wait_quiet();
    expect_rsp(flush, ST_OK, 0, "FLUSH of the pool");
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t order[$] = lines[s];
      order.sort() with (cache_set_of(item, cache_lines));
      // sort() is not stable in every simulator, so restore fill order within a set
      for (int i = 0; i < order.size(); i++) begin
        int unsigned count = 0;
        foreach (lines[s][j]) begin
          if (cache_set_of(lines[s][j], cache_lines) != cache_set_of(order[i], cache_lines)) continue;
          order[i + count] = lines[s][j];
          count++;
        end
        i += count - 1;
      end
      for (int i = 1; i < order.size(); i++) begin
        longint unsigned earlier_record = monitor.line(order[i-1]).record_cycle(TR_WRITEBACK);
        longint unsigned record = monitor.line(order[i]).record_cycle(TR_WRITEBACK);
        check(earlier_record != 0 && record > earlier_record,
              $sformatf("slice %0d: set %0d line 0x%0h written at %0d, set %0d line 0x%0h at %0d", s,
                        cache_set_of(order[i-1], cache_lines), order[i-1], earlier_record,
                        cache_set_of(order[i], cache_lines), order[i], record));
      end
    end
  endtask
endclass

// An extent write waits for the records of the requests already taken in,
// including a READ miss waiting for memory and a FLUSH waiting for its walk
// writeback, but not for the write response of a WRITE miss.
class extent_write_waits_test extends lam_spec_test;
  task automatic extent_write(int unsigned extent, output longint unsigned done);
    env.set_extent(extent, 8'hFF, 1'b1);
    done = now();
  endtask

  virtual task run();
    longint unsigned done;
    begin_spec();
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line = fresh_line(s);
      lam_probe probe;
      int unsigned first_flush;

      // READ miss held by slow memory
      set_latency(300);
      probe = issue(0, read_req(line));
      while (!probe.accepted) step();
      step(20);
      extent_write(5 + s, done);
      check(probe.traced && done >= probe.trace_cycle,
            $sformatf("slice %0d: extent write completed at %0d, before the READ miss record at %0d", s, done,
                      probe.trace_cycle));
      wait_quiet();

      // WRITE miss with a slow write response
      set_latency(30);
      env.mem.write_extra_latency = 300;
      line = fresh_line(s);
      probe = issue(1, write_req(line, random_data()));
      while (!probe.traced) step();
      step(5);
      extent_write(7 + s, done);
      wait_quiet();
      check(monitor.line(line).b.size() == 1 && done < monitor.line(line).b[0].cycle,
            $sformatf("slice %0d: extent write completed at %0d, after the WRITE miss response at %0d", s, done,
                      monitor.line(line).b.size() ? monitor.line(line).b[0].cycle : 0));

      // FLUSH whose walk writeback is slow
      line = fresh_line(s);
      void'(issue(2, fetch_add_req(line, 0, 1)));
      wait_quiet();
      first_flush = flush_records.size();
      probe = issue(3, flush_of(line));
      wait_count(line, "aw", 1);
      step(5);
      extent_write(9 + s, done);
      wait_quiet();
      env.mem.write_extra_latency = 0;
      check(flush_records.size() - first_flush == NUM_SLICES,
            $sformatf("slice %0d: %0d TR_FLUSH records", s, flush_records.size() - first_flush));
      for (int i = first_flush; i < flush_records.size(); i++)
        check(done >= flush_cycles[i], $sformatf("slice %0d: extent write completed at %0d, before the TR_FLUSH at %0d",
                                                  s, done, flush_cycles[i]));
    end
  endtask
endclass

// A host's second FLUSH waits in the port until its first FLUSH's response
// is valid, and holds the host's later requests behind it.
class flush_behind_flush_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(30);
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line = fresh_line(s);
      lam_probe first;
      lam_probe second;
      lam_probe later;

      void'(issue(0, fetch_add_req(line, 0, 1)));
      wait_quiet();
      env.mem.write_extra_latency = 200;
      first = issue(4, flush_of(line));
      second = issue(4, flush_of(fresh_line(1 - s)));
      later = issue(4, read_req(fresh_line(s)));
      wait_quiet();
      env.mem.write_extra_latency = 0;
      expect_rsp(first, ST_OK, 0, "first FLUSH");
      expect_rsp(second, ST_OK, 0, "second FLUSH");
      check(second.accept_cycle < first.response_cycle,
            $sformatf("slice %0d: second FLUSH accepted at %0d, only after the first answered at %0d", s,
                      second.accept_cycle, first.response_cycle));
      check(later.accept_cycle >= first.response_cycle,
            $sformatf("slice %0d: READ behind the second FLUSH accepted at %0d, before the first FLUSH answered at %0d",
                      s, later.accept_cycle, first.response_cycle));
    end
  endtask
endclass

// Every word of the error log reads its reset value 0 after a reset, HOST
// and ADDR too. Only a clear by software keeps them.
class err_log_reset_test extends lam_spec_test;
  virtual task run();
    lam_host_req_t errors[3];
    logic [APB_DATA_W-1:0] value;
    begin_spec();
    foreach (errors[c]) begin
      for (int word = 1; word < 4; word++) begin
        read_reg(REG_ERR_LOG + 16'(16 * c + 4 * word), value);
        check(value === 0, $sformatf("ERR_LOG %0d word %0d reads 0x%0h after the first reset, 0 expected", c, word,
                                     value));
      end
    end
    errors[0] = decode_error_req(1);
    errors[1] = read_req(make_line(1, 2, 3, 9));
    errors[2] = fetch_add_req(fresh_line(0), 1, 1, ET_S64);
    errors[2].addr[1:0] = 2'b10;
    foreach (errors[c]) void'(issue(5 + c, errors[c]));
    wait_quiet();
    foreach (errors[c]) begin
      read_reg(REG_ERR_LOG + 16'(16 * c + 4), value);
      check(value == 5 + c, $sformatf("ERR_LOG %0d HOST %0d before reset", c, value));
    end

    env.reset(16);
    monitor.reset();
    env.wait_ready();
    foreach (errors[c]) begin
      for (int word = 0; word < 4; word++) begin
        read_reg(REG_ERR_LOG + 16'(16 * c + 4 * word), value);
        check(value == 0, $sformatf("ERR_LOG %0d word %0d reads 0x%0h after reset, 0 expected", c, word, value));
      end
    end
    open_extents(0, 1);
  endtask
endclass

// Memory errors in the error log, counters and interrupt: a READ miss and a
// fill answered with an error (class 3) and a failing WRITE miss (class 4)
// log their requester and the line address << 6. A failed writeback attempt
// (class 5) raises irq by the fourth cycle after its B, and a second failure
// shows containment in STATUS from the third cycle after its B.
class memory_error_log_test extends lam_spec_test;
  task automatic expect_log(int unsigned cls, line_t line, int host, string name);
    logic [APB_DATA_W-1:0] value;
    logic [ADDR_W-1:0] addr = addr_of(line);
    read_reg(REG_ERR_LOG + 16'(16 * cls), value);
    check(value == 1, $sformatf("%s: ERR_LOG %0d VALID %0d", name, cls, value));
    if (host >= 0) begin
      read_reg(REG_ERR_LOG + 16'(16 * cls + 4), value);
      check(value == host, $sformatf("%s: ERR_LOG %0d HOST %0d, expected %0d", name, cls, value, host));
    end
    read_reg(REG_ERR_LOG + 16'(16 * cls + 8), value);
    check(value == addr[31:0], $sformatf("%s: ERR_LOG %0d ADDR_LO 0x%0h, expected 0x%0h", name, cls, value,
                                         addr[31:0]));
    read_reg(REG_ERR_LOG + 16'(16 * cls + 12), value);
    check(value == 32'(addr[51:32]), $sformatf("%s: ERR_LOG %0d ADDR_HI 0x%0h", name, cls, value));
    write_reg(REG_ERR_LOG + 16'(16 * cls), 32'h1);
  endtask

  task automatic expect_counter(int unsigned slice, int unsigned index, logic [APB_DATA_W-1:0] earlier,
                                int unsigned rise, string name);
    logic [APB_DATA_W-1:0] value;
    read_counter(slice, index, value);
    check(value - earlier == rise, $sformatf("%s: counter %0d of slice %0d rose by %0d, %0d expected", name, index,
                                             slice, value - earlier, rise));
  endtask

  virtual task run();
    begin_spec();
    set_latency(40);
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line;
      lam_host_req_t req = '0;
      lam_probe probe;
      logic [APB_DATA_W-1:0] counts[NUM_EVENTS];
      logic [APB_DATA_W-1:0] value;
      int unsigned set;
      longint unsigned b_cycle;

      write_reg(REG_IRQ_STATUS, 32'hFF);
      for (int c = 0; c < NUM_ERR_CLASSES; c++) write_reg(REG_ERR_LOG + 16'(16 * c), 32'h1);
      for (int i = 0; i < NUM_EVENTS; i++) read_counter(s, i, counts[i]);

      // READ miss
      line = fresh_line(s);
      env.mem.read_err_lines[line] = 1;
      probe = issue(6, read_req(line));
      wait_quiet();
      expect_rsp(probe, ST_MEM_ERR, 1, "READ miss error");
      expect_log(3, line, 6, "READ miss error");
      expect_counter(s, 13, counts[13], 1, "READ miss error");

      // fill of a FETCH_ADD at a nonzero offset
      line = fresh_line(s);
      env.mem.read_err_lines[line] = 1;
      probe = issue(2, fetch_add_req(line, 5, 1));
      wait_quiet();
      expect_rsp(probe, ST_MEM_ERR, 1, "fill error");
      expect_log(3, line, 2, "fill error");
      expect_counter(s, 13, counts[13], 2, "fill error");

      // WRITE miss with addr[5:0] set
      line = fresh_line(s);
      env.mem.write_err_lines[line] = 1;
      req = write_req(line, random_data());
      req.addr[5:0] = 6'h2C;
      probe = issue(3, req);
      wait_quiet();
      expect_rsp(probe, ST_MEM_ERR, 0, "WRITE miss error");
      expect_log(4, line, 3, "WRITE miss error");
      expect_counter(s, 14, counts[14], 1, "WRITE miss error");
      read_reg(REG_IRQ_STATUS, value);
      check(value == 32'h18, $sformatf("slice %0d: IRQ_STATUS 0x%0h after read and write errors, 0x18 expected", s,
                                       value));

      // eviction writeback failing once, then twice
      write_reg(REG_IRQ_ENABLE, 32'h20);
      for (int failures = 1; failures <= 2; failures++) begin
        line_t other;
        lam_probe fill;
        take_set(s, set);
        line = fresh_line(s, set);
        other = fresh_line(s, set);
        pin_ways(s, set);
        fill = issue(0, fetch_add_req(line, 1, 5));
        wait_done(fill);
        write_reg(REG_IRQ_STATUS, 32'hFF);
        irq_first = 0;
        env.mem.write_err_lines[line] = failures;
        void'(issue(1, fetch_add_req(other, 0, 1)));
        wait_count(line, "b", failures);
        if (failures == 2) begin
          b_cycle = event_cycle(line, "b", 1);
          apb_at(b_cycle + 3, 1'b0, REG_STATUS, '0, value);
          check(value[8+s], $sformatf("slice %0d: STATUS 0x%0h in the third cycle after the second failure", s, value));
        end
        step(5);
        b_cycle = event_cycle(line, "b", 0);
        check(irq_first != 0 && irq_first <= b_cycle + 4,
              $sformatf("slice %0d: irq first high %0d cycles after the failed writeback's B, by 4 expected", s,
                        irq_first == 0 ? -1 : longint'(irq_first) - longint'(b_cycle)));
        wait_quiet();
        expect_log(5, line, -1, $sformatf("writeback failing %0d times", failures));
        expect_counter(s, 15, counts[15], failures == 1 ? 1 : 3, "writeback errors");
        expect_counter(s, 16, counts[16], failures - 1, "containment");
      end
      write_reg(REG_IRQ_ENABLE, 32'h0);
      renew();
    end
  endtask
endclass

// APB access rules: PSTRB and PPROT are ignored and a write writes the whole
// register, a misaligned or unmapped offset gets PSLVERR and writes nothing,
// a read-only word ignores a write without error, a write takes effect at the
// end of its setup cycle, registers answer with no wait state and the extent
// window with 1 to 8.
class apb_access_rules_test extends lam_spec_test;
  // one access with the given strobes, from the next edge; returns the edge
  // that ended the setup cycle and the edge that completed it
  task automatic access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata, logic [3:0] strobes,
                        output logic [APB_DATA_W-1:0] rdata, output bit slverr, output longint unsigned setup,
                        output longint unsigned done);
    virtual lam_apb_if port = env.apb.vif;
    int unsigned edges = 0;
    while (env.apb.busy) step();
    env.apb.busy = 1'b1;
    @(negedge env.ctl.clk);
    port.psel = 1'b1;
    port.penable = 1'b0;
    port.pwrite = write;
    port.paddr = addr;
    port.pwdata = wdata;
    port.pstrb = strobes;
    port.pprot = 3'b111;
    setup = now() + 1;
    @(negedge env.ctl.clk);
    port.penable = 1'b1;
    do begin
      @(posedge env.ctl.clk);
      edges++;
    end while (!port.pready && edges < 100);
    done = setup + edges;
    rdata = port.prdata;
    slverr = port.pslverr;
    @(negedge env.ctl.clk);
    port.psel = 1'b0;
    port.penable = 1'b0;
    port.pstrb = '0;
    port.pprot = '0;
    env.apb.busy = 1'b0;
  endtask

  task automatic expect_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                               logic [3:0] strobes, bit error, string name, output logic [APB_DATA_W-1:0] rdata);
    bit slverr;
    longint unsigned setup;
    longint unsigned done;
    access(write, addr, wdata, strobes, rdata, slverr, setup, done);
    check(slverr == error, $sformatf("%s of 0x%04h: PSLVERR %b, %b expected", name, addr, slverr, error));
    if (error && !write) check(rdata == 0, $sformatf("%s of 0x%04h: reads 0x%0h with PSLVERR", name, addr, rdata));
    if (addr < REG_EXTENT || error)
      check(done == setup + 1, $sformatf("%s of 0x%04h: %0d wait states, none expected", name, addr,
                                         done - setup - 1));
    else if (!write)
      check(done >= setup + 2 && done <= setup + 9,
            $sformatf("%s of 0x%04h: %0d wait states, 1 to 8 expected", name, addr, done - setup - 1));
  endtask

  task automatic expect_value(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value, string name);
    logic [APB_DATA_W-1:0] data;
    expect_access(1'b0, addr, '0, 4'h0, 1'b0, name, data);
    check(data == value, $sformatf("%s: 0x%04h reads 0x%0h, 0x%0h expected", name, addr, data, value));
  endtask

  virtual task run();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] id;
    bit slverr;
    longint unsigned setup;
    longint unsigned done;
    lam_host_req_t error = '0;
    begin_spec();

    // strobes and protection ignored
    expect_access(1'b1, REG_IRQ_ENABLE, 32'hA5, 4'h0, 1'b0, "write with PSTRB 0", data);
    expect_value(REG_IRQ_ENABLE, 32'hA5, "IRQ_ENABLE after a write with PSTRB 0");
    expect_access(1'b1, REG_IRQ_ENABLE, 32'h5A, 4'h2, 1'b0, "write with PSTRB 2", data);
    expect_value(REG_IRQ_ENABLE, 32'h5A, "IRQ_ENABLE after a write with PSTRB 2");
    expect_access(1'b1, REG_EXTENT + 16'(4 * 3), 32'h1C3, 4'h2, 1'b0, "extent write with PSTRB 2", data);
    expect_value(REG_EXTENT + 16'(4 * 3), 32'h1C3, "EXTENT 3 after a write with PSTRB 2");
    expect_access(1'b1, counter_addr(1, 2), 32'h1234_5678, 4'h1, 1'b0, "counter write with PSTRB 1", data);
    expect_value(counter_addr(1, 2), 32'h1234_5678, "counter after a write with PSTRB 1");
    expect_access(1'b1, counter_addr(1, 2), 32'h0, 4'hF, 1'b0, "counter write", data);

    // misaligned and unmapped offsets
    expect_access(1'b1, REG_IRQ_ENABLE + 1, 32'hFF, 4'hF, 1'b1, "misaligned write", data);
    expect_access(1'b1, REG_IRQ_ENABLE + 2, 32'hFF, 4'hF, 1'b1, "misaligned write", data);
    expect_access(1'b1, REG_EXTENT + 16'(4 * 3) + 3, 32'h0, 4'hF, 1'b1, "misaligned extent write", data);
    expect_access(1'b1, counter_addr(0, 0) + 1, 32'h77, 4'hF, 1'b1, "misaligned counter write", data);
    expect_access(1'b0, REG_ID + 2, 32'h0, 4'h0, 1'b1, "misaligned read", data);
    expect_access(1'b0, REG_ERR_LOG + 16'(16 * NUM_ERR_CLASSES), 32'h0, 4'h0, 1'b1, "read past the error log", data);
    expect_access(1'b1, REG_ERR_LOG + 16'(16 * NUM_ERR_CLASSES), 32'h1, 4'hF, 1'b1, "write past the error log", data);
    expect_access(1'b0, 16'h0400, 32'h0, 4'h0, 1'b1, "read of 0x0400", data);
    expect_value(REG_IRQ_ENABLE, 32'h5A, "IRQ_ENABLE after misaligned writes");
    expect_value(REG_EXTENT + 16'(4 * 3), 32'h1C3, "EXTENT 3 after a misaligned write");
    expect_value(counter_addr(0, 0), 32'h0 + 0, "counter 0 after a misaligned write");

    // read-only words, with the error log holding a known record
    error = decode_error_req(0);
    void'(issue(1, error));
    wait_quiet();
    id = 32'h4C41_4D12;
    expect_access(1'b1, REG_ID, 32'h0, 4'hF, 1'b0, "write of ID", data);
    expect_access(1'b1, REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0, "write of STATUS", data);
    expect_access(1'b1, REG_ERR_LOG + 4, 32'h7, 4'hF, 1'b0, "write of ERR_LOG HOST", data);
    expect_access(1'b1, REG_ERR_LOG + 8, 32'hFFFF_FFFF, 4'hF, 1'b0, "write of ERR_LOG ADDR_LO", data);
    expect_value(REG_ID, id, "ID after a write");
    expect_value(REG_STATUS, 32'h1, "STATUS after a write");
    expect_value(REG_ERR_LOG + 4, 32'h1, "ERR_LOG 0 HOST after a write");
    expect_value(REG_ERR_LOG + 8, error.addr[31:0], "ERR_LOG 0 ADDR_LO after a write");

    // a write takes effect at the end of its setup cycle
    write_reg(REG_IRQ_ENABLE, 32'h0);
    irq_first = 0;
    access(1'b1, REG_IRQ_ENABLE, 32'h1, 4'hF, data, slverr, setup, done);
    step(2);
    check(irq_first == setup + 1, $sformatf("irq first high at edge %0d, the setup cycle of IRQ_ENABLE ended at %0d",
                                            irq_first, setup));
    write_reg(REG_IRQ_ENABLE, 32'h0);
    write_reg(REG_IRQ_STATUS, 32'hFF);
  endtask
endclass

// The fields of each record kind that the specification fixes: fold,
// eviction and walk writeback, fold-and-writeback, poison rewrite and FLUSH
// records, and a sequence number that rises by one for every request and
// FLUSH half taken in, intake errors included.
class trace_fields_test extends lam_spec_test;
  function lam_trace_t last_record(line_t line, lam_trace_kind_e kind);
    lam_line_history history = monitor.line(line);
    lam_trace_t rec = '0;
    foreach (history.records[i]) if (history.records[i].kind == kind) rec = history.records[i];
    return rec;
  endfunction

  function void expect_fields(lam_trace_t rec, lam_trace_kind_e kind, int unsigned host, logic [TAG_W-1:0] tag,
                              lam_op_e op, lam_etype_e etype, bit miss, int poison, string name);
    check(rec.kind == kind && rec.host == host && rec.tag == tag && rec.op == op && rec.etype == etype
          && rec.seq == 0 && rec.status == ST_OK && rec.miss == miss && (poison < 0 || rec.poison == 1'(poison)),
          $sformatf("%s: %s host %0d tag %0d op %s etype %s seq %0d status %s miss %b poison %b, expected %s host %0d tag %0d op %s etype %s seq 0 status ST_OK miss %b",
                    name, rec.kind.name(), rec.host, rec.tag, rec.op.name(), rec.etype.name(), rec.seq,
                    rec.status.name(), rec.miss, rec.poison, kind.name(), host, tag, op.name(), etype.name(), miss));
  endfunction

  virtual task run();
    begin_spec();
    set_latency(40);
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line;
      line_t other;
      lam_probe probe;
      lam_probe flush;
      lam_probe probes[$];
      int unsigned set;
      int unsigned first_flush;
      logic [SEQ_W-1:0] seq;

      // fold ahead of a READ
      if (env.sb.combine) begin
        line = fresh_line(s);
        void'(issue(0, fadd_req(line, ET_F32, 64'(F32_ONE))));
        wait_quiet();
        probe = issue(3, read_req(line));
        wait_quiet();
        expect_fields(last_record(line, TR_FOLD), TR_FOLD, 0, 0, OP_READ, ET_F32, 1'b0, 0, "fold");
      end

      // walk writeback, and the fold-and-writeback of an accumulating line
      line = fresh_line(s);
      void'(issue(0, fetch_add_req(line, 0, 1)));
      other = fresh_line(s);
      void'(issue(1, fadd_req(other, ET_F32, 64'(F32_ONE))));
      wait_quiet();
      flush = issue(5, flush_of(line));
      wait_quiet();
      expect_fields(last_record(line, TR_WRITEBACK), TR_WRITEBACK, 5, flush.req.tag, OP_FLUSH, ET_S8, 1'b1, 0,
                    "walk writeback");
      flush = issue(6, flush_of(other));
      wait_quiet();
      expect_fields(last_record(other, TR_WRITEBACK), TR_WRITEBACK, 6, flush.req.tag, OP_FLUSH, ET_S8, 1'b1, 0,
                    "fold-and-writeback");
      check(records_of(other, TR_FOLD) == 0, $sformatf("line 0x%0h: walk of an accumulating line emitted %0d fold records",
                                                      other, records_of(other, TR_FOLD)));

      // eviction writeback
      take_set(s, set);
      line = fresh_line(s, set);
      other = fresh_line(s, set);
      pin_ways(s, set);
      probe = issue(0, fetch_add_req(line, 1, 5));
      wait_done(probe);
      void'(issue(1, fetch_add_req(other, 0, 1)));
      wait_quiet();
      expect_fields(last_record(line, TR_WRITEBACK), TR_WRITEBACK, 0, 0, OP_READ, ET_S8, 1'b1, 0,
                    "eviction writeback");

      // poison rewrite
      line = fresh_line(s);
      env.mem.read_err_lines[line] = 1;
      probe = issue(4, read_req(line));
      wait_quiet();
      expect_fields(last_record(line, TR_POISON_WB), TR_POISON_WB, 4, probe.req.tag, OP_READ, ET_S8, 1'b1, 1,
                    "poison rewrite");
      check(last_record(line, TR_POISON_WB).flags == 0, "poison rewrite record with flags");

      // sequence numbers: READ, decode error, FLUSH, FETCH_ADD, one at a time
      line = fresh_line(s);
      first_flush = flush_records.size();
      probes.push_back(issue(2, read_req(line)));
      wait_quiet();
      probes.push_back(issue(2, decode_error_req(s)));
      wait_quiet();
      flush = issue(2, flush_of(line));
      wait_quiet();
      probes.push_back(issue(2, fetch_add_req(line, 0, 1)));
      wait_quiet();
      seq = probes[0].rec.seq;
      check(probes[1].rec.seq == SEQ_W'(seq + 1) && probes[2].rec.seq == SEQ_W'(seq + 3),
            $sformatf("slice %0d: sequence numbers %0d, %0d (decode error), FLUSH, %0d", s, probes[0].rec.seq,
                      probes[1].rec.seq, probes[2].rec.seq));
      for (int i = first_flush; i < flush_records.size(); i++) begin
        if (flush_slices[i] == s)
          check(flush_records[i].seq == SEQ_W'(seq + 2),
                $sformatf("slice %0d: FLUSH half seq %0d, %0d expected", s, flush_records[i].seq, SEQ_W'(seq + 2)));
      end
      check(!probes[1].rec.miss, "intake error record with miss 1");
    end
  endtask
endclass

// Waiters of every kind behind a fill that fails: the line is cached Dirty
// and poisoned, a partial WRITE keeps the poison and a full WRITE clears it.
class fill_error_write_waiters_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = fresh_line(variant % 2);
      lam_probe probes[$];
      env.mem.read_err_lines[line] = 1;
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      probes.push_back(issue(0, variant % 2 ? request(OP_ADD_P, ET_U16, addr_of(line), '1, random_data())
                                            : fetch_add_req(line, 2, 1)));
      probes.push_back(issue(1, write_req(line, random_data(), 64'h0000_FFFF_0000_00FF), 1));
      probes.push_back(issue(2, read_req(line), 1));
      probes.push_back(issue(3, fetch_add_req(line, 4, 3), 1));
      probes.push_back(issue(4, write_req(line, random_data()), 2));
      probes.push_back(issue(5, read_req(line), 2));
      probes.push_back(issue(6, atomic_req(OP_CAS, ET_U32, line, 3, '0, 128'h7), 2));
      probes.push_back(issue(7, read_req(line), 3));
      wait_quiet();
      env.mem.decerr_permille = 0;
      expect_rsp(probes[0], ST_MEM_ERR, 1, "owner of the failed fill");
      expect_rsp(probes[1], ST_OK, 0, "partial WRITE waiter");
      expect_rsp(probes[2], ST_OK, 1, "READ after the partial WRITE");
      expect_rsp(probes[3], ST_OK, 1, "FETCH_ADD on the poisoned line");
      expect_rsp(probes[4], ST_OK, 0, "full WRITE waiter");
      expect_rsp(probes[5], ST_OK, 0, "READ after the full WRITE");
      expect_rsp(probes[7], ST_OK, 0, "READ after the CAS");
    end
  endtask
endclass

// A poison rewrite whose first attempt fails is reissued with the same ID and
// WUSER 1, and the waiters on the line read it only after the reissue's
// response, poisoned.
class poison_rewrite_retry_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = fresh_line(variant % 2);
      lam_probe probes[$];
      lam_line_history history;
      env.mem.read_err_lines[line] = 1;
      env.mem.write_err_lines[line] = 1;
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      probes.push_back(issue(0, read_req(line)));
      probes.push_back(issue(1, read_req(line), 2));
      probes.push_back(issue(2, fetch_add_req(line, 1, 1), 2));
      probes.push_back(issue(3, write_req(line, random_data(), 64'hFF00), 3));
      probes.push_back(issue(4, read_req(line), 3));
      wait_quiet();
      env.mem.decerr_permille = 0;
      history = monitor.line(line);
      expect_rsp(probes[0], ST_MEM_ERR, 1, "READ miss error");
      expect_rsp(probes[1], ST_OK, 1, "READ waiter");
      expect_rsp(probes[2], ST_OK, 1, "FETCH_ADD waiter");
      expect_rsp(probes[3], ST_OK, 0, "partial WRITE waiter");
      expect_rsp(probes[4], ST_OK, 1, "READ after the partial WRITE");
      check(history.b.size() >= 2 && history.b[0].resp[1] && !history.b[1].resp[1],
            $sformatf("line 0x%0h: poison rewrite and its reissue not seen", line));
      if (history.b.size() >= 2)
        for (int i = 1; i < probes.size(); i++)
          check(probes[i].trace_cycle > history.b[1].cycle,
                $sformatf("line 0x%0h: waiter %0d took effect at %0d, before the reissued rewrite answered at %0d",
                          line, i, probes[i].trace_cycle, history.b[1].cycle));
    end
  endtask
endclass

// Eight hosts send errors of one class to one slice in the same cycle. The
// slice takes them in one a cycle, counts each, and the error log keeps the
// first one taken in. A counter at 0xFFFFFFFF wraps to 0.
class error_bursts_test extends lam_spec_test;
  virtual task run();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] earlier;
    begin_spec();
    for (int s = 0; s < NUM_SLICES; s++) begin
      lam_probe probes[NUM_HOSTS];
      longint unsigned accept;
      int first = -1;
      write_reg(REG_ERR_LOG, 32'h1);
      read_now(counter_addr(s, 1), earlier);
      step();
      accept = now() + 4;
      foreach (probes[h]) probes[h] = issue_at(h, decode_error_req(s), accept);
      wait_quiet();
      foreach (probes[h]) begin
        check(probes[h].accept_cycle == accept, $sformatf("host %0d error accepted at %0d, %0d planned", h,
                                                          probes[h].accept_cycle, accept));
        expect_rsp(probes[h], ST_DECODE_ERR, 0, "burst");
        if (first < 0 || SEQ_W'(probes[h].rec.seq - probes[first].rec.seq) > (1 << (SEQ_W - 1))) first = h;
      end
      read_counter(s, 1, value);
      check(value - earlier == NUM_HOSTS, $sformatf("slice %0d: decode_err counter rose by %0d, %0d expected", s,
                                                    value - earlier, NUM_HOSTS));
      read_reg(REG_ERR_LOG + 4, value);
      check(value == first, $sformatf("slice %0d: ERR_LOG 0 HOST %0d, the first taken in was host %0d", s, value,
                                      first));
      read_reg(REG_ERR_LOG + 8, value);
      check(value == probes[first].req.addr[31:0], $sformatf("slice %0d: ERR_LOG 0 ADDR_LO 0x%0h", s, value));

      write_reg(counter_addr(s, 1), 32'hFFFF_FFFF);
      void'(issue(0, decode_error_req(s)));
      read_now(counter_addr(s, 1), value);
      check(value == 0, $sformatf("slice %0d: decode_err counter at 0xFFFFFFFF reads 0x%0h after one more", s, value));
    end
  endtask
endclass

// FLUSH ranges at their edges: a range that ends on a line boundary, one that
// reaches one byte into the next line, lengths that pass the top of the pool
// or 2^64 (covering every line from addr up), and length zero.
class flush_range_edges_test extends lam_spec_test;
  line_t dirty[$];

  task automatic make_dirty(line_t lines[$]);
    dirty = lines;
    foreach (lines[i]) void'(issue(i % NUM_HOSTS, fetch_add_req(lines[i], 0, 1)));
    wait_quiet();
  endtask

  // FLUSH of [addr, addr + length), then each line written or not
  task automatic expect_flush(logic [ADDR_W-1:0] addr, logic [63:0] length, bit written[$], string name);
    int unsigned earlier[$];
    lam_probe flush;
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr, '0, random_data());
    req.data[63:0] = length;
    foreach (dirty[i]) earlier.push_back(records_of(dirty[i], TR_WRITEBACK));
    flush = issue(0, req);
    wait_quiet();
    expect_rsp(flush, ST_OK, 0, name);
    foreach (dirty[i])
      check(records_of(dirty[i], TR_WRITEBACK) - earlier[i] == int'(written[i]),
            $sformatf("%s (addr 0x%0h length 0x%0h): line 0x%0h written %0d times, %0d expected", name, addr, length,
                      dirty[i], records_of(dirty[i], TR_WRITEBACK) - earlier[i], written[i]));
  endtask

  virtual task run();
    line_t base = make_line(0, 5, 16'h0123, 3);
    line_t top = {LINE_ADDR_W{1'b1}};
    line_t lines[$];
    logic [ADDR_W-1:0] start_addr;
    begin_spec();
    open_extents(3, 1);
    open_extents(8191, 1);
    lines = '{base - 1, base, base + 1, base + 2, top - 1, top};

    // end on a line boundary, then one byte past it
    make_dirty(lines);
    start_addr = addr_of(base, 6'h20);
    expect_flush(start_addr, 64'h20, '{0, 1, 0, 0, 0, 0}, "range ending on a line boundary");
    make_dirty(lines);
    expect_flush(start_addr, 64'h21, '{0, 1, 1, 0, 0, 0}, "range one byte into the next line");
    make_dirty(lines);
    expect_flush(start_addr, 64'h0, '{0, 0, 0, 0, 0, 0}, "length zero");
    expect_flush(addr_of(base - 1), 64'h100, '{1, 1, 1, 1, 0, 0}, "four lines");

    // lengths past the top of the pool and past 2^64
    make_dirty(lines);
    expect_flush(start_addr, 64'h0000_0200_0000_0000, '{0, 1, 1, 1, 1, 1}, "length 2^41");
    make_dirty(lines);
    expect_flush(start_addr, 64'hFFFF_FFFF_FFFF_FFFF, '{0, 1, 1, 1, 1, 1}, "length 2^64 - 1");
    make_dirty(lines);
    expect_flush(start_addr, 64'hFFFF_FFFF_FFFF_FFE1, '{0, 1, 1, 1, 1, 1}, "end past 2^64");
    make_dirty(lines);
    expect_flush(addr_of(top, 6'h3F), 64'hFFFF_FFFF_FFFF_FFFF, '{0, 0, 0, 0, 0, 1}, "last byte of the pool");
    expect_flush(addr_of(top - 1), 64'h40, '{0, 0, 0, 0, 1, 0}, "second to last line");
  endtask
endclass

// A FLUSH completes only after every posted op that its host sent before it
// has entered its line, whatever the line's address. The posted ops miss on
// slow fills, and the FLUSH covers other lines of either slice.
class flush_waits_posted_elsewhere_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    for (int variant = 0; variant < 4; variant++) begin
      line_t posted_line = fresh_line(variant % 2);
      line_t flushed = fresh_line(variant / 2);
      lam_probe posted;
      lam_probe flush;
      set_latency(300);
      posted = issue(3, variant % 2 ? fadd_req(posted_line, ET_F64, F64_ONE)
                                    : request(OP_ADD_P, ET_U32, addr_of(posted_line), '1, random_data()));
      flush = issue(3, flush_of(flushed), variant);
      wait_quiet();
      set_latency(30);
      expect_rsp(posted, ST_OK, 0, "posted op on a slow fill");
      expect_rsp(flush, ST_OK, 0, "FLUSH of another line");
      check(posted.traced && flush.response_cycle > posted.trace_cycle,
            $sformatf("FLUSH of line 0x%0h answered at %0d, before the posted op to line 0x%0h entered it at %0d",
                      flushed, flush.response_cycle, posted_line, posted.trace_cycle));
    end
  endtask
endclass

// Two FLUSHes over one line with a posted op between their walks: the first
// walk writes the line and takes its flags, the posted op makes it Dirty
// again while that write is in flight, and the second walk writes it again
// with the new flags, after the first write's response.
class flush_rewrite_between_walks_test extends lam_spec_test;
  virtual task run();
    begin_spec();
    set_latency(30);
    for (int gap = 0; gap <= 40; gap += 4) begin
      line_t line = fresh_line((gap / 4) % 2);
      lam_probe first;
      lam_probe posted;
      lam_probe second;
      lam_line_history history;
      int unsigned writebacks;

      void'(issue(0, uniform_write(line, F64_MAX)));
      wait_quiet();
      void'(issue(1, fadd_req(line, ET_F64, F64_MAX, 1)));
      wait_quiet();
      writebacks = records_of(line, TR_WRITEBACK);
      env.mem.write_extra_latency = 100;
      first = issue(2, flush_of(line));
      // the largest finite value plus 2^-52 is inexact only
      posted = issue(3, fadd_req(line, ET_F64, 64'h3CB0_0000_0000_0000, 4), gap);
      second = issue(4, flush_of(line), gap + 2);
      wait_quiet();
      env.mem.write_extra_latency = 0;

      history = monitor.line(line);
      expect_rsp(first, ST_OK, 0, "first FLUSH");
      expect_rsp(second, ST_OK, 0, "second FLUSH");
      if (posted.trace_cycle < history.record_cycle(TR_WRITEBACK, writebacks)) begin
        note("posted op before the first walk", 1);
        continue;
      end
      note("posted op between the walks", 1);
      check(records_of(line, TR_WRITEBACK) - writebacks == 2,
            $sformatf("line 0x%0h: %0d walk writebacks, two expected", line, records_of(line, TR_WRITEBACK) - writebacks));
      check(first.rsp.flags == 5'b00101, $sformatf("line 0x%0h: first FLUSH flags %b, 00101 expected", line,
                                                   first.rsp.flags));
      if (history.aw.size() >= 2 && history.b.size() >= 2)
        check(history.aw[history.aw.size()-1].cycle > history.b[history.b.size()-2].cycle,
              $sformatf("line 0x%0h: second walk writeback sent before the first answered", line));
    end
    require_some("posted op between the walks", 1, 1, 3);
  endtask
endclass

// The packed payloads and codes of the package against the tables of the
// specification: widths, each field's bits, and the enumeration codes.
class payload_layouts_test extends lam_spec_test;
  function void expect_bits(string name, int width, int expected);
    check(width == expected, $sformatf("%s is %0d bits, %0d expected", name, width, expected));
  endfunction

  // the field set to ones alone must cover exactly bits [high:low]
  function void expect_field(string name, logic [1023:0] packed_value, int high, int low);
    logic [1023:0] expected = '0;
    for (int i = low; i <= high; i++) expected[i] = 1'b1;
    check(packed_value === expected, $sformatf("%s is not at [%0d:%0d]", name, high, low));
  endfunction

  virtual task run();
    lam_host_req_t req = '0;
    lam_host_rsp_t rsp;
    lam_trace_t rec;
    lam_axi_ax_t ax;
    lam_axi_w_t w;
    lam_axi_b_t b;
    lam_axi_r_t r;
    start();

    expect_bits("lam_host_req_t", $bits(lam_host_req_t), 646);
    expect_bits("lam_host_rsp_t", $bits(lam_host_rsp_t), 534);
    expect_bits("lam_trace_t", $bits(lam_trace_t), 91);
    expect_bits("lam_axi_ax_t", $bits(lam_axi_ax_t), 60);
    expect_bits("lam_axi_w_t", $bits(lam_axi_w_t), 578);
    expect_bits("lam_axi_b_t", $bits(lam_axi_b_t), 8);
    expect_bits("lam_axi_r_t", $bits(lam_axi_r_t), 522);
    expect_bits("lam_slice_evt_t", NUM_EVENTS, 26);

    req = '0; req.pair = 1'b1; expect_field("req.pair", 1024'(req), 645, 645);
    req = '0; req.op = lam_op_e'('1); expect_field("req.op", 1024'(req), 644, 641);
    req = '0; req.etype = lam_etype_e'('1); expect_field("req.etype", 1024'(req), 640, 637);
    req = '0; req.addr = '1; expect_field("req.addr", 1024'(req), 636, 585);
    req = '0; req.tag = '1; expect_field("req.tag", 1024'(req), 584, 577);
    req = '0; req.poison = 1'b1; expect_field("req.poison", 1024'(req), 576, 576);
    req = '0; req.mask = '1; expect_field("req.mask", 1024'(req), 575, 512);
    req = '0; req.data = '1; expect_field("req.data", 1024'(req), 511, 0);

    rsp = '0; rsp.pair = 1'b1; expect_field("rsp.pair", 1024'(rsp), 533, 533);
    rsp = '0; rsp.half = 1'b1; expect_field("rsp.half", 1024'(rsp), 532, 532);
    rsp = '0; rsp.applied = 1'b1; expect_field("rsp.applied", 1024'(rsp), 531, 531);
    rsp = '0; rsp.tag = '1; expect_field("rsp.tag", 1024'(rsp), 530, 523);
    rsp = '0; rsp.status = lam_status_e'('1); expect_field("rsp.status", 1024'(rsp), 522, 520);
    rsp = '0; rsp.poison = 1'b1; expect_field("rsp.poison", 1024'(rsp), 519, 519);
    rsp = '0; rsp.match = 1'b1; expect_field("rsp.match", 1024'(rsp), 518, 518);
    rsp = '0; rsp.grant = 1'b1; expect_field("rsp.grant", 1024'(rsp), 517, 517);
    rsp = '0; rsp.flags = '1; expect_field("rsp.flags", 1024'(rsp), 516, 512);
    rsp = '0; rsp.data = '1; expect_field("rsp.data", 1024'(rsp), 511, 0);

    rec = '0; rec.pair = 1'b1; expect_field("trace.pair", 1024'(rec), 90, 90);
    rec = '0; rec.pair_entry = '1; expect_field("trace.pair_entry", 1024'(rec), 89, 85);
    rec = '0; rec.applied = 1'b1; expect_field("trace.applied", 1024'(rec), 84, 84);
    rec = '0; rec.kind = lam_trace_kind_e'('1); expect_field("trace.kind", 1024'(rec), 83, 81);
    rec = '0; rec.host = '1; expect_field("trace.host", 1024'(rec), 80, 78);
    rec = '0; rec.tag = '1; expect_field("trace.tag", 1024'(rec), 77, 70);
    rec = '0; rec.op = lam_op_e'('1); expect_field("trace.op", 1024'(rec), 69, 66);
    rec = '0; rec.etype = lam_etype_e'('1); expect_field("trace.etype", 1024'(rec), 65, 62);
    rec = '0; rec.line = '1; expect_field("trace.line", 1024'(rec), 61, 27);
    rec = '0; rec.seq = '1; expect_field("trace.seq", 1024'(rec), 26, 11);
    rec = '0; rec.status = lam_status_e'('1); expect_field("trace.status", 1024'(rec), 10, 8);
    rec = '0; rec.miss = 1'b1; expect_field("trace.miss", 1024'(rec), 7, 7);
    rec = '0; rec.poison = 1'b1; expect_field("trace.poison", 1024'(rec), 6, 6);
    rec = '0; rec.grant = 1'b1; expect_field("trace.grant", 1024'(rec), 5, 5);
    rec = '0; rec.flags = '1; expect_field("trace.flags", 1024'(rec), 4, 0);

    ax = '0; ax.id = '1; expect_field("ax.id", 1024'(ax), 59, 54);
    ax = '0; ax.addr = '1; expect_field("ax.addr", 1024'(ax), 53, 13);
    ax = '0; ax.len = '1; expect_field("ax.len", 1024'(ax), 12, 5);
    ax = '0; ax.size = '1; expect_field("ax.size", 1024'(ax), 4, 2);
    ax = '0; ax.burst = '1; expect_field("ax.burst", 1024'(ax), 1, 0);
    w = '0; w.data = '1; expect_field("w.data", 1024'(w), 577, 66);
    w = '0; w.strb = '1; expect_field("w.strb", 1024'(w), 65, 2);
    w = '0; w.last = 1'b1; expect_field("w.last", 1024'(w), 1, 1);
    w = '0; w.user = 1'b1; expect_field("w.user", 1024'(w), 0, 0);
    b = '0; b.id = '1; expect_field("b.id", 1024'(b), 7, 2);
    b = '0; b.resp = '1; expect_field("b.resp", 1024'(b), 1, 0);
    r = '0; r.id = '1; expect_field("r.id", 1024'(r), 521, 516);
    r = '0; r.data = '1; expect_field("r.data", 1024'(r), 515, 4);
    r = '0; r.resp = '1; expect_field("r.resp", 1024'(r), 3, 2);
    r = '0; r.last = 1'b1; expect_field("r.last", 1024'(r), 1, 1);
    r = '0; r.user = 1'b1; expect_field("r.user", 1024'(r), 0, 0);

    check(OP_READ == 0 && OP_WRITE == 1 && OP_FETCH_ADD == 2 && OP_FETCH_FADD == 3 && OP_SWAP == 4
          && OP_FETCH_MIN == 5 && OP_FETCH_MAX == 6 && OP_CAS == 7 && OP_ADD_P == 8 && OP_MIN_P == 9
          && OP_MAX_P == 10 && OP_FADD_P == 11 && OP_FLUSH == 12 && OP_READ_S == 13 && OP_EVICT == 14,
          "opcode values differ from the opcode table");
    check(ET_S8 == 0 && ET_S16 == 1 && ET_S32 == 2 && ET_S64 == 3 && ET_U8 == 4 && ET_U16 == 5 && ET_U32 == 6
          && ET_U64 == 7 && ET_F16 == 8 && ET_BF16 == 9 && ET_F32 == 10 && ET_F64 == 11 && ET_B128 == 12,
          "element type values differ from the type table");
    check(ST_OK == 0 && ST_DECODE_ERR == 1 && ST_ACCESS_ERR == 2 && ST_REQUEST_ERR == 3 && ST_MEM_ERR == 4
          && ST_RETRY == 5 && ST_NOT_APPLIED == 6,
          "status values differ from the status table");
    check(TR_OP == 0 && TR_FOLD == 1 && TR_WRITEBACK == 2 && TR_FLUSH == 3 && TR_POISON_WB == 4 && TR_PROBE == 5,
          "trace kind values differ from the record kinds");
    check(ERR_DECODE == 0 && ERR_ACCESS == 1 && ERR_REQUEST == 2 && ERR_MEM_READ == 3 && ERR_MEM_WRITE == 4
          && ERR_WRITEBACK == 5 && ERR_ECC_CORR == 6 && ERR_ECC_UNCORR == 7 && ERR_BI_TIMEOUT == 8
          && ERR_BI_STRAY == 9, "error class values differ from the classes");
  endtask
endclass

// A miss that finds every way of its set Filling waits. If it waits 64 cycles
// it raises one set hold, counted in set_hold, and if the fills end sooner
// it raises none.
class set_hold_counter_test extends lam_spec_test;
  virtual task run();
    int unsigned hold_cycles[] = '{400, 30, 600};
    begin_spec();
    foreach (hold_cycles[v]) begin
      int unsigned slice = v % 2;
      int unsigned set;
      line_t lines[$];
      lam_probe miss;
      logic [APB_DATA_W-1:0] earlier;
      logic [APB_DATA_W-1:0] value;

      take_set(slice, set);
      for (int i = 0; i < CACHE_WAYS + 1; i++) lines.push_back(fresh_line(slice, set));
      read_now(counter_addr(slice, 10), earlier);
      set_latency(hold_cycles[v]);
      for (int i = 0; i < CACHE_WAYS; i++) void'(issue(i, fetch_add_req(lines[i], 0, 1)));
      for (int i = 0; i < CACHE_WAYS; i++) wait_count(lines[i], "ar", 1);
      set_latency(30);
      miss = issue(0, fetch_add_req(lines[CACHE_WAYS], 0, 1));
      wait_quiet();
      expect_rsp(miss, ST_OK, 0, "miss to a set of Filling ways");
      read_counter(slice, 10, value);
      check(value - earlier == (hold_cycles[v] > 100),
            $sformatf("slice %0d: fills held %0d cycles, set_hold rose by %0d, %0d expected", slice, hold_cycles[v],
                      value - earlier, hold_cycles[v] > 100));
    end
  endtask
endclass

function automatic lam_test create_spec_test(string name);
  case (name)
    "fold_triggers": begin fold_triggers_test t = new(); return t; end
    "request_poison_bits": begin request_poison_bits_test t = new(); return t; end
    "dirty_without_change": begin dirty_without_change_test t = new(); return t; end
    "flush_decode_error": begin flush_decode_error_test t = new(); return t; end
    "two_flushes_one_line": begin two_flushes_one_line_test t = new(); return t; end
    "register_races": begin register_races_test t = new(); return t; end
    "apb_during_clear": begin apb_during_clear_test t = new(); return t; end
    "fp_minmax_stored_operand": begin fp_minmax_stored_operand_test t = new(); return t; end
    "flush_writeback_redirty": begin flush_writeback_redirty_test t = new(); return t; end
    "flush_writeback_victim": begin flush_writeback_victim_test t = new(); return t; end
    "flush_writeback_redirty_other": begin flush_writeback_redirty_other_test t = new(); return t; end
    "flush_reissue_victim": begin flush_reissue_victim_test t = new(); return t; end
    "flush_after_failed_eviction": begin flush_after_failed_eviction_test t = new(); return t; end
    "eviction_counter": begin eviction_counter_test t = new(); return t; end
    "fflags_race": begin fflags_race_test t = new(); return t; end
    "flush_walk_order": begin flush_walk_order_test t = new(); return t; end
    "extent_write_waits": begin extent_write_waits_test t = new(); return t; end
    "flush_behind_flush": begin flush_behind_flush_test t = new(); return t; end
    "err_log_reset": begin err_log_reset_test t = new(); return t; end
    "memory_error_log": begin memory_error_log_test t = new(); return t; end
    "apb_access_rules": begin apb_access_rules_test t = new(); return t; end
    "trace_fields": begin trace_fields_test t = new(); return t; end
    "fill_error_write_waiters": begin fill_error_write_waiters_test t = new(); return t; end
    "poison_rewrite_retry": begin poison_rewrite_retry_test t = new(); return t; end
    "error_bursts": begin error_bursts_test t = new(); return t; end
    "flush_range_edges": begin flush_range_edges_test t = new(); return t; end
    "flush_waits_posted_elsewhere": begin flush_waits_posted_elsewhere_test t = new(); return t; end
    "flush_rewrite_between_walks": begin flush_rewrite_between_walks_test t = new(); return t; end
    "payload_layouts": begin payload_layouts_test t = new(); return t; end
    "set_hold_counter": begin set_hold_counter_test t = new(); return t; end
    default: return null;
  endcase
endfunction
