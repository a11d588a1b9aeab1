// Assertions for lam_lock_mfifo, bound into every instance.
module lam_lock_mfifo_chk #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned PORTS      = 2,
    parameter  bit          INIT_INDEX = 1'b0,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 2)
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

  // QUEUE MODEL
  // The model keeps the entries oldest first in a ring of 2 * DEPTH places.
  // A pop takes the front, then the pushes of the cycle are appended in port
  // order. A free list starts with the indices 0 to DEPTH - 1.
  localparam int unsigned RING = 2 * DEPTH;
  localparam int unsigned RING_W = $clog2(RING);

  logic [WIDTH-1:0] model_q[RING];
  logic [RING_W-1:0] model_read_q;
  int model_count_q;
  logic [PORTS-1:0][RING_W-1:0] model_place;
  int model_fill;

  always_comb begin
    model_fill = model_count_q;
    for (int port = 0; port < PORTS; port++) begin
      model_place[port] = RING_W'(int'(model_read_q) + model_fill);
      model_fill += int'(push_valid[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read_q  <= '0;
      model_count_q <= INIT_INDEX ? DEPTH : 0;
      for (int place = 0; place < RING; place++) begin
        model_q[place] <= WIDTH'(place);
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (push_valid[port]) begin
          model_q[model_place[port]] <= push_data[port];
        end
      end
      model_read_q  <= model_read_q + RING_W'(pop);
      model_count_q <= model_fill - int'(pop);
    end
  end

  // Nothing lost, duplicated or reordered: the head and the count follow
  // the model.
  model_head_a :
  assert property (out_valid |-> out_data === model_q[model_read_q]);

  model_count_a :
  assert property (int'(count) == model_count_q);

endmodule

bind lam_lock_mfifo lam_lock_mfifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PORTS(PORTS),
    .INIT_INDEX(INIT_INDEX)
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
