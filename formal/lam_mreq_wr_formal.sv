// Formal harness of the memory manager's write slots at four slots, with a model of each slot and of memory.
module lam_mreq_wr_formal
  import lam_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned RESERVED = 2,
    parameter bit ANSWERING = 1'b0,  // memory and the cache answer in fixed time
    parameter int unsigned DATA_DELAY = 7,  // reservation to write data, when answering
    parameter int unsigned B_DELAY = 2,  // W to B, when answering
    parameter int unsigned B_BOUND = 9,  // cycles from ready to its B, when answering
    parameter bit NARROW = 1'b0,  // data, strobes and context in their low byte only
    parameter bit INDUCTION = 1'b1,  // assert the slot state the induction step needs

    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned SLOT_LINE_W = LINE_ADDR_W - 1,
    localparam int unsigned READ_COUNT_W = $clog2(RD_SLOTS + 1),
    localparam int unsigned FREE_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned AGE_W = 8
) (
    input logic clk,

    // reservations and write data from the cache
    input logic           alloc_valid,
    input lam_mwr_alloc_t alloc_in,
    input logic           data_valid,
    input lam_mwr_data_t  data_in,

    // read side
    input logic [ SLOT_LINE_W-1:0] read_line,
    input logic [READ_COUNT_W-1:0] read_count,
    input logic                    release_valid,
    input logic [      SLOT_W-1:0] release_slot,

    // memory
    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input lam_axi_b_t b
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic running_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    running_q <= started_q;
  end

  assign rst_n = started_q;

  // NARROW DATA
  // Data, strobes and context pass through the unit unchanged. In the cover
  // and bounded tasks only their low byte is free, to keep the search short.
  lam_mwr_alloc_t alloc;
  lam_mwr_data_t  data;

  always_comb begin
    alloc = alloc_in;
    data  = data_in;
    if (NARROW) begin
      alloc.ctx = WR_CTX_W'(alloc_in.ctx[7:0]);
      data.data = DATA_W'(data_in.data[7:0]);
      data.strb = MASK_W'(data_in.strb[7:0]);
    end
  end

  // WRITE SLOTS
  logic                          can_req;
  logic                          can_wb;
  logic          [   SLOT_W-1:0] offered;
  logic                          done_valid;
  lam_mwr_done_t                 done;
  logic                          fail_valid;
  logic          [   SLOT_W-1:0] fail_slot;
  logic          [NUM_HOSTS-1:0] fail_hosts;
  logic                          unused_hold_valid;
  logic          [   SLOT_W-1:0] unused_hold_slot;
  logic                          free_valid;
  logic          [   SLOT_W-1:0] free_slot;
  logic                          unused_contained;
  logic                          awvalid;
  lam_axi_ax_t                   aw;
  logic                          wvalid;
  lam_axi_w_t                    w;
  logic                          bready;
  logic                          unused_err_valid;
  lam_err_rec_t                  unused_err;
  logic                          unused_evt_wr_err;
  logic                          unused_evt_writeback_err;
  logic                          unused_evt_contained;

  lam_mreq_wr #(
      .SLICE_ID(0),
      .SLOTS   (SLOTS),
      .RESERVED(RESERVED)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mreq_lcache_wr_can_req    (can_req),
      .mreq_lcache_wr_can_wb     (can_wb),
      .mreq_lcache_wr_slot       (offered),
      .lcache_mreq_wr_alloc_valid(alloc_valid),
      .lcache_mreq_wr_alloc      (alloc),
      .lcache_mreq_wr_data_valid (data_valid),
      .lcache_mreq_wr_data       (data),
      .mreq_lcache_wr_done_valid (done_valid),
      .mreq_lcache_wr_done       (done),
      .mreq_flush_wr_fail_valid  (fail_valid),
      .mreq_flush_wr_fail_slot   (fail_slot),
      .mreq_flush_wr_fail_hosts  (fail_hosts),
      .rd_wr_line                (read_line),
      .wr_rd_hold_valid          (unused_hold_valid),
      .wr_rd_hold_slot           (unused_hold_slot),
      .rd_wr_wait_count          (read_count),
      .wr_rd_free_valid          (free_valid),
      .wr_rd_free_slot           (free_slot),
      .rd_wr_release_valid       (release_valid),
      .rd_wr_release_slot        (release_slot),
      .wr_rd_contained           (unused_contained),
      .axi_awvalid               (awvalid),
      .axi_awready               (awready),
      .axi_aw                    (aw),
      .axi_wvalid                (wvalid),
      .axi_wready                (wready),
      .axi_w                     (w),
      .axi_bvalid                (bvalid),
      .axi_bready                (bready),
      .axi_b                     (b),
      .mreq_csr_wr_err_valid     (unused_err_valid),
      .mreq_csr_wr_err           (unused_err),
      .mreq_evt_wr_err           (unused_evt_wr_err),
      .mreq_evt_writeback_err    (unused_evt_writeback_err),
      .mreq_evt_contained        (unused_evt_contained)
  );

  // EVENTS OF THE CYCLE
  typedef logic [SLOT_LINE_W-1:0] slot_line_t;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic [SLOT_W-1:0] new_slot;
  logic [SLOT_W-1:0] data_slot;
  logic [SLOT_W-1:0] aw_slot;
  logic [SLOT_W-1:0] b_slot;
  slot_line_t new_line;

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign b_take = bvalid && bready;
  assign new_slot = offered;
  assign data_slot = data.slot[SLOT_W-1:0];
  assign aw_slot = aw.id[SLOT_W-1:0];
  assign b_slot = b.id[SLOT_W-1:0];
  assign new_line = alloc.line[LINE_ADDR_W-1:1];

  // SLOT MODEL
  // Per slot: busy from its reservation to its final B, whether it is a
  // writeback, its line, which busy slots were reserved before it, its
  // data, and where its write is. A write is in the pick register, in the
  // AW register, waiting for W (in AW order), waiting for B, or in the B
  // register. A writeback whose first B fails goes out once more.
  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] writeback_q;
  logic [SLOTS-1:0] locked_q;  // request class, never in a reserved slot
  logic [SLOTS-1:0][NUM_HOSTS-1:0] hosts_q;  // hosts given at the reservation
  slot_line_t [SLOTS-1:0] line_q;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;  // [x][s]: x was reserved before s
  logic [SLOTS-1:0] has_data_q;
  logic [SLOTS-1:0][DATA_W-1:0] data_q;
  logic [SLOTS-1:0][MASK_W-1:0] strb_q;
  logic [SLOTS-1:0] poison_q;
  logic [SLOTS-1:0] retry_q;
  logic [SLOTS-1:0] picked_q;
  logic [SLOTS-1:0] on_aw_q;
  logic [SLOTS-1:0] b_owed_q;
  logic [SLOTS-1:0] b_held_q;
  logic [SLOTS-1:0] b_error_q;
  logic [SLOTS-1:0][SLOT_W-1:0] w_order_q;  // slots owing W, oldest first
  logic [FREE_COUNT_W-1:0] w_count_q;
  logic [SLOTS-1:0][AGE_W-1:0] age_q;  // cycles busy
  logic [SLOTS-1:0][AGE_W-1:0] b_age_q;  // cycles since W
  logic [SLOTS-1:0][AGE_W-1:0] go_age_q;  // cycles ready without its B

  // The B register acts on a B one cycle after it is taken.
  logic [SLOTS-1:0] finish;
  logic [SLOTS-1:0] reissue;
  logic [SLOTS-1:0] busy_after;

  always_comb begin
    finish  = '0;
    reissue = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (b_held_q[slot]) begin
        if (b_error_q[slot] && writeback_q[slot] && !retry_q[slot]) begin
          reissue[slot] = 1'b1;
        end else begin
          finish[slot] = 1'b1;
        end
      end
    end
    busy_after = busy_q & ~finish;
  end

  // A slot is ready once it has its data and no slot reserved before it on
  // its line is busy. It stays ready until its B is taken.
  logic [SLOTS-1:0] ready;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ready[slot] = busy_q[slot] && has_data_q[slot] && !b_held_q[slot];
      for (int other = 0; other < SLOTS; other++) begin
        if (busy_q[other] && older_q[other][slot] && (line_q[other] == line_q[slot])) begin
          ready[slot] = 1'b0;
        end
      end
    end
  end

  logic [SLOTS-1:0][SLOT_W-1:0] w_order_next;
  logic [FREE_COUNT_W-1:0] w_count_next;

  always_comb begin
    w_order_next = w_order_q;
    w_count_next = w_count_q;
    if (w_take) begin
      for (int place = 0; place < SLOTS - 1; place++) begin
        w_order_next[place] = w_order_q[place+1];
      end
      w_count_next = w_count_next - 1'b1;
    end
    if (aw_take) begin
      for (int place = 0; place < SLOTS; place++) begin
        if (place == int'(w_count_next)) begin
          w_order_next[place] = aw_slot;
        end
      end
      w_count_next = w_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      has_data_q <= '0;
      picked_q <= '0;
      on_aw_q <= '0;
      b_owed_q <= '0;
      b_held_q <= '0;
      w_count_q <= '0;
      older_q <= '0;
      go_age_q <= '0;
    end else begin
      w_order_q <= w_order_next;
      w_count_q <= w_count_next;
      for (int slot = 0; slot < SLOTS; slot++) begin
        age_q[slot]   <= (age_q[slot] == '1) ? age_q[slot] : age_q[slot] + 1'b1;
        b_age_q[slot] <= (b_age_q[slot] == '1) ? b_age_q[slot] : b_age_q[slot] + 1'b1;
        if (!ready[slot] || (b_take && (b_slot == SLOT_W'(slot)))) begin
          go_age_q[slot] <= '0;
        end else if (go_age_q[slot] != '1) begin
          go_age_q[slot] <= go_age_q[slot] + 1'b1;
        end
        if (finish[slot]) begin
          busy_q[slot] <= 1'b0;
          for (int other = 0; other < SLOTS; other++) begin
            older_q[slot][other] <= 1'b0;
            older_q[other][slot] <= 1'b0;
          end
        end
        if (reissue[slot]) begin
          retry_q[slot] <= 1'b1;
        end
        if (dut.pick_onehot[slot]) begin
          picked_q[slot] <= 1'b1;
        end
        if (dut.aw_issue.ax_advance && dut.aw_issue.pick_valid_q
            && (dut.aw_issue.pick_slot_q == SLOT_W'(slot))) begin
          picked_q[slot] <= dut.pick_onehot[slot];
          on_aw_q[slot]  <= 1'b1;
        end
        if (aw_take && (aw_slot == SLOT_W'(slot))) begin
          on_aw_q[slot] <= 1'b0;
        end
        if (w_take && (w_order_q[0] == SLOT_W'(slot))) begin
          b_owed_q[slot] <= 1'b1;
          b_age_q[slot]  <= '0;
        end
        if (b_take && (b_slot == SLOT_W'(slot))) begin
          b_owed_q[slot]  <= 1'b0;
          b_held_q[slot]  <= 1'b1;
          b_error_q[slot] <= b.resp[1];
        end
        if (b_held_q[slot]) begin
          b_held_q[slot] <= b_take && (b_slot == SLOT_W'(slot));
        end
      end
      if (data_valid) begin
        has_data_q[data_slot] <= 1'b1;
        data_q[data_slot] <= data.data;
        strb_q[data_slot] <= data.strb;
        poison_q[data_slot] <= data.poison;
      end
      if (alloc_valid) begin
        busy_q[new_slot] <= 1'b1;
        writeback_q[new_slot] <= alloc.writeback;
        locked_q[new_slot] <= alloc.locked;
        hosts_q[new_slot] <= alloc.hosts;
        line_q[new_slot] <= new_line;
        has_data_q[new_slot] <= 1'b0;
        retry_q[new_slot] <= 1'b0;
        age_q[new_slot] <= '0;
        for (int other = 0; other < SLOTS; other++) begin
          older_q[other][new_slot] <= busy_after[other];
          older_q[new_slot][other] <= 1'b0;
        end
      end
    end
  end

  // ENVIRONMENT
  // The cache reserves a slot only while the slot's class may have one (a
  // write that holds its line's lock is a request write, every other one is
  // a writeback), for a line of this slice (two lines here), and sends the
  // data of a busy slot
  // once, after its reservation. The read side releases a slot only while
  // it waits for reads. Memory answers a write with one B, after its W.
  // Answering, memory is always ready, B comes B_DELAY cycles after W, the
  // data comes DATA_DELAY cycles after the reservation, and no read holds a
  // write.
  logic [SLOTS-1:0] read_waiting;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      read_waiting[slot] = dut.count_onehot[slot] ? (read_count != '0)
                                                  : (dut.read_wait_q[slot] != '0);
    end
    if (!rst_n) begin
      assume (!alloc_valid && !data_valid && !release_valid && !bvalid);
    end else begin
      if (alloc_valid) begin
        assume (alloc.locked ? can_req : can_wb);
        assume (alloc.writeback || alloc.locked);
        assume (alloc.line[0] == 1'b0);
        assume ((alloc.line >> 2) == '0);
      end
      if (data_valid) begin
        assume ((data.slot >> SLOT_W) == '0);
        assume (busy_q[data_slot] && !has_data_q[data_slot]);
      end
      assume (read_count <= READ_COUNT_W'(2));
      if (release_valid) begin
        assume (busy_q[release_slot] && read_waiting[release_slot]);
      end
      if (bvalid) begin
        assume ((b.id >> SLOT_W) == '0);
        assume (b_owed_q[b_slot] && bready);
      end
      if (ANSWERING) begin
        assume (awready && wready && !release_valid && (read_count == '0));
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (busy_q[slot] && !has_data_q[slot] && (age_q[slot] == AGE_W'(DATA_DELAY - 1))) begin
            assume (data_valid && (data_slot == SLOT_W'(slot)));
          end
          if (b_owed_q[slot] && (b_age_q[slot] == AGE_W'(B_DELAY - 1))) begin
            assume (bvalid && (b_slot == SLOT_W'(slot)));
          end
        end
        if (data_valid) begin
          assume (age_q[data_slot] == AGE_W'(DATA_DELAY - 1));
        end
        if (bvalid) begin
          assume (b_age_q[b_slot] == AGE_W'(B_DELAY - 1));
        end
      end
    end
  end

  // PROPERTIES
  logic [SLOTS-1:0] owing;  // AW taken, W not yet
  logic [SLOTS-1:0] younger;  // a busy slot of the line was reserved after it
  int unsigned busy_count;
  int unsigned request_count;
  int unsigned writeback_count;

  always_comb begin
    busy_count = 0;
    request_count = 0;
    writeback_count = 0;
    owing = '0;
    younger = '0;
    for (int place = 0; place < SLOTS; place++) begin
      if (place < int'(w_count_q)) begin
        owing[w_order_q[place]] = 1'b1;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        if (busy_q[other] && (line_q[other] == line_q[slot]) && older_q[slot][other]) begin
          younger[slot] = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      busy_count += int'(busy_q[slot]);
      request_count += int'(busy_q[slot] && locked_q[slot]);
      writeback_count += int'(busy_q[slot] && !locked_q[slot]);
    end

    // The bounded task checks completion only, since the prove task covers
    // the rest at every depth.
    if (rst_n && !ANSWERING) begin
      // no slot lost or duplicated: a reservation takes a free slot, each
      // slot is freed once by its own final B, and the free count is exact
      if (alloc_valid) begin
        assert (!busy_q[new_slot]);
      end
      assert (dut.busy_q == busy_q);
      assert (int'(dut.free_count_q) + busy_count == SLOTS);
      assert (done_valid == (finish != '0));
      // every failed attempt is reported with the hosts of its slot, the
      // reissue's too
      assert (fail_valid == ((b_held_q & b_error_q) != '0));
      if (fail_valid) begin
        assert (b_held_q[fail_slot] && (fail_hosts == hosts_q[fail_slot]));
      end
      if (done_valid) begin
        assert (finish[free_slot] && free_valid);
        assert (done.writeback == writeback_q[free_slot]);
        assert (done.err == (b_error_q[free_slot] || retry_q[free_slot]));
      end

      // reserved slots: request writes never hold more than SLOTS - RESERVED,
      // so a writeback finds a slot while fewer than RESERVED are busy
      assert (request_count <= SLOTS - RESERVED);
      assert (can_wb == (busy_count < SLOTS));
      assert (can_req == (busy_count + RESERVED < SLOTS));
      if (writeback_count < RESERVED) begin
        assert (can_wb);
      end
      if (can_wb) begin
        assert (!busy_q[offered]);
      end

      // AW order: a write goes out only for a busy slot with its data, to
      // its line, once at a time, and only when no busy slot reserved
      // before it has the same line
      if (aw_take) begin
        assert (on_aw_q[aw_slot] && busy_q[aw_slot] && has_data_q[aw_slot]);
        assert ((aw.id >> SLOT_W) == '0);
        assert (aw.addr == {line_q[aw_slot], 1'b0, LINE_OFFSET_W'(0)});
        for (int other = 0; other < SLOTS; other++) begin
          if (busy_q[other] && older_q[other][aw_slot]) begin
            assert (line_q[other] != line_q[aw_slot]);
          end
        end
      end

      // W data: every beat follows its AW, in AW order, with the data of
      // that slot, and a reissue sends full strobes and poison
      if (w_take) begin
        assert (w_count_q != '0);
        assert (w.data == data_q[w_order_q[0]]);
        assert (w.strb == (retry_q[w_order_q[0]] ? '1 : strb_q[w_order_q[0]]));
        assert (w.user == (poison_q[w_order_q[0]] || retry_q[w_order_q[0]]));
        assert (w.last);
      end
    end

    // bounded completion when memory answers: a ready slot takes its B
    // within B_BOUND cycles, and again after a reissue
    if (rst_n && ANSWERING) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (go_age_q[slot] < AGE_W'(B_BOUND));
      end
    end

    // STATE OF THE SLOTS, for the induction step
    if (running_q && INDUCTION) begin
      assert (dut.bready_q);
    end
    if (rst_n && INDUCTION) begin
      assert (int'(w_count_q) <= SLOTS);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (busy_q[slot]) begin
          assert (dut.line_q[slot] == line_q[slot]);
          assert (dut.info_q[slot].writeback == writeback_q[slot]);
          assert (dut.info_q[slot].hosts == hosts_q[slot]);
          assert (dut.data_valid_q[slot] == has_data_q[slot]);
          assert (dut.retry_q[slot] == retry_q[slot]);
          if (retry_q[slot]) begin
            assert (writeback_q[slot]);
          end
          assert (dut.issued_q[slot] == (picked_q[slot] || on_aw_q[slot] || owing[slot]
                                         || b_owed_q[slot] || b_held_q[slot]));
          if (dut.issued_q[slot]) begin
            assert (has_data_q[slot] && !dut.pred_valid_q[slot]);
            assert (dut.read_wait_q[slot] == '0);
            assert (!(dut.count_pending_q && (dut.count_slot_q == SLOT_W'(slot))));
          end
          if (has_data_q[slot]) begin
            assert (dut.data_buffer.gen_flops.memory_q[slot]
                    == {poison_q[slot], strb_q[slot], data_q[slot]});
          end

          // chain of the line: the predecessor is the youngest older busy
          // slot of the line, and the tail has no younger one
          if (dut.pred_valid_q[slot]) begin
            assert (busy_q[dut.pred_slot_q[slot]] && older_q[dut.pred_slot_q[slot]][slot]);
            assert (line_q[dut.pred_slot_q[slot]] == line_q[slot]);
          end
          for (int other = 0; other < SLOTS; other++) begin
            if (busy_q[other] && (line_q[other] == line_q[slot]) && older_q[other][slot]) begin
              assert (dut.pred_valid_q[slot]);
              if (dut.pred_valid_q[slot] && (SLOT_W'(other) != dut.pred_slot_q[slot])) begin
                assert (older_q[other][dut.pred_slot_q[slot]]);
              end
            end
            if (busy_q[other] && (line_q[other] == line_q[slot]) && older_q[slot][other]) begin
              assert (!dut.tail_q[slot]);
            end
          end
          if (!dut.tail_q[slot]) begin
            assert (younger[slot]);
          end

          // reservation order
          assert (!older_q[slot][slot]);
          for (int other = 0; other < SLOTS; other++) begin
            if (busy_q[other] && (other != slot)) begin
              assert (older_q[slot][other] != older_q[other][slot]);
            end
            if (!busy_q[other]) begin
              assert (!older_q[other][slot] && !older_q[slot][other]);
            end
            for (int third = 0; third < SLOTS; third++) begin
              if (older_q[slot][other] && older_q[other][third]) begin
                assert (older_q[slot][third]);
              end
            end
          end
        end else begin
          assert (!picked_q[slot] && !on_aw_q[slot] && !b_owed_q[slot] && !b_held_q[slot]);
          assert (!owing[slot]);
        end

        // one place at a time
        assert ((int'(picked_q[slot]) + int'(on_aw_q[slot]) + int'(owing[slot])
                 + int'(b_owed_q[slot]) + int'(b_held_q[slot])) <= 1);
      end

      // pick, AW and B registers
      assert (dut.aw_issue.pick_valid_q == (picked_q != '0));
      assert ($countones(picked_q) <= 1);
      if (dut.aw_issue.pick_valid_q) begin
        assert (picked_q[dut.aw_issue.pick_slot_q]);
      end
      assert (awvalid == (on_aw_q != '0));
      assert ($countones(on_aw_q) <= 1);
      if (awvalid) begin
        assert (on_aw_q[aw_slot] && ((aw.id >> SLOT_W) == '0));
        assert (aw.addr == {line_q[aw_slot], 1'b0, LINE_OFFSET_W'(0)});
        assert (aw.len == 8'd0);
      end
      assert (dut.b_valid_q == (b_held_q != '0));
      assert ($countones(b_held_q) <= 1);
      if (dut.b_valid_q) begin
        assert (b_held_q[dut.b_slot_q]);
        assert (dut.b_error_q == b_error_q[dut.b_slot_q]);
        assert (dut.b_retried_q == retry_q[dut.b_slot_q]);
        assert (dut.b_info_q.writeback == writeback_q[dut.b_slot_q]);
        assert (dut.b_info_q.hosts == hosts_q[dut.b_slot_q]);
      end

      // W order: the presented beat is the oldest, and the queue holds the rest
      for (int place = 0; place < SLOTS; place++) begin
        for (int later = place + 1; later < SLOTS; later++) begin
          if (later < int'(w_count_q)) begin
            assert (w_order_q[place] != w_order_q[later]);
          end
        end
      end
      if (wvalid) begin
        assert (w_count_q != '0);
        assert (dut.w_retry_q == retry_q[w_order_q[0]]);
        assert (dut.data_entry == {poison_q[w_order_q[0]], strb_q[w_order_q[0]],
                                   data_q[w_order_q[0]]});
      end
      assert (int'(dut.w_queue.count_q) == int'(w_count_q) - int'(wvalid));
      assert (dut.w_queue.write_pointer_q
              == SLOT_W'(dut.w_queue.read_pointer_q + dut.w_queue.count_q));
      for (int place = 0; place < SLOTS; place++) begin
        if (place < int'(dut.w_queue.count_q)) begin
          assert (dut.w_queue.storage_q[SLOT_W'(dut.w_queue.read_pointer_q + SLOT_W'(place))]
                  == w_order_q[place+int'(wvalid)]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (busy_count == SLOTS);
      cover (writeback_count == RESERVED && busy_count == SLOTS);
      cover (aw_take && retry_q[aw_slot]);
      cover (w_take && retry_q[w_order_q[0]]);
      cover (aw_take && (w_count_q != 0));
      cover (done_valid && done.err);
      cover (fail_valid && (fail_hosts != '0));
      cover (alloc_valid && busy_q[0] && busy_q[1] && (line_q[0] == line_q[1]));
    end
  end

endmodule
