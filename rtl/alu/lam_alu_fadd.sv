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

  typedef struct packed {
    logic        nan;
    logic        invalid;
    logic        infinity;
    logic        infinity_sign;
    lam_fp_fmt_e target;
  } special_t;

  // D3: ORDER
  logic [EXP_W:0] a_minus_b;
  logic [EXP_W-1:0] b_minus_a;
  logic exponent_swap;
  logic [SHIFT_W-1:0] a_ahead_shift;
  logic [SHIFT_W-1:0] b_ahead_shift;
  logic [SIG_W-1:0] big_significand;
  logic [SIG_W-1:0] small_significand;

  // D4: ALIGN AND ADD
  logic valid_d4;
  lam_fp_fmt_e target_d4;
  logic a_sign_d4;
  logic a_infinity_d4;
  logic a_nan_d4;
  logic a_snan_d4;
  logic b_sign_d4;
  logic b_infinity_d4;
  logic b_nan_d4;
  logic b_snan_d4;
  logic exponent_swap_d4;
  logic exponent_equal_d4;
  logic signed [EXP_W-1:0] big_exponent_d4;
  logic [SHIFT_W-1:0] shift_d4;
  logic [SIG_W-1:0] big_significand_d4;
  logic [SIG_W-1:0] small_significand_d4;
  logic reverse;
  logic subtract;
  logic [EXT_W-1:0] big_extended;
  logic [EXT_W-1:0] aligned;
  logic [EXT_W-1:0] addend;
  logic [SUM_W-1:0] raw_sum;
  logic [SUM_W-1:0] sum;
  logic signed [EXP_W-1:0] target_emin;
  logic [EXP_W-1:0] headroom;
  logic sign;
  logic zero_sign;
  special_t special_d4;

  // D5: NORMALIZE AND ROUND
  logic valid_d5;
  logic [SUM_W-1:0] sum_d5;
  logic [SHIFT_W-1:0] limit_d5;
  logic signed [EXP_W-1:0] exponent_d5;
  logic sign_d5;
  logic zero_sign_d5;
  special_t special_d5;
  logic [SHIFT_W-1:0] limit_position;
  logic [EXT_W-1:0] limit_mask;
  logic [SHIFT_W-1:0] leading_zeros;
  logic [EXT_W-1:0] norm;
  logic signed [EXP_W-1:0] norm_exponent;
  logic result_sign;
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
  logic [RES_W-1:0] final_result;
  lam_fflags_t final_flags;

  // D6: RESULT
  logic [RES_W-1:0] result_d6;
  lam_fflags_t flags_d6;

  // Shifts right, keeping guard and round bits and folding the rest into sticky.
  function automatic logic [EXT_W-1:0] align(input logic [SIG_W-1:0] significand,
                                             input logic [SHIFT_W-1:0] amount);
    logic [EXT_W-1:0] extended;
    logic [EXT_W-1:0] shifted;
    logic sticky;
    extended = {significand, 3'b000};
    shifted = extended >> amount;
    sticky = |(extended & ~({EXT_W{1'b1}} << amount));
    return {shifted[EXT_W-1:1], shifted[0] || sticky};
  endfunction

  // Sklansky carry network. The carry in joins each group at the end, so that
  // a late carry in passes one gate instead of the whole network.
  function automatic logic [SUM_W-1:0] prefix_add(input logic [SUM_W-1:0] x,
                                                  input logic [SUM_W-1:0] y, input logic carry_in);
    logic [SUM_W-1:0] half_sum;
    logic [SUM_W-1:0] group_generate;
    logic [SUM_W-1:0] group_propagate;
    logic [SUM_W-1:0] carry;
    half_sum = x ^ y;
    group_generate = x & y;
    group_propagate = half_sum;
    for (int unsigned level = 0; (1 << level) < SUM_W; level++) begin
      for (int unsigned bit_index = 0; bit_index < SUM_W; bit_index++) begin
        if (bit_index[level]) begin
          group_generate[bit_index] = group_generate[bit_index] ||
              (group_propagate[bit_index] && group_generate[((bit_index>>level)<<level)-1]);
          group_propagate[bit_index] = group_propagate[bit_index] &&
              group_propagate[((bit_index>>level)<<level)-1];
        end
      end
    end
    carry = {group_generate[SUM_W-2:0], 1'b0} |
        ({group_propagate[SUM_W-2:0], 1'b1} & {SUM_W{carry_in}});
    return half_sum ^ carry;
  endfunction

  // Caps an exponent distance at the full width of the extended significand.
  function automatic logic [SHIFT_W-1:0] clamp(input logic [EXP_W-1:0] distance);
    return (distance > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(distance);
  endfunction

  // D3: ORDER
  // Operands arrive normalized, or with leading zeros only at an emin no
  // higher than the target's, so the larger exponent marks the larger
  // magnitude. Both differences are formed at once, and each is clamped before
  // the sign of one picks between them, to keep the compare short ahead of the
  // registers.
  assign a_minus_b = {a_exponent[EXP_W-1], a_exponent} - {b_exponent[EXP_W-1], b_exponent};
  assign b_minus_a = b_exponent - a_exponent;
  assign exponent_swap = a_minus_b[EXP_W];
  assign a_ahead_shift = clamp(a_minus_b[EXP_W-1:0]);
  assign b_ahead_shift = clamp(b_minus_a);

  assign big_significand = exponent_swap ? b_significand : a_significand;
  assign small_significand = exponent_swap ? a_significand : b_significand;

  // D3: OPERAND REGISTERS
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
      target_d4 <= target;
      a_sign_d4 <= a_sign;
      a_infinity_d4 <= a_infinity;
      a_nan_d4 <= a_nan;
      a_snan_d4 <= a_snan;
      b_sign_d4 <= b_sign;
      b_infinity_d4 <= b_infinity;
      b_nan_d4 <= b_nan;
      b_snan_d4 <= b_snan;
      exponent_swap_d4 <= exponent_swap;
      exponent_equal_d4 <= (a_exponent == b_exponent);
      big_exponent_d4 <= exponent_swap ? b_exponent : a_exponent;
      shift_d4 <= exponent_swap ? b_ahead_shift : a_ahead_shift;
      big_significand_d4 <= big_significand;
      small_significand_d4 <= small_significand;
    end
  end

  // D4: ALIGN AND ADD
  // Between equal exponents nothing is shifted, so the significand compare
  // runs beside the shifter. A reversed difference is taken as the complement
  // of big + ~small, which keeps it from going negative with a single adder.
  assign reverse = exponent_equal_d4 && (small_significand_d4 > big_significand_d4);
  assign subtract = a_sign_d4 ^ b_sign_d4;

  assign big_extended = {big_significand_d4, 3'b000};
  assign aligned = align(small_significand_d4, shift_d4);
  assign addend = subtract ? ~aligned : aligned;

  // One carry network serves the sum and both differences
  assign raw_sum = prefix_add({1'b0, big_extended}, {subtract, addend}, subtract && !reverse);
  assign sum = raw_sum ^ {SUM_W{subtract && reverse}};

  // An exact zero sum is +0 unless both operands are -0.
  assign sign = (exponent_swap_d4 || reverse) ? b_sign_d4 : a_sign_d4;
  assign zero_sign = a_sign_d4 && b_sign_d4;

  // Normalization may shift left only down to the target's emin.
  always_comb begin
    case (target_d4)
      FMT_F64: target_emin = EXP_W'(-1022);
      FMT_F16: target_emin = EXP_W'(-14);
      default: target_emin = EXP_W'(-126);
    endcase
  end

  assign headroom = big_exponent_d4 - target_emin;

  always_comb begin
    special_d4.nan = a_nan_d4 || b_nan_d4 || (a_infinity_d4 && b_infinity_d4 && subtract);
    special_d4.invalid = a_snan_d4 || b_snan_d4 || (a_infinity_d4 && b_infinity_d4 && subtract);
    special_d4.infinity = a_infinity_d4 || b_infinity_d4;
    special_d4.infinity_sign = a_infinity_d4 ? a_sign_d4 : b_sign_d4;
    special_d4.target = target_d4;
  end

  always_ff @(posedge clk) begin
    if (valid_d4) begin
      sum_d5 <= sum;
      limit_d5 <= clamp(headroom);
      exponent_d5 <= big_exponent_d4;
      sign_d5 <= sign;
      zero_sign_d5 <= zero_sign;
      special_d5 <= special_d4;
    end
  end

  // D5: NORMALIZE
  // A one at the limit stops the leading-zero count there.
  assign limit_position = SHIFT_W'(EXT_W - 1) - limit_d5;
  assign limit_mask = (limit_d5 < SHIFT_W'(EXT_W)) ? (EXT_W'(1) << limit_position) : '0;

  lam_alu_lzc #(
      .WIDTH(EXT_W)
  ) lzc (
      .value(sum_d5[EXT_W-1:0] | limit_mask),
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

  // D5: ROUND
  lam_alu_fround #(
      .IN_W(EXT_W),
      .EXP_W(EXP_W),
      .PRECISION(24),
      .FIELD_W(8),
      .BIAS(127)
  ) round_f32 (
      .sign(result_sign),
      .exponent(norm_exponent),
      .norm(norm),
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
        .sign(result_sign),
        .exponent(norm_exponent),
        .norm(norm),
        .result(f64_result),
        .overflow(f64_flags[2]),
        .underflow(f64_flags[1]),
        .inexact(f64_flags[0])
    );

    assign f64_nan = QNAN_F64;
    assign f64_inf = {special_d5.infinity_sign, 11'h7FF, 52'd0};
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
        .sign(result_sign),
        .exponent(norm_exponent),
        .norm(norm),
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
        .sign(result_sign),
        .exponent(norm_exponent),
        .norm(norm),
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
    case (special_d5.target)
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

  // D5: SPECIAL RESULTS
  always_comb begin
    final_result = rounded;
    final_flags = '0;
    final_flags.of = round_flags[2];
    final_flags.uf = round_flags[1];
    final_flags.nx = round_flags[0];
    if (special_d5.nan || special_d5.infinity) begin
      final_result = '0;
      final_flags = '0;
      final_flags.nv = special_d5.invalid;
      case (special_d5.target)
        FMT_F64: final_result = special_d5.nan ? f64_nan : f64_inf;
        FMT_BF16:
        final_result[15:0] = special_d5.nan ? QNAN_BF16 : {special_d5.infinity_sign, 8'hFF, 7'd0};
        FMT_F16:
        final_result[15:0] = special_d5.nan ? QNAN_F16 : {special_d5.infinity_sign, 5'h1F, 10'd0};
        default:
        final_result[31:0] = special_d5.nan ? QNAN_F32 : {special_d5.infinity_sign, 8'hFF, 23'd0};
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d5) begin
      result_d6 <= final_result;
      flags_d6  <= final_flags;
    end
  end

  // D6: RESULT
  assign result = result_d6;
  assign flags  = flags_d6;

endmodule
