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
