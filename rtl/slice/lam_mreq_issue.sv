// Slot pick and address-channel register shared by the read and write sides of the memory manager.
module lam_mreq_issue
  import lam_pkg::*;
#(
    parameter int unsigned N = RD_SLOTS,
    localparam int unsigned SLOT_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    // slots
    input  logic [          N-1:0] eligible,
    output logic [          N-1:0] pick_onehot,  // slot picked this cycle
    output logic [     SLOT_W-1:0] pick_slot,    // slot in the pick register
    input  logic [LINE_ADDR_W-1:0] pick_line,    // line of pick_slot

    // AXI address channel
    output logic        ax_valid,
    input  logic        ax_ready,
    output lam_axi_ax_t ax
);

  logic                     pick_ready;
  logic                     grant_valid;
  logic        [     N-1:0] grant;
  logic        [SLOT_W-1:0] grant_index;
  logic                     pick_valid_q;
  logic        [SLOT_W-1:0] pick_slot_q;
  logic                     ax_advance;
  logic                     ax_valid_q;
  lam_axi_ax_t              ax_q;

  // PICK
  // Round-robin over the eligible slots, then one register stage before the
  // output register to keep the wide pick off the address mux.
  lam_mreq_arb #(
      .N(N)
  ) issue_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (eligible),
      .grant_enable(pick_ready),
      .grant_valid (grant_valid),
      .grant       (grant),
      .grant_index (grant_index)
  );

  assign ax_advance  = !ax_valid_q || ax_ready;
  assign pick_ready  = !pick_valid_q || ax_advance;
  assign pick_onehot = pick_ready ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (pick_ready) begin
      pick_valid_q <= grant_valid;
      if (grant_valid) begin
        pick_slot_q <= grant_index;
      end
    end
  end

  assign pick_slot = pick_slot_q;

  // ADDRESS CHANNEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_valid_q <= 1'b0;
    end else if (ax_advance) begin
      ax_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ax_advance && pick_valid_q) begin
      ax_q <= '{
          id: pick_slot_q,
          addr: {pick_line, LINE_OFFSET_W'(0)},
          len: 8'd0,
          size: AXI_SIZE_64B,
          burst: AXI_BURST_INCR
      };
    end
  end

  assign ax_valid = ax_valid_q;
  assign ax = ax_q;

endmodule
