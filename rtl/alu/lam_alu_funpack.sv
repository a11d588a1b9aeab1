// Unpacks one FP operand into sign, exponent and significand, widening it.
module lam_alu_funpack
  import lam_alu_pkg::*;
#(
    parameter  int unsigned SIG_W    = 53,
    parameter  int unsigned EXP_W    = 13,
    parameter  bit          HAS_F64  = 1'b1,
    parameter  bit          HAS_HALF = 1'b1,
    localparam int unsigned RAW_W    = HAS_F64 ? 64 : 32
) (
    input  logic        [RAW_W-1:0] raw,
    input  lam_fp_fmt_e             source,
    input  lam_fp_fmt_e             target,
    output logic                    sign,
    output logic signed [EXP_W-1:0] exponent,     // of the significand's top bit
    output logic        [SIG_W-1:0] significand,  // top bit is the integer bit
    output logic                    infinity,
    output logic                    nan,
    output logic                    snan
);

  localparam int unsigned FRAC_W = SIG_W - 1;
  localparam int unsigned FIELD_W = 11;
  localparam int unsigned NARROW_FRAC_W = 23;  // widest fraction that is normalized
  localparam int unsigned SHIFT_W = $clog2(NARROW_FRAC_W + 1);

  typedef struct packed {
    logic               sign;
    logic [FIELD_W-1:0] field;
    logic [FIELD_W-1:0] field_max;
    logic [FRAC_W-1:0]  fraction;   // left-aligned
    logic [FIELD_W-1:0] bias;
  } fields_t;

  logic [FRAC_W-1:0] f32_fraction;
  fields_t f64_fields;
  fields_t f32_fields;
  fields_t bf16_fields;
  fields_t f16_fields;
  fields_t fields;

  logic normalize;
  logic signed [EXP_W-1:0] unbiased;
  logic signed [EXP_W-1:0] source_emin;
  logic signed [EXP_W-1:0] target_emin;
  logic [SHIFT_W-1:0] leading_zeros;
  logic [NARROW_FRAC_W-1:0] narrow_fraction;
  logic [NARROW_FRAC_W-1:0] shifted_fraction;
  logic signed [EXP_W-1:0] normalized_exponent;

  // FIELDS PER FORMAT
  if (HAS_F64) begin : gen_f64
    assign f64_fields = '{
            sign: raw[63],
            field: raw[62:52],
            field_max: 11'h7FF,
            fraction: raw[51:0],
            bias: 11'd1023
        };
  end else begin : gen_no_f64
    assign f64_fields = '0;
  end

  if (FRAC_W > 23) begin : gen_f32_pad
    assign f32_fraction = {raw[22:0], {(FRAC_W - 23) {1'b0}}};
  end else begin : gen_f32_no_pad
    assign f32_fraction = raw[22:0];
  end

  assign f32_fields = '{
          sign: raw[31],
          field: FIELD_W'(raw[30:23]),
          field_max: 11'h0FF,
          fraction: f32_fraction,
          bias: 11'd127
      };

  if (HAS_HALF) begin : gen_half
    assign bf16_fields = '{
            sign: raw[15],
            field: FIELD_W'(raw[14:7]),
            field_max: 11'h0FF,
            fraction: {raw[6:0], {(FRAC_W - 7) {1'b0}}},
            bias: 11'd127
        };
    assign f16_fields = '{
            sign: raw[15],
            field: FIELD_W'(raw[14:10]),
            field_max: 11'h01F,
            fraction: {raw[9:0], {(FRAC_W - 10) {1'b0}}},
            bias: 11'd15
        };
  end else begin : gen_no_half
    assign bf16_fields = '0;
    assign f16_fields  = '0;
  end

  always_comb begin
    case (source)
      FMT_F64:  fields = f64_fields;
      FMT_BF16: fields = bf16_fields;
      FMT_F16:  fields = f16_fields;
      default:  fields = f32_fields;
    endcase
  end

  // EXPONENTS
  function automatic logic signed [EXP_W-1:0] format_emin(input lam_fp_fmt_e format);
    case (format)
      FMT_F64: return EXP_W'(-1022);
      FMT_F16: return EXP_W'(-14);
      default: return EXP_W'(-126);
    endcase
  endfunction

  assign unbiased = $signed(EXP_W'(fields.field)) - $signed(EXP_W'(fields.bias));
  assign source_emin = format_emin(source);
  assign target_emin = format_emin(target);

  // SUBNORMAL NORMALIZATION
  // Only a subnormal of a narrower source whose emin lies above the target's
  // is normalized. Every other subnormal keeps its leading zeros at the source
  // emin, which then equals or lies below the target's emin.
  assign normalize = (source == FMT_F32 && target == FMT_F64) ||
                     (source == FMT_F16 && target == FMT_F32);

  // A fraction that is normalized fits in its top NARROW_FRAC_W bits.
  assign narrow_fraction = fields.fraction[FRAC_W-1-:NARROW_FRAC_W];

  lam_alu_lzc #(
      .WIDTH(NARROW_FRAC_W)
  ) lzc (
      .value(narrow_fraction),
      .count(leading_zeros)
  );

  assign shifted_fraction = narrow_fraction << leading_zeros;
  assign normalized_exponent = source_emin - $signed(EXP_W'(leading_zeros) + EXP_W'(1));

  // UNPACK
  always_comb begin
    sign = fields.sign;
    exponent = unbiased;
    significand = {1'b1, fields.fraction};
    infinity = 1'b0;
    nan = 1'b0;
    snan = 1'b0;
    if (fields.field == fields.field_max) begin
      exponent = '0;
      significand = '0;
      infinity = (fields.fraction == '0);
      nan = (fields.fraction != '0);
      snan = nan && !fields.fraction[FRAC_W-1];
    end else if (fields.field == '0 && fields.fraction == '0) begin
      exponent = target_emin;
      significand = '0;
    end else if (fields.field == '0 && normalize) begin
      exponent = normalized_exponent;
      significand = {shifted_fraction, {(SIG_W - NARROW_FRAC_W) {1'b0}}};
    end else if (fields.field == '0) begin
      exponent = source_emin;
      significand = {1'b0, fields.fraction};
    end
  end

endmodule
