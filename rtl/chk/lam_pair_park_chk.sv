// Assertions for lam_pair_park, bound into every instance.
module lam_pair_park_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk,
    input logic                              rst_n,
    input logic                              issue_park_valid,
    input logic           [  PAIR_IDX_W-1:0] issue_park_entry,
    input lam_owner_t                        issue_park_owner,
    input logic                              retire_park_valid,
    input logic           [  PAIR_IDX_W-1:0] retire_park_entry,
    input logic           [  RBUF_IDX_W-1:0] retire_park_rbuf,
    input lam_pair_vote_t                    retire_park_vote,
    input logic                              retire_park_final,
    input logic                              pair_slice_dec_valid,
    input lam_pair_dec_t                     pair_slice_dec,
    input logic                              slice_pair_vote_valid,
    input lam_pair_vote_t                    slice_pair_vote,
    input logic                              park_issue_ready_valid,
    input lam_owner_t                        park_issue_ready,
    input logic                              park_rbuf_decided_valid,
    input logic           [  RBUF_IDX_W-1:0] park_rbuf_decided_idx,
    input logic                              park_rbuf_applied,
    input logic                              push_valid,
    input logic           [  PAIR_IDX_W-1:0] push_entry,
    input logic                              withdraw_go,
    input logic           [  PAIR_IDX_W-1:0] withdraw_entry,
    input logic                              probe_yes,
    input logic                              probe_no,
    input logic           [PAIR_ENTRIES-1:0] parked_q,
    input logic           [PAIR_ENTRIES-1:0] withdrawn_q,
    input logic           [PAIR_ENTRIES-1:0] pending_q,
    input lam_owner_t     [PAIR_ENTRIES-1:0] owner_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW OF THE PUSHES OWED
  // One push is owed per no vote of a probe and per decision.
  logic [PAIR_ENTRIES-1:0] owed_q;
  logic [PAIR_ENTRIES-1:0] probed_q;  // probe issued, vote not yet seen

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q   <= '0;
      probed_q <= '0;
    end else begin
      if (push_valid) begin
        owed_q[push_entry] <= 1'b0;
      end
      if (probe_no) begin
        owed_q[retire_park_entry] <= 1'b1;
      end
      if (pair_slice_dec_valid) begin
        owed_q[pair_slice_dec.entry] <= 1'b1;
      end
      if (retire_park_valid && !retire_park_final) begin
        probed_q[retire_park_entry] <= 1'b0;
      end
      if (issue_park_valid) begin
        probed_q[issue_park_entry] <= 1'b1;
      end
    end
  end

  // PROBES AND VOTES
  park_entry_free_a :
  assert property (issue_park_valid |-> !parked_q[issue_park_entry]
      && !pending_q[issue_park_entry] && !probed_q[issue_park_entry]);

  park_owner_is_pair_a :
  assert property (issue_park_valid |-> issue_park_owner.kind.pair);

  probe_vote_after_probe_a :
  assert property (retire_park_valid && !retire_park_final |-> probed_q[retire_park_entry]
      && (owner_q[retire_park_entry].rbuf == retire_park_rbuf));

  vote_names_entry_a :
  assert property (retire_park_valid |-> (retire_park_vote.entry == retire_park_entry)
      && (retire_park_vote.vote != PV_WITHDRAW));

  final_vote_is_no_a :
  assert property (retire_park_valid && retire_park_final |-> retire_park_vote.vote == PV_NO);

  // DECISIONS AND PUSHES
  decision_for_parked_a :
  assert property (pair_slice_dec_valid |-> parked_q[pair_slice_dec.entry]
      && !owed_q[pair_slice_dec.entry]);

  push_once_per_decision_a :
  assert property (push_valid |-> owed_q[push_entry]);

  no_vote_not_owed_a :
  assert property (probe_no |-> !owed_q[retire_park_entry] && !parked_q[retire_park_entry]);

  push_marks_decided_a :
  assert property (park_issue_ready_valid |-> park_rbuf_decided_valid
      && (park_rbuf_decided_idx == park_issue_ready.rbuf) && park_issue_ready.kind.pair);

  // FINAL SLOT AFTER THE DECISION
  // Per entry, from the ports: a yes vote waits for its decision, and an
  // applied decision is the only way to an applied final slot.
  logic [PAIR_ENTRIES-1:0] waiting_q;
  logic [PAIR_ENTRIES-1:0] applied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      applied_q <= '0;
    end else begin
      if (issue_park_valid) begin
        applied_q[issue_park_entry] <= 1'b0;
      end
      if (retire_park_valid && !retire_park_final && (retire_park_vote.vote == PV_YES)) begin
        waiting_q[retire_park_entry] <= 1'b1;
      end
      if (pair_slice_dec_valid) begin
        waiting_q[pair_slice_dec.entry] <= 1'b0;
        applied_q[pair_slice_dec.entry] <= pair_slice_dec.applied;
      end
    end
  end

  parked_waits_decision_a :
  assert property (park_issue_ready_valid |-> !waiting_q[push_entry]
      && !(retire_park_valid && (retire_park_entry == push_entry)));

  // A queued owner is pushed within PAIR_ENTRIES cycles.
  logic [PAIR_ENTRIES-1:0][5:0] owed_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_age_q <= '0;
    end else begin
      for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
        if (owed_q[entry] && !(push_valid && (push_entry == PAIR_IDX_W'(entry)))) begin
          owed_age_q[entry] <= owed_age_q[entry] + 6'(owed_age_q[entry] != '1);
        end else begin
          owed_age_q[entry] <= '0;
        end
      end
    end
  end

  for (genvar entry = 0; entry < PAIR_ENTRIES; entry++) begin : gen_entry
    push_in_time_a :
    assert property (int'(owed_age_q[entry]) < PAIR_ENTRIES);
  end

  applied_after_decision_a :
  assert property (park_rbuf_decided_valid && park_rbuf_applied |-> applied_q[push_entry]);

  // WITHDRAWALS
  withdraw_parked_once_a :
  assert property (withdraw_go |-> parked_q[withdraw_entry] && !withdrawn_q[withdraw_entry]);

  withdraw_not_with_vote_a :
  assert property (withdraw_go |-> !retire_park_valid);

  vote_port_registered_a :
  assert property (retire_park_valid |=> slice_pair_vote_valid && (slice_pair_vote == $past(
      retire_park_vote
  )));

  withdraw_sent_a :
  assert property (withdraw_go |=> slice_pair_vote_valid && (slice_pair_vote.vote == PV_WITHDRAW));

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        issue_park_valid,
        retire_park_valid,
        pair_slice_dec_valid,
        slice_pair_vote_valid,
        push_valid,
        withdraw_go,
        parked_q,
        pending_q
      }
  ));

