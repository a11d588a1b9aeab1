// Retirement of data-pipeline slots at D7: completions, write data, write responses and trace.
module lam_lcache_retire
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot at D7
    input logic                      pipe_retire_valid_d7,
    input lam_slot_t                 pipe_retire_slot_d7,
    input lam_req_info_t             pipe_retire_info_d7,
    input logic         [DATA_W-1:0] pipe_retire_data_d7,
    input logic         [DATA_W-1:0] pipe_retire_ret_d7,
    input logic                      pipe_retire_match_d7,
    input lam_fflags_t               pipe_retire_flags_d7,

    // sticky flags
    output logic           pipe_tag_flags_valid,
    output lam_tag_flags_t pipe_tag_flags,
    input  lam_fflags_t    tag_pipe_flags,

    // request buffer
    output logic                          pipe_rbuf_wr_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_wr_idx,
    output lam_payload_t                  pipe_rbuf_wr_payload,
    output logic                          pipe_rbuf_release_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_release_idx,
    output logic                          pipe_rbuf_done_valid,
    output logic         [RBUF_IDX_W-1:0] pipe_rbuf_done_idx,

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
    output logic        pipe_evt_grant_refused,
    output logic        pipe_fflags_valid,
    output lam_fflags_t pipe_fflags,

    // votes and final slots of pair halves
    output logic                  retire_park_valid,
    output logic [PAIR_IDX_W-1:0] retire_park_entry,
    output logic [RBUF_IDX_W-1:0] retire_park_rbuf,
    output lam_pair_vote_t        retire_park_vote,
    output lam_pair_out_e         retire_park_out,
    output logic                  retire_park_final,
    output logic                  retire_pair_final_valid,
    output logic [PAIR_IDX_W-1:0] retire_pair_final_entry,
    output logic                  pipe_evt_pair_applied,
    output logic                  pipe_evt_pair_failed,
    output logic                  pipe_evt_pair_retry
);

  function automatic logic has_response(lam_slot_e kind);
    return kind inside {SLOT_ERROR, SLOT_OP, SLOT_FILL, SLOT_READ_RET, SLOT_FLUSH, SLOT_DROP};
  endfunction

  logic valid_d7;
  lam_slot_t slot_d7;
  lam_req_info_t info_d7;
  logic [DATA_W-1:0] data_d7;
  logic [DATA_W-1:0] ret_d7;
  logic match_d7;
  lam_fflags_t flags_d7;

  assign valid_d7 = pipe_retire_valid_d7;
  assign slot_d7 = pipe_retire_slot_d7;
  assign info_d7 = pipe_retire_info_d7;
  assign data_d7 = pipe_retire_data_d7;
  assign ret_d7 = pipe_retire_ret_d7;
  assign match_d7 = pipe_retire_match_d7;
  assign flags_d7 = pipe_retire_flags_d7;

  // The pipeline's own slot fields end their use before D7.
  logic unused_slot_fields;

  assign unused_slot_fields = ^{slot_d7.reads_entry, slot_d7.writes_entry, slot_d7.four_stage,
      slot_d7.req_kind, slot_d7.acc, slot_d7.no_update};

  // PAIR HALVES
  // A probe only votes, and an answer writes nothing but answers. Every
  // other slot of an admitted half is its final slot.
  logic probe;
  logic answer;
  logic pair_final;

  assign probe = slot_d7.probe;
  assign answer = slot_d7.answer;
  assign pair_final = slot_d7.pair && !probe && has_response(slot_d7.kind);

  // STICKY FLAGS
  logic is_read;
  logic is_fetch;
  logic is_posted_op;
  lam_fflags_t leaving_flags;

  assign is_read = (info_d7.op inside {OP_READ, OP_READ_S});
  assign is_fetch = is_fetching(info_d7.op);
  assign is_posted_op = is_posted(info_d7.op);
  assign leaving_flags = tag_pipe_flags | flags_d7;

  always_comb begin
    pipe_tag_flags_valid = 1'b0;
    pipe_tag_flags = '{entry: slot_d7.entry, clear: 1'b0, set: '0, fold_done: 1'b0};
    if (valid_d7) begin
      unique case (slot_d7.kind)
        SLOT_OP: begin
          pipe_tag_flags_valid = (is_read || is_fetch || is_posted_op) && !probe && !answer;
          pipe_tag_flags.clear = is_read || is_fetch;
          pipe_tag_flags.set   = is_posted_op ? flags_d7 : '0;
        end
        SLOT_FILL: begin
          pipe_tag_flags_valid = 1'b1;
          pipe_tag_flags.clear = 1'b1;
          pipe_tag_flags.set   = is_posted_op ? flags_d7 : '0;
        end
        SLOT_FOLD: begin
          pipe_tag_flags_valid = 1'b1;
          pipe_tag_flags.set = flags_d7;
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

  // RESPONSE
  lam_host_rsp_t rsp;
  logic [DATA_W-1:0] old_element;

  assign old_element = ((slot_d7.kind == SLOT_OP) && is_fetch) ? ret_d7 : '0;

  always_comb begin
    rsp = '{
        pair: 1'b0,
        half: 1'b0,
        applied: 1'b0,
        tag: info_d7.tag,
        status: ST_OK,
        poison: 1'b0,
        match: 1'b0,
        grant: 1'b0,
        flags: '0,
        data: '0
    };
    unique case (slot_d7.kind)
      SLOT_ERROR: rsp.status = slot_d7.status;
      SLOT_FLUSH: begin
        rsp.status = slot_d7.status;
        rsp.flags  = slot_d7.flags;
      end
      SLOT_READ_RET: begin
        rsp.status = slot_d7.mem_err ? ST_MEM_ERR : ST_OK;
        rsp.poison = slot_d7.poison;
        rsp.grant  = slot_d7.grant;
        rsp.data   = ret_d7;
      end
      SLOT_FILL: begin
        rsp.status = slot_d7.mem_err ? ST_MEM_ERR : ST_OK;
        rsp.poison = slot_d7.poison;
        rsp.match  = match_d7;
        rsp.flags  = is_fetch ? flags_d7 : '0;
        rsp.data   = is_fetch ? ret_d7 : '0;
      end
      SLOT_OP: begin
        rsp.poison = slot_d7.poison && !(info_d7.op == OP_WRITE);
        rsp.match  = match_d7 || (slot_d7.applied && (info_d7.op == OP_CAS));
        rsp.grant  = slot_d7.grant;
        rsp.data   = (is_read || is_fetch) ? ret_d7 : '0;
        if (is_read) begin
          rsp.flags = tag_pipe_flags;
        end else if (is_fetch) begin
          rsp.flags = leaving_flags;
        end
      end
      SLOT_DROP: rsp.status = ST_OK;
      default: rsp.status = ST_OK;
    endcase

    // A half whose pair is not applied answers by its outcome.
    if (answer) begin
      rsp.match = 1'b0;
      rsp.grant = 1'b0;
      rsp.flags = '0;
      unique case (slot_d7.pair_out)
        PO_RETRY: begin
          rsp.status = ST_RETRY;
          rsp.poison = 1'b0;
          rsp.data   = '0;
        end
        PO_COMPARE: begin
          rsp.status = ST_OK;
          rsp.poison = slot_d7.poison;
          rsp.data   = old_element;
        end
        PO_POISON: begin
          rsp.status = ST_OK;
          rsp.poison = 1'b1;
          rsp.data   = old_element;
        end
        PO_MEM_ERR: begin
          rsp.status = ST_MEM_ERR;
          rsp.poison = 1'b1;
          rsp.data   = '0;
        end
        default: begin
          rsp.status = ST_NOT_APPLIED;
          rsp.poison = slot_d7.poison && is_fetch;
          rsp.data   = old_element;
        end
      endcase
    end

    rsp.pair = info_d7.pair;
    rsp.half = info_d7.pair && info_d7.line[0];
    rsp.applied = pair_final && slot_d7.applied && !answer;
  end

  // WRITE SLOT TABLE
  // The host and tag of a WRITE miss wait here for its write response.
  // Indexed by the full slot number, so the table has a power-of-two size.
  logic [2**WR_SLOT_W-1:0][HOST_W-1:0] wr_host_q;
  logic [2**WR_SLOT_W-1:0][ TAG_W-1:0] wr_tag_q;

  always_ff @(posedge clk) begin
    if (valid_d7 && (slot_d7.kind == SLOT_WRITE_MISS)) begin
      wr_host_q[slot_d7.wr_slot] <= info_d7.host;
      wr_tag_q[slot_d7.wr_slot]  <= info_d7.tag;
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
              pair: 1'b0,
              half: 1'b0,
              applied: 1'b0,
              tag: wr_tag_q[wd_ctx.slot],
              status: wd_q.err ? ST_MEM_ERR : ST_OK,
              poison: 1'b0,
              match: 1'b0,
              grant: 1'b0,
              flags: '0,
              data: '0
          }
      };

  assign pipe_lock_final_valid = wd_valid_q && (wd_ctx.kind inside {WR_REQUEST, WR_POISON});
  assign pipe_lock_final_lock = wd_ctx.lock;
  assign pipe_rbuf_release_valid = wd_valid_q && (wd_ctx.kind == WR_POISON);
  assign pipe_rbuf_release_idx = wd_ctx.rbuf;

  // COMPLETIONS
  assign pipe_resp_valid = valid_d7 && has_response(slot_d7.kind) && !probe;
  assign pipe_resp_idx = slot_d7.rbuf;
  assign pipe_resp = '{host: info_d7.host, rsp: rsp};

  // WRITE DATA
  always_comb begin
    lcache_mreq_wr_data_valid = valid_d7
        && (slot_d7.kind inside {SLOT_WRITE_MISS, SLOT_POISON_WB, SLOT_EVICT, SLOT_FLUSH_WB});
    lcache_mreq_wr_data = '{
        slot: slot_d7.wr_slot,
        poison: slot_d7.poison,
        strb: '1,
        data: data_d7
    };
    if (slot_d7.kind == SLOT_WRITE_MISS) begin
      lcache_mreq_wr_data.poison = info_d7.poison;
      lcache_mreq_wr_data.strb   = info_d7.mask;
    end
  end

  // REQUEST REWRITE
  // A READ miss answered with an error keeps the returned line in its own
  // request RAM entry until the poison rewrite sends it.
  logic rewrite;

  assign rewrite = valid_d7 && (slot_d7.kind == SLOT_READ_RET) && slot_d7.mem_err && !probe;
  assign pipe_rbuf_wr_valid = rewrite;
  assign pipe_rbuf_wr_idx = slot_d7.rbuf;
  assign pipe_rbuf_wr_payload = '{
          pair: info_d7.pair,
          host: info_d7.host,
          tag: info_d7.tag,
          op: info_d7.op,
          etype: info_d7.etype,
          offset: info_d7.offset,
          poison: info_d7.poison,
          seq: info_d7.seq,
          line: info_d7.line,
          mask: info_d7.mask,
          data: ret_d7
      };

  // TRACE
  lam_trace_t trace;
  logic request_record;

  always_comb begin
    trace = '{
        pair: slot_d7.pair,
        pair_entry: slot_d7.pair ? slot_d7.pair_entry : '0,
        applied: rsp.applied,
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
        grant: rsp.grant,
        flags: rsp.flags
    };
    request_record = 1'b0;
    unique case (slot_d7.kind)
      SLOT_ERROR, SLOT_FLUSH: begin
        trace.kind = (info_d7.op == OP_FLUSH) ? TR_FLUSH : TR_OP;
        request_record = 1'b1;
      end
      SLOT_OP, SLOT_DROP: request_record = 1'b1;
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
            pair: 1'b0,
            pair_entry: '0,
            applied: 1'b0,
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
            grant: 1'b0,
            flags: '0
        };
      end
      SLOT_FOLD: begin
        trace = '{
            pair: 1'b0,
            pair_entry: '0,
            applied: 1'b0,
            kind: TR_FOLD,
            host: '0,
            tag: '0,
            op: OP_READ,
            etype: acc_etype(slot_d7.fmt),
            line: info_d7.line,
            seq: '0,
            status: ST_OK,
            miss: 1'b0,
            poison: slot_d7.poison,
            grant: 1'b0,
            flags: flags_d7
        };
      end
      SLOT_FLUSH_WB: begin
        trace = '{
            pair: 1'b0,
            pair_entry: '0,
            applied: 1'b0,
            kind: TR_WRITEBACK,
            host: info_d7.host,
            tag: info_d7.tag,
            op: info_d7.op,
            etype: ET_S8,
            line: slot_d7.line,
            seq: '0,
            status: ST_OK,
            miss: 1'b1,
            poison: slot_d7.poison,
            grant: 1'b0,
            flags: leaving_flags
        };
      end
      default: begin
        trace = '{
            pair: 1'b0,
            pair_entry: '0,
            applied: 1'b0,
            kind: TR_WRITEBACK,
            host: '0,
            tag: '0,
            op: OP_READ,
            etype: ET_S8,
            line: slot_d7.line,
            seq: '0,
            status: ST_OK,
            miss: 1'b1,
            poison: slot_d7.poison,
            grant: 1'b0,
            flags: leaving_flags
        };
      end
    endcase

    // A probe records the line it saw and makes no completion. Its miss bit
    // and status tell a fill, a failed fill and a given-up way wait apart.
    if (probe) begin
      trace.kind = TR_PROBE;
      trace.applied = 1'b0;
      trace.status = ST_OK;
      trace.miss = (slot_d7.kind == SLOT_READ_RET);
      if (slot_d7.kind == SLOT_DROP) begin
        trace.status = ST_RETRY;
      end else if (slot_d7.mem_err) begin
        trace.status = ST_MEM_ERR;
      end
      trace.poison = slot_d7.poison;
      trace.grant = 1'b0;
      trace.flags = '0;
      request_record = 1'b0;
    end
  end

  // VOTES
  // A probe votes at D7, and so does the error slot of an admitted half so
  // that its partner is never left waiting. Only a fetching half looks at
  // poison and at the compare.
  always_comb begin
    retire_park_out = PO_NOT_APPLIED;
    retire_park_vote = '{entry: slot_d7.pair_entry, vote: PV_YES, cls: PV_OTHER};
    if (slot_d7.kind == SLOT_ERROR) begin
      retire_park_vote.vote = PV_NO;
    end else if (slot_d7.kind == SLOT_DROP) begin
      retire_park_vote.vote = PV_NO;
      retire_park_vote.cls = PV_RETRY;
      retire_park_out = PO_RETRY;
    end else if (slot_d7.mem_err) begin
      retire_park_vote.vote = PV_NO;
      retire_park_out = PO_MEM_ERR;
    end else if (is_fetch && slot_d7.poison) begin
      retire_park_vote.vote = PV_NO;
      retire_park_out = PO_POISON;
    end else if ((info_d7.op == OP_CAS) && !match_d7) begin
      retire_park_vote.vote = PV_NO;
      retire_park_vote.cls = PV_COMPARE;
      retire_park_out = PO_COMPARE;
    end
  end

  assign retire_park_valid = valid_d7 && slot_d7.pair
      && (probe || (slot_d7.kind == SLOT_ERROR));
  assign retire_park_entry = slot_d7.pair_entry;
  assign retire_park_rbuf = slot_d7.rbuf;
  assign retire_park_final = !probe;

  // FINAL SLOTS
  assign retire_pair_final_valid = valid_d7 && pair_final;
  assign retire_pair_final_entry = slot_d7.pair_entry;

  // RECORDS LEAVING AT D8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_csr_trace_valid <= 1'b0;
      pipe_rbuf_done_valid <= 1'b0;
      pipe_evt_hit <= 1'b0;
      pipe_evt_miss <= 1'b0;
      pipe_evt_writeback <= 1'b0;
      pipe_evt_fold <= 1'b0;
      pipe_evt_grant_refused <= 1'b0;
      pipe_fflags_valid <= 1'b0;
      pipe_evt_pair_applied <= 1'b0;
      pipe_evt_pair_failed <= 1'b0;
      pipe_evt_pair_retry <= 1'b0;
    end else begin
      slice_csr_trace_valid <= valid_d7;
      pipe_rbuf_done_valid <= valid_d7 && request_record;
      pipe_evt_hit <= valid_d7 && (slot_d7.kind inside {SLOT_OP, SLOT_DROP}) && !probe
          && (rsp.status != ST_RETRY);
      pipe_evt_miss <= valid_d7 && (slot_d7.kind inside {SLOT_FILL, SLOT_READ_RET, SLOT_WRITE_MISS})
          && !probe;
      pipe_evt_writeback <= valid_d7
          && (slot_d7.kind inside {SLOT_EVICT, SLOT_POISON_WB, SLOT_FLUSH_WB});
      pipe_evt_fold <= valid_d7 && ((slot_d7.kind == SLOT_FOLD)
          || ((slot_d7.kind inside {SLOT_EVICT, SLOT_FLUSH_WB}) && slot_d7.fold));
      pipe_evt_grant_refused <= valid_d7 && (slot_d7.kind inside {SLOT_OP, SLOT_READ_RET})
          && (info_d7.op == OP_READ_S) && !slot_d7.grant;
      pipe_fflags_valid <= valid_d7 && (slot_d7.kind == SLOT_EVICT) && (leaving_flags != '0);
      pipe_evt_pair_applied <= valid_d7 && pair_final && rsp.applied;
      pipe_evt_pair_failed <= valid_d7 && pair_final && !rsp.applied;
      pipe_evt_pair_retry <= valid_d7 && pair_final && (rsp.status == ST_RETRY);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d7) begin
      slice_csr_trace <= trace;
      pipe_rbuf_done_idx <= slot_d7.rbuf;
      pipe_fflags <= leaving_flags;
    end
  end

endmodule
