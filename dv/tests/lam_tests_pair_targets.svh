// TARGETS WITH PAIRS ALONGSIDE

// The requirements' targets measured on single requests as before, with
// pairs to other blocks mixed into the same host streams.
class lam_pair_target_base extends lam_pair_flow_base;
  function void report_target(string name, real value, string unit, string relation, real limit);
    bit met = relation == "<=" ? value <= limit : value >= limit;
    $display("TARGET %s: %0.3f %s, required %s %0.3f, %s", name, value, unit, relation, limit, met ? "met" : "missed");
    check(met, $sformatf("target %s missed", name));
  endfunction

  // Pairs go to the host agents directly, as the target tests send their
  // single requests.
  function void push_pair(int unsigned host, lam_pair_req_t pair, int unsigned gap = 0);
    env.hosts[host].push_pair(pair.half[0], pair.half[1], gap);
  endfunction
endclass

// target_hit_latency with a FETCH_ADD or READ pair on another cached block
// between the measured requests, each alone in the engine.
class target_hit_latency_pairs_test extends lam_pair_target_base;
  localparam int unsigned HitLimit = 16;

  virtual task run();
    bit go;
    longint unsigned worst = 0;
    line_t block;
    begin_pair_run(go);
    if (!go) return;
    block = fresh_block();
    push_pair(0, pair_write(block, random_data(), random_data()));
    wait_quiet();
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
        push_pair((host + 1) % NUM_HOSTS, i % 2 ? pair_read(block) : pair_req(OP_FETCH_ADD, ET_U64, block, i % 8,
                                                                                (i + 3) % 8));
        wait_quiet();
      end
    end
    report_target("hit_latency_pairs", real'(worst), "cycles from host-port accept to response valid", "<=", HitLimit);
  endtask
endclass

// target_hot_line with every eighth request of each host replaced by a pair
// on a block of the host's own. The rate counts the hot lines' TR_OP records
// only.
class target_hot_line_pairs_test extends lam_pair_target_base;
  localparam real RateLimit = 0.5;

  virtual task run();
    bit go;
    line_t lines[NUM_SLICES];
    line_t blocks[NUM_HOSTS];
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;
    longint unsigned counted[NUM_SLICES];
    begin_pair_run(go);
    if (!go) return;
    foreach (lines[s]) begin
      lines[s] = make_line(s, 7, 5100);
      send(0, fetch_add_req(lines[s]));
    end
    foreach (blocks[h]) begin
      blocks[h] = fresh_block(8 + h);
      push_pair(h, pair_write(blocks[h], random_data(), random_data()));
    end
    wait_quiet();

    fork
      forever begin
        @(posedge env.ctl.clk);
        foreach (env.ctl.trace_valid[s]) begin
          if (env.ctl.trace_valid[s] && env.ctl.trace[s].kind == TR_OP && env.ctl.trace[s].line == lines[s])
            counted[s]++;
        end
      end
    join_none

    foreach (env.hosts[h]) begin
      for (int i = 0; i < 400; i++) begin
        if (i % 8 == 7) push_pair(h, i % 16 == 7 ? pair_read(blocks[h]) : pair_req(OP_FETCH_ADD, ET_U64, blocks[h], 1, 1));
        else send(h, fetch_add_req(lines[i % 2], h, 1));
      end
    end
    wait_cycles(300);
    foreach (first[s]) first[s] = counted[s];
    first_cycle = env.cycle;
    wait_cycles(1000);
    foreach (lines[s]) begin
      real rate = real'(counted[s] - first[s]) / real'(env.cycle - first_cycle);
      report_target($sformatf("hot_line_fetch_add_pairs_slice%0d", s), rate, "operations per cycle", ">=", RateLimit);
    end
    wait_quiet();
  endtask
endclass

// target_stream with every eighth message of each host a READ or WRITE pair
// on a random block. Each half counts as one line. WRITE halves allocate,
// so the lines they leave dirty are read back at the end.
class target_stream_pairs_test extends lam_pair_target_base;
  localparam real LineLimit = 1.7;
  localparam int unsigned MemoryCycles = 34;  // 100 ns at 3 ns

  virtual task run();
    bit go;
    longint unsigned first;
    longint unsigned first_cycle;
    begin_pair_run(go);
    if (!go) return;
    open_extents(1, 3);
    env.mem.latency_min = MemoryCycles;
    env.mem.latency_max = MemoryCycles;
    foreach (env.hosts[h]) begin
      for (int i = 0; i < 450; i++) begin
        line_t line = make_line($urandom_range(1), $urandom_range(31), $urandom_range(65535), $urandom_range(3));
        if (i % 8 == 7)
          push_pair(h, i % 16 == 7 ? pair_read(line) : pair_write(line, random_data(), random_data()));
        else send(h, i % 2 ? read_req(line) : write_req(line, random_data()));
      end
    end
    wait_cycles(400);
    first = env.sb.op_records[0] + env.sb.op_records[1];
    first_cycle = env.cycle;
    wait_cycles(1500);
    report_target("stream_read_write_pairs", real'(env.sb.op_records[0] + env.sb.op_records[1] - first) /
                  real'(env.cycle - first_cycle), "lines per cycle over both slices", ">=", LineLimit);
    wait_quiet();
  endtask
endclass

function automatic lam_test create_pair_target_test(string name);
  case (name)
    "target_hit_latency_pairs": begin target_hit_latency_pairs_test t = new(); return t; end
    "target_hot_line_pairs": begin target_hot_line_pairs_test t = new(); return t; end
    "target_stream_pairs": begin target_stream_pairs_test t = new(); return t; end
    default: return null;
  endcase
endfunction
