// MAIN PATH

class smoke_test extends lam_test;
  virtual task run();
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t line = make_line(s, 3, 1);
      send(0, write_req(line, random_data()));
      send(0, read_req(line));
      send(1, fetch_add_req(line, 2, 5));
      send(1, fetch_add_req(line, 2, 7));
      send(2, write_req(line, random_data(), 64'h0000_00FF_0000_FF00));
      send(3, read_req(line));
      send(4, read_req(make_line(s, 4, 2)));
      send(5, fetch_add_req(make_line(s, 5, 3), 1, 64'hFFFF_FFFF_FFFF_FFFF, ET_U64));
      send(6, fetch_add_req(make_line(s, 5, 3), 3, 32'h8000_0001, ET_S32));
    end
    wait_quiet();
  endtask
endclass

// Reads and masked writes over a few lines per set, with backpressure.
class read_write_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < 48; i++) lines.push_back(make_line(s, i % 8, i));
    end
    backpressure(700, 800);
    weight_fetch_add = 0;
    random_traffic(lines, 200);
    wait_quiet();
  endtask
endclass

// FETCH_ADD of every integer width that is built now, hits and misses on both slices.
class fetch_add_test extends lam_test;
  virtual task run();
    lam_etype_e types[] = '{ET_S64, ET_U64, ET_S32, ET_U32};
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      foreach (types[t]) begin
        line_t line = make_line(s, t, 100 + t);
        for (int i = 0; i < 12; i++) begin
          send(i % NUM_HOSTS, fetch_add_req(line, i % 4, {$urandom, $urandom}, types[t]), i % 3);
        end
      end
    end
    wait_quiet();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < 64; i++) begin
        send(i % NUM_HOSTS, fetch_add_req(make_line(s, i % 32, 200 + i), $urandom_range(7), {$urandom, $urandom},
                                          types[i % 4]), $urandom_range(4));
      end
    end
    wait_quiet();
  endtask
endclass

// Random mix of the operations built now over lines spread across the cache.
class random_mix_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start(2);
    for (int i = 0; i < 400; i++) lines.push_back(make_line($urandom_range(1), $urandom_range(31), $urandom_range(40), $urandom_range(1)));
    backpressure(850, 850);
    env.mem.exokay_permille = 50;
    weight_error = 3;
    random_traffic(lines, 250);
    wait_quiet();
  endtask
endclass

// Tags reused while outstanding: the port holds the later request until the
// earlier response is taken, and responses are matched by tag.
class tag_reuse_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int i = 0; i < 16; i++) lines.push_back(make_line(i % 2, i, 300 + i));
    backpressure(600, 900);
    foreach (env.hosts[h]) begin
      for (int i = 0; i < 100; i++) send_tagged(h, random_req(lines[$urandom_range(lines.size() - 1)]),
                                                TAG_W'($urandom_range(2)), $urandom_range(1));
    end
    wait_quiet();
  endtask
endclass

// More lines per cache set than ways, so dirty lines are evicted and
// written back, then fetched again.
class eviction_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int set = 4; set < 7; set++) set_lines(lines, s, set, 2 * CACHE_WAYS + 4, 1000);
    end
    weight_read = 20;
    weight_write = 20;
    weight_fetch_add = 60;
    backpressure(900, 900);
    for (int round = 0; round < 3; round++) begin
      foreach (lines[i]) send(i % NUM_HOSTS, fetch_add_req(lines[i], round, 1 + round), $urandom_range(2));
      random_traffic(lines, 40);
      wait_quiet();
    end
  endtask
endclass

// Long waiter lists: every host on a few lines, misses and hits mixed.
class waiters_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int i = 0; i < 4; i++) lines.push_back(make_line(i % 2, 9, 500 + i));
    gap_max = 0;
    backpressure(950, 950);
    random_traffic(lines, 60);
    wait_quiet();
    backpressure(400, 700);
    gap_max = 1;
    random_traffic(lines, 60);
    wait_quiet();
  endtask
endclass
