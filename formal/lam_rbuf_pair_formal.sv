// Formal harness of the request buffer's pair control, at eight entries.
module lam_rbuf_pair_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic                                      clk,
    input logic                                      intake_rbuf_alloc,
    input lam_payload_t                              intake_rbuf_payload,
    input logic                                      pipe_rbuf_rd_valid,
    input logic          [     IDX_W-1:0]            pipe_rbuf_rd_idx,
    input logic                                      pipe_rbuf_wr_valid,
    input logic          [     IDX_W-1:0]            pipe_rbuf_wr_idx,
    input lam_payload_t                              pipe_rbuf_wr_payload,
    input logic          [     IDX_W-1:0]            issue_rbuf_host_idx,
    input logic          [     IDX_W-1:0]            miss_rbuf_host_idx,
    input logic                                      intake_rbuf_pair_valid,
    input logic          [PAIR_IDX_W-1:0]            intake_rbuf_pair_entry,
    input logic                                      park_rbuf_decided_valid,
    input logic          [     IDX_W-1:0]            park_rbuf_decided_idx,
    input logic                                      park_rbuf_applied,
    input lam_pair_out_e                             park_rbuf_out,
    input logic          [     IDX_W-1:0]            issue_rbuf_err_idx,
    input logic                                      lock_rbuf_link_valid,
    input logic          [     IDX_W-1:0]            lock_rbuf_link_idx,
    input lam_link_t                                 lock_rbuf_link,
    input logic          [           1:0][IDX_W-1:0] lock_rbuf_next_idx,
    input logic                                      issue_rbuf_hold_valid,
    input logic          [     IDX_W-1:0]            issue_rbuf_hold_idx,
    input logic                                      pipe_rbuf_release_valid,
    input logic          [     IDX_W-1:0]            pipe_rbuf_release_idx,
    input logic                                      resp_rbuf_free_valid,
    input logic          [     IDX_W-1:0]            resp_rbuf_free_idx,
    input logic          [    HOST_W-1:0]            resp_rbuf_free_host,
    input logic                                      pipe_rbuf_done_valid,
    input logic          [     IDX_W-1:0]            pipe_rbuf_done_idx,
    input logic                                      xtbl_slice_snapshot
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // REQUEST BUFFER
  logic                           rbuf_intake_avail;
  logic          [     IDX_W-1:0] rbuf_intake_idx;
  lam_payload_t                   rbuf_pipe_rd_payload;
  logic          [    HOST_W-1:0] rbuf_issue_host;
  logic          [    HOST_W-1:0] rbuf_miss_host;
  logic                           rbuf_issue_pair;
  logic          [PAIR_IDX_W-1:0] rbuf_issue_pair_entry;
  logic                           rbuf_issue_decided;
  logic                           rbuf_issue_applied;
  lam_pair_out_e                  rbuf_issue_pair_out;
  logic                           rbuf_issue_err_pair;
  logic          [PAIR_IDX_W-1:0] rbuf_issue_err_pair_entry;
  lam_link_t     [           1:0] rbuf_lock_next;
  logic                           slice_hport_free_valid;
  logic          [    HOST_W-1:0] slice_hport_free_host;
  logic                           slice_xtbl_drained;

  lam_rbuf #(
      .LAM_PAIR(1'b1),
      .ENTRIES (ENTRIES)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_rbuf_alloc        (intake_rbuf_alloc),
      .intake_rbuf_payload      (intake_rbuf_payload),
      .pipe_rbuf_rd_valid       (pipe_rbuf_rd_valid),
      .pipe_rbuf_rd_idx         (pipe_rbuf_rd_idx),
      .pipe_rbuf_wr_valid       (pipe_rbuf_wr_valid),
      .pipe_rbuf_wr_idx         (pipe_rbuf_wr_idx),
      .pipe_rbuf_wr_payload     (pipe_rbuf_wr_payload),
      .issue_rbuf_host_idx      (issue_rbuf_host_idx),
      .miss_rbuf_host_idx       (miss_rbuf_host_idx),
      .intake_rbuf_pair_valid   (intake_rbuf_pair_valid),
      .intake_rbuf_pair_entry   (intake_rbuf_pair_entry),
      .park_rbuf_decided_valid  (park_rbuf_decided_valid),
      .park_rbuf_decided_idx    (park_rbuf_decided_idx),
      .park_rbuf_applied        (park_rbuf_applied),
      .park_rbuf_out            (park_rbuf_out),
      .issue_rbuf_err_idx       (issue_rbuf_err_idx),
      .lock_rbuf_link_valid     (lock_rbuf_link_valid),
      .lock_rbuf_link_idx       (lock_rbuf_link_idx),
      .lock_rbuf_link           (lock_rbuf_link),
      .lock_rbuf_next_idx       (lock_rbuf_next_idx),
      .issue_rbuf_hold_valid    (issue_rbuf_hold_valid),
      .issue_rbuf_hold_idx      (issue_rbuf_hold_idx),
      .pipe_rbuf_release_valid  (pipe_rbuf_release_valid),
      .pipe_rbuf_release_idx    (pipe_rbuf_release_idx),
      .resp_rbuf_free_valid     (resp_rbuf_free_valid),
      .resp_rbuf_free_idx       (resp_rbuf_free_idx),
      .resp_rbuf_free_host      (resp_rbuf_free_host),
      .pipe_rbuf_done_valid     (pipe_rbuf_done_valid),
      .pipe_rbuf_done_idx       (pipe_rbuf_done_idx),
      .xtbl_slice_snapshot      (xtbl_slice_snapshot),
      .rbuf_intake_avail        (rbuf_intake_avail),
      .rbuf_intake_idx          (rbuf_intake_idx),
      .rbuf_pipe_rd_payload     (rbuf_pipe_rd_payload),
      .rbuf_issue_host          (rbuf_issue_host),
      .rbuf_miss_host           (rbuf_miss_host),
      .rbuf_issue_pair          (rbuf_issue_pair),
      .rbuf_issue_pair_entry    (rbuf_issue_pair_entry),
      .rbuf_issue_decided       (rbuf_issue_decided),
      .rbuf_issue_applied       (rbuf_issue_applied),
      .rbuf_issue_pair_out      (rbuf_issue_pair_out),
      .rbuf_issue_err_pair      (rbuf_issue_err_pair),
      .rbuf_issue_err_pair_entry(rbuf_issue_err_pair_entry),
      .rbuf_lock_next           (rbuf_lock_next),
      .slice_hport_free_valid   (slice_hport_free_valid),
      .slice_hport_free_host    (slice_hport_free_host),
      .slice_xtbl_drained       (slice_xtbl_drained)
  );

  // SHADOW
  // Per entry, since its allocation: its pair fields, and whether the park
  // unit has marked it decided, with the applied flag and outcome of that
  // mark.
  logic          [ENTRIES-1:0]                 pair_q;
  logic          [ENTRIES-1:0][PAIR_IDX_W-1:0] entry_q;
  logic          [ENTRIES-1:0]                 decided_q;
  logic          [ENTRIES-1:0]                 applied_q;
  lam_pair_out_e [ENTRIES-1:0]                 out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q    <= '0;
      decided_q <= '0;
    end else begin
      if (park_rbuf_decided_valid) begin
        decided_q[park_rbuf_decided_idx] <= 1'b1;
        applied_q[park_rbuf_decided_idx] <= park_rbuf_applied;
        out_q[park_rbuf_decided_idx]     <= park_rbuf_out;
      end
      if (intake_rbuf_alloc) begin
        pair_q[rbuf_intake_idx]    <= intake_rbuf_pair_valid;
        entry_q[rbuf_intake_idx]   <= intake_rbuf_pair_entry;
        decided_q[rbuf_intake_idx] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // Intake allocates only an offered entry, and the park unit never marks
  // the entry that intake allocates in the same cycle, since a half is
  // decided long after its allocation.
  always_comb begin
    if (!rst_n) begin
      assume (!intake_rbuf_alloc && !park_rbuf_decided_valid);
    end else begin
      if (intake_rbuf_alloc) begin
        assume (rbuf_intake_avail);
      end
      if (intake_rbuf_alloc && park_rbuf_decided_valid) begin
        assume (park_rbuf_decided_idx != rbuf_intake_idx);
      end
    end
  end

  // PROPERTIES
  // The issue stage reads an entry's decided mark only after the park
  // unit's mark since the entry's allocation, with that mark's applied
  // flag and outcome.
  always_comb begin
    if (rst_n) begin
      assert (rbuf_issue_pair == pair_q[issue_rbuf_host_idx]);
      if (pair_q[issue_rbuf_host_idx]) begin
        assert (rbuf_issue_pair_entry == entry_q[issue_rbuf_host_idx]);
      end
      assert (rbuf_issue_decided == decided_q[issue_rbuf_host_idx]);
      if (decided_q[issue_rbuf_host_idx]) begin
        assert (rbuf_issue_applied == applied_q[issue_rbuf_host_idx]);
        assert (rbuf_issue_pair_out == out_q[issue_rbuf_host_idx]);
      end
      assert (rbuf_issue_err_pair == pair_q[issue_rbuf_err_idx]);
      if (pair_q[issue_rbuf_err_idx]) begin
        assert (rbuf_issue_err_pair_entry == entry_q[issue_rbuf_err_idx]);
      end
    end
  end

  // INDUCTION STATE
  always_comb begin
    if (rst_n) begin
      for (int index = 0; index < ENTRIES; index++) begin
        assert (dut.gen_pair.pair_q[index] == pair_q[index]);
        assert (dut.gen_pair.decided_q[index] == decided_q[index]);
        if (pair_q[index]) begin
          assert (dut.gen_pair.pair_entry_q[index] == entry_q[index]);
        end
        if (decided_q[index]) begin
          assert (dut.gen_pair.applied_q[index] == applied_q[index]);
          assert (dut.gen_pair.out_q[index] == out_q[index]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (rbuf_issue_decided && rbuf_issue_applied && rbuf_issue_pair);
      cover (rbuf_issue_decided && !rbuf_issue_applied && (rbuf_issue_pair_out == PO_COMPARE));
      cover (intake_rbuf_alloc && decided_q[rbuf_intake_idx]);
    end
  end

endmodule
