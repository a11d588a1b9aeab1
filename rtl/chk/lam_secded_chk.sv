// Assertions for the cache ECC of lam_lcache_pipe, bound into every instance.
module lam_secded_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
  import lam_secded_pkg::*;
#(
    parameter bit LAM_ECC = 1'b1,
    parameter int unsigned RAM_BITS = 1192,
    localparam int unsigned STAGES = 8,
    localparam int unsigned ECC_WORDS = NUM_LANES + 1
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk,
    input logic                        rst_n,
    input logic         [  STAGES-1:1] valid_q,
    input lam_slot_t    [  STAGES-1:1] slot_q,
    input lam_slot_t                   slot_d2_out,
    input logic                        cache_write,
    input logic         [RAM_BITS-1:0] ram_write_word,
    input logic                        ram_used,
    input logic                        line_poison_d2,
    input logic                        line_poison_d3,
    input logic                        poison_override,
    input logic                        younger_slot,
    input lam_alu_ctl_t                pipe_alu_ctl_d3,
    input logic                        ecc_corr_q,
    input logic                        ecc_uncorr_q,
    input logic                        pipe_tag_poison_valid,
    input logic                        pipe_evt_ecc_corr,
    input logic                        pipe_evt_ecc_uncorr,
    input logic                        pipe_csr_err_valid,
    input lam_err_rec_t                pipe_csr_err
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned D2 = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // WRITE BACK
  // Every slot that reads its entry writes it at D7, so a corrected line
  // reaches the RAM, unless it evicts the line.
  reader_writes_a :
  assert property (valid_q[D2] && slot_q[D2].reads_entry |->
      slot_q[D2].writes_entry || (slot_q[D2].kind == SLOT_EVICT));

  // POISONED LINES
  poisoned_op_reads_a :
  assert property (valid_q[D2] && poison_override |=> (pipe_alu_ctl_d3.op == OP_READ)
      && !pipe_alu_ctl_d3.acc && !pipe_alu_ctl_d3.combine);

  poisoned_line_not_folded_a :
  assert property (valid_q[D2] && slot_d2_out.poison && (slot_q[D2].kind inside {SLOT_FOLD, SLOT_EVICT})
      |=> !pipe_alu_ctl_d3.fold);

  poison_on_slot_a :
  assert property (valid_q[D2] && line_poison_d2 |=> slot_q[3].poison);

  // EVENTS AND RECORDS
  one_event_a :
  assert property (!(ecc_corr_q && ecc_uncorr_q));

  event_from_ram_a :
  assert property (ecc_corr_q || ecc_uncorr_q |-> $past(ram_used));

  record_with_event_a :
  assert property (pipe_csr_err_valid == (pipe_evt_ecc_corr || pipe_evt_ecc_uncorr));

  record_class_a :
  assert property (pipe_csr_err_valid |->
      pipe_csr_err.cls == (pipe_evt_ecc_uncorr ? ERR_ECC_UNCORR : ERR_ECC_CORR));

  // A RAM word read before it was ever written would show here as unknown.
  control_known_a :
  assert property (!$isunknown({ecc_corr_q, ecc_uncorr_q, pipe_tag_poison_valid}));

  if (LAM_ECC) begin : gen_ecc
    logic [ECC_WORDS-1:0] write_corrected;
    logic [ECC_WORDS-1:0] write_uncorrectable;
    logic [ECC_WORDS-1:0][SECDED_CHECK_W-1:0] write_check;
    lam_cline_t write_line;
    lam_cline_t unused_corrected_line;

    assign {write_check, write_line} = ram_write_word;

    lam_secded_dec #(
        .WORDS (NUM_LANES),
        .WORD_W(LANE_W)
    ) lane_dec (
        .data          (write_line.data),
        .check         (write_check[NUM_LANES-1:0]),
        .corrected_data(unused_corrected_line.data),
        .corrected     (write_corrected[NUM_LANES-1:0]),
        .uncorrectable (write_uncorrectable[NUM_LANES-1:0])
    );

    lam_secded_dec #(
        .WORDS (1),
        .WORD_W(ACC_ELEMS)
    ) touched_dec (
        .data          (write_line.touched),
        .check         (write_check[NUM_LANES]),
        .corrected_data(unused_corrected_line.touched),
        .corrected     (write_corrected[NUM_LANES]),
        .uncorrectable (write_uncorrectable[NUM_LANES])
    );

    // The word written decodes clean.
    write_codeword_a :
    assert property (cache_write |-> (write_corrected == '0) && (write_uncorrectable == '0));

    // COVERAGE
    corrected_c :
    cover property (ecc_corr_q);

    uncorrectable_c :
    cover property (ecc_uncorr_q);

    poison_forwarded_c :
    cover property (valid_q[D2] && line_poison_d2 && !ram_used);

    tag_mark_left_to_younger_c :
    cover property (valid_q[3] && line_poison_d3 && younger_slot);
  end else begin : gen_no_ecc
    no_ecc_events_a :
    assert property (!(pipe_evt_ecc_corr || pipe_evt_ecc_uncorr || pipe_csr_err_valid
        || pipe_tag_poison_valid));
  end

endmodule

bind lam_lcache_pipe lam_secded_chk #(
    .LAM_ECC (LAM_ECC),
    .RAM_BITS(RAM_BITS)
) secded_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .valid_q              (valid_q),
    .slot_q               (slot_q),
    .slot_d2_out          (slot_d2_out),
    .cache_write          (cache_write),
    .ram_write_word       (ram_write_word),
    .ram_used             (ram_used),
    .line_poison_d2       (line_poison_d2),
    .line_poison_d3       (line_poison_d3),
    .poison_override      (poison_override),
    .younger_slot         (younger_slot),
    .pipe_alu_ctl_d3      (pipe_alu_ctl_d3),
    .ecc_corr_q           (ecc_corr_q),
    .ecc_uncorr_q         (ecc_uncorr_q),
    .pipe_tag_poison_valid(pipe_tag_poison_valid),
    .pipe_evt_ecc_corr    (pipe_evt_ecc_corr),
    .pipe_evt_ecc_uncorr  (pipe_evt_ecc_uncorr),
    .pipe_csr_err_valid   (pipe_csr_err_valid),
    .pipe_csr_err         (pipe_csr_err)
);
