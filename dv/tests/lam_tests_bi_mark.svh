// BACK-INVALIDATION AT A HOST'S MARK

class lam_bi_mark_test extends lam_bi_test;
  // Cycle m of the last mark, and the last cycle each port presented a BI,
  // in environment cycles. The interrupt of ERR_BI_TIMEOUT rises in cycle
  // m + 1, so the class must be enabled and its status clear.
  longint unsigned irq_cycle;
  longint unsigned bi_valid_cycle[NUM_HOSTS];
  bit watching;

  // Sampled between edges, where the outputs hold the values of the cycle
  // after env.cycle.
  task automatic watch();
    watching = 1'b1;
    while (watching) begin
      @(negedge env.ctl.clk);
      if (env.ctl.irq && irq_cycle == 0) irq_cycle = env.cycle + 1;
      foreach (env.hosts[h]) if (env.hosts[h].vif.bi_valid) bi_valid_cycle[h] = env.cycle + 1;
    end
  endtask

  function longint unsigned mark_cycle();
    return irq_cycle == 0 ? 0 : irq_cycle - 1;
  endfunction

  task automatic wait_mark(int unsigned limit = 4000);
    int unsigned waited = 0;
    while (irq_cycle == 0) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("no BI timeout interrupt after %0d cycles", limit));
        return;
      end
      step();
    end
  endtask

  task automatic rearm_mark();
    write_reg(REG_IRQ_STATUS, 32'h300);
    clear_log(ERR_BI_TIMEOUT);
    clear_log(ERR_BI_STRAY);
    irq_cycle = 0;
  endtask

  // environment cycle of the host's BI_ACK with this identifier after the
  // given cycle, or 0
  function longint unsigned ack_of(int unsigned host, lam_bi_id_t id, longint unsigned after);
    foreach (env.hosts[host].acks_done[i])
      if (env.hosts[host].acks_done[i].id == id && env.hosts[host].ack_cycles[i] > after)
        return env.hosts[host].ack_cycles[i];
    return 0;
  endfunction

  // the last such BI_ACK, or 0
  function longint unsigned last_ack_of(int unsigned host, lam_bi_id_t id);
    longint unsigned cycle = 0;
    foreach (env.hosts[host].acks_done[i])
      if (env.hosts[host].acks_done[i].id == id) cycle = env.hosts[host].ack_cycles[i];
    return cycle;
  endfunction

  // The host's answer to a BI it has taken is moved to be transferred in
  // the given environment cycle. The agent presents an answer in the cycle
  // after the one it falls due in.
  function void retime_answer(int unsigned host, lam_bi_id_t id, longint unsigned cycle);
    foreach (env.hosts[host].answers[i]) begin
      if (env.hosts[host].answers[i].id == id && !env.hosts[host].answers[i].stray) begin
        lam_host_agent::bi_answer_t answer = env.hosts[host].answers[i];
        env.hosts[host].answers.delete(i);
        answer.due = cycle - 1;
        env.hosts[host].add_answer(answer);
        return;
      end
    end
    check(1'b0, $sformatf("host %0d has no answer to retime for index %0d gen %0d", host, id.index, id.gen));
  endfunction
endclass

// A host is marked while its port presents a BI, then is reset and takes
// BIs again before its mark is cleared. Its lock entry sends BIs twice
// more, the second time to that host with the first BI's identifier. Were
// the first BI still presented after the mark, the host would take it after
// its reset and answer it late, and that answer would end the third use's
// BI. The port must drop it at the mark, and the third use must wait for
// the host's own answer.
class bi_mark_presented_test extends lam_bi_mark_test;
  localparam int unsigned LateDelay = 2000;

  virtual task run();
    longint unsigned strays_before;
    longint unsigned strays_after;
    begin_bi_test();
    fork
      watch();
    join_none
    for (int round = 0; round < 2; round++) begin
      line_t line = filter_line(round, 620 + round);
      lam_probe first;
      lam_probe second;
      lam_probe third;
      lam_bi_t presented;
      lam_bi_t reused;
      longint unsigned m;
      longint unsigned taken;
      longint unsigned answered;

      rearm_mark();
      set_bi_timeout(200);
      share(0, line);
      bi_counter(CounterBiStray, strays_before);

      // first use: host 0 takes no BI and is marked
      env.hosts[0].bi_stopped = 1'b1;
      first = issue(2, write_req(line, random_data()));
      while (!(env.hosts[0].vif.bi_valid && env.hosts[0].vif.bi.line == line)) step();
      presented = env.hosts[0].vif.bi;
      wait_done(first, 2000);
      wait_mark();
      m = mark_cycle();
      step(4);
      check(bi_valid_cycle[0] + 1 == m,
            $sformatf("round %0d: host 0's port presented its BI last in cycle %0d, the mark is in cycle %0d",
                      round, bi_valid_cycle[0], m));
      expect_unresp(8'h01, $sformatf("round %0d, host 0 marked", round));

      // Host 0 is reset, takes BIs again and answers the next one late.
      env.hosts[0].host_reset();
      env.hosts[0].late_acks = 1;
      env.hosts[0].late_delay = LateDelay;
      env.hosts[0].bi_stopped = 1'b0;
      step(2);
      clear_unresp(8'h01);
      expect_unresp(8'h00, $sformatf("round %0d, mark cleared", round));
      set_bi_timeout(2 * LateDelay);

      // second use: a BI to host 1 only
      share(1, line);
      second = issue(3, write_req(line, random_data()));
      wait_done(second);
      check(bi_count(1, line) == 1 && bi_of(1, line).id.index == presented.id.index
            && bi_of(1, line).id.gen != presented.id.gen,
            $sformatf("round %0d: the second use sent host 1 no BI from lock entry %0d", round, presented.id.index));

      // third use: a BI to host 0 with the first one's identifier
      share(0, line, 1, "host 0 after its mark is cleared");
      answer_after(0, LateDelay, LateDelay);
      third = issue(4, write_req(line, random_data()));
      wait_bi(0, line, bi_count(0, line) + 1);
      reused = bi_of(0, line, bi_count(0, line) - 1);
      taken = bi_cycle(0, line, bi_count(0, line) - 1) + cycle_offset;
      check(reused.id == presented.id,
            $sformatf("round %0d: the third use's BI has index %0d gen %0d, the first had index %0d gen %0d", round,
                      reused.id.index, reused.id.gen, presented.id.index, presented.id.gen));
      wait_done(third, 3 * LateDelay);
      answer_after(0, 1, 8);
      env.hosts[0].late_acks = 0;
      wait_quiet();

      // Its own answer is the host's last one with that identifier, due
      // LateDelay cycles after it took the BI.
      answered = last_ack_of(0, reused.id);
      check(answered > taken + LateDelay,
            $sformatf("round %0d: host 0 answered the third use's BI, taken in cycle %0d, in cycle %0d", round, taken,
                      answered));
      check(!third.traced || third.trace_cycle + cycle_offset > answered,
            $sformatf("round %0d: the third WRITE of line 0x%0h took effect in cycle %0d, before host 0 answered its BI in cycle %0d",
                      round, line, third.trace_cycle + cycle_offset, answered));
      check(bi_count(0, line) == 1,
            $sformatf("round %0d: host 0 took %0d BIs of line 0x%0h, only the third use's expected", round,
                      bi_count(0, line), line));
      bi_counter(CounterBiStray, strays_after);
      check(strays_after == strays_before,
            $sformatf("round %0d: bi_stray counts %0d new, none expected", round, strays_after - strays_before));
      set_bi_timeout(BI_TIMEOUT_RESET);
      write_all('{line});
    end
    watching = 1'b0;
  endtask
endclass

// A host is marked by a timeout in one slice while a BI of the other slice
// is pending for it. Its answer to that BI is transferred from four cycles
// before the mark to the mark's own cycle. An answer transferred in cycle
// m - 1 or earlier ends its BI and is no stray, and one transferred in
// cycle m is a stray.
class bi_mark_other_slice_test extends lam_bi_mark_test;
  localparam int unsigned Timeout = 200;
  localparam int unsigned SecondDelay = 20;  // second WRITE after the first
  localparam int unsigned IdleMark = 10;  // acceptance to the mark, beyond the timeout

  virtual task run();
    bit hit_last = 1'b0;
    begin_bi_test();
    fork
      watch();
    join_none
    for (int offset = -3; offset <= 1; offset++) begin
      line_t timed = filter_line(0, 640 + offset + 4);
      line_t answered_line = filter_line(1, 650 + offset + 4);
      lam_probe first;
      lam_probe second;
      lam_bi_t pending;
      longint unsigned strays_before;
      longint unsigned strays_after;
      longint unsigned predicted;
      longint unsigned m;
      longint unsigned sent;
      logic [APB_DATA_W-1:0] log_valid;

      rearm_mark();
      set_bi_timeout(Timeout);
      share(0, timed);
      share(0, answered_line);
      wait_quiet();
      bi_counter(CounterBiStray, strays_before);

      // Both BIs are answered only when retimed, and the first never.
      env.hosts[0].late_acks = 2;
      env.hosts[0].late_delay = 20 * Timeout;
      first = issue(2, write_req(timed, random_data()));
      second = issue(3, write_req(answered_line, random_data()), SecondDelay);
      wait_bi(0, timed);
      wait_bi(0, answered_line);
      pending = bi_of(0, answered_line);
      predicted = first.accept_cycle + cycle_offset + Timeout + IdleMark;
      retime_answer(0, pending.id, longint'(predicted) - 1 + longint'(offset));
      wait_mark();
      m = mark_cycle();
      wait_done(first, 2000);
      wait_done(second, 2000);
      step(8);
      sent = ack_of(0, pending.id, 0);
      check(m == predicted, $sformatf("offset %0d: mark in cycle %0d, cycle %0d expected on an idle engine", offset, m,
                                       predicted));
      check(sent != 0, $sformatf("offset %0d: the answer was not sent", offset));
      hit_last |= sent + 1 == m;
      bi_counter(CounterBiStray, strays_after);
      read_reg(REG_ERR_LOG + APB_ADDR_W'(16 * ERR_BI_STRAY), log_valid);
      if (sent < m) begin
        check(strays_after == strays_before && !log_valid[0],
              $sformatf("offset %0d: BI_ACK transferred in cycle m - %0d counted %0d strays, log valid %b", offset,
                        m - sent, strays_after - strays_before, log_valid[0]));
      end else begin
        check(strays_after == strays_before + 1 && log_valid[0],
              $sformatf("offset %0d: BI_ACK transferred in cycle m + %0d counted %0d strays, log valid %b", offset,
                        sent - m, strays_after - strays_before, log_valid[0]));
      end
      expect_unresp(8'h01, $sformatf("offset %0d", offset));

      env.hosts[0].late_acks = 0;
      env.hosts[0].host_reset();
      clear_unresp(8'h01);
      wait_quiet();
      set_bi_timeout(BI_TIMEOUT_RESET);
      write_all('{timed, answered_line});
    end
    check(hit_last, "no BI_ACK was transferred in cycle m - 1");
    watching = 1'b0;
  endtask
endclass

function automatic lam_test create_bi_mark_test(string name);
  case (name)
    "bi_mark_presented": begin bi_mark_presented_test t = new(); return t; end
    "bi_mark_other_slice": begin bi_mark_other_slice_test t = new(); return t; end
    default: return null;
  endcase
endfunction
