// Formal harness of the pair entries at four entries, with a shadow of each use of an entry.
module lam_pair_formal
  import lam_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,

    localparam int unsigned AGE_W = $clog2(ENTRIES + 2)
) (
    input logic clk,

    input logic                                            take,
    input logic           [NUM_SLICES-1:0]                 vote_valid,
    input lam_pair_vote_t [NUM_SLICES-1:0]                 vote,
    input logic           [NUM_SLICES-1:0]                 final_valid,
    input logic           [NUM_SLICES-1:0][PAIR_IDX_W-1:0] final_entry
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // PAIR ENTRIES
  logic                           free;
  logic          [PAIR_IDX_W-1:0] offer;
  logic          [NUM_SLICES-1:0] dec_valid;
  lam_pair_dec_t [NUM_SLICES-1:0] dec;

  lam_pair #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pair_sarb_free        (free),
      .pair_sarb_entry       (offer),
      .sarb_pair_take        (take),
      .slice_pair_vote_valid (vote_valid),
      .slice_pair_vote       (vote),
      .pair_slice_dec_valid  (dec_valid),
      .pair_slice_dec        (dec),
      .slice_pair_final_valid(final_valid),
      .slice_pair_final_entry(final_entry)
  );

  // SHADOW
  // Per use of an entry: whether it is held, each half's vote, withdrawal,
  // decision sent and final report, and the pair's decision. The pair is
  // decided applied by two yes votes and not applied by the first no vote,
  // or by a withdrawal while no vote of its cycle decides it. Per half that
  // is owed a decision, the cycles it has waited.
  logic          [ENTRIES-1:0]                            held_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            yes_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            no_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            withdrew_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            sent_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            final_q;
  logic          [ENTRIES-1:0]                            decided_q;
  logic          [ENTRIES-1:0]                            applied_q;
  lam_pair_cls_e [ENTRIES-1:0]                            cls_q;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            owed;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0][AGE_W-1:0] age_q;

  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            yes_in;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            no_in;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            withdraw_in;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            final_in;
  logic          [ENTRIES-1:0][NUM_SLICES-1:0]            dec_in;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        yes_in[entry][slice] = vote_valid[slice] && (vote[slice].entry == PAIR_IDX_W'(entry))
            && (vote[slice].vote == PV_YES);
        no_in[entry][slice] = vote_valid[slice] && (vote[slice].entry == PAIR_IDX_W'(entry))
            && (vote[slice].vote == PV_NO);
        withdraw_in[entry][slice] = vote_valid[slice] && (vote[slice].entry == PAIR_IDX_W'(entry))
            && (vote[slice].vote == PV_WITHDRAW);
        final_in[entry][slice] = final_valid[slice] && (final_entry[slice] == PAIR_IDX_W'(entry));
        dec_in[entry][slice] = dec_valid[slice] && (dec[slice].entry == PAIR_IDX_W'(entry));
        owed[entry][slice] = held_q[entry] && decided_q[entry] && yes_q[entry][slice]
            && !sent_q[entry][slice];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= '0;
      yes_q      <= '0;
      no_q       <= '0;
      withdrew_q <= '0;
      sent_q     <= '0;
      final_q    <= '0;
      decided_q  <= '0;
      applied_q  <= '0;
      cls_q      <= {ENTRIES{PV_RETRY}};
      age_q      <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (take && (offer == PAIR_IDX_W'(entry))) begin
          held_q[entry]     <= 1'b1;
          yes_q[entry]      <= '0;
          no_q[entry]       <= '0;
          withdrew_q[entry] <= '0;
          sent_q[entry]     <= '0;
          final_q[entry]    <= '0;
          decided_q[entry]  <= 1'b0;
          applied_q[entry]  <= 1'b0;
          cls_q[entry]      <= PV_RETRY;
        end else if (held_q[entry]) begin
          yes_q[entry]      <= yes_q[entry] | yes_in[entry];
          no_q[entry]       <= no_q[entry] | no_in[entry];
          withdrew_q[entry] <= withdrew_q[entry] | withdraw_in[entry];
          sent_q[entry]     <= sent_q[entry] | dec_in[entry];
          final_q[entry]    <= final_q[entry] | final_in[entry];
          if ((final_q[entry] | final_in[entry]) == '1) begin
            held_q[entry] <= 1'b0;
          end
          if (!decided_q[entry]) begin
            if ((yes_q[entry] | yes_in[entry]) == '1) begin
              decided_q[entry] <= 1'b1;
              applied_q[entry] <= 1'b1;
            end else if (no_in[entry][0]) begin
              decided_q[entry] <= 1'b1;
              cls_q[entry]     <= vote[0].cls;
            end else if (no_in[entry][1]) begin
              decided_q[entry] <= 1'b1;
              cls_q[entry]     <= vote[1].cls;
            end else if (withdraw_in[entry] != '0) begin
              decided_q[entry] <= 1'b1;
              cls_q[entry]     <= PV_RETRY;
            end
          end
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          age_q[entry][slice] <= (owed[entry][slice] && !dec_in[entry][slice])
              ? age_q[entry][slice] + 1'b1 : '0;
        end
      end
    end
  end

  // ENVIRONMENT
  // The arbiter takes only the offered entry. A half votes yes or no at most
  // once and before its final report, withdraws at most once and only after
  // a yes vote, and reports final once, after its decision if it voted yes.
  // A half may report final without a vote, as a READ half does.
  always_comb begin
    if (!rst_n) begin
      assume (!take && (vote_valid == '0) && (final_valid == '0));
    end else begin
      if (take) begin
        assume (free);
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (vote_valid[slice]) begin
          assume (int'(vote[slice].entry) < ENTRIES);
          assume (vote[slice].vote != lam_pair_vote_e'(2'd3));
          assume (vote[slice].cls != lam_pair_cls_e'(2'd3));
          assume (held_q[vote[slice].entry] && !final_q[vote[slice].entry][slice]);
          if (vote[slice].vote == PV_WITHDRAW) begin
            assume (yes_q[vote[slice].entry][slice] && !withdrew_q[vote[slice].entry][slice]);
          end else begin
            assume (!yes_q[vote[slice].entry][slice] && !no_q[vote[slice].entry][slice]);
          end
          if (vote[slice].vote == PV_YES) begin
            assume (!(final_valid[slice] && (final_entry[slice] == vote[slice].entry)));
          end
        end
        if (final_valid[slice]) begin
          assume (int'(final_entry[slice]) < ENTRIES);
          assume (held_q[final_entry[slice]] && !final_q[final_entry[slice]][slice]);
          assume (!yes_q[final_entry[slice]][slice] || sent_q[final_entry[slice]][slice]);
        end
      end
    end
  end

  // PROPERTIES
  logic [ENTRIES-1:0] lowest_free;

  assign lowest_free = ~held_q & (held_q + 1'b1);

  always_comb begin
    if (rst_n) begin
      // an entry is offered only when free, and it is the lowest free one
      assert (free == (held_q != '1));
      if (free) begin
        assert ((int'(offer) < ENTRIES) && lowest_free[offer]);
      end

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (dec_valid[slice]) begin
          // a decision goes to a held pair that is decided, to a half that
          // voted yes and has had none yet, and applied needs two yes votes
          assert (int'(dec[slice].entry) < ENTRIES);
          assert (held_q[dec[slice].entry] && decided_q[dec[slice].entry]);
          assert (yes_q[dec[slice].entry][slice] && !sent_q[dec[slice].entry][slice]);
          assert (dec[slice].applied == applied_q[dec[slice].entry]);
          if (dec[slice].applied) begin
            assert (yes_q[dec[slice].entry] == '1);
          end else begin
            assert (dec[slice].cls == cls_q[dec[slice].entry]);
          end
        end
      end

      // every half owed a decision gets it within ENTRIES cycles, so each
      // yes vote gets exactly one
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          assert (int'(age_q[entry][slice]) <= ENTRIES);
        end
      end

      // the unit holds an entry exactly while the shadow does, so an entry
      // frees only after both final reports
      assert (dut.valid_q == held_q);
    end
  end

  // INDUCTION STATE
  // The unit's entries match the shadow, a decision is pending or in its
  // output register exactly while it is owed, and a pending decision has
  // waited no longer than its distance from the arbiter's next place allows.
  logic [NUM_SLICES-1:0][ENTRIES-1:0] above;
  logic [NUM_SLICES-1:0][$clog2(ENTRIES+1)-1:0] start;
  int unsigned distance;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      above[slice] = (slice == 0) ? dut.gen_port[0].dec_arb.above_grant_q
                                  : dut.gen_port[1].dec_arb.above_grant_q;
      start[slice] = '0;
      for (int place = ENTRIES - 1; place >= 0; place--) begin
        if (above[slice][place]) begin
          start[slice] = place;
        end
      end
    end
  end

  always_comb begin
    distance = 0;
    if (rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (held_q[entry]) begin
          assert (dut.yes_q[entry] == yes_q[entry]);
          assert (dut.final_q[entry] == final_q[entry]);
          assert (dut.decided_q[entry] == decided_q[entry]);
          assert (dut.applied_q[entry] == applied_q[entry]);
          if (decided_q[entry] && !applied_q[entry]) begin
            assert (dut.cls_q[entry] == cls_q[entry]);
          end
        end
        if (applied_q[entry]) begin
          assert (decided_q[entry] && (yes_q[entry] == '1));
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          assert ((dut.pending_q[slice][entry] || dec_in[entry][slice]) == owed[entry][slice]);
          assert (!(dut.pending_q[slice][entry] && dec_in[entry][slice]));
          assert (!sent_q[entry][slice] || (yes_q[entry][slice] && decided_q[entry]));
          assert (!final_q[entry][slice] || !yes_q[entry][slice] || sent_q[entry][slice]);
          assert (!withdrew_q[entry][slice] || yes_q[entry][slice]);
          assert (!(yes_q[entry][slice] && no_q[entry][slice]));
          if (!owed[entry][slice]) begin
            assert (age_q[entry][slice] == '0);
          end
          if (dut.pending_q[slice][entry]) begin
            distance = (entry + ENTRIES - int'(start[slice])) % ENTRIES;
            assert (int'(age_q[entry][slice]) + distance <= ENTRIES - 1);
          end
          if (dec_in[entry][slice]) begin
            assert (int'(age_q[entry][slice]) <= ENTRIES);
          end
        end
        if (!held_q[entry]) begin
          assert (!decided_q[entry] || ((final_q[entry] == '1)));
        end
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        // the arbiter's mask is empty or every place from its start upward
        assert ((above[slice] == '0) || (above[slice] == ({ENTRIES{1'b1}} << start[slice])));
        if (dec_valid[slice]) begin
          assert (int'(dec[slice].entry) < ENTRIES);
        end
      end
      assert (int'(dut.offer_q) < ENTRIES);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (dec_valid == 2'b11 && dec[0].applied && dec[1].applied);
      cover (dec_valid[0] && !dec[0].applied && (dec[0].cls == PV_COMPARE));
      cover (dec_valid[1] && !dec[1].applied && (dec[1].cls == PV_RETRY)
             && withdrew_q[dec[1].entry][1]);
      cover (!free);
      cover (take && (final_valid == 2'b11));
      cover (vote_valid == 2'b11 && (vote[0].entry == vote[1].entry));
      cover (int'(age_q[0][0]) == ENTRIES);
    end
  end

endmodule
