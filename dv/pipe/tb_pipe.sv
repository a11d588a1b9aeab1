// Unit testbench of the pair slots in the data pipeline, ALU and retirement of one slice.
module tb_pipe;
  import lam_pkg::*;
  import lam_lcache_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 9;  // issue to past the D8 records

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // REQUEST RAM
  // The payload is read at D1 and used at D2, as from the request buffer.
  logic issue_valid;
  lam_slot_t issue_slot;
  logic [DATA_W-1:0] issue_data;
  logic payload_read;
  logic [RBUF_IDX_W-1:0] payload_index;
  lam_payload_t payload_q;
  lam_payload_t payloads[RBUF_ENTRIES];

  always_ff @(posedge clk) begin
    if (payload_read) begin
      payload_q <= payloads[payload_index];
    end
  end

  // PIPELINE AND ALU
  logic alu_valid_d3;
  lam_alu_ctl_t alu_ctl_d3;
  lam_cline_t alu_line_d3;
  logic [DATA_W-1:0] alu_data_d3;
  lam_cline_t result_d3;
  lam_cline_t result_d4;
  lam_cline_t result_d5;
  lam_cline_t result_d6;
  logic [DATA_W-1:0] ret_d6;
  logic match_d6;
  lam_fflags_t flags_d6;
  logic valid_d7;
  lam_slot_t slot_d7;
  lam_req_info_t info_d7;
  logic [DATA_W-1:0] data_d7;
  logic [DATA_W-1:0] ret_d7;
  logic match_d7;
  lam_fflags_t flags_d7;
  logic poison_mark_valid;
  logic [CACHE_IDX_W-1:0] poison_mark_entry;

  lam_lcache_pipe #(
      .LAM_ECC        (1'b1),
      .LAM_CACHE_LINES(256)
  ) u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .issue_pipe_valid        (issue_valid),
      .issue_pipe_slot         (issue_slot),
      .issue_pipe_data         (issue_data),
      .pipe_issue_fp_valid     (),
      .pipe_issue_fp_entry     (),
      .pipe_rbuf_rd_valid      (payload_read),
      .pipe_rbuf_rd_idx        (payload_index),
      .rbuf_pipe_rd_payload    (payload_q),
      .pipe_intake_rewrite_next(),
      .pipe_alu_valid_d3       (alu_valid_d3),
      .pipe_alu_ctl_d3         (alu_ctl_d3),
      .pipe_alu_line_d3        (alu_line_d3),
      .pipe_alu_data_d3        (alu_data_d3),
      .alu_pipe_line_d3        (result_d3),
      .alu_pipe_line_d4        (result_d4),
      .alu_pipe_line_d5        (result_d5),
      .alu_pipe_line_d6        (result_d6),
      .alu_pipe_ret_d6         (ret_d6),
      .alu_pipe_match_d6       (match_d6),
      .alu_pipe_flags_d6       (flags_d6),
      .pipe_tag_poison_valid   (poison_mark_valid),
      .pipe_tag_poison_entry   (poison_mark_entry),
      .pipe_retire_valid_d7    (valid_d7),
      .pipe_retire_slot_d7     (slot_d7),
      .pipe_retire_info_d7     (info_d7),
      .pipe_retire_data_d7     (data_d7),
      .pipe_retire_ret_d7      (ret_d7),
      .pipe_retire_match_d7    (match_d7),
      .pipe_retire_flags_d7    (flags_d7),
      .pipe_evt_ecc_corr       (),
      .pipe_evt_ecc_uncorr     (),
      .pipe_csr_err_valid      (),
      .pipe_csr_err            ()
  );

  lam_alu u_alu (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_alu_valid_d3(alu_valid_d3),
      .pipe_alu_ctl_d3  (alu_ctl_d3),
      .pipe_alu_line_d3 (alu_line_d3),
      .pipe_alu_data_d3 (alu_data_d3),
      .alu_pipe_line_d3 (result_d3),
      .alu_pipe_line_d4 (result_d4),
      .alu_pipe_line_d5 (result_d5),
      .alu_pipe_valid_d6(),
      .alu_pipe_line_d6 (result_d6),
      .alu_pipe_ret_d6  (ret_d6),
      .alu_pipe_match_d6(match_d6),
      .alu_pipe_flags_d6(flags_d6)
  );

  // RETIREMENT
  logic flags_valid;
  logic rewrite_valid;
  logic resp_valid;
  lam_slice_rsp_t resp;
  logic trace_valid;
  lam_trace_t trace;
  logic park_valid;
  lam_pair_vote_t park_vote;
  lam_pair_out_e park_out;
  logic park_final;
  logic final_valid;
  logic [PAIR_IDX_W-1:0] final_entry;
  logic event_applied;
  logic event_failed;
  logic event_retry;

  lam_lcache_retire u_retire (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_retire_valid_d7     (valid_d7),
      .pipe_retire_slot_d7      (slot_d7),
      .pipe_retire_info_d7      (info_d7),
      .pipe_retire_data_d7      (data_d7),
      .pipe_retire_ret_d7       (ret_d7),
      .pipe_retire_match_d7     (match_d7),
      .pipe_retire_flags_d7     (flags_d7),
      .pipe_tag_flags_valid     (flags_valid),
      .pipe_tag_flags           (),
      .tag_pipe_flags           ('0),
      .pipe_rbuf_wr_valid       (rewrite_valid),
      .pipe_rbuf_wr_idx         (),
      .pipe_rbuf_wr_payload     (),
      .pipe_rbuf_release_valid  (),
      .pipe_rbuf_release_idx    (),
      .pipe_rbuf_done_valid     (),
      .pipe_rbuf_done_idx       (),
      .lcache_mreq_wr_data_valid(),
      .lcache_mreq_wr_data      (),
      .mreq_lcache_wr_done_valid(1'b0),
      .mreq_lcache_wr_done      ('0),
      .pipe_lock_final_valid    (),
      .pipe_lock_final_lock     (),
      .pipe_resp_valid          (resp_valid),
      .pipe_resp_idx            (),
      .pipe_resp                (resp),
      .wdone_resp_valid         (),
      .wdone_resp_idx           (),
      .wdone_resp               (),
      .slice_csr_trace_valid    (trace_valid),
      .slice_csr_trace          (trace),
      .pipe_evt_hit             (),
      .pipe_evt_miss            (),
      .pipe_evt_writeback       (),
      .pipe_evt_fold            (),
      .pipe_evt_grant_refused   (),
      .pipe_fflags_valid        (),
      .pipe_fflags              (),
      .retire_park_valid        (park_valid),
      .retire_park_entry        (),
      .retire_park_rbuf         (),
      .retire_park_vote         (park_vote),
      .retire_park_out          (park_out),
      .retire_park_final        (park_final),
      .retire_pair_final_valid  (final_valid),
      .retire_pair_final_entry  (final_entry),
      .pipe_evt_pair_applied    (event_applied),
      .pipe_evt_pair_failed     (event_failed),
      .pipe_evt_pair_retry      (event_retry)
  );

  // WHAT THE LAST SLOT DID
  typedef struct {
    bit              resp_valid;
    lam_host_rsp_t   rsp;
    bit              park_valid;
    lam_pair_vote_t  vote;
    lam_pair_out_e   out;
    bit              park_final;
    bit              final_valid;
    int unsigned     final_entry;
    bit              flags_valid;
    bit              rewrite_valid;
    lam_trace_t      trace;
    bit              applied_event;
    bit              failed_event;
    bit              retry_event;
    int unsigned     poison_marks;
  } seen_t;

  seen_t seen;

  always @(posedge clk) begin
    if (valid_d7) begin
      seen.resp_valid = resp_valid;
      seen.rsp = resp.rsp;
      seen.park_valid = park_valid;
      seen.vote = park_vote;
      seen.out = park_out;
      seen.park_final = park_final;
      seen.final_valid = final_valid;
      seen.final_entry = final_entry;
      seen.flags_valid = flags_valid;
      seen.rewrite_valid = rewrite_valid;
    end
    if (trace_valid) begin
      seen.trace = trace;
      seen.applied_event = event_applied;
      seen.failed_event = event_failed;
      seen.retry_event = event_retry;
    end
    if (poison_mark_valid) seen.poison_marks++;
  end

  // CHECKS
  int unsigned checks;
  int unsigned errors;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", message);
    end
  endtask

  // STIMULUS
  task automatic issue(lam_slot_t slot, logic [DATA_W-1:0] data = '0);
    @(negedge clk);
    seen = '{default: '0};
    issue_valid = 1'b1;
    issue_slot = slot;
    issue_data = data;
    @(negedge clk);
    issue_valid = 1'b0;
    repeat (SETTLE_CYCLES) @(negedge clk);
  endtask

  function automatic lam_slot_t half_slot(lam_slot_e kind, int unsigned rbuf, int unsigned entry,
                                          lam_class_e cls, int unsigned pair_entry);
    lam_slot_t slot = '0;
    slot.kind = kind;
    slot.rbuf = RBUF_IDX_W'(rbuf);
    slot.entry = CACHE_IDX_W'(entry);
    slot.reads_entry = (kind == SLOT_OP);
    slot.writes_entry = (kind inside {SLOT_OP, SLOT_READ_RET});
    slot.req_kind.cls = cls;
    slot.req_kind.pair = (cls != CL_READ);
    slot.pair = 1'b1;
    slot.pair_entry = PAIR_IDX_W'(pair_entry);
    return slot;
  endfunction

  function automatic lam_payload_t request(lam_op_e op, int unsigned offset, logic [DATA_W-1:0] data,
                                           bit pair = 1'b1, bit half = 1'b0);
    lam_payload_t payload = '0;
    payload.pair = pair;
    payload.op = op;
    payload.etype = ET_U64;
    payload.offset = LINE_OFFSET_W'(offset);
    payload.data = data;
    payload.tag = 8'h5A;
    payload.host = HOST_W'(3);
    payload.line = {34'h1234, half};
    payload.mask = '1;
    return payload;
  endfunction

  // U64 element e at bytes 8e, and for CAS its new value 32 bytes away
  function automatic logic [DATA_W-1:0] operand(int unsigned element, logic [63:0] value,
                                                logic [63:0] swap = '0);
    logic [DATA_W-1:0] data = '0;
    data[64*element+:64] = value;
    data[64*((element+4)%8)+:64] = swap;
    return data;
  endfunction

  // A plain READ of the entry, outside any pair
  task automatic read_entry(int unsigned entry, output logic [DATA_W-1:0] value);
    lam_slot_t slot = '0;
    payloads[255] = request(OP_READ, 0, '0, 1'b0);
    slot.kind = SLOT_OP;
    slot.rbuf = RBUF_IDX_W'(255);
    slot.entry = CACHE_IDX_W'(entry);
    slot.reads_entry = 1'b1;
    slot.writes_entry = 1'b1;
    issue(slot);
    value = seen.rsp.data;
  endtask

  task automatic flip(int unsigned entry, int unsigned position);
    u_pipe.data_ram.gen_flops.memory_q[entry][position] =
        !u_pipe.data_ram.gen_flops.memory_q[entry][position];
  endtask

  function automatic logic [63:0] element_of(logic [DATA_W-1:0] data, int unsigned element);
    return data[64*element+:64];
  endfunction

  logic [DATA_W-1:0] fill;
  logic [DATA_W-1:0] line;
  lam_slot_t slot;

  initial begin
    issue_valid = 1'b0;
    for (int e = 0; e < 8; e++) fill[64*e+:64] = {32'h0000_1000, 32'(e)};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // FILL PROBE
    // A CAS half installs its fill unchanged, votes yes on an equal compare
    // and answers nothing.
    payloads[1] = request(OP_CAS, 0, operand(0, element_of(fill, 0), 64'hDEAD));
    slot = half_slot(SLOT_READ_RET, 1, 7, CL_FETCH, 3);
    slot.probe = 1'b1;
    issue(slot, fill);
    check(!seen.resp_valid && !seen.final_valid && !seen.flags_valid && !seen.rewrite_valid,
          "fill probe: response, final report, flags or rewrite");
    check(seen.park_valid && !seen.park_final && seen.vote.vote == PV_YES && seen.vote.entry == 3,
          $sformatf("fill probe: vote %p", seen.vote));
    check(seen.trace.kind == TR_PROBE && seen.trace.miss && seen.trace.pair && seen.trace.pair_entry == 3
          && !seen.trace.applied && seen.trace.status == ST_OK, $sformatf("fill probe: record %p", seen.trace));
    read_entry(7, line);
    check(line == fill, "fill probe: line not installed unchanged");

    // CAS FINAL AFTER THE FILL PROBE
    // Applied with its own compare equal: match 1 and the new value stored.
    // The memory read belongs to the probe's record, so this one has miss 0.
    slot.kind = SLOT_OP;
    slot.reads_entry = 1'b1;
    slot.probe = 1'b0;
    slot.applied = 1'b1;
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_OK && seen.rsp.applied && seen.rsp.match && seen.rsp.pair
          && !seen.rsp.half && element_of(seen.rsp.data, 0) == element_of(fill, 0),
          $sformatf("CAS final: response %p", seen.rsp));
    check(seen.final_valid && seen.final_entry == 3 && !seen.park_valid, "CAS final: final report");
    check(seen.trace.kind == TR_OP && seen.trace.applied && !seen.trace.miss && seen.applied_event
          && !seen.failed_event, $sformatf("CAS final: record %p", seen.trace));
    read_entry(7, line);
    check(element_of(line, 0) == 64'hDEAD, $sformatf("CAS final: element 0x%h", element_of(line, 0)));
    fill[63:0] = 64'hDEAD;

    // CACHED PROBE, COMPARE DIFFERENT
    payloads[2] = request(OP_CAS, 8, operand(1, 64'h9999, 64'hBEEF));
    slot = half_slot(SLOT_OP, 2, 7, CL_FETCH, 4);
    slot.probe = 1'b1;
    issue(slot);
    check(seen.park_valid && seen.vote.vote == PV_NO && seen.vote.cls == PV_COMPARE && seen.out == PO_COMPARE
          && !seen.resp_valid, $sformatf("compare-different probe: vote %p, outcome %s", seen.vote,
                                         seen.out.name()));
    check(seen.trace.kind == TR_PROBE && !seen.trace.miss, "compare-different probe: record");
    read_entry(7, line);
    check(line == fill, "compare-different probe: line changed");

    // ANSWER AFTER THE COMPARE
    slot.probe = 1'b0;
    slot.answer = 1'b1;
    slot.pair_out = PO_COMPARE;
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_OK && !seen.rsp.applied && !seen.rsp.match
          && seen.rsp.flags == '0 && element_of(seen.rsp.data, 1) == element_of(fill, 1)
          && element_of(seen.rsp.data, 0) == '0, $sformatf("compare answer: response %p", seen.rsp));
    check(!seen.flags_valid && seen.final_valid && !seen.park_valid && seen.failed_event && !seen.applied_event,
          "compare answer: flags, final report or events");
    read_entry(7, line);
    check(line == fill, "compare answer: line changed");

    // APPLIED CAS, OWN COMPARE DIFFERENT
    // The pair was decided on both probes, so the final slot stores the new
    // value whatever its compare finds now.
    payloads[3] = request(OP_CAS, 16, operand(2, 64'h1, 64'hC0DE), 1'b1, 1'b1);
    slot = half_slot(SLOT_OP, 3, 7, CL_FETCH, 5);
    slot.probe = 1'b1;
    issue(slot);
    check(seen.vote.vote == PV_NO && seen.out == PO_COMPARE, "second CAS probe: vote");
    slot.probe = 1'b0;
    slot.applied = 1'b1;
    issue(slot);
    check(seen.resp_valid && seen.rsp.applied && seen.rsp.match && seen.rsp.half
          && element_of(seen.rsp.data, 2) == element_of(fill, 2), $sformatf("applied CAS: response %p", seen.rsp));
    read_entry(7, line);
    check(element_of(line, 2) == 64'hC0DE && element_of(line, 6) == element_of(fill, 6),
          $sformatf("applied CAS: elements 0x%h and 0x%h", element_of(line, 2), element_of(line, 6)));
    fill[128+:64] = 64'hC0DE;

    // WRITE HALF NOT APPLIED
    payloads[4] = request(OP_WRITE, 0, '1);
    slot = half_slot(SLOT_OP, 4, 7, CL_WRITE, 6);
    slot.req_kind.full = 1'b1;
    slot.probe = 1'b1;
    issue(slot);
    check(seen.vote.vote == PV_YES, "WRITE probe: vote");
    slot.probe = 1'b0;
    slot.answer = 1'b1;
    slot.pair_out = PO_NOT_APPLIED;
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_NOT_APPLIED && seen.rsp.data == '0 && !seen.rsp.poison,
          $sformatf("WRITE answer: response %p", seen.rsp));
    read_entry(7, line);
    check(line == fill, "WRITE answer: line changed");

    // NO LINE
    payloads[5] = request(OP_SWAP, 0, '1);
    slot = half_slot(SLOT_DROP, 5, 0, CL_FETCH, 7);
    slot.probe = 1'b1;
    issue(slot);
    check(seen.park_valid && seen.vote.vote == PV_NO && seen.vote.cls == PV_RETRY && seen.out == PO_RETRY
          && !seen.resp_valid, "no-line probe: vote");
    check(seen.trace.kind == TR_PROBE && !seen.trace.miss && seen.trace.status == ST_RETRY,
          $sformatf("no-line probe: record %p", seen.trace));
    slot.probe = 1'b0;
    slot.answer = 1'b1;
    slot.pair_out = PO_RETRY;
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_RETRY && seen.rsp.data == '0 && seen.final_valid
          && seen.retry_event && seen.failed_event, $sformatf("retry answer: response %p", seen.rsp));

    // APPLIED FETCH_ADD ON A POISONED LINE
    payloads[6] = request(OP_FETCH_ADD, 24, operand(3, 64'h10));
    slot = half_slot(SLOT_OP, 6, 7, CL_FETCH, 8);
    slot.poison = 1'b1;
    slot.no_update = 1'b1;
    slot.probe = 1'b1;
    issue(slot);
    check(seen.vote.vote == PV_NO && seen.vote.cls == PV_OTHER && seen.out == PO_POISON, "poisoned probe: vote");
    check(seen.trace.kind == TR_PROBE && seen.trace.poison, "poisoned probe: record");
    slot.probe = 1'b0;
    slot.applied = 1'b1;
    slot.no_update = 1'b0;
    issue(slot);
    check(seen.resp_valid && seen.rsp.poison && seen.rsp.applied && element_of(seen.rsp.data, 3) == element_of(
          fill, 3), $sformatf("applied on poison: response %p", seen.rsp));
    read_entry(7, line);
    check(element_of(line, 3) == element_of(fill, 3) + 64'h10, "applied on poison: no update");
    fill[192+:64] = element_of(fill, 3) + 64'h10;

    // DOUBLE-BIT ERROR FOUND BY A PROBE, THEN AN APPLIED FINAL
    flip(7, 5);
    flip(7, 40);
    payloads[7] = request(OP_FETCH_MAX, 0, operand(0, 64'h1));
    slot = half_slot(SLOT_OP, 7, 7, CL_FETCH, 9);
    slot.probe = 1'b1;
    issue(slot);
    check(seen.vote.vote == PV_NO && seen.out == PO_POISON && seen.poison_marks == 1,
          $sformatf("probe on a double-bit error: vote %p, %0d poison marks", seen.vote, seen.poison_marks));
    payloads[8] = request(OP_FETCH_ADD, 8, operand(1, 64'h1));
    slot = half_slot(SLOT_OP, 8, 7, CL_FETCH, 10);
    slot.poison = 1'b1;  // the tag has the mark from here on
    slot.probe = 1'b1;
    issue(slot);
    slot.probe = 1'b0;
    slot.applied = 1'b1;
    issue(slot);
    check(seen.rsp.poison && seen.rsp.applied, $sformatf("applied after the mark: response %p", seen.rsp));
    read_entry(7, line);
    check(element_of(line, 1) == element_of(fill, 1) + 1, "applied after the mark: no update");

    // DOUBLE-BIT ERROR FOUND BY THE APPLIED FINAL ITSELF
    payloads[9] = request(OP_FETCH_ADD, 16, operand(2, 64'h2));
    slot = half_slot(SLOT_OP, 9, 11, CL_FETCH, 11);
    slot.probe = 1'b1;
    payloads[10] = request(OP_CAS, 0, operand(0, 64'h0, 64'h0));
    begin
      lam_slot_t install = half_slot(SLOT_READ_RET, 10, 11, CL_FETCH, 12);
      install.probe = 1'b1;
      issue(install, fill);
    end
    issue(slot);
    check(seen.vote.vote == PV_YES, "probe before the error: vote");
    flip(11, 130);
    flip(11, 150);
    slot.probe = 1'b0;
    slot.applied = 1'b1;
    issue(slot);
    check(seen.rsp.poison && seen.rsp.applied && seen.poison_marks == 1,
          $sformatf("final on a double-bit error: response %p, %0d poison marks", seen.rsp, seen.poison_marks));
    read_entry(11, line);
    check(element_of(line, 2) == (element_of(fill, 2) ^ 64'h0040_0004) + 2,
          $sformatf("final on a double-bit error: element 0x%h", element_of(line, 2)));

    // SINGLE-BIT ERROR CORRECTED BY A PROBE
    begin
      logic [DATA_W*2+ACC_ELEMS+17*8-1:0] word;
      word = u_pipe.data_ram.gen_flops.memory_q[7];
      flip(7, 300);
      payloads[11] = request(OP_SWAP, 0, operand(0, 64'h1));
      slot = half_slot(SLOT_OP, 11, 7, CL_FETCH, 13);
      slot.probe = 1'b1;
      issue(slot);
      check(seen.vote.vote == PV_YES, "probe on a single-bit error: vote");
      check(u_pipe.data_ram.gen_flops.memory_q[7] == word, "probe on a single-bit error: not written back");
    end

    // FULL WRITE HALF KEEPS A DOUBLE-BIT ERROR
    flip(11, 70);
    flip(11, 75);
    payloads[12] = request(OP_WRITE, 0, '1);
    slot = half_slot(SLOT_OP, 12, 11, CL_WRITE, 14);
    slot.req_kind.full = 1'b1;
    slot.probe = 1'b1;
    issue(slot);
    check(seen.vote.vote == PV_YES && seen.poison_marks == 1,
          $sformatf("full WRITE probe on a double-bit error: %0d poison marks", seen.poison_marks));

    // ERROR SLOTS
    payloads[13] = request(OP_CAS, 0, '0, 1'b1, 1'b1);
    slot = '0;
    slot.kind = SLOT_ERROR;
    slot.rbuf = RBUF_IDX_W'(13);
    slot.status = ST_ACCESS_ERR;
    slot.pair = 1'b1;
    slot.pair_entry = PAIR_IDX_W'(15);
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_ACCESS_ERR && seen.rsp.pair && seen.rsp.half
          && !seen.rsp.applied, $sformatf("admitted half's error slot: response %p", seen.rsp));
    check(seen.park_valid && seen.park_final && seen.vote.vote == PV_NO && seen.vote.cls == PV_OTHER
          && seen.final_valid && seen.final_entry == 15, "admitted half's error slot: vote or final report");
    check(seen.trace.pair && seen.trace.pair_entry == 15 && seen.failed_event, "admitted half's error slot: record");
    slot.rbuf = RBUF_IDX_W'(14);
    slot.status = ST_REQUEST_ERR;
    slot.pair = 1'b0;
    slot.pair_entry = '0;
    payloads[14] = request(OP_READ, 0, '0, 1'b1, 1'b0);
    issue(slot);
    check(seen.resp_valid && seen.rsp.pair && !seen.rsp.half && !seen.park_valid && !seen.final_valid
          && !seen.trace.pair, "failed port check: response or report");

    // FAILED FILL
    // The line is installed poisoned, the vote is no, and the record shows
    // the error. A WRITE half votes the same.
    payloads[17] = request(OP_FETCH_ADD, 0, operand(0, 64'h1));
    slot = half_slot(SLOT_READ_RET, 17, 20, CL_FETCH, 17);
    slot.probe = 1'b1;
    slot.poison = 1'b1;
    slot.mem_err = 1'b1;
    slot.no_update = 1'b1;
    issue(slot, fill);
    check(seen.park_valid && seen.vote.vote == PV_NO && seen.vote.cls == PV_OTHER && seen.out == PO_MEM_ERR
          && !seen.resp_valid && !seen.rewrite_valid, $sformatf("failed fill: vote %p", seen.vote));
    check(seen.trace.kind == TR_PROBE && seen.trace.miss && seen.trace.status == ST_MEM_ERR && seen.trace.poison,
          $sformatf("failed fill: record %p", seen.trace));
    slot.kind = SLOT_OP;
    slot.reads_entry = 1'b1;
    slot.mem_err = 1'b0;
    slot.probe = 1'b0;
    slot.answer = 1'b1;
    slot.pair_out = PO_MEM_ERR;
    issue(slot);
    check(seen.resp_valid && seen.rsp.status == ST_MEM_ERR && seen.rsp.poison && seen.rsp.data == '0
          && !seen.trace.miss, $sformatf("failed fill: answer %p", seen.rsp));
    payloads[18] = request(OP_WRITE, 0, '1);
    slot = half_slot(SLOT_READ_RET, 18, 21, CL_WRITE, 18);
    slot.probe = 1'b1;
    slot.poison = 1'b1;
    slot.mem_err = 1'b1;
    issue(slot, fill);
    check(seen.vote.vote == PV_NO && seen.out == PO_MEM_ERR, "failed fill of a WRITE half: vote");
    payloads[19] = request(OP_WRITE, 0, '1);
    slot = half_slot(SLOT_READ_RET, 19, 22, CL_WRITE, 19);
    slot.probe = 1'b1;
    slot.poison = 1'b1;
    issue(slot, fill);
    check(seen.vote.vote == PV_YES, "poisoned fill of a WRITE half: vote");

    // READ HALF AND A SINGLE REQUEST
    payloads[15] = request(OP_READ, 0, '0, 1'b1, 1'b1);
    slot = half_slot(SLOT_OP, 15, 7, CL_READ, 16);
    slot.applied = 1'b1;
    issue(slot);
    check(seen.resp_valid && seen.rsp.applied && seen.rsp.half && seen.final_valid && !seen.park_valid
          && seen.trace.applied && seen.trace.kind == TR_OP && seen.applied_event, "READ half");
    payloads[16] = request(OP_FETCH_ADD, 0, operand(0, 64'h1), 1'b0);
    slot = '0;
    slot.kind = SLOT_OP;
    slot.rbuf = RBUF_IDX_W'(16);
    slot.entry = CACHE_IDX_W'(7);
    slot.reads_entry = 1'b1;
    slot.writes_entry = 1'b1;
    issue(slot);
    check(seen.resp_valid && !seen.rsp.pair && !seen.rsp.applied && !seen.final_valid && !seen.park_valid
          && !seen.trace.pair && !seen.applied_event && !seen.failed_event, "single request");

    $display("pipe: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("pipe: all checks passed");
    $finish;
  end

endmodule
