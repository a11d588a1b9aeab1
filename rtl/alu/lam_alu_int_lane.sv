// SIMD add and subtract of one 64-bit lane, with per-byte carries and equality.
module lam_alu_int_lane
  import lam_pkg::*;
#(
    localparam int unsigned BYTES = LANE_W / 8
) (
    input  logic [LANE_W-1:0] old_value,
    input  logic [LANE_W-1:0] operand,
    input  logic [       1:0] size_log2,
    input  logic              subtract,
    output logic [LANE_W-1:0] sum,
    output logic [ BYTES-1:0] carry,      // carry out of each byte
    output logic [ BYTES-1:0] byte_equal
);

  localparam int unsigned SLICE_W = 9;  // a byte and its spacer bit
  localparam int unsigned TOTAL_W = BYTES * SLICE_W;

  logic [  BYTES-1:0] boundary;
  logic [  BYTES-1:0] spacer_old;
  logic [  BYTES-1:0] spacer_operand;
  logic [ LANE_W-1:0] addend;
  logic [TOTAL_W-1:0] wide_old;
  logic [TOTAL_W-1:0] wide_operand;
  logic [TOTAL_W-1:0] total;

  // ELEMENT BOUNDARIES
  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      unique case (size_log2)
        2'd0: boundary[k] = 1'b1;
        2'd1: boundary[k] = k[0];
        2'd2: boundary[k] = (k[1:0] == 2'b11);
        2'd3: boundary[k] = (k == BYTES - 1);
      endcase
    end
  end

  // SPACED ADDER
  // A spacer bit above every byte either kills the carry at an element
  // boundary (0 + 0), injects the subtract carry-in there (1 + 1), or passes
  // the carry inside an element (1 + 0). One 72-bit add then serves every
  // element size.
  assign addend = subtract ? ~operand : operand;

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      spacer_old[k] = !boundary[k] || subtract;
      spacer_operand[k] = boundary[k] && subtract;
      wide_old[k*SLICE_W+:SLICE_W] = {spacer_old[k], old_value[k*8+:8]};
      wide_operand[k*SLICE_W+:SLICE_W] = {spacer_operand[k], addend[k*8+:8]};
    end
  end

  assign total = wide_old + wide_operand + TOTAL_W'(subtract);

  // RESULTS
  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      sum[k*8+:8] = total[k*SLICE_W+:8];
      carry[k] = total[k*SLICE_W+8];
      byte_equal[k] = (old_value[k*8+:8] == operand[k*8+:8]);
    end
  end

endmodule
