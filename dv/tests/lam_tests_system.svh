// EXTENTS, FLOW CONTROL, RESET AND REGISTERS

// Every error status, alone and together, on both slices.
class request_errors_test extends lam_test;
  virtual task run();
    start(1);
    env.set_extent(1, 8'b0101_0101, 1'b1);
    env.set_extent(2, 8'hFF, 1'b0);
    for (int s = 0; s < NUM_SLICES; s++) begin
      line_t open_line = make_line(s, 1, 2600, 0);
      line_t half_line = make_line(s, 1, 2600, 1);
      line_t plain_line = make_line(s, 1, 2600, 2);
      line_t closed_line = make_line(s, 1, 2600, 3);
      foreach (env.hosts[h]) begin
        for (int i = 0; i < 6; i++) send(h, error_req(open_line));
        send(h, read_req(half_line));
        send(h, fetch_add_req(half_line, h, 1));
        send(h, read_req(plain_line));
        send(h, write_req(plain_line, random_data(), random_mask()));
        send(h, fetch_add_req(plain_line, h, 1));
        send(h, read_req(closed_line));
        send(h, error_req(closed_line));
        send(h, error_req(half_line));
      end
      wait_quiet();
    end
  endtask
endclass

// Host masks and atomics enables change under traffic. What each request
// saw follows from its trace position against the end of the APB write.
class extent_revoke_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start(2);
    for (int i = 0; i < 32; i++) lines.push_back(make_line(i % 2, i, 2700 + i, 1));
    weight_error = 2;
    backpressure(900, 900);
    random_traffic(lines, 200);
    for (int change = 0; change < 12; change++) begin
      wait_cycles($urandom_range(200, 50));
      env.set_extent(1, change == 11 ? 8'h00 : 8'($urandom), change == 11 ? 1'b0 : 1'($urandom));
    end
    wait_quiet();
    env.set_extent(1, 8'hFF, 1'b1);
    random_traffic(lines, 20);
    wait_quiet();
  endtask
endclass

// More lines locked at once than their lock candidates hold, and more than
// the whole table holds, so requests are held and intake must wait for a
// lock entry.
class lock_table_full_test extends lam_test;
  localparam int unsigned LockFull = 9;

  virtual task run();
    line_t crowded[$];
    line_t many[$];
    line_t fillers[$];
    line_t blocked[$];
    line_t sharing[$];
    line_t lines[$];
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] opening;
    logic [APB_DATA_W-1:0] closing;

    // lines that share the rows of ways 0 to 6, so they compete for seven
    // entries and a row of way 7 each
    start();
    crowded.push_back(make_line(0, 5, 2800));
    for (int choice = 1; crowded.size() < 24; choice++)
      crowded.push_back(lock_neighbour(crowded[0], LOCK_TABLE_WAYS - 1, choice));
    lock_fillers(make_line(0, 9, 3400), fillers, blocked);
    sharing.push_back(blocked[0]);
    for (int choice = 1; choice < 64; choice++)
      sharing.push_back(lock_neighbour(blocked[0], LOCK_TABLE_WAYS - 1, choice));
    lines = {crowded, sharing};
    open_extents_of(lines);

    foreach (crowded[i]) send(i % NUM_HOSTS, i % 3 ? read_req(crowded[i]) : fetch_add_req(crowded[i], 0, 1));
    foreach (crowded[i]) send((i + 3) % NUM_HOSTS, read_req(crowded[i]));
    wait_quiet();

    // slow memory keeps every miss, and its lock, in flight
    write_reg(counter_addr(0, LockFull), 0);
    env.mem.latency_min = 400;
    env.mem.latency_max = 420;
    for (int i = 0; i < 8 * 24; i++) many.push_back(make_line(0, i % 32, 3000 + i / 32));
    foreach (many[i]) send(i % NUM_HOSTS, read_req(many[i]));
    wait_quiet();

    // Seven slow misses take ways 0 to 6 of a target's candidates, and the
    // four lines that share every candidate then come from four hosts in
    // one cycle. The arbiter sees occupancy one cycle old, so more than one
    // of them passes it for the last free entry and intake must wait.
    read_counter(0, LockFull, opening);
    for (int i = 0; i < LOCK_TABLE_WAYS - 1; i++) send(i, read_req(fillers[i]));
    wait_cycles(200);
    send(0, read_req(blocked[0]));
    send(1, read_req(fillers[LOCK_TABLE_WAYS - 1]));
    send(2, read_req(blocked[1]));
    send(3, read_req(blocked[2]));
    wait_quiet();
    read_counter(0, LockFull, closing);
    $display("lock_full counter of slice 0: %0d cycles for four lines with one free entry", closing - opening);
    check(closing != opening, "four lines sharing one free lock entry were taken in and intake never waited");

    // eight hosts send the 64 lines that share the rows of ways 0 to 6 back
    // to back, 23 entries in all
    foreach (sharing[i]) send(i % NUM_HOSTS, read_req(sharing[i]));
    wait_quiet();
    env.mem.latency_min = 27;
    env.mem.latency_max = 50;
    read_counter(0, LockFull, count);
    $display("lock_full counter of slice 0: %0d cycles", count);
    check(count > 0, "192 lines locked at once and the lock table never reported full");
  endtask
