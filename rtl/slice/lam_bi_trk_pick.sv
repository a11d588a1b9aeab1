// Round-robin pick among many requesters, built from log-depth prefix trees.
module lam_bi_trk_pick #(
    parameter  int unsigned N       = 136,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,     // the pick is taken this cycle
    output logic               pick_valid,
    output logic [      N-1:0] pick,
    output logic [INDEX_W-1:0] pick_index
);

  // PARAMETER CHECK
  if (N < 2) begin : gen_size_check
    $error("lam_bi_trk_pick needs at least two requesters");
  end

  // FIRST SET BIT
  // The bits below each position are OR-ed in log2(N) doubling steps rather
  // than by subtracting one, to keep an N-bit carry chain out of the pick.
  function automatic logic [N-1:0] first_set(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = bits << 1;
    for (int span = 1; span < int'(N); span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // PRIORITY ABOVE THE LAST PICK
  logic [INDEX_W-1:0] last_q;
  logic [      N-1:0] above_last;
  logic [      N-1:0] request_above;

  assign above_last[0] = 1'b0;

  for (genvar requester = 1; requester < N; requester++) begin : gen_above
    assign above_last[requester] = (INDEX_W'(requester) > last_q);
  end

  assign request_above = request & above_last;
  assign pick = (request_above != '0) ? first_set(request_above) : first_set(request);
  assign pick_valid = (request != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (advance && pick_valid) begin
      last_q <= pick_index;
    end
  end

  // PICK INDEX
  for (genvar index_bit = 0; index_bit < INDEX_W; index_bit++) begin : gen_index_bit
    logic [N-1:0] pick_with_bit;

    for (genvar requester = 0; requester < N; requester++) begin : gen_requester
      if (((requester >> index_bit) & 1) != 0) begin : gen_bit_set
        assign pick_with_bit[requester] = pick[requester];
      end else begin : gen_bit_clear
        assign pick_with_bit[requester] = 1'b0;
      end
    end

    assign pick_index[index_bit] = |pick_with_bit;
  end

endmodule
