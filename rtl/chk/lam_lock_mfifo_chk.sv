// Assertions for lam_lock_mfifo, bound into every instance.
module lam_lock_mfifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned PORTS   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk,
    input logic                          rst_n,
    input logic [  PORTS-1:0]            push_valid,
    input logic [  PORTS-1:0][WIDTH-1:0] push_data,
    input logic                          out_valid,
    input logic [  WIDTH-1:0]            out_data,
    input logic                          pop,
    input logic [COUNT_W-1:0]            count
    /* verilator lint_on UNUSEDSIGNAL */
);

  int count_after;

  always_comb begin
    count_after = int'(count) - int'(pop);
    for (int port = 0; port < PORTS; port++) begin
      count_after += int'(push_valid[port]);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OCCUPANCY
  no_overflow_a :
  assert property (count_after <= DEPTH + 1);

  count_step_a :
  assert property (1'b1 |=> int'(count) == $past(count_after));

  pop_when_valid_a :
  assert property (pop |-> out_valid);

  valid_when_held_a :
  assert property (out_valid == (count != '0));

  // HEAD HOLDS UNTIL POPPED
  head_stable_a :
  assert property (out_valid && !pop |=> out_valid && $stable(out_data));

  push_known_a :
  assert property (!$isunknown(push_valid) && !$isunknown(pop));

endmodule

bind lam_lock_mfifo lam_lock_mfifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PORTS(PORTS)
) mfifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_data (push_data),
    .out_valid (out_valid),
    .out_data  (out_data),
    .pop       (pop),
    .count     (count)
);
