// TARGETS OF THE REQUIREMENTS

class lam_target_test extends lam_test;
  function void report_target(string name, real value, string unit, string relation, real limit);
    bit met = relation == "<=" ? value <= limit : value >= limit;
    $display("TARGET %s: %0.3f %s, required %s %0.3f, %s", name, value, unit, relation, limit, met ? "met" : "missed");
    check(met, $sformatf("target %s missed", name));
  endfunction
endclass

// An uncached line is fetched once, then each request is alone in the engine.
class target_hit_latency_test extends lam_target_test;
  localparam int unsigned HitLimit = 16;

  virtual task run();
    longint unsigned worst;
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line = make_line(s, 6, 5000);
      send(0, fetch_add_req(line));
      wait_quiet();
      for (int i = 0; i < 12; i++) begin
        int unsigned host = i % NUM_HOSTS;
        send(host, i % 2 ? read_req(line) : fetch_add_req(line, i, i));
        wait_quiet();
        check(!env.sb.last_miss[host], "a request to a cached line was served as a miss");
        if (env.sb.last_latency[host] > worst) worst = env.sb.last_latency[host];
      end
    end
    report_target("hit_latency", real'(worst), "cycles from host-port accept to response valid", "<=", HitLimit);
  endtask
endclass

// Eight hosts on one cached line per slice, FETCH_ADD.I64 back to back.
class target_hot_line_test extends lam_target_test;
  localparam real RateLimit = 0.5;

  virtual task run();
    line_t lines[NUM_SLICES];
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;
    start();
    foreach (lines[s]) begin
      lines[s] = make_line(s, 7, 5100);
      send(0, fetch_add_req(lines[s]));
    end
    wait_quiet();
    foreach (env.hosts[h]) begin
      for (int i = 0; i < 400; i++) send(h, fetch_add_req(lines[i % 2], h, 1));
    end
    wait_cycles(300);
    foreach (first[s]) first[s] = env.sb.op_records[s];
    first_cycle = env.cycle;
    wait_cycles(1000);
    foreach (lines[s]) begin
      real rate = real'(env.sb.op_records[s] - first[s]) / real'(env.cycle - first_cycle);
      report_target($sformatf("hot_line_fetch_add_slice%0d", s), rate, "operations per cycle", ">=", RateLimit);
    end
    wait_quiet();
  endtask
endclass

// Uniformly random lines, half READ and half full-line WRITE, 100 ns memory.
class target_stream_test extends lam_target_test;
  localparam real LineLimit = 1.7;
  localparam int unsigned MemoryCycles = 34;  // 100 ns at 3 ns

  // READ and WRITE misses do not allocate, so no line is left dirty to read back.
  virtual task run();
    longint unsigned first;
    longint unsigned first_cycle;
    read_back = 1'b0;
    start(4);
    env.mem.latency_min = MemoryCycles;
    env.mem.latency_max = MemoryCycles;
    foreach (env.hosts[h]) begin
      for (int i = 0; i < 450; i++) begin
        line_t line = make_line($urandom_range(1), $urandom_range(31), $urandom_range(65535), $urandom_range(3));
        send(h, i % 2 ? read_req(line) : write_req(line, random_data()));
      end
    end
    wait_cycles(400);
    first = env.sb.op_records[0] + env.sb.op_records[1];
    first_cycle = env.cycle;
    wait_cycles(1500);
    report_target("stream_read_write", real'(env.sb.op_records[0] + env.sb.op_records[1] - first) /
                  real'(env.cycle - first_cycle), "lines per cycle over both slices", ">=", LineLimit);
    wait_quiet();
  endtask
endclass

// Eight hosts post FP32 reductions over a buffer 16 times the cache, one
// contribution per line, with 100 ns memory. Once the cache is full every
// fill needs an accumulating victim, which is folded and written back. The
// figure has no requirement and is printed for information.
class posted_stream_test extends lam_target_test;
  localparam int unsigned MemoryCycles = 34;  // 100 ns at 3 ns
  localparam int unsigned BufferFactor = 16;
  localparam line_t BufferBase = 35'h4_0000;  // 16 MB into extent 0

  function lam_host_req_t contribution(line_t line);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 4; e++)
      data[32*e+:32] = {1'($urandom), 8'($urandom_range(135, 120)), 23'($urandom)};
    return request(OP_FADD_P, ET_F32, addr_of(line), '1, data);
  endfunction

  function longint unsigned records(lam_trace_kind_e kind);
    return env.sb.kind_records[0][kind] + env.sb.kind_records[1][kind];
  endfunction

  virtual task run();
    int unsigned lines = BufferFactor * NUM_SLICES * cache_lines;
    int unsigned warm = 2 * NUM_SLICES * cache_lines;
    longint unsigned first_ops;
    longint unsigned first_writebacks;
    longint unsigned first_cycle;
    longint unsigned cycles;
    real rate;

    read_back = 1'b0;
    start();
    env.mem.latency_min = MemoryCycles;
    env.mem.latency_max = MemoryCycles;
    env.sb.clear_counts();
    for (int i = 0; i < lines; i++) send(i % NUM_HOSTS, contribution(BufferBase + line_t'(i)));

    // measured between the second fill of the cache and the last lines
    while (records(TR_OP) < warm) wait_cycles(1);
    first_ops = records(TR_OP);
    first_writebacks = records(TR_WRITEBACK);
    first_cycle = env.cycle;
    while (records(TR_OP) < lines - warm) wait_cycles(1);
    cycles = env.cycle - first_cycle;
    rate = real'(records(TR_OP) - first_ops) / real'(cycles);
    $display("posted_stream: %0d lines and %0d writebacks in %0d measured cycles", records(TR_OP) - first_ops,
             records(TR_WRITEBACK) - first_writebacks, cycles);
    $display("TARGET posted_stream: %0.3f lines per cycle over both slices, no requirement", rate);
    wait_quiet();
    $display("posted_stream: %0d lines posted, %0d of them missed, %0d writebacks", lines,
             env.sb.miss_records[0] + env.sb.miss_records[1], records(TR_WRITEBACK));

    // the lines that can still be cached are read back, the rest are in memory
    for (int i = lines - warm; i < lines; i++) send(i % NUM_HOSTS, read_req(BufferBase + line_t'(i)));
    wait_quiet();
  endtask
endclass

// Per slice, hosts 0 to 3 post FADD.F32.P back to back to two lines, and
// hosts 4 to 7 send FETCH_ADD.I64 and READ to sixteen other cached lines.
// Each FP line takes a slot every four cycles, so a slice reaches one slot a
// cycle only if D0 fills the spacing with owners of the other lines. A second
// phase adds a READ of each FP line now and then, which needs a fold first,
// and prints its slot rate for information.
class target_mixed_issue_test extends lam_target_test;
  localparam real RateLimit = 0.9;
  localparam int unsigned OtherLines = 16;
  localparam int unsigned Requests = 400;  // per host in the first phase

  line_t fp_lines[NUM_SLICES][2];
  line_t other_lines[NUM_SLICES][OtherLines];

  function lam_host_req_t contribution(line_t line);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 4; e++)
      data[32*e+:32] = {1'($urandom), 8'($urandom_range(135, 120)), 23'($urandom)};
    return request(OP_FADD_P, ET_F32, addr_of(line), '1, data);
  endfunction

  function lam_host_req_t other_req(int unsigned host, int unsigned index, int unsigned slice);
    line_t line = other_lines[slice][(4 * index + host) % OtherLines];
    if ((index + host) % 2) return read_req(line);
    return fetch_add_req(line, (index + host) % 8, {$urandom, $urandom});
  endfunction

  // Operation records, or with folds every slot
  function longint unsigned records(int unsigned slice, bit folds);
    return folds ? env.sb.all_records[slice] : env.sb.op_records[slice];
  endfunction

  // Records per cycle in each slice over window cycles, after settle cycles.
  task automatic measure(int unsigned settle, int unsigned window, bit folds, output real rate[NUM_SLICES]);
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;
    wait_cycles(settle);
    foreach (first[s]) first[s] = records(s, folds);
    first_cycle = env.cycle;
    wait_cycles(window);
    foreach (rate[s]) rate[s] = real'(records(s, folds) - first[s]) / real'(env.cycle - first_cycle);
  endtask

  virtual task run();
    real rate[NUM_SLICES];
    start();

    // lines cached, the FP lines accumulating
    for (int s = 0; s < NUM_SLICES; s++) begin
      foreach (fp_lines[s][l]) begin
        fp_lines[s][l] = make_line(s, 20 + l, 5300);
        send(l, contribution(fp_lines[s][l]));
      end
      foreach (other_lines[s][l]) begin
        other_lines[s][l] = make_line(s, l, 5310);
        send(4 + l % 4, fetch_add_req(other_lines[s][l]));
      end
    end
    wait_quiet();

    // MIXED STREAM
    for (int i = 0; i < 2 * Requests; i++) begin
      int unsigned slice = i % NUM_SLICES;
      int unsigned index = i / NUM_SLICES;
      for (int h = 0; h < 4; h++) send(h, contribution(fp_lines[slice][(index + h) % 2]));
      for (int h = 4; h < NUM_HOSTS; h++) send(h, other_req(h, index, slice));
    end
    measure(300, 1000, 1'b0, rate);
    foreach (rate[s])
      report_target($sformatf("mixed_issue_slice%0d", s), rate[s], "operations per cycle", ">=", RateLimit);
    wait_quiet();

    // FOLDS
    // Every fourth request of an FP host reads its line, so the owner at
    // the head of the ready FIFO often needs a fold first.
    for (int i = 0; i < Requests; i++) begin
      int unsigned slice = i % NUM_SLICES;
      int unsigned index = i / NUM_SLICES;
      for (int h = 0; h < 4; h++) begin
        line_t line = fp_lines[slice][(index + h) % 2];
        send(h, (index + h) % 4 == 3 ? read_req(line) : contribution(line));
      end
      for (int h = 4; h < NUM_HOSTS; h++) send(h, other_req(h, index, slice));
    end
    measure(200, 500, 1'b1, rate);
    foreach (rate[s])
      $display("TARGET mixed_issue_folds_slice%0d: %0.3f slots per cycle, no requirement%s", s, rate[s],
               env.sb.combine ? "" : " (LAM_COMBINE off, so no folds)");
    wait_quiet();
  endtask
endclass

// D0 cycles lost while an owner could issue. A cycle with a ready owner is
// one in which some owner in the ready FIFO, the write queue or the D0 wait
// line could issue under the spacing rule and the write-slot limit (it has
// no four-stage producer of its entry in D1 to D3, and a request write has
// a request write slot). The cycle is lost if D0 issues no slot at all. Per slice,
// hosts 0 to 2 post FADD.F32.P to three lines and read them now and then,
// which folds them, host 3 sends WRITE misses against slow write responses
// and a FLUSH over a range of Dirty and Accumulating lines every so often,
// and hosts 4 to 7 send FETCH_ADD.I64 and READ to sixteen other cached
// lines. The counts come from a monitor bound into the issue stage.
class target_d0_issue_test extends lam_target_test;
  localparam real LostLimit = 2.0;  // percent of the cycles with a ready owner
  localparam int unsigned FpLines = 3;
  localparam int unsigned OtherLines = 16;
  localparam int unsigned WalkIndex = 5420;
  localparam int unsigned WalkLines = 64;  // both slices, every set of one index
  localparam int unsigned Requests = 600;  // per host, both slices
  localparam int unsigned FlushEvery = 60;  // WRITE misses of host 3 between FLUSHes
  localparam int unsigned SlowResponse = 300;
  localparam int unsigned WriteHost = 3;

  typedef struct {
    longint unsigned owner;
    longint unsigned lost;
    longint unsigned write_wait;
    longint unsigned write_blocked;
    longint unsigned walk_fold;
  } d0_counts_t;

  line_t fp_lines[NUM_SLICES][FpLines];
  line_t other_lines[NUM_SLICES][OtherLines];
  int unsigned next_write[NUM_SLICES];
  int unsigned writes[NUM_SLICES];

  function d0_counts_t counts(int unsigned slice);
    d0_counts_t result;
`ifdef LAM_GATE_LEVEL
    // A netlist has no issue stage to bind the monitor into.
    $fatal(1, "target_d0_issue runs on the RTL only");
`else
    if (slice == 0) begin
      result.owner = $root.tb.dut.gen_slice[0].slice_unit.u_issue.issue_mon.owner_cycles;
      result.lost = $root.tb.dut.gen_slice[0].slice_unit.u_issue.issue_mon.lost_cycles;
      result.write_wait = $root.tb.dut.gen_slice[0].slice_unit.u_issue.issue_mon.write_wait_cycles;
      result.write_blocked = $root.tb.dut.gen_slice[0].slice_unit.u_issue.issue_mon.write_blocked_cycles;
      result.walk_fold = $root.tb.dut.gen_slice[0].slice_unit.u_issue.issue_mon.walk_fold_cycles;
    end else begin
      result.owner = $root.tb.dut.gen_slice[1].slice_unit.u_issue.issue_mon.owner_cycles;
      result.lost = $root.tb.dut.gen_slice[1].slice_unit.u_issue.issue_mon.lost_cycles;
      result.write_wait = $root.tb.dut.gen_slice[1].slice_unit.u_issue.issue_mon.write_wait_cycles;
      result.write_blocked = $root.tb.dut.gen_slice[1].slice_unit.u_issue.issue_mon.write_blocked_cycles;
      result.walk_fold = $root.tb.dut.gen_slice[1].slice_unit.u_issue.issue_mon.walk_fold_cycles;
    end
`endif
    return result;
  endfunction

  function lam_host_req_t contribution(line_t line);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 4; e++)
      data[32*e+:32] = {1'($urandom), 8'($urandom_range(135, 120)), 23'($urandom)};
    return request(OP_FADD_P, ET_F32, addr_of(line), '1, data);
  endfunction

  function lam_host_req_t flush_req();
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(make_line(0, 0, WalkIndex)), '0, random_data());
    req.data[63:0] = 64'(LINE_BYTES * WalkLines);
    return req;
  endfunction

  // An uncached line, the lines of one slice spread evenly over the rows of
  // lock way 0
  function line_t write_line(int unsigned slice);
    line_t line;
    do begin
      line = make_line(slice, next_write[slice] % 32, 16'h6000 + next_write[slice] / 32);
      next_write[slice]++;
    end while (lock_row_of(line, 0) != writes[slice] % LOCK_TABLE_ROWS);
    writes[slice]++;
    return line;
  endfunction

  function lam_host_req_t fp_req(int unsigned host, int unsigned index, int unsigned slice);
    line_t line = fp_lines[slice][(index + host) % FpLines];
    return (index + host) % 4 == 3 ? read_req(line) : contribution(line);
  endfunction

  function lam_host_req_t other_req(int unsigned host, int unsigned index, int unsigned slice);
    line_t line = other_lines[slice][(4 * index + host) % OtherLines];
    if ((index + host) % 2) return read_req(line);
    return fetch_add_req(line, (index + host) % 8, {$urandom, $urandom});
  endfunction

  virtual task run();
    d0_counts_t first[NUM_SLICES];
    start();

    // FP lines and half the other lines in the walk range
    for (int s = 0; s < NUM_SLICES; s++) begin
      foreach (fp_lines[s][l]) begin
        fp_lines[s][l] = make_line(s, l, WalkIndex);
        send(l, contribution(fp_lines[s][l]));
      end
      foreach (other_lines[s][l]) begin
        other_lines[s][l] = l < OtherLines / 2 ? make_line(s, 8 + l, WalkIndex) : make_line(s, 8 + l, WalkIndex + 1);
        send(4 + l % 4, fetch_add_req(other_lines[s][l]));
      end
    end
    wait_quiet();

    // MIXED STREAM
    env.mem.write_extra_latency = SlowResponse;
    foreach (first[s]) first[s] = counts(s);
    for (int i = 0; i < Requests; i++) begin
      int unsigned slice = i % NUM_SLICES;
      int unsigned index = i / NUM_SLICES;
      for (int h = 0; h < WriteHost; h++) send(h, fp_req(h, index, slice), 1);
      if (i % FlushEvery == FlushEvery - 1) send(WriteHost, flush_req());
      else send(WriteHost, write_req(write_line(slice), random_data()));
      for (int h = WriteHost + 1; h < NUM_HOSTS; h++) send(h, other_req(h, index, slice), 2);
    end
    wait_quiet();
    env.mem.write_extra_latency = 0;

    foreach (first[s]) begin
      d0_counts_t last = counts(s);
      longint unsigned owner = last.owner - first[s].owner;
      longint unsigned lost = last.lost - first[s].lost;
      $display("d0_issue slice%0d: %0d cycles with a ready owner, %0d lost, %0d with a walk or fold slot ahead",
               s, owner, lost, last.walk_fold - first[s].walk_fold);
      $display("d0_issue slice%0d: %0d cycles with an owner waiting for a write slot only, %0d of them with no slot and no other owner",
               s, last.write_blocked - first[s].write_blocked, last.write_wait - first[s].write_wait);
      check(owner > 0, $sformatf("slice %0d: no cycle with a ready owner", s));
      check(last.write_blocked > first[s].write_blocked,
            $sformatf("slice %0d: no owner waited for a write slot", s));
      report_target($sformatf("d0_lost_slice%0d", s), owner == 0 ? 100.0 : 100.0 * real'(lost) / real'(owner),
                    "percent of the cycles with a ready owner lost", "<=", LostLimit);
    end
  endtask
endclass
