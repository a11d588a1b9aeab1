// Assertions for lam_alu, bound into every instance.
module lam_alu_chk
  import lam_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1,
    parameter bit LAM_CAS128 = 1'b1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pipe_alu_valid_d3,
    input lam_alu_ctl_t              pipe_alu_ctl_d3,
    input lam_cline_t                pipe_alu_line_d3,
    input logic         [DATA_W-1:0] pipe_alu_data_d3,
    input lam_cline_t                alu_pipe_line_d3,
    input lam_cline_t                alu_pipe_line_d4,
    input lam_cline_t                alu_pipe_line_d5,
    input logic                      alu_pipe_valid_d6,
    input lam_cline_t                alu_pipe_line_d6,
    input logic         [DATA_W-1:0] alu_pipe_ret_d6,
    input logic                      alu_pipe_match_d6,
    input lam_fflags_t               alu_pipe_flags_d6
);

  localparam int unsigned PIPE_DEPTH = 3;  // D3 to D6

  lam_alu_ctl_t ctl;
  logic valid;
  logic four_stage;
  logic single_stage;
  logic fp_minmax;
  logic half_format;
  logic [DATA_W-1:0] mask_bits;

  assign ctl = pipe_alu_ctl_d3;
  assign valid = pipe_alu_valid_d3;
  assign four_stage = (LAM_COMBINE && ctl.fold) || (ctl.op inside {OP_FETCH_FADD, OP_FADD_P});
  assign single_stage = !four_stage;
  assign fp_minmax = (ctl.op inside {OP_FETCH_MIN, OP_FETCH_MAX}) &&
                     (ctl.etype inside {ET_F32, ET_F64});
  assign half_format = ctl.etype inside {ET_BF16, ET_F16};

  always_comb begin
    for (int k = 0; k < MASK_W; k++) begin
      mask_bits[k*8+:8] = {8{ctl.mask[k]}};
    end
  end

  // The mask of a fetching op is exactly one aligned element.
  function automatic logic one_element(input logic [MASK_W-1:0] mask, input lam_etype_e etype);
    int size = 1 << etype_log2_bytes(etype);
    for (int offset = 0; offset < MASK_W; offset += size) begin
      if (mask == (((MASK_W)'(1) << size) - 1) << offset) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every element of a posted op is either wholly in the mask or wholly out.
  function automatic logic whole_elements(input logic [MASK_W-1:0] mask, input lam_etype_e etype);
    int size = 1 << etype_log2_bytes(etype);
    for (int offset = 0; offset < MASK_W; offset += size) begin
      for (int k = 1; k < size; k++) begin
        if (mask[offset+k] != mask[offset]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LEGAL CONTROL
  fold_needs_acc_a :
  assert property (valid && ctl.fold |-> ctl.acc);

  fold_format_a :
  assert property (valid && ctl.fold |-> ctl.etype == ET_F32 || half_format);

  acc_only_for_same_format_a :
  assert property (valid && ctl.acc && !ctl.fold |-> ctl.op == OP_FADD_P && ctl.combine);

  combine_format_a :
  assert property (valid && ctl.combine |->
                   ctl.op == OP_FADD_P && (ctl.etype == ET_F32 || half_format));

  // BUILD OPTIONS
  if (!LAM_COMBINE) begin : gen_no_combine
    no_combine_a :
    assert property (!(valid && (ctl.fold || ctl.acc || ctl.combine)));
  end

  if (!LAM_HALF) begin : gen_no_half
    no_half_a :
    assert property (!(valid && (ctl.fold || ctl.op == OP_FADD_P) && half_format));
  end

  if (!LAM_CAS128) begin : gen_no_cas128
    no_cas128_a :
    assert property (!(valid && ctl.op == OP_CAS && ctl.etype == ET_B128));
  end

  fetching_mask_a :
  assert property (valid && !ctl.fold && is_fetching(ctl.op) |-> one_element(ctl.mask, ctl.etype));

  posted_mask_a :
  assert property (valid && !ctl.fold && is_posted(ctl.op) |-> whole_elements(ctl.mask, ctl.etype));

  // PIPELINE
  valid_latency_a :
  assert property (valid |-> ##PIPE_DEPTH alu_pipe_valid_d6);

  bubble_latency_a :
  assert property (!valid |-> ##PIPE_DEPTH !alu_pipe_valid_d6);

  single_stage_d4_a :
  assert property (valid && single_stage |=> alu_pipe_line_d4 == $past(alu_pipe_line_d3));

  single_stage_d5_a :
  assert property (valid && single_stage |-> ##2 alu_pipe_line_d5 == $past(alu_pipe_line_d3, 2));

  single_stage_d6_a :
  assert property (valid && single_stage |-> ##3 alu_pipe_line_d6 == $past(alu_pipe_line_d3, 3));

  // SINGLE-STAGE RESULTS
  plain_keeps_rest_a :
  assert property (valid && single_stage |->
                   alu_pipe_line_d3.touched == pipe_alu_line_d3.touched &&
                   alu_pipe_line_d3.data[CLINE_W-1:DATA_W] ==
                   pipe_alu_line_d3.data[CLINE_W-1:DATA_W]);

  masked_bytes_only_a :
  assert property (valid && single_stage |->
                   ((alu_pipe_line_d3.data[DATA_W-1:0] ^ pipe_alu_line_d3.data[DATA_W-1:0]) &
                    ~mask_bits) == '0);

  read_unchanged_a :
  assert property (valid && ctl.op == OP_READ && !ctl.fold |->
                   alu_pipe_line_d3 == pipe_alu_line_d3);

  // RETURN, MATCH AND FLAGS
  ret_zero_a :
  assert property (valid && (ctl.fold || !(ctl.op == OP_READ || is_fetching(
      ctl.op
  ))) |-> ##PIPE_DEPTH alu_pipe_ret_d6 == '0);

  ret_element_only_a :
  assert property (valid && !ctl.fold && is_fetching(
      ctl.op
  ) |-> ##PIPE_DEPTH(alu_pipe_ret_d6 & ~$past(
      mask_bits, PIPE_DEPTH
  )) == '0);

  match_only_cas_a :
  assert property (valid && (ctl.fold || ctl.op != OP_CAS) |-> ##PIPE_DEPTH !alu_pipe_match_d6);

  integer_no_flags_a :
  assert property (valid && single_stage && !fp_minmax |-> ##PIPE_DEPTH alu_pipe_flags_d6 == '0);

  no_divide_by_zero_a :
  assert property (alu_pipe_valid_d6 |-> !alu_pipe_flags_d6.dz);

  // KNOWN OUTPUTS
  known_d3_a :
  assert property (valid && !$isunknown(
      {pipe_alu_ctl_d3, pipe_alu_line_d3, pipe_alu_data_d3}
  ) |-> !$isunknown(
      alu_pipe_line_d3
  ));

  known_d6_a :
  assert property (alu_pipe_valid_d6 && $past(
      !$isunknown({pipe_alu_ctl_d3, pipe_alu_line_d3, pipe_alu_data_d3}), PIPE_DEPTH
  ) |-> !$isunknown(
      {alu_pipe_line_d6, alu_pipe_ret_d6, alu_pipe_match_d6, alu_pipe_flags_d6}
  ));

  known_valid_a :
  assert property (!$isunknown(alu_pipe_valid_d6));

endmodule

bind lam_alu lam_alu_chk #(
    .LAM_COMBINE(LAM_COMBINE),
    .LAM_HALF(LAM_HALF),
    .LAM_CAS128(LAM_CAS128)
) alu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_alu_valid_d3(pipe_alu_valid_d3),
    .pipe_alu_ctl_d3(pipe_alu_ctl_d3),
    .pipe_alu_line_d3(pipe_alu_line_d3),
    .pipe_alu_data_d3(pipe_alu_data_d3),
    .alu_pipe_line_d3(alu_pipe_line_d3),
    .alu_pipe_line_d4(alu_pipe_line_d4),
    .alu_pipe_line_d5(alu_pipe_line_d5),
    .alu_pipe_valid_d6(alu_pipe_valid_d6),
    .alu_pipe_line_d6(alu_pipe_line_d6),
    .alu_pipe_ret_d6(alu_pipe_ret_d6),
    .alu_pipe_match_d6(alu_pipe_match_d6),
    .alu_pipe_flags_d6(alu_pipe_flags_d6)
);
