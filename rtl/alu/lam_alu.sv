// Sixteen-lane atomic ALU of a slice, covering data-pipeline stages D3 to D6.
module lam_alu
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1,
    // The CAS compare is bytewise over the element mask, so a 128-bit CAS
    // costs no logic here and this option gates nothing in the ALU.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit LAM_CAS128 = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      pipe_alu_valid_d3,
    input  lam_alu_ctl_t              pipe_alu_ctl_d3,
    input  lam_cline_t                pipe_alu_line_d3,
    input  logic         [DATA_W-1:0] pipe_alu_data_d3,
    output lam_cline_t                alu_pipe_line_d3,
    output lam_cline_t                alu_pipe_line_d4,
    output lam_cline_t                alu_pipe_line_d5,
    output logic                      alu_pipe_valid_d6,
    output lam_cline_t                alu_pipe_line_d6,
    output logic         [DATA_W-1:0] alu_pipe_ret_d6,
    output logic                      alu_pipe_match_d6,
    output lam_fflags_t               alu_pipe_flags_d6
);

  localparam int unsigned INT_LANES = DATA_W / LANE_W;
  localparam int unsigned LANE_BYTES = LANE_W / 8;

  typedef enum logic [2:0] {
    SRC_KEEP,
    SRC_DATA,
    SRC_SUM,
    SRC_MINMAX,
    SRC_CAS
  } lam_alu_src_e;

  lam_alu_ctl_t ctl;
  logic [DATA_W-1:0] old_line;
  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] mask_bits;

  logic fold_slot;
  logic fp_slot;
  lam_int_ctl_t int_ctl;
  lam_alu_src_e source;

  logic [DATA_W-1:0] sum;
  logic [DATA_W-1:0] minmax_result;
  logic [MASK_W-1:0] carry;
  logic [MASK_W-1:0] byte_equal;
  logic [MASK_W-1:0] invalid;

  logic cas_match;
  logic [MASK_W-1:0] cas_write_mask;
  logic [DATA_W-1:0] cas_value;

  logic [DATA_W-1:0] source_value;
  logic [MASK_W-1:0] write_mask;
  logic [DATA_W-1:0] new_line;
  lam_cline_t fp_base_d3;
  lam_cline_t line_d3;
  logic [DATA_W-1:0] ret_d3;
  logic match_d3;
  lam_fflags_t flags_d3;

  logic valid_d4;
  logic valid_d5;
  logic valid_d6;
  lam_cline_t line_d4;
  lam_cline_t line_d5;
  lam_cline_t line_d6;
  logic [DATA_W-1:0] ret_d4;
  logic [DATA_W-1:0] ret_d5;
  logic [DATA_W-1:0] ret_d6;
  logic match_d4;
  logic match_d5;
  logic match_d6;
  lam_fflags_t flags_d4;
  lam_fflags_t flags_d5;
  lam_fflags_t flags_d6;
  lam_cline_t fp_line_d6;
  lam_fflags_t fp_flags_d6;

  function automatic logic [DATA_W-1:0] expand_mask(input logic [MASK_W-1:0] bytes);
    logic [DATA_W-1:0] bits;
    for (int k = 0; k < MASK_W; k++) begin
      bits[k*8+:8] = {8{bytes[k]}};
    end
    return bits;
  endfunction

  assign ctl = pipe_alu_ctl_d3;
  assign old_line = pipe_alu_line_d3.data[DATA_W-1:0];
  assign data = pipe_alu_data_d3;
  assign mask_bits = expand_mask(ctl.mask);

  // DECODE
  assign fold_slot = LAM_COMBINE && ctl.fold;
  assign fp_slot = fold_slot || (ctl.op inside {OP_FETCH_FADD, OP_FADD_P});

  always_comb begin
    case (ctl.etype)
      ET_S8, ET_U8: int_ctl.size_log2 = 2'd0;
      ET_S16, ET_U16: int_ctl.size_log2 = 2'd1;
      ET_S32, ET_U32, ET_F32: int_ctl.size_log2 = 2'd2;
      default: int_ctl.size_log2 = 2'd3;
    endcase
    int_ctl.subtract = ctl.op inside {OP_FETCH_MIN, OP_FETCH_MAX, OP_MIN_P, OP_MAX_P};
    int_ctl.signed_cmp = ctl.etype inside {ET_S8, ET_S16, ET_S32, ET_S64};
    int_ctl.fp_cmp = ctl.etype inside {ET_F32, ET_F64};
    int_ctl.take_max = ctl.op inside {OP_FETCH_MAX, OP_MAX_P};
  end

  always_comb begin
    case (ctl.op)
      OP_WRITE, OP_SWAP: source = SRC_DATA;
      OP_FETCH_ADD, OP_ADD_P: source = SRC_SUM;
      OP_FETCH_MIN, OP_FETCH_MAX, OP_MIN_P, OP_MAX_P: source = SRC_MINMAX;
      OP_CAS: source = SRC_CAS;
      default: source = SRC_KEEP;
    endcase
    if (fp_slot) begin
      source = SRC_KEEP;
    end
  end

  // INTEGER LANES
  for (genvar j = 0; j < INT_LANES; j++) begin : gen_int_lane
    lam_alu_int_lane int_lane (
        .old_value(old_line[j*LANE_W+:LANE_W]),
        .operand(data[j*LANE_W+:LANE_W]),
        .size_log2(int_ctl.size_log2),
        .subtract(int_ctl.subtract),
        .sum(sum[j*LANE_W+:LANE_W]),
        .carry(carry[j*LANE_BYTES+:LANE_BYTES]),
        .byte_equal(byte_equal[j*LANE_BYTES+:LANE_BYTES])
    );

    lam_alu_minmax minmax (
        .old_value(old_line[j*LANE_W+:LANE_W]),
        .operand(data[j*LANE_W+:LANE_W]),
        .size_log2(int_ctl.size_log2),
        .signed_cmp(int_ctl.signed_cmp),
        .fp_cmp(int_ctl.fp_cmp),
        .take_max(int_ctl.take_max),
        .carry(carry[j*LANE_BYTES+:LANE_BYTES]),
        .byte_equal(byte_equal[j*LANE_BYTES+:LANE_BYTES]),
        .result(minmax_result[j*LANE_W+:LANE_W]),
        .invalid(invalid[j*LANE_BYTES+:LANE_BYTES])
    );
  end

  lam_alu_cas cas (
      .mask(ctl.mask),
      .byte_equal(byte_equal),
      .data(data),
      .match(cas_match),
      .write_mask(cas_write_mask),
      .new_value(cas_value)
  );

  // SINGLE-STAGE RESULT
  always_comb begin
    source_value = old_line;
    write_mask   = ctl.mask;
    case (source)
      SRC_DATA: source_value = data;
      SRC_SUM: source_value = sum;
      SRC_MINMAX: source_value = minmax_result;
      SRC_CAS: begin
        source_value = cas_value;
        write_mask   = cas_write_mask;
      end
      SRC_KEEP: write_mask = '0;
      default: ;
    endcase
  end

  assign new_line = (source_value & expand_mask(
      write_mask
  )) | (old_line & ~expand_mask(
      write_mask
  ));

  always_comb begin
    line_d3 = pipe_alu_line_d3;
    line_d3.data[DATA_W-1:0] = new_line;
    if (fp_slot) begin
      line_d3 = fp_base_d3;
    end
  end

  assign alu_pipe_line_d3 = line_d3;

  // RETURN DATA, MATCH AND FLAGS
  always_comb begin
    ret_d3 = '0;
    if (!fold_slot && ctl.op == OP_READ) begin
      ret_d3 = old_line;
    end else if (!fold_slot && is_fetching(ctl.op)) begin
      ret_d3 = old_line & mask_bits;
    end
  end

  assign match_d3 = !fold_slot && (ctl.op == OP_CAS) && cas_match;

  always_comb begin
    flags_d3 = '0;
    flags_d3.nv = !fp_slot && (source == SRC_MINMAX) && int_ctl.fp_cmp && |(invalid & ctl.mask);
  end

  // FLOATING POINT
  lam_alu_fp #(
      .LAM_COMBINE(LAM_COMBINE),
      .LAM_HALF(LAM_HALF)
  ) fp (
      .clk(clk),
      .rst_n(rst_n),
      .valid_d3(pipe_alu_valid_d3 && fp_slot),
      .ctl_d3(ctl),
      .line_d3(pipe_alu_line_d3),
      .data_d3(data),
      .base_d3(fp_base_d3),
      .base_d6(line_d6),
      .line_d6(fp_line_d6),
      .flags_d6(fp_flags_d6)
  );

  // PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4 <= 1'b0;
      valid_d5 <= 1'b0;
      valid_d6 <= 1'b0;
    end else begin
      valid_d4 <= pipe_alu_valid_d3;
      valid_d5 <= valid_d4;
      valid_d6 <= valid_d5;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_alu_valid_d3) begin
      line_d4  <= line_d3;
      ret_d4   <= ret_d3;
      match_d4 <= match_d3;
      flags_d4 <= flags_d3;
    end
    if (valid_d4) begin
      line_d5  <= line_d4;
      ret_d5   <= ret_d4;
      match_d5 <= match_d4;
      flags_d5 <= flags_d4;
    end
    if (valid_d5) begin
      line_d6  <= line_d5;
      ret_d6   <= ret_d5;
      match_d6 <= match_d5;
      flags_d6 <= flags_d5;
    end
  end

  // OUTPUTS
  assign alu_pipe_line_d4  = line_d4;
  assign alu_pipe_line_d5  = line_d5;
  assign alu_pipe_valid_d6 = valid_d6;
  assign alu_pipe_line_d6  = fp_line_d6;
  assign alu_pipe_ret_d6   = ret_d6;
  assign alu_pipe_match_d6 = match_d6;
  assign alu_pipe_flags_d6 = flags_d6 | fp_flags_d6;

endmodule
