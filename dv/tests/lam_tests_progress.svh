// PROGRESS UNDER HELD REQUESTS

// Steps shared by the cases below: a target line whose lock candidates are
// all taken by slow misses, and the lines held while they are.
class lam_progress_test extends lam_model_test;
  localparam int unsigned SlowCycles = 600;  // keeps the filling misses' locks

  // A fresh target line, the lines that fill its candidates and the lines
  // that then wait, the target first. Their extents are opened.
  task automatic lock_target(int unsigned slice, ref line_t fillers[$], ref line_t blocked[$],
                             input int unsigned extent = 0);
    int unsigned index = next_index++;
    lam_lock_model entries = new();
    line_t lines[$];
    lock_fillers(make_line(slice, index % sets(), index, extent), fillers, blocked);
    foreach (fillers[i]) check(entries.take(fillers[i]) == i, "filler lines do not take the target's candidates");
    foreach (blocked[i]) check(entries.full_for(blocked[i]), "a blocked line has a free lock candidate");
    lines = {fillers, blocked};
    open_extents_of(lines);
  endtask

  // READ misses from the given hosts, one line each in turn.
  function void send_reads(line_t lines[$], logic [NUM_HOSTS-1:0] hosts);
    int unsigned host = 0;
    foreach (lines[i]) begin
      while (!hosts[host]) host = (host + 1) % NUM_HOSTS;
      void'(issue(host, read_req(lines[i])));
      host = (host + 1) % NUM_HOSTS;
    end
  endfunction

  // READ misses from the given hosts take the target's candidates for about
  // SlowCycles. The last filler is sent once the others have sent their ARs,
  // so that it is taken in after them. Returns once every filler has sent
  // its AR.
  task automatic fill_candidates(line_t fillers[$], logic [NUM_HOSTS-1:0] hosts);
    int unsigned saved = env.mem.latency_min;
    set_latency(SlowCycles);
    send_reads(fillers[0:$-1], hosts);
    foreach (fillers[i]) if (i < fillers.size() - 1) wait_count(fillers[i], "ar", 1);
    send_reads(fillers[$:$], hosts);
    wait_count(fillers[$], "ar", 1);
    set_latency(saved);
  endtask

  // cycle of the first read return among the lines
  function longint unsigned first_return(line_t lines[$]);
    longint unsigned first = 0;
    foreach (lines[i]) begin
      longint unsigned cycle = event_cycle(lines[i], "r");
      if (cycle != 0 && (first == 0 || cycle < first)) first = cycle;
    end
    return first;
  endfunction

  // Memory holds the line's first elements as the F32 value.
  task automatic seed_f32(line_t line, logic [31:0] value);
    void'(issue(0, write_req(line, f32_line(value))));
  endtask
endclass

