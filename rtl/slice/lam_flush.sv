// Per-host reduction barriers and the FLUSH range walk over a slice's cache.
module lam_flush
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LAM_CACHE_LINES = 256
) (
    input logic clk,
    input logic rst_n,

    // requests taken in at intake 1
    input logic                     intake_flush_valid,
    input logic    [RBUF_IDX_W-1:0] intake_flush_rbuf,
    input logic    [    HOST_W-1:0] intake_flush_host,
    input lam_op_e                  intake_flush_op,
    input logic    [    ADDR_W-1:0] intake_flush_addr,
    input logic    [    LANE_W-1:0] intake_flush_length,

    // completions at D7
    input logic                  pipe_resp_valid,
    input logic [RBUF_IDX_W-1:0] pipe_resp_idx,
    input logic [    HOST_W-1:0] pipe_resp_host,

    // tag walk
    output logic          [CACHE_SET_W-1:0]                  flush_tag_scan_set,
    input  logic          [ CACHE_WAYS-1:0][LINE_ADDR_W-1:0] tag_flush_scan_line,
    output logic          [CACHE_SET_W-1:0]                  flush_tag_walk_set,
    input  lam_tag_info_t [ CACHE_WAYS-1:0]                  tag_flush_walk_info,
    output logic                                             flush_tag_hold_valid,
    output logic          [CACHE_IDX_W-1:0]                  flush_tag_hold_entry,
    output logic                                             flush_tag_dirty_valid,
    output logic          [CACHE_IDX_W-1:0]                  flush_tag_dirty_entry,
    output logic                                             flush_tag_wrote_valid,
    output logic          [CACHE_IDX_W-1:0]                  flush_tag_wrote_entry,

    // entries given a new line
    input logic                              miss_tag_grant_valid,
    input logic                              miss_tag_grant_evict,
    input logic            [CACHE_IDX_W-1:0] tag_miss_victim_entry,
    input logic                              issue_tag_update_valid,
    input lam_tag_update_t                   issue_tag_update,

    // walk writeback and completion slots
    output logic            flush_issue_valid,
    output lam_flush_slot_t flush_issue,
    output logic            flush_issue_urgent,
    input  logic            issue_flush_take,

    // write slots
    input logic                          lcache_mreq_wr_alloc_valid,
    input logic                          lcache_mreq_wr_alloc_wb,
    input logic          [WR_SLOT_W-1:0] mreq_lcache_wr_slot,
    input logic                          mreq_lcache_wr_done_valid,
    input lam_mwr_done_t                 mreq_lcache_wr_done,
    input logic                          mreq_flush_wr_fail_valid,
    input logic          [WR_SLOT_W-1:0] mreq_flush_wr_fail_slot,
    input logic          [NUM_HOSTS-1:0] mreq_flush_wr_fail_hosts,

    // walk writeback records
    input logic       slice_csr_trace_valid,
    input lam_trace_t slice_csr_trace
);

  localparam int unsigned LINES = LAM_CACHE_LINES;
  localparam int unsigned SETS = LINES / CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ENTRY_W = $clog2(LINES);
  localparam int unsigned COUNT_W = $clog2(RBUF_ENTRIES + 1);
  localparam int unsigned SLOT_TABLE = 2 ** WR_SLOT_W;
  localparam int unsigned CTX_BITS = $bits(lam_wr_ctx_t);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);
  localparam logic [WR_SLOTS-1:0] ONE_SLOT = WR_SLOTS'(1);
  // A flush slot that has waited SHARE - 1 cycles goes ahead of evictions,
  // error slots and the ready FIFO.
  localparam int unsigned SHARE = 8;
  localparam int unsigned SHARE_W = $clog2(SHARE);

  typedef enum logic [2:0] {
    FL_IDLE   = 3'd0,
    FL_DRAIN  = 3'd1,  // earlier posted ops of the host still to enter their lines
    FL_QUEUED = 3'd2,  // waiting for the walker
    FL_WALK   = 3'd3,
    FL_WRITES = 3'd4,  // waiting for write responses
    FL_DONE   = 3'd5   // completion slot requested
  } flush_state_e;

  // POSTED-OP BARRIER
  // Each posted op is counted under its host's epoch from intake 1 until its
  // slot's completion at D7. A FLUSH flips its host's epoch and waits for the
  // old epoch's count to drain. The epoch is read and flipped at intake 1,
  // and the count is made one cycle later, since the request comes from
  // the arbiter's flops late in the cycle.
  logic [NUM_HOSTS-1:0] epoch_q;
  logic [NUM_HOSTS-1:0][1:0][COUNT_W-1:0] posted_q;
  logic [NUM_HOSTS-1:0][1:0][COUNT_W-1:0] posted_next;
  logic [RBUF_ENTRIES-1:0] counted_q;
  logic [RBUF_ENTRIES-1:0] counted_epoch_q;
  logic count_up;
  logic [HOST_W-1:0] up_host_q;
  logic [RBUF_IDX_W-1:0] up_rbuf_q;
  logic up_epoch_q;
  logic count_down;
  logic down_epoch;
  logic flush_start;

  assign flush_start = intake_flush_valid && (intake_flush_op == OP_FLUSH)
      && (intake_flush_addr[ADDR_W-1:POOL_ADDR_W] == '0);
  assign count_down = pipe_resp_valid && counted_q[pipe_resp_idx];
  assign down_epoch = counted_epoch_q[pipe_resp_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_up <= 1'b0;
    end else begin
      count_up <= intake_flush_valid && is_posted(intake_flush_op);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_flush_valid) begin
      up_host_q  <= intake_flush_host;
      up_rbuf_q  <= intake_flush_rbuf;
      up_epoch_q <= epoch_q[intake_flush_host];
    end
  end

  always_comb begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        posted_next[host][epoch] = posted_q[host][epoch];
        if (count_up && (up_host_q == HOST_W'(host)) && (up_epoch_q == 1'(epoch))) begin
          posted_next[host][epoch] = posted_next[host][epoch] + 1'b1;
        end
        if (count_down && (pipe_resp_host == HOST_W'(host)) && (down_epoch == 1'(epoch))) begin
          posted_next[host][epoch] = posted_next[host][epoch] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q   <= '0;
      posted_q  <= '0;
      counted_q <= '0;
    end else begin
      posted_q <= posted_next;
      if (flush_start) begin
        epoch_q[intake_flush_host] <= !epoch_q[intake_flush_host];
      end
      if (count_down) begin
        counted_q[pipe_resp_idx] <= 1'b0;
      end
      if (count_up) begin
        counted_q[up_rbuf_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (count_up) begin
      counted_epoch_q[up_rbuf_q] <= up_epoch_q;
    end
  end

  // RANGE
  // The last line is found one cycle after intake, from the address and the
  // length. A range past the pool is clipped at its top.
  logic start_q;
  logic [HOST_W-1:0] start_host_q;
  logic [RBUF_IDX_W-1:0] start_rbuf_q;
  logic [POOL_ADDR_W-1:0] start_addr_q;
  logic [LANE_W-1:0] start_length_q;
  logic [LANE_W:0] last_byte;
  logic [LINE_ADDR_W-1:0] last_line;
  logic unused_last_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= flush_start;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_start) begin
      start_host_q   <= intake_flush_host;
      start_rbuf_q   <= intake_flush_rbuf;
      start_addr_q   <= intake_flush_addr[POOL_ADDR_W-1:0];
      start_length_q <= intake_flush_length;
    end
  end

  assign last_byte = (LANE_W + 1)'(start_addr_q) + (LANE_W + 1)'(start_length_q) - 1'b1;
  assign last_line = (last_byte[LANE_W:POOL_ADDR_W] != '0) ? '1
      : last_byte[POOL_ADDR_W-1:LINE_OFFSET_W];
  assign unused_last_offset = ^last_byte[LINE_OFFSET_W-1:0];

  // PER-HOST FLUSH
  flush_state_e [NUM_HOSTS-1:0] state_q;
  logic [NUM_HOSTS-1:0][RBUF_IDX_W-1:0] rbuf_q;
  logic [NUM_HOSTS-1:0][LINE_ADDR_W-1:0] first_line_q;
  logic [NUM_HOSTS-1:0][LINE_ADDR_W-1:0] last_line_q;
  logic [NUM_HOSTS-1:0] empty_q;
  logic [NUM_HOSTS-1:0] err_q;
  lam_fflags_t [NUM_HOSTS-1:0] flags_q;
  logic [NUM_HOSTS-1:0][WR_SLOTS-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      rbuf_q[start_host_q] <= start_rbuf_q;
      first_line_q[start_host_q] <= start_addr_q[POOL_ADDR_W-1:LINE_OFFSET_W];
      last_line_q[start_host_q] <= last_line;
      empty_q[start_host_q] <= (start_length_q == '0);
    end
  end

  // WALKER
  // One FLUSH walks at a time, and the others queue for it. Stage A reads
  // the lines of the next set and checks them against the range, and stage
  // B keeps one set and offers its writebacks one at a time. A way given a
  // new line after stage A read it is dropped: a line leaves the cache only
  // through an eviction, whose writeback is then in flight.
  logic [NUM_HOSTS-1:0] queued;
  logic walk_grant_valid;
  logic [NUM_HOSTS-1:0] unused_walk_grant;
  logic [HOST_W-1:0] walk_grant_host;
  logic walk_start;
  logic walk_active_q;
  logic [HOST_W-1:0] walk_host_q;
  logic [LINE_ADDR_W-1:0] walk_first_q;
  logic [LINE_ADDR_W-1:0] walk_last_q;
  logic walk_empty_q;
  logic walk_end;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_queued
    assign queued[host] = (state_q[host] == FL_QUEUED);
  end

  lam_rr_arb #(
      .N(NUM_HOSTS)
  ) walk_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (queued),
      .grant_enable(walk_start),
      .grant_valid (walk_grant_valid),
      .grant       (unused_walk_grant),
      .grant_index (walk_grant_host)
  );

  assign walk_start = !walk_active_q && walk_grant_valid;

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_host_q  <= walk_grant_host;
      walk_first_q <= first_line_q[walk_grant_host];
      walk_last_q  <= last_line_q[walk_grant_host];
      walk_empty_q <= empty_q[walk_grant_host];
    end
  end

  // NEW LINES
  logic [1:0] retag;
  logic [1:0][ENTRY_W-1:0] retag_entry;

  assign retag[0] = miss_tag_grant_valid && !miss_tag_grant_evict;
  assign retag_entry[0] = tag_miss_victim_entry[ENTRY_W-1:0];
  assign retag[1] = issue_tag_update_valid && issue_tag_update.retag;
  assign retag_entry[1] = issue_tag_update.entry[ENTRY_W-1:0];

  // The 64-line build uses the low bits of each entry index.
  if (ENTRY_W < CACHE_IDX_W) begin : gen_narrow
    logic unused_entry_bits;

    assign unused_entry_bits = ^{
      tag_miss_victim_entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_update.entry[CACHE_IDX_W-1:ENTRY_W]
    };
  end

  // Only the entry and its retag are needed from an update.
  logic unused_update_bits;

  assign unused_update_bits = ^{
    issue_tag_update.state,
    issue_tag_update.fmt,
    issue_tag_update.poison,
    issue_tag_update.line
  };

  function automatic logic [CACHE_WAYS-1:0] retagged(
      logic [1:0] valid, logic [1:0][ENTRY_W-1:0] entry, logic [SET_W-1:0] set);
    logic [CACHE_WAYS-1:0] ways;
    ways = '0;
    for (int event_index = 0; event_index < 2; event_index++) begin
      if (valid[event_index] && (entry[event_index][ENTRY_W-1:CACHE_WAY_W] == set)) begin
        ways[entry[event_index][CACHE_WAY_W-1:0]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // STAGE A
  logic [SET_W-1:0] scan_set_q;
  logic scan_left_q;  // stage A has sets still to hand over
  logic [CACHE_WAYS-1:0] scan_in_range;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      scan_in_range[way] = !walk_empty_q && (tag_flush_scan_line[way] >= walk_first_q)
          && (tag_flush_scan_line[way] <= walk_last_q);
    end
  end

  // STAGE B
  logic set_valid_q;
  logic [SET_W-1:0] set_q;
  logic [CACHE_WAYS-1:0] set_in_range_q;
  logic [CACHE_WAYS-1:0] set_changed_q;  // given a new line since stage A
  logic [CACHE_WAYS-1:0] set_done_q;  // writeback issued
  logic [CACHE_WAYS-1:0][LINE_ADDR_W-1:0] set_line_q;
  logic [CACHE_WAYS-1:0] writable;
  logic [CACHE_WAYS-1:0] evicting;
  logic [CACHE_WAYS-1:0] live;
  logic [CACHE_WAYS-1:0] taken_way;
  logic [CACHE_WAYS-1:0] candidate;
  logic set_finish;
  logic set_load;
  logic req_valid_q;
  logic [CACHE_WAY_W-1:0] req_way_q;
  logic [CACHE_WAY_W-1:0] req_way_next;
  logic walk_take;
  logic done_take;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      writable[way] = tag_flush_walk_info[way].state inside {CS_DIRTY, CS_ACCUM, CS_FOLDING};
      evicting[way] = (tag_flush_walk_info[way].state == CS_EVICTING);
    end
  end

  // An in-range line that is being evicted holds the walk on its set until
  // its eviction slot has issued, so that its writeback is in flight when
  // the walk ends.
  assign live = set_valid_q ? (set_in_range_q & ~set_changed_q) : '0;
  assign taken_way = walk_take ? (CACHE_WAYS'(1) << req_way_q) : '0;
  assign candidate = live & ~set_done_q & ~taken_way & writable;
  assign set_finish = set_valid_q && (candidate == '0) && ((live & evicting) == '0);
  assign set_load = walk_active_q && scan_left_q && (!set_valid_q || set_finish);
  assign walk_end = walk_active_q && !scan_left_q && set_finish;

  always_comb begin
    req_way_next = '0;
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (candidate[way]) begin
        req_way_next = CACHE_WAY_W'(way);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      scan_left_q   <= 1'b0;
      set_valid_q   <= 1'b0;
      req_valid_q   <= 1'b0;
    end else begin
      req_valid_q <= (candidate != '0);
      if (walk_start) begin
        walk_active_q <= 1'b1;
        scan_left_q   <= 1'b1;
      end else if (walk_end) begin
        walk_active_q <= 1'b0;
      end
      if (set_load) begin
        set_valid_q <= 1'b1;
        scan_left_q <= (scan_set_q != LAST_SET);
      end else if (set_finish) begin
        set_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      scan_set_q <= '0;
    end else if (set_load) begin
      scan_set_q <= scan_set_q + 1'b1;
    end
    if (set_load) begin
      set_q <= scan_set_q;
      set_in_range_q <= scan_in_range;
      set_changed_q <= retagged(retag, retag_entry, scan_set_q);
      set_done_q <= '0;
      set_line_q <= tag_flush_scan_line;
    end else begin
      set_changed_q <= set_changed_q | retagged(retag, retag_entry, set_q);
      set_done_q <= set_done_q | taken_way;
    end
    if (candidate != '0) begin
      req_way_q <= req_way_next;
    end
  end

  // The 64-line build uses the low bits of each set and entry index.
  logic [CACHE_IDX_W-1:0] req_entry;

  always_comb begin
    flush_tag_scan_set = '0;
    flush_tag_scan_set[SET_W-1:0] = scan_set_q;
    flush_tag_walk_set = '0;
    flush_tag_walk_set[SET_W-1:0] = set_q;
    req_entry = '0;
    req_entry[ENTRY_W-1:0] = {set_q, req_way_q};
  end

  // The offered entry is kept out of the victim choice.
  lam_tag_info_t req_info;
  logic walk_offer;

  assign req_info = tag_flush_walk_info[req_way_q];
  assign walk_offer = req_valid_q && !set_changed_q[req_way_q]
      && (req_info.state inside {CS_DIRTY, CS_ACCUM, CS_FOLDING});

  assign flush_tag_hold_valid = req_valid_q;
  assign flush_tag_hold_entry = req_entry;

  // COMPLETION
  // A FLUSH completes once the walk has ended and every writeback it waits
  // for has its write response.
  logic done_any;
  logic [HOST_W-1:0] done_host;
  logic [NUM_HOSTS-1:0] failed_q;  // a writeback of the host's posted ops failed

  always_comb begin
    done_any  = 1'b0;
    done_host = '0;
    for (int host = NUM_HOSTS - 1; host >= 0; host--) begin
      if (state_q[host] == FL_DONE) begin
        done_any  = 1'b1;
        done_host = HOST_W'(host);
      end
    end
  end

  // SLOT OFFER
  always_comb begin
    flush_issue = '{
        done: 1'b0,
        host: walk_host_q,
        rbuf: rbuf_q[walk_host_q],
        entry: req_entry,
        line: set_line_q[req_way_q],
        info: req_info,
        status: ST_OK,
        flags: '0
    };
    if (done_any) begin
      flush_issue.done   = 1'b1;
      flush_issue.host   = done_host;
      flush_issue.rbuf   = rbuf_q[done_host];
      flush_issue.status = (err_q[done_host] || failed_q[done_host]) ? ST_MEM_ERR : ST_OK;
      flush_issue.flags  = flags_q[done_host];
    end
  end

  assign flush_issue_valid = done_any || walk_offer;
  assign walk_take = issue_flush_take && !done_any;
  assign done_take = issue_flush_take && done_any;

  // FAILED WRITEBACKS
  // Every failed attempt marks the hosts that had posted into the line,
  // wherever the line is. A completing FLUSH reports its host's mark and
  // clears it, and a mark raised in that cycle is left for the next FLUSH.
  logic [NUM_HOSTS-1:0] failed_set;
  logic [NUM_HOSTS-1:0] failed_clear;

  assign failed_set   = mreq_flush_wr_fail_valid ? mreq_flush_wr_fail_hosts : '0;
  assign failed_clear = done_take ? (NUM_HOSTS'(1) << done_host) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else begin
      failed_q <= (failed_q & ~failed_clear) | failed_set;
    end
  end

  logic [SHARE_W-1:0] share_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_q <= '0;
    end else if (flush_issue_valid && !issue_flush_take) begin
      share_q <= share_q + SHARE_W'(share_q != '1);
    end else begin
      share_q <= '0;
    end
  end

  assign flush_issue_urgent = (share_q == '1);

  // WRITEBACKS IN FLIGHT
  // Allocations and walk takes are seen one cycle late. No write response
  // can come that soon after its slot was taken.
  logic alloc_q;
  logic [WR_SLOT_W-1:0] alloc_slot_q;
  logic take_q;
  logic [WR_SLOT_W-1:0] take_slot_q;
  logic [HOST_W-1:0] take_host_q;
  logic [ENTRY_W-1:0] take_entry_q;
  logic [WR_SLOTS-1:0] busy_q;
  logic [WR_SLOTS-1:0] alloc_onehot;
  logic [WR_SLOTS-1:0] take_onehot;
  logic [WR_SLOTS-1:0] done_onehot;
  logic [WR_SLOTS-1:0] fail_onehot;
  logic [WR_SLOTS-1:0] in_flight;
  lam_wr_ctx_t done_ctx;
  logic unused_done_bits;

  assign done_ctx = lam_wr_ctx_t'(mreq_lcache_wr_done.ctx[CTX_BITS-1:0]);
  assign unused_done_bits = ^{
    mreq_lcache_wr_done.writeback,
    mreq_lcache_wr_done.err,
    mreq_lcache_wr_done.ctx[WR_CTX_W-1:CTX_BITS],
    done_ctx.kind,
    done_ctx.lock,
    done_ctx.rbuf
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      take_q  <= 1'b0;
    end else begin
      alloc_q <= lcache_mreq_wr_alloc_valid && lcache_mreq_wr_alloc_wb;
      take_q  <= walk_take;
    end
  end

  always_ff @(posedge clk) begin
    if (lcache_mreq_wr_alloc_valid) begin
      alloc_slot_q <= mreq_lcache_wr_slot;
    end
    if (walk_take) begin
      take_slot_q  <= mreq_lcache_wr_slot;
      take_host_q  <= walk_host_q;
      take_entry_q <= req_entry[ENTRY_W-1:0];
    end
  end

  // FAILED ATTEMPTS
  // lam_mreq reports a writeback done only after its reissue, so each
  // attempt's outcome is taken from its B, as lam_mreq accepted it. A B
  // that no slot waits for never gets here.
  assign fail_onehot = mreq_flush_wr_fail_valid ? (ONE_SLOT << mreq_flush_wr_fail_slot) : '0;
  assign alloc_onehot = alloc_q ? (ONE_SLOT << alloc_slot_q) : '0;
  assign take_onehot = take_q ? (ONE_SLOT << take_slot_q) : '0;
  assign done_onehot = mreq_lcache_wr_done_valid ? (ONE_SLOT << done_ctx.slot) : '0;
  assign in_flight = busy_q | alloc_onehot;

  // Each FLUSH waits for its own writebacks from their slots, and at the end
  // of its walk for every writeback then in flight. A failed attempt
  // answered while the FLUSH waits for its slot fails the FLUSH. An attempt
  // answered before that counts only through the failed-writeback marks, so
  // the slot's done error is not used.
  logic [NUM_HOSTS-1:0][WR_SLOTS-1:0] wait_next;
  logic [NUM_HOSTS-1:0] err_next;

  always_comb begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      logic [WR_SLOTS-1:0] watched;
      watched = wait_q[host];
      if (walk_end && (walk_host_q == HOST_W'(host))) begin
        watched = watched | in_flight;
      end
      if (take_q && (take_host_q == HOST_W'(host))) begin
        watched = watched | take_onehot;
      end
      wait_next[host] = watched & ~done_onehot;
      err_next[host]  = err_q[host] || ((watched & fail_onehot) != '0);
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: FL_IDLE};
      busy_q  <= '0;
      wait_q  <= '0;
      err_q   <= '0;
      flags_q <= '0;
    end else begin
      busy_q <= in_flight & ~done_onehot;
      wait_q <= wait_next;
      err_q  <= err_next;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        unique case (state_q[host])
          FL_DRAIN: begin
            if (posted_q[host][!epoch_q[host]] == '0) begin
              state_q[host] <= FL_QUEUED;
            end
          end
          FL_QUEUED: begin
            if (walk_start && (walk_grant_host == HOST_W'(host))) begin
              state_q[host] <= FL_WALK;
            end
          end
          FL_WALK: begin
            if (walk_end && (walk_host_q == HOST_W'(host))) begin
              state_q[host] <= FL_WRITES;
            end
          end
          FL_WRITES: begin
            if (wait_next[host] == '0) begin
              state_q[host] <= FL_DONE;
            end
          end
          FL_DONE: begin
            if (done_take && (done_host == HOST_W'(host))) begin
              state_q[host] <= FL_IDLE;
            end
          end
          default: ;
        endcase
      end
      if (slice_csr_trace_valid && (slice_csr_trace.kind == TR_WRITEBACK)
          && (slice_csr_trace.op == OP_FLUSH)) begin
        flags_q[slice_csr_trace.host] <= flags_q[slice_csr_trace.host] | slice_csr_trace.flags;
      end
      if (start_q) begin
        state_q[start_host_q] <= FL_DRAIN;
        err_q[start_host_q]   <= 1'b0;
        flags_q[start_host_q] <= '0;
      end
    end
  end

  // WALK WRITEBACK SLOTS
  // A walk writeback whose attempt fails makes its line Dirty again if it is
  // still Clean. The tags keep the line out of the victim choice until its
  // last walk writeback in flight is done, which includes one taken in the
  // cycle before.
  logic [SLOT_TABLE-1:0] walk_slot_q;
  logic [SLOT_TABLE-1:0][ENTRY_W-1:0] walk_entry_q;
  logic [ENTRY_W-1:0] done_entry;
  logic done_walk;
  logic entry_still_written;

  assign done_entry = walk_entry_q[done_ctx.slot];
  assign done_walk  = mreq_lcache_wr_done_valid && walk_slot_q[done_ctx.slot];

  always_comb begin
    entry_still_written = take_q && (take_entry_q == done_entry);
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (walk_slot_q[slot] && !done_onehot[slot] && (walk_entry_q[slot] == done_entry)) begin
        entry_still_written = 1'b1;
      end
    end
  end

  assign flush_tag_wrote_valid = done_walk && !entry_still_written;

  always_comb begin
    flush_tag_wrote_entry = '0;
    flush_tag_wrote_entry[ENTRY_W-1:0] = done_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q <= '0;
    end else begin
      walk_slot_q <= (walk_slot_q | SLOT_TABLE'(take_onehot)) & ~SLOT_TABLE'(done_onehot);
    end
  end

  always_ff @(posedge clk) begin
    if (take_q) begin
      walk_entry_q[take_slot_q] <= take_entry_q;
    end
  end

  assign flush_tag_dirty_valid = mreq_flush_wr_fail_valid && walk_slot_q[mreq_flush_wr_fail_slot];

  always_comb begin
    flush_tag_dirty_entry = '0;
    flush_tag_dirty_entry[ENTRY_W-1:0] = walk_entry_q[mreq_flush_wr_fail_slot];
  end

  // Only the writeback fields of a trace record are needed.
  logic unused_trace_bits;

  assign unused_trace_bits = ^{
    slice_csr_trace.tag,
    slice_csr_trace.etype,
    slice_csr_trace.line,
    slice_csr_trace.seq,
    slice_csr_trace.status,
    slice_csr_trace.miss,
    slice_csr_trace.poison,
    slice_csr_trace.grant,
    slice_csr_trace.pair,
    slice_csr_trace.pair_entry,
    slice_csr_trace.applied
  };

endmodule
