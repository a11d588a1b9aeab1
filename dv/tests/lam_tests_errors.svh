// MEMORY ERRORS AND POISON

// Makes a line dirty, then fills its cache set from other lines so that it
// is chosen as victim and written back.
class lam_error_test extends lam_test;
  task automatic evict(line_t line, int unsigned first_index);
    line_t others[$];
    set_lines(others, slice_of(line), cache_set_of(line, cache_lines), 2 * CACHE_WAYS, first_index);
    foreach (others[i]) send(i % NUM_HOSTS, fetch_add_req(others[i], 0, 1));
    wait_quiet();
  endtask
endclass

// A fill answered with an error while seven more hosts wait on the line.
class fill_error_test extends lam_error_test;
  virtual task run();
    start();
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = make_line(variant % 2, 25, 1100 + variant);
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      env.mem.read_err_lines[line] = 1;
      foreach (env.hosts[h]) send(h, (h == 5) ? read_req(line) : fetch_add_req(line, h, h + 1));
      wait_quiet();
      send(0, read_req(line));
      wait_quiet();
      evict(line, 1200 + 40 * variant);
      send(1, read_req(line));
      send(2, fetch_add_req(line, 3, 3));
      wait_quiet();
    end
  endtask
endclass

// A READ miss answered with an error, with waiters of every class behind it.
class read_miss_error_test extends lam_error_test;
  virtual task run();
    start();
    for (int variant = 0; variant < 4; variant++) begin
      line_t line = make_line(variant % 2, 26, 1300 + variant);
      env.mem.read_err_lines[line] = 1;
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      send(0, read_req(line));
      for (int h = 1; h < NUM_HOSTS; h++) begin
        lam_host_req_t req = h % 3 == 0 ? fetch_add_req(line, h, 1) : h % 3 == 1 ? read_req(line)
                           : write_req(line, random_data(), random_mask());
        send(h, req, h);
      end
      wait_quiet();
      send(0, read_req(line));
      wait_quiet();
      send(1, write_req(line, random_data()));
      send(1, read_req(line));
      wait_quiet();
    end
  endtask
endclass

// A writeback answered with an error is sent again with poison.
class writeback_error_test extends lam_error_test;
  virtual task run();
    start();
    for (int variant = 0; variant < 2; variant++) begin
      line_t line = make_line(variant, 27, 1400);
      send(0, fetch_add_req(line, 1, 10));
      wait_quiet();
      env.mem.write_err_lines[line] = 1;
      evict(line, 1500);
      send(3, read_req(line));
      wait_quiet();
      send(4, fetch_add_req(line, 1, 1));
      wait_quiet();
    end
  endtask
endclass

// A partial WRITE that misses on a line poisoned in memory leaves it
// poisoned, and a full one clears it.
class partial_write_poisoned_test extends lam_error_test;
  virtual task run();
    start();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      line_t preloaded = make_line(slice, 28, 1600);
      line_t rewritten = make_line(slice, 28, 1601);

      env.mem.preload(preloaded, random_data(), 1'b1);
      send(0, write_req(preloaded, random_data(), 64'h0000_0000_0000_00FF));
      wait_quiet();
      send(1, read_req(preloaded));
      wait_quiet();

      env.mem.read_err_lines[rewritten] = 1;
      send(2, read_req(rewritten));
      wait_quiet();
      send(2, write_req(rewritten, random_data(), 64'h00FF_0000_0000_0000));
      wait_quiet();
      send(3, read_req(rewritten));
      wait_quiet();

      send(4, write_req(preloaded, random_data()));
      wait_quiet();
      send(5, read_req(preloaded));
      wait_quiet();
    end
  endtask
endclass

// The writeback of a victim fails while WRITEs to it and to another line
// miss behind it. The held write must not take the other's data, and the
// reissue must not wait behind the held write.
class writeback_error_write_queued_test extends lam_error_test;
  virtual task run();
    start();
    for (int offset = 0; offset <= 10; offset++) begin
      int unsigned slice = offset % 2;
      line_t lines[$];
      line_t other = make_line(slice, 30, 1700 + offset);
      set_lines(lines, slice, 29, CACHE_WAYS + 1, 1800 + 16 * offset);
      for (int i = 0; i < CACHE_WAYS; i++) send(i, fetch_add_req(lines[i], i, 2));
      wait_quiet();
      for (int i = 0; i < CACHE_WAYS; i++) env.mem.write_err_lines[lines[i]] = 1;
      send(0, fetch_add_req(lines[CACHE_WAYS], 0, 1));
      for (int i = 1; i < CACHE_WAYS; i++) send(i, write_req(lines[i], random_data(), random_mask()), offset);
      send(0, write_req(lines[0], random_data(), random_mask()), offset);
      send(0, write_req(other, random_data(), random_mask()), 0);
      wait_quiet();
      for (int i = 0; i < CACHE_WAYS; i++) env.mem.write_err_lines.delete(lines[i]);
      for (int i = 0; i <= CACHE_WAYS; i++) send(i % NUM_HOSTS, read_req(lines[i]));
      send(7, read_req(other));
      wait_quiet();
    end
  endtask
endclass

// Many READ misses answered with errors in consecutive cycles, with other
// writes in flight, each needing a poison rewrite.
class read_errors_back_to_back_test extends lam_error_test;
  virtual task run();
    line_t failing[$];
    line_t busy[$];
    start();
    env.mem.latency_min = 40;
    env.mem.latency_max = 40;
    for (int i = 0; i < 96; i++) begin
      line_t line = make_line(0, i % 32, 2000 + i / 32);
      failing.push_back(line);
      env.mem.read_err_lines[line] = 1;
    end
    set_lines(busy, 0, 31, 24, 2100);
    foreach (busy[i]) send(i % NUM_HOSTS, fetch_add_req(busy[i], 0, 1));
    foreach (failing[i]) send(i % NUM_HOSTS, read_req(failing[i]));
    foreach (busy[i]) send(i % NUM_HOSTS, write_req(busy[(i + 5) % busy.size()], random_data(), random_mask()));
    wait_quiet();
    foreach (failing[i]) send(i % NUM_HOSTS, read_req(failing[i]));
    wait_quiet();
  endtask
endclass

// A writeback that fails on both attempts puts its slice in containment:
// every later read return of that slice is taken as poisoned until reset.
class persistent_write_errors_test extends lam_error_test;
  virtual task run();
    line_t line = make_line(0, 3, 2200);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] count;

    start();
    for (int i = 0; i < 5; i++) send(i, fetch_add_req(line, i, i + 1));
    wait_quiet();
    env.mem.write_err_lines[line] = -1;
    evict(line, 2300);
    for (int i = 0; i < 8; i++) send(i, read_req(make_line(i % 2, 4, 2400 + i)));
    send(0, read_req(line));
    wait_quiet();

    read_reg(REG_STATUS, status);
    check(status[8] && !status[9], $sformatf("STATUS 0x%0h after a double writeback failure in slice 0", status));
    read_counter(0, 16, count);
    check(count == 1, $sformatf("containment counter of slice 0 reads %0d", count));

    env.mem.write_err_lines.delete(line);
    env.reset();
    start();
    read_reg(REG_STATUS, status);
    check(!status[8], $sformatf("STATUS 0x%0h after reset, containment still shown", status));
    for (int i = 0; i < 8; i++) send(i, read_req(make_line(0, 5, 2500 + i)));
    send(0, read_req(line));
    wait_quiet();
  endtask
endclass
