// Pair entries of the two-line operations: votes, decisions and final reports.
module lam_pair
  import lam_pkg::*;
#(
    parameter  int unsigned ENTRIES = PAIR_ENTRIES,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // SLICE ARBITER
    output logic                  pair_sarb_free,
    output logic [PAIR_IDX_W-1:0] pair_sarb_entry,
    input  logic                  sarb_pair_take,

    // SLICES
    input  logic           [NUM_SLICES-1:0]                 slice_pair_vote_valid,
    input  lam_pair_vote_t [NUM_SLICES-1:0]                 slice_pair_vote,
    output logic           [NUM_SLICES-1:0]                 pair_slice_dec_valid,
    output lam_pair_dec_t  [NUM_SLICES-1:0]                 pair_slice_dec,
    input  logic           [NUM_SLICES-1:0]                 slice_pair_final_valid,
    input  logic           [NUM_SLICES-1:0][PAIR_IDX_W-1:0] slice_pair_final_entry
);

  // PARAMETER CHECK
  if (NUM_SLICES != 2 || ENTRIES > PAIR_ENTRIES || ENTRIES < 2) begin : gen_size_check
    $error("lam_pair joins two halves and holds 2 to PAIR_ENTRIES entries");
  end

  function automatic logic [PAIR_IDX_W-1:0] lowest_set(logic [ENTRIES-1:0] vector);
    lowest_set = '0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (vector[index]) begin
        lowest_set = PAIR_IDX_W'(index);
      end
    end
  endfunction

  // ENTRY STATE
  logic          [   ENTRIES-1:0]                 valid_q;
  logic          [   ENTRIES-1:0][NUM_SLICES-1:0] yes_q;  // half voted yes
  logic          [   ENTRIES-1:0]                 decided_q;
  logic          [   ENTRIES-1:0]                 applied_q;
  lam_pair_cls_e [   ENTRIES-1:0]                 cls_q;
  logic          [   ENTRIES-1:0][NUM_SLICES-1:0] final_q;  // half reported its final slot
  logic          [NUM_SLICES-1:0][   ENTRIES-1:0] pending_q;  // decision to send to the half

  logic          [PAIR_IDX_W-1:0]                 offer_q;
  logic                                           offer_valid_q;

  logic          [NUM_SLICES-1:0][   ENTRIES-1:0] pending_set;
  logic          [NUM_SLICES-1:0][   ENTRIES-1:0] picked;
  logic          [   ENTRIES-1:0]                 kept;  // still held after this cycle's finals

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    logic                           taken;
    logic          [NUM_SLICES-1:0] yes_in;
    logic          [NUM_SLICES-1:0] no_in;
    logic          [NUM_SLICES-1:0] withdraw_in;
    logic          [NUM_SLICES-1:0] final_in;
    logic          [NUM_SLICES-1:0] yes_all;
    logic          [NUM_SLICES-1:0] final_all;
    logic                           decide;
    logic                           decide_applied;
    lam_pair_cls_e                  decide_cls;

    assign taken = sarb_pair_take && (offer_q == PAIR_IDX_W'(entry));

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_half
      logic vote_hit;

      assign vote_hit = slice_pair_vote_valid[slice]
          && (slice_pair_vote[slice].entry == PAIR_IDX_W'(entry));
      assign yes_in[slice] = vote_hit && (slice_pair_vote[slice].vote == PV_YES);
      assign no_in[slice] = vote_hit && (slice_pair_vote[slice].vote == PV_NO);
      assign withdraw_in[slice] = vote_hit && (slice_pair_vote[slice].vote == PV_WITHDRAW);
      assign final_in[slice] = slice_pair_final_valid[slice]
          && (slice_pair_final_entry[slice] == PAIR_IDX_W'(entry));
    end

    assign yes_all = yes_q[entry] | yes_in;
    assign final_all = final_q[entry] | final_in;

    // DECISION
    // Votes of this cycle count ahead of a withdrawal in the same cycle, so a
    // withdrawal decides only a pair that they leave undecided. When both
    // halves vote no together neither gets a decision, and slice 0's class
    // is kept.
    assign decide_applied = (yes_all == '1);
    assign decide = valid_q[entry] && !decided_q[entry]
        && (decide_applied || (no_in != '0) || (withdraw_in != '0));

    always_comb begin
      if (no_in[0]) begin
        decide_cls = slice_pair_vote[0].cls;
      end else if (no_in[1]) begin
        decide_cls = slice_pair_vote[1].cls;
      end else begin
        decide_cls = PV_RETRY;
      end
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_pending
      assign pending_set[slice][entry] =
          decide ? yes_all[slice] : (valid_q[entry] && decided_q[entry] && yes_in[slice]);
    end

    assign kept[entry] = valid_q[entry] && (final_all != '1);

    // FLOPS
    // A take clears the entry, so each use starts clean.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry] <= 1'b0;
      end else if (taken || valid_q[entry]) begin
        valid_q[entry] <= taken || kept[entry];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        yes_q[entry] <= '0;
      end else if (taken || (yes_in != '0)) begin
        yes_q[entry] <= taken ? '0 : yes_all;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decided_q[entry] <= 1'b0;
        applied_q[entry] <= 1'b0;
        cls_q[entry]     <= PV_RETRY;
      end else if (taken || decide) begin
        decided_q[entry] <= !taken;
        applied_q[entry] <= !taken && decide_applied;
        cls_q[entry]     <= taken ? PV_RETRY : decide_cls;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_q[entry] <= '0;
      end else if (taken || (final_in != '0)) begin
        final_q[entry] <= taken ? '0 : final_all;
      end
    end
  end

  // DECISION PORTS
  // One decision per slice per cycle, round robin over the entries with one
  // to send.
  logic          [NUM_SLICES-1:0] dec_valid_q;
  lam_pair_dec_t [NUM_SLICES-1:0] dec_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_port
    logic               pick_valid;
    logic [INDEX_W-1:0] pick_index;

    lam_rr_arb #(
        .N(ENTRIES)
    ) dec_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (pending_q[slice]),
        .grant_enable(1'b1),
        .grant_valid (pick_valid),
        .grant       (picked[slice]),
        .grant_index (pick_index)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[slice] <= '0;
      end else begin
        pending_q[slice] <= (pending_q[slice] & ~picked[slice]) | pending_set[slice];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_valid_q[slice] <= 1'b0;
      end else begin
        dec_valid_q[slice] <= pick_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (pick_valid) begin
        dec_q[slice].entry   <= pick_index;
        dec_q[slice].applied <= applied_q[pick_index];
        dec_q[slice].cls     <= cls_q[pick_index];
      end
    end
  end

  assign pair_slice_dec_valid = dec_valid_q;
  assign pair_slice_dec = dec_q;

  // FREE ENTRY OFFER
  // Both candidates are formed ahead of the take, so the take from the
  // arbiter only selects between them at the end of the cycle.
  logic [ENTRIES-1:0] free_kept;
  logic [ENTRIES-1:0] free_taken;
  logic [ENTRIES-1:0] offer_onehot;

  always_comb begin
    offer_onehot = '0;
    offer_onehot[offer_q] = 1'b1;
  end

  assign free_kept  = ~kept;
  assign free_taken = free_kept & ~offer_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q       <= '0;
      offer_valid_q <= 1'b1;
    end else if (sarb_pair_take) begin
      offer_q       <= lowest_set(free_taken);
      offer_valid_q <= (free_taken != '0);
    end else begin
      offer_q       <= lowest_set(free_kept);
      offer_valid_q <= (free_kept != '0);
    end
  end

  assign pair_sarb_free  = offer_valid_q;
  assign pair_sarb_entry = offer_q;

endmodule
