// BACK-INVALIDATION AT THE LOCK TABLE

// A READ_S taken in right behind a READ_S of its line that found every way
// of the set pinned, swept across the cycle in which one way is unpinned.
// The same READ_S alone, accepted in the same cycle, shows when its intake
// finds a way. Where it does, the READ_S behind the refused one must reserve
// that way too and be granted.
class bi_lock_reserve_after_refusal_test extends lam_bi_test;
  localparam int unsigned ShortPin = 120;  // read latency of the pin that ends
  localparam int unsigned LongPin = 500;
  localparam int First = -6;
  localparam int Last = 12;

  // One way of a full set is unpinned when its READ returns. The READ_S are
  // accepted relative to that READ's AR.
  task automatic one_case(int offset, bit pair, output bit first_grant, output bit second_grant);
    line_t held[$];
    line_t incoming;
    lam_probe pins[$];
    lam_probe first;
    lam_probe second;
    longint unsigned start;
    int unsigned reads[$];
    filter_lines(held, 0, FilterWays);
    incoming = filter_line(0, filter_set_of(held[0]));
    foreach (held[i]) share(i % 4, held[i]);
    foreach (held[i]) env.mem.read_latency_lines[held[i]] = i == 0 ? ShortPin : LongPin;
    foreach (held[i]) reads.push_back(count_of(held[i], "ar"));
    foreach (held[i]) pins.push_back(issue(7, read_req(held[i])));
    foreach (held[i]) wait_count(held[i], "ar", reads[i] + 1);
    foreach (held[i]) env.mem.read_latency_lines.delete(held[i]);

    start = event_cycle(held[0], "ar", reads[0]) + ShortPin + longint'(offset);
    if (pair) first = issue_at(5, read_s_req(incoming), start - 1);
    second = issue_at(6, read_s_req(incoming), start);
    if (pair) wait_done(first);
    wait_done(second);
    check(second.accept_cycle == start, $sformatf("offset %0d: READ_S accepted at %0d, %0d planned", offset,
                                                  second.accept_cycle, start));
    first_grant = pair && first.responded && first.rsp.grant;
    second_grant = second.responded && second.rsp.grant;
    foreach (pins[i]) wait_done(pins[i]);
    wait_quiet();
    held.push_back(incoming);
    write_all(held);
  endtask

  virtual task run();
    bit alone[int];
    int granted_alone = 0;
    begin_bi_test();
    for (int offset = First; offset <= Last; offset++) begin
      bit unused_first;
      one_case(offset, 1'b0, unused_first, alone[offset]);
      granted_alone += alone[offset];
    end
    check(granted_alone > 0 && granted_alone <= Last - First,
          $sformatf("the lone READ_S was granted at %0d of %0d offsets, the sweep misses the unpin", granted_alone,
                    Last - First + 1));
    for (int offset = First; offset <= Last; offset++) begin
      bit first_grant;
      bit second_grant;
      one_case(offset, 1'b1, first_grant, second_grant);
      $display("offset %0d: READ_S alone grant %0d, pair grants %0d and %0d", offset, alone[offset], first_grant,
               second_grant);
      if (alone[offset])
        check(second_grant, $sformatf("offset %0d: READ_S behind a refused READ_S of its line has grant 0, alone it is granted",
                                      offset));
    end
  endtask
endclass

// A changing operation right behind the EVICT of its line's last holder, and
// the same sequence on a line that no host holds. The specification has the
// change go ahead at once when no holder is left, so both take the same
// time from acceptance to response and to record. The change is accepted
// one to four cycles after the EVICT, since in the same cycle the port
// arbiter may order it first.
class bi_lock_change_behind_evict_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    set_latency(30);
    for (int gap = 1; gap <= 4; gap++) begin
      int latency[2];
      int record[2];
      for (int held = 0; held < 2; held++) begin
        line_t line = filter_line(gap % 2, 900 + 2 * gap + held);
        lam_probe evict;
        lam_probe change;
        longint unsigned start;
        send(2, fetch_add_req(line, 1, 1));
        wait_quiet();
        if (held == 1) share(0, line);
        else send(0, read_req(line));
        wait_quiet();
        start = now() + 4;
        evict = issue_at(0, evict_req(line), start);
        change = issue_at(1, fetch_add_req(line, 0, 1), start + gap);
        wait_done(evict);
        wait_done(change);
        wait_quiet();
        check(!env.hosts[0].holds(line), $sformatf("host 0 holds line 0x%0h after its EVICT", line));
        check(bi_count_all(line) == 0, $sformatf("gap %0d: %0d BIs for line 0x%0h, whose holder evicted it", gap,
                                                 bi_count_all(line), line));
        latency[held] = int'(change.response_cycle - change.accept_cycle);
        record[held] = int'(change.trace_cycle - change.accept_cycle);
      end
      $display("gap %0d: FETCH_ADD response %0d and record %0d cycles after acceptance behind the holder's EVICT, %0d and %0d without a holder",
               gap, latency[1], record[1], latency[0], record[0]);
      check(latency[1] == latency[0] && record[1] == record[0],
            $sformatf("gap %0d: FETCH_ADD behind the last holder's EVICT answered in %0d cycles (record %0d), %0d (record %0d) without a holder",
                      gap, latency[1], record[1], latency[0], record[0]));
    end
  endtask
endclass

// Requests to a line whose filter way is being recalled, swept across the
// cycle in which the recall ends. Each must wait for the recall, go ahead
// without a BI of its own and finish.
class bi_lock_recall_end_test extends lam_bi_test;
  localparam int unsigned AckDelay = 40;
  localparam int unsigned HoldPin = 400;
  localparam int First = -4;
  localparam int Last = 14;

  virtual task run();
    begin_bi_test();
    for (int offset = First; offset <= Last; offset++) begin
      line_t held[$];
      line_t other[$];
      line_t victim;
      line_t incoming;
      lam_probe pins[$];
      lam_probe fetch;
      lam_probe write;
      longint unsigned start;
      filter_lines(held, offset & 1, FilterWays);
      incoming = filter_line(offset & 1, filter_set_of(held[0]));
      victim = held[0];
      share_all(0, held);
      for (int i = 1; i < FilterWays; i++) other.push_back(held[i]);
      pin(other, pins, 7, HoldPin);

      answer_after(0, AckDelay, AckDelay);
      fetch = issue(1, read_s_req(incoming));
      wait_bi(0, victim);
      start = bi_cycle(0, victim) + AckDelay + longint'(offset);
      write = issue_at(2, write_req(victim, random_data()), start);
      wait_done(fetch);
      wait_done(write);
      answer_after(0, 1, 8);
      expect_grant_bit(fetch, 1, "reserves the recalled way");
      check(write.accept_cycle == start, $sformatf("offset %0d: WRITE accepted at %0d, %0d planned", offset,
                                                   write.accept_cycle, start));
      check(!write.traced || write.trace_cycle > ack_cycle(0, victim),
            $sformatf("offset %0d: WRITE of line 0x%0h took effect at %0d, before the recall ended at %0d", offset, victim,
                      write.trace_cycle, ack_cycle(0, victim)));
      check(bi_count(0, victim) == 1, $sformatf("offset %0d: %0d BIs of line 0x%0h to host 0, the recall's alone expected",
                                                offset, bi_count(0, victim), victim));
      note("WRITE acceptance less recall BI_ACK", int'(write.accept_cycle) - int'(ack_cycle(0, victim)));
      foreach (pins[i]) wait_done(pins[i]);
      wait_quiet();
      held.push_back(incoming);
      write_all(held);
    end
    require_some("WRITE acceptance less recall BI_ACK", -100, -1);
    require_some("WRITE acceptance less recall BI_ACK", 1, 100);
  endtask
endclass

// Many changes wait for BIs to one host, which never answers, so its mark
// ends all their waits at once. The entries then come back through the
// release queue one a cycle, and each change pushes its entry again when it
// issues, so the queue grows. Eight READs that pin the eight filter ways of
// a set return in that stretch. A READ_S of a ninth line of the set is
// accepted right after the last READ's response, when no other request to
// the set is open, so the specification requires its grant.
class bi_lock_unpin_backlog_test extends lam_bi_test;
  localparam int unsigned Changes = 48;
  localparam int unsigned Timeout = 200;
  localparam int unsigned PinLatency = 60;

  virtual task run();
    begin_bi_test();
    set_bi_timeout(Timeout);
    for (int variant = 0; variant < 8; variant++) begin
      line_t changed[$];
      line_t held[$];
      line_t incoming;
      lam_probe writes[$];
      lam_probe pins[$];
      lam_probe fetch;
      longint unsigned first;
      longint unsigned last;
      filter_lines(held, 0, FilterWays);
      incoming = filter_line(0, filter_set_of(held[0]));
      for (int i = 0; i < Changes; i++) changed.push_back(filter_line(0, 100 + i + 64 * (variant % 4)));
      foreach (held[i]) share(1 + i % 4, held[i]);
      share_all(0, changed);
      foreach (changed[i]) send(5, fetch_add_req(changed[i], 1, 1));
      wait_quiet();
      share_all(0, changed);

      env.hosts[0].ack_never = 1'b1;
      foreach (changed[i]) writes.push_back(issue(1 + i % 5, write_req(changed[i], random_data())));
      while (!writes[0].accepted) step();
      first = writes[0].accept_cycle;
      foreach (held[i]) env.mem.read_latency_lines[held[i]] = PinLatency;
      pins.push_back(issue_at(7, read_req(held[0]), first + Timeout + 10 * variant - PinLatency));
      for (int i = 1; i < FilterWays; i++) pins.push_back(issue(7, read_req(held[i])));
      foreach (pins[i]) wait_done(pins[i], 2 * Timeout);
      last = 0;
      foreach (pins[i]) if (pins[i].response_cycle > last) last = pins[i].response_cycle;
      fetch = issue_at(6, read_s_req(incoming), last + 1);
      wait_done(fetch);
      foreach (writes[i]) wait_done(writes[i], 4 * Timeout);
      foreach (held[i]) env.mem.read_latency_lines.delete(held[i]);
      $display("variant %0d: last pinning READ answered %0d cycles after the first change was accepted, READ_S grant %0d",
               variant, int'(last) - int'(first), fetch.rsp.grant);
      expect_grant_bit(fetch, 1, $sformatf("variant %0d, accepted right after the pinning READs", variant));
      wait_quiet();
      env.hosts[0].ack_never = 1'b0;
      env.hosts[0].host_reset();
      clear_unresp(8'h01);
      clear_log(ERR_BI_TIMEOUT);
      held.push_back(incoming);
      write_all(held);
    end
  endtask
endclass

// A host that holds a line is marked by its timeout on another line, swept
// across the cycle in which a FETCH_ADD of the held line is taken in, so
// that in one case the owner is granted with the host, now marked, still in
// its entry's mask. The FETCH_ADD misses, and the host is reset and its mark
// cleared before its fill slot issues, which the specification allows.
class bi_lock_mark_cleared_test extends lam_bi_test;
  localparam int unsigned Timeout = 100;
  localparam int unsigned Hold = 300;  // read latency of the changed line
  localparam int unsigned Lead = 96;  // FETCH_ADD acceptance after the WRITE's, at offset 0

  virtual task run();
    begin_bi_test();
    set_bi_timeout(Timeout);
    for (int offset = 0; offset < 20; offset++) begin
      line_t line = filter_line(0, 960 + 2 * offset);
      line_t other = filter_line(0, 961 + 2 * offset);
      lam_probe write;
      lam_probe change;
      int unsigned reads;
      share(0, line);
      share(0, other);
      reads = count_of(line, "ar");
      env.mem.read_latency_lines[line] = Hold;

      env.hosts[0].ack_never = 1'b1;
      write = issue(2, write_req(other, random_data()));
      while (!write.accepted) step();
      change = issue_at(1, fetch_add_req(line, 0, 1), write.accept_cycle + Lead + offset);
      wait_count(line, "ar", reads + 1, 2 * Hold);
      wait_done(write, Hold);
      expect_unresp(8'h01, $sformatf("offset %0d: host 0 timed out", offset));
      env.hosts[0].ack_never = 1'b0;
      env.hosts[0].host_reset();
      clear_unresp(8'h01);
      check(!change.responded, $sformatf("offset %0d: FETCH_ADD of line 0x%0h answered before the mark was cleared",
                                         offset, line));
      wait_done(change, 2 * Hold);
      env.mem.read_latency_lines.delete(line);
      note("FETCH_ADD acceptance less WRITE acceptance", int'(change.accept_cycle) - int'(write.accept_cycle));

      // The mask kept the host, so the line goes back to the filter with it
      // and the WRITE below may send it a BI.
      wait_quiet();
      clear_log(ERR_BI_TIMEOUT);
      write_all('{line, other});
    end
  endtask
endclass

function automatic lam_test create_bi_lock_test(string name);
  case (name)
    "bi_lock_reserve_after_refusal": begin bi_lock_reserve_after_refusal_test t = new(); return t; end
    "bi_lock_change_behind_evict": begin bi_lock_change_behind_evict_test t = new(); return t; end
    "bi_lock_recall_end": begin bi_lock_recall_end_test t = new(); return t; end
    "bi_lock_unpin_backlog": begin bi_lock_unpin_backlog_test t = new(); return t; end
    "bi_lock_mark_cleared": begin bi_lock_mark_cleared_test t = new(); return t; end
    default: return null;
  endcase
endfunction
