// Assertions for lam_lcache_tag, bound into every instance.
module lam_lcache_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LINES = 256,
    parameter int unsigned TAG_BITS = 29,
    localparam int unsigned ENTRY_W = $clog2(LINES)
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                         clk,
    input logic                                         rst_n,
    input lam_cstate_e     [  LINES-1:0]                state_q,
    input logic            [  LINES-1:0][ TAG_BITS-1:0] tag_q,
    input logic            [  LINES-1:0]                pinned_q,
    input logic            [  LINES-1:0]                writing_q,
    input logic                                         miss_tag_grant_valid,
    input logic                                         miss_tag_grant_evict,
    input logic                                         tag_miss_victim_valid,
    input lam_cstate_e                                  tag_miss_victim_state,
    input logic            [ENTRY_W-1:0]                victim_entry,
    input logic                                         intake_tag_pin_valid,
    input logic            [ENTRY_W-1:0]                pin_entry,
    input logic                                         lock_tag_unpin_valid,
    input logic            [ENTRY_W-1:0]                unpin_entry,
    input logic                                         issue_tag_update_valid,
    input lam_tag_update_t                              issue_tag_update,
    input logic            [ENTRY_W-1:0]                update_entry,
    input logic            [  LINES-1:0][NUM_HOSTS-1:0] hosts_q,
    input logic                                         issue_tag_hosts_valid,
    input lam_tag_hosts_t                               issue_tag_hosts,
    input logic            [ENTRY_W-1:0]                hosts_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE ENTRY PER LINE
  for (genvar first = 0; first < LINES; first++) begin : gen_first
    for (genvar second = first + 1; second < LINES; second++) begin : gen_second
      if ((first / CACHE_WAYS) == (second / CACHE_WAYS)) begin : gen_same_set
        one_entry_per_line_a :
        assert property (!((state_q[first] != CS_INVALID) && (state_q[second] != CS_INVALID)
            && (tag_q[first] == tag_q[second])));
      end
    end
  end

  // VICTIM CHOICE
  victim_candidate_a :
  assert property (miss_tag_grant_valid |-> tag_miss_victim_valid && !pinned_q[victim_entry]
      && (state_q[victim_entry] inside {CS_INVALID, CS_CLEAN, CS_DIRTY, CS_ACCUM}));

  written_line_kept_a :
  assert property (miss_tag_grant_valid |-> !writing_q[victim_entry]);

  written_line_not_retagged_a :
  assert property (issue_tag_update_valid && issue_tag_update.retag |-> !writing_q[update_entry]);

  for (genvar entry = 0; entry < LINES; entry++) begin : gen_written
    written_line_cached_a :
    assert property (writing_q[entry] |->
        (state_q[entry] inside {CS_CLEAN, CS_DIRTY, CS_ACCUM, CS_FOLDING}));
  end

  evict_dirty_only_a :
  assert property (miss_tag_grant_valid |->
      miss_tag_grant_evict == (tag_miss_victim_state inside {CS_DIRTY, CS_ACCUM}));

  // WRITERS MEET ON NO ENTRY
  grant_not_pinned_now_a :
  assert property (miss_tag_grant_valid && intake_tag_pin_valid |-> victim_entry != pin_entry);

  grant_not_updated_a :
  assert property (miss_tag_grant_valid && issue_tag_update_valid |-> victim_entry != update_entry);

  pin_not_unpinned_a :
  assert property (intake_tag_pin_valid && lock_tag_unpin_valid |-> pin_entry != unpin_entry);

  // PINS
  pin_stable_line_a :
  assert property (intake_tag_pin_valid |-> !pinned_q[pin_entry]
      && (state_q[pin_entry] inside {CS_CLEAN, CS_DIRTY, CS_ACCUM, CS_FOLDING}));

  unpin_pinned_a :
  assert property (lock_tag_unpin_valid |-> pinned_q[unpin_entry]);

  // Issue changes only entries that a lock pins or that are in flight, and
  // the entry of a walk writeback, which is the only update to Clean.
  update_owned_a :
  assert property (issue_tag_update_valid |-> pinned_q[update_entry]
      || (state_q[update_entry] inside {CS_FILLING, CS_EVICTING})
      || (issue_tag_update.state == CS_CLEAN));

  walk_writeback_of_written_state_a :
  assert property (issue_tag_update_valid && (issue_tag_update.state == CS_CLEAN) |->
      state_q[update_entry] inside {CS_DIRTY, CS_ACCUM, CS_FOLDING});

  // STATE TRANSITIONS
  fill_from_filling_a :
  assert property (issue_tag_update_valid && (state_q[update_entry] == CS_FILLING) |->
      issue_tag_update.state inside {CS_DIRTY, CS_ACCUM});

  evict_to_filling_a :
  assert property (issue_tag_update_valid && (state_q[update_entry] == CS_EVICTING) |->
      issue_tag_update.state == CS_FILLING && issue_tag_update.retag);

  // POSTING HOSTS
  // The hosts are cleared by the fill of a new line and by a writeback as
  // its slot issues, and a host is added only by a posted op of an owner,
  // whose entry is pinned. An entry with no line has none.
  hosts_clear_at_fill_or_writeback_a :
  assert property (issue_tag_hosts_valid && issue_tag_hosts.clear |->
      (state_q[hosts_entry] == CS_FILLING) || (issue_tag_update_valid
      && (update_entry == hosts_entry) && (issue_tag_update.retag
      || (issue_tag_update.state == CS_CLEAN))));

  hosts_set_by_one_owner_a :
  assert property (issue_tag_hosts_valid && (issue_tag_hosts.set != '0) |-> $onehot(
      issue_tag_hosts.set
  ) && pinned_q[hosts_entry]);

  hosts_update_not_victim_a :
  assert property (issue_tag_hosts_valid && miss_tag_grant_valid |-> hosts_entry != victim_entry);

  for (genvar entry = 0; entry < LINES; entry++) begin : gen_hosts
    hosts_only_with_line_a :
    assert property (state_q[entry] inside {CS_INVALID, CS_FILLING} |-> hosts_q[entry] == '0);
  end

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({state_q, pinned_q, miss_tag_grant_valid, issue_tag_update_valid}));

