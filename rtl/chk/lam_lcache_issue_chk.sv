// Assertions for lam_lcache_issue, bound into every instance.
module lam_lcache_issue_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       sel_ready,
    input logic       head_spaced,
    input lam_ready_t ready_head,
    input logic       head_pair,
    input logic       rbuf_issue_decided,
    input logic       issue_pipe_valid,
    input lam_slot_t  issue_pipe_slot,
    input logic       issue_lock_final_valid,
    input logic       issue_lock_final_fill,
    input logic       issue_lock_holder_valid,
    input logic       issue_rbuf_hold_valid,
    input logic       issue_tag_update_valid,
    input logic       issue_park_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SPACING
  // An EVICT reads no entry, so it needs no spacing.
  issued_owner_spaced_a :
  assert property (sel_ready && ready_head.owner.cached && !ready_head.poison_wb
      && (ready_head.owner.kind.cls != CL_EVICT) |-> head_spaced);

  // PAIR HALVES
  // A WRITE or fetching half hands its lock over only in its final slot,
  // which issues once the half is decided.
  half_final_decided_a :
  assert property (sel_ready && head_pair && !ready_head.poison_wb && issue_lock_final_valid
      |-> rbuf_issue_decided);

  probe_keeps_lock_a :
  assert property (issue_pipe_valid && issue_pipe_slot.probe |-> !issue_lock_final_valid
      && !issue_lock_final_fill && !issue_lock_holder_valid && !issue_rbuf_hold_valid
      && issue_park_valid && issue_pipe_slot.pair && !issue_pipe_slot.answer);

  probe_of_half_a :
  assert property (issue_park_valid |-> issue_pipe_valid && issue_pipe_slot.probe);

  answer_is_final_a :
  assert property (issue_pipe_valid && issue_pipe_slot.answer |-> issue_lock_final_valid
      && !issue_tag_update_valid && issue_pipe_slot.pair && !issue_pipe_slot.applied);

  answer_or_applied_a :
  assert property (issue_pipe_valid && issue_pipe_slot.pair && !issue_pipe_slot.probe
      && (issue_pipe_slot.kind != SLOT_ERROR) |-> issue_pipe_slot.answer
      != issue_pipe_slot.applied);

endmodule

bind lam_lcache_issue lam_lcache_issue_chk issue_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sel_ready              (sel_ready),
    .head_spaced            (head_spaced),
    .ready_head             (ready_head),
    .head_pair              (head_pair),
    .rbuf_issue_decided     (rbuf_issue_decided),
    .issue_pipe_valid       (issue_pipe_valid),
    .issue_pipe_slot        (issue_pipe_slot),
    .issue_lock_final_valid (issue_lock_final_valid),
    .issue_lock_final_fill  (issue_lock_final_fill),
    .issue_lock_holder_valid(issue_lock_holder_valid),
    .issue_rbuf_hold_valid  (issue_rbuf_hold_valid),
    .issue_tag_update_valid (issue_tag_update_valid),
    .issue_park_valid       (issue_park_valid)
);
