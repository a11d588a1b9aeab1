// Formal harness of one slice's park unit at the design's 32 pair entries, with a shadow of each half.
module lam_pair_park_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    localparam int unsigned ENTRIES = PAIR_ENTRIES,
    localparam int unsigned AGE_W   = $clog2(ENTRIES + 2)
) (
    input logic clk,

    input logic                            issue_valid,
    input logic           [PAIR_IDX_W-1:0] issue_entry,
    input lam_owner_t                      issue_owner,
    input logic                            retire_valid,
    input logic           [PAIR_IDX_W-1:0] retire_entry,
    input logic           [RBUF_IDX_W-1:0] retire_rbuf,
    input lam_pair_vote_t                  retire_vote,
    input lam_pair_out_e                   retire_out,
    input logic                            retire_final,
    input logic                            final_valid,
    input logic           [PAIR_IDX_W-1:0] final_entry,
    input logic           [          31:0] set_hold,
    input logic                            dec_valid,
    input lam_pair_dec_t                   dec
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // PARK UNIT
  logic                            vote_valid;
  lam_pair_vote_t                  vote;
  logic                            pair_final_valid;
  logic           [PAIR_IDX_W-1:0] pair_final_entry;
  logic                            ready_valid;
  lam_owner_t                      ready;
  logic                            decided_valid;
  logic           [RBUF_IDX_W-1:0] decided_idx;
  logic                            applied;
  lam_pair_out_e                   out;

  lam_pair_park dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .issue_park_valid       (issue_valid),
      .issue_park_entry       (issue_entry),
      .issue_park_owner       (issue_owner),
      .retire_park_valid      (retire_valid),
      .retire_park_entry      (retire_entry),
      .retire_park_rbuf       (retire_rbuf),
      .retire_park_vote       (retire_vote),
      .retire_park_out        (retire_out),
      .retire_park_final      (retire_final),
      .retire_pair_final_valid(final_valid),
      .retire_pair_final_entry(final_entry),
      .miss_park_set_hold     (set_hold),
      .slice_pair_vote_valid  (vote_valid),
      .slice_pair_vote        (vote),
      .pair_slice_dec_valid   (dec_valid),
      .pair_slice_dec         (dec),
      .slice_pair_final_valid (pair_final_valid),
      .slice_pair_final_entry (pair_final_entry),
      .park_issue_ready_valid (ready_valid),
      .park_issue_ready       (ready),
      .park_rbuf_decided_valid(decided_valid),
      .park_rbuf_decided_idx  (decided_idx),
      .park_rbuf_applied      (applied),
      .park_rbuf_out          (out)
  );

  // SHADOW
  // Per entry, the half of this slice: idle, probed, parked after a yes vote
  // or due for its final slot after a no vote or a decision. A due half
  // keeps the outcome it was given, and whether a decision said applied.
  typedef enum logic [1:0] {
    H_IDLE   = 2'd0,
    H_PROBED = 2'd1,
    H_PARKED = 2'd2,
    H_DUE    = 2'd3
  } half_e;

  function automatic lam_pair_out_e out_of(lam_pair_cls_e cls);
    return (cls == PV_RETRY) ? PO_RETRY : ((cls == PV_COMPARE) ? PO_COMPARE : PO_NOT_APPLIED);
  endfunction

  half_e         [ENTRIES-1:0]            half_q;
  lam_owner_t    [ENTRIES-1:0]            owner_q;
  logic          [ENTRIES-1:0]            applied_q;
  lam_pair_out_e [ENTRIES-1:0]            out_q;
  logic          [ENTRIES-1:0]            decided_q;  // a decision came after the yes vote
  logic          [ENTRIES-1:0][AGE_W-1:0] age_q;  // cycles due and not pushed

  logic                                   probe_vote;

  assign probe_vote = retire_valid && !retire_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_q    <= {ENTRIES{H_IDLE}};
      decided_q <= '0;
      age_q     <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        age_q[entry] <= ((half_q[entry] == H_DUE) && !(ready_valid
            && (dut.push_entry == PAIR_IDX_W'(entry)))) ? age_q[entry] + 1'b1 : '0;
      end
      if (ready_valid) begin
        half_q[dut.push_entry] <= H_IDLE;
      end
      if (issue_valid) begin
        half_q[issue_entry]    <= H_PROBED;
        owner_q[issue_entry]   <= issue_owner;
        decided_q[issue_entry] <= 1'b0;
      end
      if (probe_vote) begin
        if (retire_vote.vote == PV_YES) begin
          half_q[retire_entry] <= H_PARKED;
        end else begin
          half_q[retire_entry]    <= H_DUE;
          applied_q[retire_entry] <= 1'b0;
          out_q[retire_entry]     <= retire_out;
        end
      end
      if (dec_valid) begin
        half_q[dec.entry]    <= H_DUE;
        applied_q[dec.entry] <= dec.applied;
        out_q[dec.entry]     <= out_of(dec.cls);
        decided_q[dec.entry] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // A probe issues for an idle half and votes in a later cycle, yes or no.
  // The error slot of a half that never probed votes no as its final slot.
  // lam_pair sends a decision only to a parked half, once, as its proof
  // shows.
  always_comb begin
    if (!rst_n) begin
      assume (!issue_valid && !retire_valid && !final_valid && !dec_valid);
    end else begin
      if (issue_valid) begin
        assume (half_q[issue_entry] == H_IDLE);
        assume (issue_owner.kind.pair);
      end
      if (retire_valid) begin
        assume (retire_vote.entry == retire_entry);
        assume (retire_vote.vote inside {PV_YES, PV_NO});
        assume (retire_vote.cls != lam_pair_cls_e'(2'd3));
        assume (retire_out inside {PO_RETRY, PO_COMPARE, PO_POISON, PO_MEM_ERR, PO_NOT_APPLIED});
        assume (!(issue_valid && (issue_entry == retire_entry)));
        if (retire_final) begin
          assume (half_q[retire_entry] == H_IDLE);
          assume (retire_vote.vote == PV_NO);
        end else begin
          assume (half_q[retire_entry] == H_PROBED);
        end
      end
      if (dec_valid) begin
        assume (half_q[dec.entry] == H_PARKED);
        assume (dec.cls != lam_pair_cls_e'(2'd3));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (ready_valid) begin
        // an owner goes to its final slot only when due, so a parked half
        // waits for its decision, and it goes with what its probe recorded
        assert (half_q[dut.push_entry] == H_DUE);
        assert (ready == owner_q[dut.push_entry]);
        assert (decided_valid && (decided_idx == owner_q[dut.push_entry].rbuf));
        // applied only after an applied decision, and the outcome of the
        // half's own no vote or of its decision otherwise
        assert (applied == applied_q[dut.push_entry]);
        if (applied) begin
          assert (decided_q[dut.push_entry]);
        end else begin
          assert (out == out_q[dut.push_entry]);
        end
      end else begin
        assert (!decided_valid);
      end

      // only a parked half withdraws
      if (dut.withdraw_go) begin
        assert (half_q[dut.withdraw_entry] == H_PARKED);
      end

      // every due half is pushed within ENTRIES cycles
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (int'(age_q[entry]) < ENTRIES);
      end
    end
  end

  // INDUCTION STATE
  // The unit's flags and tables match the shadow, and a due half has waited
  // no longer than its distance from the push arbiter's next place allows.
  logic [ENTRIES-1:0] above;
  logic [PAIR_IDX_W:0] start;
  int unsigned distance;

  assign above = dut.push_arb.above_grant_q;

  always_comb begin
    start = '0;
    for (int place = ENTRIES - 1; place >= 0; place--) begin
      if (above[place]) begin
        start = (PAIR_IDX_W + 1)'(place);
      end
    end
  end

  always_comb begin
    distance = 0;
    if (rst_n) begin
      assert ((above == '0) || (above == ({ENTRIES{1'b1}} << start)));
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (dut.parked_q[entry] == (half_q[entry] == H_PARKED));
        assert (dut.pending_q[entry] == (half_q[entry] == H_DUE));
        if (half_q[entry] != H_IDLE) begin
          assert (dut.owner_q[entry] == owner_q[entry]);
        end
        if (half_q[entry] == H_DUE) begin
          assert (dut.applied_q[entry] == applied_q[entry]);
          assert (!applied_q[entry] || decided_q[entry]);
          if (!applied_q[entry]) begin
            assert (dut.out_q[entry] == out_q[entry]);
          end
          distance = (entry + ENTRIES - int'(start)) % ENTRIES;
          assert (int'(age_q[entry]) + distance <= ENTRIES - 1);
        end else begin
          assert (age_q[entry] == '0);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (ready_valid && applied);
      cover (ready_valid && !applied && decided_q[dut.push_entry] && (out == PO_COMPARE));
      cover (ready_valid && !decided_q[dut.push_entry] && (out == PO_MEM_ERR));
      cover (dut.withdraw_go);
      cover (dec_valid && probe_vote && (retire_vote.vote == PV_NO));
      cover (ready_valid && (half_q[1] == H_DUE) && (half_q[2] == H_DUE));
      cover (int'(age_q[3]) == 2);
    end
  end

endmodule
