// BACK-INVALIDATION

class lam_bi_test extends lam_model_test;
  localparam int unsigned FilterWays = SFILT_WAYS;
  localparam int unsigned PinCycles = 1500;  // read latency that keeps a pinning READ's lock
  localparam int unsigned CounterBiSent = 17;
  localparam int unsigned CounterBiTimeout = 18;
  localparam int unsigned CounterBiStray = 19;
  localparam int unsigned CounterRecall = 20;
  localparam int unsigned CounterGrantRefused = 21;

  int unsigned next_filter_set = 40;
  int unsigned next_filter_index = 1;
  longint unsigned cycle_offset;  // environment cycle less monitor cycle

  // ADDRESSES
  // PA[15:7] selects the filter set, so the lines of one set share PA[15:6]
  // and differ above PA[15].
  function line_t filter_line(int unsigned slice, int unsigned set, int unsigned extent = 0);
    int unsigned k = next_filter_index++;
    return make_line(slice, set % 32, (k << 4) | (set / 32), extent);
  endfunction

  function void filter_lines(ref line_t lines[$], input int unsigned slice, int unsigned count, int set = -1,
                             int unsigned extent = 0);
    int unsigned chosen = set;
    if (set < 0) begin
      chosen = next_filter_set;
      next_filter_set++;
    end
    for (int i = 0; i < count; i++) lines.push_back(filter_line(slice, chosen % SFILT_SETS, extent));
  endfunction

  function int unsigned filter_set_of(line_t line);
    return int'(line[9:1]);
  endfunction

  // REQUESTS
  function lam_host_req_t read_s_req(line_t line);
    return request(OP_READ_S, ET_U64, addr_of(line));
  endfunction

  function lam_host_req_t evict_req(line_t line);
    return request(OP_EVICT, ET_U64, addr_of(line));
  endfunction

  // SHARING
  task automatic share(int unsigned host, line_t line, int expect_grant = 1, string what = "");
    lam_probe probe = issue(host, read_s_req(line));
    wait_done(probe);
    expect_grant_bit(probe, expect_grant, what);
  endtask

  task automatic share_all(int unsigned host, line_t lines[$], int expect_grant = 1, string what = "");
    lam_probe probes[$];
    foreach (lines[i]) probes.push_back(issue(host, read_s_req(lines[i])));
    foreach (probes[i]) begin
      wait_done(probes[i]);
      expect_grant_bit(probes[i], expect_grant, what);
    end
  endtask

  function void expect_grant_bit(lam_probe probe, int grant, string what = "");
    string name = $sformatf("host %0d READ_S line 0x%0h%s", probe.host, line_of(probe.req.addr),
                            what == "" ? "" : {" (", what, ")"});
    if (!probe.responded) return;
    check(probe.rsp.status == ST_OK, $sformatf("%s: status %s", name, probe.rsp.status.name()));
    if (grant >= 0)
      check(probe.rsp.grant == 1'(grant), $sformatf("%s: grant %b, expected %0d", name, probe.rsp.grant, grant));
    if (grant == 1 && probe.rsp.grant && bi_count(probe.host, line_of(probe.req.addr), probe.accept_cycle) == 0)
      check(env.hosts[probe.host].holds(line_of(probe.req.addr)), $sformatf("%s: granted but not kept", name));
  endfunction

  // Plain READs whose memory reads are held keep the lines locked, which
  // pins their filter ways.
  task automatic pin(line_t lines[$], ref lam_probe probes[$], input int unsigned host = 7,
                     int unsigned cycles = PinCycles);
    int unsigned reads[$];
    foreach (lines[i]) begin
      reads.push_back(count_of(lines[i], "ar"));
      env.mem.read_latency_lines[lines[i]] = cycles;
      probes.push_back(issue(host, read_req(lines[i])));
    end
    foreach (lines[i]) wait_count(lines[i], "ar", reads[i] + 1);
    foreach (lines[i]) env.mem.read_latency_lines.delete(lines[i]);
  endtask

  // BI OBSERVATION
  function int unsigned bi_count(int unsigned host, line_t line, longint unsigned after = 0);
    int unsigned count = 0;
    foreach (env.hosts[host].bis_seen[i]) begin
      if (env.hosts[host].bis_seen[i].line == line && env.hosts[host].bi_cycles[i] - cycle_offset >= after) count++;
    end
    return count;
  endfunction

  function int unsigned bi_count_all(line_t line, longint unsigned after = 0);
    int unsigned count = 0;
    foreach (env.hosts[h]) count += bi_count(h, line, after);
    return count;
  endfunction

  // cycle of the host's n-th BI of the line, or 0
  function longint unsigned bi_cycle(int unsigned host, line_t line, int unsigned n = 0);
    foreach (env.hosts[host].bis_seen[i]) begin
      if (env.hosts[host].bis_seen[i].line != line) continue;
      if (n == 0) return env.hosts[host].bi_cycles[i] - cycle_offset;
      n--;
    end
    return 0;
  endfunction

  function lam_bi_t bi_of(int unsigned host, line_t line, int unsigned n = 0);
    foreach (env.hosts[host].bis_seen[i]) begin
      if (env.hosts[host].bis_seen[i].line != line) continue;
      if (n == 0) return env.hosts[host].bis_seen[i];
      n--;
    end
    return '0;
  endfunction

  // cycle of the host's n-th BI_ACK for the line, or 0
  function longint unsigned ack_cycle(int unsigned host, line_t line, int unsigned n = 0);
    foreach (env.hosts[host].acks_done[i]) begin
      if (env.hosts[host].acks_done[i].stray || env.hosts[host].acks_done[i].line != line) continue;
      if (n == 0) return env.hosts[host].ack_cycles[i] - cycle_offset;
      n--;
    end
    return 0;
  endfunction

  task automatic wait_bi(int unsigned host, line_t line, int unsigned count = 1, int unsigned limit = 4000);
    int unsigned waited = 0;
    while (bi_count(host, line) < count) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("host %0d: BI %0d of line 0x%0h not seen after %0d cycles", host, count, line, limit));
        return;
      end
      step();
    end
  endtask

  task automatic wait_ack(int unsigned host, line_t line, int unsigned count = 1, int unsigned limit = 4000);
    int unsigned waited = 0;
    while (ack_cycle(host, line, count - 1) == 0) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("host %0d: BI_ACK %0d of line 0x%0h not sent after %0d cycles", host, count, line, limit));
        return;
      end
      step();
    end
  endtask

  function void answer_after(int unsigned host, int unsigned low, int unsigned high);
    env.hosts[host].ack_delay_min = low;
    env.hosts[host].ack_delay_max = high;
  endfunction

  // REGISTERS
  task automatic set_bi_timeout(int unsigned cycles);
    write_reg(REG_BI_TIMEOUT, APB_DATA_W'(cycles));
  endtask

  task automatic expect_unresp(logic [NUM_HOSTS-1:0] hosts, string what);
    logic [APB_DATA_W-1:0] value;
    read_reg(REG_BI_UNRESP, value);
    check(value[NUM_HOSTS-1:0] == hosts, $sformatf("%s: BI_UNRESP 0x%0h, expected 0x%0h", what, value, hosts));
  endtask

  task automatic clear_unresp(logic [NUM_HOSTS-1:0] hosts);
    write_reg(REG_BI_UNRESP, APB_DATA_W'(hosts));
    foreach (hosts[h]) if (hosts[h]) env.copies.forget(h);
  endtask

  // The log record of the class, if valid, with the host and the address
  // it should hold. A negative host or address is not compared.
  task automatic expect_log(lam_err_class_e cls, bit valid, int host, longint address, string what);
    logic [APB_DATA_W-1:0] words[4];
    for (int w = 0; w < 4; w++) read_reg(REG_ERR_LOG + APB_ADDR_W'(16 * cls + 4 * w), words[w]);
    check(words[0][0] == valid, $sformatf("%s: ERR_LOG %s VALID %b, expected %b", what, cls.name(), words[0][0], valid));
    if (!valid || !words[0][0]) return;
    if (host >= 0)
      check(words[1][HOST_W-1:0] == HOST_W'(host), $sformatf("%s: ERR_LOG %s host %0d, expected %0d", what, cls.name(),
                                                            words[1][HOST_W-1:0], host));
    if (address >= 0)
      check({words[3][19:0], words[2]} == 52'(address), $sformatf("%s: ERR_LOG %s address 0x%0h, expected 0x%0h", what,
                                                                 cls.name(), {words[3][19:0], words[2]}, address));
  endtask

  task automatic clear_log(lam_err_class_e cls);
    write_reg(REG_ERR_LOG + APB_ADDR_W'(16 * cls), 1);
  endtask

  task automatic bi_counter(int unsigned index, output longint unsigned total);
    logic [APB_DATA_W-1:0] value;
    total = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_counter(s, index, value);
      total += value;
    end
  endtask

  task automatic expect_irq_bit(lam_err_class_e cls, bit value, string what);
    logic [APB_DATA_W-1:0] status;
    read_reg(REG_IRQ_STATUS, status);
    check(status[cls] == value, $sformatf("%s: IRQ_STATUS bit %0d is %b, expected %b", what, cls, status[cls], value));
  endtask

  // Every listed line is written once more, so that a copy that the engine
  // no longer lists is caught by the copies checker at the WRITE's record.
  task automatic write_all(line_t lines[$], int unsigned host = 6);
    foreach (lines[i]) send(host, write_req(lines[i], random_data()));
    wait_quiet();
  endtask

  // RANDOM TRAFFIC WITH COPIES
  // READ_S of a line the host holds is served from its copy, and an EVICT
  // of a line it does not hold is not sent.
  int unsigned weight_read_s = 25;
  int unsigned weight_evict = 5;

  function void shared_traffic(line_t lines[$], int unsigned per_host, logic [NUM_HOSTS-1:0] hosts = '1);
    foreach (env.hosts[h]) begin
      if (!hosts[h]) continue;
      for (int i = 0; i < per_host; i++) begin
        line_t line = lines[$urandom_range(lines.size() - 1)];
        int unsigned pick = $urandom_range(99);
        if (pick < weight_read_s) env.hosts[h].push(read_s_req(line), $urandom_range(gap_max), 1'b1, 1'b1);
        else if (pick < weight_read_s + weight_evict) env.hosts[h].push(evict_req(line), $urandom_range(gap_max), 1'b1, 1'b1);
        else send(h, random_req(line), $urandom_range(gap_max));
      end
    end
  endfunction

  function void cache_habits(logic [NUM_HOSTS-1:0] hosts, int unsigned drop, int unsigned evict, int unsigned read);
    foreach (env.hosts[h]) begin
      if (!hosts[h]) continue;
      env.hosts[h].drop_permille = drop;
      env.hosts[h].evict_permille = evict;
      env.hosts[h].cache_read_permille = read;
    end
  endfunction

  // BUILDS WITHOUT THE OPTION
  // READ_S and EVICT are then request errors, and that is all the test
  // checks.
  virtual function bit needs_back_invalidation();
    return 1'b1;
  endfunction

  // BI and BI_ACK cycles are taken in monitor cycles, as the probes are.
  task automatic begin_bi_test();
    begin_test();
    cycle_offset = env.cycle - monitor.cycle;
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
  endtask

  virtual function void report();
    super.report();
    foreach (env.hosts[h]) begin
      lam_host_agent agent = env.hosts[h];
      if (agent.bis_taken + agent.evicts_sent + agent.kept + agent.used_once == 0) continue;
      $display("host %0d: %0d BIs taken, %0d BI_ACKs sent, %0d unanswered, %0d EVICTs, %0d copies kept, %0d used once, %0d cache reads, %0d silent drops",
               h, agent.bis_taken, agent.acks_sent, agent.bis_unanswered, agent.evicts_sent, agent.kept,
               agent.used_once, agent.cache_reads, agent.drops);
    end
  endfunction
endclass

// R11, B1: a READ_S to a line whose filter way is being recalled. The other
// seven ways of the set are pinned, so the READ_S finds no way.
class bi_recalling_line_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int round = 0; round < 2; round++) begin
      line_t held[$];
      line_t other[$];
      line_t victim;
      line_t incoming;
      lam_probe pins[$];
      lam_probe fetch;
      lam_probe recalling;
      filter_lines(held, round, FilterWays);
      incoming = filter_line(round, filter_set_of(held[0]));
      victim = held[0];
      share_all(0, held);
      for (int i = 1; i < FilterWays; i++) other.push_back(held[i]);
      pin(other, pins);

      answer_after(0, 150, 150);
      fetch = issue(0, read_s_req(incoming));
      wait_bi(0, victim);
      recalling = issue(1, read_s_req(victim));
      wait_done(fetch);
      wait_done(recalling);
      answer_after(0, 1, 8);

      expect_grant_bit(fetch, 1, "reserves the recalled way");
      expect_grant_bit(recalling, 0, "line recalling, no way free");
      check(recalling.response_cycle > ack_cycle(0, victim),
            $sformatf("host 1 READ_S of recalling line 0x%0h answered at %0d, before the recall ended at %0d", victim,
                      recalling.response_cycle, ack_cycle(0, victim)));
      foreach (pins[i]) wait_done(pins[i]);
      wait_quiet();

      // the way holds the new line with host 0 alone
      begin
        longint unsigned from = now();
        send(2, write_req(incoming, random_data()));
        wait_quiet();
        check(bi_count(0, incoming, from) == 1, $sformatf("WRITE of line 0x%0h: %0d BIs to host 0, expected 1", incoming,
                                                          bi_count(0, incoming, from)));
        check(bi_count_all(incoming, from) == 1, $sformatf("WRITE of line 0x%0h: BIs to hosts other than 0", incoming));
        from = now();
        send(2, write_req(victim, random_data()));
        wait_quiet();
        check(bi_count_all(victim, from) == 0, $sformatf("WRITE of recalled line 0x%0h: %0d BIs, no holder expected",
                                                         victim, bi_count_all(victim, from)));
      end
      write_all(held);
    end
  endtask
endclass

// R12, B7: a BI_ACK that comes after its BI timed out, while the recall slot
// that sent it recalls again from the same host.
class bi_late_ack_test extends lam_bi_test;
  virtual task run();
    line_t held[$];
    line_t other[$];
    line_t victim;
    line_t incoming;
    lam_probe pins[$];
    lam_probe fetch;
    lam_probe second;
    longint unsigned stray_before;
    longint unsigned stray_after;
    longint unsigned timeouts;
    lam_bi_t first_bi;

    begin_bi_test();
    set_bi_timeout(200);
    filter_lines(held, 0, FilterWays);
    incoming = filter_line(0, filter_set_of(held[0]));
    victim = held[0];
    share_all(0, held);
    share(1, victim);
    for (int i = 1; i < FilterWays; i++) other.push_back(held[i]);
    pin(other, pins, 7, 3 * PinCycles);

    // host 0 answers 600 cycles late, host 1 at once
    env.hosts[0].late_acks = 1;
    env.hosts[0].late_delay = 600;
    bi_counter(CounterBiStray, stray_before);
    fetch = issue(2, read_s_req(incoming));
    wait_bi(0, victim);
    first_bi = bi_of(0, victim);
    check(first_bi.id.recall, $sformatf("BI of line 0x%0h to host 0 is not from a recall slot", victim));
    wait_done(fetch, 2000);
    expect_grant_bit(fetch, 1, "after the recall timed out");
    expect_unresp(8'h01, "host 0 timed out");
    expect_log(ERR_BI_TIMEOUT, 1'b1, 0, longint'({victim, 6'b0}), "host 0 timed out");
    expect_irq_bit(ERR_BI_TIMEOUT, 1'b1, "host 0 timed out");
    bi_counter(CounterBiTimeout, timeouts);
    check(timeouts == 1, $sformatf("bi_timeout counts %0d, expected 1", timeouts));

    // Host 0 drops its copies and its mark is cleared before its late
    // BI_ACK is sent. The host rules would have it forget that BI at its
    // reset. It is kept here on purpose, so that the late BI_ACK meets the
    // next use of the recall slot.
    env.hosts[0].host_reset(1'b0);
    clear_unresp(8'h01);
    expect_unresp(8'h00, "mark cleared");
    set_bi_timeout(BI_TIMEOUT_RESET);
    answer_after(0, 600, 600);
    share(0, incoming, 1, "host 0 after its reset");

    // Host 2 holds the incoming line too. A READ_S of the victim line
    // recalls the incoming line from hosts 0 and 2, from the same slot if
    // the slice takes the lowest free one.
    second = issue(3, read_s_req(victim));
    wait_bi(0, incoming);
    wait_done(second, 3000);
    check(ack_cycle(0, victim) != 0, "host 0 never sent its late BI_ACK");
    check(ack_cycle(0, victim) < ack_cycle(0, incoming),
          $sformatf("late BI_ACK at %0d was not sent while the second recall waited (its BI_ACK at %0d)",
                    ack_cycle(0, victim), ack_cycle(0, incoming)));
    check(second.response_cycle > ack_cycle(0, incoming),
          $sformatf("READ_S of line 0x%0h answered at %0d, before host 0 answered the recall of line 0x%0h at %0d",
                    victim, second.response_cycle, incoming, ack_cycle(0, incoming)));
    $display("recall slots: first BI id %0d gen %0d, second id %0d gen %0d", first_bi.id.index, first_bi.id.gen,
             bi_of(0, incoming).id.index, bi_of(0, incoming).id.gen);
    check(bi_of(0, incoming).id.recall && bi_of(0, incoming).id.index == first_bi.id.index,
          $sformatf("the second recall used slot %0d, not slot %0d, so the late BI_ACK did not meet the next use of its slot",
                    bi_of(0, incoming).id.index, first_bi.id.index));
    check(bi_of(0, incoming).id.gen != first_bi.id.gen,
          $sformatf("both uses of recall slot %0d have generation %0d", first_bi.id.index, first_bi.id.gen));
    answer_after(0, 1, 8);
    foreach (pins[i]) wait_done(pins[i], 6000);
    wait_quiet();
    bi_counter(CounterBiStray, stray_after);
    check(stray_after == stray_before + 1, $sformatf("bi_stray counts %0d new, expected 1", stray_after - stray_before));
    expect_log(ERR_BI_STRAY, 1'b1, 0, 0, "late BI_ACK");
    expect_irq_bit(ERR_BI_STRAY, 1'b1, "late BI_ACK");
    expect_unresp(8'h00, "after the late BI_ACK");
    write_all(held);
  endtask
endclass

// R14, B2: one host stops taking BIs under traffic of all eight hosts. A
// READ_S into a set full of its lines recalls one of them, and WRITEs of its
// other lines wait for their BIs, until the one timeout marks it.
class bi_unresponsive_host_test extends lam_bi_test;
  localparam int unsigned Window = 4000;
  localparam int unsigned TimeoutSlack = 200;  // intake and BI queueing ahead of the timeout
  localparam int unsigned QueueDepth = 2;  // traffic kept queued per host

  line_t lines[$];
  bit feeding[NUM_HOSTS];
  bit traffic_on;

  // Traffic is queued a few requests at a time, so that a request of the
  // test is not stuck behind it. A host whose feed is paused can send
  // requests that the port monitor follows.
  task automatic feed();
    while (traffic_on) begin
      foreach (env.hosts[h]) begin
        if (feeding[h] && env.hosts[h].queue.size() < QueueDepth) shared_traffic(lines, 1, NUM_HOSTS'(1) << h);
      end
      step();
    end
  endtask

  task automatic pause(int unsigned host);
    feeding[host] = 1'b0;
    while (env.hosts[host].queue.size() > 0 || env.hosts[host].vif.req_valid) step();
  endtask

  function void count_done(output longint unsigned done[NUM_HOSTS]);
    foreach (env.hosts[h]) done[h] = env.hosts[h].accepted - env.sb.outstanding[h].size();
  endfunction

  virtual task run();
    line_t full[$];
    line_t owned[$];
    line_t incoming;
    longint unsigned first[NUM_HOSTS];
    longint unsigned middle[NUM_HOSTS];
    longint unsigned after[NUM_HOSTS];
    longint unsigned start_cycle;
    longint unsigned stop_cycle;
    longint unsigned timeouts;
    longint unsigned sent;
    lam_probe recall;
    lam_probe late;

    begin_bi_test();
    filter_lines(full, 0, FilterWays);
    incoming = filter_line(0, filter_set_of(full[0]));
    for (int i = 0; i < 8; i++) owned.push_back(filter_line(1, 100 + i));
    for (int i = 0; i < 24; i++) lines.push_back(filter_line(i % 2, 120 + i % 12));
    share_all(0, full);
    share_all(0, owned);
    cache_habits(8'hFE, 2, 2, 20);
    gap_max = 6;

    // BASELINE
    traffic_on = 1'b1;
    foreach (feeding[h]) feeding[h] = h != 0;
    fork
      feed();
    join_none
    count_done(first);
    start_cycle = now();
    wait_cycles(Window);
    count_done(middle);
    stop_cycle = now();

    // Host 0 stops taking BIs. Host 1 recalls one of its lines, and the
    // other hosts write its other lines.
    env.hosts[0].bi_stopped = 1'b1;
    pause(1);
    recall = issue(1, read_s_req(incoming));
    foreach (owned[i]) env.hosts[1 + i % 7].push(write_req(owned[i], random_data()));
    while (!recall.accepted) step();
    feeding[1] = 1'b1;
    wait_done(recall, Window);
    expect_grant_bit(recall, 1, "after the recall timed out");
    check(!recall.responded || recall.response_cycle <= recall.accept_cycle + BI_TIMEOUT_RESET + TimeoutSlack,
          $sformatf("READ_S recalling from host 0 answered %0d cycles after acceptance, a timeout of %0d expected",
                    recall.response_cycle - recall.accept_cycle, BI_TIMEOUT_RESET));
    if (now() < stop_cycle + Window) wait_cycles(stop_cycle + Window - now());
    count_done(after);
    foreach (env.hosts[h]) begin
      if (h == 0) continue;
      $display("throughput host %0d: %0d requests per 1000 cycles before, %0d while host 0 takes no BI", h,
               (middle[h] - first[h]) * 1000 / (stop_cycle - start_cycle), (after[h] - middle[h]) * 1000 / (now() - stop_cycle));
      check(after[h] > middle[h], $sformatf("host %0d finished no request while host 0 took no BI", h));
    end
    expect_unresp(8'h01, "host 0 stopped taking BIs");
    expect_log(ERR_BI_TIMEOUT, 1'b1, 0, -1, "host 0 stopped taking BIs");
    expect_irq_bit(ERR_BI_TIMEOUT, 1'b1, "host 0 stopped taking BIs");
    check(env.ctl.irq, "irq low with the BI timeout class enabled and set");
    bi_counter(CounterBiTimeout, timeouts);
    check(timeouts >= 1 && timeouts <= NUM_SLICES, $sformatf("bi_timeout counts %0d, expected 1 or one per slice", timeouts));

    // A marked host's READ_S is answered without grant.
    late = issue(0, read_s_req(filter_line(0, 130)));
    wait_done(late, Window);
    expect_grant_bit(late, 0, "host 0 marked");
    traffic_on = 1'b0;
    wait_quiet();

    // After a reset of host 0 and the clearing of its mark it is granted again.
    env.hosts[0].bi_stopped = 1'b0;
    env.hosts[0].host_reset();
    clear_unresp(8'h01);
    write_reg(REG_IRQ_STATUS, 32'h100);
    share(0, filter_line(1, 131), 1, "host 0 after its mark is cleared");
    bi_counter(CounterBiSent, sent);
    $display("BIs sent by the slices: %0d", sent);
    cache_habits(8'hFE, 0, 0, 0);
    write_all(owned);
    write_all(full);
  endtask
endclass

// R15: a READ_S that waits behind a WRITE into a full filter set, sent
// 0 to 12 cycles after the WRITE, to the WRITE's line and to a new line.
// Variants 2 and 3 put a READ or a FETCH_ADD of the WRITE's line between
// them, swept so that its lock entry is taken in as the WRITE miss frees
// its own at the write response. Memory answers in a fixed time, so that
// the sweep crosses that cycle.
class bi_reserve_behind_write_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    set_latency(30);
    for (int variant = 0; variant < 4; variant++) begin
      for (int distance = 0; distance <= (variant < 2 ? 12 : 90); distance++) begin
        line_t held[$];
        line_t target;
        lam_probe write;
        lam_probe fetch;
        lam_probe between;
        filter_lines(held, distance % 2, FilterWays);
        share_all(1, held);
        share(2, held[0]);
        target = variant == 1 ? filter_line(distance % 2, filter_set_of(held[0])) : held[0];
        write = issue(3, write_req(held[0], random_data()));
        if (variant >= 2) between = issue(5, variant == 2 ? read_req(held[0]) : fetch_add_req(held[0], 0, 1), distance);
        fetch = issue(4, read_s_req(target), variant >= 2 ? distance + 1 : distance);
        wait_done(write);
        wait_done(fetch);
        if (variant >= 2) begin
          wait_done(between);
          if (between.traced && write.traced)
            note($sformatf("variant %0d: middle record less WRITE record", variant),
                 int'(between.trace_cycle) - int'(write.trace_cycle));
        end
        if (fetch.responded && write.responded && fetch.traced && write.traced)
          note($sformatf("record distance, variant %0d", variant), int'(fetch.trace_cycle) - int'(write.trace_cycle));
        // Behind the WRITE the line keeps its way or takes a new one, with
        // no request to another line of the set open, so the READ_S of that
        // line must be granted. The new line meets the WRITE's locked line in
        // its set, which allows grant 0.
        expect_grant_bit(fetch, variant == 1 ? -1 : 1, $sformatf("variant %0d, %0d cycles behind the WRITE", variant,
                                                                 distance));
        check(variant == 1 || !fetch.traced || !write.traced || fetch.trace_cycle > write.trace_cycle,
              $sformatf("READ_S of line 0x%0h sent %0d cycles after the WRITE took effect first", target, distance));
        wait_quiet();
        held.push_back(target);
        write_all(held);
      end
    end
  endtask
endclass

// A BI to the host that sends the change: a host holds L and WRITEs it.
class bi_self_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int round = 0; round < 8; round++) begin
      line_t line = filter_line(round % 2, 200 + round);
      lam_probe write;
      share(0, line);
      if (round >= 4) share(1, line);
      answer_after(0, 1 + 40 * (round % 4), 1 + 40 * (round % 4));
      write = issue(0, round % 2 ? write_req(line, random_data()) : fetch_add_req(line, 0, 3));
      wait_done(write);
      wait_quiet();
      check(bi_count(0, line) == 1, $sformatf("round %0d: %0d BIs to host 0 for its own change of line 0x%0h", round,
                                              bi_count(0, line), line));
      check(bi_count(1, line) == (round >= 4), $sformatf("round %0d: %0d BIs to host 1 for line 0x%0h", round,
                                                         bi_count(1, line), line));
      check(!write.traced || ack_cycle(0, line) == 0 || write.trace_cycle > ack_cycle(0, line),
            $sformatf("round %0d: the change of line 0x%0h took effect before host 0 answered its BI", round, line));
      check(!env.hosts[0].holds(line), $sformatf("round %0d: host 0 still holds line 0x%0h after its own change", round, line));
    end
    answer_after(0, 1, 8);
  endtask
endclass

// B6: a READ_S into a filter set whose eight ways are all pinned.
class bi_set_pinned_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int round = 0; round < 2; round++) begin
      line_t held[$];
      line_t incoming;
      lam_probe pins[$];
      lam_probe refused;
      lam_probe later;
      longint unsigned refused_before;
      longint unsigned refused_after;
      longint unsigned recalls_before;
      longint unsigned recalls_after;
      longint unsigned from;
      filter_lines(held, round, FilterWays);
      incoming = filter_line(round, filter_set_of(held[0]));
      foreach (held[i]) share(i % 4, held[i]);
      pin(held, pins);

      bi_counter(CounterGrantRefused, refused_before);
      bi_counter(CounterRecall, recalls_before);
      from = now();
      refused = issue(5, read_s_req(incoming));
      wait_done(refused);
      expect_grant_bit(refused, 0, "every way pinned");
      foreach (held[i])
        check(bi_count_all(held[i], from) == 0, $sformatf("pinned line 0x%0h recalled", held[i]));
      bi_counter(CounterGrantRefused, refused_after);
      bi_counter(CounterRecall, recalls_after);
      check(refused_after == refused_before + 1, $sformatf("grant_refused counts %0d new, expected 1",
                                                          refused_after - refused_before));
      check(recalls_after == recalls_before, $sformatf("recall counts %0d new, expected 0", recalls_after - recalls_before));
      foreach (pins[i]) wait_done(pins[i]);
      wait_quiet();

      // with the locks gone the READ_S recalls a way
      later = issue(5, read_s_req(incoming));
      wait_done(later);
      expect_grant_bit(later, 1, "ways unpinned");
      wait_quiet();
      held.push_back(incoming);
      write_all(held);
    end
  endtask
endclass

// A host that answers late, then never, then stops taking BIs. Each time
// it is marked once, and is then reset and its mark cleared. The WRITEs of
// slice 1 are sent StaggerCycles after those of slice 0, so that their BIs
// to host 0 are still pending at the mark, which ends them, and only slice 0
// counts the host.
class bi_host_late_never_test extends lam_bi_test;
  localparam int unsigned StaggerCycles = 20;

  virtual task run();
    line_t lines[$];
    longint unsigned timeouts;
    longint unsigned last = 0;
    begin_bi_test();
    set_bi_timeout(300);
    for (int phase = 0; phase < 3; phase++) begin
      line_t owned[$];
      lam_probe writes[$];
      for (int i = 0; i < 6; i++) owned.push_back(filter_line(i % 2, 300 + 8 * phase + i));
      share_all(0, owned);
      share_all(1, owned);
      case (phase)
        0: begin
          env.hosts[0].late_acks = 100;
          env.hosts[0].late_delay = 900;
        end
        1: env.hosts[0].ack_never = 1'b1;
        default: env.hosts[0].bi_stopped = 1'b1;
      endcase
      for (int i = 0; i < 6; i += 2) writes.push_back(issue(2 + i % 5, write_req(owned[i], random_data())));
      foreach (writes[i]) while (!writes[i].accepted) step();
      wait_cycles(StaggerCycles);
      for (int i = 1; i < 6; i += 2) writes.push_back(issue(2 + i % 5, write_req(owned[i], random_data())));
      foreach (writes[i]) wait_done(writes[i], 4000);
      foreach (writes[i]) lines.push_back(owned[i]);
      expect_unresp(8'h01, $sformatf("phase %0d", phase));
      expect_log(ERR_BI_TIMEOUT, 1'b1, 0, -1, $sformatf("phase %0d", phase));
      bi_counter(CounterBiTimeout, timeouts);
      check(timeouts == last + 1, $sformatf("phase %0d: bi_timeout counts %0d new, expected 1", phase, timeouts - last));
      last = timeouts;
      foreach (owned[i])
        check(bi_count(1, owned[i]) == 1, $sformatf("phase %0d: host 1 got %0d BIs for line 0x%0h", phase,
                                                    bi_count(1, owned[i]), owned[i]));
      env.hosts[0].late_acks = 0;
      env.hosts[0].ack_never = 1'b0;
      env.hosts[0].bi_stopped = 1'b0;
      wait_quiet();
      env.hosts[0].host_reset();
      clear_unresp(8'h01);
      clear_log(ERR_BI_TIMEOUT);
      clear_log(ERR_BI_STRAY);
      expect_unresp(8'h00, $sformatf("phase %0d cleared", phase));
    end
    write_all(lines);
  endtask
endclass

// Stray and late BI_ACKs are dropped, logged as class 9 and counted, and
// end no pending BI.
class bi_stray_ack_test extends lam_bi_test;
  virtual task run();
    line_t line;
    lam_bi_t bi;
    lam_bi_id_t wrong;
    lam_probe write;
    longint unsigned strays;
    longint unsigned timeouts;

    begin_bi_test();

    // A stray BI_ACK with nothing pending
    wrong = '0;
    wrong.index = 5;
    env.hosts[3].push_stray_ack(wrong);
    wait_cycles(20);
    bi_counter(CounterBiStray, strays);
    check(strays == 1, $sformatf("bi_stray counts %0d after one stray BI_ACK", strays));
    expect_log(ERR_BI_STRAY, 1'b1, 3, 0, "stray BI_ACK");
    expect_irq_bit(ERR_BI_STRAY, 1'b1, "stray BI_ACK");
    check(env.ctl.irq, "irq low with the stray class enabled and set");
    clear_log(ERR_BI_STRAY);
    write_reg(REG_IRQ_STATUS, 32'h200);

    // BI_ACKs with the pending BI's source and the other generation, with
    // another lock entry, and with a recall index above the slots end
    // nothing. The WRITE still waits for the real answer.
    line = filter_line(0, 400);
    share(0, line);
    answer_after(0, 200, 200);
    write = issue(1, write_req(line, random_data()));
    wait_bi(0, line);
    bi = bi_of(0, line);
    wrong = bi.id;
    wrong.gen = !wrong.gen;
    env.hosts[0].push_stray_ack(wrong, 5);
    wrong = bi.id;
    wrong.index = bi.id.index ^ 1;
    env.hosts[0].push_stray_ack(wrong, 10);
    wrong = '0;
    wrong.slice = bi.id.slice;
    wrong.recall = 1'b1;
    wrong.index = 7'h48;
    env.hosts[0].push_stray_ack(wrong, 15);
    wait_done(write, 2000);
    check(!write.traced || write.trace_cycle > ack_cycle(0, line),
          $sformatf("WRITE of line 0x%0h took effect at %0d, before the real BI_ACK at %0d", line, write.trace_cycle,
                    ack_cycle(0, line)));
    wait_quiet();
    bi_counter(CounterBiStray, strays);
    check(strays == 4, $sformatf("bi_stray counts %0d after four stray BI_ACKs", strays));
    expect_log(ERR_BI_STRAY, 1'b1, 0, 0, "BI_ACKs of the wrong source or generation");

    // A late BI_ACK after its BI timed out
    answer_after(0, 1, 8);
    set_bi_timeout(100);
    line = filter_line(1, 401);
    share(0, line);
    env.hosts[0].late_acks = 1;
    env.hosts[0].late_delay = 400;
    write = issue(2, write_req(line, random_data()));
    wait_done(write, 2000);
    wait_ack(0, line);
    wait_quiet();
    bi_counter(CounterBiStray, strays);
    bi_counter(CounterBiTimeout, timeouts);
    check(strays == 5, $sformatf("bi_stray counts %0d after the late BI_ACK, expected 5", strays));
    check(timeouts == 1, $sformatf("bi_timeout counts %0d, expected 1", timeouts));
    expect_unresp(8'h01, "late host");
  endtask
endclass

// An extent write removes hosts that hold copies of its lines, under
// traffic. The copies checker requires them to be gone when the write
// completes. Each slice has three lines of the extent in each of four
// adjacent filter sets, and WRITE misses with slow write responses keep one
// more line of sets 501 and 503 locked through the walk. Traffic on the
// extent's lines comes first, then every copy is taken again, and traffic
// on other lines runs through the write. Host 4 keeps its copies, so the
// write must send it no recall BI.
class bi_extent_revoke_test extends lam_bi_test;
  virtual task run();
    line_t lines[$];
    line_t locked[$];
    line_t busy[$];
    longint unsigned from;
    longint unsigned done;
    begin_bi_test();
    open_extents(1, 2);
    for (int i = 0; i < 24; i++) lines.push_back(filter_line(i % 2, 500 + i / 6, 1));
    for (int i = 0; i < 4; i++) locked.push_back(filter_line(i % 2, 501 + 2 * (i / 2), 1));
    for (int i = 0; i < 16; i++) busy.push_back(filter_line(i % 2, 540 + i, 2));
    share_all(5, locked);
    share_all(2, lines);
    share_all(3, lines);
    share_all(4, lines);
    cache_habits(8'hFF, 1, 1, 20);
    shared_traffic(lines, 60, 8'hE3);
    wait_quiet();

    cache_habits(8'hFF, 0, 0, 0);
    share_all(2, lines);
    share_all(3, lines);
    share_all(4, lines);
    cache_habits(8'hFF, 1, 1, 20);
    shared_traffic(busy, 300, 8'hFF);
    wait_cycles(100);
    foreach (locked[i]) begin
      env.mem.write_extra_lines[locked[i]] = 1500;
      send(6, write_req(locked[i], random_data()));
    end
    foreach (locked[i]) wait_count(locked[i], "aw", 1);

    from = now();
    env.set_extent(1, 8'hF3, 1'b1);  // hosts 2 and 3 removed
    done = now();
    foreach (env.hosts[4].bis_seen[i]) begin
      longint unsigned seen = env.hosts[4].bi_cycles[i] - cycle_offset;
      check(!(env.hosts[4].bis_seen[i].id.recall && seen >= from && seen <= done),
            $sformatf("host 4 got a recall BI for line 0x%0h at %0d, while hosts 2 and 3 left extent 1",
                      env.hosts[4].bis_seen[i].line, seen));
    end
    foreach (lines[i]) begin
      check(!env.hosts[2].holds(lines[i]), $sformatf("host 2 holds line 0x%0h after it left extent 1", lines[i]));
      check(!env.hosts[3].holds(lines[i]), $sformatf("host 3 holds line 0x%0h after it left extent 1", lines[i]));
    end
    wait_quiet();
    begin
      lam_probe denied = issue(2, read_s_req(lines[0]));
      wait_done(denied);
      expect_rsp(denied, ST_ACCESS_ERR, 0, "host 2 left the extent");
    end
    env.set_extent(1, 8'h00, 1'b0);
    wait_quiet();
    foreach (lines[i]) check(!env.hosts[4].holds(lines[i]), $sformatf("host 4 holds line 0x%0h after every host left extent 1", lines[i]));
    env.set_extent(1, 8'hFF, 1'b1);
    cache_habits(8'hFF, 0, 0, 0);
    env.mem.write_extra_lines.delete();
    foreach (locked[i]) lines.push_back(locked[i]);
    write_all(lines);
  endtask
endclass

// Reset while a recall waits for its BI_ACK, then a BI_ACK and a READ_S in
// the first cycles the ports take them.
class bi_reset_recall_test extends lam_bi_test;
  virtual task run();
    line_t held[$];
    line_t other[$];
    line_t incoming;
    lam_probe pins[$];
    lam_probe fetch;
    lam_probe first;
    lam_bi_id_t stale;
    longint unsigned strays;

    begin_bi_test();
    filter_lines(held, 1, FilterWays);
    incoming = filter_line(1, filter_set_of(held[0]));
    share_all(0, held);
    for (int i = 1; i < FilterWays; i++) other.push_back(held[i]);
    pin(other, pins);
    answer_after(0, 500, 500);
    fetch = issue(1, read_s_req(incoming));
    wait_bi(0, held[0]);
    stale = bi_of(0, held[0]).id;
    wait_cycles(20);

    // The engine, the host links and memory are reset together. The
    // extent table is clear after reset, so the first READ_S is refused.
    env.reset(16);
    monitor.reset();
    answer_after(0, 1, 8);
    env.hosts[0].push_stray_ack(stale);
    first = issue(2, read_s_req(incoming));
    for (int edge_number = 1; edge_number <= 8; edge_number++) begin
      @(posedge env.ctl.clk);
      check(env.hosts[0].vif.bi_ack_ready == (edge_number >= 4),
            $sformatf("bi_ack_ready sampled %b at edge %0d after release, high expected from the edge after the third",
                      env.hosts[0].vif.bi_ack_ready, edge_number));
    end
    start();
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
    wait_done(first);
    check(env.hosts[2].first_accept_cycle == env.hosts[2].first_ready_cycle,
          $sformatf("READ_S presented at reset release accepted at %0d, the port was ready at %0d",
                    env.hosts[2].first_accept_cycle, env.hosts[2].first_ready_cycle));
    foreach (env.hosts[0].acks_done[i]) begin
      if (env.hosts[0].acks_done[i].stray && env.hosts[0].ack_cycles[i] > env.release_cycle)
        check(env.hosts[0].ack_cycles[i] == env.release_cycle + 4,
              $sformatf("BI_ACK presented from reset release taken at edge %0d after release, the fourth expected",
                        env.hosts[0].ack_cycles[i] - env.release_cycle));
    end
    expect_rsp(first, ST_ACCESS_ERR, 0, "extent table clear after reset");
    share(2, incoming, 1, "after reset");
    wait_quiet();
    bi_counter(CounterBiStray, strays);
    check(strays == 1, $sformatf("bi_stray counts %0d after the BI_ACK sent at reset release", strays));
    expect_log(ERR_BI_STRAY, 1'b1, 0, 0, "BI_ACK sent at reset release");
    write_all('{incoming});
  endtask
endclass

// B3: an owner taken in while its line is recalled waits for the recall.
class bi_recall_write_wait_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int round = 0; round < 2; round++) begin
      line_t held[$];
      line_t victim;
      line_t incoming;
      lam_probe pins[$];
      lam_probe again;
      lam_probe fetch;
      lam_probe write;
      filter_lines(held, round, FilterWays - 1);
      victim = filter_line(round, filter_set_of(held[0]));
      incoming = filter_line(round, filter_set_of(held[0]));
      share_all(1, held);
      pin(held, pins);

      // Host 0 holds its responses, so its READ_S of the victim line is
      // outstanding when the recall's BI arrives.
      answer_after(0, 120, 120);
      env.hosts[0].rsp_stopped = 1'b1;
      again = issue(0, read_s_req(victim));
      wait_count(victim, "records", count_of(victim, "records") + 1);
      fetch = issue(0, read_s_req(incoming));
      wait_bi(0, victim);
      write = issue(0, write_req(victim, random_data()));
      wait_ack(0, victim);
      step(20);
      env.hosts[0].rsp_stopped = 1'b0;
      wait_done(again);
      wait_done(fetch);
      wait_done(write);
      check(!write.traced || write.trace_cycle > ack_cycle(0, victim),
            $sformatf("WRITE of recalling line 0x%0h took effect at %0d, before the recall ended at %0d", victim,
                      write.trace_cycle, ack_cycle(0, victim)));
      check(!env.hosts[0].holds(victim), $sformatf("host 0 kept line 0x%0h from a READ_S answered after its BI", victim));
      check(bi_count(0, victim) == 1, $sformatf("host 0 got %0d BIs for line 0x%0h, the recall's alone expected", bi_count(0, victim),
                                                victim));
      foreach (pins[i]) wait_done(pins[i]);
      answer_after(0, 1, 8);
      wait_quiet();
      held.push_back(incoming);
      held.push_back(victim);
      write_all(held);
    end
  endtask
endclass

// B4: the BI of a change reaches the host before or after the response of
// its READ_S, swept over the response delay, for a WRITE and for a recall.
class bi_response_order_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int variant = 0; variant < 2; variant++) begin
      for (int delay = 0; delay <= 30; delay += 2) begin
        line_t held[$];
        line_t line;
        lam_probe pins[$];
        lam_probe fetch;
        lam_probe change;
        if (variant == 0) begin
          line = filter_line(delay % 2, 600 + delay);
        end else begin
          filter_lines(held, delay % 2, FilterWays - 1);
          line = filter_line(delay % 2, filter_set_of(held[0]));
          share_all(3, held);
          pin(held, pins);
        end
        env.hosts[0].rsp_stopped = 1'b1;
        fetch = issue(0, read_s_req(line));
        wait_count(line, "records", count_of(line, "records") + 1);
        if (variant == 0) change = issue(1, write_req(line, random_data()));
        else change = issue(1, read_s_req(filter_line(delay % 2, filter_set_of(line))));
        step(delay);
        env.hosts[0].rsp_stopped = 1'b0;
        wait_done(fetch);
        wait_done(change);
        if (bi_count(0, line) > 0)
          note($sformatf("variant %0d: BI cycle less response cycle", variant),
               int'(bi_cycle(0, line)) - int'(fetch.response_cycle));
        if (bi_count(0, line) > 0 && bi_cycle(0, line) <= fetch.response_cycle)
          check(!env.hosts[0].holds(line), $sformatf("delay %0d: host 0 kept line 0x%0h after a BI before the response",
                                                     delay, line));
        if (variant == 0)
          check(!change.traced || ack_cycle(0, line) == 0 || change.trace_cycle > ack_cycle(0, line),
                $sformatf("delay %0d: WRITE of line 0x%0h took effect before host 0 answered", delay, line));
        foreach (pins[i]) wait_done(pins[i]);
        wait_quiet();
        held.push_back(line);
        write_all(held);
      end
      require_some($sformatf("variant %0d: BI cycle less response cycle", variant), -1000, 0);
      require_some($sformatf("variant %0d: BI cycle less response cycle", variant), 1, 1000);
    end
  endtask
endclass

// B5: two READ_S of a line outstanding, the first response kept, then an
// EVICT before the second response.
class bi_evict_outstanding_test extends lam_bi_test;
  virtual task run();
    begin_bi_test();
    for (int round = 0; round < 4; round++) begin
      line_t line = filter_line(round % 2, 700 + round);
      lam_probe first;
      lam_probe second;
      lam_probe evict;
      longint unsigned from;
      env.hosts[0].rsp_stopped = 1'b1;
      first = issue(0, read_s_req(line));
      second = issue(0, read_s_req(line));
      while (!(env.hosts[0].vif.rsp_valid)) step();
      env.hosts[0].rsp_credits = 1;
      env.hosts[0].rsp_stopped = 1'b0;
      wait_done(first);
      expect_grant_bit(first, 1, "first of two");
      evict = issue(0, evict_req(line));
      step(round * 3);
      env.hosts[0].rsp_credits = -1;
      wait_done(second);
      wait_done(evict);
      check(!env.hosts[0].holds(line), $sformatf("host 0 kept the second READ_S of line 0x%0h after its EVICT", line));
      wait_quiet();
      from = now();
      send(1, write_req(line, random_data()));
      wait_quiet();
      check(bi_count_all(line, from) == 0, $sformatf("WRITE of evicted line 0x%0h sent %0d BIs", line,
                                                     bi_count_all(line, from)));
    end
  endtask
endclass

// The corner cases of the earlier tests, rerun with hosts holding copies of
// the lines. Each case must have kept copies and sent BIs, or it tested
// nothing new.
class bi_corner_cases_test extends lam_bi_test;
  longint unsigned kept_before;
  longint unsigned bis_before;

  function longint unsigned bis_taken();
    longint unsigned total = 0;
    foreach (env.hosts[h]) total += env.hosts[h].bis_taken;
    return total;
  endfunction

  function void open_case();
    kept_before = env.copies.kept_copies;
    bis_before = bis_taken();
  endfunction

  function void close_case(string name);
    check(env.copies.kept_copies > kept_before && bis_taken() > bis_before,
          $sformatf("%s: %0d copies kept and %0d BIs taken, some of each needed", name,
                    env.copies.kept_copies - kept_before, bis_taken() - bis_before));
  endfunction

  task automatic share_round(line_t lines[$], logic [NUM_HOSTS-1:0] hosts);
    foreach (env.hosts[h]) if (hosts[h]) foreach (lines[i]) env.hosts[h].push(read_s_req(lines[i]), 0, 1'b1, 1'b1);
    wait_quiet();
  endtask

  function lam_host_req_t posted(lam_op_e op, lam_etype_e etype, line_t line, logic [63:0] value);
    int unsigned size = 1 << etype_log2_bytes(etype);
    logic [DATA_W-1:0] data;
    for (int offset = 0; offset < LINE_BYTES; offset += size)
      for (int b = 0; b < size; b++) data[8*(offset+b)+:8] = value[8*b+:8];
    return request(op, etype, addr_of(line), '1, data);
  endfunction

  virtual task run();
    lam_etype_e formats[] = '{ET_F32, ET_BF16, ET_F16};
    begin_bi_test();
    cache_habits(8'hFF, 1, 0, 30);

    // CAS DURING A FOLD
    open_case();
    for (int round = 0; round < 12; round++) begin
      line_t line = filter_line(round % 2, 800 + round);
      share_round('{line}, 8'h3C);
      for (int h = 0; h < 3; h++) send(h, posted(OP_FADD_P, formats[round % 3], line, 64'h3C00_3F80_3C00_3F80));
      share_round('{line}, 8'hC0);
      send(4, atomic_req(OP_CAS, (round % 4 < 2) ? ET_U64 : ET_U32, line, round % 8,
                         {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom}), round % 5);
      send(5, read_s_req(line), round % 3);
      wait_quiet();
    end

    close_case("CAS during a fold");

    // SIGNED ZEROS AND SNAN IN A COMBINED REDUCTION
    open_case();
    for (int round = 0; round < 6; round++) begin
      line_t line = filter_line(round % 2, 820 + round);
      logic [63:0] values[] = '{64'h8000_0000, 64'h0000_0000, 64'h7F80_0001, 64'h8000_8000, 64'h7C01_7C01};
      send(0, write_req(line, f32_line(round % 2 ? 32'h8000_0000 : 32'h0000_0000)));
      wait_quiet();
      share_round('{line}, 8'hF0);
      foreach (values[v]) send(v % 4, posted(OP_FADD_P, v < 3 ? ET_F32 : (v == 3 ? ET_BF16 : ET_F16), line, values[v]));
      share_round('{line}, 8'h0F);
      send(6, read_req(line));
      wait_quiet();
    end

    close_case("signed zeros and sNaN in a reduction");

    // A NEW REDUCTION TO A LINE JUST CHOSEN FOR EVICTION
    open_case();
    for (int round = 0; round < 4; round++) begin
      line_t resident[$];
      line_t incoming[$];
      set_lines(resident, round % 2, 12 + round, CACHE_WAYS, 7400 + 64 * round);
      set_lines(incoming, round % 2, 12 + round, 2 * CACHE_WAYS, 7420 + 64 * round);
      foreach (resident[i]) send(i % NUM_HOSTS, fetch_add_req(resident[i], 0, 1));
      wait_quiet();
      share_round(resident, 8'hAA);
      env.mem.latency_min = 200;
      env.mem.latency_max = 260;
      foreach (incoming[i]) begin
        line_t target = resident[$urandom_range(CACHE_WAYS - 1)];
        send(i % 4, fetch_add_req(incoming[i], 1, 1));
        send(4 + i % 4, (i % 2) ? posted(OP_FADD_P, ET_F32, target, 64'h3F80_0000) : posted(OP_ADD_P, ET_S32, target, 1));
        env.hosts[1 + 2 * (i % 4)].push(read_s_req(target), 0, 1'b1, 1'b1);
      end
      wait_quiet();
      env.mem.latency_min = 27;
      env.mem.latency_max = 50;
    end

    close_case("reduction to a victim");

    // SLVERR ON A FILL WITH EIGHT WAITERS
    open_case();
    for (int variant = 0; variant < 2; variant++) begin
      line_t line = filter_line(variant, 840 + variant);
      share_round('{line}, 8'hFF);
      env.mem.decerr_permille = variant ? 1000 : 0;
      env.mem.read_err_lines[line] = 1;
      foreach (env.hosts[h]) send(h, fetch_add_req(line, h, h + 1));
      foreach (env.hosts[h]) send(h, (h % 2) ? read_s_req(line) : fetch_add_req(line, h + 8, 2));
      wait_quiet();
      env.mem.decerr_permille = 0;
      share_round('{line}, 8'h0F);
      send(0, read_req(line));
      wait_quiet();
    end

    close_case("fill error with eight waiters");

    // AN EXTENT REVOKED UNDER TRAFFIC
    open_case();
    begin
      line_t lines[$];
      open_extents(1);
      for (int i = 0; i < 16; i++) lines.push_back(filter_line(i % 2, 860 + i / 4, 1));
      share_round(lines, 8'hFF);
      weight_error = 2;
      shared_traffic(lines, 100, 8'hFF);
      for (int change = 0; change < 8; change++) begin
        wait_cycles($urandom_range(200, 50));
        env.set_extent(1, change == 7 ? 8'h00 : 8'($urandom), change == 7 ? 1'b0 : 1'($urandom));
      end
      wait_quiet();
      env.set_extent(1, 8'hFF, 1'b1);
      weight_error = 0;
    end
    close_case("extent revoked under traffic");
    cache_habits(8'hFF, 0, 0, 0);
  endtask
endclass

function automatic lam_test create_bi_test(string name);
  case (name)
    "bi_recalling_line": begin bi_recalling_line_test t = new(); return t; end
    "bi_late_ack": begin bi_late_ack_test t = new(); return t; end
    "bi_unresponsive_host": begin bi_unresponsive_host_test t = new(); return t; end
    "bi_reserve_behind_write": begin bi_reserve_behind_write_test t = new(); return t; end
    "bi_self": begin bi_self_test t = new(); return t; end
    "bi_set_pinned": begin bi_set_pinned_test t = new(); return t; end
    "bi_host_late_never": begin bi_host_late_never_test t = new(); return t; end
    "bi_stray_ack": begin bi_stray_ack_test t = new(); return t; end
    "bi_extent_revoke": begin bi_extent_revoke_test t = new(); return t; end
    "bi_reset_recall": begin bi_reset_recall_test t = new(); return t; end
    "bi_recall_write_wait": begin bi_recall_write_wait_test t = new(); return t; end
    "bi_response_order": begin bi_response_order_test t = new(); return t; end
    "bi_evict_outstanding": begin bi_evict_outstanding_test t = new(); return t; end
    "bi_corner_cases": begin bi_corner_cases_test t = new(); return t; end
    default: return null;
  endcase
endfunction
