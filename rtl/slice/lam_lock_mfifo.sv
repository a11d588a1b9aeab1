// FIFO in flops with several push ports per cycle and a registered head.
module lam_lock_mfifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PORTS = 2,
    parameter bit INIT_INDEX = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [  PORTS-1:0]            push_valid,
    input  logic [  PORTS-1:0][WIDTH-1:0] push_data,
    output logic                          out_valid,
    output logic [  WIDTH-1:0]            out_data,
    input  logic                          pop,
    output logic [COUNT_W-1:0]            count
);

  // The head register holds the oldest entry, and DEPTH more wait in the
  // storage array, so the FIFO holds up to DEPTH + 1. With INIT_INDEX it
  // leaves reset holding the indices 0 to DEPTH - 1, as a free list.

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned STORE_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(PORTS + 1);

  // PARAMETER CHECK
  if ((2 ** PTR_W) != DEPTH) begin : gen_depth_check
    $error("lam_lock_mfifo needs a power-of-two depth");
  end

  // STATE
  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [STORE_COUNT_W-1:0] store_count_q;
  logic head_valid_q;
  logic [WIDTH-1:0] head_q;

  // PUSH ORDER
  // Each push takes the place given by the number of pushes on lower ports.
  logic [PORTS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0] push_count;
  logic [WIDTH-1:0] first_push;

  always_comb begin
    push_count = '0;
    first_push = push_data[0];
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (push_valid[port]) begin
        first_push = push_data[port];
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      rank[port] = push_count;
      push_count = push_count + RANK_W'(push_valid[port]);
    end
  end

  // HEAD REFILL
  logic refill;
  logic from_store;
  logic from_push;
  logic [RANK_W-1:0] head_take;

  assign refill = !head_valid_q || pop;
  assign from_store = refill && (store_count_q != '0);
  assign from_push = refill && (store_count_q == '0) && (push_count != '0);
  assign head_take = RANK_W'(from_push);

  // STORAGE WRITES
  logic [PORTS-1:0] store;
  logic [PORTS-1:0][PTR_W-1:0] store_ptr;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      store[port] = push_valid[port] && !(from_push && (rank[port] == '0));
      store_ptr[port] = write_ptr_q + PTR_W'(rank[port]) - PTR_W'(head_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      write_ptr_q <= INIT_INDEX ? PTR_W'(DEPTH - 1) : '0;
      store_count_q <= INIT_INDEX ? STORE_COUNT_W'(DEPTH - 1) : '0;
      head_valid_q <= INIT_INDEX;
    end else begin
      read_ptr_q <= read_ptr_q + PTR_W'(from_store);
      write_ptr_q <= write_ptr_q + PTR_W'(push_count) - PTR_W'(head_take);
      store_count_q <= store_count_q + STORE_COUNT_W'(push_count) - STORE_COUNT_W'(head_take)
          - STORE_COUNT_W'(from_store);
      head_valid_q <= from_store || from_push || (head_valid_q && !pop);
    end
  end

  // A free list starts full, so its entries are reset. Other storage holds
  // data only, which is read only after it is written.
  if (INIT_INDEX) begin : gen_init
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        for (int slot = 0; slot < DEPTH; slot++) begin
          storage_q[slot] <= (slot < DEPTH - 1) ? WIDTH'(slot + 1) : '0;
        end
      end else begin
        if (from_store) begin
          head_q <= storage_q[read_ptr_q];
        end else if (from_push) begin
          head_q <= first_push;
        end
        for (int port = 0; port < PORTS; port++) begin
          if (store[port]) begin
            storage_q[store_ptr[port]] <= push_data[port];
          end
        end
      end
    end
  end else begin : gen_plain
    always_ff @(posedge clk) begin
      if (from_store) begin
        head_q <= storage_q[read_ptr_q];
      end else if (from_push) begin
        head_q <= first_push;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (store[port]) begin
          storage_q[store_ptr[port]] <= push_data[port];
        end
      end
    end
  end

  // OUTPUTS
  logic [COUNT_W-1:0] store_count_wide;

  always_comb begin
    store_count_wide = '0;
    store_count_wide[STORE_COUNT_W-1:0] = store_count_q;
  end

  assign out_valid = head_valid_q;
  assign out_data = head_q;
  assign count = store_count_wide + COUNT_W'(head_valid_q);

endmodule
