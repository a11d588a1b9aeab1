// Rounds a normalized significand to one FP format, ties to even.
module lam_alu_fround #(
    parameter int unsigned IN_W = 56,
    parameter int unsigned EXP_W = 13,
    parameter int unsigned PRECISION = 53,  // significand bits with the integer bit
    parameter int unsigned FIELD_W = 11,  // exponent field
    parameter int unsigned BIAS = 1023,
    localparam int unsigned OUT_W = FIELD_W + PRECISION
) (
    input  logic                    sign,
    input  logic signed [EXP_W-1:0] exponent,   // of norm's top bit
    input  logic        [ IN_W-1:0] norm,       // top bit clear only at the format's emin
    output logic        [OUT_W-1:0] result,
    output logic                    overflow,
    output logic                    underflow,
    output logic                    inexact
);

  localparam int unsigned LSB = IN_W - PRECISION;
  localparam int unsigned WIDE_EXP_W = EXP_W + 1;
  localparam logic signed [WIDE_EXP_W-1:0] EMAX = WIDE_EXP_W'(BIAS);

  logic [PRECISION-1:0] kept;
  logic round_bit;
  logic sticky;
  logic round_up;
  logic [PRECISION:0] rounded;
  logic carry;
  logic leading;
  logic tiny;
  logic signed [WIDE_EXP_W-1:0] final_exponent;
  logic [FIELD_W-1:0] field;

  // ROUND
  assign kept = norm[IN_W-1-:PRECISION];
  assign round_bit = norm[LSB-1];
  assign sticky = |norm[LSB-2:0];
  assign round_up = round_bit && (sticky || kept[0]);
  assign rounded = {1'b0, kept} + (PRECISION + 1)'(round_up);
  assign carry = rounded[PRECISION];
  assign leading = carry || rounded[PRECISION-1];

  // EXPONENT
  assign final_exponent = WIDE_EXP_W'(exponent) + WIDE_EXP_W'(carry);
  assign field = leading ? FIELD_W'(final_exponent + EMAX) : '0;

  // Tininess is judged after rounding: a value below 2^emin is not tiny when
  // rounding it at full precision with an unbounded exponent would reach
  // 2^emin, which takes all PRECISION + 1 bits below the top to be set.
  assign tiny = !norm[IN_W-1] && !(&norm[IN_W-2-:PRECISION+1]);

  // PACK
  // A carry out of the significand leaves its fraction bits all clear.
  always_comb begin
    result = {sign, field, rounded[PRECISION-2:0]};
    overflow = leading && (final_exponent > EMAX);
    inexact = round_bit || sticky || overflow;
    underflow = tiny && inexact;
    if (overflow) begin
      result = {sign, {FIELD_W{1'b1}}, {(PRECISION - 1) {1'b0}}};
    end
  end

endmodule
