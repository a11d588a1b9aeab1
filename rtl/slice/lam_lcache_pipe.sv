// Data pipeline D1 to D8 of a slice: cache RAM, forwarding, completion, trace and write data.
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
    output logic                          pipe_rbuf_wr_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_wr_idx,
    output lam_payload_t                  pipe_rbuf_wr_payload,
    output logic                          pipe_intake_rewrite_next,
    output logic                          pipe_rbuf_release_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_release_idx,
    output logic                          pipe_rbuf_done_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_done_idx,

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

    // sticky flags
    output logic           pipe_tag_flags_valid,
    output lam_tag_flags_t pipe_tag_flags,
    input  lam_fflags_t    tag_pipe_flags,

    // uncorrectable ECC error, from D3
    output logic                   pipe_tag_poison_valid,
    output logic [CACHE_IDX_W-1:0] pipe_tag_poison_entry,

    // write data and write responses
    output logic          lcache_mreq_wr_data_valid,
    output lam_mwr_data_t lcache_mreq_wr_data,
    input  logic          mreq_lcache_wr_done_valid,
    input  lam_mwr_done_t mreq_lcache_wr_done,

    // lock release after a write response
    output logic                  pipe_lock_final_valid,
    output logic [LOCK_IDX_W-1:0] pipe_lock_final_lock,

    // completions at D7 and at the write response of a WRITE miss
    output logic                            pipe_resp_valid,
    output logic           [RBUF_IDX_W-1:0] pipe_resp_idx,
    output lam_slice_rsp_t                  pipe_resp,
    output logic                            wdone_resp_valid,
    output logic           [RBUF_IDX_W-1:0] wdone_resp_idx,
    output lam_slice_rsp_t                  wdone_resp,

    // trace and events
    output logic        slice_csr_trace_valid,
    output lam_trace_t  slice_csr_trace,
    output logic        pipe_evt_hit,
    output logic        pipe_evt_miss,
    output logic        pipe_evt_writeback,
    output logic        pipe_evt_fold,
    output logic        pipe_fflags_valid,
    output lam_fflags_t pipe_fflags,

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

  // Request fields carried from D2 to D7
  typedef struct packed {
    logic [HOST_W-1:0]        host;
    logic [TAG_W-1:0]         tag;
    lam_op_e                  op;
    lam_etype_e               etype;
    logic [LINE_OFFSET_W-1:0] offset;
    logic                     poison;
    logic [SEQ_W-1:0]         seq;
    logic [LINE_ADDR_W-1:0]   line;
    logic [MASK_W-1:0]        mask;
  } request_info_t;

  function automatic logic has_request(lam_slot_e kind);
    return kind != SLOT_EVICT;
  endfunction

  function automatic logic has_response(lam_slot_e kind);
    return kind inside {SLOT_ERROR, SLOT_OP, SLOT_FILL, SLOT_READ_RET, SLOT_FLUSH};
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
  request_info_t [LAST_STAGE-1:3] info_q;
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
    // replaces the line, so its own poison bit decides.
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
        && slot_q[D2].req_kind.full);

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

  assign fold = slot_q[D2].fold && !slot_q[D2].poison;
  assign stops_on_poison = ((slot_q[D2].kind == SLOT_OP)
      && (slot_q[D2].req_kind.cls inside {CL_FETCH, CL_POSTED}))
      || (slot_q[D2].kind inside {SLOT_FOLD, SLOT_EVICT, SLOT_FLUSH_WB});
  assign poison_override = line_poison_d2 && stops_on_poison;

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
        if (slot_q[D2].no_update) begin
          ctl.op = OP_READ;
          ctl.combine = 1'b0;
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
      pipe_alu_valid_d3 <= valid_q[2] && !(slot_q[D2].kind inside {SLOT_ERROR, SLOT_FLUSH});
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
  request_info_t info_d7;
  logic valid_d7;

  assign valid_d7 = valid_q[D7];
  assign info_d7 = info_q[D7];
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

  // D7: STICKY FLAGS
  logic is_read;
  logic is_fetch;
  logic is_posted_op;
  lam_fflags_t leaving_flags;

  assign is_read = (info_d7.op == OP_READ);
  assign is_fetch = is_fetching(info_d7.op);
  assign is_posted_op = is_posted(info_d7.op);
  assign leaving_flags = tag_pipe_flags | flags_d7_q;

  always_comb begin
    pipe_tag_flags_valid = 1'b0;
    pipe_tag_flags = '{entry: slot_q[D7].entry, clear: 1'b0, set: '0, fold_done: 1'b0};
    if (valid_d7) begin
      unique case (slot_q[D7].kind)
        SLOT_OP: begin
          pipe_tag_flags_valid = is_read || is_fetch || is_posted_op;
          pipe_tag_flags.clear = is_read || is_fetch;
          pipe_tag_flags.set   = is_posted_op ? flags_d7_q : '0;
        end
        SLOT_FILL: begin
          pipe_tag_flags_valid = 1'b1;
          pipe_tag_flags.clear = 1'b1;
          pipe_tag_flags.set   = is_posted_op ? flags_d7_q : '0;
        end
        SLOT_FOLD: begin
          pipe_tag_flags_valid = 1'b1;
          pipe_tag_flags.set = flags_d7_q;
          pipe_tag_flags.fold_done = 1'b1;
        end
        SLOT_EVICT, SLOT_FLUSH_WB: begin
          pipe_tag_flags_valid = 1'b1;
          pipe_tag_flags.clear = 1'b1;
        end
        default: pipe_tag_flags_valid = 1'b0;
      endcase
    end
  end

  // D7: RESPONSE
  lam_host_rsp_t rsp;

  always_comb begin
    rsp = '{tag: info_d7.tag, status: ST_OK, poison: 1'b0, match: 1'b0, flags: '0, data: '0};
    unique case (slot_q[D7].kind)
      SLOT_ERROR: rsp.status = slot_q[D7].status;
      SLOT_FLUSH: begin
        rsp.status = slot_q[D7].status;
        rsp.flags  = slot_q[D7].flags;
      end
      SLOT_READ_RET: begin
        rsp.status = slot_q[D7].mem_err ? ST_MEM_ERR : ST_OK;
        rsp.poison = slot_q[D7].poison;
        rsp.data   = ret_d7_q;
      end
      SLOT_FILL: begin
        rsp.status = slot_q[D7].mem_err ? ST_MEM_ERR : ST_OK;
        rsp.poison = slot_q[D7].poison;
        rsp.match  = match_d7_q;
        rsp.flags  = is_fetch ? flags_d7_q : '0;
        rsp.data   = is_fetch ? ret_d7_q : '0;
      end
      SLOT_OP: begin
        rsp.poison = slot_q[D7].poison && !(info_d7.op == OP_WRITE);
        rsp.match  = match_d7_q;
        rsp.data   = (is_read || is_fetch) ? ret_d7_q : '0;
        if (is_read) begin
          rsp.flags = tag_pipe_flags;
        end else if (is_fetch) begin
          rsp.flags = leaving_flags;
        end
      end
      default: rsp.status = ST_OK;
    endcase
  end

  // WRITE SLOT TABLE
  // The host and tag of a WRITE miss wait here for its write response.
  // Indexed by the full slot number, so the table has a power-of-two size.
  logic [2**WR_SLOT_W-1:0][HOST_W-1:0] wr_host_q;
  logic [2**WR_SLOT_W-1:0][ TAG_W-1:0] wr_tag_q;

  always_ff @(posedge clk) begin
    if (valid_d7 && (slot_q[D7].kind == SLOT_WRITE_MISS)) begin
      wr_host_q[slot_q[D7].wr_slot] <= info_d7.host;
      wr_tag_q[slot_q[D7].wr_slot]  <= info_d7.tag;
    end
  end

  // WRITE RESPONSES
  // A WRITE miss completes and passes its lock on at its write response, so
  // the line's next response comes after it. A poison rewrite passes its
  // lock on and frees its request-buffer entry then.
  logic wd_valid_q;
  lam_mwr_done_t wd_q;
  lam_wr_ctx_t wd_ctx;
  logic unused_done_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_valid_q <= 1'b0;
    end else begin
      wd_valid_q <= mreq_lcache_wr_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mreq_lcache_wr_done_valid) begin
      wd_q <= mreq_lcache_wr_done;
    end
  end

  // The context tells writebacks apart, so the done record's own bit is not needed.
  assign wd_ctx = lam_wr_ctx_t'(wd_q.ctx[$bits(lam_wr_ctx_t)-1:0]);
  assign unused_done_bits = ^{wd_q.writeback, wd_q.ctx[WR_CTX_W-1:$bits(lam_wr_ctx_t)]};

  assign wdone_resp_valid = wd_valid_q && (wd_ctx.kind == WR_REQUEST);
  assign wdone_resp_idx = wd_ctx.rbuf;
  assign wdone_resp = '{
          host: wr_host_q[wd_ctx.slot],
          rsp: '{
              tag: wr_tag_q[wd_ctx.slot],
              status: wd_q.err ? ST_MEM_ERR : ST_OK,
              poison: 1'b0,
              match: 1'b0,
              flags: '0,
              data: '0
          }
      };

  assign pipe_lock_final_valid = wd_valid_q && (wd_ctx.kind inside {WR_REQUEST, WR_POISON});
  assign pipe_lock_final_lock = wd_ctx.lock;
  assign pipe_rbuf_release_valid = wd_valid_q && (wd_ctx.kind == WR_POISON);
  assign pipe_rbuf_release_idx = wd_ctx.rbuf;

  // COMPLETIONS
  assign pipe_resp_valid = valid_d7 && has_response(slot_q[D7].kind);
  assign pipe_resp_idx = slot_q[D7].rbuf;
  assign pipe_resp = '{host: info_d7.host, rsp: rsp};

  // D7: WRITE DATA
  always_comb begin
    lcache_mreq_wr_data_valid = valid_d7
        && (slot_q[D7].kind inside {SLOT_WRITE_MISS, SLOT_POISON_WB, SLOT_EVICT, SLOT_FLUSH_WB});
    lcache_mreq_wr_data = '{
        slot: slot_q[D7].wr_slot,
        poison: slot_q[D7].poison,
        strb: '1,
        data: line_d7_q.data[DATA_W-1:0]
    };
    if (slot_q[D7].kind == SLOT_WRITE_MISS) begin
      lcache_mreq_wr_data.poison = info_d7.poison;
      lcache_mreq_wr_data.strb   = info_d7.mask;
    end
  end

  // D7: REQUEST REWRITE
  // A READ miss answered with an error keeps the returned line in its own
  // request RAM entry until the poison rewrite sends it.
  logic rewrite;

  assign rewrite = valid_d7 && (slot_q[D7].kind == SLOT_READ_RET) && slot_q[D7].mem_err;
  assign pipe_rbuf_wr_valid = rewrite;
  assign pipe_rbuf_wr_idx = slot_q[D7].rbuf;
  assign pipe_rbuf_wr_payload = '{
          host: info_d7.host,
          tag: info_d7.tag,
          op: info_d7.op,
          etype: info_d7.etype,
          offset: info_d7.offset,
          poison: info_d7.poison,
          seq: info_d7.seq,
          line: info_d7.line,
          mask: info_d7.mask,
          data: ret_d7_q
      };
  assign pipe_intake_rewrite_next = valid_q[D6] && (slot_q[D6].kind == SLOT_READ_RET)
      && slot_q[D6].mem_err;

  // D7: TRACE
  lam_trace_t trace;
  logic request_record;

  always_comb begin
    trace = '{
        kind: TR_OP,
        host: info_d7.host,
        tag: info_d7.tag,
        op: info_d7.op,
        etype: info_d7.etype,
        line: info_d7.line,
        seq: info_d7.seq,
        status: rsp.status,
        miss: 1'b0,
        poison: rsp.poison,
        flags: rsp.flags
    };
    request_record = 1'b0;
    unique case (slot_q[D7].kind)
      SLOT_ERROR, SLOT_FLUSH: begin
        trace.kind = (info_d7.op == OP_FLUSH) ? TR_FLUSH : TR_OP;
        request_record = 1'b1;
      end
      SLOT_OP: request_record = 1'b1;
      SLOT_FILL, SLOT_READ_RET: begin
        trace.miss = 1'b1;
        request_record = 1'b1;
      end
      SLOT_WRITE_MISS: begin
        trace.miss = 1'b1;
        trace.poison = info_d7.poison;
        request_record = 1'b1;
      end
      SLOT_POISON_WB: begin
        trace = '{
            kind: TR_POISON_WB,
            host: info_d7.host,
            tag: info_d7.tag,
            op: OP_READ,
            etype: ET_S8,
            line: info_d7.line,
            seq: '0,
            status: ST_OK,
            miss: 1'b1,
            poison: 1'b1,
            flags: '0
        };
      end
      SLOT_FOLD: begin
        trace = '{
            kind: TR_FOLD,
            host: '0,
            tag: '0,
            op: OP_READ,
            etype: acc_etype(slot_q[D7].fmt),
            line: info_d7.line,
            seq: '0,
            status: ST_OK,
            miss: 1'b0,
            poison: slot_q[D7].poison,
            flags: flags_d7_q
        };
      end
      SLOT_FLUSH_WB: begin
        trace = '{
            kind: TR_WRITEBACK,
            host: info_d7.host,
            tag: info_d7.tag,
            op: info_d7.op,
            etype: ET_S8,
            line: slot_q[D7].line,
            seq: '0,
            status: ST_OK,
            miss: 1'b1,
            poison: slot_q[D7].poison,
            flags: leaving_flags
        };
      end
      default: begin
        trace = '{
            kind: TR_WRITEBACK,
            host: '0,
            tag: '0,
            op: OP_READ,
            etype: ET_S8,
            line: slot_q[D7].line,
            seq: '0,
            status: ST_OK,
            miss: 1'b1,
            poison: slot_q[D7].poison,
            flags: leaving_flags
        };
      end
    endcase
  end

  // D8: TRACE, EVENTS AND RECORDS LEAVING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_csr_trace_valid <= 1'b0;
      pipe_rbuf_done_valid <= 1'b0;
      pipe_evt_hit <= 1'b0;
      pipe_evt_miss <= 1'b0;
      pipe_evt_writeback <= 1'b0;
      pipe_evt_fold <= 1'b0;
      pipe_fflags_valid <= 1'b0;
    end else begin
      slice_csr_trace_valid <= valid_d7;
      pipe_rbuf_done_valid <= valid_d7 && request_record;
      pipe_evt_hit <= valid_d7 && (slot_q[D7].kind == SLOT_OP);
      pipe_evt_miss <= valid_d7 && (slot_q[D7].kind inside {SLOT_FILL, SLOT_READ_RET, SLOT_WRITE_MISS});
      pipe_evt_writeback <= valid_d7
          && (slot_q[D7].kind inside {SLOT_EVICT, SLOT_POISON_WB, SLOT_FLUSH_WB});
      pipe_evt_fold <= valid_d7 && ((slot_q[D7].kind == SLOT_FOLD)
          || ((slot_q[D7].kind inside {SLOT_EVICT, SLOT_FLUSH_WB}) && slot_q[D7].fold));
      pipe_fflags_valid <= valid_d7 && (slot_q[D7].kind == SLOT_EVICT) && (leaving_flags != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d7) begin
      slice_csr_trace <= trace;
      pipe_rbuf_done_idx <= slot_q[D7].rbuf;
      pipe_fflags <= leaving_flags;
    end
  end

endmodule
