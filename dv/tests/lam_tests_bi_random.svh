// BACK-INVALIDATION, RANDOM TRAFFIC

// Every operation class mixed with READ_S and EVICT over a few lines of each
// slice. Twelve lines of each slice share one filter set (and one cache
// set), so READ_S recall other lines of the set, and four more lines sit in
// sets of their own. Hosts answer BIs after random delays, drop copies
// silently, evict them and read them now and then.
class bi_random_test extends lam_test;
  localparam int unsigned SharedLines = 12;
  localparam int unsigned OtherLines = 4;
  localparam int unsigned PerHost = 300;

  int unsigned weight_read_s = 25;
  int unsigned weight_evict = 8;
  int unsigned weight_flush = 2;
  line_t lines[$];

  // Lines that differ only in PA[27:16] share filter set PA[15:7].
  function void choose_lines();
    for (int s = 0; s < NUM_SLICES; s++) begin
      int unsigned base = $urandom_range(15);
      int unsigned set = $urandom_range(31);
      for (int i = 0; i < SharedLines; i++) lines.push_back(make_line(s, set, base + 16 * (i + 1), i % 2));
      for (int i = 0; i < OtherLines; i++) lines.push_back(make_line(s, (set + 1 + i) % 32, $urandom_range(4095), 0));
    end
  endfunction

  function lam_host_req_t flush_req(line_t line);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(line), '0, random_data());
    req.data[63:0] = 64'(LINE_BYTES * $urandom_range(2048, 1));
    return req;
  endfunction

  // READ_S and EVICT carry random etype, mask and data, which they ignore.
  function lam_host_req_t bi_req(lam_op_e op, line_t line);
    lam_host_req_t req = request(op, lam_etype_e'($urandom_range(15)), addr_of(line, $urandom_range(63)), random_mask(),
                                 random_data(), $urandom_range(15) == 0);
    return req;
  endfunction

  function void host_setup();
    foreach (env.hosts[h]) begin
      env.hosts[h].ack_delay_min = 1;
      env.hosts[h].ack_delay_max = $urandom_range(40, 1);
      env.hosts[h].bi_ready_permille = $urandom_range(1000, 600);
      env.hosts[h].drop_permille = 2;
      env.hosts[h].evict_permille = 5;
      env.hosts[h].cache_read_permille = 20;
    end
  endfunction

  function void send_traffic();
    int unsigned total = weight_read_s + weight_evict + weight_flush + 100;
    foreach (env.hosts[h]) begin
      for (int i = 0; i < PerHost; i++) begin
        line_t line = lines[$urandom_range(lines.size() - 1)];
        int unsigned pick = $urandom_range(total - 1);
        int unsigned gap = $urandom_range(gap_max);
        if (pick < weight_read_s) env.hosts[h].push(bi_req(OP_READ_S, line), gap, 1'b1, $urandom_range(3) == 0);
        else if (pick < weight_read_s + weight_evict) env.hosts[h].push(bi_req(OP_EVICT, line), gap, 1'b1, $urandom_range(1));
        else if (pick < weight_read_s + weight_evict + weight_flush) send(h, flush_req(line), gap);
        else send(h, random_req(line), gap);
      end
    end
  endfunction

  virtual task run();
    start(2);
    choose_lines();
    host_setup();
    backpressure(850, 850);
    env.mem.exokay_permille = 50;
    weight_other = 40;
    weight_error = 2;
    send_traffic();
    wait_quiet();
  endtask

  virtual function void report();
    env.sb.bi_report();
    check(!env.sb.bi || env.sb.grants > 0, "no READ_S was granted");
    check(!env.sb.bi || env.sb.bis_seen > 0, "no BI was sent");
    check(!env.sb.bi || env.sb.recall_bis > 0, "no recall BI was sent");
  endfunction
endclass

// As above with SLVERR on reads and writes, so that READ_S misses fail and
// their poison rewrites hold the filter set.
class bi_random_errors_test extends bi_random_test;
  virtual task run();
    start(2);
    choose_lines();
    host_setup();
    backpressure(900, 900);
    env.mem.read_err_permille = 50;
    env.mem.write_err_permille = 50;
    env.mem.exokay_permille = 50;
    weight_other = 40;
    weight_error = 2;
    send_traffic();
    wait_quiet();
  endtask
endclass

function automatic lam_test create_bi_random_test(string name);
  case (name)
    "bi_random": begin bi_random_test t = new(); return t; end
    "bi_random_errors": begin bi_random_errors_test t = new(); return t; end
    default: return null;
  endcase
endfunction
