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
    input lam_ready_t ready_head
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

endmodule

bind lam_lcache_issue lam_lcache_issue_chk issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sel_ready  (sel_ready),
    .head_spaced(head_spaced),
    .ready_head (ready_head)
);
