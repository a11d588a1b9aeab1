// Assertions for lam_pair.
module lam_pair_chk
  import lam_pkg::*;
#(
    parameter int unsigned ENTRIES = PAIR_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic                                            pair_sarb_free,
    input logic           [PAIR_IDX_W-1:0]                 pair_sarb_entry,
    input logic                                            sarb_pair_take,
    input logic           [NUM_SLICES-1:0]                 slice_pair_vote_valid,
    input lam_pair_vote_t [NUM_SLICES-1:0]                 slice_pair_vote,
    input logic           [NUM_SLICES-1:0]                 pair_slice_dec_valid,
    input lam_pair_dec_t  [NUM_SLICES-1:0]                 pair_slice_dec,
    input logic           [NUM_SLICES-1:0]                 slice_pair_final_valid,
    input logic           [NUM_SLICES-1:0][PAIR_IDX_W-1:0] slice_pair_final_entry,

    input logic          [ENTRIES-1:0]                 valid_q,
    input logic          [ENTRIES-1:0][NUM_SLICES-1:0] yes_q,
    input logic          [ENTRIES-1:0]                 decided_q,
    input logic          [ENTRIES-1:0]                 applied_q,
    input lam_pair_cls_e [ENTRIES-1:0]                 cls_q,
    input logic          [ENTRIES-1:0][NUM_SLICES-1:0] final_q
);

  localparam int unsigned AGE_W = $clog2(ENTRIES + 2);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW OF EACH USE
  // Per half: voted yes or no, withdrew, and got its decision. A take
  // clears the entry's bits. Every $past below reads a module-level signal,
  // because the coverage simulator resolves one declared in a generate loop
  // to the first iteration's copy.
  logic [NUM_SLICES-1:0][ENTRIES-1:0]            voted_q;
  logic [NUM_SLICES-1:0][ENTRIES-1:0]            withdrew_q;
  logic [NUM_SLICES-1:0][ENTRIES-1:0]            sent_q;
  logic [NUM_SLICES-1:0][ENTRIES-1:0]            owed;  // decided, voted yes, no decision yet
  logic [NUM_SLICES-1:0][ENTRIES-1:0][AGE_W-1:0] owed_age_q;
  logic [   ENTRIES-1:0]                         freeing;
  logic [   ENTRIES-1:0]                         lowest_free;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [NUM_SLICES-1:0] final_all;

      final_all = final_q[entry];
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_pair_final_valid[slice] && (slice_pair_final_entry[slice] == PAIR_IDX_W'(entry)))
        begin
          final_all[slice] = 1'b1;
        end
      end
      freeing[entry] = valid_q[entry] && (final_all == '1);
    end
    lowest_free = ~valid_q & (valid_q + 1'b1);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owed[slice][entry] = valid_q[entry] && decided_q[entry] && yes_q[entry][slice]
            && !sent_q[slice][entry];
      end
    end
  end

  // Cycles that each owed decision has waited, up to and including the
  // cycle in which it is sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_age_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (owed[slice][entry] && !(pair_slice_dec_valid[slice]
              && (pair_slice_dec[slice].entry == PAIR_IDX_W'(entry)))) begin
            owed_age_q[slice][entry] <= owed_age_q[slice][entry] + 1'b1;
          end else begin
            owed_age_q[slice][entry] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voted_q    <= '0;
      withdrew_q <= '0;
      sent_q     <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_pair_vote_valid[slice] && (int'(slice_pair_vote[slice].entry) < ENTRIES)) begin
          if (slice_pair_vote[slice].vote == PV_WITHDRAW) begin
            withdrew_q[slice][slice_pair_vote[slice].entry] <= 1'b1;
          end else begin
            voted_q[slice][slice_pair_vote[slice].entry] <= 1'b1;
          end
        end
        if (pair_slice_dec_valid[slice] && (int'(pair_slice_dec[slice].entry) < ENTRIES)) begin
          sent_q[slice][pair_slice_dec[slice].entry] <= 1'b1;
        end
      end
      if (sarb_pair_take && (int'(pair_sarb_entry) < ENTRIES)) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          voted_q[slice][pair_sarb_entry]    <= 1'b0;
          withdrew_q[slice][pair_sarb_entry] <= 1'b0;
          sent_q[slice][pair_sarb_entry]     <= 1'b0;
        end
      end
    end
  end

  // FREE ENTRY OFFER
  // The offer is the lowest entry that is not held, from flops.
  offer_any_free_a :
  assert property (pair_sarb_free == (valid_q != '1));

  offer_lowest_a :
  assert property (pair_sarb_free |-> (int'(pair_sarb_entry) < ENTRIES)
      && lowest_free[pair_sarb_entry]);

  take_offered_a :
  assert property (sarb_pair_take |-> pair_sarb_free && !valid_q[pair_sarb_entry]);

  take_sets_valid_a :
  assert property (sarb_pair_take |=> valid_q[$past(pair_sarb_entry)]);

  // An entry frees only in the cycle after both halves reported final.
  free_after_finals_a :
  assert property (1'b1 |=> (($past(valid_q) & ~valid_q) & ~$past(freeing)) == '0);

  finals_free_a :
  assert property (1'b1 |=> ($past(freeing) & valid_q) == '0);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_half
    // VOTES (properties of the slice)
    vote_live_a :
    assert property (slice_pair_vote_valid[slice] |-> (int'(slice_pair_vote[slice].entry) < ENTRIES)
        && valid_q[slice_pair_vote[slice].entry]
        && !final_q[slice_pair_vote[slice].entry][slice]);

    // A half votes yes before its final report, in an earlier cycle.
    yes_before_final_a :
    assert property (slice_pair_vote_valid[slice] && (slice_pair_vote[slice].vote == PV_YES)
        |-> !(slice_pair_final_valid[slice]
        && (slice_pair_final_entry[slice] == slice_pair_vote[slice].entry)));

    vote_code_a :
    assert property (slice_pair_vote_valid[slice] |-> slice_pair_vote[slice].vote inside {
        PV_YES, PV_NO, PV_WITHDRAW} && slice_pair_vote[slice].cls inside {
        PV_RETRY, PV_COMPARE, PV_OTHER});

    one_vote_a :
    assert property (slice_pair_vote_valid[slice] && (slice_pair_vote[slice].vote != PV_WITHDRAW)
        |-> !voted_q[slice][slice_pair_vote[slice].entry]);

    withdraw_after_yes_a :
    assert property (slice_pair_vote_valid[slice] && (slice_pair_vote[slice].vote == PV_WITHDRAW)
        |-> yes_q[slice_pair_vote[slice].entry][slice]
        && !withdrew_q[slice][slice_pair_vote[slice].entry]);

    // FINAL REPORTS (properties of the slice)
    final_once_a :
    assert property (slice_pair_final_valid[slice]
        |-> (int'(slice_pair_final_entry[slice]) < ENTRIES)
        && valid_q[slice_pair_final_entry[slice]]
        && !final_q[slice_pair_final_entry[slice]][slice]);

    // A half that voted yes issues its final slot only after its decision.
    final_after_decision_a :
    assert property (slice_pair_final_valid[slice] && yes_q[slice_pair_final_entry[slice]][slice]
        |-> sent_q[slice][slice_pair_final_entry[slice]]);

    // DECISIONS
    decision_decided_a :
    assert property (pair_slice_dec_valid[slice] |-> (int'(pair_slice_dec[slice].entry) < ENTRIES)
        && valid_q[pair_slice_dec[slice].entry] && decided_q[pair_slice_dec[slice].entry]);

    decision_to_yes_voter_a :
    assert property (pair_slice_dec_valid[slice] |-> yes_q[pair_slice_dec[slice].entry][slice]);

    decision_once_a :
    assert property (pair_slice_dec_valid[slice] |-> !sent_q[slice][pair_slice_dec[slice].entry]);

    applied_after_two_yes_a :
    assert property (pair_slice_dec_valid[slice] && pair_slice_dec[slice].applied
        |-> yes_q[pair_slice_dec[slice].entry] == '1);

    // Round robin over the entries sends each owed decision within ENTRIES
    // cycles of the vote that decided it, so every yes vote gets one.
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_owed
      decision_in_time_a :
      assert property (int'(owed_age_q[slice][entry]) <= ENTRIES);
    end

    decision_fields_a :
    assert property (pair_slice_dec_valid[slice]
        |-> (pair_slice_dec[slice].applied == applied_q[pair_slice_dec[slice].entry])
        && (pair_slice_dec[slice].cls == cls_q[pair_slice_dec[slice].entry]));
  end

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({pair_sarb_free, pair_slice_dec_valid, valid_q}));

endmodule

bind lam_pair lam_pair_chk #(
    .ENTRIES(ENTRIES)
) pair_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pair_sarb_free        (pair_sarb_free),
    .pair_sarb_entry       (pair_sarb_entry),
    .sarb_pair_take        (sarb_pair_take),
    .slice_pair_vote_valid (slice_pair_vote_valid),
    .slice_pair_vote       (slice_pair_vote),
    .pair_slice_dec_valid  (pair_slice_dec_valid),
    .pair_slice_dec        (pair_slice_dec),
    .slice_pair_final_valid(slice_pair_final_valid),
    .slice_pair_final_entry(slice_pair_final_entry),
    .valid_q               (valid_q),
    .yes_q                 (yes_q),
    .decided_q             (decided_q),
    .applied_q             (applied_q),
    .cls_q                 (cls_q),
    .final_q               (final_q)
);
