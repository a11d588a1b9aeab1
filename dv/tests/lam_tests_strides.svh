// LOCK ENTRIES UNDER STRIDED STREAMS

// READ misses with 150 ns memory, each phase stepping through the pool by
// 2^k lines for k = 0 to 12, after a phase of random lines as the
// reference. The hosts of a slice share one stream in turn, so the lines in
// flight are a run of the stride. A stride fails when, in either slice, its
// lock_full cycles exceed twice the random phase's or 1% of the window,
// whichever is more, or its lines per cycle fall below 0.95 of the random
// phase's.
class strided_read_misses_test extends lam_target_test;
  localparam int unsigned Strides = 13;
  localparam int unsigned PerHost = 800;
  localparam int unsigned WarmCycles = 600;
  localparam int unsigned WindowCycles = 2000;
  localparam int unsigned MemoryCycles = 50;  // 150 ns at 3 ns
  localparam int unsigned LockFull = 9;
  localparam int unsigned PhaseShift = 23;  // four extents, in PA[40:7]
  localparam real RateShare = 0.95;
  localparam real LockFullFactor = 2.0;
  localparam real LockFullShare = 0.01;

  real reference_rate[NUM_SLICES];
  longint unsigned reference_lock_full[NUM_SLICES];

  // Line i of slice s's stream. A stride of one line interleaves the
  // slices, so each slice steps by one line of its own. Each phase has four
  // extents of its own, after the random phase's extents 0 to 3, because
  // the scoreboard's per-line sequence check cannot span a wrap of seq.
  function line_t stride_line(int unsigned slice, int unsigned i, int unsigned k);
    longint unsigned step = k == 0 ? 1 : longint'(1) << (k - 1);
    longint unsigned index = (longint'(k + 1) << PhaseShift) + 64'h1000 + i * step;
    return line_t'({index, 1'(slice)});
  endfunction

  // Lines per cycle and lock_full cycles of each slice over the window.
  task automatic measure(output real rate[NUM_SLICES], output longint unsigned lock_full[NUM_SLICES],
                         output longint unsigned cycles);
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;
    logic [APB_DATA_W-1:0] opening[NUM_SLICES];
    logic [APB_DATA_W-1:0] closing[NUM_SLICES];

    wait_cycles(WarmCycles);
    foreach (opening[s]) read_counter(s, LockFull, opening[s]);
    foreach (first[s]) first[s] = env.sb.op_records[s];
    first_cycle = env.cycle;
    wait_cycles(WindowCycles);
    cycles = env.cycle - first_cycle;
    foreach (rate[s]) rate[s] = real'(env.sb.op_records[s] - first[s]) / real'(cycles);
    foreach (closing[s]) read_counter(s, LockFull, closing[s]);
    foreach (lock_full[s]) lock_full[s] = 32'(closing[s] - opening[s]);
    foreach (env.hosts[h])
      check(env.hosts[h].queue.size() > 0, $sformatf("host %0d ran out of requests before the window ended", h));
  endtask

  virtual task run();
    real rate[NUM_SLICES];
    longint unsigned lock_full[NUM_SLICES];
    longint unsigned cycles;

    read_back = 1'b0;
    start(4 * (Strides + 1));
    env.mem.set_answer_cycles(MemoryCycles, MemoryCycles);

    // RANDOM LINES
    foreach (env.hosts[h]) begin
      for (int i = 0; i < PerHost; i++)
        send(h, read_req(make_line(h % NUM_SLICES, $urandom_range(31), $urandom_range(65535), $urandom_range(3))));
    end
    measure(reference_rate, reference_lock_full, cycles);
    foreach (reference_rate[s])
      $display("TARGET strided_read_misses_random_slice%0d: %0.3f lines per cycle, %0d lock_full cycles in %0d, reference",
               s, reference_rate[s], reference_lock_full[s], cycles);
    wait_quiet();

    // STRIDES
    for (int k = 0; k < Strides; k++) begin
      for (int i = 0; i < PerHost * NUM_HOSTS / NUM_SLICES; i++) begin
        for (int s = 0; s < NUM_SLICES; s++) send(NUM_SLICES * (i % (NUM_HOSTS / NUM_SLICES)) + s,
                                                  read_req(stride_line(s, i, k)));
      end
      measure(rate, lock_full, cycles);
      foreach (rate[s]) begin
        real rate_limit = RateShare * reference_rate[s];
        real lock_full_limit = LockFullFactor * real'(reference_lock_full[s]);
        bit met;
        if (lock_full_limit < LockFullShare * real'(cycles)) lock_full_limit = LockFullShare * real'(cycles);
        met = rate[s] >= rate_limit && real'(lock_full[s]) <= lock_full_limit;
        $display("TARGET strided_read_misses_stride%0d_slice%0d: %0.3f lines per cycle, %0d lock_full cycles in %0d, required >= %0.3f and <= %0.0f, %s",
                 1 << k, s, rate[s], lock_full[s], cycles, rate_limit, lock_full_limit, met ? "met" : "missed");
        check(met, $sformatf("stride of %0d lines in slice %0d is much worse than random lines", 1 << k, s));
      end
      wait_quiet();
    end
  endtask
endclass

function automatic lam_test create_stride_test(string name);
  case (name)
    "strided_read_misses": begin strided_read_misses_test t = new(); return t; end
    default: return null;
  endcase
endfunction