endclass

// Hosts that stop taking responses fill only their own entries, and a host
// with its reserve free still gets through while the shared entries are
// taken. A stalled host reaches its cap of entries in a slice, and with the
// port's queues ahead of the grant and behind the slice it has at most 108
// requests accepted and unanswered there.
class host_cap_test extends lam_test;
  virtual task run();
    line_t hot[$];
    line_t own[$];
    start();
    for (int i = 0; i < 8; i++) hot.push_back(make_line(0, i, 3200));
    for (int i = 0; i < 2; i++) own.push_back(make_line(0, 8 + i, 3200));
    foreach (hot[i]) send(i, fetch_add_req(hot[i]));
    foreach (own[i]) send(i, fetch_add_req(own[i]));
    wait_quiet();

    for (int h = 0; h < NUM_HOSTS - 1; h++) begin
      env.hosts[h].rsp_stopped = 1'b1;
      for (int i = 0; i < 110; i++) send(h, read_req(hot[i % hot.size()]));
    end
    wait_cycles(1500);
    for (int i = 0; i < HOST_RESERVE; i++) send(NUM_HOSTS - 1, read_req(own[i % own.size()]));
    wait_cycles(300);
    check(env.hosts[NUM_HOSTS - 1].idle() && env.sb.outstanding[NUM_HOSTS-1].size() == 0,
          "the last host did not get its reserved entries while the others held theirs");
    foreach (env.hosts[h]) env.hosts[h].rsp_stopped = 1'b0;
    wait_quiet();

    env.sb.max_in_use[0][0] = 0;
    env.hosts[0].rsp_stopped = 1'b1;
    for (int i = 0; i < 120; i++) send(0, read_req(hot[i % hot.size()]));
    for (int i = 0; i < 8; i++) send(0, read_req(make_line(1, i, 3300)));
    wait_cycles(1500);
    $display("host 0 has at most %0d requests accepted and unanswered in slice 0", env.sb.max_in_use[0][0]);
    check(env.sb.max_in_use[0][0] >= HOST_CAP && env.sb.max_in_use[0][0] <= env.sb.HostOpenLimit,
          $sformatf("host 0 alone had at most %0d requests unanswered in slice 0, expected %0d to %0d",
                    env.sb.max_in_use[0][0], HOST_CAP, env.sb.HostOpenLimit));
    env.hosts[0].rsp_stopped = 1'b0;
    wait_quiet();
  endtask
endclass

// One host stops taking responses while the others run. They must finish.
class response_stall_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int i = 0; i < 32; i++) lines.push_back(make_line(i % 2, i, 3400 + i % 4));
    env.hosts[3].rsp_stopped = 1'b1;
    random_traffic(lines, 100);
    wait_cycles(2500);
    foreach (env.hosts[h]) begin
      if (h == 3) continue;
      check(env.hosts[h].idle() && env.sb.outstanding[h].size() == 0,
            $sformatf("host %0d did not finish while host 3 held its responses", h));
    end
    env.hosts[3].rsp_stopped = 1'b0;
    wait_quiet();
  endtask
endclass

// Reset in mid-traffic, then requests waiting on every port as the clear
// ends: each is accepted in the first cycle that its port is ready.
class reset_traffic_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start(2);
    for (int i = 0; i < 64; i++) lines.push_back(make_line(i % 2, i % 32, 3500 + i, i % 2));
    weight_error = 2;
    for (int round = 0; round < 2; round++) begin
      backpressure(round == 1 ? 600 : 950, 900);
      random_traffic(lines, 150);
      wait_cycles($urandom_range(900, 300));
      env.reset($urandom_range(20, 2));

      foreach (env.hosts[h]) send(h, h % 2 ? read_req(lines[h]) : fetch_add_req(lines[h], h, 1));
      fork
        env.set_extent(0, 8'hFF, 1'b1);
      join_none
      env.wait_ready();
      foreach (env.hosts[h]) begin
        check(env.hosts[h].first_accept_cycle == env.hosts[h].first_ready_cycle,
              $sformatf("host %0d: request waiting at reset end accepted at %0d, ready at %0d", h,
                        env.hosts[h].first_accept_cycle, env.hosts[h].first_ready_cycle));
      end
      wait fork;
      env.set_extent(1, 8'hFF, 1'b1);
      wait_quiet();
    end
    random_traffic(lines, 50);
    wait_quiet();
  endtask
