// BACK-INVALIDATION TARGETS AND FIGURES

// A cached line per slice is read with READ_S by each host in turn, each
// request alone in the engine, then each host sends EVICT. READ hits of the
// same line are measured alongside for comparison.
class lam_bi_target_test extends lam_target_test;
  // Without the option READ_S and EVICT are request errors, which the
  // scoreboard checks, and the figure is not measured.
  function bit built(string name);
    if (env.sb.bi) return 1'b1;
    $display("%s: not measured, the build has no back-invalidation", name);
    return 1'b0;
  endfunction
endclass

class target_read_s_hit_test extends lam_bi_target_test;
  localparam int unsigned HitLimit = 15;

  task automatic alone(int unsigned host, lam_host_req_t req, ref longint unsigned worst);
    send(host, req);
    wait_quiet();
    check(!env.sb.last_miss[host], $sformatf("%s of a cached line was served as a miss", req.op.name()));
    if (env.sb.last_latency[host] > worst) worst = env.sb.last_latency[host];
  endtask

  virtual task run();
    longint unsigned read_s_worst;
    longint unsigned evict_worst;
    longint unsigned read_worst;
    start();
    if (!built("read_s_hit")) begin
      check_bi_ops_refused();
      return;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line = make_line(s, 6, 5600);
      send(0, fetch_add_req(line));
      wait_quiet();
      foreach (env.hosts[h]) alone(h, request(OP_READ_S, ET_U64, addr_of(line)), read_s_worst);
      alone(s, read_req(line), read_worst);
      foreach (env.hosts[h]) alone(h, request(OP_EVICT, ET_U64, addr_of(line)), evict_worst);
    end
    $display("read_s_hit: worst READ hit %0d cycles", read_worst);
    check(env.sb.grants == 2 * NUM_HOSTS, $sformatf("%0d of %0d READ_S granted", env.sb.grants, 2 * NUM_HOSTS));
    report_target("read_s_hit_latency", real'(read_s_worst), "cycles from host-port accept to response valid", "<=",
                  HitLimit);
    report_target("evict_latency", real'(evict_worst), "cycles from host-port accept to response valid", "<=",
                  HitLimit);
  endtask
endclass

// READ_S hits to random cached lines, four hosts on each slice, measured
// as TR_OP records per cycle per slice after a warm-up.
class target_read_s_stream_test extends lam_bi_target_test;
  localparam real LineLimit = 1.0;
  localparam int unsigned LinesPerSlice = 128;
  localparam int unsigned PerHost = 1200;
  localparam int unsigned WarmCycles = 300;
  localparam int unsigned WindowCycles = 1500;

  virtual task run();
    line_t lines[NUM_SLICES][$];
    longint unsigned first[NUM_SLICES];
    longint unsigned first_cycle;
    start();
    if (!built("read_s_stream")) begin
      check_bi_ops_refused();
      return;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < LinesPerSlice; i++) begin
        line_t line = make_line(s, i % 32, 5700 + i / 32 + 16 * $urandom_range(255));
        lines[s].push_back(line);
        send(i % NUM_HOSTS, fetch_add_req(line));
      end
    end
    wait_quiet();

    foreach (env.hosts[h]) begin
      int unsigned slice = h % NUM_SLICES;
      for (int i = 0; i < PerHost; i++)
        send(h, request(OP_READ_S, ET_U64, addr_of(lines[slice][$urandom_range(LinesPerSlice - 1)])));
    end
    wait_cycles(WarmCycles);
    foreach (first[s]) first[s] = env.sb.op_records[s];
    first_cycle = env.cycle;
    wait_cycles(WindowCycles);
    foreach (first[s])
      report_target($sformatf("read_s_stream_slice%0d", s), real'(env.sb.op_records[s] - first[s]) /
                    real'(env.cycle - first_cycle), "lines per cycle", ">=", LineLimit);
    wait_quiet();
    $display("read_s_stream: %0d READ_S records, %0d granted, %0d refused, %0d misses", env.sb.read_s_records,
             env.sb.grants, env.sb.grants_refused, env.sb.miss_records[0] + env.sb.miss_records[1]);
  endtask
endclass

// A WRITE to a line that eight hosts hold, each answering its BI 10 cycles
// after taking it, against a WRITE to the same line with no holder. The
// figures have no requirement.
class bi_write_eight_holders_test extends lam_bi_target_test;
  localparam int unsigned AnswerCycles = 10;
  localparam int unsigned Rounds = 8;

  virtual task run();
    longint unsigned held_total;
    longint unsigned held_worst;
    longint unsigned free_total;
    start();
    if (!built("write_eight_holders")) begin
      check_bi_ops_refused();
      return;
    end
    foreach (env.hosts[h]) begin
      env.hosts[h].ack_delay_min = AnswerCycles;
      env.hosts[h].ack_delay_max = AnswerCycles;
    end
    for (int round = 0; round < Rounds; round++) begin
      line_t line = make_line(round % NUM_SLICES, 9, 5800 + round);
      int unsigned writer = round % NUM_HOSTS;
      send(writer, fetch_add_req(line));
      wait_quiet();
      send(writer, write_req(line, random_data()));
      wait_quiet();
      free_total += env.sb.last_latency[writer];
      foreach (env.hosts[h]) send(h, request(OP_READ_S, ET_U64, addr_of(line)));
      wait_quiet();
      check(env.sb.holders_of(line) == '1, $sformatf("line 0x%0h held by 0x%0h, not by every host", line,
                                                             env.sb.holders_of(line)));
      send(writer, write_req(line, random_data()));
      wait_quiet();
      held_total += env.sb.last_latency[writer];
      if (env.sb.last_latency[writer] > held_worst) held_worst = env.sb.last_latency[writer];
    end
    $display("bi_write_eight_holders: %0d BIs first valid, BIs answered %0d cycles after they are taken", env.sb.bis_seen,
             AnswerCycles);
    $display("TARGET write_no_holder_latency: %0.1f cycles from host-port accept to response valid, no requirement",
             real'(free_total) / real'(Rounds));
    $display("TARGET write_eight_holders_latency: %0.1f cycles from host-port accept to response valid (worst %0d), no requirement",
             real'(held_total) / real'(Rounds), held_worst);
  endtask
