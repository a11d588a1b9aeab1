// Assertions for lam_fifo, bound into every instance.
module lam_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;
  logic full;
  logic empty;
  int   count_after;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign full = (int'(count) == DEPTH);
  assign empty = (count == '0);
  assign count_after = int'(count) + int'(push) - int'(pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OCCUPANCY
  count_range_a :
  assert property (int'(count) <= DEPTH);

  count_step_a :
  assert property (1'b1 |=> int'(count) == $past(count_after));

  // NO PUSH WHEN FULL
  push_when_full_a :
  assert property (full |-> !in_ready && !push);

  ready_when_not_full_a :
  assert property (!full |-> in_ready);

  // NO POP WHEN EMPTY
  pop_when_empty_a :
  assert property (empty && !(FALL_THROUGH && in_valid) |-> !out_valid && !pop);

  if (FALL_THROUGH) begin : gen_fall_through
    fall_through_data_a :
    assert property (empty && in_valid |-> out_valid && out_data == in_data);
  end

  // HEAD HOLDS WHILE STALLED
  head_stable_a :
  assert property (!empty && !out_ready |=> out_valid && $stable(out_data));

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({in_ready, out_valid, count}));

endmodule

bind lam_fifo lam_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
