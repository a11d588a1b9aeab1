// Formal harness of the ALU for the probe and answer slots of pair halves.
module lam_alu_formal
  import lam_pkg::*;
(
    input logic clk,

    input logic                      valid,
    input lam_alu_ctl_t              ctl,
    input lam_cline_t                line,
    input logic         [DATA_W-1:0] data
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ALU
  lam_cline_t               line_d3;
  lam_cline_t               line_d4;
  lam_cline_t               line_d5;
  logic                     valid_d6;
  lam_cline_t               line_d6;
  logic        [DATA_W-1:0] ret_d6;
  logic                     match_d6;
  lam_fflags_t              flags_d6;

  lam_alu dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_alu_valid_d3(valid),
      .pipe_alu_ctl_d3  (ctl),
      .pipe_alu_line_d3 (line),
      .pipe_alu_data_d3 (data),
      .alu_pipe_line_d3 (line_d3),
      .alu_pipe_line_d4 (line_d4),
      .alu_pipe_line_d5 (line_d5),
      .alu_pipe_valid_d6(valid_d6),
      .alu_pipe_line_d6 (line_d6),
      .alu_pipe_ret_d6  (ret_d6),
      .alu_pipe_match_d6(match_d6),
      .alu_pipe_flags_d6(flags_d6)
  );

  // PROPERTIES
  // The pipeline gives a probe or an answer a READ, or a CAS whose two
  // data halves are equal, so that its new value is its compare value,
  // with no fold and no combine. Any mask, element type and accumulator
  // flag may come with it. The line then leaves D3 as it came in.
  logic keeps;

  assign keeps = valid && !ctl.fold && !ctl.combine
      && ((ctl.op == OP_READ) || ((ctl.op == OP_CAS)
      && (data[DATA_W-1:DATA_W/2] == data[DATA_W/2-1:0])));

  always_comb begin
    if (rst_n && keeps) begin
      assert (line_d3 == line);
    end
  end

  // The same line reaches D6, where the slice writes it back.
  logic       [6:4] keeps_q;
  lam_cline_t [6:4] line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keeps_q <= '0;
    end else begin
      keeps_q <= {keeps_q[5:4], keeps};
    end
    line_q <= {line_q[5:4], line};
  end

  always_comb begin
    if (rst_n && keeps_q[6]) begin
      assert (valid_d6 && (line_d6 == line_q[6]));
    end
  end

  // INDUCTION STATE
  // A kept line sits in the ALU's stage register with no floating-point
  // slot beside it.
  always_comb begin
    if (rst_n) begin
      if (keeps_q[4]) begin
        assert (dut.valid_d4 && !dut.fp.valid_d4 && (dut.line_d4 == line_q[4]));
      end
      if (keeps_q[5]) begin
        assert (dut.valid_d5 && !dut.fp.valid_d5 && (dut.line_d5 == line_q[5]));
      end
      if (keeps_q[6]) begin
        assert (dut.valid_d6 && !dut.fp.valid_d6 && (dut.line_d6 == line_q[6]));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (keeps && (ctl.op == OP_CAS) && (ctl.mask != '0) && (line_d3 == line)
             && (data[DATA_W/2-1:0] != '0));
      cover (keeps && (ctl.op == OP_READ) && ctl.acc);
      cover (keeps_q[6] && (ctl.op == OP_FADD_P) && valid);
    end
  end

endmodule
