// Round-robin arbiter with a one-hot grant.
module lam_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] request,
    input  logic                   grant_enable,
    output logic                   grant_valid,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index
);

  // PARAMETER CHECK
  if (N < 1) begin : gen_size_check
    $error("lam_rr_arb needs at least one requester");
  end

  // PRIORITY MASK
  // Set for the requesters above the last taken grant.
  logic [N-1:0] above_grant_q;

  logic [N-1:0] request_above;
  logic [N-1:0] request_picked;

  assign request_above = request & above_grant_q;
  assign request_picked = (request_above != '0) ? request_above : request;

  // GRANT
  assign grant = request_picked & ~(request_picked - 1'b1);
  assign grant_valid = (request != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_grant_q <= '0;
    end else if (grant_enable && grant_valid) begin
      above_grant_q <= ~(grant | (grant - 1'b1));
    end
  end

  // GRANT INDEX
  for (genvar index_bit = 0; index_bit < INDEX_WIDTH; index_bit++) begin : gen_index_bit
    logic [N-1:0] grant_with_bit;

    for (genvar requester = 0; requester < N; requester++) begin : gen_requester
      if (((requester >> index_bit) & 1) != 0) begin : gen_bit_set
        assign grant_with_bit[requester] = grant[requester];
      end else begin : gen_bit_clear
        assign grant_with_bit[requester] = 1'b0;
      end
    end

    assign grant_index[index_bit] = |grant_with_bit;
  end

endmodule