endmodule

bind lam_lcache_tag lam_lcache_chk #(
    .LINES   (LINES),
    .TAG_BITS(TAG_BITS)
) lcache_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .state_q               (state_q),
    .tag_q                 (tag_q),
    .pinned_q              (pinned_q),
    .writing_q             (writing_q),
    .miss_tag_grant_valid  (miss_tag_grant_valid),
    .miss_tag_grant_evict  (miss_tag_grant_evict),
    .tag_miss_victim_valid (tag_miss_victim_valid),
    .tag_miss_victim_state (tag_miss_victim_state),
    .victim_entry          (victim_entry),
    .intake_tag_pin_valid  (intake_tag_pin_valid),
    .pin_entry             (pin_entry),
    .lock_tag_unpin_valid  (lock_tag_unpin_valid),
    .unpin_entry           (unpin_entry),
    .issue_tag_update_valid(issue_tag_update_valid),
    .issue_tag_update      (issue_tag_update),
    .update_entry          (update_entry),
    .hosts_q               (hosts_q),
    .issue_tag_hosts_valid (issue_tag_hosts_valid),
    .issue_tag_hosts       (issue_tag_hosts),
    .hosts_entry           (hosts_entry)
);

// Assertions for the pair slots in lam_lcache_pipe, bound into every instance.
module lam_lcache_pipe_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk,
    input logic                      rst_n,
    input logic         [       7:1] valid_q,
    input lam_slot_t    [       7:1] slot_q,
    input logic                      pipe_alu_valid_d3,
    input lam_alu_ctl_t              pipe_alu_ctl_d3,
    input lam_cline_t                pipe_alu_line_d3,
    input lam_cline_t                alu_pipe_line_d3,
    input logic         [DATA_W-1:0] pipe_alu_data_d3,
    input logic                      cache_write,
    input lam_cline_t                line_d7_q,
    input logic                      pipe_intake_rewrite_next
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic keeps_line_d3;
  logic applied_update_d3;

  assign keeps_line_d3 = valid_q[3] && (slot_q[3].probe || slot_q[3].answer);
  assign applied_update_d3 = valid_q[3] && (slot_q[3].kind == SLOT_OP) && slot_q[3].applied
      && slot_q[3].req_kind.pair;

  // PROBES AND ANSWERS
  // Their line leaves the ALU as it came in, so D7 writes back at most the
  // fill or an ECC correction.
  probe_answer_keeps_line_a :
  assert property (keeps_line_d3 && pipe_alu_valid_d3 |->
      (alu_pipe_line_d3 == pipe_alu_line_d3) && (pipe_alu_ctl_d3.op inside {OP_READ, OP_CAS}));

  probe_answer_alu_control_a :
  assert property (keeps_line_d3 && pipe_alu_valid_d3 |->
      (pipe_alu_ctl_d3.op inside {OP_READ, OP_CAS}) && !pipe_alu_ctl_d3.fold
      && !pipe_alu_ctl_d3.combine && ((pipe_alu_ctl_d3.op != OP_CAS)
      || (pipe_alu_data_d3[DATA_W-1:DATA_W/2] == pipe_alu_data_d3[DATA_W/2-1:0])));

  // The line given to the ALU at D3 is the one written back at D7.
  logic       [7:4] sent_q;
  lam_cline_t [7:4] sent_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[6:4], keeps_line_d3 && pipe_alu_valid_d3};
    end
  end

  always_ff @(posedge clk) begin
    sent_line_q <= {sent_line_q[6:4], pipe_alu_line_d3};
  end

  probe_answer_writes_read_line_a :
  assert property (valid_q[7] && (slot_q[7].probe || slot_q[7].answer) && cache_write
      |-> sent_q[7] && (line_d7_q == sent_line_q[7]));

  probe_answer_single_stage_a :
  assert property (keeps_line_d3 |-> !(pipe_alu_ctl_d3.op inside {OP_FETCH_FADD, OP_FADD_P})
      && !pipe_alu_ctl_d3.fold);

  probe_answer_writes_own_line_a :
  assert property (valid_q[7] && (slot_q[7].probe || slot_q[7].answer) && slot_q[7].writes_entry
      |-> slot_q[7].reads_entry || (slot_q[7].kind == SLOT_READ_RET));

  probe_no_rewrite_a :
  assert property (valid_q[6] && slot_q[6].probe |-> !pipe_intake_rewrite_next);

  probe_not_answer_a :
  assert property (valid_q[7] |-> !(slot_q[7].probe && (slot_q[7].answer || slot_q[7].applied)));

  // APPLIED FINAL SLOTS
  // The update of a WRITE or fetching half is made whatever the line's
  // poison.
  applied_final_updates_a :
  assert property (applied_update_d3 |-> pipe_alu_valid_d3 && (pipe_alu_ctl_d3.op != OP_READ));

  applied_final_writes_a :
  assert property (valid_q[7] && (slot_q[7].kind == SLOT_OP) && slot_q[7].applied
      && slot_q[7].req_kind.pair |-> cache_write);