endclass

// Eight hosts send FETCH_ADD.I64 to one line per slice while hosts 6 and 7
// also read it with READ_S between their own FETCH_ADDs, so that most
// FETCH_ADDs wait for BIs. Hosts answer BIs two cycles after taking them.
class bi_hot_line_readers_test extends lam_bi_target_test;
  localparam int unsigned Requests = 400;
  localparam int unsigned AnswerCycles = 2;

  virtual task run();
    line_t lines[NUM_SLICES];
    longint unsigned first[NUM_SLICES];
    longint unsigned first_ops[NUM_SLICES];
    longint unsigned first_bis;
    longint unsigned first_cycle;
    longint unsigned fetch_adds[NUM_SLICES];
    start();
    if (!built("bi_hot_line_readers")) begin
      check_bi_ops_refused();
      return;
    end
    foreach (env.hosts[h]) begin
      env.hosts[h].ack_delay_min = AnswerCycles;
      env.hosts[h].ack_delay_max = AnswerCycles;
    end
    foreach (lines[s]) begin
      lines[s] = make_line(s, 7, 5900);
      send(0, fetch_add_req(lines[s]));
    end
    wait_quiet();

    foreach (env.hosts[h]) begin
      for (int i = 0; i < Requests; i++) begin
        line_t line = lines[i % NUM_SLICES];
        if (h >= NUM_HOSTS - 2 && i % 4 >= 2) send(h, request(OP_READ_S, ET_U64, addr_of(line)));
        else send(h, fetch_add_req(line, h, 1));
      end
    end
    wait_cycles(300);
    foreach (first[s]) begin
      first[s] = env.sb.op_records[s];
      first_ops[s] = env.sb.fetch_add_records[s];
    end
    first_bis = env.sb.bis_seen;
    first_cycle = env.cycle;
    wait_cycles(1000);
    foreach (lines[s]) begin
      real cycles = real'(env.cycle - first_cycle);
      fetch_adds[s] = env.sb.fetch_add_records[s] - first_ops[s];
      $display("bi_hot_line_readers: slice %0d has %0d records, %0d of them FETCH_ADD, in %0.0f cycles", s,
               env.sb.op_records[s] - first[s], fetch_adds[s], cycles);
      $display("TARGET bi_hot_line_fetch_add_slice%0d: %0.3f FETCH_ADD per cycle with two READ_S hosts, no requirement",
               s, real'(fetch_adds[s]) / cycles);
    end
    $display("bi_hot_line_readers: %0d BIs first valid in the window", env.sb.bis_seen - first_bis);
    wait_quiet();
  endtask
endclass

function automatic lam_test create_bi_target_test(string name);
  case (name)
    "target_read_s_hit": begin target_read_s_hit_test t = new(); return t; end
    "target_read_s_stream": begin target_read_s_stream_test t = new(); return t; end
    "bi_write_eight_holders": begin bi_write_eight_holders_test t = new(); return t; end
    "bi_hot_line_readers": begin bi_hot_line_readers_test t = new(); return t; end
    default: return null;
  endcase
endfunction