endmodule

bind lam_pair_park lam_pair_park_chk park_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_park_valid       (issue_park_valid),
    .issue_park_entry       (issue_park_entry),
    .issue_park_owner       (issue_park_owner),
    .retire_park_valid      (retire_park_valid),
    .retire_park_entry      (retire_park_entry),
    .retire_park_rbuf       (retire_park_rbuf),
    .retire_park_vote       (retire_park_vote),
    .retire_park_final      (retire_park_final),
    .pair_slice_dec_valid   (pair_slice_dec_valid),
    .pair_slice_dec         (pair_slice_dec),
    .slice_pair_vote_valid  (slice_pair_vote_valid),
    .slice_pair_vote        (slice_pair_vote),
    .park_issue_ready_valid (park_issue_ready_valid),
    .park_issue_ready       (park_issue_ready),
    .park_rbuf_decided_valid(park_rbuf_decided_valid),
    .park_rbuf_decided_idx  (park_rbuf_decided_idx),
    .park_rbuf_applied      (park_rbuf_applied),
    .push_valid             (push_valid),
    .push_entry             (push_entry),
    .withdraw_go            (withdraw_go),
    .withdraw_entry         (withdraw_entry),
    .probe_yes              (probe_yes),
    .probe_no               (probe_no),
    .parked_q               (parked_q),
    .withdrawn_q            (withdrawn_q),
    .pending_q              (pending_q),
    .owner_q                (owner_q)
);

