// Assertions for lam_slice: handshakes between its units and data-pipeline spacing.
module lam_slice_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned SFILT_SETS_BUILT = SFILT_SETS
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             sarb_slice_valid,
    input lam_slice_req_t                                   sarb_slice_req,
    input logic                                             slice_sarb_ready,
    input logic                                             slice_xtbl_lookup_valid,
    input logic                                             xtbl_slice_busy,
    input logic                                             lcache_mreq_rd_valid,
    input logic                                             mreq_lcache_rd_ready,
    input logic                                             lcache_mreq_wr_alloc_valid,
    input lam_mwr_alloc_t                                   lcache_mreq_wr_alloc,
    input logic                                             mreq_lcache_wr_can_req,
    input logic                                             mreq_lcache_wr_can_wb,
    input logic           [ WR_SLOT_W-1:0]                  mreq_lcache_wr_slot,
    input logic                                             lcache_mreq_wr_data_valid,
    input lam_mwr_data_t                                    lcache_mreq_wr_data,
    input logic                                             issue_pipe_valid,
    input lam_slot_t                                        issue_pipe_slot,
    input logic           [           2:0]                  pipe_issue_fp_valid,
    input logic           [           2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry,
    input logic                                             pipe_alu_valid_d3,
    input logic                                             alu_pipe_valid_d6,
    input logic                                             pipe_resp_valid,
    input logic           [RBUF_IDX_W-1:0]                  pipe_resp_idx,
    input logic                                             wdone_resp_valid,
    input logic           [RBUF_IDX_W-1:0]                  wdone_resp_idx,
    input logic                                             slice_csr_trace_valid,
    input lam_trace_t                                       slice_csr_trace,
    input logic                                             intake_issue_err_valid,
    input logic                                             err_fifo_in_ready,
    input logic                                             issue_miss_fill_valid,
    input logic                                             fill_fifo_in_ready,
    input logic           [LOCK_IDX_W-1:0]                  issue_lock_grant_lock,
    input logic           [ NUM_HOSTS-1:0]                  csr_slice_unresp,
    input logic           [LOCK_ENTRIES-1:0]                lock_valid_q,
    input logic           [LOCK_ENTRIES-1:0][LINE_ADDR_W-1:0] lock_line_q,
    input logic           [LOCK_ENTRIES-1:0][ NUM_HOSTS-1:0] lock_holders_q,
    input logic           [LOCK_ENTRIES-1:0]                lock_hit_q,
    input logic           [LOCK_ENTRIES-1:0][SFILT_WAY_W-1:0] lock_way_q,
    input logic           [LOCK_ENTRIES-1:0]                lock_bi_q,
    input logic           [LOCK_ENTRIES-1:0]                lock_recall_q,
    input logic                                             lock_issue_route_valid,
    input lam_owner_t                                       lock_issue_route,
    input logic                                             lock_release_route_valid,
    input lam_owner_t                                       lock_release_route,
    input logic                                             intake_lock_owner_valid,
    input logic           [LOCK_IDX_W-1:0]                  intake_lock_owner_lock,
    input logic                                             lock_intake_owner_wait,
    input logic                                             intake_lock_reserve_done,
    input logic           [LOCK_IDX_W-1:0]                  intake_lock_reserve_lock,
    input logic           [SFILT_WAY_W-1:0]                 intake_lock_reserve_way,
    input logic                                             sfilt_lock_reserve_done_valid,
    input logic           [LOCK_IDX_W-1:0]                  sfilt_lock_reserve_done_lock,
    input logic           [SFILT_WAY_W-1:0]                 sfilt_lock_reserve_done_way
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INTAKE
  sarb_stable_a :
  assert property (sarb_slice_valid && !slice_sarb_ready |=> sarb_slice_valid && $stable(
      sarb_slice_req
  ));

  no_lookup_while_busy_a :
  assert property (slice_xtbl_lookup_valid |-> !xtbl_slice_busy);

  lookup_per_request_a :
  assert property (slice_xtbl_lookup_valid == (sarb_slice_valid && slice_sarb_ready));

  // MEMORY MANAGER
  read_with_slot_a :
  assert property (lcache_mreq_rd_valid |-> mreq_lcache_rd_ready);

  write_slot_class_a :
  assert property (lcache_mreq_wr_alloc_valid |->
      (lcache_mreq_wr_alloc.writeback ? mreq_lcache_wr_can_wb : mreq_lcache_wr_can_req));

  write_data_at_d7_a :
  assert property (lcache_mreq_wr_alloc_valid |->
      ##7 (lcache_mreq_wr_data_valid && (lcache_mreq_wr_data.slot == $past(
      mreq_lcache_wr_slot, 7
  ))));

  write_data_has_alloc_a :
  assert property (lcache_mreq_wr_data_valid |-> $past(lcache_mreq_wr_alloc_valid, 7));

  // SPACING
  // A slot that reads an entry never issues within four cycles of a
  // four-stage producer of that entry.
  for (genvar stage = 0; stage < 3; stage++) begin : gen_spacing
    spacing_a :
    assert property (issue_pipe_valid && issue_pipe_slot.reads_entry && pipe_issue_fp_valid[stage]
        |-> pipe_issue_fp_entry[stage] != issue_pipe_slot.entry);
  end

  alu_stages_a :
  assert property (alu_pipe_valid_d6 == $past(pipe_alu_valid_d3, 3));

  // BACK-INVALIDATION
  // A slot that changes a line issues only once its lock entry has no BI
  // wait, no recall wait and no holder that was unmarked when its owner was
  // granted. A host marked then may stay in the mask, and software may
  // clear its mark before the slot issues, since the host has been reset.
  logic changing_slot;
  logic [LOCK_ENTRIES-1:0][NUM_HOSTS-1:0] grant_marked_q;

  assign changing_slot = issue_pipe_valid && changes_class(issue_pipe_slot.req_kind.cls)
      && (issue_pipe_slot.kind inside {SLOT_OP, SLOT_WRITE_MISS, SLOT_FILL});

  always_ff @(posedge clk) begin
    if (intake_lock_owner_valid && !lock_intake_owner_wait) begin
      grant_marked_q[intake_lock_owner_lock] <= csr_slice_unresp;
    end
    if (lock_issue_route_valid) begin
      grant_marked_q[lock_issue_route.lock] <= csr_slice_unresp;
    end
    if (lock_release_route_valid) begin
      grant_marked_q[lock_release_route.lock] <= csr_slice_unresp;
    end
  end

  change_without_holders_a :
  assert property (changing_slot |->
      ((lock_holders_q[issue_lock_grant_lock] & ~grant_marked_q[issue_lock_grant_lock]) == '0)
      && !lock_bi_q[issue_lock_grant_lock] && !lock_recall_q[issue_lock_grant_lock]);

  // A filter way is named by the lock entry of one line at most. Each entry
  // that takes a way by reservation is checked against every other entry.
  localparam int unsigned SFILT_SET_W = $clog2(SFILT_SETS_BUILT);

  function automatic logic [SFILT_SET_W-1:0] sfilt_set(logic [LINE_ADDR_W-1:0] line);
    return line[SFILT_SET_W:1];
  endfunction

  for (genvar lock = 0; lock < LOCK_ENTRIES; lock++) begin : gen_way_owner
    intake_way_unique_a :
    assert property (intake_lock_reserve_done && (intake_lock_reserve_lock != LOCK_IDX_W'(lock))
        && lock_valid_q[lock] && lock_hit_q[lock] |->
        (sfilt_set(lock_line_q[lock]) != sfilt_set(lock_line_q[intake_lock_reserve_lock]))
        || (lock_way_q[lock] != intake_lock_reserve_way));

    recall_way_unique_a :
    assert property (sfilt_lock_reserve_done_valid
        && (sfilt_lock_reserve_done_lock != LOCK_IDX_W'(lock)) && lock_valid_q[lock]
        && lock_hit_q[lock] |->
        (sfilt_set(lock_line_q[lock]) != sfilt_set(lock_line_q[sfilt_lock_reserve_done_lock]))
        || (lock_way_q[lock] != sfilt_lock_reserve_done_way));
  end

  // QUEUES WITH A SINGLE PUSH
  err_slot_room_a :
  assert property (intake_issue_err_valid |-> err_fifo_in_ready);

  fill_room_a :
  assert property (issue_miss_fill_valid |-> fill_fifo_in_ready);

  // COMPLETIONS
  two_completions_apart_a :
  assert property (pipe_resp_valid && wdone_resp_valid |-> pipe_resp_idx != wdone_resp_idx);

  trace_kind_known_a :
  assert property (slice_csr_trace_valid |-> !$isunknown(
      slice_csr_trace.kind
  ) && (slice_csr_trace.kind inside {TR_OP, TR_FOLD, TR_WRITEBACK, TR_FLUSH, TR_POISON_WB, TR_PROBE}));

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        slice_sarb_ready,
        lcache_mreq_rd_valid,
        lcache_mreq_wr_alloc_valid,
        lcache_mreq_wr_data_valid,
        issue_pipe_valid,
        pipe_resp_valid,
        wdone_resp_valid,
        slice_csr_trace_valid
      }
  ));

