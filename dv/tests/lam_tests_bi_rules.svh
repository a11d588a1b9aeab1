// BACK-INVALIDATION RULES AT EXACT CYCLES

// Shared steps of the tests below. Cycles are monitor cycles. On an idle
// engine a changing operation accepted in cycle A requests its BIs in cycle
// A + 5, its first BI is valid in cycle A + 9 and a timeout is taken in cycle
// A + T + 7.
class lam_bi_rules_test extends lam_bi_test;
  localparam int unsigned BiRequestDelay = 5;
  localparam int unsigned BiValidDelay = 9;
  localparam int unsigned TimeoutTaken = 2;  // cycles after the BI request plus T
  localparam int unsigned UnrespDelay = 3;  // timeout to the first read that sees BI_UNRESP
  localparam int unsigned TimeoutDelay = 4;  // timeout to bi_timeout, class 8 and irq
  localparam int unsigned StrayDelay = 5;  // BI_ACK transfer to bi_stray and class 9
  localparam int unsigned SentDelay = 3;  // BI first valid to bi_sent
  localparam int unsigned RecallDelay = 2;  // recall's BI request to recall
  localparam int unsigned FoldCounter = 8;
  localparam int unsigned StrayIndex = 99;  // lock entry that no BI of the tests uses at a stray
  localparam int unsigned AckToRecord = 16;  // a BI_ACK to the change's record, at least

  bit irq_during[longint unsigned];
  int unsigned next_rules_set = 1000;

  // PORT WATCH
  // bi_valid and bi_ack_ready are low while rst_n is low, and bi_ack_ready
  // is high from the fourth edge after release with LAM_BI, low without
  // it. Values are taken between edges, for the edge that follows.
  task automatic watch_bi_ports();
    fork
      forever begin
        @(negedge env.ctl.rst_n);
        #0.5ns;
        check_reset_outputs("at reset assertion");
      end
      forever begin
        @(negedge env.ctl.clk);
        if (env.ctl.rst_n !== 1'b1) begin
          check_reset_outputs($sformatf("in reset at edge %0d", env.cycle + 1));
        end else begin
          longint unsigned edge_number = env.cycle + 1 - env.release_cycle;
          logic [NUM_HOSTS-1:0] ready = bi_ack_ready_now();
          logic [NUM_HOSTS-1:0] expected = (back_invalidation && edge_number >= 4) ? '1 : '0;
          if (!back_invalidation) check(bi_valid_now() == '0, $sformatf("bi_valid 0x%0h without LAM_BI", bi_valid_now()));
          check(ready == expected, $sformatf("bi_ack_ready 0x%0h at edge %0d after release, 0x%0h expected", ready,
                                             edge_number, expected));
          if (back_invalidation && edge_number <= 8)
            check(env.mem.vif[0].rready == ready[0] && env.mem.vif[1].rready == ready[0]
                  && env.mem.vif[0].bready == ready[0] && env.mem.vif[1].bready == ready[0],
                  $sformatf("bi_ack_ready %b and the AXI rready and bready differ at edge %0d after release", ready[0],
                            edge_number));
        end
      end
    join_none
  endtask

  function logic [NUM_HOSTS-1:0] bi_valid_now();
    logic [NUM_HOSTS-1:0] value;
    foreach (env.hosts[h]) value[h] = env.hosts[h].vif.bi_valid;
    return value;
  endfunction

  function logic [NUM_HOSTS-1:0] bi_ack_ready_now();
    logic [NUM_HOSTS-1:0] value;
    foreach (env.hosts[h]) value[h] = env.hosts[h].vif.bi_ack_ready;
    return value;
  endfunction

  function void check_reset_outputs(string when);
    check(bi_valid_now() == '0, $sformatf("bi_valid 0x%0h %s", bi_valid_now(), when));
    check(bi_ack_ready_now() == '0, $sformatf("bi_ack_ready 0x%0h %s", bi_ack_ready_now(), when));
  endfunction

  // irq during each cycle, as the edge that ends the cycle samples it
  task automatic watch_irq();
    fork
      forever begin
        @(posedge env.ctl.clk);
        #1ns;
        irq_during[now() + 1] = env.ctl.irq;
      end
    join_none
  endtask

  function longint unsigned first_irq(longint unsigned from, longint unsigned last_cycle);
    for (longint unsigned c = from; c <= last_cycle; c++) if (irq_during.exists(c) && irq_during[c]) return c;
    return 0;
  endfunction

  task automatic begin_rules_test();
    begin_bi_test();
    watch_bi_ports();
    watch_irq();
  endtask

  // REGISTERS AT A GIVEN CYCLE
  // A transfer started just after an edge has its setup cycle at the next
  // edge and completes one edge later. The first step aligns to an edge,
  // since the caller may have stopped between edges.
  task automatic read_at(logic [APB_ADDR_W-1:0] addr, longint unsigned cycle, output logic [APB_DATA_W-1:0] data);
    check(now() + 1 < cycle, $sformatf("APB read of 0x%0h for cycle %0d asked at %0d", addr, cycle, now()));
    step();
    while (now() + 1 < cycle) step();
    read_reg(addr, data);
    check(now() == cycle + 1, $sformatf("APB read of 0x%0h set up at %0d, %0d intended", addr, now() - 1, cycle));
  endtask

  task automatic write_at(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, longint unsigned cycle);
    check(now() + 1 < cycle, $sformatf("APB write of 0x%0h for cycle %0d asked at %0d", addr, cycle, now()));
    step();
    while (now() + 1 < cycle) step();
    write_reg(addr, data);
    check(now() == cycle + 1, $sformatf("APB write of 0x%0h set up at %0d, %0d intended", addr, now() - 1, cycle));
  endtask

  task automatic counter_of(int unsigned slice, int unsigned index, output longint unsigned value);
    logic [APB_DATA_W-1:0] data;
    read_counter(slice, index, data);
    value = data;
  endtask

  task automatic log_valid_at(lam_err_class_e cls, longint unsigned cycle, output bit valid);
    logic [APB_DATA_W-1:0] data;
    read_at(REG_ERR_LOG + APB_ADDR_W'(16 * cls), cycle, data);
    valid = data[0];
  endtask

  // Marks, error records and interrupt bits of the hosts are cleared after
  // the hosts are reset.
  task automatic release_hosts(logic [NUM_HOSTS-1:0] hosts);
    foreach (hosts[h]) begin
      if (!hosts[h]) continue;
      env.hosts[h].ack_never = 1'b0;
      env.hosts[h].bi_stopped = 1'b0;
      env.hosts[h].ack_on_take = 1'b0;
    end
    wait_quiet();
    foreach (hosts[h]) if (hosts[h]) env.hosts[h].host_reset();
    clear_unresp(hosts);
    clear_log(ERR_BI_TIMEOUT);
    clear_log(ERR_BI_STRAY);
    write_reg(REG_IRQ_STATUS, 32'h300);
  endtask

  task automatic silence(logic [NUM_HOSTS-1:0] hosts);
    foreach (hosts[h]) begin
      if (!hosts[h]) continue;
      env.hosts[h].ack_never = 1'b1;
    end
  endtask

  // LINES AND STEPS
  // A cached line in a filter set of its own, held by the given hosts.
  task automatic held_line(int unsigned slice, logic [NUM_HOSTS-1:0] holders, output line_t line,
                           input int unsigned extent = 0);
    line = filter_line(slice, next_rules_set, extent);
    next_rules_set += 3;
    send(0, fetch_add_req(line, 0, 1));
    wait_quiet();
    foreach (holders[h]) if (holders[h]) share(h, line);
    wait_quiet();
  endtask

  // The request is presented in the next cycle, on an idle engine, and must
  // be accepted then.
  task automatic issue_now(int unsigned host, lam_host_req_t req, output lam_probe probe);
    longint unsigned presented;
    step();
    presented = now() + 1;
    probe = issue(host, req);
    while (!probe.accepted) step();
    check(probe.accept_cycle == presented, $sformatf("host %0d %s accepted at %0d, %0d expected on an idle engine", host,
                                                     req.op.name(), probe.accept_cycle, presented));
  endtask

  function lam_bi_id_t stray_id(int unsigned slice, int unsigned index = StrayIndex);
    lam_bi_id_t id = '0;
    id.slice = 1'(slice);
    id.index = LOCK_IDX_W'(index);
    return id;
  endfunction

  // A BI_ACK naming no pending BI, transferred in the given cycle.
  function void stray_at(int unsigned host, lam_bi_id_t id, longint unsigned cycle);
    check(cycle > now(), $sformatf("stray BI_ACK of host %0d for cycle %0d asked at %0d", host, cycle, now()));
    env.hosts[host].push_stray_ack(id, int'(cycle - now() - 1));
  endfunction

  function longint unsigned last_ack(int unsigned host);
    int n = env.hosts[host].ack_cycles.size();
    return n == 0 ? 0 : env.hosts[host].ack_cycles[n-1] - cycle_offset;
  endfunction

  // first valid cycles of the BIs of the line since the cycle, all hosts
  function void bi_cycles_of(line_t line, longint unsigned from, ref longint unsigned cycles[$]);
    cycles.delete();
    foreach (env.hosts[h]) begin
      foreach (env.hosts[h].bis_seen[i]) begin
        longint unsigned taken = env.hosts[h].bi_cycles[i] - cycle_offset;
        if (env.hosts[h].bis_seen[i].line == line && taken >= from) cycles.push_back(taken);
      end
    end
    cycles.sort();
  endfunction

  // BIs taken at one per cycle from the first valid cycle, which every
  // host port here takes at once.
  function void expect_bi_cycles(line_t line, longint unsigned accepted, int unsigned count, string what);
    longint unsigned cycles[$];
    bi_cycles_of(line, accepted, cycles);
    check(cycles.size() == count, $sformatf("%s: %0d BIs of line 0x%0h, %0d expected", what, cycles.size(), line, count));
    foreach (cycles[i])
      check(cycles[i] == accepted + BiValidDelay + i,
            $sformatf("%s: BI %0d of line 0x%0h first valid at A + %0d, A + %0d expected", what, i, line,
                      cycles[i] - accepted, BiValidDelay + i));
  endfunction

  function int unsigned records_of(line_t line, lam_trace_kind_e kind, longint unsigned from, longint unsigned last_cycle = '1);
    lam_line_history history = monitor.line(line);
    int unsigned count = 0;
    foreach (history.records[i])
      if (history.records[i].kind == kind && history.record_cycles[i] >= from && history.record_cycles[i] <= last_cycle) count++;
    return count;
  endfunction

  function lam_host_req_t add_p_req(line_t line);
    return request(OP_ADD_P, ET_S32, addr_of(line), '1, random_data());
  endfunction

  function int unsigned timeout_of(int unsigned value);
    return value == 0 ? 1 : value;
  endfunction
endclass

// A reset with a host marked, a BI held at its port and a BI taken and
// unanswered. The BI ports are quiet in reset, bi_ack_ready comes back at
// the fourth edge, and the filter and BI_UNRESP are empty afterwards.
class bi_reset_rules_test extends lam_bi_rules_test;
  virtual task run();
    line_t full[$];
    line_t shared;
    line_t waiting;
    line_t incoming;
    lam_probe change;
    lam_probe late;
    logic [APB_DATA_W-1:0] value;
    longint unsigned released;

    begin_rules_test();
    set_bi_timeout(60);
    filter_lines(full, 0, FilterWays);
    incoming = filter_line(0, filter_set_of(full[0]));
    share_all(0, full);
    held_line(1, 8'h22, shared);
    held_line(1, 8'h02, waiting);

    // host 5 is marked
    silence(8'h20);
    send(2, write_req(shared, random_data()));
    wait_quiet();
    expect_unresp(8'h20, "host 5 timed out");

    // Host 1 leaves a BI at its port and host 0 takes one that it answers
    // late, when the engine is reset.
    set_bi_timeout(BI_TIMEOUT_RESET);
    env.hosts[1].bi_stopped = 1'b1;
    env.hosts[0].late_acks = 1;
    env.hosts[0].late_delay = 600;
    change = issue(3, write_req(waiting, random_data()));
    late = issue(4, write_req(full[0], random_data()));
    while (!(env.hosts[1].vif.bi_valid && bi_count(0, full[0]) == 1)) step();
    step(10);
    check(env.hosts[1].vif.bi_valid, "BI of host 1 not held at its port before the reset");

    env.reset(16);
    monitor.reset();
    released = now();
    env.hosts[1].bi_stopped = 1'b0;
    env.hosts[5].ack_never = 1'b0;
    start();
    write_reg(REG_IRQ_ENABLE, 32'h3FF);

    // REGISTERS AFTER RESET
    expect_unresp(8'h00, "after reset");
    read_reg(REG_BI_TIMEOUT, value);
    check(value == BI_TIMEOUT_RESET, $sformatf("BI_TIMEOUT 0x%0h after reset", value));
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = CounterBiSent; i <= CounterGrantRefused; i++) begin
        read_counter(s, i, value);
        check(value == 0, $sformatf("slice %0d counter %0d reads %0d after reset", s, i, value));
      end
    end
    foreach (env.hosts[h])
      check(env.hosts[h].bis_seen.size() == 0 || env.hosts[h].bi_cycles[$] - cycle_offset < released,
            $sformatf("host %0d took a BI after reset before any READ_S", h));

    // FILTER EMPTY
    // The marked host is granted again, and no line held before the reset
    // has a holder, so its changes send no BI and a ninth line of the full
    // set takes a way without a recall.
    share(5, filter_line(1, 1400), 1, "host 5 after reset");
    share(2, incoming, 1, "ninth line of a set full before reset");
    foreach (full[i]) send(6, write_req(full[i], random_data()));
    send(6, write_req(shared, random_data()));
    send(6, write_req(waiting, random_data()));
    wait_quiet();
    foreach (full[i])
      check(bi_count_all(full[i], released) == 0, $sformatf("line 0x%0h held before reset got %0d BIs after it", full[i],
                                                           bi_count_all(full[i], released)));
    check(bi_count_all(shared, released) == 0, $sformatf("line 0x%0h held before reset got BIs after it", shared));
    check(bi_count_all(waiting, released) == 0, $sformatf("line 0x%0h held before reset got BIs after it", waiting));
    full.push_back(incoming);
    write_all(full);
  endtask
endclass

// Every request that is not a changing operation meets a line with
// holders: READ, READ_S, EVICT, intake errors of changing opcodes, a FLUSH
// walk writeback, an eviction writeback and a poison rewrite. None sends a
// BI, and the holders are still recorded for the WRITE at the end.
class bi_non_changing_test extends lam_bi_rules_test;
  localparam int unsigned Extent = 2;  // open to every host but 7

  task automatic expect_no_bi(line_t line, longint unsigned from, string what, logic [NUM_HOSTS-1:0] holders);
    wait_quiet();
    check(bi_count_all(line, from) == 0, $sformatf("%s: %0d BIs for line 0x%0h", what, bi_count_all(line, from), line));
    foreach (holders[h])
      if (holders[h]) check(env.hosts[h].holds(line), $sformatf("%s: host %0d no longer holds line 0x%0h", what, h, line));
  endtask

  virtual task run();
    begin_rules_test();
    open_extents(Extent, 1, 8'h7F, 1'b1);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      line_t line;
      line_t fill[$];
      lam_host_req_t req = '0;
      lam_probe probe;
      longint unsigned from;
      logic [NUM_HOSTS-1:0] holders = 8'h03;

      held_line(slice, holders, line, Extent);

      // LOOKUPS
      from = now();
      send(5, read_req(line));
      share(2, line);
      holders[2] = 1'b1;
      send(3, evict_req(line));
      expect_no_bi(line, from, "READ, READ_S and EVICT of a non-holder", holders);

      // INTAKE ERRORS OF CHANGING OPCODES
      from = now();
      req = write_req(line, random_data());
      req.addr[ADDR_W-1:POOL_ADDR_W] = 11'h401;
      probe = issue(5, req);
      wait_done(probe);
      expect_rsp(probe, ST_DECODE_ERR, 0, "decode error");
      probe = issue(5, fetch_add_req(line, 0, 1, ET_F32));
      wait_done(probe);
      expect_rsp(probe, ST_REQUEST_ERR, 0, "FETCH_ADD.F32");
      probe = issue(6, request(OP_ADD_P, ET_S32, addr_of(line), 64'h7, random_data()));
      wait_done(probe);
      expect_rsp(probe, ST_REQUEST_ERR, 0, "partly masked element");
      probe = issue(6, request(lam_op_e'(15), ET_U64, addr_of(line), '1, random_data()));
      wait_done(probe);
      expect_rsp(probe, ST_REQUEST_ERR, 0, "opcode 15");
      probe = issue(7, fetch_add_req(line, 0, 1));
      wait_done(probe);
      expect_rsp(probe, ST_ACCESS_ERR, 0, "host 7 not in the extent");
      probe = issue(7, write_req(line, random_data()));
      wait_done(probe);
      expect_rsp(probe, ST_ACCESS_ERR, 0, "host 7 not in the extent");
      expect_no_bi(line, from, "intake errors", holders);

      // FLUSH WALK WRITEBACK
      from = now();
      probe = issue(6, flush_req(line));
      wait_done(probe);
      check(records_of(line, TR_WRITEBACK, from) == 1, $sformatf("FLUSH of dirty line 0x%0h wrote it back %0d times", line,
                                                               records_of(line, TR_WRITEBACK, from)));
      expect_no_bi(line, from, "FLUSH writeback", holders);

      // EVICTION WRITEBACK
      // The line is written again, which sends its BIs, and shared again.
      // Atomics to other lines of its cache set then evict it.
      from = now();
      send(4, fetch_add_req(line, 1, 1));
      wait_quiet();
      check(bi_count_all(line, from) == 3, $sformatf("FETCH_ADD of line 0x%0h sent %0d BIs to its three holders", line,
                                                     bi_count_all(line, from)));
      foreach (holders[h]) if (holders[h]) share(h, line);
      from = now();
      for (int i = 0; i < 2 * CACHE_WAYS; i++) fill.push_back(make_line(slice, line[5:1], 9000 + 16 * i + slice));
      foreach (fill[i]) send(i % 4 + 4, fetch_add_req(fill[i], 0, 1));
      wait_quiet();
      check(records_of(line, TR_WRITEBACK, from) == 1, $sformatf("line 0x%0h evicted %0d times by the fill of its set",
                                                               line, records_of(line, TR_WRITEBACK, from)));
      expect_no_bi(line, from, "eviction writeback", holders);

      // POISON REWRITE
      from = now();
      env.mem.read_err_lines[line] = 1;
      probe = issue(5, read_req(line));
      wait_done(probe);
      expect_rsp(probe, ST_MEM_ERR, 1, "read error");
      wait_quiet();
      check(records_of(line, TR_POISON_WB, from) == 1, $sformatf("line 0x%0h: %0d poison rewrites", line,
                                                               records_of(line, TR_POISON_WB, from)));
      expect_no_bi(line, from, "poison rewrite", holders);

      // EVICT OF A HOLDER
      from = now();
      send(1, evict_req(line));
      holders[1] = 1'b0;
      expect_no_bi(line, from, "EVICT of a holder", holders);

      // The change sends BIs to the holders left.
      from = now();
      send(4, write_req(line, random_data()));
      wait_quiet();
      foreach (env.hosts[h])
        check(bi_count(h, line, from) == holders[h], $sformatf("WRITE of line 0x%0h: %0d BIs to host %0d, %0d expected",
                                                                line, bi_count(h, line, from), h, holders[h]));
      fill.push_back(line);
      write_all(fill);
    end
  endtask
endclass

// Extent updates that remove hosts holding lines of the extent. Only the
// removed hosts get BIs, every BI ends before the write completes, and each
// slice takes in no request for 512 cycles or more while its walk runs. A
// host 6 and host 7 keep reading cached lines of extent 0 in slices 0 and 1,
// so that the trace shows when intake stops.
class bi_extent_recall_test extends lam_bi_rules_test;
  localparam int unsigned WalkCycles = SFILT_SETS;
  localparam int unsigned Lines = 6;
  localparam int unsigned Timeout = 300;
  localparam int unsigned StreamAfter = 100;  // the stream runs on after the update for the intake to resume

  line_t stream[NUM_SLICES][$];
  bit streaming;

  task automatic feed();
    while (streaming) begin
      for (int s = 0; s < NUM_SLICES; s++)
        if (env.hosts[6 + s].queue.size() < 4) send(6 + s, read_req(stream[s][$urandom_range(stream[s].size() - 1)]));
      step();
    end
  endtask

  // longest gap between the stream's records of the slice inside the window
  function void longest_gap(int unsigned slice, longint unsigned from, longint unsigned last_cycle,
                            output longint unsigned gap, output longint unsigned gap_start);
    longint unsigned cycles[$];
    gap = 0;
    gap_start = 0;
    foreach (stream[slice][i]) begin
      lam_line_history history = monitor.line(stream[slice][i]);
      foreach (history.records[j])
        if (history.records[j].kind == TR_OP && history.record_cycles[j] >= from && history.record_cycles[j] <= last_cycle)
          cycles.push_back(history.record_cycles[j]);
    end
    cycles.sort();
    for (int i = 1; i < cycles.size(); i++) begin
      if (cycles[i] - cycles[i-1] > gap) begin
        gap = cycles[i] - cycles[i-1];
        gap_start = cycles[i-1];
      end
    end
  endfunction

  // The update is written with its setup cycle in the next cycle, and the
  // cycle that completed it is returned.
  task automatic update(logic [NUM_HOSTS-1:0] mask, output longint unsigned setup, output longint unsigned done);
    setup = now() + 1;
    env.set_extent(1, mask, 1'b1);
    done = now();
    $display("extent 1 set to 0x%0h: setup cycle %0d, completed at %0d", mask, setup, done);
  endtask

  task automatic expect_recalls(line_t lines[$], logic [NUM_HOSTS-1:0] removed, longint unsigned from,
                                longint unsigned done, string what);
    foreach (lines[i]) begin
      foreach (env.hosts[h]) begin
        int unsigned count = bi_count(h, lines[i], from);
        check(count == removed[h], $sformatf("%s: host %0d got %0d BIs for line 0x%0h, %0d expected", what, h, count,
                                             lines[i], removed[h]));
        if (!removed[h] || count == 0) continue;
        check(bi_of(h, lines[i], bi_count(h, lines[i]) - 1).id.recall,
              $sformatf("%s: BI of line 0x%0h to host %0d is not a recall", what, lines[i], h));
        if (!env.hosts[h].ack_never)
          check(ack_cycle(h, lines[i], bi_count(h, lines[i]) - 1) != 0
                && ack_cycle(h, lines[i], bi_count(h, lines[i]) - 1) < done,
                $sformatf("%s: host %0d answered the recall of line 0x%0h at %0d, the write completed at %0d", what, h,
                          lines[i], ack_cycle(h, lines[i], bi_count(h, lines[i]) - 1), done));
      end
    end
  endtask

  virtual task run();
    line_t lines[$];
    longint unsigned setup;
    longint unsigned done;
    longint unsigned from;
    logic [APB_DATA_W-1:0] unresp;

    begin_rules_test();
    open_extents(1);
    for (int i = 0; i < Lines; i++) lines.push_back(filter_line(i % 2, 40 + 24 * i, 1));
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < 16; i++) begin
        stream[s].push_back(make_line(s, i, 9500 + i));
        send(i % 4, fetch_add_req(stream[s][i], 0, 1));
      end
    end
    wait_quiet();
    for (int h = 0; h < 4; h++) share_all(h, lines);
    wait_quiet();

    // HOSTS 1 AND 2 REMOVED, ANSWERING LATE
    answer_after(1, 100, 300);
    answer_after(2, 100, 300);
    streaming = 1'b1;
    fork
      feed();
    join_none
    step(100);
    from = now();
    update(8'hF9, setup, done);
    step(StreamAfter);
    streaming = 1'b0;
    wait_quiet();
    expect_recalls(lines, 8'h06, from, done, "hosts 1 and 2 removed");
    foreach (lines[i]) begin
      check(env.hosts[0].holds(lines[i]) && env.hosts[3].holds(lines[i]),
            $sformatf("hosts 0 and 3 lost line 0x%0h, which they may keep", lines[i]));
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      longint unsigned gap;
      longint unsigned gap_start;
      longest_gap(s, setup, done + StreamAfter, gap, gap_start);
      $display("slice %0d: longest gap between stream records during the update %0d cycles, from %0d", s, gap, gap_start);
      check(gap > WalkCycles, $sformatf("slice %0d: intake held for at most %0d cycles during the walk, %0d expected", s,
                                        gap - 1, WalkCycles));
    end

    // The lines keep hosts 0 and 3 alone.
    from = now();
    foreach (lines[i]) send(4, write_req(lines[i], random_data()));
    wait_quiet();
    foreach (lines[i])
      foreach (env.hosts[h])
        check(bi_count(h, lines[i], from) == (h == 0 || h == 3),
              $sformatf("WRITE of line 0x%0h after the update: %0d BIs to host %0d", lines[i], bi_count(h, lines[i], from), h));

    // HOST 3 REMOVED, NEVER ANSWERING
    answer_after(1, 1, 8);
    answer_after(2, 1, 8);
    share_all(0, lines);
    share_all(3, lines);
    set_bi_timeout(Timeout);
    silence(8'h08);
    from = now();
    update(8'hF1, setup, done);
    check(done > setup + Timeout + TimeoutTaken, $sformatf("update completed %0d cycles after its setup, before a timeout of %0d",
                                                           done - setup, Timeout));
    expect_recalls(lines, 8'h08, from, done, "host 3 removed");
    read_reg(REG_BI_UNRESP, unresp);
    check(unresp[NUM_HOSTS-1:0] == 8'h08, $sformatf("BI_UNRESP 0x%0h after the update, host 3 expected", unresp));
    foreach (lines[i]) check(env.hosts[0].holds(lines[i]), $sformatf("host 0 lost line 0x%0h", lines[i]));

    release_hosts(8'h08);
    set_bi_timeout(BI_TIMEOUT_RESET);
    env.set_extent(1, 8'hFF, 1'b1);
    foreach (stream[s]) foreach (stream[s][i]) lines.push_back(stream[s][i]);
    write_all(lines);
  endtask
endclass

// Timeouts at their exact cycles. Host 1 holds a line and never answers,
// and host 0 writes it on an idle engine. Each register is read in the last
// cycle before it shows the timeout and in the first that does, and irq
// follows class 8 alone.
class bi_timeout_cycles_test extends lam_bi_rules_test;
  typedef enum {PROBE_UNRESP, PROBE_COUNTER, PROBE_LOG, PROBE_IRQ_STATUS} probe_e;

  // One timeout, with T written before the change and, if given, a second
  // value written while its BI is pending. Returns the timeout cycle.
  task automatic timeout_round(int unsigned slice, int unsigned timeout, int probe_kind, bit seen,
                               int rewrite = -1, int unsigned rewrite_after = 15, bit set_timeout = 1'b1);
    line_t line;
    lam_probe write;
    longint unsigned taken;
    longint unsigned base;
    longint unsigned after;
    longint unsigned read_cycle;
    logic [APB_DATA_W-1:0] value;
    bit shown;
    int unsigned used = (rewrite >= 0 && rewrite_after < BiRequestDelay) ? rewrite : timeout;
    probe_e probe_name = probe_e'(probe_kind);
    string what = $sformatf("T %0d%s, slice %0d", timeout, rewrite >= 0 ? $sformatf(" then %0d at A + %0d", rewrite,
                                                                                   rewrite_after) : "", slice);

    held_line(slice, 8'h02, line);
    if (set_timeout) set_bi_timeout(timeout);
    counter_of(slice, CounterBiTimeout, base);
    silence(8'h02);
    issue_now(0, write_req(line, random_data()), write);
    if (rewrite >= 0) write_at(REG_BI_TIMEOUT, APB_DATA_W'(rewrite), write.accept_cycle + rewrite_after);
    taken = write.accept_cycle + BiRequestDelay + timeout_of(used) + TimeoutTaken;

    case (probe_kind)
      PROBE_UNRESP: begin
        read_cycle = taken + UnrespDelay - !seen;
        read_at(REG_BI_UNRESP, read_cycle, value);
        shown = value[1];
      end
      PROBE_COUNTER: begin
        read_cycle = taken + TimeoutDelay - !seen;
        read_at(counter_addr(slice, CounterBiTimeout), read_cycle, value);
        shown = value == base + 1;
        check(value == base + seen, $sformatf("%s: bi_timeout %0d at cycle %0d, %0d expected", what, value, read_cycle,
                                              base + seen));
      end
      PROBE_LOG: begin
        read_cycle = taken + TimeoutDelay - !seen;
        log_valid_at(ERR_BI_TIMEOUT, read_cycle, shown);
      end
      default: begin
        read_cycle = taken + TimeoutDelay - !seen;
        read_at(REG_IRQ_STATUS, read_cycle, value);
        shown = value[ERR_BI_TIMEOUT];
      end
    endcase
    check(shown == seen, $sformatf("%s: %s read at timeout + %0d shows %s", what, probe_name.name(), read_cycle - taken,
                                   seen ? "no timeout" : "the timeout"));
    wait_done(write);
    wait_quiet();
    check(first_irq(write.accept_cycle, now()) == taken + TimeoutDelay,
          $sformatf("%s: irq first high at timeout + %0d, + %0d expected", what,
                    longint'(first_irq(write.accept_cycle, now())) - longint'(taken), TimeoutDelay));
    if (timeout_of(used) > BiValidDelay) expect_bi_cycles(line, write.accept_cycle, 1, what);
    expect_unresp(8'h02, what);
    expect_log(ERR_BI_TIMEOUT, 1'b1, 1, longint'({line, 6'b0}), what);
    counter_of(slice, CounterBiTimeout, after);
    check(after == base + 1, $sformatf("%s: bi_timeout counted %0d", what, after - base));
    release_hosts(8'h02);
  endtask

  // Host 1 answers in the given cycle after acceptance.
  task automatic answer_round(int unsigned slice, int unsigned timeout, int unsigned answer, bit in_time,
                              bit set_timeout = 1'b1);
    line_t line;
    lam_probe write;
    longint unsigned strays;
    longint unsigned after;
    string what = $sformatf("T %0d, BI_ACK at A + %0d", timeout, answer);

    held_line(slice, 8'h02, line);
    if (set_timeout) set_bi_timeout(timeout);
    counter_of(slice, CounterBiStray, strays);
    answer_after(1, answer - BiValidDelay - 1, answer - BiValidDelay - 1);
    issue_now(0, write_req(line, random_data()), write);

    // BI_UNRESP in the first cycle that shows a late host's mark, which
    // places the mark before the WRITE's record for the scoreboard.
    if (!in_time) begin
      logic [APB_DATA_W-1:0] unresp;
      read_at(REG_BI_UNRESP, write.accept_cycle + BiRequestDelay + timeout_of(timeout) + TimeoutTaken + UnrespDelay,
              unresp);
      check(unresp[1], $sformatf("%s: BI_UNRESP 0x%0h in the first cycle of the mark", what, unresp));
    end
    wait_done(write);
    wait_quiet();
    expect_bi_cycles(line, write.accept_cycle, 1, what);
    check(ack_cycle(1, line) == write.accept_cycle + answer,
          $sformatf("%s: BI_ACK transferred at A + %0d", what, ack_cycle(1, line) - write.accept_cycle));
    counter_of(slice, CounterBiStray, after);
    check(after == strays + !in_time, $sformatf("%s: bi_stray counted %0d, %0d expected", what, after - strays, !in_time));
    expect_unresp(in_time ? 8'h00 : 8'h02, what);
    if (in_time) check(write.trace_cycle >= ack_cycle(1, line) + AckToRecord,
                       $sformatf("%s: WRITE record %0d cycles after the BI_ACK", what, write.trace_cycle - ack_cycle(1, line)));
    else expect_log(ERR_BI_STRAY, 1'b1, 1, 0, what);
    answer_after(1, 1, 8);
    release_hosts(8'h02);
  endtask

  virtual task run();
    int unsigned timeouts[] = '{0, 1, 37};
    begin_rules_test();
    write_reg(REG_IRQ_ENABLE, 32'h100);

    // REGISTERS AT THE TIMEOUT, T = 0 ACTING AS 1
    foreach (timeouts[t])
      for (int probe_kind = PROBE_UNRESP; probe_kind <= PROBE_IRQ_STATUS; probe_kind++)
        for (int seen = 0; seen < 2; seen++) timeout_round((t + probe_kind) % 2, timeouts[t], probe_kind, seen);

    // BI_ACK IN THE LAST CYCLE AND THE FIRST LATE ONE
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      answer_round(slice, 37, 37 + 6, 1'b1);
      answer_round(slice, 37, 37 + 7, 1'b0);
      answer_round(slice, 200, 200 + 6, 1'b1);
      answer_round(slice, 200, 200 + 7, 1'b0);
    end

    // BI_TIMEOUT WRITTEN WHILE THE BI IS PENDING
    // The pending BI keeps the value it was requested with, in both
    // directions, and the next one takes the new value.
    for (int seen = 0; seen < 2; seen++) timeout_round(seen, 40, PROBE_UNRESP, seen, 2000);
    answer_round(0, 2000, 1200, 1'b1, 1'b0);
    begin
      line_t line;
      lam_probe write;
      held_line(1, 8'h02, line);
      set_bi_timeout(2000);
      answer_after(1, 200, 200);
      issue_now(0, write_req(line, random_data()), write);
      write_at(REG_BI_TIMEOUT, 3, write.accept_cycle + 15);
      wait_done(write);
      wait_quiet();
      expect_unresp(8'h00, "T 2000 then 3 while the BI is pending");
      check(ack_cycle(1, line) != 0 && write.trace_cycle > ack_cycle(1, line),
            "T 2000 then 3: the WRITE did not wait for the BI_ACK");
      answer_after(1, 1, 8);
    end
    for (int seen = 0; seen < 2; seen++) timeout_round(seen, 3, PROBE_UNRESP, seen, -1, 0, seen);

    // The BIs are requested in cycle A + 5, so a write set up in cycle A + 4
    // gives them the new value and one set up in cycle A + 5 does not.
    for (int seen = 0; seen < 2; seen++) timeout_round(seen, 2000, PROBE_UNRESP, seen, 5, BiRequestDelay - 1);
    begin
      line_t line;
      lam_probe write;
      held_line(0, 8'h02, line);
      set_bi_timeout(2000);
      answer_after(1, 100, 100);
      issue_now(0, write_req(line, random_data()), write);
      write_at(REG_BI_TIMEOUT, 5, write.accept_cycle + BiRequestDelay);
      wait_done(write);
      wait_quiet();
      expect_unresp(8'h00, "T 2000 then 5 set up in the BI request cycle");
      answer_after(1, 1, 8);
    end
    set_bi_timeout(BI_TIMEOUT_RESET);
  endtask
endclass

// Marks and strays: a mark ends the host's BIs in the other slice, hosts
// that time out together are marked together with the lowest one logged, a
// stray in the cycle before a timeout is counted only, and strays from
// several hosts in one cycle are counted one a cycle with the lowest host
// logged.
class bi_mark_rules_test extends lam_bi_rules_test;
  localparam int unsigned Timeout = 200;

  // The line of slice 0 times out first. The mark ends the BI of the slice 1
  // line, whose WRITE then completes before its own timeout, and a third
  // line that host 3 holds gets no BI after the mark.
  task automatic both_slices();
    line_t first;
    line_t second;
    line_t third;
    lam_probe write_first;
    lam_probe write_second;
    lam_probe write_third;
    longint unsigned base[NUM_SLICES];
    longint unsigned after[NUM_SLICES];
    longint unsigned taken;
    logic [APB_DATA_W-1:0] unresp;

    held_line(0, 8'h08, first);
    held_line(1, 8'h18, second);
    held_line(1, 8'h08, third);
    set_bi_timeout(Timeout);
    foreach (base[s]) counter_of(s, CounterBiTimeout, base[s]);
    silence(8'h08);
    issue_now(0, write_req(first, random_data()), write_first);
    step(59);
    issue_now(1, write_req(second, random_data()), write_second);
    taken = write_first.accept_cycle + BiRequestDelay + Timeout + TimeoutTaken;
    read_at(REG_BI_UNRESP, taken + UnrespDelay, unresp);
    check(unresp[NUM_HOSTS-1:0] == 8'h08, $sformatf("BI_UNRESP 0x%0h at the mark, host 3 expected", unresp));
    write_third = issue(2, write_req(third, random_data()));
    wait_done(write_first);
    wait_done(write_second);
    wait_done(write_third);
    wait_quiet();
    check(bi_count(3, third) == 0, $sformatf("marked host 3 got %0d BIs for line 0x%0h", bi_count(3, third), third));
    check(bi_count(3, second) == 1, $sformatf("host 3 got %0d BIs for the slice 1 line", bi_count(3, second)));
    check(write_second.trace_cycle < write_second.accept_cycle + BiRequestDelay + Timeout + TimeoutTaken,
          $sformatf("slice 1 WRITE recorded %0d cycles after acceptance, not ended by the mark at %0d",
                    write_second.trace_cycle - write_second.accept_cycle, taken + UnrespDelay - write_second.accept_cycle));
    foreach (after[s]) counter_of(s, CounterBiTimeout, after[s]);
    check(after[0] == base[0] + 1 && after[1] == base[1],
          $sformatf("bi_timeout counted %0d in slice 0 and %0d in slice 1, 1 and 0 expected", after[0] - base[0],
                    after[1] - base[1]));
    expect_log(ERR_BI_TIMEOUT, 1'b1, 3, longint'({first, 6'b0}), "host 3 timed out in slice 0");
    release_hosts(8'h08);
  endtask

  // Several holders of one line never answer. They are marked in one cycle,
  // counted one a cycle, and the record gives the lowest.
  task automatic together(int unsigned slice, logic [NUM_HOSTS-1:0] holders, int unsigned requester, bit early_count);
    line_t line;
    lam_probe write;
    longint unsigned base;
    longint unsigned taken;
    logic [APB_DATA_W-1:0] value;
    int unsigned lowest = 0;
    string what = $sformatf("holders 0x%0h timing out together", holders);

    while (!holders[lowest]) lowest++;
    held_line(slice, holders, line);
    set_bi_timeout(Timeout);
    counter_of(slice, CounterBiTimeout, base);
    silence(holders);
    issue_now(requester, write_req(line, random_data()), write);
    taken = write.accept_cycle + BiRequestDelay + Timeout + TimeoutTaken;
    if (early_count) begin
      read_at(counter_addr(slice, CounterBiTimeout), taken + TimeoutDelay + 1, value);
      check(value == base + 2, $sformatf("%s: bi_timeout counted %0d one cycle after the first, 2 expected", what,
                                         value - base));
    end else begin
      read_at(REG_BI_UNRESP, taken + UnrespDelay, value);
      check(value[NUM_HOSTS-1:0] == holders, $sformatf("%s: BI_UNRESP 0x%0h at the mark", what, value));
    end
    wait_done(write);
    wait_quiet();
    expect_bi_cycles(line, write.accept_cycle, $countones(holders), what);
    check(first_irq(write.accept_cycle, now()) == taken + TimeoutDelay,
          $sformatf("%s: irq first high at timeout + %0d", what, longint'(first_irq(write.accept_cycle, now())) - longint'(taken)));
    counter_of(slice, CounterBiTimeout, value);
    check(value == base + $countones(holders), $sformatf("%s: bi_timeout counted %0d", what, value - base));
    expect_log(ERR_BI_TIMEOUT, 1'b1, lowest, longint'({line, 6'b0}), what);
    release_hosts(holders);
  endtask

  // A stray naming the slice, or the other one, transferred at an offset
  // from a timeout of the slice.
  task automatic stray_near_timeout(int unsigned slice, int offset, bit other_slice);
    line_t line;
    lam_probe write;
    longint unsigned base;
    longint unsigned after;
    longint unsigned taken;
    longint unsigned stray_cycle;
    logic [APB_DATA_W-1:0] status;
    bit logged = offset != -1 || other_slice;
    int unsigned named = other_slice ? 1 - slice : slice;
    string what = $sformatf("stray naming slice %0d at timeout %0d of slice %0d", named, offset, slice);

    held_line(slice, 8'h04, line);
    set_bi_timeout(40);
    counter_of(named, CounterBiStray, base);
    silence(8'h04);
    issue_now(5, write_req(line, random_data()), write);
    taken = write.accept_cycle + BiRequestDelay + 40 + TimeoutTaken;
    stray_cycle = longint'(taken) + longint'(offset);
    stray_at(6, stray_id(named), stray_cycle);
    wait_done(write);
    wait_quiet();
    check(last_ack(6) == stray_cycle, $sformatf("%s: stray transferred at timeout %0d", what,
                                                 longint'(last_ack(6)) - longint'(taken)));
    counter_of(named, CounterBiStray, after);
    check(after == base + 1, $sformatf("%s: bi_stray counted %0d", what, after - base));
    expect_log(ERR_BI_STRAY, logged, 6, 0, what);
    read_reg(REG_IRQ_STATUS, status);
    check(status[ERR_BI_STRAY] == logged, $sformatf("%s: IRQ_STATUS bit 9 is %b", what, status[ERR_BI_STRAY]));
    if (logged)
      check(first_irq(write.accept_cycle, now()) == stray_cycle + StrayDelay,
            $sformatf("%s: irq first high at transfer + %0d", what, longint'(first_irq(write.accept_cycle, now())) - longint'(stray_cycle)));
    else check(first_irq(write.accept_cycle, now()) == 0, $sformatf("%s: irq raised", what));
    expect_log(ERR_BI_TIMEOUT, 1'b1, 2, longint'({line, 6'b0}), what);
    release_hosts(8'h04);
  endtask

  // Strays from several hosts in one cycle, each naming the slice given.
  task automatic strays_together(int named[NUM_HOSTS], int expected_host);
    longint unsigned base[NUM_SLICES];
    longint unsigned after[NUM_SLICES];
    logic [APB_DATA_W-1:0] mid;
    int unsigned counts[NUM_SLICES];
    longint unsigned stray_cycle;
    string what = "strays in one cycle";

    wait_quiet();
    foreach (base[s]) counter_of(s, CounterBiStray, base[s]);
    foreach (named[h]) if (named[h] >= 0) counts[named[h]]++;
    step();
    stray_cycle = now() + 20;
    foreach (named[h]) if (named[h] >= 0) stray_at(h, stray_id(named[h], StrayIndex + h), stray_cycle);
    foreach (counts[s]) begin
      if (counts[s] < 2) continue;
      read_at(counter_addr(s, CounterBiStray), stray_cycle + StrayDelay - 1, mid);
      check(mid == base[s], $sformatf("%s: slice %0d counted %0d before the fifth cycle", what, s, mid - base[s]));
      read_at(counter_addr(s, CounterBiStray), stray_cycle + StrayDelay + 2, mid);
      check(mid == base[s] + 3 || counts[s] < 3, $sformatf("%s: slice %0d counted %0d by the seventh cycle, 3 expected", what,
                                                           s, mid - base[s]));
      break;
    end
    wait_quiet();
    foreach (named[h]) if (named[h] >= 0) check(last_ack(h) == stray_cycle, $sformatf("%s: host %0d transferred at %0d, %0d expected", what, h, last_ack(h), stray_cycle));
    foreach (after[s]) begin
      counter_of(s, CounterBiStray, after[s]);
      check(after[s] == base[s] + counts[s], $sformatf("%s: slice %0d counted %0d, %0d expected", what, s,
                                                       after[s] - base[s], counts[s]));
    end
    check(first_irq(stray_cycle, now()) == stray_cycle + StrayDelay,
          $sformatf("%s: irq first high at transfer + %0d", what, longint'(first_irq(stray_cycle, now())) - longint'(stray_cycle)));
    expect_log(ERR_BI_STRAY, 1'b1, expected_host, 0, what);
    clear_log(ERR_BI_STRAY);
    write_reg(REG_IRQ_STATUS, 32'h300);
  endtask

  virtual task run();
    begin_rules_test();

    // MARK IN BOTH SLICES
    write_reg(REG_IRQ_ENABLE, 32'h100);
    both_slices();

    // HOSTS TIMING OUT TOGETHER
    together(0, 8'h52, 7, 1'b0);
    together(1, 8'h89, 5, 1'b0);
    together(1, 8'h52, 0, 1'b1);

    // STRAY IN THE CYCLE BEFORE A TIMEOUT
    write_reg(REG_IRQ_ENABLE, 32'h200);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      stray_near_timeout(slice, -1, 1'b0);
      stray_near_timeout(slice, -2, 1'b0);
      stray_near_timeout(slice, 0, 1'b0);
      stray_near_timeout(slice, -1, 1'b1);
    end

    // STRAYS OF SEVERAL HOSTS IN ONE CYCLE
    strays_together('{-1, -1, 0, -1, -1, 0, -1, 0}, 2);
    strays_together('{-1, 1, -1, 1, 1, -1, -1, -1}, 1);
    strays_together('{-1, 1, -1, -1, -1, -1, 0, -1}, 6);
    set_bi_timeout(BI_TIMEOUT_RESET);
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
  endtask
endclass

// bi_sent and recall: their update cycles on an idle engine, then their
// totals against the BIs and recalls seen at the ports under traffic with
// copies, reservation recalls and extent walks.
class bi_counters_test extends lam_bi_rules_test;
  // bi_sent counts each BI from the third cycle after it is first valid.
  task automatic sent_round(int unsigned slice, longint unsigned offset);
    line_t line;
    lam_probe write;
    longint unsigned base;
    longint unsigned cycles[$];
    logic [APB_DATA_W-1:0] value;
    int unsigned expected = 0;

    held_line(slice, 8'h24, line);
    counter_of(slice, CounterBiSent, base);
    issue_now(0, write_req(line, random_data()), write);
    read_at(counter_addr(slice, CounterBiSent), write.accept_cycle + BiValidDelay + SentDelay + offset - 1, value);
    wait_done(write);
    wait_quiet();
    bi_cycles_of(line, write.accept_cycle, cycles);
    foreach (cycles[i]) if (cycles[i] + SentDelay <= write.accept_cycle + BiValidDelay + SentDelay + offset - 1) expected++;
    expect_bi_cycles(line, write.accept_cycle, 2, "two holders");
    check(value == base + expected, $sformatf("slice %0d: bi_sent counted %0d at the first BI + %0d, %0d expected", slice,
                                              value - base, SentDelay + offset - 1, expected));
  endtask

  // recall counts a recall from the second cycle after its BI request.
  task automatic recall_round(int unsigned slice, bit seen);
    line_t held[$];
    line_t incoming;
    lam_probe fetch;
    longint unsigned base;
    longint unsigned read_cycle;
    logic [APB_DATA_W-1:0] value;

    filter_lines(held, slice, FilterWays);
    incoming = filter_line(slice, filter_set_of(held[0]));
    share_all(3, held);
    wait_quiet();
    counter_of(slice, CounterRecall, base);
    issue_now(4, read_s_req(incoming), fetch);
    read_cycle = fetch.accept_cycle + BiRequestDelay + RecallDelay - !seen;
    read_at(counter_addr(slice, CounterRecall), read_cycle, value);
    check(value == base + seen, $sformatf("slice %0d: recall counted %0d at the BI request + %0d, %0d expected", slice,
                                          value - base, RecallDelay - !seen, seen));
    wait_done(fetch);
    wait_quiet();
    expect_grant_bit(fetch, 1, "recall answered");
    begin
      longint unsigned first = '1;
      foreach (held[i]) if (bi_count(3, held[i]) > 0 && bi_cycle(3, held[i]) < first) first = bi_cycle(3, held[i]);
      check(first == fetch.accept_cycle + BiValidDelay, $sformatf("slice %0d: recall BI first valid at A + %0d", slice,
                                                                  first - fetch.accept_cycle));
    end
    held.push_back(incoming);
    write_all(held);
  endtask

  // Recalls seen at the ports: one per run of BIs from a recall slot with
  // one generation and line.
  function void port_counts(output longint unsigned sent[NUM_SLICES], output longint unsigned recalls[NUM_SLICES]);
    typedef struct {
      longint unsigned cycle;
      lam_bi_t bi;
    } seen_t;
    seen_t seen[$];
    logic [LINE_ADDR_W:0] last[NUM_SLICES][RECALL_SLOTS];
    bit used[NUM_SLICES][RECALL_SLOTS];
    foreach (sent[s]) begin
      sent[s] = 0;
      recalls[s] = 0;
    end
    foreach (env.hosts[h]) begin
      foreach (env.hosts[h].bis_seen[i]) begin
        seen_t item;
        item.cycle = env.hosts[h].bi_cycles[i];
        item.bi = env.hosts[h].bis_seen[i];
        seen.push_back(item);
        sent[item.bi.id.slice]++;
      end
    end
    seen.sort() with (item.cycle);
    foreach (seen[i]) begin
      int unsigned s = seen[i].bi.id.slice;
      int unsigned slot = seen[i].bi.id.index[RECALL_IDX_W-1:0];
      logic [LINE_ADDR_W:0] key = {seen[i].bi.id.gen, seen[i].bi.line};
      if (!seen[i].bi.id.recall) continue;
      if (!used[s][slot] || last[s][slot] != key) recalls[s]++;
      used[s][slot] = 1'b1;
      last[s][slot] = key;
    end
  endfunction

  virtual task run();
    line_t lines[$];
    line_t revoked[$];
    longint unsigned sent[NUM_SLICES];
    longint unsigned recalls[NUM_SLICES];

    begin_rules_test();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int offset = 0; offset < 3; offset++) sent_round(slice, offset);
      recall_round(slice, 1'b0);
      recall_round(slice, 1'b1);
    end

    // TRAFFIC
    // Counters are zeroed by a write while the engine is quiet, and the
    // BIs are counted at the host ports from then on.
    wait_quiet();
    foreach (env.hosts[h]) begin
      env.hosts[h].bis_seen.delete();
      env.hosts[h].bi_cycles.delete();
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      write_reg(counter_addr(s, CounterBiSent), 0);
      write_reg(counter_addr(s, CounterRecall), 0);
    end
    open_extents(1);
    for (int set = 0; set < 3; set++) filter_lines(lines, set % 2, FilterWays + 4);
    for (int i = 0; i < 8; i++) revoked.push_back(filter_line(i % 2, 700 + 16 * i, 1));
    foreach (env.hosts[h]) answer_after(h, 1, 40);
    cache_habits(8'hFF, 1, 2, 10);
    share_all(2, revoked);
    share_all(3, revoked);
    shared_traffic(lines, 120, 8'hFF);
    shared_traffic(revoked, 20, 8'hF0);
    wait_cycles(400);
    env.set_extent(1, 8'hF3, 1'b1);
    wait_cycles(200);
    env.set_extent(1, 8'hFF, 1'b1);
    wait_quiet();
    cache_habits(8'hFF, 0, 0, 0);
    foreach (env.hosts[h]) answer_after(h, 1, 8);

    port_counts(sent, recalls);
    for (int s = 0; s < NUM_SLICES; s++) begin
      longint unsigned counted_sent;
      longint unsigned counted_recalls;
      counter_of(s, CounterBiSent, counted_sent);
      counter_of(s, CounterRecall, counted_recalls);
      $display("slice %0d: %0d BIs and %0d recalls at the ports, bi_sent %0d, recall %0d", s, sent[s], recalls[s],
               counted_sent, counted_recalls);
      check(counted_sent == sent[s], $sformatf("slice %0d: bi_sent %0d, %0d BIs at the ports", s, counted_sent, sent[s]));
      check(counted_recalls == recalls[s], $sformatf("slice %0d: recall %0d, %0d recalls at the ports", s, counted_recalls,
                                                     recalls[s]));
      check(recalls[s] > 0, $sformatf("slice %0d: the traffic made no recall", s));
    end
    foreach (revoked[i]) lines.push_back(revoked[i]);
    write_all(lines);
  endtask
endclass

// BI_ACKs transferred in the cycle in which their BIs are taken, from an
// owner's BIs and from a recall's, in both slices. Each is the answer:
// nothing is stray or marked and the operation goes ahead before its
// timeout.
class bi_ack_same_cycle_test extends lam_bi_rules_test;
  localparam int unsigned Timeout = 300;
  localparam int unsigned StreamAfter = 100;  // the stream runs on after the update for the intake to resume

  function void expect_same_cycle(line_t line, logic [NUM_HOSTS-1:0] hosts, string what);
    foreach (hosts[h]) begin
      if (!hosts[h]) continue;
      check(bi_count(h, line) == 1 && ack_cycle(h, line) == bi_cycle(h, line),
            $sformatf("%s: host %0d BI of line 0x%0h taken at %0d and answered at %0d", what, h, line, bi_cycle(h, line),
                      ack_cycle(h, line)));
    end
  endfunction

  virtual task run();
    longint unsigned strays;
    longint unsigned timeouts;
    begin_rules_test();
    set_bi_timeout(Timeout);
    foreach (env.hosts[h]) env.hosts[h].ack_on_take = 1'b1;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      line_t line;
      line_t held[$];
      line_t incoming;
      lam_probe write;
      lam_probe fetch;
      longint unsigned last;

      // OWNER
      held_line(slice, 8'h46, line);
      issue_now(0, write_req(line, random_data()), write);
      wait_done(write);
      wait_quiet();
      expect_same_cycle(line, 8'h46, "WRITE");
      expect_bi_cycles(line, write.accept_cycle, 3, "WRITE");
      last = 0;
      foreach (env.hosts[h]) if (ack_cycle(h, line) > last) last = ack_cycle(h, line);
      check(write.trace_cycle >= last + AckToRecord && write.trace_cycle < write.accept_cycle + BiRequestDelay + Timeout,
            $sformatf("WRITE of line 0x%0h recorded %0d cycles after the last BI_ACK", line, write.trace_cycle - last));

      // RECALL
      filter_lines(held, slice, FilterWays);
      incoming = filter_line(slice, filter_set_of(held[0]));
      share_all(5, held);
      fetch = issue(1, read_s_req(incoming));
      wait_done(fetch);
      wait_quiet();
      expect_grant_bit(fetch, 1, "recall answered at take");
      check(fetch.response_cycle < fetch.accept_cycle + BiRequestDelay + Timeout,
            "READ_S with a recall answered at take waited for a timeout");
      foreach (held[i]) if (bi_count(5, held[i]) > 0) expect_same_cycle(held[i], 8'h20, "recall");
      held.push_back(incoming);
      held.push_back(line);
      write_all(held);
    end
    bi_counter(CounterBiStray, strays);
    bi_counter(CounterBiTimeout, timeouts);
    check(strays == 0 && timeouts == 0, $sformatf("%0d strays and %0d timeouts counted", strays, timeouts));
    expect_unresp(8'h00, "BI_ACKs at take");
    expect_log(ERR_BI_STRAY, 1'b0, -1, -1, "BI_ACKs at take");
    foreach (env.hosts[h]) env.hosts[h].ack_on_take = 1'b0;
    set_bi_timeout(BI_TIMEOUT_RESET);
  endtask
endclass

// The BI registers, counters 17 to 21 and log classes 8 and 9. Without
// LAM_BI they read 0, ignore writes and stay mapped, and the BI ports are
// held low. With it they are live.
class bi_registers_off_test extends lam_bi_rules_test;
  virtual function bit needs_back_invalidation();
    return 1'b0;
  endfunction

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] value;
    read_reg(addr, value);
    check(value == expected, $sformatf("%s (0x%0h) reads 0x%0h, 0x%0h expected", what, addr, value, expected));
  endtask

  virtual task run();
    bit bi = back_invalidation;
    logic [APB_DATA_W-1:0] value;

    start();
    monitor = new(env);
    fork
      monitor.run();
    join_none
    step();
    cycle_offset = env.cycle - monitor.cycle;
    watch_bi_ports();
    $display("registers_off: build %s LAM_BI", bi ? "with" : "without");

    read_reg(REG_BUILD, value);
    check(value[4] == bi, $sformatf("BUILD bit 4 is %b", value[4]));
    expect_reg(REG_BI_TIMEOUT, bi ? BI_TIMEOUT_RESET : 0, "BI_TIMEOUT");
    write_reg(REG_BI_TIMEOUT, 77);
    expect_reg(REG_BI_TIMEOUT, bi ? 77 : 0, "BI_TIMEOUT after a write");
    write_reg(REG_BI_TIMEOUT, BI_TIMEOUT_RESET);
    expect_reg(REG_BI_UNRESP, 0, "BI_UNRESP");
    write_reg(REG_BI_UNRESP, 32'hFF);
    expect_reg(REG_BI_UNRESP, 0, "BI_UNRESP after a write");
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
    expect_reg(REG_IRQ_ENABLE, bi ? 32'h3FF : 32'h0FF, "IRQ_ENABLE");

    // Counters are set by a write with LAM_BI, and ignore it without.
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = CounterBiSent; i <= CounterGrantRefused; i++) begin
        expect_reg(counter_addr(s, i), 0, $sformatf("slice %0d counter %0d", s, i));
        write_reg(counter_addr(s, i), 32'h1234 + i);
        expect_reg(counter_addr(s, i), bi ? 32'h1234 + i : 0, $sformatf("slice %0d counter %0d after a write", s, i));
        write_reg(counter_addr(s, i), 0);
      end
    end
    for (int c = ERR_BI_TIMEOUT; c <= ERR_BI_STRAY; c++) begin
      write_reg(REG_ERR_LOG + APB_ADDR_W'(16 * c), 1);
      for (int w = 0; w < 4; w++) expect_reg(REG_ERR_LOG + APB_ADDR_W'(16 * c + 4 * w), 0, $sformatf("ERR_LOG %0d word %0d", c, w));
    end

    // Traffic with READ_S, EVICT and the other opcodes leaves them at 0.
    if (!bi) check_bi_ops_refused();
    begin
      line_t lines[$];
      for (int i = 0; i < 8; i++) lines.push_back(make_line(i % 2, 9 + i, 5700));
      weight_error = 10;
      random_traffic(lines, 30);
      foreach (lines[i]) send(i % NUM_HOSTS, request(i % 2 ? OP_EVICT : OP_READ_S, ET_U64, addr_of(lines[i])));
      wait_quiet();
      weight_error = 0;
    end
    if (!bi) begin
      read_reg(REG_IRQ_STATUS, value);
      check(value[ERR_BI_STRAY:ERR_BI_TIMEOUT] == 0, $sformatf("IRQ_STATUS 0x%0h has a BI class set", value));
      check(value[ERR_REQUEST], "IRQ_STATUS has no request error after READ_S and EVICT were refused");
      for (int s = 0; s < NUM_SLICES; s++)
        for (int i = CounterBiSent; i <= CounterGrantRefused; i++)
          expect_reg(counter_addr(s, i), 0, $sformatf("slice %0d counter %0d after traffic", s, i));
      for (int c = ERR_BI_TIMEOUT; c <= ERR_BI_STRAY; c++)
        for (int w = 0; w < 4; w++)
          expect_reg(REG_ERR_LOG + APB_ADDR_W'(16 * c + 4 * w), 0, $sformatf("ERR_LOG %0d word %0d after traffic", c, w));
    end else begin
      longint unsigned refused;
      counter_of(0, CounterGrantRefused, refused);
      check(env.sb.grants + refused > 0, "no READ_S counted with LAM_BI");
    end
  endtask
endclass

// EVICT of an accumulating line is served without a fold, at the hit
// latency, and the READ after it folds once.
class bi_evict_no_fold_test extends lam_bi_rules_test;
  virtual task run();
    lam_etype_e formats[$];
    begin_rules_test();
    formats.push_back(ET_F32);
    if (env.sb.half) formats.push_back(ET_BF16);
    if (!env.sb.combine) $display("evict_no_fold: the build has no accumulation, so no fold is expected at all");
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (formats[f]) begin
        line_t line = filter_line(slice, 1500 + 4 * f + slice);
        lam_probe evict;
        lam_probe read;
        longint unsigned from;
        longint unsigned folds_before;
        longint unsigned folds_after;
        int unsigned expected;
        string what = $sformatf("slice %0d %s", slice, formats[f].name());

        send(0, fetch_add_req(line, 0, 1));
        wait_quiet();
        from = now();
        send(1, fadd_req(line, formats[f], formats[f] == ET_F32 ? 64'h3F80_0000 : 64'h3F80));
        wait_quiet();
        counter_of(slice, FoldCounter, folds_before);
        evict = issue(2, evict_req(line));
        wait_done(evict);
        wait_quiet();
        counter_of(slice, FoldCounter, folds_after);
        expect_rsp(evict, ST_OK, 0, what);
        check(evict.rsp.grant == 0 && evict.rsp.data == '0, $sformatf("%s: EVICT answered with grant or data", what));
        check(evict.response_cycle - evict.accept_cycle == 15, $sformatf("%s: EVICT of an accumulating line answered in %0d cycles",
                                                                   what, evict.response_cycle - evict.accept_cycle));
        check(records_of(line, TR_FOLD, from) == 0, $sformatf("%s: %0d folds up to the EVICT", what, records_of(line, TR_FOLD, from)));
        check(folds_after == folds_before, $sformatf("%s: fold counted %0d for the EVICT", what, folds_after - folds_before));

        send(3, fadd_req(line, formats[f], formats[f] == ET_F32 ? 64'h4000_0000 : 64'h4000));
        wait_quiet();
        read = issue(4, read_req(line));
        wait_done(read);
        wait_quiet();
        expected = env.sb.combine;
        check(records_of(line, TR_FOLD, from) == expected,
              $sformatf("%s: %0d folds after the READ, %0d expected", what, records_of(line, TR_FOLD, from), expected));
        counter_of(slice, FoldCounter, folds_after);
        check(folds_after == folds_before + expected, $sformatf("%s: fold counted %0d for the READ", what,
                                                                folds_after - folds_before));
      end
    end
  endtask
endclass

// A changing operation on a cached line whose holders are all marked goes
// ahead at once and is answered in 15 cycles, with no BI.
class bi_marked_latency_test extends lam_bi_rules_test;
  localparam int unsigned HitLatency = 15;

  virtual task run();
    line_t marking;
    line_t lines[$];
    lam_host_req_t ops[$];
    begin_rules_test();

    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int op = 0; op < 3; op++) begin
        line_t line;
        held_line(slice, op == 0 ? 8'h02 : 8'h06, line);
        lines.push_back(line);
      end
    end

    // hosts 1 and 2 are marked by a timeout on another line
    held_line(0, 8'h06, marking);
    set_bi_timeout(30);
    silence(8'h06);
    send(0, write_req(marking, random_data()));
    wait_quiet();
    expect_unresp(8'h06, "hosts 1 and 2 timed out");

    foreach (lines[i]) begin
      lam_probe probe;
      lam_host_req_t req = '0;
      case (i % 3)
        0: req = fetch_add_req(lines[i], 2, 5);
        1: req = write_req(lines[i], random_data());
        default: req = atomic_req(OP_SWAP, ET_U64, lines[i], 3, 128'h1234);
      endcase
      issue_now(3 + i % 4, req, probe);
      wait_done(probe);
      wait_quiet();
      check(!probe.rec.miss, $sformatf("%s of line 0x%0h missed", req.op.name(), lines[i]));
      check(probe.response_cycle - probe.accept_cycle == HitLatency,
            $sformatf("%s of line 0x%0h with its holders marked answered in %0d cycles, %0d expected", req.op.name(),
                      lines[i], probe.response_cycle - probe.accept_cycle, HitLatency));
      check(bi_count_all(lines[i]) == 0, $sformatf("line 0x%0h: %0d BIs to marked holders", lines[i], bi_count_all(lines[i])));
    end
    release_hosts(8'h06);
    set_bi_timeout(BI_TIMEOUT_RESET);
    lines.push_back(marking);
    write_all(lines);
  endtask
endclass

function automatic lam_test create_bi_rules_test(string name);
  case (name)
    "bi_reset_rules": begin bi_reset_rules_test t = new(); return t; end
    "bi_non_changing": begin bi_non_changing_test t = new(); return t; end
    "bi_extent_recall": begin bi_extent_recall_test t = new(); return t; end
    "bi_timeout_cycles": begin bi_timeout_cycles_test t = new(); return t; end
    "bi_mark_rules": begin bi_mark_rules_test t = new(); return t; end
    "bi_counters": begin bi_counters_test t = new(); return t; end
    "bi_ack_same_cycle": begin bi_ack_same_cycle_test t = new(); return t; end
    "bi_registers_off": begin bi_registers_off_test t = new(); return t; end
    "bi_evict_no_fold": begin bi_evict_no_fold_test t = new(); return t; end
    "bi_marked_latency": begin bi_marked_latency_test t = new(); return t; end
    default: return null;
  endcase
endfunction
