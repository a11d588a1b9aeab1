// Pair checks and admission of the host ports and the slice arbiter, against two model slices.
module tb_hport_pair;
  import lam_pkg::*;
  import lam_lcache_pkg::*;

  localparam int unsigned HOSTS = NUM_HOSTS;
  localparam int unsigned SLICE_DELAY_0 = 6;  // cycles from intake to response, slice 0
  localparam int unsigned SLICE_DELAY_1 = 30;  // slice 1 answers later, so a pair's responses part

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // HOSTS
  logic           [HOSTS-1:0]                 host_req_valid = '0;
  logic           [HOSTS-1:0]                 host_req_ready;
  lam_host_req_t  [HOSTS-1:0]                 host_req = '0;
  logic           [HOSTS-1:0]                 host_rsp_valid;
  logic           [HOSTS-1:0]                 host_rsp_ready = '1;
  lam_host_rsp_t  [HOSTS-1:0]                 host_rsp;

  // PORTS TO ARBITER
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               sarb_valid;
  lam_host_req_t  [HOSTS-1:0][NUM_SLICES-1:0]               sarb_req;
  logic           [HOSTS-1:0][NUM_SLICES-1:0][EXTENT_W-1:0] sarb_extent;
  logic           [HOSTS-1:0][NUM_SLICES-1:0][         4:0] sarb_set;
  lam_lock_rows_t [HOSTS-1:0][NUM_SLICES-1:0]               sarb_lock_rows;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               sarb_shared;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               sarb_release;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               sarb_pair;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               sarb_pair_err;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               grant;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               credit;

  // MODEL SLICES
  logic           [NUM_SLICES-1:0]                          slice_valid;
  lam_slice_req_t [NUM_SLICES-1:0]                          slice_req;
  logic           [NUM_SLICES-1:0]                          slice_ready = '1;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               rsp_valid = '0;
  lam_host_rsp_t  [HOSTS-1:0][NUM_SLICES-1:0]               rsp = '0;
  logic           [HOSTS-1:0][NUM_SLICES-1:0]               free = '0;
  logic           [NUM_SLICES-1:0][31:0]                    set_hold = '0;
  logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0]        lock_busy = '0;

  // PAIR ENTRIES
  logic                                                     pair_free = 1'b1;
  logic           [PAIR_IDX_W-1:0]                          pair_entry = '0;
  logic                                                     pair_take;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_host
    lam_hport #(
        .LAM_BI  (1'b0),
        .LAM_PAIR(1'b1)
    ) hport (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .xtbl_hport_ready        (1'b1),
        .host_req_valid          (host_req_valid[host]),
        .host_req_ready          (host_req_ready[host]),
        .host_req                (host_req[host]),
        .host_rsp_valid          (host_rsp_valid[host]),
        .host_rsp_ready          (host_rsp_ready[host]),
        .host_rsp                (host_rsp[host]),
        .hport_sarb_valid        (sarb_valid[host]),
        .hport_sarb_req          (sarb_req[host]),
        .hport_sarb_extent       (sarb_extent[host]),
        .hport_sarb_set          (sarb_set[host]),
        .hport_sarb_lock_rows    (sarb_lock_rows[host]),
        .hport_sarb_shared       (sarb_shared[host]),
        .hport_sarb_release      (sarb_release[host]),
        .hport_sarb_pair         (sarb_pair[host]),
        .hport_sarb_pair_err     (sarb_pair_err[host]),
        .sarb_hport_grant        (grant[host]),
        .slice_hport_rsp_valid   (rsp_valid[host]),
        .slice_hport_rsp         (rsp[host]),
        .hport_slice_rsp_credit  (credit[host]),
        .slice_hport_free        (free[host]),
        .bi_valid                (),
        .bi_ready                (1'b0),
        .bi                      (),
        .bi_ack_valid            (1'b0),
        .bi_ack_ready            (),
        .bi_ack                  ('0),
        .slice_hport_bi_valid    ('0),
        .slice_hport_bi          ('0),
        .hport_slice_bi_ready    (),
        .hport_slice_bi_ack_valid(),
        .hport_slice_bi_ack      (),
        .csr_hport_unresp        (1'b0)
    );
  end

  lam_sarb #(
      .LAM_PAIR(1'b1)
  ) sarb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_sarb_valid        (sarb_valid),
      .hport_sarb_req          (sarb_req),
      .hport_sarb_extent       (sarb_extent),
      .hport_sarb_set          (sarb_set),
      .hport_sarb_lock_rows    (sarb_lock_rows),
      .hport_sarb_shared       (sarb_shared),
      .hport_sarb_release      (sarb_release),
      .hport_sarb_pair         (sarb_pair),
      .hport_sarb_pair_err     (sarb_pair_err),
      .sarb_hport_grant        (grant),
      .xtbl_sarb_pending_valid (1'b0),
      .xtbl_sarb_pending_extent('0),
      .slice_sarb_set_hold     (set_hold),
      .slice_sarb_lock_busy    (lock_busy),
      .sarb_slice_valid        (slice_valid),
      .sarb_slice_req          (slice_req),
      .slice_sarb_ready        (slice_ready),
      .pair_sarb_free          (pair_free),
      .pair_sarb_entry         (pair_entry),
      .sarb_pair_take          (pair_take)
  );

  // RESULTS
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("hport_pair: %s", what);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Reached cases of the arbiter: a pair held back for a single head, and
  // pairs in two cycles in a row
  int unsigned pair_yields = 0;
  int unsigned pair_runs = 0;
  int unsigned pair_wait_max = 0;
  int unsigned single_wait_max = 0;
  logic pair_take_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pair_take_q && !pair_take && (|sarb.sarb_chk.pair_grantable)) pair_yields++;
      if (pair_take_q && pair_take) pair_runs++;
      pair_take_q <= pair_take;
      for (int host = 0; host < HOSTS; host++) begin
        if (sarb.sarb_chk.pair_wait_q[host] > pair_wait_max) pair_wait_max = sarb.sarb_chk.pair_wait_q[host];
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (sarb.sarb_chk.single_wait_q[slice][host] > single_wait_max) begin
            single_wait_max = sarb.sarb_chk.single_wait_q[slice][host];
          end
        end
      end
    end
  end

  // Offered entry: the next one after every take
  always @(posedge clk) begin
    if (pair_take) pair_entry <= pair_entry + 1'b1;
  end

  // INTAKE RECORD
  // Every request taken in by a model slice, with its cycle.
  typedef struct {
    longint unsigned cycle;
    lam_slice_req_t  req;
  } taken_t;

  taken_t taken[NUM_SLICES][$];

  typedef struct {
    longint unsigned due;
    int unsigned     host;
    lam_host_rsp_t   rsp;
  } pending_t;

  pending_t pending[NUM_SLICES][$];
  int unsigned credits[HOSTS][NUM_SLICES];

  // A request with the error mark gets a request error, any other request
  // an OK, and each response echoes the pair bit and the half.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_valid[slice] && slice_ready[slice]) begin
          pending_t answer;
          taken[slice].push_back('{cycle: cycle, req: slice_req[slice]});
          answer.due = cycle + (slice == 0 ? SLICE_DELAY_0 : SLICE_DELAY_1);
          answer.host = slice_req[slice].host;
          answer.rsp = '0;
          answer.rsp.tag = slice_req[slice].req.tag;
          answer.rsp.pair = slice_req[slice].req.pair;
          answer.rsp.half = slice_req[slice].req.pair && slice_req[slice].req.addr[SLICE_BIT];
          answer.rsp.status = slice_req[slice].pair_err ? ST_REQUEST_ERR : ST_OK;
          pending[slice].push_back(answer);
        end
      end
    end
  end

  // One response per slice per cycle, with a credit of its host.
  always @(posedge clk) begin
    #1;
    rsp_valid = '0;
    free = '0;
    if (rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (credit[host][slice]) credits[host][slice]++;
        end
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int index = 0; index < pending[slice].size(); index++) begin
          pending_t answer;
          answer = pending[slice][index];
          if (answer.due <= cycle && credits[answer.host][slice] != 0) begin
            rsp_valid[answer.host][slice] = 1'b1;
            rsp[answer.host][slice] = answer.rsp;
            free[answer.host][slice] = 1'b1;
            credits[answer.host][slice]--;
            pending[slice].delete(index);
            break;
          end
        end
      end
    end
  end

  // HOST RESPONSES
  typedef struct {
    longint unsigned cycle;
    lam_host_rsp_t   rsp;
  } delivered_t;

  delivered_t delivered[HOSTS][$];

  always @(posedge clk) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (host_rsp_valid[host] && host_rsp_ready[host]) begin
        delivered[host].push_back('{cycle: cycle, rsp: host_rsp[host]});
      end
    end
  end

  // STIMULUS
  task automatic send(int unsigned host, lam_host_req_t req);
    @(posedge clk);
    #2;
    host_req_valid[host] = 1'b1;
    host_req[host] = req;
    do @(posedge clk); while (!host_req_ready[host]);
    #2;
    host_req_valid[host] = 1'b0;
  endtask

  function automatic lam_host_req_t message(logic pair, lam_op_e op, lam_etype_e etype, int unsigned block,
                                            logic half, int unsigned offset, int unsigned tag);
    lam_host_req_t req = '0;
    req.pair = pair;
    req.op = op;
    req.etype = etype;
    req.addr = ADDR_W'((block << (SLICE_BIT + 1)) | (half << SLICE_BIT) | offset);
    req.tag = TAG_W'(tag);
    req.mask = '1;
    req.data = {8{64'(tag)}};
    return req;
  endfunction

  task automatic settle(int unsigned cycles = 80);
    repeat (cycles) @(posedge clk);
  endtask

  // Requests of a host with a tag taken in since a cycle
  function automatic int unsigned find(int unsigned slice, int unsigned host, int unsigned tag,
                                       longint unsigned since, output taken_t found);
    int unsigned count = 0;
    taken_t list[$] = taken[slice];
    foreach (list[index]) begin
      if (list[index].req.host == HOST_W'(host) && list[index].req.req.tag == TAG_W'(tag)
          && list[index].cycle >= since) begin
        found = list[index];
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned responses(int unsigned host, int unsigned tag, longint unsigned since,
                                            lam_status_e status, output longint unsigned last);
    int unsigned count = 0;
    delivered_t list[$] = delivered[host];
    last = 0;
    foreach (list[index]) begin
      if (list[index].rsp.tag == TAG_W'(tag) && list[index].cycle >= since) begin
        check(list[index].rsp.status == status,
              $sformatf("host %0d tag %0d: status %0d, expected %0d", host, tag, list[index].rsp.status,
                        status));
        last = list[index].cycle;
        count++;
      end
    end
    return count;
  endfunction

  // A pair sent back to back is admitted in both slices in one cycle with
  // one entry, and is answered twice with its tag.
  task automatic matched_pair(int unsigned host, lam_op_e op, lam_etype_e etype, int unsigned tag,
                              int unsigned offset0 = 0, int unsigned offset1 = 0);
    longint unsigned since = cycle;
    longint unsigned last;
    taken_t half[NUM_SLICES];
    send(host, message(1'b1, op, etype, 100 + tag, 1'b0, offset0, tag));
    send(host, message(1'b1, op, etype, 100 + tag, 1'b1, offset1, tag));
    settle();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      check(find(slice, host, tag, since, half[slice]) == 1,
            $sformatf("pair tag %0d: not taken in once by slice %0d", tag, slice));
      check(!half[slice].req.pair_err && half[slice].req.req.pair,
            $sformatf("pair tag %0d: slice %0d took it with the error mark", tag, slice));
    end
    check(half[0].cycle == half[1].cycle && half[0].req.pair_entry == half[1].req.pair_entry,
          $sformatf("pair tag %0d: halves taken in cycles %0d and %0d, entries %0d and %0d", tag,
                    half[0].cycle, half[1].cycle, half[0].req.pair_entry, half[1].req.pair_entry));
    check(responses(host, tag, since, ST_OK, last) == 2, $sformatf("pair tag %0d: not two responses", tag));
  endtask

  // Both messages are taken in as single requests with the error mark and
  // answered with a request error.
  task automatic failed_pair(int unsigned host, lam_host_req_t first, lam_host_req_t second, string what);
    longint unsigned since = cycle;
    longint unsigned last;
    taken_t found;
    send(host, first);
    send(host, second);
    settle();
    check(find(first.addr[SLICE_BIT], host, first.tag, since, found) == 1 && found.req.pair_err,
          {what, ": the first message is not taken in once with the error mark"});
    check(find(second.addr[SLICE_BIT], host, second.tag, since, found) >= 1 && found.req.pair_err,
          {what, ": the second message is not taken in with the error mark"});
    check(responses(host, first.tag, since, ST_REQUEST_ERR, last) >= 1,
          {what, ": no request error for the first message"});
  endtask

  initial begin
    lam_host_req_t first;
    lam_host_req_t second;
    taken_t found;
    longint unsigned since;
    longint unsigned last;
    longint unsigned reuse_cycle;

    for (int host = 0; host < HOSTS; host++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) credits[host][slice] = RSP_CREDITS;
    end
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // matched pairs of each kind
    $display("hport_pair: phase %s at cycle %0d", "matched pairs", cycle);
    matched_pair(0, OP_FETCH_ADD, ET_U64, 1, 8, 16);
    matched_pair(0, OP_CAS, ET_B128, 2, 16, 32);
    matched_pair(1, OP_READ, ET_S8, 3);
    matched_pair(1, OP_WRITE, ET_U8, 4);

    // the tag stays outstanding until the second response is taken
    $display("hport_pair: phase %s at cycle %0d", "tag reuse", cycle);
    since = cycle;
    send(2, message(1'b1, OP_SWAP, ET_S32, 7, 1'b0, 4, 9));
    send(2, message(1'b1, OP_SWAP, ET_S32, 7, 1'b1, 4, 9));
    send(2, message(1'b0, OP_READ, ET_S8, 8, 1'b0, 0, 9));
    settle(120);
    check(find(0, 2, 9, since, found) == 2, "tag reuse: the READ behind the pair was not taken in");
    reuse_cycle = found.cycle;
    void'(responses(2, 9, since, ST_OK, last));
    check(delivered[2].size() >= 2, "tag reuse: too few responses");
    begin
      int unsigned ahead;
      delivered_t list[$];
      ahead = 0;
      list = delivered[2];
      foreach (list[index]) begin
        if (list[index].rsp.tag == 9 && list[index].cycle >= since && list[index].cycle < reuse_cycle) begin
          ahead++;
        end
      end
      check(ahead == 2, $sformatf("tag reuse: the READ was granted after %0d responses of the pair", ahead));
    end

    // failed pairs
    $display("hport_pair: phase %s at cycle %0d", "failed pairs", cycle);
    failed_pair(3, message(1'b1, OP_FETCH_ADD, ET_U32, 20, 1'b0, 0, 20),
                message(1'b1, OP_FETCH_ADD, ET_U32, 20, 1'b1, 0, 21), "other tag");
    failed_pair(3, message(1'b1, OP_FETCH_ADD, ET_U32, 21, 1'b0, 0, 22),
                message(1'b1, OP_FETCH_ADD, ET_U32, 22, 1'b1, 0, 23), "other block");
    failed_pair(3, message(1'b1, OP_FETCH_ADD, ET_U32, 23, 1'b0, 0, 24),
                message(1'b1, OP_FETCH_ADD, ET_U32, 23, 1'b1, 2, 25), "misaligned second half");
    failed_pair(3, message(1'b1, OP_FETCH_ADD, ET_S8, 24, 1'b0, 0, 26),
                message(1'b1, OP_FETCH_ADD, ET_S8, 24, 1'b1, 0, 27), "no two-line form");
    failed_pair(3, message(1'b1, OP_FETCH_MIN, ET_S32, 25, 1'b0, 0, 28),
                message(1'b0, OP_READ, ET_S8, 26, 1'b1, 0, 29), "plain closing message");
    first = message(1'b1, OP_FETCH_MAX, ET_S64, 27, 1'b0, 0, 30);
    first.poison = 1'b1;
    failed_pair(3, first, message(1'b1, OP_FETCH_MAX, ET_S64, 27, 1'b1, 0, 31), "poisoned first half");
    failed_pair(4, message(1'b1, OP_ADD_P, ET_U32, 28, 1'b0, 0, 32),
                message(1'b1, OP_ADD_P, ET_U32, 28, 1'b1, 0, 33), "posted operation");

    // a failed pair with one tag: the closing message waits for the first response
    $display("hport_pair: phase %s at cycle %0d", "failed pair with one tag", cycle);
    since = cycle;
    send(4, message(1'b1, OP_FETCH_ADD, ET_U32, 29, 1'b0, 0, 34));
    send(4, message(1'b1, OP_FETCH_ADD, ET_S64, 29, 1'b1, 0, 34));
    settle();
    check(find(0, 4, 34, since, found) == 1 && found.req.pair_err, "one tag, other type: first half");
    check(find(1, 4, 34, since, found) == 1 && found.req.pair_err, "one tag, other type: second half");
    check(responses(4, 34, since, ST_REQUEST_ERR, last) == 2, "one tag, other type: two request errors");

    // a lone second half
    $display("hport_pair: phase %s at cycle %0d", "lone second half", cycle);
    since = cycle;
    send(5, message(1'b1, OP_SWAP, ET_U64, 30, 1'b1, 0, 40));
    settle();
    check(find(1, 5, 40, since, found) == 1 && found.req.pair_err, "lone second half: no error mark");

    // a first half with nothing after it holds up only its own host
    $display("hport_pair: phase %s at cycle %0d", "waiting first half", cycle);
    since = cycle;
    send(6, message(1'b1, OP_FETCH_ADD, ET_U64, 31, 1'b0, 0, 41));
    send(7, message(1'b0, OP_READ, ET_S8, 32, 1'b0, 0, 42));
    settle();
    check(find(0, 6, 41, since, found) == 0, "waiting first half: granted before its partner");
    check(find(0, 7, 42, since, found) == 1, "waiting first half: another host's request held");
    send(6, message(1'b1, OP_FETCH_ADD, ET_U64, 31, 1'b1, 0, 41));
    settle();
    check(find(0, 6, 41, since, found) == 1 && !found.req.pair_err,
          "waiting first half: not admitted once its partner came");

    // FLUSH with pair set: both halves are request errors and the join echoes the pair bit
    $display("hport_pair: phase %s at cycle %0d", "pair FLUSH", cycle);
    since = cycle;
    first = message(1'b1, OP_FLUSH, ET_S8, 33, 1'b0, 0, 43);
    first.data = 64'd4096;
    send(5, first);
    send(5, message(1'b1, OP_FETCH_ADD, ET_U64, 33, 1'b1, 0, 44));
    settle();
    check(find(0, 5, 43, since, found) == 1 && found.req.pair_err, "pair FLUSH: slice 0 half");
    check(find(1, 5, 43, since, found) == 1 && found.req.pair_err, "pair FLUSH: slice 1 half");
    check(find(1, 5, 44, since, found) == 1 && found.req.pair_err, "pair FLUSH: closing message");
    check(responses(5, 43, since, ST_REQUEST_ERR, last) == 1, "pair FLUSH: not one joined response");
    begin
      delivered_t list[$];
      list = delivered[5];
      foreach (list[index]) begin
        if (list[index].rsp.tag == 43 && list[index].cycle >= since) begin
          check(list[index].rsp.pair && !list[index].rsp.half,
                "pair FLUSH: the joined response does not echo pair and half");
        end
      end
    end

    // no free pair entry: the pair waits and single requests go on
    $display("hport_pair: phase %s at cycle %0d", "no free entry", cycle);
    since = cycle;
    #2 pair_free = 1'b0;
    send(0, message(1'b1, OP_READ, ET_S8, 34, 1'b0, 0, 50));
    send(0, message(1'b1, OP_READ, ET_S8, 34, 1'b1, 0, 50));
    send(1, message(1'b0, OP_READ, ET_S8, 35, 1'b1, 0, 51));
    settle(40);
    check(find(0, 0, 50, since, found) == 0, "no free entry: pair admitted");
    check(find(1, 1, 51, since, found) == 1, "no free entry: single request held");
    #2 pair_free = 1'b1;
    settle(40);
    check(find(0, 0, 50, since, found) == 1 && find(1, 0, 50, since, found) == 1,
          "no free entry: pair not admitted once an entry is free");

    // RANDOM MIX
    // Every host sends pairs and single requests to a few blocks, first
    // while the slices stall at random and then with no stall, for the
    // arbiter's bound monitors.
    for (int round = 0; round < 2; round++) begin
      $display("hport_pair: phase random mix %0d at cycle %0d", round, cycle);
      fork
        for (int host = 0; host < HOSTS; host++) begin
          automatic int unsigned sender = host;
          automatic int unsigned base = 128 * round;
          fork
            for (int item = 0; item < 100; item++) begin
              automatic int unsigned tag = base + item;
              automatic int unsigned block = $urandom_range(0, 3);
              if ($urandom_range(0, 1) == 0) begin
                send(sender, message(1'b1, OP_FETCH_ADD, ET_U64, block, 1'b0, 0, tag));
                send(sender, message(1'b1, OP_FETCH_ADD, ET_U64, block, 1'b1, 0, tag));
              end else begin
                send(sender, message(1'b0, OP_READ, ET_S8, block, 1'($urandom_range(0, 1)), 0, tag));
              end
            end
          join_none
        end
        if (round == 0) begin
          repeat (3000) begin
            @(posedge clk);
            #2 slice_ready = 2'($urandom_range(0, 3));
          end
          #2 slice_ready = '1;
        end
      join
      wait fork;
      settle(400);
    end

    $display("hport_pair: %0d pairs held back for a single head, %0d pairs right after a pair", pair_yields,
             pair_runs);
    $display("hport_pair: longest wait while grantable %0d cycles for a pair, %0d for a single head",
             pair_wait_max, single_wait_max);
    check(pair_yields != 0 && pair_runs != 0, "the random mix did not reach both turns of the arbiter");
    $display("hport_pair: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("hport_pair: passed");
    end else begin
      $fatal(1, "hport_pair: %0d errors", errors);
    end
    $finish;
  end

endmodule
