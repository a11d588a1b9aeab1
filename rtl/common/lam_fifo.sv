// Valid/ready FIFO in flops, with an optional fall-through path.
module lam_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam logic [POINTER_WIDTH-1:0] LAST_POINTER = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);
  localparam int unsigned SLOTS = 2 ** POINTER_WIDTH;

  // PARAMETER CHECK
  if (DEPTH < 1) begin : gen_depth_check
    $error("lam_fifo needs a depth of at least one");
  end

  // STATE
  // Storage is rounded up to a power of two so that every pointer value
  // indexes it. Slots past DEPTH are never written or read.
  logic [WIDTH-1:0] storage_q[SLOTS];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_q;

  logic empty;
  logic bypass;
  logic push;
  logic pop;
  logic store;
  logic unload;

  // HANDSHAKES
  assign empty = (count_q == '0);
  assign bypass = FALL_THROUGH && empty;

  assign in_ready = (count_q != FULL_COUNT);
  assign out_valid = !empty || (bypass && in_valid);
  assign out_data = bypass ? in_data : storage_q[read_pointer_q];

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // An entry taken in its fall-through cycle is never stored.
  assign store = push && !(bypass && out_ready);
  assign unload = pop && !empty;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (store) begin
        write_pointer_q <= (write_pointer_q == LAST_POINTER) ? '0 : write_pointer_q + 1'b1;
      end
      if (unload) begin
        read_pointer_q <= (read_pointer_q == LAST_POINTER) ? '0 : read_pointer_q + 1'b1;
      end
      if (store != unload) begin
        count_q <= store ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign count = count_q;

  // STORAGE
  // The slot is written on every push, also when the entry falls through and
  // the pointer stays, so that the write enable does not wait for out_ready.
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data;
    end
  end

endmodule
