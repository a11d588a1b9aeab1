// TWO-LINE OPERATIONS AMONG SINGLE REQUESTS

// Pairs and single requests of seven hosts on the same lines, while the
// extents of the lines are updated, hosts keep copies and answer BIs late
// (one of them up to 600 cycles late), responses and BIs are stalled for a
// few cycles and memory fails now and then. Twelve blocks share one cache
// set in both slices, so halves miss, wait for ways and are retried, and two
// blocks have sets of their own.
//
// Four of the blocks are watched, and their lines are laid out as follows:
// - Bytes 0 to 7 hold a version that only WRITE pairs write, the same in
//   both lines, which the torn-block checker follows.
// - Bytes 16 to 23 hold a counter of each line that host 7 alone steps with
//   single FETCH_ADDs, line 0 then line 1, each sent once the one before it
//   has been answered. Every access sees both lines at one point of the
//   merged order of Pair order, so a READ pair must see the line 0 count
//   equal to the line 1 count or one above it. A READ pair or READ must also
//   see every step answered before it was accepted, and none accepted after
//   it was answered.
// - The other bytes take random fetching pairs and single atomics.
//
// Checks the scoreboard's pair replay cannot make, and which are therefore
// left to the figures of other tests or to the monitors bound in the RTL:
// - The replay takes a withdrawal, and a probe that gave up its way wait,
//   from the ST_RETRY of the record itself. Set holds and way waits are not
//   visible at the ports, so it cannot tell a retry that the rules allow
//   from one they forbid, and it does not check that a pair of cached lines
//   that meets no other request is never retried.
// - It replays records, not cycles. That a yes half issues its final slot
//   only after the decision is seen only in that no slot of another request
//   on its line lies between its TR_PROBE and TR_OP records.
// - It keeps the order of each line and of pairs on one block in both
//   slices, but builds no merged order across lines, so a READ pair that
//   sees two single requests to its two lines in an order their responses
//   forbid passes it. The counters above check that for the watched blocks.
// - A half with an intake error, and its partner, are replayed alone, so
//   their place among the records of other pairs on their lines, which the
//   specification leaves free, is not checked.
// - Admission in one cycle and the admission bounds are not visible at the
//   ports at all.
class pair_single_mix_test extends lam_pair_random_base;
  localparam int unsigned PerHost = 400;
  localparam int unsigned WatchedBlocks = 4;
  localparam int unsigned SharedOthers = 8;
  localparam int unsigned OwnOthers = 2;
  localparam int unsigned Extents = 3;
  localparam int unsigned Stepper = 7;  // host that steps the counters
  localparam int unsigned CounterElement = 2;  // U64 at bytes 16 to 23
  localparam int unsigned SlowHost = 6;
  localparam int unsigned WaitLimit = 40000;

  typedef struct {
    int unsigned     half;
    longint unsigned accepted;
    longint unsigned answered;
  } lam_step_t;

  line_t watched[$];
  line_t others[$];
  lam_step_t steps[WatchedBlocks][$];  // applied counter steps in order
  bit stopped[WatchedBlocks];  // a counter line became poisoned, or a step was not answered
  lam_pair_probe pairs[$];
  lam_probe singles[$];
  bit traffic_done;
  bit stepper_done;
  bit extents_done;
  bit stalls_done;
  bit marks_done = 1'b1;
  int unsigned extent_writes;
  int unsigned stall_count;
  int unsigned access_retries;
  int unsigned read_pairs_checked;
  int unsigned reads_checked;
  int unsigned version;

  // BLOCKS
  function void choose_mixed_blocks();
    int unsigned set = $urandom_range(sets() - 1);
    for (int i = 0; i < WatchedBlocks; i++) watched.push_back(make_line(0, set, 16'h6000 + 64 * i, i % Extents));
    for (int i = 0; i < SharedOthers; i++)
      others.push_back(make_line(0, set, 16'h6800 + 64 * i, (i + 1) % Extents));
    for (int i = 0; i < OwnOthers; i++) others.push_back(make_line(0, (set + 1 + i) % sets(), 16'h6C00 + i, i));
    foreach (watched[b]) blocks.push_back(watched[b]);
    foreach (others[b]) blocks.push_back(others[b]);
    foreach (blocks[b]) begin
      lines.push_back(half_line(blocks[b], 0));
      lines.push_back(half_line(blocks[b], 1));
    end
  endfunction

  function int watched_index(line_t line);
    line[0] = 1'b0;
    foreach (watched[b]) if (watched[b] == line) return b;
    return -1;
  endfunction

  // An element of a watched line clear of the version and the counter
  function int unsigned free_element(lam_etype_e etype);
    int unsigned size = 1 << etype_log2_bytes(etype);
    int unsigned elements[$];
    for (int e = 0; e < LINE_BYTES / size; e++) begin
      int unsigned first = e * size;
      if (first >= 8 && (first + size <= 16 || first >= 24)) elements.push_back(e);
    end
    return elements[$urandom_range(elements.size() - 1)];
  endfunction

  function lam_op_e fetching_op();
    lam_op_e ops[] = '{OP_FETCH_ADD, OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS};
    return ops[$urandom_range(ops.size() - 1)];
  endfunction

  function lam_etype_e form_etype(lam_op_e op);
    case (op)
      OP_FETCH_ADD: return pick('{ET_S32, ET_U32, ET_S64, ET_U64});
      OP_FETCH_FADD: return pick('{ET_F32, ET_F64});
      OP_SWAP: return pick('{ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64});
      OP_FETCH_MIN, OP_FETCH_MAX: return pick('{ET_S32, ET_S64, ET_U32, ET_U64, ET_F32, ET_F64});
      OP_CAS: return env.sb.cas128 && $urandom_range(4) == 0 ? ET_B128
                                                             : pick('{ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64});
      default: return ET_U64;
    endcase
  endfunction

  function logic [127:0] random_operand();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // REQUESTS TO WATCHED BLOCKS
  // A WRITE pair writes a new version into bytes 0 to 7 of both lines and
  // leaves the counters alone.
  function lam_pair_req_t version_pair(line_t block, int unsigned host);
    logic [63:0] value = {8'(host + 1), 24'(++version), 32'($urandom)};
    logic [DATA_W-1:0] data[NUM_SLICES];
    logic [MASK_W-1:0] mask[NUM_SLICES];
    for (int h = 0; h < NUM_SLICES; h++) begin
      data[h] = random_data();
      data[h][63:0] = value;
      mask[h] = random_mask();
      mask[h][7:0] = 8'hFF;
      mask[h][23:16] = 8'h00;
    end
    return pair_write(block, data[0], data[1], mask[0], mask[1]);
  endfunction

  function lam_pair_req_t watched_pair(line_t block, int unsigned host);
    lam_op_e op;
    lam_etype_e etype;
    bit zero = $urandom_range(1);
    case ($urandom_range(9))
      0, 1, 2: return version_pair(block, host);
      3, 4, 5: return pair_read(block);
      default: ;
    endcase
    op = fetching_op();
    etype = form_etype(op);
    return pair_req(op, etype, block, free_element(etype), free_element(etype), zero ? '0 : random_operand(),
                    zero ? '0 : random_operand(), random_operand(), random_operand());
  endfunction

  function lam_host_req_t watched_single(line_t line);
    lam_op_e op;
    lam_etype_e etype;
    case ($urandom_range(19))
      0, 1, 2, 3, 4, 5: return read_req(line);
      6, 7, 8: return back_invalidation ? bi_req(OP_READ_S, line) : read_req(line);
      9: return back_invalidation ? bi_req(OP_EVICT, line) : read_req(line);
      10: return error_req(line);
      11: return flush_range(line);
      default: ;
    endcase
    op = fetching_op();
    etype = form_etype(op);
    return atomic_req(op, etype, line, free_element(etype), $urandom_range(1) ? '0 : random_operand(),
                      random_operand());
  endfunction

  // REQUESTS TO THE OTHER BLOCKS
  function lam_host_req_t other_single(line_t line);
    case ($urandom_range(9))
      0, 1: return back_invalidation ? bi_req(OP_READ_S, line) : read_req(line);
      2: return back_invalidation ? bi_req(OP_EVICT, line) : write_req(line, random_data(), random_mask());
      3: return flush_range(line);
      default: return random_req(line);
    endcase
  endfunction

  // Now and then a pair that fails its port's checks
  function lam_pair_req_t other_pair(line_t block, output bit new_tag);
    lam_pair_fault_e fault = lam_pair_fault_e'($urandom_range(PAIR_POISON_SECOND));
    new_tag = 1'b0;
    if ($urandom_range(15) != 0) return mixed_pair(block);
    new_tag = fault == PAIR_TAG;
    return pair_fault(mixed_pair(block), fault);
  endfunction

  // Every request goes through issue(), so the agents send no EVICT of
  // their own, which the port monitor could not match.
  function void queue_traffic(int unsigned host);
    for (int i = 0; i < PerHost; i++) begin
      int unsigned b = $urandom_range(blocks.size() - 1);
      line_t block = blocks[b];
      bit is_watched = watched_index(block) >= 0;
      int unsigned gap = $urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(4);
      if ($urandom_range(9) < 4) begin
        bit new_tag = 1'b0;
        lam_pair_req_t pair;
        if (is_watched) pair = watched_pair(block, host);
        else pair = other_pair(block, new_tag);
        pairs.push_back(issue_pair(host, pair, gap, $urandom_range(3) == 0 ? $urandom_range(4) : 0, new_tag));
      end else begin
        line_t line = half_line(block, $urandom_range(1));
        singles.push_back(issue(host, is_watched ? watched_single(line) : other_single(line), gap));
      end
    end
  endfunction

  // COUNTER STEPS
  task automatic step_counter(int unsigned b, int unsigned half);
    forever begin
      lam_probe probe = issue(Stepper, fetch_add_req(half_line(watched[b], half), CounterElement, 1, ET_U64));
      wait_done(probe, WaitLimit);
      if (!probe.responded) begin
        stopped[b] = 1'b1;
        return;
      end
      if (probe.rsp.status == ST_ACCESS_ERR) begin
        access_retries++;
        wait_cycles($urandom_range(80, 20));
        continue;
      end
      if (probe.rsp.status == ST_OK && !probe.rsp.poison) begin
        lam_step_t applied_step;
        applied_step.half = half;
        applied_step.accepted = probe.accept_cycle;
        applied_step.answered = probe.response_cycle;
        steps[b].push_back(applied_step);
        return;
      end
      check(probe.rsp.status inside {ST_OK, ST_MEM_ERR},
            $sformatf("counter step of block 0x%0h line %0d: status %s", watched[b], half, probe.rsp.status.name()));
      stopped[b] = 1'b1;
      return;
    end
  endtask

  // One thread a block, so that host 7 has up to four steps outstanding
  task automatic stepper();
    int unsigned finished = 0;
    for (int b = 0; b < WatchedBlocks; b++) begin
      fork
        automatic int unsigned block = b;
        begin
          while (!traffic_done && !stopped[block]) begin
            step_counter(block, 0);
            if (!stopped[block]) step_counter(block, 1);
          end
          finished++;
        end
      join_none
    end
    while (finished < WatchedBlocks) step();
    stepper_done = 1'b1;
  endtask

  // EXTENT UPDATES
  // One extent at a time loses its atomics, one host or two, and then gets
  // them back. A removed host's copies of the extent are recalled.
  task automatic extent_updates();
    while (!traffic_done) begin
      int unsigned extent = $urandom_range(Extents - 1);
      logic [NUM_HOSTS-1:0] mask = '1;
      bit atomics = 1'b1;
      case ($urandom_range(3))
        0: atomics = 1'b0;
        1: begin
          mask[$urandom_range(NUM_HOSTS - 1)] = 1'b0;
          mask[$urandom_range(NUM_HOSTS - 1)] = 1'b0;
        end
        default: mask[$urandom_range(NUM_HOSTS - 1)] = 1'b0;
      endcase
      wait_cycles($urandom_range(150, 20));
      env.set_extent(extent, mask, atomics);
      wait_cycles($urandom_range(120, 10));
      env.set_extent(extent, '1, 1'b1);
      extent_writes += 2;
    end
    extents_done = 1'b1;
  endtask

  // SHORT STALLS
  task automatic stalls();
    while (!traffic_done) begin
      int unsigned host = $urandom_range(NUM_HOSTS - 1);
      wait_cycles($urandom_range(80, 8));
      if ($urandom_range(3) == 0 && back_invalidation) begin
        env.hosts[host].bi_stopped = 1'b1;
        wait_cycles($urandom_range(30, 2));
        env.hosts[host].bi_stopped = 1'b0;
      end else begin
        env.hosts[host].rsp_stopped = 1'b1;
        wait_cycles($urandom_range(24, 1));
        env.hosts[host].rsp_stopped = 1'b0;
      end
      stall_count++;
    end
    stalls_done = 1'b1;
  endtask

  function bit traffic_answered();
    foreach (pairs[i]) if (!pairs[i].done()) return 1'b0;
    foreach (singles[i]) if (!singles[i].responded) return 1'b0;
    return 1'b1;
  endfunction

  // CHECKS OF THE COUNTERS
  // Steps of block b answered before the cycle, or accepted by it
  function int unsigned steps_before(int unsigned b, longint unsigned cycle, bit answered, int half = -1);
    int unsigned count = 0;
    foreach (steps[b][i]) begin
      if (half >= 0 && steps[b][i].half != half) continue;
      if (answered ? steps[b][i].answered < cycle : steps[b][i].accepted <= cycle) count++;
    end
    return count;
  endfunction

  function bit clean(lam_probe probe);
    return probe.responded && probe.rsp.status == ST_OK && !probe.rsp.poison;
  endfunction

  function void check_read_pair(lam_pair_probe probe);
    int b = watched_index(line_of(probe.half[0].req.addr));
    longint unsigned count[NUM_SLICES];
    longint unsigned accepted = probe.half[0].accept_cycle;
    longint unsigned answered = probe.half[0].response_cycle > probe.half[1].response_cycle ?
                                probe.half[0].response_cycle : probe.half[1].response_cycle;
    if (b < 0 || probe.half[0].req.op != OP_READ || !probe.half[0].req.pair || !probe.half[1].req.pair) return;
    if (!clean(probe.half[0]) || !clean(probe.half[1])) return;
    if (!probe.half[0].rsp.applied) return;
    for (int h = 0; h < NUM_SLICES; h++) count[h] = element64(probe.half[h], CounterElement);
    read_pairs_checked++;
    check(count[0] == count[1] || count[0] == count[1] + 1,
          $sformatf("%s: counters %0d in line 0 and %0d in line 1, which no point of the merged order shows",
                    pair_name(probe), count[0], count[1]));
    check(count[0] + count[1] >= steps_before(b, accepted, 1'b1),
          $sformatf("%s accepted at %0d: counters %0d and %0d miss some of the %0d steps answered before",
                    pair_name(probe), accepted, count[0], count[1], steps_before(b, accepted, 1'b1)));
    check(count[0] + count[1] <= steps_before(b, answered, 1'b0),
          $sformatf("%s answered at %0d: counters %0d and %0d count more than the %0d steps accepted before",
                    pair_name(probe), answered, count[0], count[1], steps_before(b, answered, 1'b0)));
  endfunction

  function void check_read(lam_probe probe);
    int b = watched_index(line_of(probe.req.addr));
    int unsigned half = probe.req.addr[SLICE_BIT];
    longint unsigned count;
    if (b < 0 || probe.req.op != OP_READ || probe.req.pair || !clean(probe)) return;
    count = element64(probe, CounterElement);
    reads_checked++;
    check(count >= steps_before(b, probe.accept_cycle, 1'b1, half)
          && count <= steps_before(b, probe.response_cycle, 1'b0, half),
          $sformatf("host %0d READ of line 0x%0h from %0d to %0d: counter %0d, steps %0d answered and %0d accepted",
                    probe.host, line_of(probe.req.addr), probe.accept_cycle, probe.response_cycle, count,
                    steps_before(b, probe.accept_cycle, 1'b1, half),
                    steps_before(b, probe.response_cycle, 1'b0, half)));
  endfunction

  // One host answers late but inside the reset BI_TIMEOUT, so that the
  // halves behind its BIs wait long with their partners parked.
  virtual task automatic slow_host();
    env.hosts[SlowHost].ack_delay_min = 100;
    env.hosts[SlowHost].ack_delay_max = 600;
  endtask

  virtual task run();
    bit go;
    int unsigned applied_pairs = 0;
    int unsigned retried_pairs = 0;
    longint unsigned first_cycle;
    begin_pair_run(go);
    if (!go) return;
    open_extents(0, Extents);
    choose_mixed_blocks();

    // watched blocks start with version and counters zero
    foreach (watched[b]) begin
      env.sb.torn.watch(watched[b]);
      apply_pair(b % Stepper, pair_write(watched[b], '0, '0));
    end
    wait_quiet();

    if (back_invalidation) begin
      hosts_share();
      foreach (env.hosts[h]) env.hosts[h].evict_permille = 0;
      slow_host();
    end
    weight_other = 30;
    weight_error = 2;
    backpressure(920, 880);
    env.mem.read_err_permille = 3;
    env.mem.write_err_permille = 3;
    env.mem.decerr_permille = 300;

    first_cycle = now();
    for (int h = 0; h < NUM_HOSTS; h++) if (h != Stepper) queue_traffic(h);
    fork
      stepper();
      extent_updates();
      stalls();
    join_none
    begin
      int unsigned waited = 0;
      while (!traffic_answered() && waited++ < 10 * WaitLimit) step();
      check(traffic_answered(), "requests of the random traffic still unanswered");
    end
    traffic_done = 1'b1;
    while (!(stepper_done && extents_done && stalls_done && marks_done)) step();
    wait_quiet();

    foreach (pairs[i]) begin
      check_read_pair(pairs[i]);
      if (applied(pairs[i])) applied_pairs++;
      if (pairs[i].done() && pairs[i].half[0].rsp.status == ST_RETRY) retried_pairs++;
    end
    foreach (singles[i]) check_read(singles[i]);
    foreach (watched[b])
      $display("pair_single_mix: block 0x%0h, %0d counter steps%s", watched[b], steps[b].size(),
               stopped[b] ? ", then stopped" : "");
    $display("pair_single_mix: %0d pairs (%0d applied, %0d retried) and %0d single requests in %0d cycles",
             pairs.size(), applied_pairs, retried_pairs, singles.size(), now() - first_cycle);
    $display("pair_single_mix: %0d extent writes, %0d stalls, %0d steps refused access", extent_writes, stall_count,
             access_retries);
    $display("pair_single_mix: counters checked in %0d READ pairs and %0d READs", read_pairs_checked, reads_checked);
    $display("pair_single_mix: the torn-block checker saw %0d WRITE pairs, %0d READ pairs and %0d READs",
             env.sb.torn.writes_seen, env.sb.torn.read_pairs_checked, env.sb.torn.reads_checked);
    check(read_pairs_checked > 0, "no READ pair of a watched block was answered clean");
    check(env.sb.torn.read_pairs_checked > 0, "the torn-block checker checked no READ pair");
    check_pair_counts("pair_single_mix");
  endtask
endclass

// The same with one host that never answers its BIs and a BI_TIMEOUT of 200
// cycles, so that its BIs time out under halves and the host is marked
// while pairs wait for it in both slices. Once BI_UNRESP shows the mark, the
// host is reset and the mark cleared, so that it can be marked again.
class pair_single_mix_timeouts_test extends pair_single_mix_test;
  int unsigned marks_cleared;

  virtual task automatic slow_host();
    write_reg(REG_BI_TIMEOUT, APB_DATA_W'(200));
    env.hosts[SlowHost].ack_never = 1'b1;
    marks_done = 1'b0;
    fork
      clear_marks();
    join_none
  endtask

  task automatic clear_marks();
    while (!traffic_done) begin
      logic [APB_DATA_W-1:0] unresp;
      wait_cycles($urandom_range(200, 50));
      read_reg(REG_BI_UNRESP, unresp);
      if (!unresp[SlowHost]) continue;
      env.hosts[SlowHost].host_reset();
      write_reg(REG_BI_UNRESP, APB_DATA_W'(1) << SlowHost);
      env.copies.forget(SlowHost);
      marks_cleared++;
    end
    $display("pair_single_mix_timeouts: host %0d reset and its mark cleared %0d times", SlowHost, marks_cleared);
    marks_done = 1'b1;
  endtask
endclass

// A host marked by a timeout in slice 1 while slice 0 asks for a BI to the
// same host, swept over the cycles around the mark. The BI of slice 0 ends
// with the mark and is never presented. Reduced from
// pair_single_mix_timeouts at seed 19.
class bi_mark_meets_bi_test extends lam_bi_test;
  localparam int unsigned Timeout = 100;
  localparam int unsigned MarkedHost = 6;
  localparam int Sweep = 10;

  virtual function bit needs_back_invalidation();
    return 1'b1;
  endfunction

  virtual task run_without_option();
    check_bi_ops_refused();
  endtask

  virtual task run();
    begin_bi_test();
    set_bi_timeout(Timeout);
    env.hosts[MarkedHost].ack_never = 1'b1;
    for (int offset = -Sweep; offset <= Sweep; offset++) begin
      line_t timed_out = filter_line(1, 100 + offset + Sweep);
      line_t dropped = filter_line(0, 200 + offset + Sweep);
      lam_probe changes[2];
      share(MarkedHost, timed_out, 1, "copy that times out");
      share(MarkedHost, dropped, 1, "copy whose BI meets the mark");
      wait_quiet();

      // the mark comes about Timeout + 10 cycles after the first change's
      // acceptance, and the second change's BI is asked for 5 cycles after
      // its own
      changes[0] = issue(2, write_req(timed_out, random_data()));
      while (!changes[0].accepted) step();
      changes[1] = issue_at(3, write_req(dropped, random_data()), changes[0].accept_cycle + Timeout + 5 + offset);
      foreach (changes[i]) wait_done(changes[i], 4000);
      foreach (changes[i]) expect_rsp(changes[i], ST_OK, 0, $sformatf("offset %0d", offset));
      $display("bi_mark_meets_bi: offset %0d, changes accepted at %0d and %0d, BIs to host %0d %0d and %0d",
               offset, changes[0].accept_cycle + cycle_offset, changes[1].accept_cycle + cycle_offset, MarkedHost,
               bi_count(MarkedHost, timed_out), bi_count(MarkedHost, dropped));
      wait_quiet();
      expect_unresp(NUM_HOSTS'(1) << MarkedHost, $sformatf("offset %0d", offset));
      env.hosts[MarkedHost].host_reset();
      clear_unresp(NUM_HOSTS'(1) << MarkedHost);
      wait_cycles(20);
    end
  endtask
endclass

function automatic lam_test create_pair_mix_test(string name);
  case (name)
    "pair_single_mix": begin pair_single_mix_test t = new(); return t; end
    "pair_single_mix_timeouts": begin pair_single_mix_timeouts_test t = new(); return t; end
    "bi_mark_meets_bi": begin bi_mark_meets_bi_test t = new(); return t; end
    default: return null;
  endcase
endfunction