endmodule

bind lam_lcache_pipe lam_lcache_pipe_chk lcache_pipe_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .valid_q                 (valid_q),
    .slot_q                  (slot_q),
    .pipe_alu_valid_d3       (pipe_alu_valid_d3),
    .pipe_alu_ctl_d3         (pipe_alu_ctl_d3),
    .pipe_alu_line_d3        (pipe_alu_line_d3),
    .alu_pipe_line_d3        (alu_pipe_line_d3),
    .pipe_alu_data_d3        (pipe_alu_data_d3),
    .cache_write             (cache_write),
    .line_d7_q               (line_d7_q),
    .pipe_intake_rewrite_next(pipe_intake_rewrite_next)
);

// Assertions for the pair slots in lam_lcache_retire, bound into every instance.
module lam_lcache_retire_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_retire_valid_d7,
    input lam_slot_t                       pipe_retire_slot_d7,
    input lam_req_info_t                   pipe_retire_info_d7,
    input logic                            pipe_tag_flags_valid,
    input logic                            pipe_rbuf_wr_valid,
    input logic                            lcache_mreq_wr_data_valid,
    input logic                            pipe_rbuf_done_valid,
    input logic                            pipe_resp_valid,
    input lam_slice_rsp_t                  pipe_resp,
    input logic                            slice_csr_trace_valid,
    input lam_trace_t                      slice_csr_trace,
    input logic                            retire_park_valid,
    input logic           [PAIR_IDX_W-1:0] retire_park_entry,
    input lam_pair_vote_t                  retire_park_vote,
    input logic                            retire_park_final,
    input logic                            retire_pair_final_valid,
    input logic           [PAIR_IDX_W-1:0] retire_pair_final_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic valid;
  lam_slot_t slot;
  logic probe;
  logic answer;

  assign valid  = pipe_retire_valid_d7;
  assign slot   = pipe_retire_slot_d7;
  assign probe  = valid && slot.probe;
  assign answer = valid && slot.answer;

  // HALVES PROBED ONCE, THEN ONE FINAL SLOT
  // Kept by request-buffer entry: a WRITE or fetching half probes once and
  // then has one final slot, which is its only response.
  logic [RBUF_ENTRIES-1:0] probed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probed_q <= '0;
    end else if (probe) begin
      probed_q[slot.rbuf] <= 1'b1;
    end else if (retire_pair_final_valid) begin
      probed_q[slot.rbuf] <= 1'b0;
    end
  end

  probe_of_admitted_half_a :
  assert property (probe |-> slot.pair && slot.req_kind.pair
      && (slot.kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP}));

  one_probe_per_half_a :
  assert property (probe |-> !probed_q[slot.rbuf]);

  final_after_probe_a :
  assert property (retire_pair_final_valid && slot.req_kind.pair && (slot.kind != SLOT_ERROR)
      |-> probed_q[slot.rbuf]);

  final_with_response_a :
  assert property (valid && slot.pair && pipe_resp_valid |-> retire_pair_final_valid
      && (retire_pair_final_entry == slot.pair_entry));

  final_only_with_response_a :
  assert property (retire_pair_final_valid |-> pipe_resp_valid && slot.pair);

  // PROBES
  probe_no_response_a :
  assert property (probe |-> !pipe_resp_valid && !pipe_rbuf_wr_valid && !pipe_tag_flags_valid
      ##1 !pipe_rbuf_done_valid);

  probe_votes_a :
  assert property (probe |-> retire_park_valid && !retire_park_final
      && (retire_park_entry == slot.pair_entry) && (retire_park_vote.entry == slot.pair_entry)
      && (retire_park_vote.vote != PV_WITHDRAW));

  probe_record_a :
  assert property (probe |=> slice_csr_trace_valid && (slice_csr_trace.kind == TR_PROBE)
      && slice_csr_trace.pair && !slice_csr_trace.applied);

  no_line_probe_retries_a :
  assert property (probe && (slot.kind == SLOT_DROP) |->
      (retire_park_vote.vote == PV_NO) && (retire_park_vote.cls == PV_RETRY));

  // ERROR SLOTS OF ADMITTED HALVES
  error_slot_votes_no_a :
  assert property (valid && slot.pair && (slot.kind == SLOT_ERROR) |-> retire_park_valid
      && retire_park_final && (retire_park_vote.vote == PV_NO)
      && (retire_park_vote.cls == PV_OTHER));

  park_only_probe_or_error_a :
  assert property (retire_park_valid |-> valid && slot.pair
      && (slot.probe || (slot.kind == SLOT_ERROR)));

  // ANSWERS
  answer_keeps_flags_a :
  assert property (answer |-> !pipe_tag_flags_valid && !pipe_rbuf_wr_valid);

  probe_answer_no_memory_write_a :
  assert property (probe || answer |-> !lcache_mreq_wr_data_valid);

  answer_response_a :
  assert property (answer |-> pipe_resp_valid && !pipe_resp.rsp.applied && !pipe_resp.rsp.match
      && (pipe_resp.rsp.flags == '0) && pipe_resp.rsp.pair);

  // RESPONSE PAIR FIELDS
  response_pair_bit_a :
  assert property (pipe_resp_valid && valid |-> (pipe_resp.rsp.pair == pipe_retire_info_d7.pair)
      && (pipe_resp.rsp.applied -> slot.pair) && (!pipe_resp.rsp.pair -> !pipe_resp.rsp.half));

  applied_cas_matches_a :
  assert property (pipe_resp_valid && valid && pipe_resp.rsp.applied
      && (pipe_retire_info_d7.op == OP_CAS) |-> pipe_resp.rsp.match);

endmodule

bind lam_lcache_retire lam_lcache_retire_chk lcache_retire_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pipe_retire_valid_d7     (pipe_retire_valid_d7),
    .pipe_retire_slot_d7      (pipe_retire_slot_d7),
    .pipe_retire_info_d7      (pipe_retire_info_d7),
    .pipe_tag_flags_valid     (pipe_tag_flags_valid),
    .pipe_rbuf_wr_valid       (pipe_rbuf_wr_valid),
    .lcache_mreq_wr_data_valid(lcache_mreq_wr_data_valid),
    .pipe_rbuf_done_valid     (pipe_rbuf_done_valid),
    .pipe_resp_valid          (pipe_resp_valid),
    .pipe_resp                (pipe_resp),
    .slice_csr_trace_valid    (slice_csr_trace_valid),
    .slice_csr_trace          (slice_csr_trace),
    .retire_park_valid        (retire_park_valid),
    .retire_park_entry        (retire_park_entry),
    .retire_park_vote         (retire_park_vote),
    .retire_park_final        (retire_park_final),
    .retire_pair_final_valid  (retire_pair_final_valid),
    .retire_pair_final_entry  (retire_pair_final_entry)
);

// Assertions for the slots of pair halves in lam_lcache_issue, bound into every instance.
module lam_lcache_issue_pair_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            clk,
    input logic            rst_n,
    input logic            sel_ready,
    input logic            sel_ret,
    input lam_ready_t      ready_head,
    input lam_rd_ctx_t     ret_ctx,
    input logic            rbuf_issue_decided,
    input logic            rbuf_issue_applied,
    input lam_pair_out_e   rbuf_issue_pair_out,
    input lam_tag_info_t   tag_issue_info,
    input logic            issue_pipe_valid,
    input lam_slot_t       issue_pipe_slot,
    input logic            issue_tag_update_valid,
    input lam_tag_update_t issue_tag_update,
    input logic            issue_tag_hosts_valid,
    input lam_tag_hosts_t  issue_tag_hosts,
    input logic            issue_lock_final_valid,
    input logic            lcache_mreq_wr_alloc_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  lam_slot_t slot;
  logic half;  // slot of a WRITE or fetching half
  logic applied;  // the half's pair is decided applied
  logic keeps;  // probe or answer

  assign slot = issue_pipe_slot;
  assign half = issue_pipe_valid && slot.req_kind.pair;
  assign applied = rbuf_issue_decided && rbuf_issue_applied;
  assign keeps = issue_pipe_valid && (slot.probe || slot.answer);

  // WHAT A HALF IS
  half_head_changes_a :
  assert property (sel_ready && ready_head.owner.kind.pair |-> !ready_head.poison_wb
      && (ready_head.owner.kind.cls inside {CL_WRITE, CL_FETCH}));

  half_return_is_fill_a :
  assert property (sel_ret && ret_ctx.req_kind.pair |-> (ret_ctx.kind == RD_FILL)
      && (ret_ctx.req_kind.cls inside {CL_WRITE, CL_FETCH}));

  probe_answer_form_a :
  assert property (keeps |-> half && !(slot.probe && slot.answer)
      && (slot.kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP})
      && ((slot.kind != SLOT_DROP) || !slot.writes_entry));

  // NO CHANGE BEFORE AN APPLIED DECISION
  unapplied_half_keeps_line_a :
  assert property (half && !applied |-> (keeps || (slot.kind == SLOT_FOLD)) && !slot.applied
      && !lcache_mreq_wr_alloc_valid);

  probe_answer_keep_state_a :
  assert property (keeps && (slot.kind != SLOT_READ_RET) |-> !issue_tag_update_valid
      && !issue_tag_hosts_valid);

  fill_probe_state_a :
  assert property (half && (slot.kind == SLOT_READ_RET) |-> slot.probe && issue_tag_update_valid
      && !issue_tag_update.retag && (issue_tag_update.state == CS_DIRTY)
      && (issue_tag_update.fmt == ACC_NONE) && (issue_tag_update.poison == slot.poison)
      && issue_tag_hosts_valid && issue_tag_hosts.clear && (issue_tag_hosts.set == '0));

  half_fold_keeps_state_a :
  assert property (half && (slot.kind == SLOT_FOLD) |-> issue_tag_update_valid
      && (issue_tag_update.state == CS_FOLDING) && (issue_tag_update.fmt == tag_issue_info.fmt)
      && (issue_tag_update.poison == tag_issue_info.poison) && !issue_tag_update.retag
      && !issue_tag_hosts_valid && !issue_lock_final_valid);

  // FINAL SLOT ONLY ONCE DECIDED
  half_final_after_decision_a :
  assert property (half && !rbuf_issue_decided |-> !issue_lock_final_valid && !slot.answer
      && !slot.applied);

  answer_outcome_a :
  assert property (half && slot.answer |-> issue_lock_final_valid
      && (slot.pair_out == rbuf_issue_pair_out));

endmodule

bind lam_lcache_issue lam_lcache_issue_pair_chk issue_pair_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sel_ready                 (sel_ready),
    .sel_ret                   (sel_ret),
    .ready_head                (ready_head),
    .ret_ctx                   (ret_ctx),
    .rbuf_issue_decided        (rbuf_issue_decided),
    .rbuf_issue_applied        (rbuf_issue_applied),
    .rbuf_issue_pair_out       (rbuf_issue_pair_out),
    .tag_issue_info            (tag_issue_info),
    .issue_pipe_valid          (issue_pipe_valid),
    .issue_pipe_slot           (issue_pipe_slot),
    .issue_tag_update_valid    (issue_tag_update_valid),
    .issue_tag_update          (issue_tag_update),
    .issue_tag_hosts_valid     (issue_tag_hosts_valid),
    .issue_tag_hosts           (issue_tag_hosts),
    .issue_lock_final_valid    (issue_lock_final_valid),
    .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid)
);
