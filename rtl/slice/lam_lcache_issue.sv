// Issue stage D0 of the data pipeline: ready FIFO, slot choice, spacing and state changes.
module lam_lcache_issue
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // owners ready to issue
    input logic       intake_issue_ready_valid,
    input lam_ready_t intake_issue_ready,
    input logic       lock_issue_route_valid,
    input lam_owner_t lock_issue_route,
    input logic       lock_release_route_valid,
    input lam_owner_t lock_release_route,
    input logic       miss_issue_ready_valid,
    input lam_ready_t miss_issue_ready,

    // error slots
    input  logic          intake_issue_err_valid,
    input  lam_err_slot_t intake_issue_err,
    output logic          issue_intake_err_space,

    // memory read returns
    input logic         mreq_lcache_ret_valid,
    input lam_mrd_ret_t mreq_lcache_ret,

    // evictions and refills
    input  logic         miss_issue_evict_valid,
    input  lam_evict_t   miss_issue_evict,
    output logic         issue_miss_evict_pop,
    output logic         issue_miss_fill_valid,
    output lam_fill_ar_t issue_miss_fill,
    input  logic         miss_issue_fill_space,

    // write slots
    input  logic                           mreq_lcache_wr_can_req,
    input  logic                           mreq_lcache_wr_can_wb,
    input  logic           [WR_SLOT_W-1:0] mreq_lcache_wr_slot,
    output logic                           lcache_mreq_wr_alloc_valid,
    output lam_mwr_alloc_t                 lcache_mreq_wr_alloc,

    // cache entry state
    output logic            [CACHE_IDX_W-1:0] issue_tag_entry,
    input  lam_tag_info_t                     tag_issue_info,
    output logic            [CACHE_IDX_W-1:0] issue_tag_evict_entry,
    input  logic                              tag_issue_evict_poison,
    output logic                              issue_tag_update_valid,
    output lam_tag_update_t                   issue_tag_update,

    // posting hosts of cache entries
    output logic                             issue_tag_hosts_valid,
    output lam_tag_hosts_t                   issue_tag_hosts,
    input  logic           [  NUM_HOSTS-1:0] tag_issue_evict_hosts,
    output logic           [CACHE_IDX_W-1:0] issue_tag_walk_entry,
    input  logic           [  NUM_HOSTS-1:0] tag_issue_walk_hosts,

    // lock table
    output logic [ LOCK_IDX_W-1:0] issue_lock_line_lock,
    input  logic [LINE_ADDR_W-1:0] lock_issue_line,
    output logic                   issue_lock_final_valid,
    output logic [ LOCK_IDX_W-1:0] issue_lock_final_lock,
    output logic                   issue_lock_final_fill,
    output logic [CACHE_IDX_W-1:0] issue_lock_final_entry,

    // request buffer
    output logic [RBUF_IDX_W-1:0] issue_rbuf_host_idx,
    input  logic [    HOST_W-1:0] rbuf_issue_host,
    output logic                  issue_rbuf_hold_valid,
    output logic [RBUF_IDX_W-1:0] issue_rbuf_hold_idx,

    // four-stage producers in D1 to D3
    input logic [2:0]                  pipe_issue_fp_valid,
    input logic [2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry,

    // flush walk writebacks and completions
    input  logic            flush_issue_valid,
    input  lam_flush_slot_t flush_issue,
    input  logic            flush_issue_urgent,
    output logic            issue_flush_take,

    // slot issued
    output logic                   issue_pipe_valid,
    output lam_slot_t              issue_pipe_slot,
    output logic      [DATA_W-1:0] issue_pipe_data
);

  localparam int unsigned ERR_DEPTH = 16;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  // Intake takes a request only while this many error slots or fewer wait,
  // which leaves room for every request in the intake stages.
  localparam int unsigned ERR_ROOM = ERR_DEPTH / 2;
  localparam int unsigned WAIT_STAGES = 4;  // cycles from a four-stage producer to its consumer
  localparam int unsigned PASS_MAX = 3;  // cycles in a row that the FIFO head may give way
  localparam int unsigned WRITE_PORTS = 4;  // arrival ports that can carry a request write

  // Request write waiting for a write slot. It reads no cache entry, so the
  // entry fields of its owner are dropped.
  typedef struct packed {
    logic                  poison_wb;
    logic [LOCK_IDX_W-1:0] lock;
    logic [RBUF_IDX_W-1:0] rbuf;
    lam_kind_t             kind;
  } lam_write_wait_t;

  // READY FIFO
  // Port 1 carries the successor of a final slot issued here, or this
  // stage's own push back of a head that cannot issue yet. The two never
  // happen in one cycle. Port 4 takes an owner leaving the spacing wait
  // line without issuing. Request writes (WRITE misses and poison rewrites)
  // arriving on ports 0 to 3 go to the write queue instead.
  logic [4:0] ready_push;
  lam_ready_t [4:0] ready_push_data;
  logic [4:0] fifo_push;
  logic [WRITE_PORTS-1:0] write_push;
  lam_write_wait_t [WRITE_PORTS-1:0] write_push_data;
  logic own_push;
  lam_ready_t own_push_data;
  logic fifo_valid;
  lam_ready_t fifo_head;
  logic ready_valid;
  lam_ready_t ready_head;
  logic ready_pop;
  logic [$clog2(LOCK_ENTRIES+2)-1:0] unused_ready_count;

  logic issue_route_ready;
  logic release_route_ready;
  logic successor_spaced;
  logic wait_push;
  lam_ready_t wait_push_data;
  logic [WAIT_STAGES-1:0] wait_valid_q;
  lam_ready_t [WAIT_STAGES-1:0] wait_q;
  logic wait_take_q;
  logic wait_leave;
  logic [1:0] passed_q;
  logic [1:0] passed_next;

  assign issue_route_ready = to_ready(lock_issue_route.cached, lock_issue_route.kind.cls);
  assign release_route_ready = to_ready(lock_release_route.cached, lock_release_route.kind.cls);

  assign ready_push[0] = intake_issue_ready_valid;
  assign ready_push_data[0] = intake_issue_ready;
  assign ready_push[1] = own_push
      || (lock_issue_route_valid && issue_route_ready && !successor_spaced);
  assign ready_push_data[1] = own_push ? own_push_data : '{
          poison_wb: 1'b0,
          owner: lock_issue_route
      };
  assign ready_push[2] = lock_release_route_valid && release_route_ready;
  assign ready_push_data[2] = '{poison_wb: 1'b0, owner: lock_release_route};
  assign ready_push[3] = miss_issue_ready_valid;
  assign ready_push_data[3] = miss_issue_ready;
  assign ready_push[4] = wait_leave;
  assign ready_push_data[4] = wait_q[WAIT_STAGES-1];

  for (genvar port = 0; port < 5; port++) begin : gen_route
    logic request_write;
    assign request_write = ready_push_data[port].poison_wb || !ready_push_data[port].owner.cached;
    if (port < WRITE_PORTS) begin : gen_write
      assign fifo_push[port] = ready_push[port] && !request_write;
      assign write_push[port] = ready_push[port] && request_write;
      assign write_push_data[port] = '{
              poison_wb: ready_push_data[port].poison_wb,
              lock: ready_push_data[port].owner.lock,
              rbuf: ready_push_data[port].owner.rbuf,
              kind: ready_push_data[port].owner.kind
          };
    end else begin : gen_cached
      // Only cached owners pass through the wait line.
      logic unused_request_write;
      assign unused_request_write = request_write;
      assign fifo_push[port] = ready_push[port];
    end
  end

  lam_lock_mfifo #(
      .WIDTH($bits(lam_ready_t)),
      .DEPTH(LOCK_ENTRIES),
      .PORTS(5),
      .INIT_INDEX(1'b0)
  ) ready_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_data (ready_push_data),
      .out_valid (fifo_valid),
      .out_data  (fifo_head),
      .pop       (ready_pop),
      .count     (unused_ready_count)
  );

  // WRITE QUEUE
  // A request write waits here, outside the ready FIFO, until a request
  // write slot is free, so that it never reaches the FIFO head unable to
  // issue. Every lock entry can be a request write at once, so the queue is
  // as deep as the ready FIFO.
  logic write_valid;
  lam_write_wait_t write_head;
  logic write_pop;
  logic [$clog2(LOCK_ENTRIES+2)-1:0] unused_write_count;

  lam_lock_mfifo #(
      .WIDTH($bits(lam_write_wait_t)),
      .DEPTH(LOCK_ENTRIES),
      .PORTS(WRITE_PORTS),
      .INIT_INDEX(1'b0)
  ) write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_data (write_push_data),
      .out_valid (write_valid),
      .out_data  (write_head),
      .pop       (write_pop),
      .count     (unused_write_count)
  );

  // ERROR SLOTS
  logic err_valid;
  lam_err_slot_t err_head;
  logic err_pop;
  logic [ERR_COUNT_W-1:0] err_count;
  logic unused_err_ready;

  lam_fifo #(
      .WIDTH($bits(lam_err_slot_t)),
      .DEPTH(ERR_DEPTH),
      .FALL_THROUGH(1'b0)
  ) err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (intake_issue_err_valid),
      .in_ready (unused_err_ready),
      .in_data  (intake_issue_err),
      .out_valid(err_valid),
      .out_ready(err_pop),
      .out_data (err_head),
      .count    (err_count)
  );

  assign issue_intake_err_space = (err_count <= ERR_COUNT_W'(ERR_ROOM));

  // READ RETURN REGISTER
  logic ret_valid_q;
  lam_mrd_ret_t ret_q;
  lam_rd_ctx_t ret_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= mreq_lcache_ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mreq_lcache_ret_valid) begin
      ret_q <= mreq_lcache_ret;
    end
  end

  assign ret_ctx = lam_rd_ctx_t'(ret_q.ctx[$bits(lam_rd_ctx_t)-1:0]);

  // SPACING
  // A slot on an entry waits while a four-stage producer of that entry is
  // in D1 to D3, so that it takes the producer's result from D6 onward.
  function automatic logic spaced(logic [2:0] busy, logic [2:0][CACHE_IDX_W-1:0] busy_entry,
                                  logic [CACHE_IDX_W-1:0] entry);
    logic clear;
    clear = 1'b1;
    for (int stage = 0; stage < 3; stage++) begin
      if (busy[stage] && (busy_entry[stage] == entry)) begin
        clear = 1'b0;
      end
    end
    return clear;
  endfunction

  // POISON REWRITE HOLD
  // A poison rewrite writes the line that its return slot stores in the
  // request RAM at D7. Every rewrite waits while a failed READ return is in
  // D1 to D6, so that the rewrite's own D1 read comes after that store.
  logic       read_ret_failed;
  logic [4:0] rewrite_wait_q;
  logic       rewrite_hold_q;

  assign read_ret_failed = ret_valid_q && (ret_ctx.kind == RD_READ) && ret_q.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_wait_q <= '0;
      rewrite_hold_q <= 1'b0;
    end else begin
      rewrite_wait_q <= {rewrite_wait_q[3:0], read_ret_failed};
      rewrite_hold_q <= read_ret_failed || (rewrite_wait_q != '0);
    end
  end

  // CANDIDATES
  // The write queue head is offered only when it can issue, and it takes
  // turns with the FIFO head. Its offer depends on flops alone, which keeps
  // the select in front of the cache-state read short.
  logic write_can_issue;
  logic write_turn_q;
  logic write_take;
  lam_ready_t write_ready;

  assign write_can_issue = write_valid && mreq_lcache_wr_can_req
      && !(write_head.poison_wb && rewrite_hold_q);
  assign write_take = !wait_take_q && write_can_issue && (write_turn_q || !fifo_valid);
  assign write_ready = '{
          poison_wb: write_head.poison_wb,
          owner: '{
              lock: write_head.lock,
              rbuf: write_head.rbuf,
              kind: write_head.kind,
              cached: 1'b0,
              entry: '0
          }
      };

  always_comb begin
    ready_head = fifo_head;
    if (wait_take_q) begin
      ready_head = wait_q[WAIT_STAGES-1];
    end else if (write_take) begin
      ready_head = write_ready;
    end
  end

  assign ready_valid = fifo_valid || wait_take_q || write_take;

  lam_evict_t evict;
  lam_owner_t head;
  logic evict_spaced;
  logic head_spaced;
  logic evict_ok;
  logic head_fold;
  logic head_ok;

  assign evict = miss_issue_evict;
  assign head = ready_head.owner;
  assign issue_tag_entry = head.entry;
  assign issue_tag_evict_entry = evict.entry;
  assign issue_lock_line_lock = head.lock;

  // A read return never waits, so in its cycle the host lookup serves the
  // fill instead of the ready head.
  assign issue_rbuf_host_idx = ret_valid_q ? ret_ctx.rbuf : head.rbuf;

  assign evict_spaced = spaced(pipe_issue_fp_valid, pipe_issue_fp_entry, evict.entry);
  assign head_spaced = spaced(pipe_issue_fp_valid, pipe_issue_fp_entry, head.entry);
  assign evict_ok = miss_issue_evict_valid && evict_spaced && mreq_lcache_wr_can_wb
      && miss_issue_fill_space;

  // An accumulating line is folded before any access other than a posted
  // add of its own format.
  assign head_fold = head.cached && (tag_issue_info.state == CS_ACCUM)
      && (head.kind.acc != tag_issue_info.fmt);

  // A walk writeback folds an accumulating line, and writes the line back to
  // its entry, which stays cached as Clean. It waits behind a fold in flight
  // like any slot on the entry.
  lam_flush_slot_t flush;
  logic flush_fold;
  logic flush_spaced;
  logic flush_ok;

  assign flush = flush_issue;
  assign flush_fold = (flush.info.state == CS_ACCUM);
  assign flush_spaced = spaced(pipe_issue_fp_valid, pipe_issue_fp_entry, flush.entry);
  assign issue_tag_walk_entry = flush.entry;
  assign flush_ok = flush_issue_valid && (flush.done || (flush_spaced && mreq_lcache_wr_can_wb));

  // A poison rewrite holds its line's lock, so it waits for a request slot
  // like a WRITE miss and leaves the reserved slots to evictions.
  always_comb begin
    if (ready_head.poison_wb) begin
      head_ok = mreq_lcache_wr_can_req && !rewrite_hold_q;
    end else if (!head.cached) begin
      head_ok = mreq_lcache_wr_can_req;
    end else begin
      head_ok = head_spaced;
    end
  end

  // SELECTION
  // Read returns never wait. Evictions come next, then error slots and
  // ready owners in turn, and flush slots take the cycles left. A ready
  // head that cannot issue goes to the back of the FIFO so that it does
  // not block other lines. A flush slot that has waited long enough goes
  // ahead of all but a read return.
  logic prefer_err_q;
  logic sel_ret;
  logic sel_flush_share;
  logic sel_evict;
  logic sel_err;
  logic consider_ready;
  logic sel_ready;
  logic rotate;
  logic sel_flush;

  assign sel_ret = ret_valid_q;
  assign sel_flush_share = !sel_ret && flush_ok && flush_issue_urgent;
  assign sel_evict = !sel_ret && !sel_flush_share && evict_ok;
  assign sel_err = !sel_ret && !sel_flush_share && !sel_evict && err_valid
      && (prefer_err_q || !ready_valid);
  assign consider_ready = !sel_ret && !sel_flush_share && !sel_evict && !sel_err && ready_valid;
  assign sel_ready = consider_ready && head_ok;
  assign rotate = consider_ready && !head_ok;
  assign sel_flush = sel_flush_share
      || (flush_ok && !sel_ret && !sel_evict && !sel_err && !sel_ready);

  assign issue_flush_take = sel_flush;

  assign err_pop = sel_err;
  assign ready_pop = consider_ready && !wait_take_q && !write_take;
  assign write_pop = consider_ready && write_take;
  assign issue_miss_evict_pop = sel_evict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_err_q <= 1'b0;
    end else if (sel_err || consider_ready) begin
      prefer_err_q <= !sel_err;
    end
  end

  // The write queue and the FIFO head alternate while both could go.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else if (consider_ready && !wait_take_q && write_can_issue && fifo_valid) begin
      write_turn_q <= !write_take;
    end
  end

  // SPACING WAIT LINE
  // An owner that D0 knows to be spaced waits here instead of meeting the
  // FIFO head while its entry is busy: the successor handed over at a
  // four-stage final slot, and the owner of a fold slot. Four cycles after
  // its producer it is offered to D0 ahead of the FIFO head, and if it does
  // not issue then it joins the FIFO. The choice is registered so that it
  // adds only a 2:1 select in front of the cache-state read. To keep the
  // FIFO moving, its head gives way for at most PASS_MAX cycles in a row.
  assign wait_push = (lock_issue_route_valid && issue_route_ready && successor_spaced)
      || (sel_ready && head_fold);
  assign wait_push_data = (sel_ready && head_fold) ? ready_head : '{
          poison_wb: 1'b0,
          owner: lock_issue_route
      };
  assign wait_leave = wait_valid_q[WAIT_STAGES-1] && !(wait_take_q && sel_ready);

  always_comb begin
    passed_next = '0;
    if (wait_take_q && fifo_valid) begin
      passed_next = passed_q + 1'b1;
    end else if (wait_take_q) begin
      passed_next = passed_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_take_q  <= 1'b0;
      passed_q     <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[WAIT_STAGES-2:0], wait_push};
      wait_take_q  <= wait_valid_q[WAIT_STAGES-2] && (passed_next < 2'(PASS_MAX));
      passed_q     <= passed_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_q[0] <= wait_push_data;
    end
    for (int stage = 1; stage < WAIT_STAGES; stage++) begin
      if (wait_valid_q[stage-1]) begin
        wait_q[stage] <= wait_q[stage-1];
      end
    end
  end

  // SLOT
  lam_slot_t slot;
  logic slot_valid;
  logic ret_poisoned;
  logic op_no_update;
  lam_cstate_e op_state;
  logic op_poison;
  lam_wr_ctx_t wr_ctx;
  logic [NUM_HOSTS-1:0] posting_host;

  assign posting_host = NUM_HOSTS'(1) << rbuf_issue_host;
  assign ret_poisoned = ret_q.err || ret_q.poison;
  assign op_no_update = tag_issue_info.poison
      && ((head.kind.cls == CL_FETCH) || (head.kind.cls == CL_POSTED));

  // State left by an owner's slot on a plain or accumulating line
  always_comb begin
    op_state  = tag_issue_info.state;
    op_poison = tag_issue_info.poison;
    unique case (head.kind.cls)
      CL_WRITE: begin
        op_state  = CS_DIRTY;
        op_poison = head.kind.poison || (tag_issue_info.poison && !head.kind.full);
      end
      CL_FETCH, CL_POSTED: begin
        if (!op_no_update) begin
          op_state = (head.kind.acc != ACC_NONE) ? CS_ACCUM : CS_DIRTY;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    slot = '0;
    slot_valid = 1'b0;
    successor_spaced = 1'b0;
    own_push = 1'b0;
    own_push_data = fifo_head;
    issue_tag_update_valid = 1'b0;
    issue_tag_update = '{
        entry: head.entry,
        state: op_state,
        fmt: head.kind.acc,
        poison: op_poison,
        retag: 1'b0,
        line: '0
    };
    issue_tag_hosts_valid = 1'b0;
    issue_tag_hosts = '{entry: head.entry, clear: 1'b0, set: posting_host};
    issue_lock_final_valid = 1'b0;
    issue_lock_final_lock = head.lock;
    issue_lock_final_fill = 1'b0;
    issue_lock_final_entry = ret_ctx.entry;
    issue_rbuf_hold_valid = 1'b0;
    issue_rbuf_hold_idx = ret_ctx.rbuf;
    issue_miss_fill_valid = 1'b0;
    issue_miss_fill = '{
        line: evict.fill_line,
        ctx: '{
            kind: RD_FILL,
            lock: evict.fill_lock,
            rbuf: evict.fill_rbuf,
            entry: evict.entry,
            req_kind: evict.fill_kind
        }
    };
    wr_ctx = '{kind: WR_POISON, lock: head.lock, rbuf: head.rbuf, slot: mreq_lcache_wr_slot};
    lcache_mreq_wr_alloc_valid = 1'b0;
    lcache_mreq_wr_alloc = '{
        writeback: 1'b1,
        locked: 1'b0,
        hosts: '0,
        host: rbuf_issue_host,
        line: lock_issue_line,
        ctx: WR_CTX_W'(wr_ctx)
    };
    slot.wr_slot = mreq_lcache_wr_slot;

    if (sel_ret) begin
      // READ data or refill from memory
      slot_valid = 1'b1;
      slot.rbuf = ret_ctx.rbuf;
      slot.req_kind = ret_ctx.req_kind;
      slot.poison = ret_poisoned;
      slot.mem_err = ret_q.err;
      issue_lock_final_lock = ret_ctx.lock;
      if (ret_ctx.kind == RD_READ) begin
        // A READ answered with an error keeps its lock for the poison
        // rewrite, which waits for a write slot in the write queue.
        slot.kind = SLOT_READ_RET;
        if (ret_q.err) begin
          own_push = 1'b1;
          own_push_data = '{
              poison_wb: 1'b1,
              owner: '{
                  lock: ret_ctx.lock,
                  rbuf: ret_ctx.rbuf,
                  kind: ret_ctx.req_kind,
                  cached: 1'b0,
                  entry: '0
              }
          };
          issue_rbuf_hold_valid = 1'b1;
        end else begin
          issue_lock_final_valid = 1'b1;
        end
      end else begin
        slot.kind = SLOT_FILL;
        slot.entry = ret_ctx.entry;
        slot.writes_entry = 1'b1;
        slot.four_stage = ret_ctx.req_kind.four_stage;
        successor_spaced = ret_ctx.req_kind.four_stage;
        slot.fmt = ret_ctx.req_kind.acc;
        slot.no_update = ret_poisoned;
        issue_tag_update_valid = 1'b1;
        issue_tag_update.entry = ret_ctx.entry;
        issue_tag_update.state = (!ret_poisoned && (ret_ctx.req_kind.acc != ACC_NONE))
            ? CS_ACCUM : CS_DIRTY;
        issue_tag_update.fmt = ret_ctx.req_kind.acc;
        issue_tag_update.poison = ret_poisoned;
        issue_lock_final_valid = 1'b1;
        issue_lock_final_fill = 1'b1;
        issue_tag_hosts_valid = 1'b1;
        issue_tag_hosts = '{
            entry: ret_ctx.entry,
            clear: 1'b1,
            set: (ret_ctx.req_kind.cls == CL_POSTED) ? posting_host : '0
        };
      end
    end else if (sel_evict) begin
      // Writeback, folded first if the victim was accumulating
      slot_valid = 1'b1;
      slot.kind = SLOT_EVICT;
      slot.entry = evict.entry;
      slot.reads_entry = 1'b1;
      slot.four_stage = evict.fold;
      slot.fold = evict.fold;
      slot.fmt = evict.fmt;
      slot.poison = tag_issue_evict_poison;
      slot.line = evict.victim_line;
      lcache_mreq_wr_alloc_valid = 1'b1;
      lcache_mreq_wr_alloc.hosts = tag_issue_evict_hosts;
      lcache_mreq_wr_alloc.host = '0;
      lcache_mreq_wr_alloc.line = evict.victim_line;
      wr_ctx.kind = WR_EVICTION;
      wr_ctx.lock = evict.fill_lock;
      wr_ctx.rbuf = evict.fill_rbuf;
      lcache_mreq_wr_alloc.ctx = WR_CTX_W'(wr_ctx);
      issue_tag_update_valid = 1'b1;
      issue_tag_update = '{
          entry: evict.entry,
          state: CS_FILLING,
          fmt: ACC_NONE,
          poison: 1'b0,
          retag: 1'b1,
          line: evict.fill_line
      };
      issue_miss_fill_valid = 1'b1;
      issue_tag_hosts_valid = 1'b1;
      issue_tag_hosts = '{entry: evict.entry, clear: 1'b1, set: '0};
    end else if (sel_err) begin
      slot_valid  = 1'b1;
      slot.kind   = SLOT_ERROR;
      slot.rbuf   = err_head.rbuf;
      slot.status = err_head.status;
    end else if (sel_ready) begin
      slot_valid = 1'b1;
      slot.rbuf = head.rbuf;
      slot.req_kind = head.kind;
      if (ready_head.poison_wb) begin
        slot.kind = SLOT_POISON_WB;
        slot.poison = 1'b1;
        lcache_mreq_wr_alloc_valid = 1'b1;
        lcache_mreq_wr_alloc.locked = 1'b1;
      end else if (!head.cached) begin
        slot.kind = SLOT_WRITE_MISS;
        slot.poison = head.kind.poison;
        lcache_mreq_wr_alloc_valid = 1'b1;
        lcache_mreq_wr_alloc.writeback = 1'b0;
        lcache_mreq_wr_alloc.locked = 1'b1;
        wr_ctx.kind = WR_REQUEST;
        lcache_mreq_wr_alloc.ctx = WR_CTX_W'(wr_ctx);
      end else if (head_fold) begin
        // The owner waits out its line's fold in the wait line.
        slot.kind = SLOT_FOLD;
        slot.entry = head.entry;
        slot.reads_entry = 1'b1;
        slot.writes_entry = 1'b1;
        slot.four_stage = 1'b1;
        slot.fold = 1'b1;
        slot.fmt = tag_issue_info.fmt;
        slot.poison = tag_issue_info.poison;
        issue_tag_update_valid = 1'b1;
        issue_tag_update.state = CS_FOLDING;
        issue_tag_update.fmt = tag_issue_info.fmt;
        issue_tag_update.poison = tag_issue_info.poison;
      end else begin
        slot.kind = SLOT_OP;
        slot.entry = head.entry;
        slot.reads_entry = 1'b1;
        slot.writes_entry = 1'b1;
        slot.four_stage = head.kind.four_stage;
        successor_spaced = head.kind.four_stage;
        slot.fmt = head.kind.acc;
        slot.acc = (tag_issue_info.state == CS_ACCUM);
        slot.poison = tag_issue_info.poison;
        slot.no_update = op_no_update;
        issue_tag_update_valid = (head.kind.cls != CL_READ) && !op_no_update;
        issue_tag_hosts_valid = (head.kind.cls == CL_POSTED);
        issue_lock_final_valid = 1'b1;
      end
    end else if (sel_flush) begin
      slot_valid = 1'b1;
      slot.rbuf  = flush.rbuf;
      if (flush.done) begin
        slot.kind   = SLOT_FLUSH;
        slot.status = flush.status;
        slot.flags  = flush.flags;
      end else begin
        slot.kind = SLOT_FLUSH_WB;
        slot.entry = flush.entry;
        slot.reads_entry = 1'b1;
        slot.writes_entry = 1'b1;
        slot.four_stage = flush_fold;
        slot.fold = flush_fold;
        slot.fmt = flush.info.fmt;
        slot.poison = flush.info.poison;
        slot.line = flush.line;
        lcache_mreq_wr_alloc_valid = 1'b1;
        lcache_mreq_wr_alloc.hosts = tag_issue_walk_hosts;
        lcache_mreq_wr_alloc.host = flush.host;
        lcache_mreq_wr_alloc.line = flush.line;
        wr_ctx.kind = WR_FLUSH;
        wr_ctx.lock = '0;
        wr_ctx.rbuf = flush.rbuf;
        lcache_mreq_wr_alloc.ctx = WR_CTX_W'(wr_ctx);
        issue_tag_update_valid = 1'b1;
        issue_tag_update = '{
            entry: flush.entry,
            state: CS_CLEAN,
            fmt: ACC_NONE,
            poison: flush.info.poison,
            retag: 1'b0,
            line: '0
        };
        issue_tag_hosts_valid = 1'b1;
        issue_tag_hosts = '{entry: flush.entry, clear: 1'b1, set: '0};
      end
    end
    if (rotate && !wait_take_q && !write_take) begin
      own_push = 1'b1;
    end
  end

  assign issue_pipe_valid = slot_valid;
  assign issue_pipe_slot  = slot;
  assign issue_pipe_data  = ret_q.data;

endmodule
