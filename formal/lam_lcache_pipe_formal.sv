// Formal harness of the data pipeline's probe and answer slots, from D0 to the cache write at D7.
module lam_lcache_pipe_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic                      clk,
    input logic                      issue_pipe_valid,
    input lam_slot_t                 issue_pipe_slot,
    input logic         [DATA_W-1:0] issue_pipe_data,
    input lam_payload_t              rbuf_pipe_rd_payload,
    input lam_cline_t                alu_pipe_line_d3,
    input lam_cline_t                alu_pipe_line_d4,
    input lam_cline_t                alu_pipe_line_d5,
    input lam_cline_t                alu_pipe_line_d6,
    input logic         [DATA_W-1:0] alu_pipe_ret_d6,
    input logic                      alu_pipe_match_d6,
    input lam_fflags_t               alu_pipe_flags_d6
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // DATA PIPELINE
  logic          [            2:0]                  pipe_issue_fp_valid;
  logic          [            2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry;
  logic                                             pipe_rbuf_rd_valid;
  logic          [ RBUF_IDX_W-1:0]                  pipe_rbuf_rd_idx;
  logic                                             pipe_intake_rewrite_next;
  logic                                             pipe_alu_valid_d3;
  lam_alu_ctl_t                                     pipe_alu_ctl_d3;
  lam_cline_t                                       pipe_alu_line_d3;
  logic          [     DATA_W-1:0]                  pipe_alu_data_d3;
  logic                                             pipe_tag_poison_valid;
  logic          [CACHE_IDX_W-1:0]                  pipe_tag_poison_entry;
  logic                                             pipe_retire_valid_d7;
  lam_slot_t                                        pipe_retire_slot_d7;
  lam_req_info_t                                    pipe_retire_info_d7;
  logic          [     DATA_W-1:0]                  pipe_retire_data_d7;
  logic          [     DATA_W-1:0]                  pipe_retire_ret_d7;
  logic                                             pipe_retire_match_d7;
  lam_fflags_t                                      pipe_retire_flags_d7;
  logic                                             pipe_evt_ecc_corr;
  logic                                             pipe_evt_ecc_uncorr;
  logic                                             pipe_csr_err_valid;
  lam_err_rec_t                                     pipe_csr_err;

  lam_lcache_pipe dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .issue_pipe_valid        (issue_pipe_valid),
      .issue_pipe_slot         (issue_pipe_slot),
      .issue_pipe_data         (issue_pipe_data),
      .rbuf_pipe_rd_payload    (rbuf_pipe_rd_payload),
      .alu_pipe_line_d3        (alu_pipe_line_d3),
      .alu_pipe_line_d4        (alu_pipe_line_d4),
      .alu_pipe_line_d5        (alu_pipe_line_d5),
      .alu_pipe_line_d6        (alu_pipe_line_d6),
      .alu_pipe_ret_d6         (alu_pipe_ret_d6),
      .alu_pipe_match_d6       (alu_pipe_match_d6),
      .alu_pipe_flags_d6       (alu_pipe_flags_d6),
      .pipe_issue_fp_valid     (pipe_issue_fp_valid),
      .pipe_issue_fp_entry     (pipe_issue_fp_entry),
      .pipe_rbuf_rd_valid      (pipe_rbuf_rd_valid),
      .pipe_rbuf_rd_idx        (pipe_rbuf_rd_idx),
      .pipe_intake_rewrite_next(pipe_intake_rewrite_next),
      .pipe_alu_valid_d3       (pipe_alu_valid_d3),
      .pipe_alu_ctl_d3         (pipe_alu_ctl_d3),
      .pipe_alu_line_d3        (pipe_alu_line_d3),
      .pipe_alu_data_d3        (pipe_alu_data_d3),
      .pipe_tag_poison_valid   (pipe_tag_poison_valid),
      .pipe_tag_poison_entry   (pipe_tag_poison_entry),
      .pipe_retire_valid_d7    (pipe_retire_valid_d7),
      .pipe_retire_slot_d7     (pipe_retire_slot_d7),
      .pipe_retire_info_d7     (pipe_retire_info_d7),
      .pipe_retire_data_d7     (pipe_retire_data_d7),
      .pipe_retire_ret_d7      (pipe_retire_ret_d7),
      .pipe_retire_match_d7    (pipe_retire_match_d7),
      .pipe_retire_flags_d7    (pipe_retire_flags_d7),
      .pipe_evt_ecc_corr       (pipe_evt_ecc_corr),
      .pipe_evt_ecc_uncorr     (pipe_evt_ecc_uncorr),
      .pipe_csr_err_valid      (pipe_csr_err_valid),
      .pipe_csr_err            (pipe_csr_err)
  );

  // SHADOW
  // The line that a probe or an answer hands to the ALU at D3, carried
  // alongside the slot to D7.
  lam_slot_t [7:1] slot;
  logic      [7:1] valid;
  logic      [7:1] keeps;

  assign slot  = dut.slot_q;
  assign valid = dut.valid_q;

  always_comb begin
    for (int stage = 1; stage < 8; stage++) begin
      keeps[stage] = valid[stage] && (slot[stage].probe || slot[stage].answer);
    end
  end

  logic       [7:4] sent_q;
  lam_cline_t [7:4] line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[6:4], keeps[3] && pipe_alu_valid_d3};
    end
    line_q <= {line_q[6:4], pipe_alu_line_d3};
  end

  // ENVIRONMENT
  // The issue stage makes probes and answers only as operation, read return
  // or drop slots, never both at once. A drop slot writes no entry, and a
  // read return is a probe (lam_lcache_issue's proof). The
  // ALU hands such a slot's line back unchanged at D6 (lam_alu's proof),
  // given the control that the first property below shows.
  always_comb begin
    if (!rst_n) begin
      assume (!issue_pipe_valid);
    end else begin
      if (issue_pipe_valid && (issue_pipe_slot.probe || issue_pipe_slot.answer)) begin
        assume (issue_pipe_slot.kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP});
        assume (!(issue_pipe_slot.probe && issue_pipe_slot.answer));
        if (issue_pipe_slot.kind == SLOT_DROP) begin
          assume (!issue_pipe_slot.writes_entry);
        end
        if (issue_pipe_slot.kind == SLOT_READ_RET) begin
          assume (issue_pipe_slot.probe);
        end
      end
      if (sent_q[6]) begin
        assume (alu_pipe_line_d6 == line_q[6]);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // The ALU gets a READ, or a CAS whose new value is its compare value,
      // without fold or combine.
      if (keeps[3] && pipe_alu_valid_d3) begin
        assert (pipe_alu_ctl_d3.op inside {OP_READ, OP_CAS});
        assert (!pipe_alu_ctl_d3.fold && !pipe_alu_ctl_d3.combine);
        if (pipe_alu_ctl_d3.op == OP_CAS) begin
          assert (pipe_alu_data_d3[DATA_W-1:DATA_W/2] == pipe_alu_data_d3[DATA_W/2-1:0]);
        end
      end

      // A slot that skips the ALU writes no line.
      if (keeps[3] && !pipe_alu_valid_d3) begin
        assert (!slot[3].writes_entry);
      end

      // At D7 the slot writes back to its own entry the line it gave the
      // ALU, the operand read at D2.
      if (keeps[7] && dut.cache_write) begin
        assert (sent_q[7] && (dut.line_d7_q == line_q[7]));
        assert (dut.cache_write_entry == slot[7].entry);
      end

      // The poison mark of a probe or an answer is the one that ECC found
      // at D2.
      if (keeps[2]) begin
        assert (dut.gen_ecc.keeps_poison);
      end
    end
  end

  // INDUCTION STATE
  always_comb begin
    if (rst_n) begin
      assert (pipe_alu_valid_d3 == (valid[3]
          && !(slot[3].kind inside {SLOT_ERROR, SLOT_FLUSH, SLOT_DROP})));
      for (int stage = 1; stage < 8; stage++) begin
        if (keeps[stage]) begin
          assert (slot[stage].kind inside {SLOT_OP, SLOT_READ_RET, SLOT_DROP});
          assert (!(slot[stage].probe && slot[stage].answer));
          if (slot[stage].kind == SLOT_DROP) begin
            assert (!slot[stage].writes_entry);
          end
          if (slot[stage].kind == SLOT_READ_RET) begin
            assert (slot[stage].probe);
          end
        end
      end
      for (int stage = 4; stage < 8; stage++) begin
        if (sent_q[stage]) begin
          assert (keeps[stage] && (slot[stage].kind != SLOT_DROP));
        end
        if (keeps[stage] && (slot[stage].kind != SLOT_DROP)) begin
          assert (sent_q[stage]);
        end
      end
      if (sent_q[7]) begin
        assert (dut.line_d7_q == line_q[7]);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (keeps[7] && dut.cache_write && slot[7].answer && (slot[7].kind == SLOT_OP));
      cover (keeps[7] && dut.cache_write && slot[7].probe && (slot[7].kind == SLOT_READ_RET));
      cover (keeps[3] && pipe_alu_valid_d3 && (pipe_alu_ctl_d3.op == OP_CAS));
      cover (keeps[7] && !dut.cache_write);
    end
  end

endmodule
