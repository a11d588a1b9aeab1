// Assertions for lam_mreq, bound into every instance.
module lam_mreq_chk
  import lam_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    localparam int unsigned SLOT_LINE_W = LINE_ADDR_W - 1
) (
    // The checker sees every port of the unit and uses only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    // read slots
    input logic         lcache_mreq_rd_valid,
    input lam_mrd_req_t lcache_mreq_rd_req,
    input logic         mreq_lcache_rd_ready,
    input logic         mreq_lcache_ret_valid,
    input lam_mrd_ret_t mreq_lcache_ret,

    // write slots
    input logic                           mreq_lcache_wr_can_req,
    input logic                           mreq_lcache_wr_can_wb,
    input logic           [WR_SLOT_W-1:0] mreq_lcache_wr_slot,
    input logic                           lcache_mreq_wr_alloc_valid,
    input lam_mwr_alloc_t                 lcache_mreq_wr_alloc,
    input logic                           lcache_mreq_wr_data_valid,
    input lam_mwr_data_t                  lcache_mreq_wr_data,
    input logic                           mreq_lcache_wr_done_valid,
    input lam_mwr_done_t                  mreq_lcache_wr_done,
    input logic                           mreq_flush_wr_fail_valid,
    input logic           [WR_SLOT_W-1:0] mreq_flush_wr_fail_slot,
    input logic           [NUM_HOSTS-1:0] mreq_flush_wr_fail_hosts,

    // AXI4 manager
    input logic        axi_awvalid,
    input logic        axi_awready,
    input lam_axi_ax_t axi_aw,
    input logic        axi_wvalid,
    input logic        axi_wready,
    input lam_axi_w_t  axi_w,
    input logic        axi_bvalid,
    input logic        axi_bready,
    input lam_axi_b_t  axi_b,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input lam_axi_ax_t axi_ar,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input lam_axi_r_t  axi_r,

    // errors and events
    input logic         mreq_csr_rd_err_valid,
    input lam_err_rec_t mreq_csr_rd_err,
    input logic         mreq_csr_wr_err_valid,
    input lam_err_rec_t mreq_csr_wr_err,
    input logic         mreq_evt_rd_err,
    input logic         mreq_evt_wr_err,
    input logic         mreq_evt_writeback_err,
    input logic         mreq_evt_contained,
    input logic         mreq_contained,

    // slot state
    input logic [RD_SLOTS-1:0]                  read_busy,
    input logic [RD_SLOTS-1:0]                  read_issued,
    input logic [RD_SLOTS-1:0][SLOT_LINE_W-1:0] read_line,
    input logic [WR_SLOTS-1:0]                  write_busy,
    input logic [WR_SLOTS-1:0]                  write_issued,
    input logic [WR_SLOTS-1:0]                  write_data_valid,
    input logic [WR_SLOTS-1:0][SLOT_LINE_W-1:0] write_line,
    input logic                                 write_queue_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FREE_COUNT_W = $clog2(WR_SLOTS + 1);
  localparam int unsigned WRITE_DATA_DELAY = 7;  // D0 to D7

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;
  logic [RD_SLOT_W-1:0] r_slot;
  logic [WR_SLOT_W-1:0] b_slot;
  logic [SLOT_LINE_W-1:0] ar_line;
  logic [SLOT_LINE_W-1:0] aw_line;
  logic [FREE_COUNT_W-1:0] write_free;
  logic b_slot_waits;

  assign ar_take = axi_arvalid && axi_arready;
  assign aw_take = axi_awvalid && axi_awready;
  assign w_take = axi_wvalid && axi_wready;
  assign r_take = axi_rvalid && axi_rready;
  assign b_take = axi_bvalid && axi_bready;
  assign r_slot = axi_r.id;
  assign b_slot = axi_b.id;
  assign ar_line = axi_ar.addr[POOL_ADDR_W-1:LINE_OFFSET_W+1];
  assign aw_line = axi_aw.addr[POOL_ADDR_W-1:LINE_OFFSET_W+1];
  assign write_free = FREE_COUNT_W'(WR_SLOTS - $countones(write_busy));
  assign b_slot_waits = (int'(b_slot) < WR_SLOTS) && write_busy[b_slot] && write_issued[b_slot];

  // TRANSACTIONS SEEN ON THE PORT
  // Outstanding reads and writes by ID, with their lines, and the number of
  // accepted AWs whose W has not been sent.
  logic [RD_SLOTS-1:0] read_out_q;
  logic [WR_SLOTS-1:0] write_out_q;
  logic [RD_SLOTS-1:0][SLOT_LINE_W-1:0] read_out_line_q;
  logic [WR_SLOTS-1:0][SLOT_LINE_W-1:0] write_out_line_q;
  int w_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q  <= '0;
      write_out_q <= '0;
      w_owed_q    <= 0;
    end else begin
      if (ar_take) begin
        read_out_q[axi_ar.id] <= 1'b1;
        read_out_line_q[axi_ar.id] <= ar_line;
      end
      if (r_take) begin
        read_out_q[r_slot] <= 1'b0;
      end
      if (aw_take) begin
        write_out_q[axi_aw.id] <= 1'b1;
        write_out_line_q[axi_aw.id] <= aw_line;
      end
      if (b_take) begin
        write_out_q[b_slot] <= 1'b0;
      end
      w_owed_q <= w_owed_q + int'(aw_take) - int'(w_take);
    end
  end

  // Slots offered in the last WRITE_DATA_DELAY cycles, newest first
  logic [WRITE_DATA_DELAY-1:0][WR_SLOT_W-1:0] alloc_slot_q;

  always_ff @(posedge clk) begin
    alloc_slot_q <= {alloc_slot_q[WRITE_DATA_DELAY-2:0], mreq_lcache_wr_slot};
  end

  // SLOT CLASSES
  // A write that holds its line's lock is a request write, whatever its
  // error handling.
  logic [WR_SLOTS-1:0] request_class_q;
  logic [FREE_COUNT_W-1:0] request_held;
  logic [FREE_COUNT_W-1:0] writeback_held;

  always_ff @(posedge clk) begin
    if (lcache_mreq_wr_alloc_valid) begin
      request_class_q[mreq_lcache_wr_slot] <= lcache_mreq_wr_alloc.locked;
    end
  end

  assign request_held   = FREE_COUNT_W'($countones(write_busy & request_class_q));
  assign writeback_held = FREE_COUNT_W'($countones(write_busy & ~request_class_q));

  // LINE CONFLICTS
  logic ar_meets_write;
  logic aw_meets_read;
  logic aw_meets_write;
  logic slots_collide;

  always_comb begin
    ar_meets_write = aw_take && (aw_line == ar_line);
    aw_meets_read  = 1'b0;
    aw_meets_write = 1'b0;
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (write_out_q[slot] && (write_out_line_q[slot] == ar_line)) begin
        ar_meets_write = 1'b1;
      end
      if (write_out_q[slot] && (write_out_line_q[slot] == aw_line)) begin
        aw_meets_write = 1'b1;
      end
    end
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (read_out_q[slot] && (read_out_line_q[slot] == aw_line)) begin
        aw_meets_read = 1'b1;
      end
    end
  end

  // Busy slots of one line: at most one write issued, and never a write
  // issued together with a read issued.
  always_comb begin
    slots_collide = 1'b0;
    for (int first = 0; first < WR_SLOTS; first++) begin
      for (int second = first + 1; second < WR_SLOTS; second++) begin
        if (write_busy[first] && write_issued[first] && write_busy[second] && write_issued[second]
            && (write_line[first] == write_line[second])) begin
          slots_collide = 1'b1;
        end
      end
      for (int read = 0; read < RD_SLOTS; read++) begin
        if (write_busy[first] && write_issued[first] && read_busy[read] && read_issued[read]
            && (write_line[first] == read_line[read])) begin
          slots_collide = 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET
  // Sampling the asynchronous reset on the clock is intended here.
  /* verilator lint_off SYNCASYNCNET */
  // Checked from the second edge in reset: a reset that is low from power-up
  // has no falling edge in simulation, so the flops take it at the first edge.
  outputs_low_in_reset_a :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n [*2] |->
      !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready
      && !mreq_lcache_ret_valid && !mreq_lcache_wr_done_valid
      && !mreq_csr_rd_err_valid && !mreq_csr_wr_err_valid);
  /* verilator lint_on SYNCASYNCNET */

  ready_held_high_a :
  assert property ($past(rst_n) |-> axi_rready && axi_bready);

  // AXI HANDSHAKES
  ar_stable_a :
  assert property (axi_arvalid && !axi_arready |=> axi_arvalid && $stable(axi_ar));

  aw_stable_a :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid && $stable(axi_aw));

  w_stable_a :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid && $stable(axi_w));

  // AXI PAYLOADS
  ar_fields_a :
  assert property (axi_arvalid |-> axi_ar.len == 8'd0 && axi_ar.size == AXI_SIZE_64B
      && axi_ar.burst == AXI_BURST_INCR && axi_ar.addr[LINE_OFFSET_W-1:0] == '0
      && axi_ar.addr[LINE_OFFSET_W] == SLICE_ID[0] && int'(axi_ar.id) < RD_SLOTS);

  aw_fields_a :
  assert property (axi_awvalid |-> axi_aw.len == 8'd0 && axi_aw.size == AXI_SIZE_64B
      && axi_aw.burst == AXI_BURST_INCR && axi_aw.addr[LINE_OFFSET_W-1:0] == '0
      && axi_aw.addr[LINE_OFFSET_W] == SLICE_ID[0] && int'(axi_aw.id) < WR_SLOTS);

  w_last_a :
  assert property (axi_wvalid |-> axi_w.last);

  // AXI ORDER
  ar_id_free_a :
  assert property (ar_take |-> !read_out_q[axi_ar.id]);

  aw_id_free_a :
  assert property (aw_take |-> !write_out_q[axi_aw.id]);

  w_after_aw_a :
  assert property (w_take |-> w_owed_q > 0 || aw_take);

  r_id_known_a :
  assert property (r_take |-> int'(r_slot) < RD_SLOTS && read_out_q[r_slot]);

  b_id_known_a :
  assert property (b_take |-> int'(b_slot) < WR_SLOTS && write_out_q[b_slot]);

  ar_no_write_in_flight_a :
  assert property (ar_take |-> !ar_meets_write);

  aw_no_read_in_flight_a :
  assert property (aw_take |-> !aw_meets_read);

  aw_no_write_in_flight_a :
  assert property (aw_take |-> !aw_meets_write);

  slots_of_one_line_a :
  assert property (!slots_collide);

  w_queue_never_full_a :
  assert property (aw_take |-> write_queue_ready);

  // READ SLOTS
  rd_ready_a :
  assert property (mreq_lcache_rd_ready == !(&read_busy));

  rd_line_in_slice_a :
  assert property (lcache_mreq_rd_valid |-> lcache_mreq_rd_req.line[0] == SLICE_ID[0]);

  return_follows_r_a :
  assert property (r_take && read_busy[r_slot] && read_issued[r_slot] |=> mreq_lcache_ret_valid);

  // An R or B whose ID names no slot that waits for it is dropped.
  r_stray_dropped_a :
  assert property (r_take && !(read_busy[r_slot] && read_issued[r_slot]) |=>
      !mreq_lcache_ret_valid);

  b_stray_dropped_a :
  assert property (b_take && !b_slot_waits |=>
      !mreq_lcache_wr_done_valid && !mreq_csr_wr_err_valid);

  // The FLUSH unit's view of failed attempts is the same filtered one.
  b_stray_not_to_flush_a :
  assert property (b_take && !b_slot_waits |=> !mreq_flush_wr_fail_valid);

  flush_fail_of_taken_b_a :
  assert property (mreq_flush_wr_fail_valid |-> $past(
      b_take && b_slot_waits && axi_b.resp[1]
  ) && (mreq_flush_wr_fail_slot == $past(
      b_slot
  )));

  return_only_after_r_a :
  assert property (mreq_lcache_ret_valid |-> $past(r_take));

  // WRITE SLOTS
  wr_can_wb_a :
  assert property (mreq_lcache_wr_can_wb == (write_free != '0));

  wr_can_req_a :
  assert property (mreq_lcache_wr_can_req == (write_free > FREE_COUNT_W'(WB_RESERVED_SLOTS)));

  wr_slot_offered_free_a :
  assert property (mreq_lcache_wr_can_wb |-> !write_busy[mreq_lcache_wr_slot]);

  wr_alloc_allowed_a :
  assert property (lcache_mreq_wr_alloc_valid |->
      (lcache_mreq_wr_alloc.locked ? mreq_lcache_wr_can_req : mreq_lcache_wr_can_wb));

  wr_request_locked_a :
  assert property (lcache_mreq_wr_alloc_valid && !lcache_mreq_wr_alloc.writeback |->
      lcache_mreq_wr_alloc.locked);

  // Only eviction and walk writebacks carry the hosts that posted into
  // their line. Request writes and poison rewrites, which hold a lock, carry
  // none.
  wr_locked_without_hosts_a :
  assert property (lcache_mreq_wr_alloc_valid && lcache_mreq_wr_alloc.locked |->
      lcache_mreq_wr_alloc.hosts == '0);

  wr_request_share_a :
  assert property (int'(request_held) <= WR_SLOTS - WB_RESERVED_SLOTS);

  // Request writes hold at most their share, so fewer than WB_RESERVED_SLOTS
  // busy writebacks means a reserved slot is free.
  wr_writeback_not_refused_a :
  assert property (int'(writeback_held) < WB_RESERVED_SLOTS |-> mreq_lcache_wr_can_wb);

  wr_line_in_slice_a :
  assert property (lcache_mreq_wr_alloc_valid |-> lcache_mreq_wr_alloc.line[0] == SLICE_ID[0]);

  wr_data_follows_alloc_a :
  assert property (lcache_mreq_wr_alloc_valid |-> ##WRITE_DATA_DELAY
      lcache_mreq_wr_data_valid && lcache_mreq_wr_data.slot == alloc_slot_q[WRITE_DATA_DELAY-1]);

  wr_data_to_waiting_slot_a :
  assert property (lcache_mreq_wr_data_valid |->
      write_busy[lcache_mreq_wr_data.slot] && !write_data_valid[lcache_mreq_wr_data.slot]);

  done_only_after_b_a :
  assert property (mreq_lcache_wr_done_valid |-> $past(b_take));

  // ERRORS AND CONTAINMENT
  rd_err_class_a :
  assert property (mreq_csr_rd_err_valid |-> mreq_csr_rd_err.cls == ERR_MEM_READ
      && mreq_evt_rd_err && mreq_lcache_ret_valid && mreq_lcache_ret.err);

  wr_err_class_a :
  assert property (mreq_csr_wr_err_valid |->
      (mreq_csr_wr_err.cls == ERR_WRITEBACK && mreq_evt_writeback_err && !mreq_evt_wr_err)
      || (mreq_csr_wr_err.cls == ERR_MEM_WRITE && mreq_evt_wr_err && !mreq_evt_writeback_err));

  request_write_error_done_a :
  assert property (mreq_evt_wr_err |-> mreq_lcache_wr_done_valid && mreq_lcache_wr_done.err
      && !mreq_lcache_wr_done.writeback);

  contained_sticky_a :
  assert property (mreq_contained |=> mreq_contained);

  contained_entry_a :
  assert property (mreq_evt_contained |-> !mreq_contained && mreq_evt_writeback_err
      ##1 mreq_contained);

  contained_poisons_a :
  assert property (mreq_contained && mreq_lcache_ret_valid |-> mreq_lcache_ret.poison);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        axi_arvalid,
        axi_awvalid,
        axi_wvalid,
        axi_rready,
        axi_bready,
        mreq_lcache_rd_ready,
        mreq_lcache_ret_valid,
        mreq_lcache_wr_can_req,
        mreq_lcache_wr_can_wb,
        mreq_lcache_wr_done_valid,
        mreq_csr_rd_err_valid,
        mreq_csr_wr_err_valid,
        mreq_evt_rd_err,
        mreq_evt_wr_err,
        mreq_evt_writeback_err,
        mreq_evt_contained,
        mreq_contained
      }
  ));

  ar_known_a :
  assert property (axi_arvalid |-> !$isunknown(axi_ar));

  aw_known_a :
  assert property (axi_awvalid |-> !$isunknown(axi_aw));

  w_strb_known_a :
  assert property (axi_wvalid |-> !$isunknown({axi_w.strb, axi_w.user}));

  done_known_a :
  assert property (mreq_lcache_wr_done_valid |-> !$isunknown(mreq_lcache_wr_done));

  ret_control_known_a :
  assert property (mreq_lcache_ret_valid |-> !$isunknown(
      {mreq_lcache_ret.ctx, mreq_lcache_ret.err, mreq_lcache_ret.poison}
  ));

  // WRITE SLOT MODEL
  // Per write slot, from the ports: busy from its reservation until the
  // cycle after its final B, whether it is a writeback, its line, its
  // reservation stamp and its data. A writeback whose first B fails goes out
  // once more with full strobes and poison. AWs owing their W are kept in
  // order in a ring.
  localparam int unsigned RING = 64;

  logic [WR_SLOTS-1:0] model_busy_q;
  logic [WR_SLOTS-1:0] model_writeback_q;
  logic [WR_SLOTS-1:0] model_retry_q;
  logic [WR_SLOTS-1:0][SLOT_LINE_W-1:0] model_line_q;
  longint model_stamp_q[WR_SLOTS];
  longint next_stamp_q;
  logic [WR_SLOTS-1:0][DATA_W-1:0] model_data_q;
  logic [WR_SLOTS-1:0][MASK_W-1:0] model_strb_q;
  logic [WR_SLOTS-1:0] model_poison_q;
  logic [WR_SLOTS-1:0][NUM_HOSTS-1:0] model_hosts_q;
  logic [WR_SLOT_W-1:0] w_ring_q[RING];
  int w_ring_read_q;
  logic b_held_q;
  logic [WR_SLOT_W-1:0] b_held_slot_q;
  logic b_held_error_q;
  logic b_reissue;

  assign b_reissue = b_held_q && b_held_error_q && model_writeback_q[b_held_slot_q]
      && !model_retry_q[b_held_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_busy_q <= '0;
      next_stamp_q <= 0;
      w_ring_read_q <= 0;
      b_held_q <= 1'b0;
    end else begin
      // A B whose ID names no waiting slot is dropped, as is a second B for
      // the slot answered in the cycle before.
      b_held_q <= b_take && b_slot_waits && !(b_held_q && (b_held_slot_q == b_slot));
      if (b_take) begin
        b_held_slot_q  <= b_slot;
        b_held_error_q <= axi_b.resp[1];
      end
      if (b_held_q) begin
        if (b_reissue) begin
          model_retry_q[b_held_slot_q] <= 1'b1;
        end else begin
          model_busy_q[b_held_slot_q] <= 1'b0;
        end
      end
      if (lcache_mreq_wr_alloc_valid) begin
        model_busy_q[mreq_lcache_wr_slot] <= 1'b1;
        model_writeback_q[mreq_lcache_wr_slot] <= lcache_mreq_wr_alloc.writeback;
        model_retry_q[mreq_lcache_wr_slot] <= 1'b0;
        model_line_q[mreq_lcache_wr_slot] <= lcache_mreq_wr_alloc.line[LINE_ADDR_W-1:1];
        model_hosts_q[mreq_lcache_wr_slot] <= lcache_mreq_wr_alloc.hosts;
        model_stamp_q[mreq_lcache_wr_slot] <= next_stamp_q;
        next_stamp_q <= next_stamp_q + 1;
      end
      if (lcache_mreq_wr_data_valid) begin
        model_data_q[lcache_mreq_wr_data.slot]   <= lcache_mreq_wr_data.data;
        model_strb_q[lcache_mreq_wr_data.slot]   <= lcache_mreq_wr_data.strb;
        model_poison_q[lcache_mreq_wr_data.slot] <= lcache_mreq_wr_data.poison;
      end
      if (aw_take) begin
        w_ring_q[(w_ring_read_q+w_owed_q)%RING] <= axi_aw.id;
      end
      if (w_take) begin
        w_ring_read_q <= (w_ring_read_q + 1) % RING;
      end
    end
  end

  logic aw_behind_older;
  logic [WR_SLOT_W-1:0] w_slot;

  assign w_slot = w_ring_q[w_ring_read_q];

  always_comb begin
    aw_behind_older = 1'b0;
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (model_busy_q[slot] && (model_line_q[slot] == aw_line)
          && (model_stamp_q[slot] < model_stamp_q[axi_aw.id])) begin
        aw_behind_older = 1'b1;
      end
    end
  end

  // No write slot lost or duplicated: the unit's busy slots are the model's.
  write_slots_match_a :
  assert property (write_busy == model_busy_q);

  // Writes to one line reach AW in reservation order.
  aw_reservation_order_a :
  assert property (aw_take |-> !aw_behind_older);

  // Each W beat carries the data of the AW it follows, a reissue with full
  // strobes and poison.
  w_data_of_aw_a :
  assert property (w_take |-> axi_w.data == model_data_q[w_slot]
      && axi_w.strb == (model_retry_q[w_slot] ? '1 : model_strb_q[w_slot])
      && axi_w.user == (model_poison_q[w_slot] || model_retry_q[w_slot]));

  // Each failed attempt, the reissue's too, names the hosts of its slot.
  fail_hosts_of_slot_a :
  assert property (mreq_flush_wr_fail_valid |->
      mreq_flush_wr_fail_hosts == model_hosts_q[mreq_flush_wr_fail_slot]);

  // A B taken for a waiting slot is acted on in the next cycle, by a done or
  // a reissue.
  b_acted_on_a :
  assert property (b_held_q |-> mreq_lcache_wr_done_valid || b_reissue);

  // COVERAGE
  read_held_c :
  cover property (read_busy != '0 && !(&read_issued));

  writeback_reissued_c :
  cover property (mreq_evt_writeback_err && !mreq_lcache_wr_done_valid);

  contained_c :
  cover property (mreq_evt_contained);

  reserved_slot_taken_c :
  cover property (int'(request_held) == WR_SLOTS - WB_RESERVED_SLOTS && writeback_held != '0);

endmodule

bind lam_mreq lam_mreq_chk #(
    .SLICE_ID(SLICE_ID)
) mreq_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .lcache_mreq_rd_valid      (lcache_mreq_rd_valid),
    .lcache_mreq_rd_req        (lcache_mreq_rd_req),
    .mreq_lcache_rd_ready      (mreq_lcache_rd_ready),
    .mreq_lcache_ret_valid     (mreq_lcache_ret_valid),
    .mreq_lcache_ret           (mreq_lcache_ret),
    .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
    .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
    .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
    .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
    .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
    .lcache_mreq_wr_data_valid (lcache_mreq_wr_data_valid),
    .lcache_mreq_wr_data       (lcache_mreq_wr_data),
    .mreq_lcache_wr_done_valid (mreq_lcache_wr_done_valid),
    .mreq_lcache_wr_done       (mreq_lcache_wr_done),
    .mreq_flush_wr_fail_valid  (mreq_flush_wr_fail_valid),
    .mreq_flush_wr_fail_slot   (mreq_flush_wr_fail_slot),
    .mreq_flush_wr_fail_hosts  (mreq_flush_wr_fail_hosts),
    .axi_awvalid               (axi_awvalid),
    .axi_awready               (axi_awready),
    .axi_aw                    (axi_aw),
    .axi_wvalid                (axi_wvalid),
    .axi_wready                (axi_wready),
    .axi_w                     (axi_w),
    .axi_bvalid                (axi_bvalid),
    .axi_bready                (axi_bready),
    .axi_b                     (axi_b),
    .axi_arvalid               (axi_arvalid),
    .axi_arready               (axi_arready),
    .axi_ar                    (axi_ar),
    .axi_rvalid                (axi_rvalid),
    .axi_rready                (axi_rready),
    .axi_r                     (axi_r),
    .mreq_csr_rd_err_valid     (mreq_csr_rd_err_valid),
    .mreq_csr_rd_err           (mreq_csr_rd_err),
    .mreq_csr_wr_err_valid     (mreq_csr_wr_err_valid),
    .mreq_csr_wr_err           (mreq_csr_wr_err),
    .mreq_evt_rd_err           (mreq_evt_rd_err),
    .mreq_evt_wr_err           (mreq_evt_wr_err),
    .mreq_evt_writeback_err    (mreq_evt_writeback_err),
    .mreq_evt_contained        (mreq_evt_contained),
    .mreq_contained            (mreq_contained),
    .read_busy                 (read_slots.busy_q),
    .read_issued               (read_slots.issued_q),
    .read_line                 (read_slots.line_q),
    .write_busy                (write_slots.busy_q),
    .write_issued              (write_slots.issued_q),
    .write_data_valid          (write_slots.data_valid_q),
    .write_line                (write_slots.line_q),
    .write_queue_ready         (write_slots.w_queue_ready)
);
