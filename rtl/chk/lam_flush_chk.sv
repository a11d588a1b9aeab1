// Assertions for lam_flush, bound into every instance.
module lam_flush_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned COUNT_W = 9
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic            [      HOST_W-1:0]                            intake_flush_host,
    input logic                                                          flush_start,
    input logic                                                          count_up,
    input logic            [      HOST_W-1:0]                            up_host_q,
    input logic            [  RBUF_IDX_W-1:0]                            up_rbuf_q,
    input logic                                                          up_epoch_q,
    input logic                                                          count_down,
    input logic                                                          down_epoch,
    input logic            [      HOST_W-1:0]                            pipe_resp_host,
    input logic            [   NUM_HOSTS-1:0]                            epoch_q,
    input logic            [   NUM_HOSTS-1:0][         1:0][COUNT_W-1:0] posted_q,
    input logic            [RBUF_ENTRIES-1:0]                            counted_q,
    input logic                                                          start_q,
    input logic            [      HOST_W-1:0]                            start_host_q,
    input logic            [   NUM_HOSTS-1:0][         2:0]              state_q,
    input logic                                                          walk_active_q,
    input logic            [      HOST_W-1:0]                            walk_host_q,
    input logic            [   NUM_HOSTS-1:0][WR_SLOTS-1:0]              wait_q,
    input logic            [   NUM_HOSTS-1:0]                            err_q,
    input logic            [    WR_SLOTS-1:0]                            busy_q,
    input logic                                                          flush_issue_valid,
    input lam_flush_slot_t                                               flush_issue,
    input logic                                                          issue_flush_take,
    input logic                                                          mreq_flush_wr_fail_valid,
    input logic            [   NUM_HOSTS-1:0]                            mreq_flush_wr_fail_hosts,
    input logic            [   NUM_HOSTS-1:0]                            failed_q,
    input logic                                                          flush_tag_dirty_valid,
    input logic                                                          flush_tag_hold_valid,
    input logic            [ CACHE_IDX_W-1:0]                            flush_tag_hold_entry,
    input logic                                                          miss_tag_grant_valid,
    input logic            [ CACHE_IDX_W-1:0]                            tag_miss_victim_entry,
    input logic                                                          slice_csr_trace_valid,
    input lam_trace_t                                                    slice_csr_trace
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Codes of the unit's per-host states
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] WALK = 3'd3;
  localparam logic [2:0] WRITES = 3'd4;
  localparam logic [2:0] DONE = 3'd5;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE FLUSH PER HOST
  one_flush_per_host_a :
  assert property (flush_start |-> (state_q[intake_flush_host] == IDLE)
      && !(start_q && (start_host_q == intake_flush_host)));

  // POSTED-OP COUNTS
  count_no_overflow_a :
  assert property (count_up |-> posted_q[up_host_q][up_epoch_q] != '1);

  count_no_underflow_a :
  assert property (count_down |-> posted_q[pipe_resp_host][down_epoch] != '0);

  counted_once_a :
  assert property (count_up |-> !counted_q[up_rbuf_q]);

  // WALK
  logic [NUM_HOSTS-1:0] walking;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_walking
    assign walking[host] = (state_q[host] == WALK);
  end

  one_walking_host_a :
  assert property ($onehot0(walking));

  walker_host_walks_a :
  assert property (walk_active_q |-> walking[walk_host_q]);

  walking_host_has_walker_a :
  assert property ((walking != '0) |-> walk_active_q);

  walk_slot_from_walker_a :
  assert property (flush_issue_valid && !flush_issue.done |-> walk_active_q
      && (flush_issue.host == walk_host_q)
      && (flush_issue.info.state inside {CS_DIRTY, CS_ACCUM, CS_FOLDING}));

  held_entry_not_victim_a :
  assert property (miss_tag_grant_valid && flush_tag_hold_valid |->
      tag_miss_victim_entry != flush_tag_hold_entry);

  walk_record_of_flush_a :
  assert property (slice_csr_trace_valid && (slice_csr_trace.kind == TR_WRITEBACK)
      && (slice_csr_trace.op == OP_FLUSH) |-> state_q[slice_csr_trace.host] inside {WALK, WRITES});

  // WRITES WAITED FOR
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_host
    waits_in_flight_a :
    assert property ((wait_q[host] & ~busy_q) == '0);

    idle_waits_nothing_a :
    assert property (state_q[host] == IDLE |-> wait_q[host] == '0);
  end

  // FAILED ATTEMPTS
  // Only a B that lam_mreq took for a waiting slot fails a FLUSH or makes a
  // line dirty again, so a stray B changes neither.
  dirty_from_taken_b_a :
  assert property (flush_tag_dirty_valid |-> mreq_flush_wr_fail_valid);

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_error
    error_from_taken_b_a :
    assert property ($rose(err_q[host]) |-> $past(mreq_flush_wr_fail_valid));
  end

  // FAILED WRITEBACK MARKS
  // A host's mark rises only from a failed attempt of a slot that carries
  // the host, and falls only when the host's FLUSH completes, which reports
  // it. A mark raised in the completion cycle stays.
  logic completion;

  assign completion = issue_flush_take && flush_issue.done;

  completion_status_a :
  assert property (completion |-> (flush_issue.status == ST_MEM_ERR)
      == (err_q[flush_issue.host] || failed_q[flush_issue.host]));

  // The per-host terms are module-level vectors, because the coverage
  // simulator's $past of a signal declared in a generate loop reads the
  // first iteration's signal.
  logic [NUM_HOSTS-1:0] host_completion;
  logic [NUM_HOSTS-1:0] host_failure;

  assign host_completion = completion ? (NUM_HOSTS'(1) << flush_issue.host) : '0;
  assign host_failure = mreq_flush_wr_fail_valid ? mreq_flush_wr_fail_hosts : '0;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_failed
    failed_from_slot_hosts_a :
    assert property ($rose(failed_q[host]) |-> $past(host_failure[host]));

    failed_cleared_by_completion_a :
    assert property ($fell(failed_q[host]) |-> $past(host_completion[host]));

    completion_clears_failed_a :
    assert property (host_completion[host] && !host_failure[host] |=> !failed_q[host]);

    failure_kept_at_completion_a :
    assert property (host_failure[host] |=> failed_q[host]);
  end

  failed_reported_c :
  cover property (completion && failed_q[flush_issue.host] && !err_q[flush_issue.host]);

  // SLOTS
  take_offered_a :
  assert property (issue_flush_take |-> flush_issue_valid);

  completion_when_done_a :
  assert property (issue_flush_take && flush_issue.done |->
      (state_q[flush_issue.host] == DONE) && (wait_q[flush_issue.host] == '0));

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({state_q, walk_active_q, flush_issue_valid, busy_q, epoch_q}));

endmodule

bind lam_flush lam_flush_chk #(
    .COUNT_W(COUNT_W)
) flush_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .intake_flush_host       (intake_flush_host),
    .flush_start             (flush_start),
    .count_up                (count_up),
    .up_host_q               (up_host_q),
    .up_rbuf_q               (up_rbuf_q),
    .up_epoch_q              (up_epoch_q),
    .count_down              (count_down),
    .down_epoch              (down_epoch),
    .pipe_resp_host          (pipe_resp_host),
    .epoch_q                 (epoch_q),
    .posted_q                (posted_q),
    .counted_q               (counted_q),
    .start_q                 (start_q),
    .start_host_q            (start_host_q),
    .state_q                 (state_q),
    .walk_active_q           (walk_active_q),
    .walk_host_q             (walk_host_q),
    .wait_q                  (wait_q),
    .err_q                   (err_q),
    .busy_q                  (busy_q),
    .flush_issue_valid       (flush_issue_valid),
    .flush_issue             (flush_issue),
    .issue_flush_take        (issue_flush_take),
    .mreq_flush_wr_fail_valid(mreq_flush_wr_fail_valid),
    .mreq_flush_wr_fail_hosts(mreq_flush_wr_fail_hosts),
    .failed_q                (failed_q),
    .flush_tag_dirty_valid   (flush_tag_dirty_valid),
    .flush_tag_hold_valid    (flush_tag_hold_valid),
    .flush_tag_hold_entry    (flush_tag_hold_entry),
    .miss_tag_grant_valid    (miss_tag_grant_valid),
    .tag_miss_victim_entry   (tag_miss_victim_entry),
    .slice_csr_trace_valid   (slice_csr_trace_valid),
    .slice_csr_trace         (slice_csr_trace)
);
