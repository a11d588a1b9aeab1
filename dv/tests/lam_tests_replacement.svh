// PSEUDO-LRU REPLACEMENT

typedef struct {
  int          way;
  bit          walked;       // every candidate held a line, so the tree chose
  bit [2:0]    fallback;     // node 0, pair node or way node pointed to a side without a candidate
  bit [2:0]    node_value;   // node 0, pair node and way node on the path
  int unsigned pair_node;
  int unsigned way_node;
  bit          lower_split;  // lower half taken with candidates in one of its pairs only
} lam_plru_pick_t;

// One cache set as the specification describes it: the line in each way,
// the seven tree bits and the ways that cannot be chosen.
class lam_plru_set;
  int unsigned slice;
  int unsigned set;
  line_t       lines[CACHE_WAYS];
  bit          valid[CACHE_WAYS];
  bit          filling[CACHE_WAYS];  // victim of a miss whose read is held in memory
  int          locked_way = -1;      // line whose lock passes along a queue of owners
  bit [6:0]    tree;
  line_t       known[$];
  int unsigned next_index = 16'h2000;

  function new(int unsigned slice, int unsigned set);
    this.slice = slice;
    this.set = set;
  endfunction

  function int way_of(line_t line);
    foreach (lines[w]) begin
      if (valid[w] && lines[w] == line) return w;
    end
    return -1;
  endfunction

  function bit candidate(int unsigned way);
    return !filling[way] && way != locked_way;
  endfunction

  function void point_away(int unsigned way);
    bit [2:0] w = 3'(way);
    tree[0] = !w[2];
    tree[1+w[2]] = !w[1];
    tree[3+2*w[2]+w[1]] = !w[0];
  endfunction

  // Owners handed the lock of the locked line do not touch it. Returns
  // whether the touch changed the tree.
  function bit touch(int unsigned way);
    bit [6:0] old_tree = tree;
    point_away(way);
    return tree != old_tree;
  endfunction

  function bit [CACHE_WAYS-1:0] open_ways();
    foreach (lines[w]) open_ways[w] = candidate(w);
  endfunction

  function lam_plru_pick_t pick(bit all_open = 1'b0);
    lam_plru_pick_t result;
    bit [CACHE_WAYS-1:0] open = all_open ? '1 : open_ways();
    bit [3:0] pair;
    bit [1:0] half;
    int unsigned side;
    int unsigned pair_index;
    int unsigned way;

    result = '{way: -1, default: '0};
    if (open == '0) return result;

    // invalid first
    foreach (lines[w]) begin
      if (open[w] && !valid[w]) begin
        result.way = w;
        return result;
      end
    end

    // tree walk, skipping sides without a candidate
    for (int i = 0; i < 4; i++) pair[i] = open[2*i] || open[2*i+1];
    half[0] = pair[0] || pair[1];
    half[1] = pair[2] || pair[3];
    result.walked = 1'b1;
    result.node_value[0] = tree[0];
    side = tree[0];
    if (!half[side]) begin
      side = 1 - side;
      result.fallback[0] = 1'b1;
    end
    result.lower_split = side == 0 && pair[0] != pair[1];

    result.pair_node = 1 + side;
    result.node_value[1] = tree[result.pair_node];
    pair_index = 2 * side + tree[result.pair_node];
    if (!pair[pair_index]) begin
      pair_index ^= 1;
      result.fallback[1] = 1'b1;
    end

    result.way_node = 3 + pair_index;
    result.node_value[2] = tree[result.way_node];
    way = 2 * pair_index + tree[result.way_node];
    if (!open[way]) begin
      way ^= 1;
      result.fallback[2] = 1'b1;
    end
    result.way = way;
    return result;
  endfunction
endclass

class lam_plru_fill;
  lam_probe    probe;
  lam_plru_set set;
  int unsigned way;
  line_t       line;
endclass

// Victims predicted from the tree of each tested set and compared with the
// eviction writebacks on the trace. Requests go one at a time, so touches
// happen in request order. Every line is made dirty by its allocating
// FETCH_ADD, so every eviction has a record. Later phases hold some ways out
// of the choice: a victim whose fill read is held in memory stays Filling,
// and a line with a long queue of FETCH_FADD owners stays locked.
class plru_victims_test extends lam_model_test;
  localparam int unsigned SetsPerSlice = 4;
  localparam int unsigned RandomSteps = 1400;
  localparam int unsigned SlowPhases = 24;
  localparam int unsigned LockedPhases = 8;
  localparam int unsigned PhaseSteps = 8;
  localparam int unsigned LockedSteps = 5;
  localparam int unsigned SlowCycles = 1200;  // read latency that keeps a way Filling through a phase
  localparam int unsigned QueueHosts = 6;
  localparam int unsigned QueueDepth = 32;  // FETCH_FADD per host, four cycles each on the line
  localparam int unsigned MinEvictions = 400;
  localparam int unsigned EvictionCounter = 6;
  localparam int unsigned WritebackCounter = 7;

  lam_plru_set  sets[$];
  lam_trace_t   writebacks[NUM_SLICES][$];
  lam_plru_fill pending[$];
  longint unsigned last_choice;  // latest cycle by which a victim choice had been made
  bit diverged;

  // PREDICTIONS AND COVERAGE
  longint unsigned evictions[NUM_SLICES];
  logic [APB_DATA_W-1:0] eviction_base[NUM_SLICES];
  logic [APB_DATA_W-1:0] writeback_base[NUM_SLICES];
  int unsigned victims[CACHE_WAYS];
  int unsigned invalid_victims;
  int unsigned node_seen[7][2];
  int unsigned skipped[7][2];  // node pointed to a side without a candidate, by node value
  int unsigned lower_splits;
  int unsigned held_changed;  // choices that held ways moved away from the tree's own pick
  int unsigned locked_choices;
  int unsigned hits;
  int unsigned repointing_hits;
  int unsigned plain_misses;

  // TRACE
  task automatic collect();
    forever begin
      @(posedge env.ctl.clk);
      if (env.in_reset) continue;
      foreach (env.ctl.trace_valid[s]) begin
        if (env.ctl.trace_valid[s] && env.ctl.trace[s].kind == TR_WRITEBACK) writebacks[s].push_back(env.ctl.trace[s]);
      end
    end
  endtask

  function void mismatch(string message);
    check(1'b0, message);
    diverged = 1'b1;
  endfunction

  function string model_way(int unsigned slice, line_t line);
    foreach (sets[i]) begin
      if (sets[i].slice == slice && sets[i].way_of(line) >= 0)
        return $sformatf(" (way %0d of set %0d in the model)", sets[i].way_of(line), sets[i].set);
    end
    return " (not cached in the model)";
  endfunction

  // The eviction record comes before the fill's own record, so it is on the
  // trace by the response. After a held read it may follow the AR by a few
  // cycles.
  task automatic expect_writeback(lam_plru_set s, int way, bit expected, line_t line);
    int unsigned waited = 0;
    while (expected && writebacks[s.slice].size() == 0 && waited++ < 200) step();
    if (expected) begin
      if (writebacks[s.slice].size() == 0) begin
        mismatch($sformatf("slice %0d set %0d: victim line 0x%0h (way %0d) expected, no writeback seen", s.slice,
                           s.set, line, way));
      end else begin
        lam_trace_t rec = writebacks[s.slice].pop_front();
        // op 0 marks an eviction
        if (rec.line != line || rec.op != OP_READ)
          mismatch($sformatf("slice %0d set %0d: victim line 0x%0h (way %0d) expected, writeback op %0d of line 0x%0h%s seen",
                             s.slice, s.set, line, way, rec.op, rec.line, model_way(s.slice, rec.line)));
      end
    end
    while (writebacks[s.slice].size() > 0) begin
      lam_trace_t rec = writebacks[s.slice].pop_front();
      mismatch($sformatf("slice %0d set %0d: no further victim expected, writeback of line 0x%0h%s seen", s.slice,
                         s.set, rec.line, model_way(s.slice, rec.line)));
    end
  endtask

  function void note_choice(lam_plru_pick_t choice);
    if (!choice.walked) begin
      invalid_victims++;
      return;
    end
    victims[choice.way]++;
    node_seen[0][choice.node_value[0]]++;
    node_seen[choice.pair_node][choice.node_value[1]]++;
    node_seen[choice.way_node][choice.node_value[2]]++;
    if (choice.fallback[0]) skipped[0][choice.node_value[0]]++;
    if (choice.fallback[1]) skipped[choice.pair_node][choice.node_value[1]]++;
    if (choice.fallback[2]) skipped[choice.way_node][choice.node_value[2]]++;
    lower_splits += choice.lower_split;
  endfunction

  // REQUESTS
  function line_t fresh(lam_plru_set s);
    return make_line(s.slice, s.set, s.next_index++);
  endfunction

  function lam_host_req_t hit_req(line_t line);
    case ($urandom_range(3))
      0: return read_req(line);
      1: return write_req(line, random_data(), random_mask() | MASK_W'(1));
      default: return fetch_add_req(line, $urandom_range(7), {$urandom, $urandom} | 64'd1,
                                    $urandom_range(1) ? ET_S64 : ET_U64);
    endcase
  endfunction

  function lam_host_req_t allocating_req(line_t line);
    return fetch_add_req(line, $urandom_range(7), {$urandom, $urandom} | 64'd1, $urandom_range(1) ? ET_S64 : ET_U64);
  endfunction

  // One request, sent alone. The model is updated first, and the request
  // waits for its response, or with a held read only for its AR.
  task automatic access(lam_plru_set s, line_t line, lam_host_req_t req, bit held = 1'b0);
    int way = s.way_of(line);
    int victim = -1;
    bit evicts = 1'b0;
    line_t victim_line = '0;
    int unsigned reads_before = count_of(line, "ar");
    lam_probe probe;

    if (diverged) return;
    if (way >= 0) begin
      hits++;
      repointing_hits += s.touch(way);
    end else if (req.op == OP_FETCH_ADD) begin
      lam_plru_pick_t choice = s.pick();
      if (choice.way < 0) begin
        mismatch($sformatf("slice %0d set %0d: the stimulus left no way to choose", s.slice, s.set));
        return;
      end
      note_choice(choice);
      if (choice.walked && s.pick(1'b1).way != choice.way) held_changed++;
      if (s.locked_way >= 0) locked_choices++;
      if (env.sb.verbose)
        $display("[%0d] plru slice %0d set %0d: line 0x%0h misses, tree %b (node 6 to 0), held ways %b, victim way %0d",
                 now(), s.slice, s.set, line, s.tree, ~s.open_ways(), choice.way);
      victim = choice.way;
      if (s.valid[victim]) begin
        evicts = 1'b1;
        victim_line = s.lines[victim];
        evictions[s.slice]++;
      end
      void'(s.touch(victim));
      s.lines[victim] = line;
      s.valid[victim] = 1'b1;
      s.filling[victim] = held;
    end else begin
      plain_misses++;
    end
    if (!(line inside {s.known})) s.known.push_back(line);

    if (held) env.mem.read_latency_lines[line] = SlowCycles;
    probe = issue(6 + $urandom_range(1), req);
    if (held) begin
      lam_plru_fill fill = new();
      wait_count(line, "ar", reads_before + 1);
      env.mem.read_latency_lines.delete(line);
      fill.probe = probe;
      fill.set = s;
      fill.way = victim;
      fill.line = line;
      pending.push_back(fill);
    end else begin
      wait_done(probe);
      if (!probe.traced)
        mismatch($sformatf("slice %0d set %0d: %s of line 0x%0h has no trace record", s.slice, s.set,
                           req.op.name(), line));
      else if (probe.rec.miss != (way < 0))
        mismatch($sformatf("slice %0d set %0d: %s of line 0x%0h expected to %s, seen as a %s%s", s.slice, s.set,
                           req.op.name(), line, way < 0 ? "miss" : "hit", probe.rec.miss ? "miss" : "hit",
                           way < 0 ? "" : $sformatf(" (way %0d in the model)", way)));
    end
    if (victim >= 0) last_choice = now();
    expect_writeback(s, victim, evicts, victim_line);
  endtask

  function int unsigned held_ways(lam_plru_set s);
    int unsigned count = 0;
    foreach (s.lines[w]) count += !s.candidate(w);
    return count;
  endfunction

  // A hit on a way that may be chosen, an allocating miss, a miss whose read
  // is held (with held_permille), or now and then a READ or WRITE miss,
  // which allocates nothing.
  task automatic random_step(lam_plru_set s, int unsigned held_permille);
    line_t open_lines[$];
    line_t absent[$];
    line_t line;
    int unsigned draw = $urandom_range(999);

    foreach (s.lines[w]) begin
      if (s.valid[w] && s.candidate(w)) open_lines.push_back(s.lines[w]);
    end
    foreach (s.known[i]) begin
      if (s.way_of(s.known[i]) < 0) absent.push_back(s.known[i]);
    end

    if (draw < held_permille) begin
      if (held_ways(s) < CACHE_WAYS - 2) begin
        line = fresh(s);
        access(s, line, allocating_req(line), 1'b1);
        return;
      end
      draw = $urandom_range(999, held_permille);
    end
    if (draw < 550 + held_permille / 2 && open_lines.size() > 0) begin
      line = open_lines[$urandom_range(open_lines.size() - 1)];
      access(s, line, hit_req(line));
      return;
    end
    line = (absent.size() > 0 && $urandom_range(3) != 0) ? absent[$urandom_range(absent.size() - 1)] : fresh(s);
    if ($urandom_range(9) == 0)
      access(s, line, $urandom_range(1) ? read_req(line) : write_req(line, random_data(), random_mask() | MASK_W'(1)));
    else access(s, line, allocating_req(line));
  endtask

  task automatic hit_way(lam_plru_set s, int unsigned way);
    access(s, s.lines[way], hit_req(s.lines[way]));
  endtask

  task automatic held_miss(lam_plru_set s);
    line_t line = fresh(s);
    access(s, line, allocating_req(line), 1'b1);
  endtask

  task automatic fresh_miss(lam_plru_set s);
    line_t line = fresh(s);
    access(s, line, allocating_req(line));
  endtask

  // Every held read must still be out at the last victim choice that took
  // its way as Filling, else the phase was too long for the latency.
  task automatic settle();
    longint unsigned choice_cycle = last_choice;
    foreach (pending[i]) begin
      lam_plru_fill fill = pending[i];
      longint unsigned returned;
      wait_done(fill.probe, SlowCycles + 3000);
      if (fill.probe.traced && !fill.probe.rec.miss)
        mismatch($sformatf("slice %0d set %0d: FETCH_ADD of line 0x%0h expected to miss, seen as a hit",
                           fill.set.slice, fill.set.set, fill.line));
      returned = event_cycle(fill.line, "r", count_of(fill.line, "r") - 1);
      check(returned > choice_cycle,
            $sformatf("slice %0d set %0d: held read of line 0x%0h returned at %0d, before the victim choice of %0d",
                      fill.set.slice, fill.set.set, fill.line, returned, choice_cycle));
      fill.set.filling[fill.way] = 1'b0;
    end
    pending.delete();
  endtask

  // PHASES
  // A hit in the sibling subtree at each level, lowest level first, points
  // the tree at the way. A subtree with no way to hit is skipped by the
  // walk anyway.
  task automatic steer(lam_plru_set s, int unsigned way);
    for (int span = 1; span < CACHE_WAYS; span *= 2) begin
      int unsigned first = (way ^ span) & ~(span - 1);
      for (int w = first; w < first + span; w++) begin
        if (s.valid[w] && s.candidate(w)) begin
          hit_way(s, w);
          break;
        end
      end
    end
  endtask

  // The ways first to first + span - 1 are made Filling one by one, then
  // the tree is pointed at them, and a miss must skip to the sibling side.
  task automatic hold_and_point(lam_plru_set s, int unsigned first, int unsigned span);
    for (int w = first; w < first + span; w++) begin
      line_t line = fresh(s);
      steer(s, w);
      access(s, line, allocating_req(line), 1'b1);
      check(diverged || s.way_of(line) == w,
            $sformatf("slice %0d set %0d: steering did not make way %0d the victim", s.slice, s.set, w));
    end
    steer(s, first);
    fresh_miss(s);
  endtask

  // Every way, pair and half in turn, in both slices. Pairs 0 and 1 give
  // the lower half with candidates in one pair only.
  task automatic sweep();
    for (int span = 1; span < CACHE_WAYS; span *= 2) begin
      for (int first = 0; first < CACHE_WAYS; first += span) begin
        for (int s = 0; s < NUM_SLICES; s++) hold_and_point(sets[s * SetsPerSlice + (first / span) % SetsPerSlice], first, span);
        settle();
      end
    end
  endtask

  // QUEUE OF OWNERS
  task automatic start_queue(lam_plru_set s, int unsigned depth, output line_t line);
    int ways[$];
    int unsigned records;
    int unsigned waited = 0;
    foreach (s.lines[w]) begin
      if (s.valid[w] && s.candidate(w)) ways.push_back(w);
    end
    s.locked_way = ways[$urandom_range(ways.size() - 1)];
    line = s.lines[s.locked_way];
    records = count_of(line, "records");
    for (int h = 0; h < QueueHosts; h++) begin
      for (int i = 0; i < depth; i++) send(h, fetch_fadd_req(line, ET_F64, F64_ONE_HALF, $urandom_range(7)));
    end
    while (count_of(line, "records") < records + 4 && waited++ < 2000) step();
    check(count_of(line, "records") >= records + 4,
          $sformatf("slice %0d set %0d: the queue on line 0x%0h did not start", s.slice, s.set, line));
    void'(s.touch(s.locked_way));
  endtask

  task automatic end_queue(lam_plru_set s, line_t line);
    settle();
    wait_quiet();
    check(monitor.line(line).record_cycles[$] > last_choice,
          $sformatf("slice %0d set %0d: the queue on line 0x%0h ended at %0d, before the victim choice of %0d",
                    s.slice, s.set, line, monitor.line(line).record_cycles[$], last_choice));
  endtask

  // One miss while a line of the set is locked, after some ways were made
  // Filling.
  task automatic locked_miss(lam_plru_set s);
    line_t line;
    int unsigned way;
    for (int i = $urandom_range(3); i > 0; i--) random_step(s, 600);
    start_queue(s, QueueDepth / 2, line);
    way = s.locked_way;
    if ($urandom_range(1)) held_miss(s);
    else fresh_miss(s);
    end_queue(s, line);
    s.locked_way = -1;
    hit_way(s, way);
  endtask

  task automatic check_counters();
    for (int s = 0; s < NUM_SLICES; s++) begin
      logic [APB_DATA_W-1:0] eviction_count;
      logic [APB_DATA_W-1:0] writeback_count;
      read_counter(s, EvictionCounter, eviction_count);
      read_counter(s, WritebackCounter, writeback_count);
      check(eviction_count - eviction_base[s] == APB_DATA_W'(evictions[s]),
            $sformatf("slice %0d: eviction counter moved by %0d, %0d victims holding lines predicted", s,
                      eviction_count - eviction_base[s], evictions[s]));
      check(writeback_count - writeback_base[s] == APB_DATA_W'(evictions[s]),
            $sformatf("slice %0d: writeback counter moved by %0d, %0d dirty victims predicted", s,
                      writeback_count - writeback_base[s], evictions[s]));
    end
  endtask

  // SEQUENCE
  task automatic prepare();
    begin_test();
    env.mem.latency_min = 8;
    env.mem.latency_max = 20;
    fork
      collect();
    join_none
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_counter(s, EvictionCounter, eviction_base[s]);
      read_counter(s, WritebackCounter, writeback_base[s]);
      for (int k = 0; k < SetsPerSlice; k++) begin
        lam_plru_set set = new(s, (k * (super.sets() / SetsPerSlice) + s + 1) % super.sets());
        sets.push_back(set);
      end
    end

    // every way filled, lowest invalid way first
    foreach (sets[i]) begin
      for (int w = 0; w < CACHE_WAYS; w++) fresh_miss(sets[i]);
    end
  endtask

  task automatic conclude();
    wait_quiet();
    for (int s = 0; s < NUM_SLICES; s++) begin
      foreach (writebacks[s][i])
        mismatch($sformatf("slice %0d: writeback of line 0x%0h left over at the end", s, writebacks[s][i].line));
    end
    if (!diverged) check_counters();
  endtask

  virtual task run();
    prepare();
    sweep();

    for (int i = 0; i < RandomSteps && !diverged; i++) random_step(sets[$urandom_range(sets.size() - 1)], 0);

    for (int i = 0; i < SlowPhases && !diverged; i++) begin
      lam_plru_set s = sets[$urandom_range(sets.size() - 1)];
      for (int k = 0; k < PhaseSteps; k++) random_step(s, 350);
      settle();
    end

    for (int i = 0; i < LockedPhases && !diverged; i++) locked_miss(sets[$urandom_range(sets.size() - 1)]);
    conclude();
  endtask

  function void summary();
    int unsigned total = evictions[0] + evictions[1];
    string text = "";
    foreach (victims[w]) text = {text, $sformatf(" %0d", victims[w])};
    $display("plru: %0d evictions (%0d and %0d), %0d allocations into invalid ways, %0d hits (%0d moved the tree), %0d READ or WRITE misses",
             total, evictions[0], evictions[1], invalid_victims, hits, repointing_hits, plain_misses);
    $display("plru: tree victims per way%s", text);
    text = "";
    foreach (node_seen[n]) text = {text, $sformatf(" %0d:%0d/%0d", n, node_seen[n][0], node_seen[n][1])};
    $display("plru: node values on the path (node:zeros/ones)%s", text);
    text = "";
    foreach (skipped[n]) text = {text, $sformatf(" %0d:%0d/%0d", n, skipped[n][0], skipped[n][1])};
    $display("plru: sides skipped (node:at zero/at one)%s, split lower half taken %0d", text, lower_splits);
    $display("plru: %0d choices moved by held ways, %0d made with a locked line in the set", held_changed,
             locked_choices);
  endfunction

  // The stimulus must have reached what it was built for.
  virtual function void report();
    super.report();
    summary();
    if (diverged) return;
    check(evictions[0] + evictions[1] >= MinEvictions,
          $sformatf("%0d evictions, at least %0d needed", evictions[0] + evictions[1], MinEvictions));
    foreach (victims[w]) check(victims[w] > 0, $sformatf("way %0d never chosen by the tree", w));
    foreach (node_seen[n]) begin
      check(node_seen[n][0] > 0 && node_seen[n][1] > 0, $sformatf("node %0d not seen with both values", n));
    end
    foreach (skipped[n, v]) check(skipped[n][v] > 0, $sformatf("node %0d never skipped the side of value %0d", n, v));
    check(lower_splits > 0, "split lower half never taken");
    check(locked_choices > 0, "no victim chosen with a locked line in the set");
    check(repointing_hits > 0, "no hit moved the tree");
  endfunction
endclass

// Owners that are handed the lock of a cached line do not touch its way, so
// the tree follows the other lines of the set while a queue runs on one.
class plru_locked_handoff_test extends plru_victims_test;
  localparam int unsigned Phases = 8;

  virtual task run();
    prepare();
    for (int i = 0; i < Phases && !diverged; i++) begin
      lam_plru_set s = sets[(i % NUM_SLICES) * SetsPerSlice + i / NUM_SLICES];
      line_t line;
      int unsigned way;
      start_queue(s, QueueDepth, line);
      way = s.locked_way;
      for (int k = 0; k < LockedSteps; k++) random_step(s, 300);
      end_queue(s, line);
      s.locked_way = -1;
      hit_way(s, way);
    end
    conclude();
  endtask

  virtual function void report();
    summary();
  endfunction
endclass

// HOT FP LINE

// Eight hosts on one cached line per slice, first posted F32 adds and then
// FETCH_FADD.F64. FP adds to one line follow each other four cycles apart,
// so about 0.25 operations per cycle per slice are expected. The figures
// have no requirement and are printed for information.
class hot_fp_line_test extends lam_target_test;
  localparam int unsigned PerHost = 400;

  function lam_host_req_t fp_req(lam_op_e op, line_t line);
    logic [DATA_W-1:0] data;
    if (op == OP_FADD_P) begin
      for (int e = 0; e < LINE_BYTES / 4; e++) data[32*e+:32] = {1'($urandom), 8'($urandom_range(130, 124)), 23'($urandom)};
      return request(OP_FADD_P, ET_F32, addr_of(line), '1, data);
    end
    return atomic_req(OP_FETCH_FADD, ET_F64, line, $urandom_range(7),
                      128'({1'($urandom), 11'($urandom_range(1026, 1020)), 20'($urandom), 32'($urandom)}));
  endfunction

  task automatic measure(lam_op_e op, string name, int unsigned set);
    line_t lines[NUM_SLICES];
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;

    foreach (lines[s]) begin
      lines[s] = make_line(s, set, 5300);
      send(0, fetch_add_req(lines[s]));
    end
    wait_quiet();
    foreach (env.hosts[h]) begin
      for (int i = 0; i < PerHost; i++) send(h, fp_req(op, lines[i % NUM_SLICES]));
    end

    wait_cycles(300);
    foreach (first[s]) first[s] = env.sb.op_records[s];
    first_cycle = env.cycle;
    wait_cycles(1000);
    foreach (lines[s]) begin
      real rate = real'(env.sb.op_records[s] - first[s]) / real'(env.cycle - first_cycle);
      $display("TARGET hot_fp_line_%s_slice%0d: %0.3f operations per cycle, no requirement", name, s, rate);
    end
    wait_quiet();
  endtask

  virtual task run();
    start();
    measure(OP_FADD_P, "fadd_p_f32", 11);
    measure(OP_FETCH_FADD, "fetch_fadd_f64", 12);
  endtask
endclass
