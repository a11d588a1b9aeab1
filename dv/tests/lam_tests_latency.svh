// MEMORY LATENCY

// READ misses to random lines from every host, so that each request fetches
// its line and the engine needs one read in flight per cycle of latency. The
// rate of TR_OP records per slice is measured after a warm-up. Port and
// counter figures are printed to show which resource limits the stream.
// Each host streams to one slice. A host whose next request waits for a busy
// slice would otherwise starve the other slice, and the figure would no
// longer be the slice's own.
class target_read_stream_test extends lam_target_test;
  localparam real LineLimit = 0.95;
  localparam int unsigned PerHost = 900;
  localparam int unsigned WarmCycles = 600;
  localparam int unsigned WindowCycles = 2000;
  localparam int unsigned LockFull = 9;

  string name = "read_stream_150ns";
  int unsigned first_cycles = 50;
  int unsigned last_cycles = 50;

  // WINDOW STATISTICS
  bit measuring;
  longint unsigned samples;
  longint unsigned reads_open[NUM_SLICES];
  int unsigned reads_peak[NUM_SLICES];
  longint unsigned entries_open[NUM_SLICES];
  int unsigned entries_peak[NUM_SLICES];
  longint unsigned ar_count[NUM_SLICES];
  longint unsigned host_waits;
  longint unsigned host_offers;

  task automatic watch();
    forever begin
      @(posedge env.ctl.clk);
      if (!measuring) continue;
      samples++;
      for (int s = 0; s < NUM_SLICES; s++) begin
        int unsigned reads = 0;
        int unsigned entries = 0;
        for (int i = 0; i < RD_SLOTS; i++) reads += env.mem.read_id_busy[s][i];
        foreach (env.hosts[h]) entries += env.sb.in_use[h][s];
        reads_open[s] += reads;
        entries_open[s] += entries;
        if (reads > reads_peak[s]) reads_peak[s] = reads;
        if (entries > entries_peak[s]) entries_peak[s] = entries;
        if (env.mem.vif[s].arvalid && env.mem.vif[s].arready) ar_count[s]++;
      end
      foreach (env.hosts[h]) begin
        if (!env.hosts[h].vif.req_valid) continue;
        host_offers++;
        if (!env.hosts[h].vif.req_ready) host_waits++;
      end
    end
  endtask

  task automatic read_counters(output logic [APB_DATA_W-1:0] values[NUM_SLICES][NUM_EVENTS]);
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < NUM_EVENTS; i++) read_counter(s, i, values[s][i]);
    end
  endtask

  virtual task run();
    longint unsigned first[NUM_SLICES];
    longint unsigned misses[NUM_SLICES];
    longint unsigned first_cycle;
    longint unsigned cycles;
    logic [APB_DATA_W-1:0] opening[NUM_SLICES][NUM_EVENTS];
    logic [APB_DATA_W-1:0] closing[NUM_SLICES][NUM_EVENTS];

    read_back = 1'b0;
    start(4);
    env.mem.set_answer_cycles(first_cycles, last_cycles);
    fork
      watch();
    join_none
    foreach (env.hosts[h]) begin
      for (int i = 0; i < PerHost; i++)
        send(h, read_req(make_line(h % NUM_SLICES, $urandom_range(31), $urandom_range(65535), $urandom_range(3))));
    end

    wait_cycles(WarmCycles);
    read_counters(opening);
    foreach (first[s]) begin
      first[s] = env.sb.op_records[s];
      misses[s] = env.sb.miss_records[s];
    end
    first_cycle = env.cycle;
    measuring = 1'b1;
    wait_cycles(WindowCycles);
    measuring = 1'b0;
    cycles = env.cycle - first_cycle;
    foreach (first[s]) begin
      first[s] = env.sb.op_records[s] - first[s];
      misses[s] = env.sb.miss_records[s] - misses[s];
    end
    read_counters(closing);

    $display("%s: memory answers in %0d to %0d cycles, %0d measured cycles", name, first_cycles, last_cycles, cycles);
    $display("%s: host ports not ready in %0.1f%% of the cycles with a request presented", name,
             100.0 * real'(host_waits) / real'(host_offers));
    foreach (first[s]) begin
      real reads_mean = real'(reads_open[s]) / real'(samples);
      $display("%s: slice %0d has %0d records, %0d misses and %0d ARs, reads in flight mean %0.1f peak %0d of %0d", name,
               s, first[s], misses[s], ar_count[s], reads_mean, reads_peak[s], RD_SLOTS);
      $display("%s: slice %0d read slot held %0.1f cycles on average", name, s,
               ar_count[s] == 0 ? 0.0 : reads_mean * real'(samples) / real'(ar_count[s]));
      $display("%s: slice %0d requests accepted and unanswered mean %0.1f peak %0d of %0d", name, s,
               real'(entries_open[s]) / real'(samples), entries_peak[s], RBUF_ENTRIES);
      $display("%s: slice %0d counters over the window: request %0d, miss %0d, lock_full %0d cycles", name, s,
               closing[s][0] - opening[s][0], closing[s][5] - opening[s][5], closing[s][LockFull] - opening[s][LockFull]);
    end
    foreach (first[s])
      report_target($sformatf("%s_slice%0d", name, s), real'(first[s]) / real'(cycles), "lines per cycle", ">=",
                    LineLimit);
    wait_quiet();
  endtask
endclass

// As above, with the latency drawn from the whole memory range.
class target_read_stream_spread_test extends target_read_stream_test;
  function new();
    name = "read_stream_80_to_150ns";
    first_cycles = 27;
    last_cycles = 50;
  endfunction
endclass

// Random operations of every kind, FLUSHes and memory errors over a few
// cache sets per slice, so that lines are evicted, written back and filled
// again while reads and writes fail.
class random_memory_errors_test extends lam_test;
  function lam_host_req_t flush_req(line_t line, int unsigned lines);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(line), '0, random_data());
    req.data[63:0] = 64'(LINE_BYTES * lines);
    return req;
  endfunction

  virtual task run();
    line_t lines[$];
    start(2);
    for (int i = 0; i < 96; i++)
      lines.push_back(make_line($urandom_range(1), $urandom_range(3), $urandom_range(40), $urandom_range(1)));
    backpressure(900, 900);
    env.mem.read_err_permille = 50;
    env.mem.write_err_permille = 50;
    env.mem.exokay_permille = 50;
    weight_other = 40;
    weight_error = 2;
    foreach (env.hosts[h]) begin
      for (int i = 0; i < 300; i++) begin
        line_t line = lines[$urandom_range(lines.size() - 1)];
        if ($urandom_range(39) == 0) send(h, flush_req(line, $urandom_range(16, 1)), $urandom_range(gap_max));
        else send(h, random_req(line), $urandom_range(gap_max));
      end
    end
    wait_quiet();
  endtask
endclass

function automatic lam_test create_latency_test(string name);
  case (name)
    "target_read_stream": begin target_read_stream_test t = new(); return t; end
    "target_read_stream_spread": begin target_read_stream_spread_test t = new(); return t; end
    "random_memory_errors": begin random_memory_errors_test t = new(); return t; end
    default: return null;
  endcase
endfunction
