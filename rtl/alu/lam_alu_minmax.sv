// Integer and floating-point minimum and maximum of one 64-bit lane.
module lam_alu_minmax
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    localparam int unsigned BYTES = LANE_W / 8
) (
    input  logic [LANE_W-1:0] old_value,
    input  logic [LANE_W-1:0] operand,
    input  logic [       1:0] size_log2,
    input  logic              signed_cmp,
    input  logic              fp_cmp,
    input  logic              take_max,
    input  logic [ BYTES-1:0] carry,       // of old_value - operand
    input  logic [ BYTES-1:0] byte_equal,
    output logic [LANE_W-1:0] result,
    output logic [ BYTES-1:0] invalid      // element had a signaling NaN
);

  localparam int unsigned HALVES = 2;

  logic [BYTES-1:0] below8;
  logic [BYTES/2-1:0] below16;
  logic [HALVES-1:0] below32;
  logic below64;
  logic [BYTES-1:0] below;
  logic [BYTES-1:0] take_operand;
  logic [LANE_W-1:0] chosen;

  logic [HALVES-1:0] nan32;
  logic [HALVES-1:0] snan32;
  logic nan64;
  logic snan64;

  // old_value < operand. No borrow means old_value >= operand as unsigned.
  // Two FP values of one sign compare as their magnitudes, reversed when
  // both are negative, and -0 sorts below +0 by its sign alone.
  function automatic logic less_than(input logic is_signed, input logic is_fp, input logic sign_old,
                                     input logic sign_operand, input logic no_borrow,
                                     input logic equal);
    if ((is_signed || is_fp) && (sign_old != sign_operand)) begin
      return sign_old;
    end
    if (is_fp && sign_old) begin
      return no_borrow && !equal;
    end
    return !no_borrow;
  endfunction

  // COMPARE AT EVERY ELEMENT SIZE
  always_comb begin
    for (int e = 0; e < BYTES; e++) begin
      below8[e] =
          less_than(signed_cmp, fp_cmp, old_value[e*8+7], operand[e*8+7], carry[e], byte_equal[e]);
    end
    for (int e = 0; e < BYTES / 2; e++) begin
      below16[e] = less_than(signed_cmp, fp_cmp, old_value[e*16+15], operand[e*16+15], carry[e*2+1],
                             &byte_equal[e*2+:2]);
    end
    for (int e = 0; e < HALVES; e++) begin
      below32[e] = less_than(signed_cmp, fp_cmp, old_value[e*32+31], operand[e*32+31], carry[e*4+3],
                             &byte_equal[e*4+:4]);
    end
    below64 =
        less_than(signed_cmp, fp_cmp, old_value[63], operand[63], carry[BYTES-1], &byte_equal);
  end

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      unique case (size_log2)
        2'd0: below[k] = below8[k];
        2'd1: below[k] = below16[k>>1];
        2'd2: below[k] = below32[k>>2];
        2'd3: below[k] = below64;
      endcase
      take_operand[k] = take_max ? below[k] : !below[k];
      chosen[k*8+:8]  = take_operand[k] ? operand[k*8+:8] : old_value[k*8+:8];
    end
  end

  // NAN OPERANDS
  function automatic logic is_nan32(input logic [30:0] value);
    return (value[30:23] == '1) && (value[22:0] != '0);
  endfunction

  function automatic logic is_nan64(input logic [62:0] value);
    return (value[62:52] == '1) && (value[51:0] != '0);
  endfunction

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      nan32[h] = is_nan32(old_value[h*32+:31]) || is_nan32(operand[h*32+:31]);
      snan32[h] = (is_nan32(old_value[h*32+:31]) && !old_value[h*32+22]) ||
          (is_nan32(operand[h*32+:31]) && !operand[h*32+22]);
    end
    nan64 = is_nan64(old_value[62:0]) || is_nan64(operand[62:0]);
    snan64 = (is_nan64(old_value[62:0]) && !old_value[51]) ||
        (is_nan64(operand[62:0]) && !operand[51]);
  end

  // RESULT
  always_comb begin
    result  = chosen;
    invalid = '0;
    if (fp_cmp && size_log2 == 2'd3) begin
      if (nan64) begin
        result = QNAN_F64;
      end
      invalid = {BYTES{snan64}};
    end else if (fp_cmp) begin
      for (int h = 0; h < HALVES; h++) begin
        if (nan32[h]) begin
          result[h*32+:32] = QNAN_F32;
        end
        invalid[h*4+:4] = {4{snan32[h]}};
      end
    end
  end

endmodule