// Assertions for the pair control of lam_rbuf, bound into every instance.
module lam_rbuf_pair_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter  bit          LAM_PAIR = 1'b1,
    parameter  int unsigned ENTRIES  = RBUF_ENTRIES,
    localparam int unsigned IDX_W    = $clog2(ENTRIES)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           intake_rbuf_alloc,
    input logic          [     IDX_W-1:0] rbuf_intake_idx,
    input logic                           intake_rbuf_pair_valid,
    input logic          [PAIR_IDX_W-1:0] intake_rbuf_pair_entry,
    input logic                           park_rbuf_decided_valid,
    input logic          [     IDX_W-1:0] park_rbuf_decided_idx,
    input logic                           park_rbuf_applied,
    input lam_pair_out_e                  park_rbuf_out,
    input logic          [     IDX_W-1:0] issue_rbuf_host_idx,
    input logic                           rbuf_issue_pair,
    input logic          [PAIR_IDX_W-1:0] rbuf_issue_pair_entry,
    input logic                           rbuf_issue_decided,
    input logic                           rbuf_issue_applied,
    input lam_pair_out_e                  rbuf_issue_pair_out
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW OF EACH ENTRY
  // Since its allocation: its pair fields, and the park unit's decided
  // mark with its applied flag and outcome.
  logic          [ENTRIES-1:0]                 pair_q;
  logic          [ENTRIES-1:0][PAIR_IDX_W-1:0] entry_q;
  logic          [ENTRIES-1:0]                 decided_q;
  logic          [ENTRIES-1:0]                 applied_q;
  lam_pair_out_e [ENTRIES-1:0]                 out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q    <= '0;
      entry_q   <= '0;
      decided_q <= '0;
      applied_q <= '0;
      out_q     <= {ENTRIES{PO_RETRY}};
    end else begin
      if (park_rbuf_decided_valid) begin
        decided_q[park_rbuf_decided_idx] <= 1'b1;
        applied_q[park_rbuf_decided_idx] <= park_rbuf_applied;
        out_q[park_rbuf_decided_idx]     <= park_rbuf_out;
      end
      if (intake_rbuf_alloc) begin
        pair_q[rbuf_intake_idx]    <= LAM_PAIR && intake_rbuf_pair_valid;
        entry_q[rbuf_intake_idx]   <= intake_rbuf_pair_entry;
        decided_q[rbuf_intake_idx] <= 1'b0;
      end
    end
  end

  decided_not_allocated_a :
  assert property (intake_rbuf_alloc && park_rbuf_decided_valid
      |-> park_rbuf_decided_idx != rbuf_intake_idx);

  // The issue stage reads the decided mark only after the park unit's mark
  // since the entry's allocation, with that mark's applied flag. The index
  // is unknown while the ready FIFO's head has never been written.
  logic index_known;

  assign index_known = !$isunknown(issue_rbuf_host_idx);

  pair_control_read_a :
  assert property (index_known |-> (rbuf_issue_pair == pair_q[issue_rbuf_host_idx])
      && (rbuf_issue_decided == decided_q[issue_rbuf_host_idx])
      && (!pair_q[issue_rbuf_host_idx]
      || (rbuf_issue_pair_entry == entry_q[issue_rbuf_host_idx])));

  decided_mark_read_a :
  assert property (index_known && decided_q[issue_rbuf_host_idx]
      |-> (rbuf_issue_applied == applied_q[issue_rbuf_host_idx])
      && (rbuf_issue_pair_out == out_q[issue_rbuf_host_idx]));

endmodule

bind lam_rbuf lam_rbuf_pair_chk #(
    .LAM_PAIR(LAM_PAIR),
    .ENTRIES (ENTRIES)
) rbuf_pair_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .intake_rbuf_alloc      (intake_rbuf_alloc),
    .rbuf_intake_idx        (rbuf_intake_idx),
    .intake_rbuf_pair_valid (intake_rbuf_pair_valid),
    .intake_rbuf_pair_entry (intake_rbuf_pair_entry),
    .park_rbuf_decided_valid(park_rbuf_decided_valid),
    .park_rbuf_decided_idx  (park_rbuf_decided_idx),
    .park_rbuf_applied      (park_rbuf_applied),
    .park_rbuf_out          (park_rbuf_out),
    .issue_rbuf_host_idx    (issue_rbuf_host_idx),
    .rbuf_issue_pair        (rbuf_issue_pair),
    .rbuf_issue_pair_entry  (rbuf_issue_pair_entry),
    .rbuf_issue_decided     (rbuf_issue_decided),
    .rbuf_issue_applied     (rbuf_issue_applied),
    .rbuf_issue_pair_out    (rbuf_issue_pair_out)
);
