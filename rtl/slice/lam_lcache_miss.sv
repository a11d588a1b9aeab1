// Miss stage of a slice: miss queue, victim choice, evictions and memory reads.
module lam_lcache_miss
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LAM_CACHE_LINES = 256
) (
    input logic clk,
    input logic rst_n,

    // owners that go to memory
    input logic       intake_miss_valid,
    input lam_owner_t intake_miss_owner,
    input logic       lock_issue_route_valid,
    input lam_owner_t lock_issue_route,
    input logic       lock_release_route_valid,
    input lam_owner_t lock_release_route,
    input logic       lock_release_route_blocked,

    // line of the lock
    output logic [ LOCK_IDX_W-1:0] miss_lock_line_lock,
    input  logic [LINE_ADDR_W-1:0] lock_miss_line,

    // requesting host
    output logic [RBUF_IDX_W-1:0] miss_rbuf_host_idx,
    input  logic [    HOST_W-1:0] rbuf_miss_host,

    // intake 3 lookup in progress
    input logic                   intake_tag_valid,
    input logic [LINE_ADDR_W-1:0] intake_tag_line,

    // tag lookup and victim
    output logic         [LINE_ADDR_W-1:0] miss_tag_line,
    input  logic                           tag_miss_found,
    input  logic                           tag_miss_victim_valid,
    input  logic         [CACHE_IDX_W-1:0] tag_miss_victim_entry,
    input  lam_cstate_e                    tag_miss_victim_state,
    input  lam_acc_fmt_e                   tag_miss_victim_fmt,
    input  logic         [LINE_ADDR_W-1:0] tag_miss_victim_line,
    input  lam_fflags_t                    tag_miss_victim_flags,
    output logic                           miss_tag_grant_valid,
    output logic                           miss_tag_grant_evict,

    // WRITE owner whose line has left the cache
    output logic       miss_issue_ready_valid,
    output lam_ready_t miss_issue_ready,

    // evictions and refills
    output logic         miss_issue_evict_valid,
    output lam_evict_t   miss_issue_evict,
    input  logic         issue_miss_evict_pop,
    input  logic         issue_miss_fill_valid,
    input  lam_fill_ar_t issue_miss_fill,
    output logic         miss_issue_fill_space,

    // memory reads
    output logic         lcache_mreq_rd_valid,
    output lam_mrd_req_t lcache_mreq_rd_req,
    input  logic         mreq_lcache_rd_ready,

    // cache set holds
    output logic [31:0] slice_sarb_set_hold,

    // events
    output logic        miss_evt_eviction,
    output logic        miss_evt_set_hold,
    output logic        miss_fflags_valid,
    output lam_fflags_t miss_fflags
);

  localparam int unsigned SETS = LAM_CACHE_LINES / CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned EVICT_DEPTH = 8;
  localparam int unsigned FILL_DEPTH = 8;

  function automatic lam_miss_t miss_of(logic [LOCK_IDX_W-1:0] lock, logic [RBUF_IDX_W-1:0] rbuf,
                                        lam_kind_t kind);
    return '{lock: lock, rbuf: rbuf, kind: kind, waiting: 1'b0, held: 1'b0, stamp: '0};
  endfunction

  // The miss queue needs no cache entry: a missing line has none yet.
  logic unused_route_entries;

  assign unused_route_entries = ^{intake_miss_owner.cached, intake_miss_owner.entry,
                                  lock_issue_route.entry, lock_release_route.entry};

  // MISS QUEUE
  // Port 3 takes back an allocating miss that found no way, or an owner
  // whose line is still being evicted.
  logic [3:0] queue_push;
  lam_miss_t [3:0] queue_push_data;
  logic queue_valid;
  lam_miss_t queue_head;
  logic queue_pop;
  logic [$clog2(LOCK_ENTRIES+2)-1:0] unused_queue_count;
  logic retry;
  lam_miss_t retry_entry;
  logic issue_route_ready;
  logic release_route_ready;

  assign issue_route_ready = to_ready(lock_issue_route.cached, 1'b0, lock_issue_route.kind.cls,
      lock_issue_route.kind.pair);
  assign release_route_ready = to_ready(
      lock_release_route.cached, lock_release_route_blocked, lock_release_route.kind.cls,
      lock_release_route.kind.pair
  );

  assign queue_push[0] = intake_miss_valid;
  assign queue_push_data[0] = miss_of(
      intake_miss_owner.lock, intake_miss_owner.rbuf, intake_miss_owner.kind
  );
  assign queue_push[1] = lock_issue_route_valid && !issue_route_ready;
  assign queue_push_data[1] = miss_of(
      lock_issue_route.lock, lock_issue_route.rbuf, lock_issue_route.kind
  );
  assign queue_push[2] = lock_release_route_valid && !release_route_ready;
  assign queue_push_data[2] = miss_of(
      lock_release_route.lock, lock_release_route.rbuf, lock_release_route.kind
  );
  assign queue_push[3] = retry;
  assign queue_push_data[3] = retry_entry;

  lam_lock_mfifo #(
      .WIDTH($bits(lam_miss_t)),
      .DEPTH(LOCK_ENTRIES),
      .PORTS(4),
      .INIT_INDEX(1'b0)
  ) miss_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_data (queue_push_data),
      .out_valid (queue_valid),
      .out_data  (queue_head),
      .pop       (queue_pop),
      .count     (unused_queue_count)
  );

  // MISS STAGE REGISTER
  logic m2_valid_q;
  lam_miss_t m2_q;
  logic [LINE_ADDR_W-1:0] m2_line_q;
  logic m2_done;
  logic m2_free;

  assign miss_lock_line_lock = queue_head.lock;
  assign m2_free = !m2_valid_q || m2_done || retry;
  assign queue_pop = queue_valid && m2_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
    end else if (m2_free) begin
      m2_valid_q <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      m2_q <= queue_head;
      m2_line_q <= lock_miss_line;
    end
  end

  // FILL READS
  // A refill whose victim has been written back reads before new misses.
  logic fill_valid;
  lam_fill_ar_t fill_head;
  logic fill_in_ready;
  logic fill_take;
  logic [$clog2(FILL_DEPTH+1)-1:0] unused_fill_count;

  lam_fifo #(
      .WIDTH($bits(lam_fill_ar_t)),
      .DEPTH(FILL_DEPTH),
      .FALL_THROUGH(1'b0)
  ) fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_miss_fill_valid),
      .in_ready (fill_in_ready),
      .in_data  (issue_miss_fill),
      .out_valid(fill_valid),
      .out_ready(fill_take),
      .out_data (fill_head),
      .count    (unused_fill_count)
  );

  assign miss_issue_fill_space = fill_in_ready;
  assign fill_take = fill_valid && mreq_lcache_rd_ready;

  // DECISION
  logic [SET_W-1:0] m2_set;
  logic [SET_W-1:0] intake_set;
  logic unused_intake_line;
  logic set_clash;
  logic allocating;
  logic plain_victim;
  logic ar_free;
  logic evict_space;
  logic want_read;
  logic want_evict;
  logic want_ready;
  logic no_way;
  logic pair_leave;
  logic [STAMP_W-1:0] now_q;
  logic [SETS-1:0] hold_q;

  assign miss_tag_line = m2_line_q;
  assign m2_set = m2_line_q[SET_W:1];
  assign intake_set = intake_tag_line[SET_W:1];
  assign unused_intake_line = ^{intake_tag_line[LINE_ADDR_W-1:SET_W+1], intake_tag_line[0]};
  assign set_clash = intake_tag_valid && (intake_set == m2_set);
  assign allocating = (m2_q.kind.cls == CL_FETCH) || (m2_q.kind.cls == CL_POSTED) || m2_q.kind.pair;
  assign plain_victim = tag_miss_victim_state inside {CS_INVALID, CS_CLEAN};
  assign ar_free = mreq_lcache_rd_ready && !fill_valid;

  // An owner whose line is still present waits for its eviction slot. A
  // victim choice is not made while intake 3 looks up the same set, since
  // that lookup may be about to pin one of its ways.
  always_comb begin
    want_read = 1'b0;
    want_evict = 1'b0;
    want_ready = 1'b0;
    no_way = 1'b0;
    if (m2_valid_q && !tag_miss_found) begin
      if (m2_q.kind.cls inside {CL_READ, CL_READ_S}) begin
        want_read = 1'b1;
      end else if ((m2_q.kind.cls == CL_WRITE) && !m2_q.kind.pair) begin
        want_ready = 1'b1;
      end else if (set_clash || !tag_miss_victim_valid) begin
        no_way = 1'b1;
      end else if (plain_victim) begin
        want_read = 1'b1;
      end else begin
        want_evict = 1'b1;
      end
    end
  end

  // A pair half whose way wait ends with every way of its set taken leaves
  // for the ready FIFO without a line, and its probe votes for a retry. If a
  // way is free and only intake's lookups of the set held it off, the half
  // holds the set as a single miss does instead, which stops those lookups.
  logic [STAMP_W-1:0] waited;
  logic wait_over;

  assign waited = now_q - m2_q.stamp;
  assign wait_over = m2_q.waiting && (waited >= STAMP_W'(SET_HOLD_CYCLES));
  assign pair_leave = no_way && m2_q.kind.pair && wait_over && !tag_miss_victim_valid;

  assign m2_done = want_ready || pair_leave || (want_read && ar_free)
      || (want_evict && evict_space);
  assign retry = m2_valid_q && (tag_miss_found || no_way) && !pair_leave;

  always_comb begin
    retry_entry = m2_q;
    if (no_way) begin
      if (!m2_q.waiting) begin
        retry_entry.waiting = 1'b1;
        retry_entry.stamp   = now_q;
      end else if (wait_over && !pair_leave) begin
        retry_entry.held = 1'b1;
      end
    end
  end

  // VICTIM GRANT
  assign miss_tag_grant_valid = allocating && ((want_read && ar_free) || (want_evict && evict_space));
  assign miss_tag_grant_evict = want_evict;

  assign miss_evt_eviction = miss_tag_grant_valid && (tag_miss_victim_state != CS_INVALID);
  assign miss_fflags_valid = miss_tag_grant_valid && (tag_miss_victim_state == CS_CLEAN)
      && (tag_miss_victim_flags != '0);
  assign miss_fflags = tag_miss_victim_flags;

  // EVICTION QUEUE
  lam_evict_t evict_in;
  logic evict_push;
  logic [$clog2(EVICT_DEPTH+1)-1:0] unused_evict_count;

  assign evict_push = want_evict && evict_space;
  assign evict_in = '{
          entry: tag_miss_victim_entry,
          victim_line: tag_miss_victim_line,
          fold: (tag_miss_victim_state == CS_ACCUM),
          fmt: tag_miss_victim_fmt,
          fill_line: m2_line_q,
          fill_lock: m2_q.lock,
          fill_rbuf: m2_q.rbuf,
          fill_kind: m2_q.kind
      };

  lam_fifo #(
      .WIDTH($bits(lam_evict_t)),
      .DEPTH(EVICT_DEPTH),
      .FALL_THROUGH(1'b0)
  ) evict_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evict_push),
      .in_ready (evict_space),
      .in_data  (evict_in),
      .out_valid(miss_issue_evict_valid),
      .out_ready(issue_miss_evict_pop),
      .out_data (miss_issue_evict),
      .count    (unused_evict_count)
  );

  // READY FIFO
  assign miss_issue_ready_valid = want_ready || pair_leave;
  assign miss_issue_ready = '{
          poison_wb: 1'b0,
          owner: '{lock: m2_q.lock, rbuf: m2_q.rbuf, kind: m2_q.kind, cached: 1'b0, entry: '0}
      };

  // MEMORY READS
  lam_rd_ctx_t m2_ctx;

  assign m2_ctx = '{
          kind: allocating ? RD_FILL : RD_READ,
          lock: m2_q.lock,
          rbuf: m2_q.rbuf,
          entry: allocating ? tag_miss_victim_entry : '0,
          req_kind: m2_q.kind
      };

  assign miss_rbuf_host_idx = fill_valid ? fill_head.ctx.rbuf : m2_q.rbuf;
  assign lcache_mreq_rd_valid = fill_take || (want_read && ar_free);

  always_comb begin
    lcache_mreq_rd_req.host = rbuf_miss_host;
    if (fill_valid) begin
      lcache_mreq_rd_req.line = fill_head.line;
      lcache_mreq_rd_req.ctx  = RD_CTX_W'(fill_head.ctx);
    end else begin
      lcache_mreq_rd_req.line = m2_line_q;
      lcache_mreq_rd_req.ctx  = RD_CTX_W'(m2_ctx);
    end
  end

  // SET HOLDS
  // A miss that has waited SET_HOLD_CYCLES for a way holds its set until it
  // gets one. Another holder of the set raises the hold again at its next
  // attempt.
  logic hold_raise;
  logic hold_drop;

  assign hold_raise = no_way && retry_entry.held && !pair_leave;
  assign hold_drop  = m2_done && m2_q.held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q  <= '0;
      hold_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (hold_raise) begin
        hold_q[m2_set] <= 1'b1;
      end
      if (hold_drop) begin
        hold_q[m2_set] <= 1'b0;
      end
    end
  end

  always_comb begin
    slice_sarb_set_hold = '0;
    slice_sarb_set_hold[SETS-1:0] = hold_q;
  end

  assign miss_evt_set_hold = hold_raise && !hold_q[m2_set];

endmodule
