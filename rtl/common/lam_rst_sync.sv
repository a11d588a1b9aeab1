// Reset synchronizer with asynchronous assertion and synchronous release.
module lam_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  // PARAMETER CHECK
  if (STAGES < 2) begin : gen_stages_check
    $error("lam_rst_sync needs at least two stages");
  end

  // SYNCHRONIZER CHAIN
  (* async_reg *) logic [STAGES-2:0] chain_q;
  (* async_reg *) logic release_q;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      chain_q   <= '0;
      release_q <= 1'b0;
    end else begin
      chain_q   <= (STAGES - 1)'({chain_q, 1'b1});
      release_q <= chain_q[STAGES-2];
    end
  end

  assign rst_sync_n = release_q;

endmodule
