// One 64-bit FP lane: operand routing, widening and its two adders.
module lam_alu_fp_lane
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    parameter bit LAM_HALF = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                valid_low,     // D3, the 64-bit adder has work
    input  logic                valid_high,    // D3, the 32-bit adder has work
    input  lam_fp_kind_e        kind,
    input  logic                half_bf16,     // 16-bit kinds: BF16, else F16
    input  logic                acc,           // the line is already accumulating
    input  logic                touched_low,
    input  logic                touched_high,
    input  logic         [63:0] wide_line,     // line bits of this lane
    input  logic         [31:0] spread_line,   // plain line bits of this lane's elements
    input  logic         [63:0] wide_data,
    input  logic         [31:0] spread_data,
    output logic         [63:0] result_low,    // D6
    output lam_fflags_t         flags_low,
    output logic         [31:0] result_high,
    output lam_fflags_t         flags_high
);

  localparam int unsigned WIDE_SIG_W = 53;
  localparam int unsigned WIDE_EXP_W = 13;
  localparam int unsigned NARROW_SIG_W = 24;
  localparam int unsigned NARROW_EXP_W = 10;

  typedef struct packed {
    logic                         sign;
    logic signed [WIDE_EXP_W-1:0] exponent;
    logic [WIDE_SIG_W-1:0]        significand;
    logic                         infinity;
    logic                         nan;
    logic                         snan;
  } wide_operand_t;

  typedef struct packed {
    logic                           sign;
    logic signed [NARROW_EXP_W-1:0] exponent;
    logic [NARROW_SIG_W-1:0]        significand;
    logic                           infinity;
    logic                           nan;
    logic                           snan;
  } narrow_operand_t;

  lam_fp_fmt_e half_format;

  logic [63:0] low_a_raw;
  logic [63:0] low_b_raw;
  lam_fp_fmt_e low_a_format;
  lam_fp_fmt_e low_b_format;
  lam_fp_fmt_e low_target;
  wide_operand_t low_a;
  wide_operand_t low_b;

  assign half_format = half_bf16 ? FMT_BF16 : FMT_F16;

  // LOW ELEMENT ROUTING
  // A fold adds a zero of the accumulator's own sign, which leaves every
  // value unchanged and lets the adder's rounding do the narrowing.
  always_comb begin
    low_a_raw = wide_line;
    low_a_format = FMT_F64;
    low_b_raw = wide_data;
    low_b_format = FMT_F64;
    low_target = FMT_F64;
    unique case (kind)
      FPK_F32: begin
        low_a_raw = 64'(spread_line);
        low_a_format = FMT_F32;
        low_b_raw = 64'(spread_data);
        low_b_format = FMT_F32;
        low_target = FMT_F32;
      end
      FPK_F32_ACC: begin
        if (!acc) begin
          low_a_raw = 64'(spread_line);
          low_a_format = FMT_F32;
        end else if (!touched_low) begin
          low_a_raw = 64'(wide_line[31:0]);
          low_a_format = FMT_F32;
        end
        low_b_raw = 64'(spread_data);
        low_b_format = FMT_F32;
      end
      FPK_F32_FOLD: begin
        low_b_raw  = {wide_line[63], 63'd0};
        low_target = FMT_F32;
      end
      FPK_H16: begin
        low_a_raw = 64'(spread_line[15:0]);
        low_a_format = half_format;
        low_b_raw = 64'(spread_data[15:0]);
        low_b_format = half_format;
        low_target = half_format;
      end
      FPK_H16_ACC: begin
        low_a_raw = 64'(wide_line[31:0]);
        low_a_format = FMT_F32;
        if (!acc) begin
          low_a_raw = 64'(spread_line[15:0]);
          low_a_format = half_format;
        end else if (!touched_low) begin
          low_a_raw = 64'(wide_line[15:0]);
          low_a_format = half_format;
        end
        low_b_raw = 64'(spread_data[15:0]);
        low_b_format = half_format;
        low_target = FMT_F32;
      end
      FPK_H16_FOLD: begin
        low_a_raw = 64'(wide_line[31:0]);
        low_a_format = FMT_F32;
        low_b_raw = 64'({wide_line[31], 31'd0});
        low_b_format = FMT_F32;
        low_target = half_format;
      end
      FPK_NONE, FPK_F64: ;
    endcase
  end

  // LOW ELEMENT ADDER
  lam_alu_funpack #(
      .SIG_W(WIDE_SIG_W),
      .EXP_W(WIDE_EXP_W),
      .HAS_F64(1'b1),
      .HAS_HALF(LAM_HALF)
  ) unpack_low_a (
      .raw(low_a_raw),
      .source(low_a_format),
      .target(low_target),
      .sign(low_a.sign),
      .exponent(low_a.exponent),
      .significand(low_a.significand),
      .infinity(low_a.infinity),
      .nan(low_a.nan),
      .snan(low_a.snan)
  );

  lam_alu_funpack #(
      .SIG_W(WIDE_SIG_W),
      .EXP_W(WIDE_EXP_W),
      .HAS_F64(1'b1),
      .HAS_HALF(LAM_HALF)
  ) unpack_low_b (
      .raw(low_b_raw),
      .source(low_b_format),
      .target(low_target),
      .sign(low_b.sign),
      .exponent(low_b.exponent),
      .significand(low_b.significand),
      .infinity(low_b.infinity),
      .nan(low_b.nan),
      .snan(low_b.snan)
  );

  lam_alu_fadd #(
      .SIG_W(WIDE_SIG_W),
      .EXP_W(WIDE_EXP_W),
      .HAS_F64(1'b1),
      .HAS_HALF(LAM_HALF)
  ) add_low (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_low),
      .target(low_target),
      .a_sign(low_a.sign),
      .a_exponent(low_a.exponent),
      .a_significand(low_a.significand),
      .a_infinity(low_a.infinity),
      .a_nan(low_a.nan),
      .a_snan(low_a.snan),
      .b_sign(low_b.sign),
      .b_exponent(low_b.exponent),
      .b_significand(low_b.significand),
      .b_infinity(low_b.infinity),
      .b_nan(low_b.nan),
      .b_snan(low_b.snan),
      .result(result_low),
      .flags(flags_low)
  );

  // HIGH ELEMENT
  // Only the 16-bit formats put a second element in a lane.
  if (LAM_HALF) begin : gen_high
    logic [31:0] high_a_raw;
    logic [31:0] high_b_raw;
    lam_fp_fmt_e high_a_format;
    lam_fp_fmt_e high_b_format;
    lam_fp_fmt_e high_target;
    narrow_operand_t high_a;
    narrow_operand_t high_b;

    always_comb begin
      high_a_raw = 32'(spread_line[31:16]);
      high_a_format = half_format;
      high_b_raw = 32'(spread_data[31:16]);
      high_b_format = half_format;
      high_target = half_format;
      if (kind == FPK_H16_ACC) begin
        high_target = FMT_F32;
        if (acc && touched_high) begin
          high_a_raw = wide_line[63:32];
          high_a_format = FMT_F32;
        end else if (acc) begin
          high_a_raw = 32'(wide_line[47:32]);
        end
      end else if (kind == FPK_H16_FOLD) begin
        high_a_raw = wide_line[63:32];
        high_a_format = FMT_F32;
        high_b_raw = {wide_line[63], 31'd0};
        high_b_format = FMT_F32;
      end
    end

    lam_alu_funpack #(
        .SIG_W(NARROW_SIG_W),
        .EXP_W(NARROW_EXP_W),
        .HAS_F64(1'b0),
        .HAS_HALF(1'b1)
    ) unpack_high_a (
        .raw(high_a_raw),
        .source(high_a_format),
        .target(high_target),
        .sign(high_a.sign),
        .exponent(high_a.exponent),
        .significand(high_a.significand),
        .infinity(high_a.infinity),
        .nan(high_a.nan),
        .snan(high_a.snan)
    );

    lam_alu_funpack #(
        .SIG_W(NARROW_SIG_W),
        .EXP_W(NARROW_EXP_W),
        .HAS_F64(1'b0),
        .HAS_HALF(1'b1)
    ) unpack_high_b (
        .raw(high_b_raw),
        .source(high_b_format),
        .target(high_target),
        .sign(high_b.sign),
        .exponent(high_b.exponent),
        .significand(high_b.significand),
        .infinity(high_b.infinity),
        .nan(high_b.nan),
        .snan(high_b.snan)
    );

    lam_alu_fadd #(
        .SIG_W(NARROW_SIG_W),
        .EXP_W(NARROW_EXP_W),
        .HAS_F64(1'b0),
        .HAS_HALF(1'b1)
    ) add_high (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_high),
        .target(high_target),
        .a_sign(high_a.sign),
        .a_exponent(high_a.exponent),
        .a_significand(high_a.significand),
        .a_infinity(high_a.infinity),
        .a_nan(high_a.nan),
        .a_snan(high_a.snan),
        .b_sign(high_b.sign),
        .b_exponent(high_b.exponent),
        .b_significand(high_b.significand),
        .b_infinity(high_b.infinity),
        .b_nan(high_b.nan),
        .b_snan(high_b.snan),
        .result(result_high),
        .flags(flags_high)
    );
  end else begin : gen_no_high
    logic unused_high;

    assign unused_high = valid_high ^ touched_high;
    assign result_high = '0;
    assign flags_high  = '0;
  end

endmodule
