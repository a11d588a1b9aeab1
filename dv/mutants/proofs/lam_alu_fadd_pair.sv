// Formal harness that feeds the unmutated and the mutated FP adder the same operands.
module lam_alu_fadd_pair
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    parameter  int unsigned SIG_W   = 53,
    parameter  int unsigned EXP_W   = 13,
    parameter  bit          HAS_F64 = 1'b1,
    localparam int unsigned RES_W   = HAS_F64 ? 64 : 32
) (
    input logic                    clk,
    input logic                    reset_request,
    input logic                    gold_valid,
    input logic                    gate_valid,
    input lam_fp_fmt_e             target,
    input logic                    a_sign,
    input logic signed [EXP_W-1:0] a_exponent,
    input logic        [SIG_W-1:0] a_significand,
    input logic                    a_infinity,
    input logic                    a_nan,
    input logic                    a_snan,
    input logic                    b_sign,
    input logic signed [EXP_W-1:0] b_exponent,
    input logic        [SIG_W-1:0] b_significand,
    input logic                    b_infinity,
    input logic                    b_nan,
    input logic                    b_snan
);

  // RESET
  // Reset is held in the first cycle and may return in any later one.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q && !reset_request;

  // ADDERS
  // Each adder takes its own valid, so one of them may load in cycles
  // where the other does not.
  logic [RES_W-1:0] gold_result;
  logic [RES_W-1:0] gate_result;
  lam_fflags_t gold_flags;
  lam_fflags_t gate_flags;

  fadd_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gold_valid),
      .target(target),
      .a_sign(a_sign),
      .a_exponent(a_exponent),
      .a_significand(a_significand),
      .a_infinity(a_infinity),
      .a_nan(a_nan),
      .a_snan(a_snan),
      .b_sign(b_sign),
      .b_exponent(b_exponent),
      .b_significand(b_significand),
      .b_infinity(b_infinity),
      .b_nan(b_nan),
      .b_snan(b_snan),
      .result(gold_result),
      .flags(gold_flags)
  );

  fadd_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gate_valid),
      .target(target),
      .a_sign(a_sign),
      .a_exponent(a_exponent),
      .a_significand(a_significand),
      .a_infinity(a_infinity),
      .a_nan(a_nan),
      .a_snan(a_snan),
      .b_sign(b_sign),
      .b_exponent(b_exponent),
      .b_significand(b_significand),
      .b_infinity(b_infinity),
      .b_nan(b_nan),
      .b_snan(b_snan),
      .result(gate_result),
      .flags(gate_flags)
  );

  // RESULTS
  // Bit 2 of the history is set three cycles after both adders took a valid
  // input, when no reset came in between.
  logic [2:0] both_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_history_q <= '0;
    end else begin
      both_history_q <= {both_history_q[1:0], gold_valid && gate_valid};
    end
  end

  always_comb begin
    if (rst_n && both_history_q[2]) begin
      assert (gate_result == gold_result);
      assert (gate_flags == gold_flags);
    end
  end

endmodule
