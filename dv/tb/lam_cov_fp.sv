// Cover points of the FP add results, by operation and result class.
module lam_cov_fp
  import lam_pkg::*;
  import lam_alu_pkg::*;
(
    input logic                              clk,
    input logic                              valid_d3,
    input lam_alu_ctl_t                      ctl_d3,
    input logic                              valid_d6,
    input lam_fp_kind_e                      kind_d6,
    input logic         [NUM_LANES-1:0]      write_low_d6,
    input logic         [NUM_LANES-1:0]      write_high_d6,
    input logic         [NUM_LANES-1:0][63:0] result_low,
    input logic         [NUM_LANES-1:0][31:0] result_high
);

  localparam int OP_FETCH = 0;
  localparam int OP_ROUNDED = 1;  // posted add rounded in the storage format
  localparam int OP_ACCUMULATE = 2;
  localparam int OP_FOLD = 3;

  localparam int FP_ZERO = 0;
  localparam int FP_SUBNORMAL = 1;
  localparam int FP_NORMAL = 2;
  localparam int FP_INFINITY = 3;
  localparam int FP_NAN = 4;

  function automatic int fp_class(logic [63:0] bits, int exp_w, int man_w);
    logic [63:0] exponent = (bits >> man_w) & ((64'd1 << exp_w) - 1);
    logic [63:0] mantissa = bits & ((64'd1 << man_w) - 1);
    if (exponent == 0) return (mantissa == 0) ? FP_ZERO : FP_SUBNORMAL;
    if (exponent == (64'd1 << exp_w) - 1) return (mantissa == 0) ? FP_INFINITY : FP_NAN;
    return FP_NORMAL;
  endfunction

  // D3 TO D6
  lam_op_e op_q[3];
  lam_etype_e etype_q[3];
  logic valid_q[3];

  always @(posedge clk) begin
    op_q[2] <= op_q[1];
    op_q[1] <= op_q[0];
    op_q[0] <= ctl_d3.op;
    etype_q[2] <= etype_q[1];
    etype_q[1] <= etype_q[0];
    etype_q[0] <= ctl_d3.etype;
    valid_q[2] <= valid_q[1];
    valid_q[1] <= valid_q[0];
    valid_q[0] <= valid_d3;
  end

  int operation;
  int result_class;

  // The values go in as arguments of sample, because Verilator reads the
  // module variables of a covergroup from one instance of the module only.
  covergroup fp_result_cg with function sample(int operation_value, int result_value);
    operation: coverpoint operation_value {
      bins fetch_fadd = {OP_FETCH};
      bins fadd_rounded = {OP_ROUNDED};
      bins fadd_accumulate = {OP_ACCUMULATE};
      bins fold = {OP_FOLD};
    }
    result: coverpoint result_value {
      bins zero = {FP_ZERO};
      bins subnormal = {FP_SUBNORMAL};
      bins normal = {FP_NORMAL};
      bins infinity = {FP_INFINITY};
      bins nan = {FP_NAN};
    }
    operation_x_result: cross operation, result;
  endgroup

  fp_result_cg fp_result_cov = new;

  // SAMPLING
  always @(posedge clk) begin
    if (valid_d6 && valid_q[2]) begin
      int low_exp;
      int low_man;
      int high_exp;
      int high_man;
      bit bf16;

      // Block variables of an always block are static, so each is set here.
      low_exp = 11;
      low_man = 52;
      high_exp = 8;
      high_man = 23;
      bf16 = (etype_q[2] == ET_BF16);

      unique case (kind_d6)
        FPK_F64, FPK_F32, FPK_H16: operation = (op_q[2] == OP_FETCH_FADD) ? OP_FETCH : OP_ROUNDED;
        FPK_F32_ACC, FPK_H16_ACC: operation = OP_ACCUMULATE;
        default: operation = OP_FOLD;
      endcase

      unique case (kind_d6)
        FPK_F32, FPK_F32_FOLD, FPK_H16_ACC: begin
          low_exp = 8;
          low_man = 23;
        end
        FPK_H16, FPK_H16_FOLD: begin
          low_exp = bf16 ? 8 : 5;
          low_man = bf16 ? 7 : 10;
          high_exp = low_exp;
          high_man = low_man;
        end
        default: ;
      endcase

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (kind_d6 != FPK_NONE && write_low_d6[lane]) begin
          result_class = fp_class(result_low[lane] & ((64'd1 << (1 + low_exp + low_man)) - 1), low_exp, low_man);
          fp_result_cov.sample(operation, result_class);
        end
        if (kind_d6 != FPK_NONE && write_high_d6[lane]) begin
          result_class = fp_class(64'(result_high[lane]) & ((64'd1 << (1 + high_exp + high_man)) - 1), high_exp,
                                  high_man);
          fp_result_cov.sample(operation, result_class);
        end
      end
    end
  end

endmodule

bind lam_alu_fp lam_cov_fp fp_cov (
    .clk          (clk),
    .valid_d3     (valid_d3),
    .ctl_d3       (ctl_d3),
    .valid_d6     (valid_d6),
    .kind_d6      (kind_d6),
    .write_low_d6 (write_low_d6),
    .write_high_d6(write_high_d6),
    .result_low   (result_low),
    .result_high  (result_high)
);
