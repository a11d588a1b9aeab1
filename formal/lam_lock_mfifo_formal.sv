// Formal harness of the multi-port FIFO against a queue model of the same size.
module lam_lock_mfifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PORTS = 2,
    parameter bit INIT_INDEX = 1'b0,

    localparam int unsigned SIZE = DEPTH + 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic [PORTS-1:0] push_valid,
    input logic [PORTS-1:0][WIDTH-1:0] push_data,
    input logic pop
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // FIFO
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  lam_lock_mfifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PORTS(PORTS),
      .INIT_INDEX(INIT_INDEX)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .out_valid (out_valid),
      .out_data  (out_data),
      .pop       (pop),
      .count     (count)
  );

  // QUEUE MODEL
  // Entries oldest first. A pop takes the front, then the pushes of the
  // cycle are appended in port order.
  logic [SIZE-1:0][WIDTH-1:0] model_q;
  logic [COUNT_W-1:0] model_count_q;
  logic [SIZE-1:0][WIDTH-1:0] model_next;
  logic [COUNT_W-1:0] model_count_next;
  int unsigned fill;

  always_comb begin
    model_next = model_q;
    fill = model_count_q;
    if (pop) begin
      for (int place = 0; place < SIZE - 1; place++) begin
        model_next[place] = model_q[place+1];
      end
      fill = fill - 1;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (push_valid[port]) begin
        for (int place = 0; place < SIZE; place++) begin
          if (place == fill) begin
            model_next[place] = push_data[port];
          end
        end
        fill = fill + 1;
      end
    end
    model_count_next = COUNT_W'(fill);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_q <= INIT_INDEX ? COUNT_W'(DEPTH) : '0;
      for (int place = 0; place < SIZE; place++) begin
        model_q[place] <= WIDTH'(place);
      end
    end else begin
      model_count_q <= model_count_next;
      model_q <= model_next;
    end
  end

  // ENVIRONMENT
  // A pop only while the head is valid, and never more pushes than there
  // is room for. Every user of the FIFO meets both.
  int unsigned pushes;

  always_comb begin
    pushes = 0;
    for (int port = 0; port < PORTS; port++) begin
      pushes += int'(push_valid[port]);
    end
    if (rst_n) begin
      if (pop) begin
        assume (out_valid);
      end
      assume (int'(count) - int'(pop) + pushes <= SIZE);
    end
  end

  // PROPERTIES
  // The head and the count match the model, so no entry is lost,
  // duplicated or reordered.
  logic [PTR_W-1:0] slot_ptr;

  always_comb begin
    slot_ptr = '0;
    if (rst_n) begin
      assert (count == model_count_q);
      assert (out_valid == (model_count_q != '0));
      if (out_valid) begin
        assert (out_data == model_q[0]);
      end

      // storage behind the head, for the induction step
      assert (dut.head_valid_q == (model_count_q != '0));
      assert (int'(dut.store_count_q) <= DEPTH);
      assert (dut.write_ptr_q == PTR_W'(dut.read_ptr_q + dut.store_count_q));
      for (int place = 0; place < DEPTH; place++) begin
        slot_ptr = PTR_W'(dut.read_ptr_q + PTR_W'(place));
        if (place < int'(dut.store_count_q)) begin
          assert (dut.storage_q[slot_ptr] == model_q[place+1]);
        end
      end
    end
  end

  // REACHABILITY
  logic all_pushed;

  assign all_pushed = (push_valid == '1);

  always_comb begin
    if (rst_n) begin
      cover (model_count_q == COUNT_W'(SIZE));
      cover (all_pushed && pop && (model_count_q == COUNT_W'(1)));
      cover (all_pushed && (model_count_q == '0));
      cover (all_pushed && pop && (int'(model_count_q) == SIZE - PORTS + 1));
      cover (dut.read_ptr_q == '1 && dut.store_count_q > 1);
    end
  end

endmodule
