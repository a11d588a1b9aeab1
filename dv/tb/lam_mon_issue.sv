// Counts of D0 cycles in which a ready owner could issue, and of those that issued nothing.
module lam_mon_issue
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned DEPTH = LOCK_ENTRIES,
    parameter int unsigned WAIT_STAGES = 4,
    parameter int unsigned WRITE_W = 1
) (
    // Whole records come in, and only some of their fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    fifo_head_valid,
    input lam_ready_t                              fifo_head,
    input logic       [$bits(lam_ready_t)-1:0]     fifo_storage    [DEPTH],
    input logic       [     $clog2(DEPTH)-1:0]     fifo_read_ptr,
    input logic       [   $clog2(DEPTH+1)-1:0]     fifo_store_count,
    input logic                                    write_head_valid,
    input logic       [           WRITE_W-1:0]     write_head,
    input logic       [           WRITE_W-1:0]     write_storage   [DEPTH],
    input logic       [     $clog2(DEPTH)-1:0]     write_read_ptr,
    input logic       [   $clog2(DEPTH+1)-1:0]     write_store_count,
    input logic       [       WAIT_STAGES-1:0]     wait_valid,
    input lam_ready_t [       WAIT_STAGES-1:0]     wait_owner,
    input logic       [                   2:0]     fp_valid,
    input logic       [                   2:0][CACHE_IDX_W-1:0] fp_entry,
    input logic                                    wr_can_req,
    input logic                                    rewrite_hold,
    input logic                                    issue_valid,
    input lam_slot_t                               issue_slot
    /* verilator lint_on UNUSEDSIGNAL */
);

  longint unsigned ready_cycles;  // some owner waits, issuable or not
  longint unsigned owner_cycles;  // some owner could issue
  longint unsigned lost_cycles;  // some owner could issue, no slot issued
  longint unsigned write_blocked_cycles;  // some owner waits for a write slot only
  longint unsigned write_wait_cycles;  // as above, no other owner could issue and no slot issued
  longint unsigned walk_fold_cycles;  // some owner could issue, a walk or fold slot issued

  // OWNER CHECKS
  // Spacing and write slots as D0 applies them
  function automatic bit needs_write(lam_ready_t ready);
    return ready.poison_wb || !ready.owner.cached;
  endfunction

  function automatic bit clear(lam_ready_t ready);
    if (ready.poison_wb) return wr_can_req && !rewrite_hold;
    if (!ready.owner.cached) return wr_can_req;
    for (int stage = 0; stage < 3; stage++) begin
      if (fp_valid[stage] && (fp_entry[stage] == ready.owner.entry)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit write_only(lam_ready_t ready);
    return needs_write(ready) && !wr_can_req && !(ready.poison_wb && rewrite_hold);
  endfunction

  // A write queue entry is a request write with its poison rewrite flag on top.
  function automatic lam_ready_t request_write(logic [WRITE_W-1:0] entry);
    lam_ready_t ready = '0;
    ready.poison_wb = entry[WRITE_W-1];
    return ready;
  endfunction

  // COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_cycles <= 0;
      owner_cycles <= 0;
      lost_cycles <= 0;
      write_blocked_cycles <= 0;
      write_wait_cycles <= 0;
      walk_fold_cycles <= 0;
    end else begin
      bit waiting;
      bit issuable;
      bit write_waiting;
      lam_ready_t ready;
      waiting = 1'b0;
      issuable = 1'b0;
      write_waiting = 1'b0;

      if (fifo_head_valid) begin
        waiting = 1'b1;
        issuable |= clear(fifo_head);
        write_waiting |= write_only(fifo_head);
      end
      for (int position = 0; position < int'(fifo_store_count); position++) begin
        ready = lam_ready_t'(fifo_storage[(int'(fifo_read_ptr) + position) % DEPTH]);
        waiting = 1'b1;
        issuable |= clear(ready);
        write_waiting |= write_only(ready);
      end
      if (write_head_valid) begin
        waiting = 1'b1;
        issuable |= clear(request_write(write_head));
        write_waiting |= write_only(request_write(write_head));
      end
      for (int position = 0; position < int'(write_store_count); position++) begin
        ready = request_write(write_storage[(int'(write_read_ptr) + position) % DEPTH]);
        waiting = 1'b1;
        issuable |= clear(ready);
        write_waiting |= write_only(ready);
      end
      for (int stage = 0; stage < WAIT_STAGES; stage++) begin
        if (wait_valid[stage]) begin
          waiting = 1'b1;
          issuable |= clear(wait_owner[stage]);
        end
      end

      if (waiting) ready_cycles <= ready_cycles + 1;
      if (issuable) owner_cycles <= owner_cycles + 1;
      if (issuable && !issue_valid) lost_cycles <= lost_cycles + 1;
      if (write_waiting) write_blocked_cycles <= write_blocked_cycles + 1;
      if (!issuable && write_waiting && !issue_valid) write_wait_cycles <= write_wait_cycles + 1;
      if (issuable && issue_valid && (issue_slot.kind inside {SLOT_FLUSH_WB, SLOT_FLUSH, SLOT_FOLD}))
        walk_fold_cycles <= walk_fold_cycles + 1;
    end
  end

endmodule

bind lam_lcache_issue lam_mon_issue #(
    .WAIT_STAGES(lam_lcache_pkg::SPACING_WAIT_STAGES),
    .WRITE_W    ($bits(lam_lcache_pkg::lam_write_wait_t))
) issue_mon (
    .clk              (clk),
    .rst_n            (rst_n),
    .fifo_head_valid  (u_ready.fifo_valid),
    .fifo_head        (u_ready.fifo_head),
    .fifo_storage     (u_ready.ready_fifo.storage_q),
    .fifo_read_ptr    (u_ready.ready_fifo.read_ptr_q),
    .fifo_store_count (u_ready.ready_fifo.store_count_q),
    .write_head_valid (u_ready.write_valid),
    .write_head       (u_ready.write_head),
    .write_storage    (u_ready.write_fifo.storage_q),
    .write_read_ptr   (u_ready.write_fifo.read_ptr_q),
    .write_store_count(u_ready.write_fifo.store_count_q),
    .wait_valid       (u_ready.wait_valid_q),
    .wait_owner       (u_ready.wait_q),
    .fp_valid         (pipe_issue_fp_valid),
    .fp_entry         (pipe_issue_fp_entry),
    .wr_can_req       (mreq_lcache_wr_can_req),
    .rewrite_hold     (rewrite_hold),
    .issue_valid      (issue_pipe_valid),
    .issue_slot       (issue_pipe_slot)
);
