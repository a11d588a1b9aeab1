// CASES OF THE DESIGN REVIEW

// Two operations on one cached line, accepted 0 to 8 cycles apart, for every
// pair of classes, from one host and from two.
class issue_distance_test extends lam_test;
  lam_op_e ops[] = '{OP_READ, OP_WRITE, OP_FETCH_ADD};

  function lam_host_req_t class_req(lam_op_e op, line_t line);
    case (op)
      OP_READ: return read_req(line);
      OP_WRITE: return write_req(line, random_data(), random_mask());
      default: return fetch_add_req(line, $urandom_range(7), {$urandom, $urandom});
    endcase
  endfunction

  virtual task run();
    line_t lines[NUM_SLICES];
    start();
    foreach (lines[s]) begin
      lines[s] = make_line(s, 12, 40);
      send(0, fetch_add_req(lines[s]));
    end
    wait_quiet();
    foreach (ops[first]) begin
      foreach (ops[second]) begin
        for (int distance = 0; distance <= 8; distance++) begin
          for (int two_hosts = 0; two_hosts < 2; two_hosts++) begin
            line_t line = lines[(first + second + distance) % NUM_SLICES];
            send(0, class_req(ops[first], line));
            send(two_hosts ? 1 : 0, class_req(ops[second], line), distance);
            wait_quiet();
          end
        end
      end
    end
  endtask
endclass

// Eight hosts on one line in the same cycle, with the line unlocked and
// with it locked by a miss in flight.
class one_line_eight_hosts_test extends lam_test;
  virtual task run();
    start();
    for (int round = 0; round < 24; round++) begin
      line_t line = make_line(round % 2, round % 32, 600 + round);
      bit locked = round % 3 == 1;
      if (locked) begin
        send(0, read_req(line));
        wait_cycles(2);
      end
      foreach (env.hosts[h]) begin
        if (round % 3 == 2) send(h, random_req(line));
        else send(h, fetch_add_req(line, h, h + 1));
      end
      wait_quiet();
    end
  endtask
endclass

// One host and one line, requests spaced 0 to 10 cycles apart.
class one_host_spacing_test extends lam_test;
  virtual task run();
    start();
    for (int spacing = 0; spacing <= 10; spacing++) begin
      for (int cached = 0; cached < 2; cached++) begin
        line_t line = make_line(spacing % 2, 20, 700 + 2 * spacing + cached);
        if (cached) begin
          send(3, fetch_add_req(line));
          wait_quiet();
        end
        for (int i = 0; i < 8; i++) begin
          lam_host_req_t req = (i % 4 == 3) ? read_req(line) : (i % 4 == 2) ? write_req(line, random_data(), random_mask())
                                           : fetch_add_req(line, i, i + 1);
          send(3, req, i == 0 ? 0 : spacing);
        end
        wait_quiet();
      end
    end
  endtask
endclass

// A WRITE to each line of a full set just as a miss in the set chooses its
// victim, at offsets of 0 to 14 cycles.
class write_to_victim_test extends lam_test;
  virtual task run();
    start();
    for (int offset = 0; offset <= 14; offset++) begin
      int unsigned slice = offset % 2;
      line_t lines[$];
      set_lines(lines, slice, 17, CACHE_WAYS + 1, 800 + 16 * offset);
      for (int i = 0; i < CACHE_WAYS; i++) send(i, fetch_add_req(lines[i], i, 5));
      wait_quiet();
      send(0, fetch_add_req(lines[CACHE_WAYS], 0, 9));
      for (int i = 0; i < CACHE_WAYS; i++) begin
        send(i, write_req(lines[i], random_data(), i % 2 ? '1 : random_mask()), offset);
      end
      wait_quiet();
      for (int i = 0; i <= CACHE_WAYS; i++) send(i % NUM_HOSTS, read_req(lines[i]));
      wait_quiet();
    end
  endtask
endclass

// Eight hosts hammer eight counters in one cache set while a ninth line of
// the set misses. The ninth must get a way within a bound: the set hold is
// raised after 64 cycles and the queues of the pinned lines then drain.
class set_pressure_test extends lam_test;
  localparam int unsigned ProgressBound = 2000;

  virtual task run();
    line_t lines[$];
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      lines.delete();
      set_lines(lines, s, 21, CACHE_WAYS + 1, 900);
      foreach (env.hosts[h]) begin
        for (int i = 0; i < 120; i++) send(h, fetch_add_req(lines[(h + i) % CACHE_WAYS], i % 8, 1));
      end
      wait_cycles(300);
      env.hosts[0].queue.push_front('{req: fetch_add_req(lines[CACHE_WAYS], 0, 1), gap: 0, auto_tag: 1'b1, same_tag: 1'b0, cached: 1'b0});
      wait_quiet();
      $display("slice %0d: the ninth line of the set answered %0d cycles after accept", s,
               env.sb.line_latency[lines[CACHE_WAYS]]);
      check(env.sb.line_latency[lines[CACHE_WAYS]] <= ProgressBound,
            $sformatf("slice %0d: the ninth line of the set took longer than %0d cycles", s, ProgressBound));
    end
  endtask
endclass

// Hot line under every host, with backpressure and mixed operations.
class hot_line_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    lines.push_back(make_line(0, 2, 77));
    lines.push_back(make_line(1, 2, 77));
    weight_read = 15;
    weight_write = 10;
    weight_fetch_add = 75;
    gap_max = 0;
    backpressure(800, 900);
    random_traffic(lines, 150);
    wait_quiet();
  endtask
endclass
