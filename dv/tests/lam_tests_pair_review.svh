// TWO-LINE OPERATIONS: REVIEW AND MODEL CASES

class lam_pair_review_base extends lam_pair_flow_base;
  localparam int unsigned CasElement = 1;
  localparam int unsigned SetHoldCounter = 10;
  localparam int unsigned CorrCounter = 11;
  localparam int unsigned UncorrCounter = 12;
  localparam int unsigned AdmittedCounter = 22;
  localparam int unsigned RetryCounter = 25;

  int unsigned scenario_set = 3;

  // A cache set that no earlier scenario of the test used, the same in both
  // slices because the lines of a block share PA[11:7].
  function int unsigned next_set();
    int unsigned set = scenario_set % sets();
    scenario_set += 5;
    return set;
  endfunction

  function lam_probe issue_tagged(int unsigned host, lam_host_req_t req, logic [TAG_W-1:0] tag, int unsigned gap = 0);
    lam_probe probe = new();
    probe.host = host;
    req.tag = tag;
    probe.req = req;
    env.hosts[host].push(req, gap, 1'b0);
    monitor.waiting[host].push_back(probe);
    used.push_back(line_of(req.addr));
    return probe;
  endfunction

  task automatic wait_probes(lam_probe probes[$], int unsigned limit = 5000);
    foreach (probes[i]) wait_done(probes[i], limit);
  endtask

  task automatic wait_pairs(lam_pair_probe probes[$], int unsigned limit = 5000);
    foreach (probes[i]) wait_pair(probes[i], limit);
  endtask

  // LINES
  task automatic cache(line_t lines[$], int unsigned host = 0);
    foreach (lines[i]) void'(issue(host, fetch_add_req(lines[i], 0, 1, ET_U64)));
    wait_quiet();
  endtask

  // Element CasElement of both lines of the block, read by a READ pair,
  // which allocates nothing.
  task automatic learn(line_t block, output logic [63:0] values[NUM_SLICES]);
    lam_pair_probe reader = issue_pair(0, pair_read(block));
    wait_pair(reader);
    expect_pair(reader, ST_OK, ST_OK, 1, "value read");
    foreach (values[h]) values[h] = element64(reader.half[h], CasElement);
  endtask

  // A CAS pair that matches the values the block holds
  function lam_pair_req_t matching_cas(line_t block, logic [63:0] values[NUM_SLICES]);
    return pair_cas(ET_U64, block, CasElement, CasElement, values[0], values[1], values[0] + 1, values[1] + 1);
  endfunction

  // HELD LOCKS
  // The holder keeps a copy of each cached line, and the changer's FETCH_ADD
  // on the line then waits at its turn for the holder's late BI_ACK, so the
  // line stays locked, and its cache way with it, for about the given
  // cycles. Requests to the line queue behind it as waiters. The call
  // returns once every BI has reached the holder.
  task automatic hold_lines(line_t lines[$], int unsigned cycles, int unsigned holder, int unsigned changer,
                            output lam_probe changes[$]);
    lam_probe copies[$];
    longint unsigned taken = env.hosts[holder].bis_taken;
    int unsigned waited = 0;
    check(back_invalidation, "held locks need LAM_BI");
    foreach (lines[i]) copies.push_back(issue(holder, request(OP_READ_S, ET_U64, addr_of(lines[i]))));
    wait_probes(copies);
    foreach (copies[i])
      check(copies[i].rsp.grant, $sformatf("line 0x%0h: READ_S of the holder not granted, so no lock is held",
                                           lines[i]));
    env.hosts[holder].late_acks += lines.size();
    env.hosts[holder].late_delay = cycles;
    foreach (lines[i]) changes.push_back(issue(changer, fetch_add_req(lines[i], 7, 1, ET_U64)));
    while (env.hosts[holder].bis_taken < taken + lines.size()) begin
      if (waited++ == 2000) begin
        check(1'b0, $sformatf("holder took %0d of %0d BIs", env.hosts[holder].bis_taken - taken, lines.size()));
        return;
      end
      step();
    end
  endtask

  // OUTCOMES
  // A pair that met a full set is applied, or fails in both halves with
  // ST_RETRY and changes nothing.
  function bit retried(lam_pair_probe probe, string what);
    bit retry = probe.half[0].rsp.status == ST_RETRY;
    if (retry) expect_pair(probe, ST_RETRY, ST_RETRY, 0, what);
    else expect_pair(probe, ST_OK, ST_OK, 1, what);
    if (!retry && probe.half[0].req.op == OP_CAS)
      check(probe.half[0].rsp.match && probe.half[1].rsp.match, $sformatf("%s (%s): applied CAS pair with match %b %b",
                                                                          pair_name(probe), what,
                                                                          probe.half[0].rsp.match,
                                                                          probe.half[1].rsp.match));
    return retry;
  endfunction

  // COUNTERS
  task automatic counters(int unsigned index, output logic [APB_DATA_W-1:0] values[NUM_SLICES]);
    wait_quiet();
    foreach (values[s]) read_counter(s, index, values[s]);
  endtask

  function void expect_rise(string name, logic [APB_DATA_W-1:0] earlier[NUM_SLICES],
                            logic [APB_DATA_W-1:0] later[NUM_SLICES], int rise0, int rise1);
    int rise[NUM_SLICES] = '{rise0, rise1};
    foreach (rise[s])
      if (rise[s] >= 0)
        check(later[s] - earlier[s] == rise[s], $sformatf("%s: slice %0d counter rose by %0d, expected %0d", name, s,
                                                         later[s] - earlier[s], rise[s]));
  endfunction
endclass

// R16. Sixteen blocks share one cache set. Line 0 of blocks 0 to 7 fills the
// set in slice 0 and line 1 of blocks 8 to 15 fills it in slice 1, and all
// sixteen lines are held locked while two hosts send CAS pairs on every
// block. Each cached half waits behind the held lock, probes and parks, and
// each other half misses into a set whose every way is pinned. Only the way
// wait of 64 cycles ends this, so the pairs fail with ST_RETRY, and every
// pair sent again alone is applied. The hold is swept so that the way waits
// end before and after the cached halves park.
class pair_way_wait_test extends lam_pair_review_base;
  localparam int unsigned Blocks = 16;

  // Locks are held through copies, which need LAM_BI.
  virtual function bit needs_back_invalidation();
    return 1'b1;
  endfunction

  virtual task run();
    bit go;
    int unsigned holds[] = '{40, 200};
    begin_pair_run(go);
    if (!go) return;
    foreach (holds[v]) begin
      int unsigned set = next_set();
      line_t blocks[Blocks];
      line_t cached_lines[$];
      logic [63:0] values[Blocks][NUM_SLICES];
      lam_probe changes[$];
      lam_pair_probe pairs[Blocks];
      int unsigned retries = 0;

      foreach (blocks[b]) begin
        blocks[b] = fresh_block(set);
        learn(blocks[b], values[b]);
        cached_lines.push_back(half_line(blocks[b], b < Blocks / 2 ? 0 : 1));
      end
      cache(cached_lines);
      hold_lines(cached_lines, holds[v], 7, 6, changes);
      foreach (blocks[b]) pairs[b] = issue_pair(b % 2, matching_cas(blocks[b], values[b]));
      foreach (pairs[b]) wait_pair(pairs[b], 4 * WATCHDOG_CYCLES);
      wait_quiet();

      foreach (pairs[b]) begin
        if (!retried(pairs[b], $sformatf("hold %0d", holds[v]))) continue;
        retries++;
        pairs[b] = issue_pair(2, matching_cas(blocks[b], values[b]));
        wait_pair(pairs[b]);
        expect_pair(pairs[b], ST_OK, ST_OK, 1, "sent again alone");
      end
      $display("pair_way_wait: hold %0d cycles, %0d of %0d pairs retried", holds[v], retries, Blocks);
      check(retries > 0, $sformatf("hold %0d: no pair met the pinned set, so the case was not built", holds[v]));
    end
    check_pair_counts("pair_way_wait");
  endtask
endclass

// R16 with two blocks A and B in a set whose other seven ways hold locked
// lines in both slices. A0 and B1 are cached and held for a short time, so
// that both CAS pairs are admitted behind them. A1 then waits for the way
// that B's parked half pins, and B0 for A's, until the way waits end in
// retries. Both pairs fail with ST_RETRY within 64 cycles of the wait and
// succeed when sent again one at a time.
class pair_way_wait_two_blocks_test extends lam_pair_review_base;
  localparam int unsigned LongHold = 700;
  localparam int unsigned ShortHold = 30;
  localparam int unsigned AnswerLimit = 64 + 120;  // cycles after the second half's acceptance

  // Locks are held through copies, which need LAM_BI.
  virtual function bit needs_back_invalidation();
    return 1'b1;
  endfunction

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    for (int variant = 0; variant < 2; variant++) begin
      int unsigned set = next_set();
      line_t a = fresh_block(set);
      line_t b = fresh_block(set);
      line_t others[$];
      line_t crossed[$];
      logic [63:0] a_values[NUM_SLICES];
      logic [63:0] b_values[NUM_SLICES];
      lam_probe changes[$];
      lam_pair_probe pairs[2];
      logic [APB_DATA_W-1:0] retry_before[NUM_SLICES];
      logic [APB_DATA_W-1:0] retry_after[NUM_SLICES];

      learn(a, a_values);
      learn(b, b_values);
      for (int s = 0; s < NUM_SLICES; s++)
        for (int i = 0; i < CACHE_WAYS - 1; i++) others.push_back(fresh_line(s, set));
      crossed.push_back(half_line(a, 0));
      crossed.push_back(half_line(b, 1));
      cache(others);
      cache(crossed);
      counters(RetryCounter, retry_before);

      hold_lines(others, LongHold, 7, 6, changes);
      hold_lines(crossed, ShortHold, 5, 4, changes);
      pairs[0] = issue_pair(variant == 0 ? 0 : 1, matching_cas(a, a_values));
      pairs[1] = issue_pair(variant == 0 ? 1 : 0, matching_cas(b, b_values));
      foreach (pairs[p]) begin
        wait_pair(pairs[p], 4 * WATCHDOG_CYCLES);
        expect_pair(pairs[p], ST_RETRY, ST_RETRY, 0, "crossed ways");
        check(pair_latency(pairs[p]) <= AnswerLimit,
              $sformatf("%s: answered %0d cycles after its second half, limit %0d", pair_name(pairs[p]),
                        pair_latency(pairs[p]), AnswerLimit));
      end
      wait_quiet();
      counters(RetryCounter, retry_after);
      expect_rise("pair_retry", retry_before, retry_after, 2, 2);

      pairs[0] = issue_pair(2, matching_cas(a, a_values));
      wait_pair(pairs[0]);
      pairs[1] = issue_pair(3, matching_cas(b, b_values));
      wait_pair(pairs[1]);
      foreach (pairs[p]) expect_pair(pairs[p], ST_OK, ST_OK, 1, "sent again alone");
      wait_quiet();
    end
    check_pair_counts("pair_way_wait_two_blocks");
  endtask
endclass

// Q1. Host 0 sends a pair to A and host 1 a pair to B, with A0 and B1 cached
// and A1 and B0 not, and the other seven ways of the set Filling with slow
// fills in both slices. The gap between the two pairs is swept, with WRITE
// pairs and with CAS pairs. Each pair is applied or fails with ST_RETRY,
// none hangs, and a pair that failed is applied when sent again.
class pair_q1_crossed_ways_test extends lam_pair_review_base;
  localparam int unsigned PinCycles = 1500;

  virtual task run();
    bit go;
    int unsigned retries = 0;
    begin_pair_run(go);
    if (!go) return;
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned set = next_set();
      bit write = variant % 2 == 0;
      int unsigned gap = variant / 2;
      line_t a = fresh_block(set);
      line_t b = fresh_block(set);
      line_t crossed[$];
      logic [63:0] a_values[NUM_SLICES];
      logic [63:0] b_values[NUM_SLICES];
      lam_pair_req_t requests[2];
      lam_pair_probe pairs[2];

      learn(a, a_values);
      learn(b, b_values);
      crossed.push_back(half_line(a, 0));
      crossed.push_back(half_line(b, 1));
      cache(crossed);
      for (int s = 0; s < NUM_SLICES; s++) pin_ways(s, set, PinCycles);

      requests[0] = write ? pair_write(a, random_data(), random_data()) : matching_cas(a, a_values);
      requests[1] = write ? pair_write(b, random_data(), random_data()) : matching_cas(b, b_values);
      pairs[0] = issue_pair(0, requests[0]);
      pairs[1] = issue_pair(1, requests[1], gap);
      foreach (pairs[p]) wait_pair(pairs[p], 4 * WATCHDOG_CYCLES);
      foreach (pairs[p]) begin
        if (!retried(pairs[p], $sformatf("%s pairs, gap %0d", write ? "WRITE" : "CAS", gap))) continue;
        retries++;
        pairs[p] = issue_pair(2, requests[p]);
        wait_pair(pairs[p]);
        expect_pair(pairs[p], ST_OK, ST_OK, 1, "sent again alone");
      end
      wait_quiet();
    end
    $display("pair_q1_crossed_ways: %0d of 16 pairs retried", retries);
    check_pair_counts("pair_q1_crossed_ways");
  endtask
endclass

// EXTENT UPDATES
// Both halves of a pair are checked against one extent value, so an update
// never falls between them: both TR_OP records come before the write's
// completion, or both after it.
class lam_pair_extent_base extends lam_pair_review_base;
  localparam int unsigned Extent = 1;

  longint unsigned completions[$];
  lam_pair_probe pairs[$];

  task automatic write_extent(logic [NUM_HOSTS-1:0] host_mask, bit atomics_en);
    env.set_extent(Extent, host_mask, atomics_en);
    completions.push_back(now());
  endtask

  function line_t extent_block(int unsigned set = 0);
    return make_line(0, set, next_index++, Extent);
  endfunction

  function void check_split(lam_pair_probe probe);
    longint unsigned first;
    longint unsigned last;
    if (!probe.half[0].traced || !probe.half[1].traced) begin
      check(1'b0, $sformatf("%s: a half has no TR_OP record", pair_name(probe)));
      return;
    end
    first = probe.half[0].trace_cycle < probe.half[1].trace_cycle ? probe.half[0].trace_cycle : probe.half[1].trace_cycle;
    last = probe.half[0].trace_cycle < probe.half[1].trace_cycle ? probe.half[1].trace_cycle : probe.half[0].trace_cycle;
    foreach (completions[i])
      check(!(first < completions[i] && last > completions[i]),
            $sformatf("%s: records at %0d and %0d, an extent write completed between them at %0d", pair_name(probe),
                      first, last, completions[i]));
    check(probe.half[0].rsp.status == probe.half[1].rsp.status,
          $sformatf("%s: halves answered %s and %s", pair_name(probe), probe.half[0].rsp.status.name(),
                    probe.half[1].rsp.status.name()));
  endfunction
endclass

// R17. Six hosts send CAS, FETCH_ADD and READ pairs and single requests to
// blocks of one extent while the extent is written again and again, turning
// atomics off and on and taking a host out and back. No pair is split by an
// update, both halves get one status, and nothing hangs.
class pair_extent_update_test extends lam_pair_extent_base;
  localparam int unsigned PerHost = 80;
  localparam int unsigned Writes = 12;

  line_t blocks[8];
  bit writing_done;

  virtual task automatic host_thread(int unsigned host);
    if (host == 7) begin
      for (int i = 0; i < Writes; i++) begin
        wait_cycles($urandom_range(150, 20));
        case (i % 4)
          0: write_extent(8'hFF, 1'b0);
          1: write_extent(8'hFF, 1'b1);
          2: write_extent(8'hDF, 1'b1);
          default: write_extent(8'hFF, 1'b1);
        endcase
      end
      writing_done = 1'b1;
      return;
    end
    for (int i = 0; i < PerHost; i++) begin
      line_t block = blocks[$urandom_range($size(blocks) - 1)];
      int unsigned gap = $urandom_range(6);
      case ($urandom_range(4))
        0: pairs.push_back(issue_pair(host, pair_cas(ET_U64, block, 2, 2, 0, 0, 1, 1), gap));
        1: pairs.push_back(issue_pair(host, pair_req(OP_FETCH_ADD, ET_S64, block, 3, 3), gap));
        2: pairs.push_back(issue_pair(host, pair_read(block), gap));
        3: void'(issue(host, fetch_add_req(half_line(block, $urandom_range(1)), 5, 1, ET_U64), gap));
        default: void'(issue(host, read_req(half_line(block, $urandom_range(1))), gap));
      endcase
      if (i % 8 == 7) wait_cycles($urandom_range(60));
    end
  endtask

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    write_extent(8'hFF, 1'b1);
    foreach (blocks[b]) blocks[b] = extent_block(b * 3);
    run_hosts(8'hBF);
    wait_quiet();
    foreach (pairs[i]) check_split(pairs[i]);
    $display("pair_extent_update: %0d pairs against %0d extent writes", pairs.size(), completions.size());
    write_extent(8'hFF, 1'b1);
    check_pair_counts("pair_extent_update");
  endtask
endclass

// Q2. Two CAS pairs on blocks A and B of one extent, while slice 0 is kept
// busy with request errors and misses from other hosts so that its half
// lags. An APB write that turns the extent's atomics off is started at a
// cycle swept over the pairs' admission. The write completes after the final
// slots of pairs admitted before it, pairs held by it get the access error
// in both halves, and a pair sent after it does too.
class pair_q2_extent_lag_test extends lam_pair_extent_base;
  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    for (int offset = 0; offset < 24; offset++) begin
      line_t a = extent_block();
      line_t b = extent_block();
      lam_pair_probe sweep[2];
      lam_pair_probe after;
      longint unsigned issue_cycle;
      logic [APB_DATA_W-1:0] unused;
      lam_extent_t disabled;

      write_extent(8'hFF, 1'b1);
      wait_quiet();

      // slice 0 busy
      for (int h = 2; h < NUM_HOSTS; h++) begin
        for (int i = 0; i < 6; i++) begin
          lam_host_req_t req = fetch_add_req(fresh_line(0), 0, 1, ET_S64);
          if (i % 2 == 0) req.addr[2:0] = 3'd4;
          void'(issue(h, req));
        end
      end
      issue_cycle = now();
      sweep[0] = issue_pair(0, pair_cas(ET_U64, a, 2, 2, 0, 0, 1, 1), 8);
      sweep[1] = issue_pair(1, pair_cas(ET_U64, b, 2, 2, 0, 0, 1, 1), 8);
      disabled.host_mask = 8'hFF;
      disabled.atomics_en = 1'b0;
      apb_at(issue_cycle + 2 + offset, 1'b1, REG_EXTENT + APB_ADDR_W'(4 * Extent), APB_DATA_W'(disabled), unused);
      completions.push_back(now());
      foreach (sweep[p]) begin
        wait_pair(sweep[p], 4 * WATCHDOG_CYCLES);
        check_split(sweep[p]);
        if (sweep[p].half[0].trace_cycle > completions[$] || sweep[p].half[1].trace_cycle > completions[$])
          expect_pair(sweep[p], ST_ACCESS_ERR, ST_ACCESS_ERR, 0, $sformatf("held by the update, offset %0d", offset));
        else
          check(sweep[p].half[0].rsp.status != ST_ACCESS_ERR && sweep[p].half[1].rsp.status != ST_ACCESS_ERR,
                $sformatf("%s: admitted before the update but answered %s and %s", pair_name(sweep[p]),
                          sweep[p].half[0].rsp.status.name(), sweep[p].half[1].rsp.status.name()));
      end
      after = issue_pair(2, pair_cas(ET_U64, a, 2, 2, 0, 0, 1, 1));
      wait_pair(after);
      expect_pair(after, ST_ACCESS_ERR, ST_ACCESS_ERR, 0, "sent after the update");
      wait_quiet();
    end
    write_extent(8'hFF, 1'b1);
    check_pair_counts("pair_q2_extent_lag");
  endtask
endclass

// INTAKE ERRORS
class lam_pair_error_base extends lam_pair_review_base;
  localparam int unsigned RequestErrCounter = 3;

  // The pair, a READ with its tag once it is answered, which must be taken,
  // and the block unchanged.
  task automatic refused(int unsigned host, lam_pair_req_t pair, lam_status_e status, bit admitted, string what);
    line_t block = line_of(pair.half[0].addr);
    logic [63:0] earlier[NUM_SLICES];
    logic [63:0] later[NUM_SLICES];
    logic [APB_DATA_W-1:0] admitted_before[NUM_SLICES];
    logic [APB_DATA_W-1:0] admitted_after[NUM_SLICES];
    lam_pair_probe probe;
    lam_probe reader;

    if (status != ST_DECODE_ERR && status != ST_ACCESS_ERR) learn(block, earlier);
    counters(AdmittedCounter, admitted_before);
    probe = issue_pair(host, pair);
    wait_pair(probe);
    expect_pair(probe, status, status, 0, what);
    for (int h = 0; h < NUM_SLICES; h++)
      check(probe.half[h].rsp.data == '0 && !probe.half[h].rsp.poison && !probe.half[h].rsp.match
            && probe.half[h].rsp.flags == '0,
            $sformatf("%s (%s): half %0d answered with data, poison, match or flags", pair_name(probe), what, h));
    reader = issue_tagged(host, read_req(half_line(block, 1)), probe.half[0].req.tag);
    wait_done(reader);
    check(reader.responded, $sformatf("%s (%s): tag not freed", pair_name(probe), what));
    counters(AdmittedCounter, admitted_after);
    expect_rise({what, ": pair_admitted"}, admitted_before, admitted_after, admitted, admitted);
    if (status != ST_DECODE_ERR && status != ST_ACCESS_ERR) begin
      learn(block, later);
      check(later == earlier, $sformatf("%s (%s): the block changed", pair_name(probe), what));
    end
  endtask

  function lam_pair_req_t cached_cas(line_t block);
    return pair_cas(ET_S64, block, 2, 5, 0, 0, 1, 1);
  endfunction
endclass

// R18. Each request error on the first half, the second and both, opcodes
// and element types with no two-line form, and the decode and access errors
// of a pair. A port-check failure answers both messages ST_REQUEST_ERR and
// admits nothing. A decode or access error is found at intake in both
// slices with the same status, and the pair counts as admitted. The tag is
// free afterwards and the block unchanged.
class pair_request_errors_test extends lam_pair_error_base;
  virtual task run();
    bit go;
    line_t block;
    lam_pair_req_t pair;
    lam_op_e no_form_ops[] = '{OP_READ_S, OP_EVICT, OP_ADD_P, OP_FADD_P, OP_MIN_P, OP_MAX_P};
    begin_pair_run(go);
    if (!go) return;
    block = fresh_block();
    cache('{half_line(block, 0), half_line(block, 1)});

    // alignment and poison on either half and on both
    refused(0, pair_fault(cached_cas(block), PAIR_MISALIGNED_FIRST), ST_REQUEST_ERR, 0, "misaligned first half");
    refused(1, pair_fault(cached_cas(block), PAIR_MISALIGNED_SECOND), ST_REQUEST_ERR, 0, "misaligned second half");
    refused(2, pair_fault(pair_fault(cached_cas(block), PAIR_MISALIGNED_FIRST), PAIR_MISALIGNED_SECOND),
            ST_REQUEST_ERR, 0, "both halves misaligned");
    pair = pair_req(OP_FETCH_ADD, ET_U32, block, 3, 9);
    refused(3, pair_fault(pair, PAIR_POISON_FIRST), ST_REQUEST_ERR, 0, "poison on the first half");
    refused(4, pair_fault(pair, PAIR_POISON_SECOND), ST_REQUEST_ERR, 0, "poison on the second half");
    refused(5, pair_fault(pair_fault(pair, PAIR_POISON_FIRST), PAIR_POISON_SECOND), ST_REQUEST_ERR, 0,
            "poison on both halves");
    pair = pair_req(OP_FETCH_FADD, ET_F64, block, 1, 1, 64'h3FF0_0000_0000_0000, 64'h3FF0_0000_0000_0000);
    refused(6, pair_fault(pair, PAIR_POISON_SECOND), ST_REQUEST_ERR, 0, "poison on a FETCH_FADD half");

    // no two-line form
    foreach (no_form_ops[i]) begin
      pair = pair_req(OP_READ, ET_U64, block);
      for (int h = 0; h < NUM_SLICES; h++) begin
        pair.half[h].op = no_form_ops[i];
        pair.half[h].etype = no_form_ops[i] == OP_FADD_P ? ET_F32 : ET_U64;
        pair.half[h].poison = 1'b0;
      end
      refused(i % NUM_HOSTS, pair, ST_REQUEST_ERR, 0, $sformatf("%s pair", no_form_ops[i].name()));
    end
    refused(7, pair_req(OP_FETCH_MIN, ET_S16, block, 4, 4), ST_REQUEST_ERR, 0, "FETCH_MIN.S16 pair");
    refused(0, pair_req(OP_SWAP, ET_U8, block, 4, 4), ST_REQUEST_ERR, 0, "SWAP.U8 pair");
    refused(1, pair_req(OP_FETCH_ADD, ET_S16, block, 4, 4), ST_REQUEST_ERR, 0, "FETCH_ADD.S16 pair");
    refused(2, pair_req(OP_FETCH_FADD, ET_F16, block, 4, 4), ST_REQUEST_ERR, 0, "FETCH_FADD.F16 pair");
    if (!env.sb.cas128) refused(3, pair_cas(ET_B128, block, 0, 0, 0, 0, 1, 1), ST_REQUEST_ERR, 0, "CAS.B128 pair");
    begin
      lam_pair_probe probe;
      pair.half[0] = flush_req(half_line(block, 0));
      pair.half[1] = flush_req(half_line(block, 1));
      pair.half[0].pair = 1'b1;
      pair.half[1].pair = 1'b1;
      probe = issue_pair(4, pair);
      wait_pair(probe);
      expect_pair(probe, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "FLUSH pair");
    end

    // decode and access errors, the same in both slices
    pair = cached_cas(block);
    for (int h = 0; h < NUM_SLICES; h++) pair.half[h].addr[45] = 1'b1;
    refused(5, pair, ST_DECODE_ERR, 1, "decode error");
    env.set_extent(2, 8'hFE, 1'b1);
    env.set_extent(3, 8'hFF, 1'b0);
    refused(0, pair_read(make_line(0, 4, next_index++, 2)), ST_ACCESS_ERR, 1, "READ pair of a host left out");
    refused(6, cached_cas(make_line(0, 4, next_index++, 3)), ST_ACCESS_ERR, 1, "CAS pair with atomics disabled");
    begin
      lam_pair_probe probe = issue_pair(6, pair_read(make_line(0, 4, next_index++, 3)));
      wait_pair(probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "READ pair with atomics disabled");
    end

    // and a pair that is well formed is applied after all of them
    begin
      lam_pair_probe probe = issue_pair(7, cached_cas(block));
      wait_pair(probe);
      expect_pair(probe, ST_OK, ST_OK, -1, "well formed pair");
    end
    check_pair_counts("pair_request_errors");
  endtask
endclass

// Q3. A CAS pair on a block of an extent whose atomics an APB write turns
// off, the write's setup cycle swept over the pair's admission. Both
// messages get one status. A pair held by the update ends at intake with
// the access error in both halves, with no TR_PROBE record and no change to
// either line. The tag is free afterwards. The same is then done with a
// request error on the first half, the second and both, which the port
// answers before any slice sees the pair.
class pair_q3_intake_error_test extends lam_pair_error_base;
  function int unsigned probes_of(lam_pair_probe probe);
    int unsigned count = 0;
    for (int h = 0; h < NUM_SLICES; h++) begin
      lam_line_history history = monitor.line(line_of(probe.half[h].req.addr));
      foreach (history.records[i])
        count += history.records[i].kind == TR_PROBE && history.records[i].host == HOST_W'(probe.host)
                 && history.records[i].tag == probe.half[0].req.tag && history.record_cycles[i] >= probe.half[0].accept_cycle;
    end
    return count;
  endfunction

  virtual task run();
    bit go;
    line_t block;
    int unsigned refused_count = 0;
    begin_pair_run(go);
    if (!go) return;

    for (int offset = 0; offset < 16; offset++) begin
      line_t other = make_line(0, 6, next_index++, 1);
      lam_pair_probe probe;
      lam_probe reader;
      longint unsigned issue_cycle;
      logic [APB_DATA_W-1:0] unused;
      logic [63:0] earlier[NUM_SLICES];
      logic [63:0] later[NUM_SLICES];
      lam_extent_t value;
      env.set_extent(1, 8'hFF, 1'b1);
      cache('{half_line(other, 0), half_line(other, 1)});
      learn(other, earlier);
      issue_cycle = now();
      probe = issue_pair(3, cached_cas(other), 4);
      value.host_mask = 8'hFF;
      value.atomics_en = 1'b0;
      apb_at(issue_cycle + 1 + offset, 1'b1, REG_EXTENT + APB_ADDR_W'(4), APB_DATA_W'(value), unused);
      wait_pair(probe);
      check(probe.half[0].rsp.status == probe.half[1].rsp.status,
            $sformatf("%s, update at offset %0d: halves answered %s and %s", pair_name(probe), offset,
                      probe.half[0].rsp.status.name(), probe.half[1].rsp.status.name()));
      reader = issue_tagged(3, read_req(half_line(other, 0)), probe.half[0].req.tag);
      wait_done(reader);
      wait_quiet();
      if (probe.half[0].rsp.status == ST_ACCESS_ERR) begin
        refused_count++;
        expect_pair(probe, ST_ACCESS_ERR, ST_ACCESS_ERR, 0, $sformatf("update at offset %0d", offset));
        check(probes_of(probe) == 0, $sformatf("%s: %0d TR_PROBE records of halves with intake errors",
                                               pair_name(probe), probes_of(probe)));
        learn(other, later);
        check(later == earlier, $sformatf("%s: the block changed", pair_name(probe)));
      end
    end
    $display("pair_q3_intake_error: %0d of 16 pairs ended at intake with the access error", refused_count);
    check(refused_count > 0 && refused_count < 16, "the sweep did not put the update on both sides of admission");

    env.set_extent(1, 8'hFF, 1'b1);
    block = fresh_block();
    cache('{half_line(block, 0), half_line(block, 1)});
    refused(0, pair_fault(cached_cas(block), PAIR_MISALIGNED_FIRST), ST_REQUEST_ERR, 0, "error on half 0");
    refused(1, pair_fault(cached_cas(block), PAIR_POISON_SECOND), ST_REQUEST_ERR, 0, "error on half 1");
    refused(2, pair_fault(pair_fault(cached_cas(block), PAIR_POISON_FIRST), PAIR_MISALIGNED_SECOND), ST_REQUEST_ERR,
            0, "errors on both halves");
    check_pair_counts("pair_q3_intake_error");
  endtask
endclass

// R19. WRITE pairs whose missing half's fill is answered SLVERR or DECERR,
// on either half and on both. The failed half votes no, so its response is
// ST_MEM_ERR with poison, its partner's is ST_NOT_APPLIED, the partner's
// line keeps its data, and a READ pair then sees the failed line poisoned
// and the other one unchanged. An applied WRITE pair whose writeback fails
// is then flushed, so that the failure reaches memory as poison.
class pair_write_slverr_test extends lam_pair_review_base;
  task automatic one_case(int unsigned failing, bit decerr, string what);
    line_t block = fresh_block();
    lam_pair_probe probe;
    lam_pair_probe reader;
    env.mem.decerr_permille = decerr ? 1000 : 0;
    for (int h = 0; h < NUM_SLICES; h++) begin
      if (failing == h || failing == 2) env.mem.read_err_lines[half_line(block, h)] = 1;
      else cache('{half_line(block, h)});
    end
    probe = issue_pair(0, pair_write(block, random_data(), random_data()));
    wait_pair(probe);
    for (int h = 0; h < NUM_SLICES; h++) begin
      bit failed_half = failing == h || failing == 2;
      expect_half(probe.half[h], failed_half ? ST_MEM_ERR : ST_NOT_APPLIED, 0, what);
      check(probe.half[h].rsp.poison == failed_half && probe.half[h].rsp.data == '0,
            $sformatf("%s (%s): half %0d answered poison %b with %s data", pair_name(probe), what, h,
                      probe.half[h].rsp.poison, probe.half[h].rsp.data == '0 ? "zero" : "some"));
    end
    reader = issue_pair(1, pair_read(block));
    wait_pair(reader);
    expect_pair(reader, ST_OK, ST_OK, 1, {what, ", READ pair after it"});
    for (int h = 0; h < NUM_SLICES; h++)
      check(reader.half[h].rsp.poison == (failing == h || failing == 2),
            $sformatf("%s: READ pair sees line %0d with poison %b", what, h, reader.half[h].rsp.poison));
    wait_quiet();
    env.mem.decerr_permille = 0;
  endtask

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    one_case(0, 1'b0, "SLVERR on line 0");
    one_case(1, 1'b0, "SLVERR on line 1");
    one_case(0, 1'b1, "DECERR on line 0");
    one_case(2, 1'b0, "SLVERR on both lines");

    // writeback failure of an applied WRITE pair, reported by a FLUSH
    begin
      line_t block = fresh_block();
      lam_pair_probe probe;
      lam_probe flush;
      cache('{half_line(block, 1)});
      probe = issue_pair(0, pair_write(block, random_data(), random_data()));
      wait_pair(probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "WRITE pair with a fill");
      env.mem.write_err_lines[half_line(block, 0)] = 1;
      flush = issue(1, flush_req(block, 2 * LINE_BYTES));
      wait_done(flush);
      wait_quiet();
      check(env.mem.image_poison[half_line(block, 0)] || count_of(half_line(block, 0), "b") >= 2,
            "line 0: failed writeback neither reissued nor poisoned in memory");
      probe = issue_pair(2, pair_read(block));
      wait_pair(probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "READ pair after the failed writeback");
    end
    check_pair_counts("pair_write_slverr");
  endtask
endclass

// ECC ERRORS ON A PARKED HALF
// The cached half of a CAS pair probes, votes yes and parks while its
// partner's fill is held in memory. Bits of the parked line's RAM word are
// flipped between its TR_PROBE record and the fill's return.
class lam_pair_ecc_base extends lam_pair_review_base;
  localparam int unsigned SlowFill = 300;

  lam_ecc_test ecc;

  function void ecc_setup();
    ecc = new();
    ecc.env = env;
    ecc.cache_lines = cache_lines;
  endfunction

  function void flip(line_t line, int unsigned word, int unsigned bits[$]);
    int entry = ecc.find_entry(line);
    check(entry >= 0, $sformatf("line 0x%0h is not cached", line));
    if (entry < 0 || !env.sb.ecc) return;
    foreach (bits[i]) ecc.flip_bit(slice_of(line), entry, ecc.word_bit(word, bits[i]));
  endfunction

  // The pair on block with the half on line `parked` cached and the other
  // half's fill slow. before_probe and while_parked are flipped bits of
  // lane 2 (none if empty). Returns the pair once answered.
  task automatic parked_case(line_t block, int unsigned parked, lam_pair_req_t pair, int unsigned before_probe[$],
                             int unsigned while_parked[$], output lam_pair_probe probe);
    line_t cached = half_line(block, parked);
    line_t missing = half_line(block, 1 - parked);
    int unsigned probes = records_of(cached, TR_PROBE);
    int unsigned reads = count_of(missing, "r");
    int unsigned waited = 0;
    cache('{cached});
    if (before_probe.size() > 0) begin
      flip(cached, 2, before_probe);
      if (before_probe.size() > 1 && env.sb.ecc) lam_model_mem_write(cached, '0, 1);
    end
    env.mem.read_latency_lines[missing] = SlowFill;
    probe = issue_pair(0, pair);
    while (records_of(cached, TR_PROBE) == probes && waited++ < SlowFill) step();
    check(records_of(cached, TR_PROBE) > probes && count_of(missing, "r") == reads,
          $sformatf("block 0x%0h: half %0d did not probe before its partner's fill", block, parked));
    if (while_parked.size() > 0) begin
      flip(cached, 2, while_parked);
      if (while_parked.size() > 1 && env.sb.ecc) lam_model_mem_write(cached, '0, 1);
    end
    wait_pair(probe);
    env.mem.read_latency_lines.delete(missing);
  endtask

  // A FLUSH writes a poisoned line back with its poison, so that memory
  // agrees with the model at the end.
  task automatic flush_block(line_t block);
    lam_probe flush = issue(2, flush_req(block, 2 * LINE_BYTES));
    wait_done(flush);
    wait_quiet();
  endtask
endclass

// R20. A single-bit error found by the probe is corrected and written back,
// so a second bit flipped in the same code word while the half is parked is
// again a single-bit error at the final slot, and the pair is applied with
// no poison. Two bits flipped while parked make the final slot find a
// double-bit error: the pair is still applied, the line stays poisoned and
// the response says so.
class pair_ecc_parked_test extends lam_pair_ecc_base;
  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    ecc_setup();
    if (!env.sb.ecc) $display("LAM_ECC is off: no bits are flipped");
    for (int parked = 0; parked < NUM_SLICES; parked++) begin
      line_t block = fresh_block();
      logic [63:0] values[NUM_SLICES];
      logic [APB_DATA_W-1:0] corr_before[NUM_SLICES];
      logic [APB_DATA_W-1:0] corr_after[NUM_SLICES];
      logic [APB_DATA_W-1:0] uncorr_before[NUM_SLICES];
      logic [APB_DATA_W-1:0] uncorr_after[NUM_SLICES];
      lam_pair_probe probe;

      // two single-bit errors, one before the probe and one while parked
      learn(block, values);
      counters(CorrCounter, corr_before);
      counters(UncorrCounter, uncorr_before);
      parked_case(block, parked, matching_cas(block, values), '{5}, '{9}, probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "single-bit errors before the probe and while parked");
      check(!probe.half[parked].rsp.poison && probe.half[parked].rsp.match,
            $sformatf("%s: parked half answered poison %b match %b", pair_name(probe), probe.half[parked].rsp.poison,
                      probe.half[parked].rsp.match));
      counters(CorrCounter, corr_after);
      counters(UncorrCounter, uncorr_after);
      expect_rise("ecc_corr", corr_before, corr_after, parked == 0 ? 2 * env.sb.ecc : 0, parked == 1 ? 2 * env.sb.ecc : 0);
      expect_rise("ecc_uncorr", uncorr_before, uncorr_after, 0, 0);

      // a double-bit error while parked
      block = fresh_block();
      learn(block, values);
      counters(UncorrCounter, uncorr_before);
      parked_case(block, parked, matching_cas(block, values), '{}, '{3, 11}, probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "double-bit error while parked");
      check(probe.half[parked].rsp.poison == env.sb.ecc && probe.half[parked].rsp.match
            && probe.half[1-parked].rsp.match && !probe.half[1-parked].rsp.poison,
            $sformatf("%s: poison %b %b, match %b %b", pair_name(probe), probe.half[0].rsp.poison,
                      probe.half[1].rsp.poison, probe.half[0].rsp.match, probe.half[1].rsp.match));
      counters(UncorrCounter, uncorr_after);
      expect_rise("ecc_uncorr", uncorr_before, uncorr_after, parked == 0 ? env.sb.ecc : 0, parked == 1 ? env.sb.ecc : 0);
      begin
        lam_pair_probe reader = issue_pair(1, pair_read(block));
        wait_pair(reader);
        check(reader.half[parked].rsp.poison == env.sb.ecc, $sformatf("block 0x%0h: line %0d poison %b after the pair",
                                                                      block, parked, reader.half[parked].rsp.poison));
      end
      flush_block(block);

      // a double-bit error found by the probe is a no vote
      block = fresh_block();
      learn(block, values);
      parked_case(block, parked, matching_cas(block, values), '{3, 11}, '{}, probe);
      if (env.sb.ecc) begin
        expect_half(probe.half[parked], ST_OK, 0, "double-bit error before the probe");
        expect_half(probe.half[1-parked], ST_NOT_APPLIED, 0, "partner of a poisoned probe");
        check(probe.half[parked].rsp.poison && !probe.half[parked].rsp.match && !probe.half[1-parked].rsp.match,
              $sformatf("%s: poisoned probe answered poison %b match %b %b", pair_name(probe),
                        probe.half[parked].rsp.poison, probe.half[0].rsp.match, probe.half[1].rsp.match));
      end
      flush_block(block);
    end
    check_pair_counts("pair_ecc_parked");
  endtask
endclass

// Q5. CAS, fetching and partly masked WRITE pairs whose cached half probes,
// votes yes and parks, and then gets a double-bit error while its partner's
// fill is held. The pair is applied in both slices, the poisoned line stays
// poisoned, and a fetching half is answered with poison, a WRITE half
// without.
class pair_q5_ecc_parked_test extends lam_pair_ecc_base;
  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    ecc_setup();
    if (!env.sb.ecc) $display("LAM_ECC is off: no bits are flipped");
    for (int kind = 0; kind < 10; kind++) begin
      int unsigned parked = kind % 2;
      line_t block = fresh_block();
      logic [63:0] values[NUM_SLICES];
      lam_pair_req_t pair;
      lam_pair_probe probe;
      lam_pair_probe reader;
      learn(block, values);
      case (kind / 2)
        0: pair = matching_cas(block, values);
        1: pair = pair_req(OP_FETCH_ADD, ET_U64, block, 3, 6, 5, 9);
        2: pair = pair_req(OP_SWAP, ET_F64, block, 4, 4, 64'h4000_0000_0000_0000, 64'h4008_0000_0000_0000);
        3: pair = pair_req(OP_FETCH_MAX, ET_S32, block, 7, 12, 100, 200);
        default: pair = pair_write(block, random_data(), random_data(), 64'h00FF_00FF_00FF_00FF, 64'hF0F0_0000_0000_F0F0);
      endcase
      parked_case(block, parked, pair, '{}, '{0, 40}, probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "double-bit error while parked");
      check(probe.half[parked].rsp.poison == (env.sb.ecc && pair.half[0].op != OP_WRITE) && !probe.half[1-parked].rsp.poison,
            $sformatf("%s: poison %b and %b", pair_name(probe), probe.half[0].rsp.poison, probe.half[1].rsp.poison));
      reader = issue_pair(1, pair_read(block));
      wait_pair(reader);
      expect_pair(reader, ST_OK, ST_OK, 1, "READ pair after it");
      check(reader.half[parked].rsp.poison == env.sb.ecc && !reader.half[1-parked].rsp.poison,
            $sformatf("block 0x%0h: READ pair sees poison %b and %b", block, reader.half[0].rsp.poison,
                      reader.half[1].rsp.poison));
      flush_block(block);
    end
    check_pair_counts("pair_q5_ecc_parked");
  endtask
endclass

// SET HOLDS AND WITHDRAWAL
// Every line of the shared set is held locked for a short time while single
// misses and pairs queue behind and beside the held lines. The single
// misses then wait for ways that only parked halves pin, raise set holds
// after 64 cycles, and the parked halves withdraw.
class lam_pair_hold_base extends lam_pair_review_base;
  // Locks are held through copies, which need LAM_BI.
  virtual function bit needs_back_invalidation();
    return 1'b1;
  endfunction

  logic [APB_DATA_W-1:0] holds_before[NUM_SLICES];
  logic [APB_DATA_W-1:0] holds_after[NUM_SLICES];

  function bit single_ok(lam_probe probe, string what);
    expect_rsp(probe, ST_OK, -1, what);
    return probe.responded && probe.rsp.status == ST_OK;
  endfunction
endclass

// R21. Blocks B0 to B7 and C0 to C7 share one set. Line 0 of every B is
// cached in slice 0 and line 1 of every C in slice 1, which fills the set in
// both slices, and all sixteen are held. Single misses to line 1 of every B
// and line 0 of every C are taken in, then CAS pairs on all sixteen blocks.
// Once the holds end, the cached halves probe and park, the singles raise
// their set holds, and the parked halves withdraw, so their pairs fail with
// ST_RETRY, the singles get their ways and everything completes. The hold is
// swept, and at least one sweep point must show the withdrawal.
class pair_set_hold_withdraw_test extends lam_pair_hold_base;
  localparam int unsigned Blocks = 8;

  virtual task run();
    bit go;
    int unsigned holds[] = '{20, 30, 40, 55};
    int unsigned withdrawn = 0;
    begin_pair_run(go);
    if (!go) return;
    foreach (holds[v]) begin
      int unsigned set = next_set();
      line_t b_blocks[Blocks];
      line_t c_blocks[Blocks];
      line_t cached_lines[$];
      logic [63:0] b_values[Blocks][NUM_SLICES];
      logic [63:0] c_values[Blocks][NUM_SLICES];
      lam_probe changes[$];
      lam_probe singles[$];
      lam_pair_probe pairs[$];
      int unsigned retries = 0;

      for (int i = 0; i < Blocks; i++) begin
        b_blocks[i] = fresh_block(set);
        c_blocks[i] = fresh_block(set);
        learn(b_blocks[i], b_values[i]);
        learn(c_blocks[i], c_values[i]);
        cached_lines.push_back(half_line(b_blocks[i], 0));
        cached_lines.push_back(half_line(c_blocks[i], 1));
      end
      cache(cached_lines);
      counters(SetHoldCounter, holds_before);

      hold_lines(cached_lines, holds[v], 7, 6, changes);
      for (int i = 0; i < Blocks; i++) begin
        singles.push_back(issue(0, fetch_add_req(half_line(b_blocks[i], 1), 4, 1, ET_U64)));
        singles.push_back(issue(1, fetch_add_req(half_line(c_blocks[i], 0), 4, 1, ET_U64)));
      end
      for (int i = 0; i < Blocks; i++) begin
        pairs.push_back(issue_pair(2, matching_cas(b_blocks[i], b_values[i]), i == 0 ? 10 : 0));
        pairs.push_back(issue_pair(3, matching_cas(c_blocks[i], c_values[i]), i == 0 ? 10 : 0));
      end
      foreach (pairs[p]) wait_pair(pairs[p], 4 * WATCHDOG_CYCLES);
      wait_probes(singles, 4 * WATCHDOG_CYCLES);
      wait_quiet();

      foreach (singles[i]) void'(single_ok(singles[i], "single miss in the held set"));
      foreach (pairs[p]) retries += retried(pairs[p], $sformatf("hold %0d", holds[v]));
      counters(SetHoldCounter, holds_after);
      $display("pair_set_hold_withdraw: hold %0d cycles, %0d and %0d set holds, %0d of %0d pairs retried", holds[v],
               holds_after[0] - holds_before[0], holds_after[1] - holds_before[1], retries, pairs.size());
      if (retries > 0 && holds_after[0] + holds_after[1] > holds_before[0] + holds_before[1]) withdrawn++;
    end
    check(withdrawn > 0, "no sweep point raised a set hold and retried a pair, so the case was not built");
    check_pair_counts("pair_set_hold_withdraw");
  endtask
endclass

// Q4. A0 and B1 are cached in a set whose other ways are Filling, and host 2
// keeps both locked. Host 0 sends a single ATOMIC to B0 and then a CAS pair
// to B, host 1 an ATOMIC to A1 and then a CAS pair to A, so both singles are
// taken in before the pairs. When host 2 lets go, A's and B's cached halves
// park, both singles raise set holds after 64 cycles, both parked halves
// withdraw, both pairs fail with ST_RETRY and both singles complete.
class pair_q4_crossed_holds_test extends lam_pair_hold_base;
  localparam int unsigned PinCycles = 1500;
  localparam int unsigned Hold = 20;

  virtual task run();
    bit go;
    int unsigned set;
    line_t a;
    line_t b;
    logic [63:0] a_values[NUM_SLICES];
    logic [63:0] b_values[NUM_SLICES];
    lam_probe changes[$];
    lam_probe singles[2];
    lam_pair_probe pairs[2];
    begin_pair_run(go);
    if (!go) return;
    set = next_set();
    a = fresh_block(set);
    b = fresh_block(set);
    learn(a, a_values);
    learn(b, b_values);
    cache('{half_line(a, 0), half_line(b, 1)});
    counters(SetHoldCounter, holds_before);
    for (int s = 0; s < NUM_SLICES; s++) pin_ways(s, set, PinCycles);

    hold_lines('{half_line(a, 0), half_line(b, 1)}, Hold, 3, 2, changes);
    singles[0] = issue(0, fetch_add_req(half_line(b, 0), 4, 1, ET_U64));
    singles[1] = issue(1, fetch_add_req(half_line(a, 1), 4, 1, ET_U64));
    pairs[0] = issue_pair(1, matching_cas(a, a_values));
    pairs[1] = issue_pair(0, matching_cas(b, b_values));
    foreach (pairs[p]) begin
      wait_pair(pairs[p], 4 * WATCHDOG_CYCLES);
      expect_pair(pairs[p], ST_RETRY, ST_RETRY, 0, "crossed set holds");
    end
    foreach (singles[i]) begin
      wait_done(singles[i], 4 * WATCHDOG_CYCLES);
      void'(single_ok(singles[i], "single behind a parked half"));
    end
    counters(SetHoldCounter, holds_after);
    expect_rise("set_hold", holds_before, holds_after, 1, 1);
    check_pair_counts("pair_q4_crossed_holds");
  endtask
endclass

// Q6. A READ pair to block A at every offset from -4 to 19 cycles against a
// WRITE or CAS pair of another host that writes a new version into both
// lines, with single FETCH_ADDs and READs of A0 and A1 from two more hosts.
// In a third round one line of A is evicted first and a single miss on it
// goes ahead, so that the READ half of that slice waits behind the fill.
// The READ pair returns the version from before the pair or the one after
// it, the same in both lines.
class pair_q6_read_race_test extends lam_pair_review_base;
  localparam int unsigned VersionMask = 32'hFFFF_FFFF;  // elements 0 to 3

  virtual task run();
    bit go;
    line_t a;
    logic [63:0] version = 0;
    int unsigned seen_new = 0;
    int unsigned seen_old = 0;
    begin_pair_run(go);
    if (!go) return;
    a = fresh_block();
    begin
      lam_pair_probe probe = issue_pair(0, pair_write(a, '0, '0));
      wait_pair(probe);
    end
    for (int round = 0; round < 3; round++) begin
      for (int offset = -4; offset < (round == 2 ? 8 : 20); offset++) begin
        logic [63:0] next = version + 1;
        lam_pair_probe writer;
        lam_pair_probe reader;
        lam_pair_req_t change;
        line_t delayed = half_line(a, (offset + 4) % 2);
        if (round == 2) begin
          for (int i = 0; i < 2 * CACHE_WAYS; i++)
            void'(issue(4 + i % 4, fetch_add_req(fresh_line(slice_of(delayed), cache_set_of(delayed, cache_lines)), 0,
                                                 1, ET_U64)));
          wait_quiet();
          env.mem.read_latency_lines[delayed] = 80;
          void'(issue(2, fetch_add_req(delayed, 6, 1, ET_U64)));
        end
        if (round != 1) begin
          change = pair_write(a, line_of_u64(next), line_of_u64(next), MASK_W'(VersionMask), MASK_W'(VersionMask));
        end else begin
          change = pair_cas(ET_U64, a, 0, 0, version, version, next, next);
        end
        writer = issue_pair(1, change, offset < 0 ? 4 : 4 + offset);
        reader = issue_pair(0, pair_read(a), offset < 0 ? 4 - offset : 4);
        void'(issue(2, fetch_add_req(half_line(a, offset & 1), 6, 1, ET_U64), $urandom_range(8)));
        void'(issue(3, read_req(half_line(a, (offset + 1) & 1)), $urandom_range(8)));
        wait_pair(writer);
        wait_pair(reader);
        expect_pair(writer, ST_OK, ST_OK, 1, $sformatf("%s pair, offset %0d", round == 1 ? "CAS" : "WRITE", offset));
        expect_pair(reader, ST_OK, ST_OK, 1, $sformatf("READ pair, offset %0d", offset));
        if (round == 1) check(writer.half[0].rsp.match && writer.half[1].rsp.match, "CAS pair did not match");
        // a CAS pair writes element 0 only
        for (int h = 0; h < NUM_SLICES; h++) begin
          for (int e = 0; e < (round == 1 ? 1 : 4); e++)
            check(element64(reader.half[h], e) == element64(reader.half[0], 0),
                  $sformatf("offset %0d: READ pair line %0d element %0d holds %0d, line 0 element 0 %0d", offset, h, e,
                            element64(reader.half[h], e), element64(reader.half[0], 0)));
        end
        check((element64(reader.half[0], 0) == version) || (element64(reader.half[0], 0) == next),
              $sformatf("offset %0d: READ pair saw version %0d, expected %0d or %0d", offset,
                        element64(reader.half[0], 0), version, next));
        seen_new += element64(reader.half[0], 0) == next;
        seen_old += element64(reader.half[0], 0) == version;
        version = next;
        wait_quiet();
        env.mem.read_latency_lines.delete(delayed);
      end
    end
    $display("pair_q6_read_race: the READ pair saw the old version %0d times and the new one %0d times", seen_old,
             seen_new);
    check(seen_old > 0 && seen_new > 0, "the sweep never put the READ pair on both sides of a writing pair");
    check_pair_counts("pair_q6_read_race");
  endtask
endclass

// Q7. A CAS pair on A whose compare fails on A0 while A1 is not cached and
// a single READ miss of A1, slow in memory, holds A1's lock. The A1 half
// is probed only after the decision, fills A1 (TR_PROBE miss 1) and is
// answered like a yes vote whose partner's compare failed. Repeated with
// every way of A1's set Filling for longer than the way wait, so that the
// A1 half gives up (TR_PROBE miss 0, ST_RETRY) and is answered by its own
// retry vote. Both halves have applied 0 and neither line changes.
class pair_q7_late_probe_test extends lam_pair_review_base;
  localparam int unsigned SlowRead = 200;
  localparam int unsigned PinCycles = 600;

  function bit probe_record(lam_pair_probe probe, int unsigned half, output lam_trace_t rec);
    lam_line_history history = monitor.line(line_of(probe.half[half].req.addr));
    foreach (history.records[i]) begin
      if (history.records[i].kind == TR_PROBE && history.records[i].host == HOST_W'(probe.host)
          && history.records[i].tag == probe.half[0].req.tag && history.record_cycles[i] >= probe.half[1].accept_cycle) begin
        rec = history.records[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    for (int pinned = 0; pinned < 2; pinned++) begin
      int unsigned set = next_set();
      line_t a = fresh_block(set);
      line_t a1 = half_line(a, 1);
      logic [63:0] earlier[NUM_SLICES];
      logic [63:0] later[NUM_SLICES];
      lam_probe single;
      lam_pair_probe probe;
      lam_trace_t rec;
      string what = pinned ? "A1's set pinned" : "A1 filled late";

      learn(a, earlier);
      cache('{half_line(a, 0)});
      if (pinned) begin
        for (int i = 0; i < CACHE_WAYS; i++) begin
          line_t filler = fresh_line(1, set);
          env.mem.read_latency_lines[filler] = PinCycles;
          void'(issue(4 + i % 4, fetch_add_req(filler, 0, 1, ET_U64)));
          wait_count(filler, "ar", 1);
        end
      end
      env.mem.read_latency_lines[a1] = SlowRead;
      single = issue(2, read_req(a1));
      wait_count(a1, "ar", count_of(a1, "ar") + 1);
      env.mem.read_latency_lines.delete(a1);
      probe = issue_pair(0, pair_cas(ET_U64, a, CasElement, CasElement, ~earlier[0], earlier[1], 1, 2));
      wait_pair(probe, 4 * WATCHDOG_CYCLES);
      wait_done(single);

      check(probe.half[0].response_cycle < single.response_cycle,
            $sformatf("%s: the A0 half was answered at %0d, after the READ ahead of A1 at %0d", what,
                      probe.half[0].response_cycle, single.response_cycle));
      expect_half(probe.half[0], ST_OK, 0, what);
      expect_half(probe.half[1], pinned ? ST_RETRY : ST_OK, 0, what);
      check(!probe.half[0].rsp.match && !probe.half[1].rsp.match && probe.half[0].rsp.flags == '0
            && probe.half[1].rsp.flags == '0,
            $sformatf("%s: match %b %b flags %b %b", what, probe.half[0].rsp.match, probe.half[1].rsp.match,
                      probe.half[0].rsp.flags, probe.half[1].rsp.flags));
      check(element64(probe.half[0], CasElement) == earlier[0],
            $sformatf("%s: A0 half returned 0x%h, the line holds 0x%h", what, element64(probe.half[0], CasElement),
                      earlier[0]));
      if (!pinned)
        check(element64(probe.half[1], CasElement) == earlier[1],
              $sformatf("%s: A1 half returned 0x%h, the line holds 0x%h", what, element64(probe.half[1], CasElement),
                        earlier[1]));
      if (!probe_record(probe, 1, rec)) begin
        check(1'b0, $sformatf("%s: the A1 half has no TR_PROBE record", what));
      end else begin
        check(rec.miss == !pinned && rec.status == (pinned ? ST_RETRY : ST_OK),
              $sformatf("%s: the A1 half's TR_PROBE has miss %b status %s", what, rec.miss, rec.status.name()));
      end
      wait_quiet();
      learn(a, later);
      check(later == earlier, $sformatf("%s: the block changed", what));
    end
    check_pair_counts("pair_q7_late_probe");
  endtask
endclass

function automatic lam_test create_pair_review_test(string name);
  case (name)
    "pair_way_wait": begin pair_way_wait_test t = new(); return t; end
    "pair_way_wait_two_blocks": begin pair_way_wait_two_blocks_test t = new(); return t; end
    "pair_extent_update": begin pair_extent_update_test t = new(); return t; end
    "pair_request_errors": begin pair_request_errors_test t = new(); return t; end
    "pair_write_slverr": begin pair_write_slverr_test t = new(); return t; end
    "pair_ecc_parked": begin pair_ecc_parked_test t = new(); return t; end
    "pair_set_hold_withdraw": begin pair_set_hold_withdraw_test t = new(); return t; end
    "pair_q1_crossed_ways": begin pair_q1_crossed_ways_test t = new(); return t; end
    "pair_q2_extent_lag": begin pair_q2_extent_lag_test t = new(); return t; end
    "pair_q3_intake_error": begin pair_q3_intake_error_test t = new(); return t; end
    "pair_q4_crossed_holds": begin pair_q4_crossed_holds_test t = new(); return t; end
    "pair_q5_ecc_parked": begin pair_q5_ecc_parked_test t = new(); return t; end
    "pair_q6_read_race": begin pair_q6_read_race_test t = new(); return t; end
    "pair_q7_late_probe": begin pair_q7_late_probe_test t = new(); return t; end
    default: return null;
  endcase
endfunction
