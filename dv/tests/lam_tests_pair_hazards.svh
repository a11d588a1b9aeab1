// TWO-LINE OPERATIONS: HAZARDS BETWEEN HALVES, HOLDS AND UPDATES

// Random pairs and single requests on sixteen blocks of one cache set, so
// that halves park, ways run short, single misses hold the set and parked
// halves withdraw, while hosts keep copies and answer BIs late and the
// extent of half the blocks is written again and again, taking a host out
// and back. Every response is checked by the scoreboard. A run with
// +slow=<cycles> draws memory latencies and BI answers up to that many
// cycles, which keeps halves parked for longer.
class pair_hazard_stress_test extends lam_pair_random_base;
  localparam int unsigned PerHost = 200;
  localparam int unsigned ExtentWrites = 10;

  int unsigned slow_memory;

  virtual task run();
    bit go;
    bit traffic_done = 1'b0;
    bit writes_done = 1'b0;
    begin_pair_run(go);
    if (!go) return;
    open_extents(1);
    choose_blocks();
    for (int i = 0; i < 4; i++) begin
      line_t block = make_line(0, int'(blocks[0][5:1]), 16'h5400 + 64 * i, 1);
      blocks.push_back(block);
      lines.push_back(half_line(block, 0));
      lines.push_back(half_line(block, 1));
    end
    weight_pair = 40;
    weight_other = 40;
    weight_error = 1;
    weight_read_s = back_invalidation ? 15 : 0;
    weight_evict = back_invalidation ? 4 : 0;
    weight_flush = 2;
    gap_max = 2;
    ecc_permille = 20;
    if (back_invalidation) hosts_share();
    backpressure(900, 900);
    env.mem.read_err_permille = 5;
    env.mem.write_err_permille = 5;
    if ($value$plusargs("slow=%d", slow_memory)) begin
      env.mem.latency_max = slow_memory;
      foreach (env.hosts[h]) env.hosts[h].ack_delay_max = slow_memory / 2;
    end
    flip_bits();
    fork
      begin
        for (int i = 0; i < ExtentWrites && !traffic_done; i++) begin
          wait_cycles($urandom_range(400, 100));
          env.set_extent(1, i % 3 == 1 ? 8'hFB : 8'hFF, 1'b1);
        end
        env.set_extent(1, 8'hFF, 1'b1);
        writes_done = 1'b1;
      end
    join_none
    random_pairs(PerHost);
    wait_quiet();
    traffic_done = 1'b1;
    wait (writes_done);
    ecc_permille = 0;
    wait_quiet();
    $display("pair_hazard_stress: %0d code words flipped", flip_count);
    check_pair_counts("pair_hazard_stress");
  endtask
endclass

// Pairs on one block in an extent that denies host 2: READ pair A of host 2,
// which both slices answer ST_ACCESS_ERR, then READ pair B of host 0 and
// FETCH_ADD pair C of host 4. In slice 0 a burst of read returns holds D0
// while request-error slots of other hosts queue up, so that A's error slot
// there waits behind them while B's READ hit does not. An intake-error half
// may be recorded before or after another pair's half on its line, but the
// records of B and C must be in the same order in both slices. The pairs'
// start is swept over the burst.
class pair_error_order_test extends lam_pair_review_base;
  localparam int unsigned Extent = 1;
  localparam int unsigned Latency = 60;
  localparam int unsigned Reads = 16;
  localparam int unsigned Errors = 6;
  localparam int unsigned Offsets = 24;

  virtual task run();
    bit go;
    int unsigned moved = 0;
    begin_pair_run(go);
    if (!go) return;
    env.set_extent(Extent, 8'hFB, 1'b1);
    for (int offset = 0; offset < Offsets; offset++) begin
      line_t block = make_line(0, next_set(), next_index++, Extent);
      lam_pair_probe pairs[3];
      longint unsigned begin_cycle;
      bit error_first[NUM_SLICES];

      cache('{half_line(block, 0), half_line(block, 1)});
      set_latency(Latency);
      begin_cycle = now() + 2;
      for (int i = 0; i < Reads; i++)
        void'(issue_at(3 + i % 5, read_req(make_line(0, next_set(), next_index++, Extent)), begin_cycle + i / 5));
      for (int i = 0; i < Errors; i++) begin
        lam_host_req_t req = fetch_add_req(make_line(0, next_set(), next_index++, Extent), 0, 1, ET_S64);
        req.addr[2:0] = 3'd4;
        void'(issue_at(1, req, begin_cycle + Latency - 4 + i));
      end
      wait_cycles(int'(begin_cycle + Latency + offset - now()));
      pairs[0] = issue_pair(2, pair_read(block));
      pairs[1] = issue_pair(0, pair_read(block), 2);
      pairs[2] = issue_pair(4, pair_req(OP_FETCH_ADD, ET_U64, block, 2, 2), 4);
      foreach (pairs[p]) wait_pair(pairs[p]);
      wait_quiet();
      env.mem.latency_min = 27;
      env.mem.latency_max = 50;

      expect_pair(pairs[0], ST_ACCESS_ERR, ST_ACCESS_ERR, 0, "denied host");
      expect_pair(pairs[1], ST_OK, ST_OK, 1, "READ pair");
      expect_pair(pairs[2], ST_OK, ST_OK, 1, "FETCH_ADD pair");
      for (int h = 0; h < NUM_SLICES; h++) begin
        for (int p = 1; p < 3; p++)
          check(pairs[p-1].half[h].rec.seq < pairs[p].half[h].rec.seq,
                $sformatf("offset %0d: slice %0d took pair %0d in ahead of pair %0d", offset, h, p, p - 1));
        error_first[h] = pairs[0].half[h].trace_cycle < pairs[1].half[h].trace_cycle;
      end
      check((pairs[1].half[0].trace_cycle < pairs[2].half[0].trace_cycle)
            == (pairs[1].half[1].trace_cycle < pairs[2].half[1].trace_cycle),
            $sformatf("offset %0d: the TR_OP records of pairs B and C are in opposite orders in the two slices",
                      offset));
      if (error_first[0] != error_first[1]) moved++;
    end
    $display("pair_error_order: the error pair's records were in opposite orders at %0d of %0d offsets", moved,
             Offsets);
    check_pair_counts("pair_error_order");
  endtask
endclass

// A CAS pair on block K whose line in slice 0 misses, while seven hosts
// send READ misses to other lines of K's cache set in slice 0, one a cycle.
// Slice 0's set has free ways throughout, because READ misses allocate none,
// but every lookup of the set at intake holds off the victim choice of the
// half's miss. ST_RETRY is the status of a half that met a full cache set,
// so the pair must be applied. The stream's start is swept, and slice 0's
// set hold counter must show that the half's wait ran its full length.
class pair_way_wait_free_set_test extends lam_pair_review_base;
  localparam int unsigned PerHost = 24;
  localparam int unsigned Offsets = 6;

  virtual task run();
    bit go;
    logic [APB_DATA_W-1:0] holds_before[NUM_SLICES];
    logic [APB_DATA_W-1:0] holds_after[NUM_SLICES];
    begin_pair_run(go);
    if (!go) return;
    counters(SetHoldCounter, holds_before);
    for (int offset = 0; offset < Offsets; offset++) begin
      int unsigned set = next_set();
      line_t block = fresh_block(set);
      logic [63:0] values[NUM_SLICES];
      lam_probe reads[$];
      lam_pair_probe pair;

      learn(block, values);
      cache('{half_line(block, 1)});
      set_latency(30);
      for (int h = 1; h < NUM_HOSTS; h++)
        for (int i = 0; i < PerHost; i++) reads.push_back(issue(h, read_req(fresh_line(0, set))));
      pair = issue_pair(0, matching_cas(block, values), 2 * offset);
      wait_pair(pair, 4 * WATCHDOG_CYCLES);
      wait_probes(reads, 4 * WATCHDOG_CYCLES);
      wait_quiet();
      env.mem.latency_min = 27;
      env.mem.latency_max = 50;
      $display("pair_way_wait_free_set: offset %0d, pair answered %s and %s", offset, pair.half[0].rsp.status.name(),
               pair.half[1].rsp.status.name());
      expect_pair(pair, ST_OK, ST_OK, 1, $sformatf("offset %0d, free ways in the set", offset));
    end
    counters(SetHoldCounter, holds_after);
    $display("pair_way_wait_free_set: %0d set holds in slice 0", holds_after[0] - holds_before[0]);
    check(holds_after[0] != holds_before[0], "no set hold in slice 0, so no wait ran its full length");
    check_pair_counts("pair_way_wait_free_set");
  endtask
endclass

function automatic lam_test create_pair_hazard_test(string name);
  case (name)
    "pair_hazard_stress": begin pair_hazard_stress_test t = new(); return t; end
    "pair_error_order": begin pair_error_order_test t = new(); return t; end
    "pair_way_wait_free_set": begin pair_way_wait_free_set_test t = new(); return t; end
    default: return null;
  endcase
endfunction