// A host's head request waits at the arbiter while every lock candidate of
// its line is busy. Its next requests to that slice fill the port's queue
// and one more waits in the ingress register, so its posted add to the
// other slice and its FLUSH wait behind them. Every request must complete
// once the candidates free, and at the FLUSH response memory must hold
// both posted adds.
class flush_behind_lock_hold_test extends lam_progress_test;
  virtual task run();
    line_t held[$];
    line_t blocked[$];
    line_t reduced[NUM_SLICES];
    lam_probe head;
    lam_probe posted[NUM_SLICES];
    lam_probe flush;
    lam_probe behind;

    begin_test();
    set_latency(30);
    for (int round = 0; round < 3; round++) begin
      int unsigned index = next_index++;
      held.delete();
      blocked.delete();
      foreach (reduced[s]) begin
        reduced[s] = make_line(s, index % sets(), index);
        seed_f32(reduced[s], F32_ONE);
      end
      wait_quiet();

      lock_target(0, held, blocked);
      fill_candidates(held, 8'b1111_1110);

      // the head and the requests behind it go to lines that must wait
      head = issue(0, read_req(blocked[0]));
      for (int i = 1; i <= PortQueueDepth; i++)
        void'(issue(0, i % 2 ? fetch_add_req(blocked[i % 3], 0, 1) : read_req(blocked[i % 3])));
      posted[0] = issue(0, fadd_req(reduced[0], ET_F32, 64'(F32_TWO), 8));
      posted[1] = issue(0, fadd_req(reduced[1], ET_F32, 64'(F32_TWO), 8));
      flush = issue(0, flush_req(reduced[0], 2 * LINE_BYTES));
      behind = issue(0, read_req(make_line(1, index % sets(), index + 1)));

      // the other hosts keep sending to those lines and to the other slice
      for (int i = 0; i < LOCK_TABLE_WAYS - 1; i++) begin
        void'(issue(1 + i % 7, fetch_add_req(blocked[i % blocked.size()], 1, 1)));
        void'(issue(1 + (i + 3) % 7, read_req(make_line(1, i, 16'h5F00 + index))));
      end

      wait_done(flush, 4 * SlowCycles);
      expect_rsp(flush, ST_OK, 0);
      expect_memory_f32(reduced[0], F32_THREE, 8, "at the FLUSH response");
      expect_memory_f32(reduced[1], F32_THREE, 8, "at the FLUSH response");
      check(posted[1].accepted && first_return(held) != 0 && posted[1].accept_cycle > first_return(held),
            "the posted add to slice 1 was not held behind the requests waiting for a lock entry");
      wait_quiet();
      expect_rsp(head, ST_OK, -1, "held for a lock entry");
      expect_rsp(behind, ST_OK, 0, "behind the FLUSH");
      if (posted[1].accepted && head.accepted)
        note("held head accepted to slice 1 add accepted", int'(posted[1].accept_cycle - head.accept_cycle));
    end
  endtask
endclass

// Host 0's granted misses take every lock candidate of a target line in
// slice 1, and host 1's do so in slice 0. Each host then sends to the lines
// that the other host's misses hold back, enough to fill its queue and
// ingress register, with requests to the other slice and a FLUSH queued
// behind. Neither host's held head may wait on the other's held requests.
class crossed_lock_holds_test extends lam_progress_test;
  virtual task run();
    line_t filled[NUM_SLICES][$];
    line_t wanted[NUM_SLICES][$];
    lam_probe flush[2];
    lam_probe last[2];
    lam_probe own[2];

    begin_test();
    set_latency(30);
    for (int s = 0; s < NUM_SLICES; s++) lock_target(s, filled[s], wanted[s]);

    // Host 1 fills slice 0's candidates and host 0 slice 1's. One host
    // sends each slice's fillers, so they are taken in in order.
    set_latency(SlowCycles);
    send_reads(filled[0], 8'b0000_0010);
    send_reads(filled[1], 8'b0000_0001);
    foreach (filled[s]) foreach (filled[s][i]) wait_count(filled[s][i], "ar", 1);
    set_latency(30);

    for (int host = 0; host < 2; host++) begin
      int unsigned wait_slice = host;  // the slice whose candidates the other host filled
      for (int i = 0; i <= PortQueueDepth; i++)
        void'(issue(host, fetch_add_req(wanted[wait_slice][i % wanted[wait_slice].size()], host, 1)));
      own[host] = issue(host, fetch_add_req(make_line(1 - wait_slice, 2, 16'h5E00 + host), 0, 1));
      flush[host] = issue(host, flush_req(make_line(0, 2, 16'h5E00 + host), 2 * LINE_BYTES));
      last[host] = issue(host, read_req(make_line(1 - wait_slice, 3, 16'h5E10 + host)));
    end

    foreach (flush[host]) begin
      wait_done(flush[host], 4 * SlowCycles);
      expect_rsp(flush[host], ST_OK, 0);
    end
    wait_quiet();
    foreach (last[host]) expect_rsp(last[host], ST_OK, 0, "behind the FLUSH");
    foreach (own[host])
      check(own[host].accepted && own[host].accept_cycle > first_return(filled[host]),
            $sformatf("host %0d: the request to slice %0d was not held behind the ones waiting in slice %0d", host,
                      1 - host, host));
  endtask
endclass

// Two hosts stop taking responses and hold their cap of entries in slice 0,
// and READ misses that fail keep their entries for poison rewrites whose
// write responses are slow. The request buffer fills although the ports
// count free entries, so intake waits. A host with its reserve unused must
// still complete once the rewrites answer, before the stopped hosts resume.
class poison_holds_fill_request_buffer_test extends lam_progress_test;
  localparam int unsigned Failing = 70;
  localparam int unsigned LockRoom = 3;  // lock candidates left to each failing line
  localparam int unsigned SlowResponse = 1500;

  virtual task run();
    line_t hot[$];
    line_t failing[$];
    lam_lock_model entries = new();
    lam_probe reads[$];
    lam_probe reserve[$];
    longint unsigned start_cycle;
    longint unsigned done_cycle = 0;

    begin_test();
    set_latency(30);
    for (int i = 0; i < 2; i++) hot.push_back(make_line(0, i, 16'h5D00));
    foreach (hot[i]) void'(issue(0, fetch_add_req(hot[i], 0, 1)));
    foreach (hot[i]) void'(entries.take(hot[i]));
    for (int index = 0; failing.size() < Failing; index++) begin
      line_t line = make_line(0, index % sets(), 16'h5D10 + index / sets());
      if (entries.admit(line, LockRoom)) failing.push_back(line);
    end
    wait_quiet();

    // hosts 0 and 1 hold their cap of entries
    for (int host = 0; host < 2; host++) begin
      env.hosts[host].rsp_stopped = 1'b1;
      for (int i = 0; i < HOST_CAP + 8; i++) void'(issue(host, read_req(hot[host])));
    end
    wait_cycles(600);

    // failing READs from hosts 2 to 6 leave their entries held
    env.mem.write_extra_latency = SlowResponse;
    foreach (failing[i]) begin
      env.mem.read_err_lines[failing[i]] = 1;
      reads.push_back(issue(2 + i % 5, read_req(failing[i])));
    end
    wait_cycles(400);

    // host 7 has used none of its reserve
    start_cycle = now();
    for (int i = 0; i < HOST_RESERVE; i++) reserve.push_back(issue(7, read_req(hot[i % 2])));
    foreach (reserve[i]) begin
      wait_done(reserve[i], 4 * SlowResponse);
      if (reserve[i].responded && reserve[i].response_cycle > done_cycle) done_cycle = reserve[i].response_cycle;
    end
    if (done_cycle != 0)
      $display("host 7: %0d READs answered %0d cycles after they were sent, with hosts 0 and 1 stopped",
               HOST_RESERVE, done_cycle - start_cycle);

    foreach (env.hosts[host]) env.hosts[host].rsp_stopped = 1'b0;
    wait_quiet();
    env.mem.write_extra_latency = 0;
    foreach (reads[i]) expect_rsp(reads[i], ST_MEM_ERR, 1);
    foreach (failing[i]) reads[i] = issue(i % NUM_HOSTS, read_req(failing[i]));
    wait_quiet();
    foreach (failing[i]) expect_rsp(reads[i], ST_OK, 1, "read again");
  endtask
endclass

// A line's writes always fail while it holds host 0's reductions, and
// waiters from every host queue on it. Host 0's FLUSH writes it back twice
// and fails, so the slice enters containment while the waiters, a second
// FLUSH and requests held for a lock entry are still in flight. All must
// complete, and a reset in mid-traffic must end the containment.
class containment_meets_flush_test extends lam_progress_test;
  virtual task run();
    int unsigned set;
    line_t line;
    line_t held[$];
    line_t later[$];
    bit apart;
    lam_probe flush[2];
    lam_probe waiters[$];
    lam_probe reader;
    lam_probe after;
    logic [APB_DATA_W-1:0] status;

    begin_test();
    set_latency(30);
    take_set(0, set);
    line = fresh_line(0, set);
    seed_f32(line, F32_ONE);
    wait_quiet();
    void'(issue(0, fadd_req(line, ET_F32, 64'(F32_TWO), 8)));
    wait_quiet();

    // a target whose candidates are none of the failing line's
    do begin
      held.delete();
      later.delete();
      lock_target(0, held, later);
      apart = 1'b1;
      for (int w = 0; w < LOCK_TABLE_WAYS; w++) apart &= lock_row_of(later[0], w) != lock_row_of(line, w);
    end while (!apart);
    fill_candidates(held, 8'b1111_1100);
    for (int i = 0; i < 2; i++) void'(issue(1, fetch_add_req(later[i], 2, 1)));

    env.mem.write_err_lines[line] = -1;
    flush[0] = issue(0, flush_req(line));
    for (int host = 1; host < NUM_HOSTS; host++) begin
      waiters.push_back(issue(host, fetch_add_req(line, 8 + host, 1, ET_U32)));
      waiters.push_back(issue(host, fadd_req(line, ET_F32, 64'(F32_ONE), 8)));
    end
    flush[1] = issue(1, flush_req(line));
    foreach (flush[i]) wait_done(flush[i], 4 * SlowCycles);
    expect_rsp(flush[0], ST_MEM_ERR, 0);
    read_reg(REG_STATUS, status);
    check(status[8], $sformatf("STATUS 0x%0h: slice 0 not contained after its walk writeback failed twice", status));

    // reads from memory in the contained slice return poison
    reader = issue(2, read_req(fresh_line(0)));
    wait_done(reader);
    expect_rsp(reader, ST_OK, 1, "contained slice");
    foreach (waiters[i]) wait_done(waiters[i], 4 * SlowCycles);
    foreach (waiters[i]) expect_rsp(waiters[i], ST_OK, 0, "waiter on the failing line");

    // reset with requests in flight, then the slice reads memory as it is
    for (int i = 0; i < 64; i++) void'(issue(i % NUM_HOSTS, fetch_add_req(fresh_line(i % 2), 0, 1)));
    wait_cycles(40);
    env.mem.write_err_lines.delete();
    env.reset(12);
    monitor.reset();
    start();
    read_reg(REG_STATUS, status);
    check(status[9:8] == 2'b00, $sformatf("STATUS 0x%0h: containment kept over reset", status));
    after = issue(3, read_req(fresh_line(0)));
    wait_quiet();
    expect_rsp(after, ST_OK, 0, "after reset");
  endtask
endclass

// An extent update is written while requests to the extent wait for a lock
// entry, behind misses to the same extent that the update must drain. The
// APB write must complete once those misses answer, and every held request
// must then complete, checked against the new value.
class extent_update_behind_held_test extends lam_progress_test;
  localparam int unsigned UpdateLimit = 3 * SlowCycles;

  virtual task run();
    line_t held[$];
    line_t later[$];
    line_t slow[$];
    lam_probe waiting[$];
    lam_probe flush;
    longint unsigned begin_cycle;
    longint unsigned update_cycles;

    begin_test();
    open_extents(1, 1);
    set_latency(30);
    lock_target(0, held, later, 1);
    fill_candidates(held, 8'b1111_1110);

    // The fillers fall in other extents, so two more slow misses are in
    // extent 1 itself.
    set_latency(SlowCycles);
    for (int i = 0; i < 2; i++) slow.push_back(make_line(0, 4 + i, next_index++, 1));
    foreach (slow[i]) void'(issue(2 + i, read_req(slow[i])));
    foreach (slow[i]) wait_count(slow[i], "ar", 1);
    set_latency(30);

    foreach (later[i]) waiting.push_back(issue(0, fetch_add_req(later[i], 0, 1)));
    waiting.push_back(issue(0, fetch_add_req(make_line(1, 4, 16'h5C00, 1), 0, 1)));
    flush = issue(0, flush_req(make_line(0, 4, 16'h5C00, 1), 2 * LINE_BYTES));
    for (int host = 1; host < NUM_HOSTS; host++)
      waiting.push_back(issue(host, fetch_add_req(later[host % later.size()], host, 1)));
    step(4);

    // host 3 loses access, the others keep it
    begin_cycle = now();
    env.set_extent(1, 8'b1111_0111, 1'b1);
    update_cycles = now() - begin_cycle;
    $display("extent update took %0d cycles behind the held requests", update_cycles);
    check(update_cycles <= UpdateLimit,
          $sformatf("extent update took %0d cycles, at most %0d expected", update_cycles, UpdateLimit));
    wait_quiet();
    foreach (waiting[i])
      check(waiting[i].responded, $sformatf("host %0d request %0d has no response", waiting[i].host, i));
    expect_rsp(flush, ST_OK, 0);
  endtask
endclass

// Three hosts stop taking responses in slice 0 and use up the shared
// entries. The others, with their reserve only, must still complete their
// traffic and FLUSHes in both slices, and a stopped host's FLUSH must be
// answered once it takes responses again.
class response_stall_reserve_flush_test extends lam_progress_test;
  virtual task run();
    line_t hot[$];
    line_t lines[$];
    line_t reduced[NUM_SLICES];
    lam_probe stopped_flush;
    lam_probe flush;

    begin_test();
    set_latency(30);
    for (int i = 0; i < 3; i++) hot.push_back(make_line(0, i, 16'h5B00));
    foreach (hot[i]) void'(issue(0, fetch_add_req(hot[i], 0, 1)));
    foreach (reduced[s]) begin
      reduced[s] = make_line(s, 6, 16'h5B10);
      seed_f32(reduced[s], F32_ONE);
    end
    for (int i = 0; i < 24; i++) lines.push_back(make_line(i % 2, 8 + i % 8, 16'h5B20 + i));
    wait_quiet();

    for (int host = 0; host < 3; host++) begin
      env.hosts[host].rsp_stopped = 1'b1;
      for (int i = 0; i < HOST_CAP + 8; i++) void'(issue(host, fetch_add_req(hot[host], host, 1)));
    end
    stopped_flush = issue(0, flush_req(hot[0]));
    wait_cycles(800);

    foreach (reduced[s]) void'(issue(3, fadd_req(reduced[s], ET_F32, 64'(F32_TWO), 8)));
    flush = issue(3, flush_req(reduced[0], 2 * LINE_BYTES));
    for (int host = 4; host < NUM_HOSTS; host++) begin
      for (int i = 0; i < 40; i++) void'(issue(host, random_req(lines[$urandom_range(lines.size() - 1)])));
    end
    wait_done(flush, 3000);
    expect_rsp(flush, ST_OK, 0);
    expect_memory_f32(reduced[0], F32_THREE, 8, "at the FLUSH response");
    expect_memory_f32(reduced[1], F32_THREE, 8, "at the FLUSH response");
    wait_cycles(2000);
    for (int host = 3; host < NUM_HOSTS; host++)
      check(env.hosts[host].idle() && env.sb.outstanding[host].size() == 0,
            $sformatf("host %0d did not finish while hosts 0 to 2 held their responses", host));

    foreach (env.hosts[host]) env.hosts[host].rsp_stopped = 1'b0;
    wait_done(stopped_flush, 3000);
    expect_rsp(stopped_flush, ST_OK, 0);
    wait_quiet();
  endtask
endclass

// Random traffic crowded onto the lock candidates of two lines and onto a
// few cache sets of each slice, with slow and failing memory, FLUSHes from
// every host, extent updates and hosts that stop taking responses for a
// while. Each round must quiesce and every response and the memory image
// must match the model.
class progress_storm_test extends lam_progress_test;
  localparam int unsigned Rounds = 6;

  // A range of up to 64 lines from the line, or the whole pool.
  function lam_host_req_t storm_flush(line_t line);
    if ($urandom_range(3) == 0) return flush_req('0, 64'(1) << POOL_ADDR_W);
    return flush_req(line, LINE_BYTES * $urandom_range(64, 1));
  endfunction

  virtual task run();
    line_t lines[$];

    begin_test();
    open_extents(1, 1);
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t crowded[$];
      for (int target = 0; target < 2; target++) begin
        line_t line = fresh_line(s);
        crowded.push_back(line);
        for (int choice = 1; choice < 12 * (target + 1); choice++)
          crowded.push_back(lock_neighbour(line, LOCK_TABLE_WAYS - 1, choice));
      end
      open_extents_of(crowded);
      foreach (crowded[i]) lines.push_back(crowded[i]);
      for (int i = 0; i < 40; i++) lines.push_back(make_line(s, i % 3, 16'h5A00 + i, i % 2));
    end
    weight_other = 40;
    weight_error = 2;

    for (int round = 0; round < Rounds; round++) begin
      env.mem.latency_min = 27;
      env.mem.latency_max = round % 2 ? 400 : 120;
      env.mem.write_extra_latency = round == 4 ? 300 : 0;
      env.mem.read_err_permille = round < 2 || round == 4 ? 30 : 0;
      env.mem.write_err_permille = round inside {1, 3, 5} ? 30 : 0;
      backpressure(round == 2 ? 700 : 950, 900);
      foreach (env.hosts[h]) begin
        for (int i = 0; i < 150; i++) begin
          line_t line = lines[$urandom_range(lines.size() - 1)];
          if ($urandom_range(29) == 0) void'(issue(h, storm_flush(line), $urandom_range(gap_max)));
          else void'(issue(h, random_req(line), $urandom_range(gap_max)));
        end
      end
      fork
        for (int change = 0; change < 4; change++) begin
          env.wait_cycles($urandom_range(400, 100));
          env.set_extent(1, change == 3 ? 8'hFF : 8'($urandom) | 8'h01, change == 3 ? 1'b1 : 1'($urandom));
        end
        for (int stall = 0; stall < 3; stall++) begin
          int unsigned host = $urandom_range(NUM_HOSTS - 1);
          env.wait_cycles($urandom_range(300, 50));
          env.hosts[host].rsp_stopped = 1'b1;
          env.wait_cycles($urandom_range(600, 100));
          env.hosts[host].rsp_stopped = 1'b0;
        end
      join
      wait_quiet();
    end
    env.mem.read_err_permille = 0;
    env.mem.write_err_permille = 0;
    env.mem.write_extra_latency = 0;
  endtask
endclass

// Host 0 streams READ hits to slice 1 with a READ to slice 0 after every
// Spacing of them. In the second phase those slice-0 READs go to a cache set
// that is held, which a miss raises after waiting 64 cycles for a way of a
// set whose ways are all Filling. Fewer of them than the port's queue holds
// wait there, so the host's rate at slice 1 must stay within RateMargin of
// the first phase's, which had no hold.
class host_queue_other_slice_test extends lam_progress_test;
  localparam int unsigned Hits = 240;
  localparam int unsigned Held = 6;
  localparam int unsigned Spacing = 20;
  localparam int unsigned FillCycles = 1500;  // keeps the set held through the stream
  localparam real RateMargin = 0.05;
  localparam int unsigned SetHold = 10;

  line_t cached[16];

  // Accepts per cycle of host 0's slice-1 READs, and the first accept cycle.
  task automatic stream(int unsigned slice_set, output real rate, output longint unsigned first_accept,
                        ref lam_probe aside[$]);
    lam_probe hits[$];
    for (int i = 0; i < Hits; i++) begin
      hits.push_back(issue(0, read_req(cached[i % 16])));
      if (i % Spacing == Spacing - 1 && aside.size() < Held)
        aside.push_back(issue(0, read_req(fresh_line(0, slice_set))));
    end
    foreach (hits[i]) while (!hits[i].accepted) step();
    first_accept = hits[0].accept_cycle;
    rate = real'(Hits) / real'(hits[$].accept_cycle - first_accept + 1);
  endtask

  virtual task run();
    int unsigned set;
    line_t filling[$];
    lam_probe aside[$];
    lam_probe late;
    real rate[2];
    longint unsigned first_accept;
    logic [APB_DATA_W-1:0] raised;
    logic [APB_DATA_W-1:0] value;

    begin_test();
    set_latency(30);
    foreach (cached[i]) begin
      cached[i] = make_line(1, i, 16'h5900);
      void'(issue(1, fetch_add_req(cached[i], 0, 1)));
    end
    wait_quiet();

    // NO HOLD
    take_set(0, set);
    stream(set, rate[0], first_accept, aside);
    wait_quiet();
    foreach (aside[i]) expect_rsp(aside[i], ST_OK, 0, "slice 0 without a hold");

    // HELD SET
    aside.delete();
    take_set(0, set);
    for (int i = 0; i <= CACHE_WAYS; i++) filling.push_back(fresh_line(0, set));
    read_counter(0, SetHold, raised);
    set_latency(FillCycles);
    for (int i = 0; i < CACHE_WAYS; i++) void'(issue(1 + i % 7, fetch_add_req(filling[i], 0, 1)));
    for (int i = 0; i < CACHE_WAYS; i++) wait_count(filling[i], "ar", 1);
    set_latency(30);
    late = issue(2, fetch_add_req(filling[CACHE_WAYS], 0, 1));
    value = raised;
    for (int waited = 0; value == raised && waited < 400; waited += 10) begin
      step(10);
      read_counter(0, SetHold, value);
    end
    check(value == raised + 1, $sformatf("set_hold rose by %0d while a miss waited for a set of Filling ways",
                                         value - raised));

    // the hold must outlast a stream sent at one request a cycle
    stream(set, rate[1], first_accept, aside);
    foreach (aside[i])
      check(!aside[i].traced || aside[i].trace_cycle >= first_accept + Hits + Held,
            $sformatf("slice 0 READ %0d took effect at %0d, within %0d cycles of the stream's start at %0d",
                      i, aside[i].trace_cycle, Hits + Held, first_accept));
    wait_quiet();
    foreach (aside[i]) expect_rsp(aside[i], ST_OK, 0, "slice 0 in a held set");
    expect_rsp(late, ST_OK, 0, "miss that held its set");

    $display("host 0: %0.3f slice-1 READs per cycle without a hold, %0.3f with %0d READs waiting at the held set",
             rate[0], rate[1], Held);
    check(rate[1] >= (1.0 - RateMargin) * rate[0],
          $sformatf("host 0: %0.3f slice-1 READs per cycle with a held set in slice 0, %0.3f without, over %0.0f%% lower",
                    rate[1], rate[0], 100.0 * RateMargin));
  endtask
endclass

// POISON REWRITE DATA

// A READ miss answered with an error rewrites its line to memory poisoned.
// The rewrite must carry the line as memory returned it, never the data
// field of the READ request, alone, with failed READs back to back from
// every host, and with a second failed READ right behind the first.
class poison_rewrite_keeps_line_test extends lam_progress_test;
  virtual task run();
    begin_test();
    set_latency(30);
    for (int arrangement = 0; arrangement < 3; arrangement++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        line_t lines[$];
        logic [DATA_W-1:0] returned[$];
        int unsigned count = arrangement == 1 ? NUM_HOSTS : arrangement + 1;
        for (int i = 0; i < count; i++) begin
          line_t line = fresh_line(s);
          lam_host_req_t req = read_req(line);
          req.data = random_data();
          env.mem.touch(line);
          env.mem.read_err_lines[line] = 1;
          lines.push_back(line);
          returned.push_back(env.mem.image_data[line]);
          void'(issue(i % NUM_HOSTS, req, arrangement == 2 ? 3 * i : 0));
        end
        wait_quiet();
        foreach (lines[i]) begin
          check(env.mem.image_poison[lines[i]] == 1'b1,
                $sformatf("line 0x%0h: not poisoned in memory after its READ failed", lines[i]));
          check(env.mem.image_data[lines[i]] == returned[i],
                $sformatf("line 0x%0h: the poison rewrite did not write back the line that memory returned",
                          lines[i]));
        end
      end
    end
  endtask
endclass

function automatic lam_test create_progress_test(string name);
  case (name)
    "flush_behind_lock_hold": begin flush_behind_lock_hold_test t = new(); return t; end
    "crossed_lock_holds": begin crossed_lock_holds_test t = new(); return t; end
    "poison_holds_fill_request_buffer": begin poison_holds_fill_request_buffer_test t = new(); return t; end
    "containment_meets_flush": begin containment_meets_flush_test t = new(); return t; end
    "extent_update_behind_held": begin extent_update_behind_held_test t = new(); return t; end
    "response_stall_reserve_flush": begin response_stall_reserve_flush_test t = new(); return t; end
    "host_queue_other_slice": begin host_queue_other_slice_test t = new(); return t; end
    "poison_rewrite_keeps_line": begin poison_rewrite_keeps_line_test t = new(); return t; end
    "progress_storm": begin progress_storm_test t = new(); return t; end
    default: return null;
  endcase
endfunction
