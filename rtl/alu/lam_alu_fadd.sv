// Four-stage FP adder that rounds to any of the formats it is built for.
module lam_alu_fadd
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    parameter  int unsigned SIG_W    = 53,
    parameter  int unsigned EXP_W    = 13,
    parameter  bit          HAS_F64  = 1'b1,
    parameter  bit          HAS_HALF = 1'b1,
    localparam int unsigned RES_W    = HAS_F64 ? 64 : 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,       // D3
    input  lam_fp_fmt_e             target,
    input  logic                    a_sign,
    input  logic signed [EXP_W-1:0] a_exponent,
    input  logic        [SIG_W-1:0] a_significand,
    input  logic                    a_infinity,
    input  logic                    a_nan,
    input  logic                    a_snan,
    input  logic                    b_sign,
    input  logic signed [EXP_W-1:0] b_exponent,
    input  logic        [SIG_W-1:0] b_significand,
    input  logic                    b_infinity,
    input  logic                    b_nan,
    input  logic                    b_snan,
    output logic        [RES_W-1:0] result,         // D6, right-aligned
    output lam_fflags_t             flags
);

  localparam int unsigned EXT_W = SIG_W + 3;  // guard, round and sticky below
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned SHIFT_W = $clog2(EXT_W + 1);
  localparam int unsigned KEY_W = EXP_W + SIG_W;

  typedef struct packed {
    logic        nan;
    logic        invalid;
    logic        infinity;
    logic        infinity_sign;
    lam_fp_fmt_e target;
  } special_t;

  // D3: ORDER AND SHIFT
  logic [KEY_W-1:0] a_key;
  logic [KEY_W-1:0] b_key;
  logic swap;
  logic signed [EXP_W-1:0] big_exponent;
  logic signed [EXP_W-1:0] small_exponent;
  logic [EXP_W-1:0] distance;
  logic signed [EXP_W-1:0] target_emin;
  logic [EXP_W-1:0] headroom;
  logic subtract;
  logic sign;
  logic zero_sign;
  special_t special_d3;

  // D4: ALIGN AND ADD
  logic valid_d4;
  logic [SIG_W-1:0] big_significand_d4;
  logic [SIG_W-1:0] small_significand_d4;
  logic [SHIFT_W-1:0] shift_d4;
  logic [SHIFT_W-1:0] limit_d4;
  logic subtract_d4;
  logic sign_d4;
  logic zero_sign_d4;
  logic signed [EXP_W-1:0] exponent_d4;
  special_t special_d4;
  logic [EXT_W-1:0] small_extended;
  logic [EXT_W-1:0] shifted;
  logic [EXT_W-1:0] aligned;
  logic sticky;
  logic [SUM_W-1:0] sum;
  logic [SHIFT_W-1:0] limit_position;
  logic [EXT_W-1:0] limit_mask;

  // D5: NORMALIZE
  logic valid_d5;
  logic [SUM_W-1:0] sum_d5;
  logic [EXT_W-1:0] limit_mask_d5;
  logic signed [EXP_W-1:0] exponent_d5;
  logic sign_d5;
  logic zero_sign_d5;
  special_t special_d5;
  logic [SHIFT_W-1:0] leading_zeros;
  logic [EXT_W-1:0] norm;
  logic signed [EXP_W-1:0] norm_exponent;
  logic result_sign;

  // D6: ROUND
  logic [EXT_W-1:0] norm_d6;
  logic signed [EXP_W-1:0] exponent_d6;
  logic sign_d6;
  special_t special_d6;
  logic [RES_W-1:0] f64_result;
  logic [31:0] f32_result;
  logic [15:0] bf16_result;
  logic [15:0] f16_result;
  logic [2:0] f64_flags;
  logic [2:0] f32_flags;
  logic [2:0] bf16_flags;
  logic [2:0] f16_flags;
  logic [2:0] round_flags;  // of, uf, nx
  logic [RES_W-1:0] rounded;
  logic [RES_W-1:0] f64_nan;
  logic [RES_W-1:0] f64_inf;

  // D3: ORDER AND SHIFT
  // Operands arrive normalized, or with leading zeros only at an emin no
  // higher than the target's, so comparing exponent and significand as one
  // key orders their magnitudes and the significand difference is never
  // negative.
  assign a_key = {!a_exponent[EXP_W-1], a_exponent[EXP_W-2:0], a_significand};
  assign b_key = {!b_exponent[EXP_W-1], b_exponent[EXP_W-2:0], b_significand};
  assign swap = (b_key > a_key);
  assign big_exponent = swap ? b_exponent : a_exponent;
  assign small_exponent = swap ? a_exponent : b_exponent;
  assign distance = big_exponent - small_exponent;
  assign subtract = a_sign ^ b_sign;

  always_comb begin
    case (target)
      FMT_F64: target_emin = EXP_W'(-1022);
      FMT_F16: target_emin = EXP_W'(-14);
      default: target_emin = EXP_W'(-126);
    endcase
  end

  // Normalization may shift left only down to the target's emin.
  assign headroom = big_exponent - target_emin;

  // An exact zero sum is +0 unless both operands are -0.
  assign sign = swap ? b_sign : a_sign;
  assign zero_sign = a_sign && b_sign;

  always_comb begin
    special_d3.nan = a_nan || b_nan || (a_infinity && b_infinity && subtract);
    special_d3.invalid = a_snan || b_snan || (a_infinity && b_infinity && subtract);
    special_d3.infinity = a_infinity || b_infinity;
    special_d3.infinity_sign = a_infinity ? a_sign : b_sign;
    special_d3.target = target;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4 <= 1'b0;
      valid_d5 <= 1'b0;
    end else begin
      valid_d4 <= in_valid;
      valid_d5 <= valid_d4;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      big_significand_d4 <= swap ? b_significand : a_significand;
      small_significand_d4 <= swap ? a_significand : b_significand;
      shift_d4 <= (distance > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(distance);
      limit_d4 <= (headroom > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(headroom);
      subtract_d4 <= subtract;
      sign_d4 <= sign;
      zero_sign_d4 <= zero_sign;
      exponent_d4 <= big_exponent;
      special_d4 <= special_d3;
    end
  end

  // D4: ALIGN AND ADD
  assign small_extended = {small_significand_d4, 3'b000};
  assign shifted = small_extended >> shift_d4;
  assign sticky = |(small_extended & ~({EXT_W{1'b1}} << shift_d4));
  assign aligned = {shifted[EXT_W-1:1], shifted[0] || sticky};
  assign sum = subtract_d4 ? {1'b0, big_significand_d4, 3'b000} - {1'b0, aligned}
                           : {1'b0, big_significand_d4, 3'b000} + {1'b0, aligned};

  // A one at the limit stops the leading-zero count there.
  assign limit_position = SHIFT_W'(EXT_W - 1) - limit_d4;
  assign limit_mask = (limit_d4 < SHIFT_W'(EXT_W)) ? (EXT_W'(1) << limit_position) : '0;

  always_ff @(posedge clk) begin
    if (valid_d4) begin
      sum_d5 <= sum;
      limit_mask_d5 <= limit_mask;
      exponent_d5 <= exponent_d4;
      sign_d5 <= sign_d4;
      zero_sign_d5 <= zero_sign_d4;
      special_d5 <= special_d4;
    end
  end

  // D5: NORMALIZE
  lam_alu_lzc #(
      .WIDTH(EXT_W)
  ) lzc (
      .value(sum_d5[EXT_W-1:0] | limit_mask_d5),
      .count(leading_zeros)
  );

  always_comb begin
    if (sum_d5[SUM_W-1]) begin
      norm = {sum_d5[SUM_W-1:2], sum_d5[1] || sum_d5[0]};
      norm_exponent = exponent_d5 + 1;
    end else begin
      norm = sum_d5[EXT_W-1:0] << leading_zeros;
      norm_exponent = exponent_d5 - $signed(EXP_W'(leading_zeros));
    end
  end

  assign result_sign = (sum_d5 == '0) ? zero_sign_d5 : sign_d5;

  always_ff @(posedge clk) begin
    if (valid_d5) begin
      norm_d6 <= norm;
      exponent_d6 <= norm_exponent;
      sign_d6 <= result_sign;
      special_d6 <= special_d5;
    end
  end

  // D6: ROUND
  lam_alu_fround #(
      .IN_W(EXT_W),
      .EXP_W(EXP_W),
      .PRECISION(24),
      .FIELD_W(8),
      .BIAS(127)
  ) round_f32 (
      .sign(sign_d6),
      .exponent(exponent_d6),
      .norm(norm_d6),
      .result(f32_result),
      .overflow(f32_flags[2]),
      .underflow(f32_flags[1]),
      .inexact(f32_flags[0])
  );

  if (HAS_F64) begin : gen_f64
    lam_alu_fround #(
        .IN_W(EXT_W),
        .EXP_W(EXP_W),
        .PRECISION(53),
        .FIELD_W(11),
        .BIAS(1023)
    ) round_f64 (
        .sign(sign_d6),
        .exponent(exponent_d6),
        .norm(norm_d6),
        .result(f64_result),
        .overflow(f64_flags[2]),
        .underflow(f64_flags[1]),
        .inexact(f64_flags[0])
    );

    assign f64_nan = QNAN_F64;
    assign f64_inf = {special_d6.infinity_sign, 11'h7FF, 52'd0};
  end else begin : gen_no_f64
    assign f64_result = '0;
    assign f64_flags = '0;
    assign f64_nan = '0;
    assign f64_inf = '0;
  end

  if (HAS_HALF) begin : gen_half
    lam_alu_fround #(
        .IN_W(EXT_W),
        .EXP_W(EXP_W),
        .PRECISION(8),
        .FIELD_W(8),
        .BIAS(127)
    ) round_bf16 (
        .sign(sign_d6),
        .exponent(exponent_d6),
        .norm(norm_d6),
        .result(bf16_result),
        .overflow(bf16_flags[2]),
        .underflow(bf16_flags[1]),
        .inexact(bf16_flags[0])
    );

    lam_alu_fround #(
        .IN_W(EXT_W),
        .EXP_W(EXP_W),
        .PRECISION(11),
        .FIELD_W(5),
        .BIAS(15)
    ) round_f16 (
        .sign(sign_d6),
        .exponent(exponent_d6),
        .norm(norm_d6),
        .result(f16_result),
        .overflow(f16_flags[2]),
        .underflow(f16_flags[1]),
        .inexact(f16_flags[0])
    );
  end else begin : gen_no_half
    assign bf16_result = '0;
    assign bf16_flags  = '0;
    assign f16_result  = '0;
    assign f16_flags   = '0;
  end

  always_comb begin
    rounded = '0;
    case (special_d6.target)
      FMT_F64: begin
        rounded = f64_result;
        round_flags = f64_flags;
      end
      FMT_BF16: begin
        rounded[15:0] = bf16_result;
        round_flags   = bf16_flags;
      end
      FMT_F16: begin
        rounded[15:0] = f16_result;
        round_flags   = f16_flags;
      end
      default: begin
        rounded[31:0] = f32_result;
        round_flags   = f32_flags;
      end
    endcase
  end

  // SPECIAL RESULTS
  always_comb begin
    result = rounded;
    flags = '0;
    flags.of = round_flags[2];
    flags.uf = round_flags[1];
    flags.nx = round_flags[0];
    if (special_d6.nan || special_d6.infinity) begin
      result = '0;
      flags = '0;
      flags.nv = special_d6.invalid;
      case (special_d6.target)
        FMT_F64: result = special_d6.nan ? f64_nan : f64_inf;
        FMT_BF16:
        result[15:0] = special_d6.nan ? QNAN_BF16 : {special_d6.infinity_sign, 8'hFF, 7'd0};
        FMT_F16:
        result[15:0] = special_d6.nan ? QNAN_F16 : {special_d6.infinity_sign, 5'h1F, 10'd0};
        default:
        result[31:0] = special_d6.nan ? QNAN_F32 : {special_d6.infinity_sign, 8'hFF, 23'd0};
      endcase
    end
  end

endmodule
