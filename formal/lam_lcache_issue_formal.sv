// Formal harness of the issue stage's slots of pair halves.
module lam_lcache_issue_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic                                               clk,
    input logic                                               intake_issue_ready_valid,
    input lam_ready_t                                         intake_issue_ready,
    input logic                                               lock_issue_route_valid,
    input lam_owner_t                                         lock_issue_route,
    input logic                                               lock_release_route_valid,
    input lam_owner_t                                         lock_release_route,
    input logic                                               lock_release_route_blocked,
    input logic                                               miss_issue_ready_valid,
    input lam_ready_t                                         miss_issue_ready,
    input logic                                               park_issue_ready_valid,
    input lam_owner_t                                         park_issue_ready,
    input logic                                               intake_issue_err_valid,
    input lam_err_slot_t                                      intake_issue_err,
    input logic                                               mreq_lcache_ret_valid,
    input lam_mrd_ret_t                                       mreq_lcache_ret,
    input logic                                               miss_issue_evict_valid,
    input lam_evict_t                                         miss_issue_evict,
    input logic                                               miss_issue_fill_space,
    input logic                                               mreq_lcache_wr_can_req,
    input logic                                               mreq_lcache_wr_can_wb,
    input logic            [  WR_SLOT_W-1:0]                  mreq_lcache_wr_slot,
    input lam_tag_info_t                                      tag_issue_info,
    input logic                                               tag_issue_evict_poison,
    input logic            [  NUM_HOSTS-1:0]                  tag_issue_evict_hosts,
    input logic            [  NUM_HOSTS-1:0]                  tag_issue_walk_hosts,
    input logic            [LINE_ADDR_W-1:0]                  lock_issue_line,
    input logic                                               lock_issue_grantable,
    input logic            [     HOST_W-1:0]                  rbuf_issue_host,
    input logic                                               rbuf_issue_pair,
    input logic            [ PAIR_IDX_W-1:0]                  rbuf_issue_pair_entry,
    input logic                                               rbuf_issue_decided,
    input logic                                               rbuf_issue_applied,
    input lam_pair_out_e                                      rbuf_issue_pair_out,
    input logic                                               rbuf_issue_err_pair,
    input logic            [ PAIR_IDX_W-1:0]                  rbuf_issue_err_pair_entry,
    input logic            [            2:0]                  pipe_issue_fp_valid,
    input logic            [            2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry,
    input logic                                               flush_issue_valid,
    input lam_flush_slot_t                                    flush_issue,
    input logic                                               flush_issue_urgent
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ISSUE STAGE
  logic                              issue_intake_err_space;
  logic                              issue_miss_evict_pop;
  logic                              issue_miss_fill_valid;
  lam_fill_ar_t                      issue_miss_fill;
  logic                              lcache_mreq_wr_alloc_valid;
  lam_mwr_alloc_t                    lcache_mreq_wr_alloc;
  logic            [CACHE_IDX_W-1:0] issue_tag_entry;
  logic            [CACHE_IDX_W-1:0] issue_tag_evict_entry;
  logic                              issue_tag_update_valid;
  lam_tag_update_t                   issue_tag_update;
  logic                              issue_tag_hosts_valid;
  lam_tag_hosts_t                    issue_tag_hosts;
  logic            [CACHE_IDX_W-1:0] issue_tag_walk_entry;
  logic            [ LOCK_IDX_W-1:0] issue_lock_line_lock;
  logic                              issue_lock_final_valid;
  logic            [ LOCK_IDX_W-1:0] issue_lock_final_lock;
  logic                              issue_lock_final_fill;
  logic            [CACHE_IDX_W-1:0] issue_lock_final_entry;
  logic                              issue_lock_final_evict;
  logic            [ LOCK_IDX_W-1:0] issue_lock_grant_lock;
  logic            [     HOST_W-1:0] issue_lock_grant_host;
  logic                              issue_lock_holder_valid;
  logic                              issue_lock_holder_add;
  logic            [ LOCK_IDX_W-1:0] issue_lock_holder_lock;
  logic            [     HOST_W-1:0] issue_lock_holder_host;
  logic            [ RBUF_IDX_W-1:0] issue_rbuf_host_idx;
  logic                              issue_rbuf_hold_valid;
  logic            [ RBUF_IDX_W-1:0] issue_rbuf_hold_idx;
  logic            [ RBUF_IDX_W-1:0] issue_rbuf_err_idx;
  logic                              issue_park_valid;
  logic            [ PAIR_IDX_W-1:0] issue_park_entry;
  lam_owner_t                        issue_park_owner;
  logic                              issue_flush_take;
  logic                              issue_pipe_valid;
  lam_slot_t                         issue_pipe_slot;
  logic            [     DATA_W-1:0] issue_pipe_data;

  lam_lcache_issue #(
      .LAM_PAIR(1'b1)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .intake_issue_ready_valid  (intake_issue_ready_valid),
      .intake_issue_ready        (intake_issue_ready),
      .lock_issue_route_valid    (lock_issue_route_valid),
      .lock_issue_route          (lock_issue_route),
      .lock_release_route_valid  (lock_release_route_valid),
      .lock_release_route        (lock_release_route),
      .lock_release_route_blocked(lock_release_route_blocked),
      .miss_issue_ready_valid    (miss_issue_ready_valid),
      .miss_issue_ready          (miss_issue_ready),
      .park_issue_ready_valid    (park_issue_ready_valid),
      .park_issue_ready          (park_issue_ready),
      .intake_issue_err_valid    (intake_issue_err_valid),
      .intake_issue_err          (intake_issue_err),
      .mreq_lcache_ret_valid     (mreq_lcache_ret_valid),
      .mreq_lcache_ret           (mreq_lcache_ret),
      .miss_issue_evict_valid    (miss_issue_evict_valid),
      .miss_issue_evict          (miss_issue_evict),
      .miss_issue_fill_space     (miss_issue_fill_space),
      .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
      .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
      .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
      .tag_issue_info            (tag_issue_info),
      .tag_issue_evict_poison    (tag_issue_evict_poison),
      .tag_issue_evict_hosts     (tag_issue_evict_hosts),
      .tag_issue_walk_hosts      (tag_issue_walk_hosts),
      .lock_issue_line           (lock_issue_line),
      .lock_issue_grantable      (lock_issue_grantable),
      .rbuf_issue_host           (rbuf_issue_host),
      .rbuf_issue_pair           (rbuf_issue_pair),
      .rbuf_issue_pair_entry     (rbuf_issue_pair_entry),
      .rbuf_issue_decided        (rbuf_issue_decided),
      .rbuf_issue_applied        (rbuf_issue_applied),
      .rbuf_issue_pair_out       (rbuf_issue_pair_out),
      .rbuf_issue_err_pair       (rbuf_issue_err_pair),
      .rbuf_issue_err_pair_entry (rbuf_issue_err_pair_entry),
      .pipe_issue_fp_valid       (pipe_issue_fp_valid),
      .pipe_issue_fp_entry       (pipe_issue_fp_entry),
      .flush_issue_valid         (flush_issue_valid),
      .flush_issue               (flush_issue),
      .flush_issue_urgent        (flush_issue_urgent),
      .issue_intake_err_space    (issue_intake_err_space),
      .issue_miss_evict_pop      (issue_miss_evict_pop),
      .issue_miss_fill_valid     (issue_miss_fill_valid),
      .issue_miss_fill           (issue_miss_fill),
      .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
      .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
      .issue_tag_entry           (issue_tag_entry),
      .issue_tag_evict_entry     (issue_tag_evict_entry),
      .issue_tag_update_valid    (issue_tag_update_valid),
      .issue_tag_update          (issue_tag_update),
      .issue_tag_hosts_valid     (issue_tag_hosts_valid),
      .issue_tag_hosts           (issue_tag_hosts),
      .issue_tag_walk_entry      (issue_tag_walk_entry),
      .issue_lock_line_lock      (issue_lock_line_lock),
      .issue_lock_final_valid    (issue_lock_final_valid),
      .issue_lock_final_lock     (issue_lock_final_lock),
      .issue_lock_final_fill     (issue_lock_final_fill),
      .issue_lock_final_entry    (issue_lock_final_entry),
      .issue_lock_final_evict    (issue_lock_final_evict),
      .issue_lock_grant_lock     (issue_lock_grant_lock),
      .issue_lock_grant_host     (issue_lock_grant_host),
      .issue_lock_holder_valid   (issue_lock_holder_valid),
      .issue_lock_holder_add     (issue_lock_holder_add),
      .issue_lock_holder_lock    (issue_lock_holder_lock),
      .issue_lock_holder_host    (issue_lock_holder_host),
      .issue_rbuf_host_idx       (issue_rbuf_host_idx),
      .issue_rbuf_hold_valid     (issue_rbuf_hold_valid),
      .issue_rbuf_hold_idx       (issue_rbuf_hold_idx),
      .issue_rbuf_err_idx        (issue_rbuf_err_idx),
      .issue_park_valid          (issue_park_valid),
      .issue_park_entry          (issue_park_entry),
      .issue_park_owner          (issue_park_owner),
      .issue_flush_take          (issue_flush_take),
      .issue_pipe_valid          (issue_pipe_valid),
      .issue_pipe_slot           (issue_pipe_slot),
      .issue_pipe_data           (issue_pipe_data)

  );

  // ENVIRONMENT
  // Only a WRITE or fetching half has the pair kind, and it is never a
  // poison rewrite. Its fill comes back as a fill, not as READ data.
  always_comb begin
    if (dut.sel_ready && dut.ready_head.owner.kind.pair) begin
      assume (dut.ready_head.owner.kind.cls inside {CL_WRITE, CL_FETCH});
      assume (!dut.ready_head.poison_wb);
    end
    if (dut.sel_ret && dut.ret_ctx.req_kind.pair) begin
      assume (dut.ret_ctx.req_kind.cls inside {CL_WRITE, CL_FETCH});
      assume (dut.ret_ctx.kind == RD_FILL);
    end
  end

  // PROPERTIES
  lam_slot_t slot;
  logic half;  // slot of a WRITE or fetching half
  logic applied;  // the half's pair is decided applied
  logic keeps;  // probe or answer

  assign slot = issue_pipe_slot;
  assign half = issue_pipe_valid && slot.req_kind.pair;
  assign applied = rbuf_issue_decided && rbuf_issue_applied;
  assign keeps = slot.probe || slot.answer;

  always_comb begin
    // Probes and answers are operation, read return or drop slots of
    // halves, and a drop slot writes no entry.
    if (rst_n && issue_pipe_valid && keeps) begin
      assert (half && !(slot.probe && slot.answer));
      assert (slot.kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP});
      if (slot.kind == SLOT_DROP) begin
        assert (!slot.writes_entry);
      end
    end

    if (rst_n && half) begin
      // Until its pair is decided applied, a half issues a probe, an
      // answer or the fold of its line, never an update and never a write
      // to memory.
      if (!applied) begin
        assert (keeps || (slot.kind == SLOT_FOLD));
        assert (!slot.applied);
        assert (!lcache_mreq_wr_alloc_valid);
      end

      // A probe or an answer changes no state, poison or posting host of
      // the line, except the fill that a probe installs.
      if (keeps && (slot.kind != SLOT_READ_RET)) begin
        assert (!issue_tag_update_valid && !issue_tag_hosts_valid);
      end
      if (slot.kind == SLOT_READ_RET) begin
        assert (slot.probe && issue_tag_update_valid && !issue_tag_update.retag);
        assert ((issue_tag_update.state == CS_DIRTY) && (issue_tag_update.fmt == ACC_NONE));
        assert (issue_tag_update.poison == slot.poison);
        assert (issue_tag_hosts_valid && issue_tag_hosts.clear && (issue_tag_hosts.set == '0));
      end

      // The fold ahead of a probe keeps the line's format and poison.
      if (slot.kind == SLOT_FOLD) begin
        assert (issue_tag_update_valid && (issue_tag_update.state == CS_FOLDING));
        assert ((issue_tag_update.fmt == tag_issue_info.fmt) && !issue_tag_update.retag);
        assert (issue_tag_update.poison == tag_issue_info.poison);
        assert (!issue_tag_hosts_valid && !issue_lock_final_valid);
      end

      // A half issues its final slot, which hands its lock on, only once
      // decided, and an answer carries the outcome it was given.
      if (!rbuf_issue_decided) begin
        assert (!issue_lock_final_valid && !slot.answer && !slot.applied);
      end
      if (slot.answer) begin
        assert (issue_lock_final_valid && (slot.pair_out == rbuf_issue_pair_out));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (half && slot.answer && (slot.kind == SLOT_OP));
      cover (half && slot.answer && (slot.kind == SLOT_DROP));
      cover (half && slot.probe && (slot.kind == SLOT_READ_RET));
      cover (half && slot.probe && (slot.kind == SLOT_OP));
      cover (half && (slot.kind == SLOT_FOLD));
      cover (half && slot.applied && issue_tag_update_valid);
    end
  end

endmodule