endclass

// Register map, error log, interrupt and counters.
class registers_test extends lam_test;
  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value, string name);
    logic [APB_DATA_W-1:0] data;
    read_reg(addr, data);
    check(data === value, $sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", name, addr, data, value));
  endtask

  task automatic expect_unmapped(logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] data;
    env.apb.read(addr, data, 1'b1);
    check(data == 0, $sformatf("unmapped 0x%04h reads 0x%08h", addr, data));
    env.apb.write(addr, '1, 1'b1);
  endtask

  virtual task run();
    lam_host_req_t errors[3];
    line_t lines[$];
    logic [APB_DATA_W-1:0] build;
    logic [APB_DATA_W-1:0] id;

    start();

    // identity and status
    // ID of version 1.2
    id = 32'h4C41_4D12;
    build = {16'(cache_lines), 10'b0, 1'(lam_cfg_pkg::LAM_PAIR), 1'(back_invalidation), 1'(env.sb.cas128),
             1'(env.sb.ecc), 1'(env.sb.half), 1'(env.sb.combine)};
    expect_reg(REG_ID, id, "ID");
    expect_reg(REG_BUILD, build, "BUILD");
    expect_reg(REG_STATUS, 32'h1, "STATUS");
    write_reg(REG_ID, 32'h0);
    expect_reg(REG_ID, id, "ID after a write");
    expect_unmapped(16'h000C);
    expect_unmapped(16'h0028);
    expect_unmapped(16'h01A0);
    expect_unmapped(16'h0268);
    expect_unmapped(16'h02E8);
    expect_unmapped(16'h02FC);
    expect_unmapped(16'h7FFC);

    // back-invalidation registers, which read 0 and ignore writes without LAM_BI
    expect_reg(REG_BI_TIMEOUT, back_invalidation ? 32'(BI_TIMEOUT_RESET) : 32'h0, "BI_TIMEOUT");
    expect_reg(REG_BI_UNRESP, 32'h0, "BI_UNRESP");
    write_reg(REG_BI_TIMEOUT, 32'hFFFF_0123);
    expect_reg(REG_BI_TIMEOUT, back_invalidation ? 32'h0123 : 32'h0, "BI_TIMEOUT after a write");
    write_reg(REG_BI_TIMEOUT, 32'(BI_TIMEOUT_RESET));
    write_reg(REG_BI_UNRESP, 32'hFF);
    expect_reg(REG_BI_UNRESP, 32'h0, "BI_UNRESP after a write");
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
    expect_reg(REG_IRQ_ENABLE, back_invalidation ? 32'h3FF : 32'hFF, "IRQ_ENABLE with every class");
    write_reg(REG_IRQ_ENABLE, 32'h0);
    for (int s = 0; s < NUM_SLICES; s++) begin
      write_reg(counter_addr(s, 17), 32'h55);
      expect_reg(counter_addr(s, 17), back_invalidation ? 32'h55 : 32'h0, $sformatf("COUNTER %0d 17 after a write", s));
      write_reg(counter_addr(s, 17), 32'h0);
      for (int i = 22; i < 26; i++) begin
        write_reg(counter_addr(s, i), 32'h66 + i);
        expect_reg(counter_addr(s, i), lam_cfg_pkg::LAM_PAIR ? 32'h66 + i : 32'h0,
                   $sformatf("COUNTER %0d %0d after a write", s, i));
        write_reg(counter_addr(s, i), 32'h0);
      end
    end

    // extent window
    env.set_extent(7, 8'hA5, 1'b1);
    expect_reg(REG_EXTENT + 16'(4 * 7), 32'h1A5, "EXTENT 7");
    write_reg(REG_EXTENT + 16'(4 * 8), 32'hFFFF_FFFF);
    expect_reg(REG_EXTENT + 16'(4 * 8), 32'h1FF, "EXTENT 8");
    env.set_extent(8, 8'h00, 1'b0);

    // one error of each request class, then the log, status and interrupt
    errors[0] = read_req(make_line(0, 1, 3600));
    errors[0].addr[45] = 1'b1;
    errors[1] = read_req(make_line(1, 1, 3600, 9));
    errors[2] = fetch_add_req(make_line(0, 1, 3601), 1, 1, ET_S64);
    errors[2].addr[1:0] = 2'b10;
    foreach (errors[i]) begin
      send(2 + i, errors[i]);
      wait_quiet();
    end
    expect_reg(REG_IRQ_STATUS, 32'h7, "IRQ_STATUS");
    check(!env.ctl.irq, "irq high with every class disabled");
    foreach (errors[i]) begin
      logic [APB_ADDR_W-1:0] log = REG_ERR_LOG + 16'(16 * i);
      expect_reg(log, 32'h1, $sformatf("ERR_LOG %0d VALID", i));
      expect_reg(log + 4, 32'(2 + i), $sformatf("ERR_LOG %0d HOST", i));
      expect_reg(log + 8, errors[i].addr[31:0], $sformatf("ERR_LOG %0d ADDR_LO", i));
      expect_reg(log + 12, 32'(errors[i].addr[51:32]), $sformatf("ERR_LOG %0d ADDR_HI", i));
    end
    write_reg(REG_IRQ_ENABLE, 32'h2);
    expect_reg(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE");
    wait_cycles(4);
    check(env.ctl.irq, "irq low with an access error pending and enabled");
    write_reg(REG_IRQ_STATUS, 32'h2);
    wait_cycles(4);
    check(!env.ctl.irq, "irq high after its status bit was cleared");
    expect_reg(REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after clearing bit 1");
    write_reg(REG_ERR_LOG, 32'h1);
    expect_reg(REG_ERR_LOG, 32'h0, "ERR_LOG 0 VALID after clearing");
    write_reg(REG_IRQ_STATUS, 32'h3FF);
    write_reg(REG_IRQ_ENABLE, 32'h0);

    // counters against the trace, after clearing them
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < NUM_EVENTS; i++) write_reg(counter_addr(s, i), 0);
    end
    write_reg(counter_addr(1, 4), 32'h1234_5678);
    expect_reg(counter_addr(1, 4), 32'h1234_5678, "COUNTER 1 4 after a write");
    write_reg(counter_addr(1, 4), 0);
    env.sb.clear_counts();
    for (int i = 0; i < 64; i++) lines.push_back(make_line(i % 2, i % 32, 3700 + i / 32));
    weight_error = 5;
    env.mem.read_err_permille = 20;
    env.mem.write_err_permille = 20;
    random_traffic(lines, 100);
    wait_quiet();
    env.mem.read_err_permille = 0;
    env.mem.write_err_permille = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      expect_reg(counter_addr(s, 0), 32'(env.sb.op_records[s]), $sformatf("slice %0d request counter", s));
      expect_reg(counter_addr(s, 1), 32'(env.sb.status_records[s][ST_DECODE_ERR]), $sformatf("slice %0d decode_err counter", s));
      expect_reg(counter_addr(s, 2), 32'(env.sb.status_records[s][ST_ACCESS_ERR]), $sformatf("slice %0d access_err counter", s));
      expect_reg(counter_addr(s, 3), 32'(env.sb.status_records[s][ST_REQUEST_ERR]), $sformatf("slice %0d request_err counter", s));
      expect_reg(counter_addr(s, 4), 32'(env.sb.hit_records[s]), $sformatf("slice %0d hit counter", s));
      expect_reg(counter_addr(s, 5), 32'(env.sb.miss_records[s]), $sformatf("slice %0d miss counter", s));
      expect_reg(counter_addr(s, 7), 32'(env.sb.kind_records[s][TR_WRITEBACK] + env.sb.kind_records[s][TR_POISON_WB]),
                 $sformatf("slice %0d writeback counter", s));
      expect_reg(counter_addr(s, 8), 32'(env.sb.kind_records[s][TR_FOLD]), $sformatf("slice %0d fold counter", s));
      expect_reg(counter_addr(s, 13), 32'(env.sb.read_errors[s]), $sformatf("slice %0d mem_read_err counter", s));
      expect_reg(counter_addr(s, 14), 32'(env.sb.write_miss_errors[s]), $sformatf("slice %0d mem_write_err counter", s));
      expect_reg(counter_addr(s, 15), 32'(env.sb.writeback_errors[s]), $sformatf("slice %0d writeback_err counter", s));
      expect_reg(counter_addr(s, 16), 32'(env.sb.contained[s]), $sformatf("slice %0d contained counter", s));
      for (int i = 22; i < 26; i++) expect_reg(counter_addr(s, i), 0, $sformatf("slice %0d pair counter %0d", s, i));
      expect_reg(s ? REG_FFLAGS1 : REG_FFLAGS0, 32'(lam_model_fflags(s)), $sformatf("FFLAGS%0d", s));
    end
  endtask
endclass