endmodule

bind lam_slice lam_slice_chk #(
    .SFILT_SETS_BUILT(LAM_SFILT_SETS)
) slice_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sarb_slice_valid          (sarb_slice_valid),
    .sarb_slice_req            (sarb_slice_req),
    .slice_sarb_ready          (slice_sarb_ready),
    .slice_xtbl_lookup_valid   (slice_xtbl_lookup_valid),
    .xtbl_slice_busy           (xtbl_slice_busy),
    .lcache_mreq_rd_valid      (lcache_mreq_rd_valid),
    .mreq_lcache_rd_ready      (mreq_lcache_rd_ready),
    .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
    .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
    .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
    .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
    .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
    .lcache_mreq_wr_data_valid (lcache_mreq_wr_data_valid),
    .lcache_mreq_wr_data       (lcache_mreq_wr_data),
    .issue_pipe_valid          (issue_pipe_valid),
    .issue_pipe_slot           (issue_pipe_slot),
    .pipe_issue_fp_valid       (pipe_issue_fp_valid),
    .pipe_issue_fp_entry       (pipe_issue_fp_entry),
    .pipe_alu_valid_d3         (pipe_alu_valid_d3),
    .alu_pipe_valid_d6         (alu_pipe_valid_d6),
    .pipe_resp_valid           (pipe_resp_valid),
    .pipe_resp_idx             (pipe_resp_idx),
    .wdone_resp_valid          (wdone_resp_valid),
    .wdone_resp_idx            (wdone_resp_idx),
    .slice_csr_trace_valid     (slice_csr_trace_valid),
    .slice_csr_trace           (slice_csr_trace),
    .intake_issue_err_valid    (intake_issue_err_valid),
    .err_fifo_in_ready         (u_issue.u_ready.err_fifo.in_ready),
    .issue_miss_fill_valid     (issue_miss_fill_valid),
    .fill_fifo_in_ready        (u_miss.fill_queue.in_ready),
    .issue_lock_grant_lock     (issue_lock_grant_lock),
    .csr_slice_unresp          (csr_slice_unresp),
    .lock_valid_q              (u_lock.valid_q),
    .lock_line_q               (u_lock.line_q),
    .lock_holders_q            (u_lock.holders_q),
    .lock_hit_q                (u_lock.hit_q),
    .lock_way_q                (u_lock.way_q),
    .lock_bi_q                 (u_lock.bi_q),
    .lock_recall_q             (u_lock.recall_q),
    .lock_issue_route_valid    (u_lock.lock_issue_route_valid),
    .lock_issue_route          (u_lock.lock_issue_route),
    .lock_release_route_valid  (u_lock.lock_release_route_valid),
    .lock_release_route        (u_lock.lock_release_route),
    .intake_lock_owner_valid   (u_lock.intake_lock_owner_valid),
    .intake_lock_owner_lock    (u_lock.intake_lock_owner_lock),
    .lock_intake_owner_wait    (u_lock.lock_intake_owner_wait),
    .intake_lock_reserve_done  (intake_lock_reserve_done),
    .intake_lock_reserve_lock  (intake_lock_reserve_lock),
    .intake_lock_reserve_way   (intake_lock_reserve_way),
    .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
    .sfilt_lock_reserve_done_lock(sfilt_lock_reserve_done_lock),
    .sfilt_lock_reserve_done_way(sfilt_lock_reserve_done_way)
);
