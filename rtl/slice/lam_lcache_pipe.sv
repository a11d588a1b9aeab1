// Data pipeline D1 to D8 of a slice: cache RAM, forwarding, ECC, ALU operands and the D7 register.
module lam_lcache_pipe
  import lam_pkg::*;
  import lam_lcache_pkg::*;
  import lam_secded_pkg::*;
#(
    parameter bit LAM_ECC = 1'b1,
    parameter int unsigned LAM_CACHE_LINES = 256
) (
    input logic clk,
    input logic rst_n,

    // slot issued at D0
    input logic                   issue_pipe_valid,
    input lam_slot_t              issue_pipe_slot,
    input logic      [DATA_W-1:0] issue_pipe_data,

    // spacing
    output logic [2:0]                  pipe_issue_fp_valid,
    output logic [2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry,

    // request buffer
    output logic                          pipe_rbuf_rd_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_rd_idx,
    input  lam_payload_t                  rbuf_pipe_rd_payload,
    output logic                          pipe_intake_rewrite_next,

    // ALU, D3 to D6
    output logic                      pipe_alu_valid_d3,
    output lam_alu_ctl_t              pipe_alu_ctl_d3,
    output lam_cline_t                pipe_alu_line_d3,
    output logic         [DATA_W-1:0] pipe_alu_data_d3,
    input  lam_cline_t                alu_pipe_line_d3,
    input  lam_cline_t                alu_pipe_line_d4,
    input  lam_cline_t                alu_pipe_line_d5,
    input  lam_cline_t                alu_pipe_line_d6,
    input  logic         [DATA_W-1:0] alu_pipe_ret_d6,
    input  logic                      alu_pipe_match_d6,
    input  lam_fflags_t               alu_pipe_flags_d6,

    // uncorrectable ECC error, from D3
    output logic                   pipe_tag_poison_valid,
    output logic [CACHE_IDX_W-1:0] pipe_tag_poison_entry,

    // slot at D7, to retirement
    output logic                      pipe_retire_valid_d7,
    output lam_slot_t                 pipe_retire_slot_d7,
    output lam_req_info_t             pipe_retire_info_d7,
    output logic         [DATA_W-1:0] pipe_retire_data_d7,
    output logic         [DATA_W-1:0] pipe_retire_ret_d7,
    output logic                      pipe_retire_match_d7,
    output lam_fflags_t               pipe_retire_flags_d7,

    // ECC errors
    output logic         pipe_evt_ecc_corr,
    output logic         pipe_evt_ecc_uncorr,
    output logic         pipe_csr_err_valid,
    output lam_err_rec_t pipe_csr_err
);

  localparam int unsigned LINES = LAM_CACHE_LINES;
  localparam int unsigned ENTRY_W = $clog2(LINES);
  localparam int unsigned CLINE_BITS = $bits(lam_cline_t);
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned D2 = 2;
  localparam int unsigned D6 = 6;
  localparam int unsigned D7 = 7;

  // Lanes, then the touched mask, each with its own check bits
  localparam int unsigned ECC_WORDS = NUM_LANES + 1;
  localparam int unsigned CHECK_BITS = LAM_ECC ? ECC_WORDS * SECDED_CHECK_W : 0;
  localparam int unsigned RAM_BITS = CLINE_BITS + CHECK_BITS;

  function automatic logic has_request(lam_slot_e kind);
    return kind != SLOT_EVICT;
  endfunction

  function automatic logic [MASK_W-1:0] element_mask(logic [LINE_OFFSET_W-1:0] offset,
                                                     lam_etype_e etype);
    logic [MASK_W-1:0] bytes;
    bytes = (MASK_W'(1) << (MASK_W'(1) << etype_log2_bytes(etype))) - 1'b1;
    return bytes << offset;
  endfunction

  // STAGE REGISTERS
  // Index s holds the slot in stage Ds, for s from 1 to 7.
  logic          [LAST_STAGE-1:1] valid_q;
  lam_slot_t     [LAST_STAGE-1:1] slot_q;
  lam_req_info_t [LAST_STAGE-1:3] info_q;
  logic          [    DATA_W-1:0] data_d1_q;
  logic          [    DATA_W-1:0] data_d2_q;
  lam_payload_t                   payload;
  lam_slot_t                      slot_d2_out;

  assign payload = rbuf_pipe_rd_payload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-2:1], issue_pipe_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pipe_valid) begin
      slot_q[1] <= issue_pipe_slot;
      data_d1_q <= issue_pipe_data;
    end
    if (valid_q[1]) begin
      slot_q[2] <= slot_q[1];
      data_d2_q <= data_d1_q;
    end
    if (valid_q[D2]) begin
      slot_q[3] <= slot_d2_out;
    end
    for (int stage = 4; stage < LAST_STAGE; stage++) begin
      if (valid_q[stage-1]) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
    for (int stage = 4; stage < LAST_STAGE; stage++) begin
      if (valid_q[stage-1]) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
    if (valid_q[D2]) begin
      info_q[3] <= '{
          pair: payload.pair,
          host: payload.host,
          tag: payload.tag,
          op: payload.op,
          etype: payload.etype,
          offset: payload.offset,
          poison: payload.poison,
          seq: payload.seq,
          line: payload.line,
          mask: payload.mask
      };
    end
  end

  // Four-stage producers in D1 to D3 hold back slots on their entry.
  for (genvar stage = 1; stage <= 3; stage++) begin : gen_spacing
    assign pipe_issue_fp_valid[stage-1] = valid_q[stage] && slot_q[stage].four_stage
        && (slot_q[stage].reads_entry || slot_q[stage].writes_entry);
    assign pipe_issue_fp_entry[stage-1] = slot_q[stage].entry;
  end

  // D1: RAM READS
  logic [RAM_BITS-1:0] ram_read_word;
  logic [RAM_BITS-1:0] ram_write_word;
  logic cache_write;
  logic [ENTRY_W-1:0] cache_write_entry;
  lam_cline_t line_d7_q;

  assign pipe_rbuf_rd_valid = valid_q[1] && has_request(slot_q[1].kind);
  assign pipe_rbuf_rd_idx   = slot_q[1].rbuf;

  lam_ram_1r1w #(
      .WORDS(LINES),
      .BITS (RAM_BITS)
  ) data_ram (
      .clk          (clk),
      .read_enable  (valid_q[1] && slot_q[1].reads_entry),
      .read_address (slot_q[1].entry[ENTRY_W-1:0]),
      .read_data    (ram_read_word),
      .write_enable (cache_write),
      .write_address(cache_write_entry),
      .write_data   (ram_write_word)
  );

  // D2: FORWARDING
  // A slot takes its entry from the youngest older slot that writes it. D3
  // to D5 carry single-stage results only, which spacing guarantees. The D8
  // register covers the write made while this slot read the RAM.
  logic d8_valid_q;
  logic [CACHE_IDX_W-1:0] d8_entry_q;
  lam_cline_t d8_line_q;
  lam_cline_t ram_line;
  lam_cline_t entry_line;
  lam_cline_t operand;

  logic [LAST_STAGE-1:3] producer;
  logic d8_producer;

  always_comb begin
    for (int stage = 3; stage < LAST_STAGE; stage++) begin
      producer[stage] = valid_q[stage] && slot_q[stage].writes_entry
          && (slot_q[stage].entry == slot_q[D2].entry);
    end
  end

  assign d8_producer = d8_valid_q && (d8_entry_q == slot_q[D2].entry);

  always_comb begin
    if (producer[3]) begin
      entry_line = alu_pipe_line_d3;
    end else if (producer[4]) begin
      entry_line = alu_pipe_line_d4;
    end else if (producer[5]) begin
      entry_line = alu_pipe_line_d5;
    end else if (producer[6]) begin
      entry_line = alu_pipe_line_d6;
    end else if (producer[7]) begin
      entry_line = line_d7_q;
    end else if (d8_producer) begin
      entry_line = d8_line_q;
    end else begin
      entry_line = ram_line;
    end
  end

  always_comb begin
    operand = '0;
    if (slot_q[D2].reads_entry) begin
      operand = entry_line;
    end else if (slot_q[D2].kind inside {SLOT_FILL, SLOT_READ_RET}) begin
      operand.data[DATA_W-1:0] = data_d2_q;
    end
  end

  // D2: ECC CHECK
  // Only a line read from the RAM is checked, since a forwarded line never
  // left the pipeline. The corrected line reaches the RAM again with the
  // slot's own write at D7, which every slot that reads its entry makes,
  // except an eviction slot whose line leaves the cache.
  logic ram_used;
  logic ram_corrected;
  logic ram_uncorrectable;
  logic line_poison_d2;  // the slot's line has an uncorrectable error
  logic line_poison_d3;

  assign ram_used = valid_q[D2] && slot_q[D2].reads_entry && (producer == '0) && !d8_producer;

  if (LAM_ECC) begin : gen_ecc
    lam_cline_t read_line;
    logic [ECC_WORDS-1:0][SECDED_CHECK_W-1:0] read_check;
    logic [ECC_WORDS-1:0][SECDED_CHECK_W-1:0] write_check;
    logic [ECC_WORDS-1:0] word_corrected;
    logic [ECC_WORDS-1:0] word_uncorrectable;
    logic [LAST_STAGE-1:3] poison_q;
    logic d8_poison_q;
    logic forward_poison;
    logic keeps_poison;

    // CHECK AND CORRECT
    assign {read_check, read_line} = ram_read_word;

    lam_secded_dec #(
        .WORDS (NUM_LANES),
        .WORD_W(LANE_W)
    ) lane_dec (
        .data          (read_line.data),
        .check         (read_check[NUM_LANES-1:0]),
        .corrected_data(ram_line.data),
        .corrected     (word_corrected[NUM_LANES-1:0]),
        .uncorrectable (word_uncorrectable[NUM_LANES-1:0])
    );

    lam_secded_dec #(
        .WORDS (1),
        .WORD_W(ACC_ELEMS)
    ) touched_dec (
        .data          (read_line.touched),
        .check         (read_check[NUM_LANES]),
        .corrected_data(ram_line.touched),
        .corrected     (word_corrected[NUM_LANES]),
        .uncorrectable (word_uncorrectable[NUM_LANES])
    );

    assign ram_corrected = |word_corrected;
    assign ram_uncorrectable = |word_uncorrectable;

    // ENCODE AT D7
    lam_secded_enc #(
        .WORDS (NUM_LANES),
        .WORD_W(LANE_W)
    ) lane_enc (
        .data (line_d7_q.data),
        .check(write_check[NUM_LANES-1:0])
    );

    lam_secded_enc #(
        .WORDS (1),
        .WORD_W(ACC_ELEMS)
    ) touched_enc (
        .data (line_d7_q.touched),
        .check(write_check[NUM_LANES])
    );

    assign ram_write_word = {write_check, line_d7_q};

    // POISON MARK
    // The tag shows the poison only from D3 on, while slots on the entry
    // issued before then already have their state. The mark therefore goes
    // along with the line to D8 and reaches them by forwarding. A full WRITE
    // replaces the line, so its own poison bit decides, but the probe or
    // answer of a full WRITE half leaves the line and keeps the mark.
    always_comb begin
      if (producer[3]) begin
        forward_poison = poison_q[3];
      end else if (producer[4]) begin
        forward_poison = poison_q[4];
      end else if (producer[5]) begin
        forward_poison = poison_q[5];
      end else if (producer[6]) begin
        forward_poison = poison_q[6];
      end else if (producer[7]) begin
        forward_poison = poison_q[7];
      end else if (d8_producer) begin
        forward_poison = d8_poison_q;
      end else begin
        forward_poison = ram_uncorrectable;
      end
    end

    assign line_poison_d2 = slot_q[D2].reads_entry && forward_poison;
    assign keeps_poison = !((slot_q[D2].kind == SLOT_OP) && (slot_q[D2].req_kind.cls == CL_WRITE)
        && slot_q[D2].req_kind.full && !slot_q[D2].probe && !slot_q[D2].answer);

    always_ff @(posedge clk) begin
      if (valid_q[D2]) begin
        poison_q[3] <= line_poison_d2 && keeps_poison;
      end
      for (int stage = 4; stage < LAST_STAGE; stage++) begin
        if (valid_q[stage-1]) begin
          poison_q[stage] <= poison_q[stage-1];
        end
      end
      if (cache_write) begin
        d8_poison_q <= poison_q[D7];
      end
    end

    assign line_poison_d3 = poison_q[3];

  end else begin : gen_no_ecc
    assign ram_line = lam_cline_t'(ram_read_word);
    assign ram_write_word = line_d7_q;
    assign ram_corrected = 1'b0;
    assign ram_uncorrectable = 1'b0;
    assign line_poison_d2 = 1'b0;
    assign line_poison_d3 = 1'b0;
  end

  // The slot's response and writeback carry the poison.
  always_comb begin
    slot_d2_out = slot_q[D2];
    slot_d2_out.poison = slot_q[D2].poison || line_poison_d2;
  end

  // D2: ALU CONTROL
  lam_alu_ctl_t ctl;
  logic [DATA_W-1:0] alu_data;
  logic fold;
  logic stops_on_poison;  // an update or fold that a poisoned line skips
  logic poison_override;
  logic keeps_line;  // probe or answer of a pair half
  logic applied_update;  // final slot of an applied pair, made even on a poisoned line
  logic [DATA_W-1:0] compare_both_halves;
  logic [DATA_W-1:0] halves_swapped;

  assign fold = slot_q[D2].fold && !slot_q[D2].poison;
  assign keeps_line = slot_q[D2].probe || slot_q[D2].answer;
  assign applied_update = slot_q[D2].applied && slot_q[D2].req_kind.pair;
  assign stops_on_poison = ((slot_q[D2].kind == SLOT_OP)
      && (slot_q[D2].req_kind.cls inside {CL_FETCH, CL_POSTED}) && !keeps_line
      && !applied_update) || (slot_q[D2].kind inside {SLOT_FOLD, SLOT_EVICT, SLOT_FLUSH_WB});
  assign poison_override = line_poison_d2 && stops_on_poison;

  // A fetching probe or answer runs as a CAS whose new value is its compare
  // value, so the ALU returns the old element and the compare result and
  // leaves the line as it was. An applied CAS half stores its new value
  // whatever the compare, so it runs as a swap of the new value.
  assign compare_both_halves = payload.offset[LINE_OFFSET_W-1]
      ? {2{payload.data[DATA_W-1:DATA_W/2]}} : {2{payload.data[DATA_W/2-1:0]}};
  assign halves_swapped = {payload.data[DATA_W/2-1:0], payload.data[DATA_W-1:DATA_W/2]};

  always_comb begin
    ctl = '{
        op: payload.op,
        etype: payload.etype,
        mask: payload.mask,
        acc: slot_q[D2].acc,
        fold: 1'b0,
        combine: (slot_q[D2].fmt != ACC_NONE)
    };
    alu_data = payload.data;
    if (is_fetching(payload.op)) begin
      ctl.mask = element_mask(payload.offset, payload.etype);
    end
    unique case (slot_q[D2].kind)
      SLOT_OP, SLOT_FILL: begin
        if (slot_q[D2].no_update && !applied_update) begin
          ctl.op = OP_READ;
          ctl.combine = 1'b0;
        end
        if (slot_q[D2].req_kind.cls == CL_READ_S) begin
          ctl.op = OP_READ;
        end
      end
      SLOT_READ_RET: ctl.op = OP_READ;
      SLOT_WRITE_MISS: ctl.op = OP_WRITE;
      SLOT_POISON_WB: begin
        ctl.op   = OP_WRITE;
        ctl.mask = '1;
      end
      SLOT_FOLD, SLOT_EVICT, SLOT_FLUSH_WB: begin
        ctl.op = fold ? OP_FADD_P : OP_READ;
        ctl.etype = acc_etype(slot_q[D2].fmt);
        ctl.mask = '1;
        ctl.acc = fold;
        ctl.fold = fold;
        ctl.combine = fold;
      end
      default: ctl.op = OP_READ;
    endcase

    // PAIR HALVES
    if (keeps_line) begin
      ctl.op = is_fetching(payload.op) ? OP_CAS : OP_READ;
      ctl.combine = 1'b0;
      alu_data = compare_both_halves;
    end else if (applied_update && (payload.op == OP_CAS)) begin
      ctl.op   = OP_SWAP;
      alu_data = halves_swapped;
    end

    // The ECC poison settles late in the cycle, so it is applied last.
    if (poison_override) begin
      ctl.op = OP_READ;
      ctl.acc = 1'b0;
      ctl.fold = 1'b0;
      ctl.combine = 1'b0;
    end
  end

  // D3 INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_alu_valid_d3 <= 1'b0;
    end else begin
      pipe_alu_valid_d3 <= valid_q[2]
          && !(slot_q[D2].kind inside {SLOT_ERROR, SLOT_FLUSH, SLOT_DROP});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      pipe_alu_ctl_d3  <= ctl;
      pipe_alu_line_d3 <= operand;
      pipe_alu_data_d3 <= alu_data;
    end
  end

  // D3: ECC ERRORS
  // The youngest slot on the entry with the poison mark marks the tag, so
  // that the mark never lands on a state that a later slot has already set
  // at D0. A slot issuing on the entry in this cycle takes the mark by
  // forwarding, and the tag gives its own update precedence. An eviction
  // slot leaves the tag alone, because the entry already holds the new line.
  logic ecc_corr_q;
  logic ecc_uncorr_q;
  logic younger_slot;
  logic [LINE_ADDR_W-1:0] ecc_line;
  logic [HOST_W-1:0] ecc_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      ecc_corr_q   <= ram_used && ram_corrected && !ram_uncorrectable;
      ecc_uncorr_q <= ram_used && ram_uncorrectable;
    end
  end

  always_comb begin
    younger_slot = 1'b0;
    for (int stage = 1; stage < 3; stage++) begin
      if (valid_q[stage] && (slot_q[stage].reads_entry || slot_q[stage].writes_entry)
          && (slot_q[stage].entry == slot_q[3].entry)) begin
        younger_slot = 1'b1;
      end
    end
  end

  assign pipe_tag_poison_valid = valid_q[3] && line_poison_d3 && (slot_q[3].kind != SLOT_EVICT)
      && !younger_slot;
  assign pipe_tag_poison_entry = slot_q[3].entry;

  // An eviction slot has no request, so its victim line and host 0 are logged.
  // A walk writeback logs the line it writes.
  assign ecc_line = (slot_q[3].kind inside {SLOT_EVICT, SLOT_FLUSH_WB}) ? slot_q[3].line
      : info_q[3].line;
  assign ecc_host = (slot_q[3].kind == SLOT_EVICT) ? '0 : info_q[3].host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_evt_ecc_corr   <= 1'b0;
      pipe_evt_ecc_uncorr <= 1'b0;
      pipe_csr_err_valid  <= 1'b0;
    end else begin
      pipe_evt_ecc_corr   <= ecc_corr_q;
      pipe_evt_ecc_uncorr <= ecc_uncorr_q;
      pipe_csr_err_valid  <= ecc_corr_q || ecc_uncorr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ecc_corr_q || ecc_uncorr_q) begin
      pipe_csr_err <= '{
          cls: ecc_uncorr_q ? ERR_ECC_UNCORR : ERR_ECC_CORR,
          host: ecc_host,
          addr: ADDR_W'({ecc_line, LINE_OFFSET_W'(0)})
      };
    end
  end

  // D7 REGISTER
  logic [DATA_W-1:0] ret_d7_q;
  logic match_d7_q;
  lam_fflags_t flags_d7_q;

  always_ff @(posedge clk) begin
    if (valid_q[D6]) begin
      line_d7_q  <= alu_pipe_line_d6;
      ret_d7_q   <= alu_pipe_ret_d6;
      match_d7_q <= alu_pipe_match_d6;
      flags_d7_q <= alu_pipe_flags_d6;
    end
  end

  // D7: CACHE WRITE AND D8 REGISTER
  logic valid_d7;

  assign valid_d7 = valid_q[D7];
  assign cache_write = valid_d7 && slot_q[D7].writes_entry;
  assign cache_write_entry = slot_q[D7].entry[ENTRY_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d8_valid_q <= 1'b0;
    end else begin
      d8_valid_q <= cache_write;
    end
  end

  always_ff @(posedge clk) begin
    if (cache_write) begin
      d8_entry_q <= slot_q[D7].entry;
      d8_line_q  <= line_d7_q;
    end
  end

  // D6: REQUEST REWRITE IN THE NEXT CYCLE
  assign pipe_intake_rewrite_next = valid_q[D6] && (slot_q[D6].kind == SLOT_READ_RET)
      && slot_q[D6].mem_err && !slot_q[D6].probe;

  // D7: TO RETIREMENT
  assign pipe_retire_valid_d7 = valid_d7;
  assign pipe_retire_slot_d7  = slot_q[D7];
  assign pipe_retire_info_d7  = info_q[D7];
  assign pipe_retire_data_d7  = line_d7_q.data[DATA_W-1:0];
  assign pipe_retire_ret_d7   = ret_d7_q;
  assign pipe_retire_match_d7 = match_d7_q;
  assign pipe_retire_flags_d7 = flags_d7_q;

endmodule
