// Assertions for lam_lcache_miss, bound into every instance.
module lam_lcache_miss_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       m2_valid_q,
    input lam_miss_t  m2_q,
    input logic       no_way,
    input logic       tag_miss_victim_valid,
    input logic       pair_leave,
    input logic       retry,
    input lam_miss_t  retry_entry,
    input logic       hold_raise,
    input logic       miss_issue_ready_valid,
    input lam_ready_t miss_issue_ready,
    input logic       want_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PAIR HALVES
  // A pair half holds its set only while a way of it is free, and it leaves
  // without a line only when none is.
  pair_holds_free_set_a :
  assert property (hold_raise && m2_q.kind.pair |-> tag_miss_victim_valid);

  pair_leaves_full_set_a :
  assert property (pair_leave |-> !tag_miss_victim_valid);

  pair_leaves_once_a :
  assert property (pair_leave |-> m2_valid_q && no_way && m2_q.kind.pair && !retry && !want_ready
      && !hold_raise);

  pair_leaves_without_line_a :
  assert property (pair_leave |-> miss_issue_ready_valid && !miss_issue_ready.owner.cached
      && miss_issue_ready.owner.kind.pair && !miss_issue_ready.poison_wb);

  write_half_allocates_a :
  assert property (want_ready |-> !m2_q.kind.pair);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {m2_valid_q, retry, hold_raise, pair_leave, miss_issue_ready_valid}
  ));

endmodule

bind lam_lcache_miss lam_lcache_miss_chk miss_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .m2_valid_q            (m2_valid_q),
    .m2_q                  (m2_q),
    .no_way                (no_way),
    .tag_miss_victim_valid (tag_miss_victim_valid),
    .pair_leave            (pair_leave),
    .retry                 (retry),
    .retry_entry           (retry_entry),
    .hold_raise            (hold_raise),
    .miss_issue_ready_valid(miss_issue_ready_valid),
    .miss_issue_ready      (miss_issue_ready),
    .want_ready            (want_ready)
);
