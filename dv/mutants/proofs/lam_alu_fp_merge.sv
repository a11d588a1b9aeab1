// Formal harness that checks when lam_alu_fp merges the result of each FP adder.
module lam_alu_fp_merge
  import lam_pkg::*;
  import lam_alu_pkg::*;
(
    input logic                      clk,
    input logic                      reset_request,
    input logic                      valid_d3,
    input lam_alu_ctl_t              ctl_d3,
    input lam_cline_t                line_d3,
    input logic         [DATA_W-1:0] data_d3,
    input lam_cline_t                base_d6
);

  // RESET
  // Reset is held in the first cycle and may return in any later one.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q && !reset_request;

  lam_alu_fp dut (
      .clk(clk),
      .rst_n(rst_n),
      .valid_d3(valid_d3),
      .ctl_d3(ctl_d3),
      .line_d3(line_d3),
      .data_d3(data_d3),
      .base_d3(),
      .base_d6(base_d6),
      .line_d6(),
      .flags_d6()
  );

  // ADDER INPUTS
  // Bit 2 of a history is set three cycles after the adder took a valid
  // input, when no reset came in between. That is when its result is ready.
  logic [NUM_LANES-1:0][2:0] low_history_q;
  logic [NUM_LANES-1:0][2:0] high_history_q;

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_history_q[i]  <= '0;
        high_history_q[i] <= '0;
      end else begin
        low_history_q[i]  <= {low_history_q[i][1:0], dut.gen_lane[i].lane.valid_low};
        high_history_q[i] <= {high_history_q[i][1:0], dut.gen_lane[i].lane.valid_high};
      end
    end

    always_comb begin
      if (rst_n && dut.valid_d6 && dut.write_low_d6[i]) begin
        assert (low_history_q[i][2]);
      end
      if (rst_n && dut.valid_d6 && dut.write_high_d6[i]) begin
        assert (high_history_q[i][2]);
      end
    end
  end

endmodule
