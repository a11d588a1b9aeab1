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


// CHECKER CASES
// Hand-made sequences of records, BIs and BI_ACKs fed to a scoreboard of
// the test's own, each case with the number of failures it must give. The
// engine takes no part, and the reference model is reloaded afterwards by
// a reset.
class bi_checker_test extends lam_test;
  localparam int unsigned BiAckGapCycles = 16;

  lam_scoreboard sb;
  longint unsigned now;
  logic [TAG_W-1:0] next_tag = '0;
  logic [SEQ_W-1:0] next_seq = '0;

  function void fresh();
    sb = new(env.sb.combine, env.sb.half, env.sb.ecc, env.sb.cas128);
    sb.sample_ports = 1'b0;
    sb.errors_expected = 1'b1;
    sb.reset();
    lam_model_set_extent(0, 'hFF, 1);
    now = 1000;
  endfunction

  // The actions of cycle now come before its step, as at an edge.
  function void advance(int unsigned cycles = 1);
    repeat (cycles) begin
      sb.step(now);
      now++;
    end
  endfunction

  function logic [TAG_W-1:0] accept(int unsigned host, lam_op_e op, line_t line);
    lam_host_req_t req = request(op, ET_U64, addr_of(line));
    req.tag = next_tag++;
    sb.cycle = now;
    sb.accept(host, req, now);
    return req.tag;
  endfunction

  function void record(int unsigned host, logic [TAG_W-1:0] tag, lam_op_e op, line_t line, bit grant = 1'b0);
    lam_trace_t rec = '0;
    rec.kind = TR_OP;
    rec.host = HOST_W'(host);
    rec.tag = tag;
    rec.op = op;
    rec.etype = ET_U64;
    rec.line = line;
    rec.seq = next_seq++;
    rec.status = ST_OK;
    rec.grant = grant;
    sb.cycle = now;
    sb.trace(slice_of(line), rec, now);
  endfunction

  function void respond(int unsigned host, logic [TAG_W-1:0] tag, bit grant = 1'b0);
    lam_host_rsp_t rsp = '0;
    rsp.tag = tag;
    rsp.grant = grant;
    sb.cycle = now;
    sb.response(host, rsp, now, now);
  endfunction

  function lam_bi_port_t idle_port();
    lam_bi_port_t port = '0;
    port.ack_ready = '1;
    return port;
  endfunction

  function lam_bi_t bi_msg(line_t line, bit recall, int unsigned index);
    lam_bi_t msg;
    msg.line = line;
    msg.id.slice = line[0];
    msg.id.recall = recall;
    msg.id.index = LOCK_IDX_W'(index);
    msg.id.gen = 1'b0;
    return msg;
  endfunction

  // BI first valid and taken in this cycle
  function void send_bi(int unsigned host, line_t line, bit recall = 1'b0, int unsigned index = 5, bit take = 1'b1);
    lam_bi_port_t port = idle_port();
    port.valid[host] = 1'b1;
    port.ready[host] = take;
    port.bis[host] = bi_msg(line, recall, index);
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  function void send_ack(int unsigned host, line_t line, bit recall = 1'b0, int unsigned index = 5);
    lam_bi_port_t port = idle_port();
    port.ack_valid[host] = 1'b1;
    port.acks[host].id = bi_msg(line, recall, index).id;
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  function void read_unresp(logic [NUM_HOSTS-1:0] hosts);
    lam_bi_port_t port = idle_port();
    port.psel = 1'b1;
    port.penable = 1'b1;
    port.pready = 1'b1;
    port.paddr = REG_BI_UNRESP;
    port.prdata = APB_DATA_W'(hosts);
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  // the setup cycle of the write
  function void clear_unresp(logic [NUM_HOSTS-1:0] hosts);
    lam_bi_port_t port = idle_port();
    port.psel = 1'b1;
    port.pwrite = 1'b1;
    port.paddr = REG_BI_UNRESP;
    port.pwdata = APB_DATA_W'(hosts);
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  // the setup cycle of a register write
  function void write_setup(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    lam_bi_port_t port = idle_port();
    port.psel = 1'b1;
    port.pwrite = 1'b1;
    port.paddr = addr;
    port.pwdata = data;
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  function void write_done(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    lam_bi_port_t port = idle_port();
    port.psel = 1'b1;
    port.penable = 1'b1;
    port.pready = 1'b1;
    port.pwrite = 1'b1;
    port.paddr = addr;
    port.pwdata = data;
    sb.cycle = now;
    sb.bi_ports(port);
  endfunction

  // A READ_S of host 4 answered with grant 0 while an extent write with the
  // given mask is in progress, after one that gave every host.
  function void refused_during_extent_write(line_t line, logic [NUM_HOSTS-1:0] mask);
    logic [TAG_W-1:0] tag;
    write_setup(REG_EXTENT, APB_DATA_W'({1'b1, 8'hFF}));
    advance();
    write_done(REG_EXTENT, APB_DATA_W'({1'b1, 8'hFF}));
    advance(4);
    write_setup(REG_EXTENT, APB_DATA_W'({1'b1, mask}));
    advance();
    tag = accept(4, OP_READ_S, line);
    advance(4);
    record(4, tag, OP_READ_S, line);
    advance(2);
    respond(4, tag);
    advance(4);
    write_done(REG_EXTENT, APB_DATA_W'({1'b1, mask}));
    advance(10);
  endfunction

  // Host 1 holds two lines and takes the BI of a WRITE of the first, which
  // it never answers. A WRITE of the second, recorded when the first BI may
  // have timed out, sent host 1 no BI. A BI_UNRESP read that shows host 1
  // (value 1) excuses it, and one that shows it unmarked later fails it.
  function void change_while_maybe_marked(line_t first, line_t second, bit marked);
    logic [TAG_W-1:0] tag, tag_w;
    write_setup(REG_BI_TIMEOUT, 100);
    advance();
    tag = accept(1, OP_READ_S, first);
    advance(4);
    record(1, tag, OP_READ_S, first, 1'b1);
    respond(1, tag, 1'b1);
    tag = accept(1, OP_READ_S, second);
    advance(4);
    record(1, tag, OP_READ_S, second, 1'b1);
    respond(1, tag, 1'b1);
    tag_w = accept(2, OP_WRITE, first);
    advance(6);
    send_bi(1, first);
    advance(100);
    tag = accept(3, OP_WRITE, second);
    advance(4);
    if (marked) read_unresp(8'h02);
    advance();
    record(3, tag, OP_WRITE, second);
    respond(3, tag);
    advance();
    if (!marked) read_unresp(8'h00);
    advance(10);
    record(2, tag_w, OP_WRITE, first);
    respond(2, tag_w);
    advance(2);
  endfunction

  // A WRITE of the line that sends host 1 a BI, answered in time.
  function void write_with_bi(line_t line, int unsigned write_host);
    logic [TAG_W-1:0] tag;
    tag = accept(write_host, OP_WRITE, line);
    advance(6);
    send_bi(1, line);
    advance(3);
    send_ack(1, line);
    advance(BiAckGapCycles);
    record(write_host, tag, OP_WRITE, line);
    respond(write_host, tag);
    advance(10);
  endfunction

  function void expect_failures(string name, int unsigned count);
    sb.final_check();
    check(sb.errors == count, $sformatf("checker case %s: %0d failures, expected %0d", name, sb.errors, count));
    $display("checker case %s: %0d failures, expected %0d", name, sb.errors, count);
  endfunction

  // Host 1 holds the line, host 2 writes it, host 1 answers the BI, and
  // the WRITE is recorded gap cycles after the BI_ACK.
  function void write_after_ack(line_t line, int unsigned gap);
    logic [TAG_W-1:0] read_tag, write_tag;
    read_tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, read_tag, OP_READ_S, line, 1'b1);
    advance(2);
    respond(1, read_tag, 1'b1);
    write_tag = accept(2, OP_WRITE, line);
    advance(6);
    send_bi(1, line);
    advance(3);
    send_ack(1, line);
    advance(gap);
    record(2, write_tag, OP_WRITE, line);
    advance(2);
    respond(2, write_tag);
    advance(10);
  endfunction

  virtual task run();
    line_t line = make_line(0, 3, 77);
    line_t neighbour = make_line(0, 3, 77 + 16);
    logic [TAG_W-1:0] tag, other_tag, tag_w;
    if (!env.sb.bi) begin
      $display("bi_checker: the build has no back-invalidation, so no case runs");
      return;
    end

    fresh();
    write_after_ack(line, BiAckGapCycles);
    expect_failures("change 16 cycles after the BI_ACK", 0);

    fresh();
    write_after_ack(line, BiAckGapCycles - 1);
    expect_failures("change 15 cycles after the BI_ACK", 1);

    // The next owner's BI comes before the WRITE's record and before the
    // grant record of the READ_S between them.
    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    tag_w = accept(2, OP_WRITE, line);
    tag = accept(1, OP_READ_S, line);
    other_tag = accept(3, OP_WRITE, line);
    advance(6);
    send_bi(1, line, 1'b0, 5);
    advance(3);
    send_ack(1, line, 1'b0, 5);
    advance(BiAckGapCycles - 3);
    send_bi(1, line, 1'b0, 9);
    advance(3);
    record(2, tag_w, OP_WRITE, line);
    respond(2, tag_w);
    advance();
    send_ack(1, line, 1'b0, 9);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(20);
    record(3, other_tag, OP_WRITE, line);
    respond(3, other_tag);
    advance(10);
    expect_failures("later owner's BI ahead of a change's record", 0);

    fresh();
    send_bi(3, line);
    advance(9);
    send_ack(3, line);
    advance(2);
    expect_failures("BI to a host that never held the line", 1);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    other_tag = accept(2, OP_FETCH_ADD, line);
    advance(30);
    record(2, other_tag, OP_FETCH_ADD, line);
    respond(2, other_tag);
    advance(10);
    expect_failures("change with a holder and no BI", 1);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(2);
    send_bi(1, line);
    advance(3);
    send_ack(1, line);
    advance();
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(10);
    expect_failures("BI four cycles ahead of its holder's grant record", 0);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(2);
    send_bi(1, line);
    advance(3);
    send_ack(1, line);
    advance(2);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(10);
    expect_failures("BI five cycles ahead of its holder's grant record", 1);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    send_bi(1, line, 1'b1, 2);
    advance(3);
    send_ack(1, line, 1'b1, 2);
    advance(20);
    send_bi(1, line, 1'b1, 3);
    advance(3);
    send_ack(1, line, 1'b1, 3);
    advance(10);
    expect_failures("recall BI after the host's last recall ended", 1);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    send_bi(1, line, 1'b0, 5);
    advance(3);
    send_bi(1, line, 1'b0, 6);
    advance(3);
    send_ack(1, line, 1'b0, 5);
    send_ack(1, line, 1'b0, 6);
    advance(10);
    expect_failures("second BI of a line pending for one host", 1);

    fresh();
    tag = accept(4, OP_READ_S, line);
    advance(4);
    record(4, tag, OP_READ_S, line);
    advance(2);
    respond(4, tag);
    advance(10);
    expect_failures("grant 0 with the filter set free", 1);

    fresh();
    other_tag = accept(5, OP_WRITE, neighbour);
    tag = accept(4, OP_READ_S, line);
    advance(4);
    record(4, tag, OP_READ_S, line);
    advance(2);
    respond(4, tag);
    record(5, other_tag, OP_WRITE, neighbour);
    respond(5, other_tag);
    advance(10);
    expect_failures("grant 0 with another line of the filter set open", 0);

    // A holder that got no BI is not taken as timed out, however late the
    // change's record.
    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    other_tag = accept(2, OP_WRITE, line);
    advance(BI_TIMEOUT_RESET + 40);
    record(2, other_tag, OP_WRITE, line);
    respond(2, other_tag);
    advance(10);
    expect_failures("change with a holder and no BI, after a timeout's time", 1);

    // An unanswered BI excuses its holder only once it could have timed out.
    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    other_tag = accept(2, OP_WRITE, line);
    advance(6);
    send_bi(1, line);
    advance(BI_TIMEOUT_RESET - 20);
    record(2, other_tag, OP_WRITE, line);
    respond(2, other_tag);
    advance(10);
    expect_failures("change before its holder's BI could time out", 1);

    fresh();
    change_while_maybe_marked(line, neighbour, 1'b1);
    expect_failures("holder with no BI, host marked by the record", 0);

    fresh();
    change_while_maybe_marked(line, neighbour, 1'b0);
    expect_failures("holder with no BI, BI_UNRESP 0 after the record", 1);

    // A poison rewrite of the READ_S's own line allows no grant 0.
    fresh();
    sb.set_rewrites[sb.filter_set(line)][line] = 1;
    tag = accept(4, OP_READ_S, line);
    advance(4);
    record(4, tag, OP_READ_S, line);
    advance(2);
    respond(4, tag);
    advance(10);
    expect_failures("grant 0 with a poison rewrite of its own line", 1);

    fresh();
    sb.set_rewrites[sb.filter_set(neighbour)][neighbour] = 1;
    tag = accept(4, OP_READ_S, line);
    advance(4);
    record(4, tag, OP_READ_S, line);
    advance(2);
    respond(4, tag);
    advance(10);
    expect_failures("grant 0 with a poison rewrite of another line of the set", 0);

    fresh();
    refused_during_extent_write(line, 8'hFF);
    expect_failures("grant 0 during an extent write that removes no host", 1);

    fresh();
    refused_during_extent_write(line, 8'h7F);
    expect_failures("grant 0 during an extent write that removes a host", 0);

    // Host 1 never takes a BI, so it is surely marked soon after T cycles from
    // the BI's first valid cycle, and its READ_S recorded nine cycles later must
    // have grant 0.
    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    repeat (BI_TIMEOUT_RESET + 16) begin
      send_bi(1, line, 1'b0, 5, 1'b0);
      advance();
    end
    tag = accept(1, OP_READ_S, neighbour);
    advance(10);
    record(1, tag, OP_READ_S, neighbour, 1'b1);
    respond(1, tag, 1'b1);
    advance(10);
    expect_failures("grant to a host marked by a timeout (model and response)", 2);

    // Grant 0 applies from nine cycles after the setup cycle of the
    // BI_UNRESP read that shows the mark.
    fresh();
    tag = accept(1, OP_READ_S, neighbour);
    advance();
    read_unresp(8'h02);
    advance(8);
    record(1, tag, OP_READ_S, neighbour, 1'b1);
    respond(1, tag, 1'b1);
    advance(10);
    expect_failures("grant nine cycles after the read that shows the mark", 2);

    // The timeout of a BI is the BI_TIMEOUT written before it, not the
    // longest one written since reset.
    fresh();
    write_setup(REG_BI_TIMEOUT, 100);
    advance();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    repeat (130) begin
      send_bi(1, line, 1'b0, 5, 1'b0);
      advance();
    end
    tag = accept(1, OP_READ_S, neighbour);
    advance(10);
    record(1, tag, OP_READ_S, neighbour, 1'b1);
    respond(1, tag, 1'b1);
    advance(10);
    expect_failures("grant to a host marked by a shortened timeout", 2);

    // A marked host holds nothing, so a change needs no BI to it. After the
    // clear it may get one BI for a line it held before the mark, and the
    // change that sends it ends that.
    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    read_unresp(8'h02);
    advance(20);
    tag_w = accept(2, OP_WRITE, line);
    advance(30);
    record(2, tag_w, OP_WRITE, line);
    respond(2, tag_w);
    advance(10);
    clear_unresp(8'h02);
    advance(20);
    write_with_bi(line, 3);
    expect_failures("marked holder, then a BI after the clear", 0);
    write_with_bi(line, 4);
    expect_failures("second BI after the clear, the line changed since", 1);

    fresh();
    tag = accept(1, OP_READ_S, line);
    advance(4);
    record(1, tag, OP_READ_S, line, 1'b1);
    respond(1, tag, 1'b1);
    advance(5);
    read_unresp(8'h02);
    advance(20);
    write_with_bi(line, 3);
    expect_failures("BI to a marked host", 1);

    env.reset(16);
    env.wait_ready();
  endtask
endclass

function automatic lam_test create_bi_random_test(string name);
  case (name)
    "bi_random": begin bi_random_test t = new(); return t; end
    "bi_random_errors": begin bi_random_errors_test t = new(); return t; end
    "bi_checker": begin bi_checker_test t = new(); return t; end
    default: return null;
  endcase
endfunction
