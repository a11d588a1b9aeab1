// Park table of pair halves between their probe and their final slot, with votes and decisions.
module lam_pair_park
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LAM_CACHE_LINES = 256
) (
    input logic clk,
    input logic rst_n,

    // probe issued at D0
    input logic                        issue_park_valid,
    input logic       [PAIR_IDX_W-1:0] issue_park_entry,
    input lam_owner_t                  issue_park_owner,

    // votes and final reports at D7
    input logic                            retire_park_valid,
    input logic           [PAIR_IDX_W-1:0] retire_park_entry,
    input logic           [RBUF_IDX_W-1:0] retire_park_rbuf,
    input lam_pair_vote_t                  retire_park_vote,
    input lam_pair_out_e                   retire_park_out,
    input logic                            retire_park_final,
    input logic                            retire_pair_final_valid,
    input logic           [PAIR_IDX_W-1:0] retire_pair_final_entry,

    // cache sets held by the miss queue
    input logic [31:0] miss_park_set_hold,

    // lam_pair
    output logic                            slice_pair_vote_valid,
    output lam_pair_vote_t                  slice_pair_vote,
    input  logic                            pair_slice_dec_valid,
    input  lam_pair_dec_t                   pair_slice_dec,
    output logic                            slice_pair_final_valid,
    output logic           [PAIR_IDX_W-1:0] slice_pair_final_entry,

    // owner sent to its final slot
    output logic                           park_issue_ready_valid,
    output lam_owner_t                     park_issue_ready,
    output logic                           park_rbuf_decided_valid,
    output logic          [RBUF_IDX_W-1:0] park_rbuf_decided_idx,
    output logic                           park_rbuf_applied,
    output lam_pair_out_e                  park_rbuf_out
);

  localparam int unsigned SETS = LAM_CACHE_LINES / CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);

  function automatic lam_pair_out_e out_of(lam_pair_cls_e cls);
    unique case (cls)
      PV_RETRY:   return PO_RETRY;
      PV_COMPARE: return PO_COMPARE;
      default:    return PO_NOT_APPLIED;
    endcase
  endfunction

  // OWNER TABLE
  // Written at the probe's issue, at least seven cycles before its vote.
  lam_owner_t [PAIR_ENTRIES-1:0] owner_q;

  always_ff @(posedge clk) begin
    if (issue_park_valid) begin
      owner_q[issue_park_entry] <= issue_park_owner;
    end
  end

  // The rbuf index at D7 names the same half as the table entry.
  logic [RBUF_IDX_W-1:0] unused_retire_rbuf;

  assign unused_retire_rbuf = retire_park_rbuf;

  // STATE PER ENTRY
  logic [PAIR_ENTRIES-1:0] parked_q;  // voted yes, waits for its decision
  logic [PAIR_ENTRIES-1:0] withdrawn_q;
  logic [PAIR_ENTRIES-1:0] pending_q;  // decided, waits to be pushed
  logic [PAIR_ENTRIES-1:0] applied_q;
  lam_pair_out_e [PAIR_ENTRIES-1:0] out_q;

  logic probe_vote;
  logic probe_yes;
  logic probe_no;

  assign probe_vote = retire_park_valid && !retire_park_final;
  assign probe_yes  = probe_vote && (retire_park_vote.vote == PV_YES);
  assign probe_no   = probe_vote && (retire_park_vote.vote != PV_YES);

  // PUSH TO THE READY FIFO
  logic push_valid;
  logic [PAIR_IDX_W-1:0] push_entry;
  logic [PAIR_ENTRIES-1:0] unused_push_grant;

  lam_rr_arb #(
      .N(PAIR_ENTRIES)
  ) push_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pending_q),
      .grant_enable(1'b1),
      .grant_valid (push_valid),
      .grant       (unused_push_grant),
      .grant_index (push_entry)
  );

  assign park_issue_ready_valid = push_valid;
  assign park_issue_ready = owner_q[push_entry];
  assign park_rbuf_decided_valid = push_valid;
  assign park_rbuf_decided_idx = owner_q[push_entry].rbuf;
  assign park_rbuf_applied = applied_q[push_entry];
  assign park_rbuf_out = out_q[push_entry];

  // WITHDRAWAL
  // A parked half whose set the miss queue holds withdraws once. The set
  // match is registered, and the pick is made again from current state.
  logic [PAIR_ENTRIES-1:0] set_held;
  logic [PAIR_ENTRIES-1:0] set_held_q;
  logic [PAIR_ENTRIES-1:0] withdraw_request;
  logic withdraw_valid;
  logic withdraw_go;
  logic [PAIR_IDX_W-1:0] withdraw_entry;
  logic [PAIR_ENTRIES-1:0] unused_withdraw_grant;

  always_comb begin
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      set_held[entry] = miss_park_set_hold[owner_q[entry].entry[SET_W+CACHE_WAY_W-1:CACHE_WAY_W]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_held_q <= '0;
    end else begin
      set_held_q <= set_held & parked_q;
    end
  end

  assign withdraw_request = set_held_q & parked_q & ~withdrawn_q;
  assign withdraw_go = withdraw_valid && !retire_park_valid;

  lam_rr_arb #(
      .N(PAIR_ENTRIES)
  ) withdraw_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (withdraw_request),
      .grant_enable(!retire_park_valid),
      .grant_valid (withdraw_valid),
      .grant       (unused_withdraw_grant),
      .grant_index (withdraw_entry)
  );

  // ENTRY UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
      withdrawn_q <= '0;
      pending_q <= '0;
    end else begin
      if (push_valid) begin
        pending_q[push_entry] <= 1'b0;
      end
      if (withdraw_go) begin
        withdrawn_q[withdraw_entry] <= 1'b1;
      end
      if (probe_yes) begin
        parked_q[retire_park_entry] <= 1'b1;
        withdrawn_q[retire_park_entry] <= 1'b0;
      end
      if (probe_no) begin
        pending_q[retire_park_entry] <= 1'b1;
      end
      if (pair_slice_dec_valid) begin
        parked_q[pair_slice_dec.entry]  <= 1'b0;
        pending_q[pair_slice_dec.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_no) begin
      applied_q[retire_park_entry] <= 1'b0;
      out_q[retire_park_entry] <= retire_park_out;
    end
    if (pair_slice_dec_valid) begin
      applied_q[pair_slice_dec.entry] <= pair_slice_dec.applied;
      out_q[pair_slice_dec.entry] <= out_of(pair_slice_dec.cls);
    end
  end

  // VOTES AND FINAL REPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_pair_vote_valid  <= 1'b0;
      slice_pair_final_valid <= 1'b0;
    end else begin
      slice_pair_vote_valid  <= retire_park_valid || withdraw_go;
      slice_pair_final_valid <= retire_pair_final_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_park_valid) begin
      slice_pair_vote <= retire_park_vote;
    end else if (withdraw_go) begin
      slice_pair_vote <= '{entry: withdraw_entry, vote: PV_WITHDRAW, cls: PV_RETRY};
    end
    if (retire_pair_final_valid) begin
      slice_pair_final_entry <= retire_pair_final_entry;
    end
  end

endmodule
