// Formal harness of retirement for the probe and answer slots of pair halves.
module lam_lcache_retire_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic                       clk,
    input logic                       pipe_retire_valid_d7,
    input lam_slot_t                  pipe_retire_slot_d7,
    input lam_req_info_t              pipe_retire_info_d7,
    input logic          [DATA_W-1:0] pipe_retire_data_d7,
    input logic          [DATA_W-1:0] pipe_retire_ret_d7,
    input logic                       pipe_retire_match_d7,
    input lam_fflags_t                pipe_retire_flags_d7,
    input lam_fflags_t                tag_pipe_flags,
    input logic                       mreq_lcache_wr_done_valid,
    input lam_mwr_done_t              mreq_lcache_wr_done
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // RETIREMENT
  logic                            pipe_tag_flags_valid;
  lam_tag_flags_t                  pipe_tag_flags;
  logic                            pipe_rbuf_wr_valid;
  logic           [RBUF_IDX_W-1:0] pipe_rbuf_wr_idx;
  lam_payload_t                    pipe_rbuf_wr_payload;
  logic                            pipe_rbuf_release_valid;
  logic           [RBUF_IDX_W-1:0] pipe_rbuf_release_idx;
  logic                            pipe_rbuf_done_valid;
  logic           [RBUF_IDX_W-1:0] pipe_rbuf_done_idx;
  logic                            lcache_mreq_wr_data_valid;
  lam_mwr_data_t                   lcache_mreq_wr_data;
  logic                            pipe_lock_final_valid;
  logic           [LOCK_IDX_W-1:0] pipe_lock_final_lock;
  logic                            pipe_resp_valid;
  logic           [RBUF_IDX_W-1:0] pipe_resp_idx;
  lam_slice_rsp_t                  pipe_resp;
  logic                            wdone_resp_valid;
  logic           [RBUF_IDX_W-1:0] wdone_resp_idx;
  lam_slice_rsp_t                  wdone_resp;
  logic                            slice_csr_trace_valid;
  lam_trace_t                      slice_csr_trace;
  logic                            pipe_evt_hit;
  logic                            pipe_evt_miss;
  logic                            pipe_evt_writeback;
  logic                            pipe_evt_fold;
  logic                            pipe_evt_grant_refused;
  logic                            pipe_fflags_valid;
  lam_fflags_t                     pipe_fflags;
  logic                            retire_park_valid;
  logic           [PAIR_IDX_W-1:0] retire_park_entry;
  logic           [RBUF_IDX_W-1:0] retire_park_rbuf;
  lam_pair_vote_t                  retire_park_vote;
  lam_pair_out_e                   retire_park_out;
  logic                            retire_park_final;
  logic                            retire_pair_final_valid;
  logic           [PAIR_IDX_W-1:0] retire_pair_final_entry;
  logic                            pipe_evt_pair_applied;
  logic                            pipe_evt_pair_failed;
  logic                            pipe_evt_pair_retry;

  lam_lcache_retire dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_retire_valid_d7     (pipe_retire_valid_d7),
      .pipe_retire_slot_d7      (pipe_retire_slot_d7),
      .pipe_retire_info_d7      (pipe_retire_info_d7),
      .pipe_retire_data_d7      (pipe_retire_data_d7),
      .pipe_retire_ret_d7       (pipe_retire_ret_d7),
      .pipe_retire_match_d7     (pipe_retire_match_d7),
      .pipe_retire_flags_d7     (pipe_retire_flags_d7),
      .tag_pipe_flags           (tag_pipe_flags),
      .mreq_lcache_wr_done_valid(mreq_lcache_wr_done_valid),
      .mreq_lcache_wr_done      (mreq_lcache_wr_done),
      .pipe_tag_flags_valid     (pipe_tag_flags_valid),
      .pipe_tag_flags           (pipe_tag_flags),
      .pipe_rbuf_wr_valid       (pipe_rbuf_wr_valid),
      .pipe_rbuf_wr_idx         (pipe_rbuf_wr_idx),
      .pipe_rbuf_wr_payload     (pipe_rbuf_wr_payload),
      .pipe_rbuf_release_valid  (pipe_rbuf_release_valid),
      .pipe_rbuf_release_idx    (pipe_rbuf_release_idx),
      .pipe_rbuf_done_valid     (pipe_rbuf_done_valid),
      .pipe_rbuf_done_idx       (pipe_rbuf_done_idx),
      .lcache_mreq_wr_data_valid(lcache_mreq_wr_data_valid),
      .lcache_mreq_wr_data      (lcache_mreq_wr_data),
      .pipe_lock_final_valid    (pipe_lock_final_valid),
      .pipe_lock_final_lock     (pipe_lock_final_lock),
      .pipe_resp_valid          (pipe_resp_valid),
      .pipe_resp_idx            (pipe_resp_idx),
      .pipe_resp                (pipe_resp),
      .wdone_resp_valid         (wdone_resp_valid),
      .wdone_resp_idx           (wdone_resp_idx),
      .wdone_resp               (wdone_resp),
      .slice_csr_trace_valid    (slice_csr_trace_valid),
      .slice_csr_trace          (slice_csr_trace),
      .pipe_evt_hit             (pipe_evt_hit),
      .pipe_evt_miss            (pipe_evt_miss),
      .pipe_evt_writeback       (pipe_evt_writeback),
      .pipe_evt_fold            (pipe_evt_fold),
      .pipe_evt_grant_refused   (pipe_evt_grant_refused),
      .pipe_fflags_valid        (pipe_fflags_valid),
      .pipe_fflags              (pipe_fflags),
      .retire_park_valid        (retire_park_valid),
      .retire_park_entry        (retire_park_entry),
      .retire_park_rbuf         (retire_park_rbuf),
      .retire_park_vote         (retire_park_vote),
      .retire_park_out          (retire_park_out),
      .retire_park_final        (retire_park_final),
      .retire_pair_final_valid  (retire_pair_final_valid),
      .retire_pair_final_entry  (retire_pair_final_entry),
      .pipe_evt_pair_applied    (pipe_evt_pair_applied),
      .pipe_evt_pair_failed     (pipe_evt_pair_failed),
      .pipe_evt_pair_retry      (pipe_evt_pair_retry)
  );

  // ENVIRONMENT
  // Probes and answers are operation, read return or drop slots, never both
  // at once, and a read return is a probe (lam_lcache_issue's proof, carried
  // to D7 by lam_lcache_pipe's).
  always_comb begin
    if (pipe_retire_valid_d7 && (pipe_retire_slot_d7.probe || pipe_retire_slot_d7.answer)) begin
      assume (pipe_retire_slot_d7.kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP});
      assume (!(pipe_retire_slot_d7.probe && pipe_retire_slot_d7.answer));
      assume ((pipe_retire_slot_d7.kind != SLOT_READ_RET) || pipe_retire_slot_d7.probe);
    end
  end

  // PROPERTIES
  // A probe or an answer leaves the sticky flags, writes no memory data
  // and no request rewrite. An answer reports the pair not applied, with
  // match and flags 0, and a probe sends no response.
  lam_slot_t slot;
  logic keeps;

  assign slot  = pipe_retire_slot_d7;
  assign keeps = pipe_retire_valid_d7 && (slot.probe || slot.answer);

  always_comb begin
    if (rst_n && keeps) begin
      assert (!pipe_tag_flags_valid);
      assert (!lcache_mreq_wr_data_valid && !pipe_rbuf_wr_valid);
      if (slot.answer) begin
        assert (pipe_resp_valid && !pipe_resp.rsp.applied && !pipe_resp.rsp.match);
        assert (pipe_resp.rsp.flags == '0);
      end else begin
        assert (!pipe_resp_valid);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (keeps && slot.answer && (slot.kind == SLOT_OP) && pipe_resp_valid);
      cover (keeps && slot.probe && (slot.kind == SLOT_READ_RET) && retire_park_valid);
    end
  end

endmodule
