// Issue stage D0 of the data pipeline: slot choice, spacing and state changes.
module lam_lcache_issue
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_PAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // owners ready to issue
    input logic       intake_issue_ready_valid,
    input lam_ready_t intake_issue_ready,
    input logic       lock_issue_route_valid,
    input lam_owner_t lock_issue_route,
    input logic       lock_release_route_valid,
    input lam_owner_t lock_release_route,
    input logic       lock_release_route_blocked,
    input logic       miss_issue_ready_valid,
    input lam_ready_t miss_issue_ready,
    input logic       park_issue_ready_valid,
    input lam_owner_t park_issue_ready,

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
    output logic                   issue_lock_final_evict,

    // holder masks of READ_S and EVICT
    output logic [LOCK_IDX_W-1:0] issue_lock_grant_lock,
    output logic [    HOST_W-1:0] issue_lock_grant_host,
    input  logic                  lock_issue_grantable,
    output logic                  issue_lock_holder_valid,
    output logic                  issue_lock_holder_add,
    output logic [LOCK_IDX_W-1:0] issue_lock_holder_lock,
    output logic [    HOST_W-1:0] issue_lock_holder_host,

    // request buffer
    output logic [RBUF_IDX_W-1:0] issue_rbuf_host_idx,
    input  logic [    HOST_W-1:0] rbuf_issue_host,
    output logic                  issue_rbuf_hold_valid,
    output logic [RBUF_IDX_W-1:0] issue_rbuf_hold_idx,

    // pair control of the request read with the host, and of the error slot
    input  logic                           rbuf_issue_pair,
    input  logic          [PAIR_IDX_W-1:0] rbuf_issue_pair_entry,
    input  logic                           rbuf_issue_decided,
    input  logic                           rbuf_issue_applied,
    input  lam_pair_out_e                  rbuf_issue_pair_out,
    output logic          [RBUF_IDX_W-1:0] issue_rbuf_err_idx,
    input  logic                           rbuf_issue_err_pair,
    input  logic          [PAIR_IDX_W-1:0] rbuf_issue_err_pair_entry,

    // probe issued, its owner parked until the pair is decided
    output logic                        issue_park_valid,
    output logic       [PAIR_IDX_W-1:0] issue_park_entry,
    output lam_owner_t                  issue_park_owner,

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

  // OWNERS
  logic          ret_valid;
  lam_mrd_ret_t  ret;
  lam_rd_ctx_t   ret_ctx;
  logic          err_valid;
  lam_err_slot_t err_head;
  logic          ready_valid;
  lam_ready_t    ready_head;
  logic          rewrite_hold;
  logic          sel_err;
  logic          consider_ready;
  logic          head_ok;
  logic          head_fold;
  logic          successor_spaced;

  lam_lcache_ready u_ready (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .intake_issue_ready_valid    (intake_issue_ready_valid),
      .intake_issue_ready          (intake_issue_ready),
      .lock_issue_route_valid      (lock_issue_route_valid),
      .lock_issue_route            (lock_issue_route),
      .lock_release_route_valid    (lock_release_route_valid),
      .lock_release_route          (lock_release_route),
      .lock_release_route_blocked  (lock_release_route_blocked),
      .miss_issue_ready_valid      (miss_issue_ready_valid),
      .miss_issue_ready            (miss_issue_ready),
      .park_issue_ready_valid      (park_issue_ready_valid),
      .park_issue_ready            (park_issue_ready),
      .intake_issue_err_valid      (intake_issue_err_valid),
      .intake_issue_err            (intake_issue_err),
      .issue_intake_err_space      (issue_intake_err_space),
      .mreq_lcache_ret_valid       (mreq_lcache_ret_valid),
      .mreq_lcache_ret             (mreq_lcache_ret),
      .mreq_lcache_wr_can_req      (mreq_lcache_wr_can_req),
      .ready_issue_ret_valid       (ret_valid),
      .ready_issue_ret             (ret),
      .ready_issue_err_valid       (err_valid),
      .ready_issue_err             (err_head),
      .ready_issue_owner_valid     (ready_valid),
      .ready_issue_owner           (ready_head),
      .ready_issue_rewrite_hold    (rewrite_hold),
      .issue_ready_err_pop         (sel_err),
      .issue_ready_owner_take      (consider_ready),
      .issue_ready_owner_ok        (head_ok),
      .issue_ready_owner_fold      (head_fold),
      .issue_ready_successor_spaced(successor_spaced)
  );

  assign ret_ctx = lam_rd_ctx_t'(ret.ctx[$bits(lam_rd_ctx_t)-1:0]);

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

  // CANDIDATES
  lam_evict_t evict;
  lam_owner_t head;
  logic evict_spaced;
  logic head_spaced;
  logic evict_ok;

  assign evict = miss_issue_evict;
  assign head = ready_head.owner;
  assign issue_tag_entry = head.entry;
  assign issue_tag_evict_entry = evict.entry;
  assign issue_lock_line_lock = head.lock;

  // A read return never waits, so in its cycle the host lookup serves the
  // fill instead of the ready head.
  assign issue_rbuf_host_idx = ret_valid ? ret_ctx.rbuf : head.rbuf;

  assign evict_spaced = spaced(pipe_issue_fp_valid, pipe_issue_fp_entry, evict.entry);
  assign head_spaced = spaced(pipe_issue_fp_valid, pipe_issue_fp_entry, head.entry);
  assign evict_ok = miss_issue_evict_valid && evict_spaced && mreq_lcache_wr_can_wb
      && miss_issue_fill_space;

  // PAIR HALVES
  // A WRITE or fetching half probes its line first, and issues its final
  // slot once the park unit has marked it decided. The pair control is read
  // with the host, for the read return or else the ready head.
  logic pair_ctl;
  logic head_pair;
  logic head_final;
  logic head_answer;
  logic ret_pair;

  assign pair_ctl = LAM_PAIR && rbuf_issue_pair;
  assign head_pair = LAM_PAIR && head.kind.pair;
  assign head_final = !head_pair || rbuf_issue_decided;
  assign head_answer = head_pair && rbuf_issue_decided && !rbuf_issue_applied;
  assign ret_pair = LAM_PAIR && ret_ctx.req_kind.pair;
  assign issue_rbuf_err_idx = err_head.rbuf;

  // An accumulating line is folded before any access other than a posted
  // add of its own format. An EVICT does not look at its line.
  logic head_evict;

  assign head_evict = (head.kind.cls == CL_EVICT);

  // Without a read return a final slot at D0 is the ready head's, so its
  // kind is known from the head alone, ahead of the slot choice. The lock
  // table's handoff wait takes it at its very end.
  assign issue_lock_final_evict = !ret_valid && head_evict;
  assign head_fold = head.cached && !head_evict && (tag_issue_info.state == CS_ACCUM)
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
      head_ok = mreq_lcache_wr_can_req && !rewrite_hold;
    end else if (head_evict) begin
      head_ok = 1'b1;
    end else if (!head.cached) begin
      head_ok = head_pair || mreq_lcache_wr_can_req;
    end else begin
      head_ok = head_spaced;
    end
  end

  // SELECTION
  // Read returns never wait. Evictions come next, then error slots and
  // ready owners in turn, and flush slots take the cycles left. A ready
  // head that cannot issue is handed back to the owner queues. A flush slot
  // that has waited long enough goes ahead of all but a read return.
  logic prefer_err_q;
  logic sel_ret;
  logic sel_flush_share;
  logic sel_evict;
  logic sel_ready;
  logic sel_flush;

  assign sel_ret = ret_valid;
  assign sel_flush_share = !sel_ret && flush_ok && flush_issue_urgent;
  assign sel_evict = !sel_ret && !sel_flush_share && evict_ok;
  assign sel_err = !sel_ret && !sel_flush_share && !sel_evict && err_valid
      && (prefer_err_q || !ready_valid);
  assign consider_ready = !sel_ret && !sel_flush_share && !sel_evict && !sel_err && ready_valid;
  assign sel_ready = consider_ready && head_ok;
  assign sel_flush = sel_flush_share
      || (flush_ok && !sel_ret && !sel_evict && !sel_err && !sel_ready);

  assign issue_flush_take = sel_flush;
  assign issue_miss_evict_pop = sel_evict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_err_q <= 1'b0;
    end else if (sel_err || consider_ready) begin
      prefer_err_q <= !sel_err;
    end
  end

  // SLOT
  lam_slot_t slot;
  logic slot_valid;
  logic ret_poisoned;
  logic op_poisoned;
  logic op_no_update;
  lam_cstate_e op_state;
  logic op_poison;
  lam_wr_ctx_t wr_ctx;
  logic [NUM_HOSTS-1:0] posting_host;

  assign posting_host = NUM_HOSTS'(1) << rbuf_issue_host;

  // READ_S GRANT
  // The entry's hit flag and the host's mark are read for the read return,
  // or else for the ready head, in parallel with the slot choice. A READ_S
  // miss is granted at its return slot whatever the return's status.
  logic grantable;
  logic ret_granted;
  logic head_granted;

  assign issue_lock_grant_lock = ret_valid ? ret_ctx.lock : head.lock;
  assign issue_lock_grant_host = rbuf_issue_host;
  assign grantable = lock_issue_grantable;
  assign ret_granted = grantable && (ret_ctx.req_kind.cls == CL_READ_S);
  assign head_granted = grantable && (head.kind.cls == CL_READ_S);
  assign ret_poisoned = ret.err || ret.poison;
  assign op_poisoned = tag_issue_info.poison
      && ((head.kind.cls == CL_FETCH) || (head.kind.cls == CL_POSTED));

  // The final slot of an applied pair always writes its result.
  assign op_no_update = op_poisoned && !head_pair;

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
    issue_lock_holder_valid = 1'b0;
    issue_lock_holder_add = 1'b1;
    issue_lock_holder_lock = issue_lock_grant_lock;
    issue_lock_holder_host = rbuf_issue_host;
    issue_park_valid = 1'b0;
    issue_park_entry = rbuf_issue_pair_entry;
    issue_park_owner = head;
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
      slot.mem_err = ret.err;
      slot.pair = pair_ctl;
      slot.pair_entry = rbuf_issue_pair_entry;
      issue_lock_final_lock = ret_ctx.lock;
      if (ret_ctx.kind == RD_READ) begin
        // A READ answered with an error keeps its lock and its request
        // buffer entry for the poison rewrite.
        slot.kind = SLOT_READ_RET;
        slot.grant = ret_granted;
        slot.applied = pair_ctl;
        issue_lock_holder_valid = ret_granted;
        if (ret.err) begin
          issue_rbuf_hold_valid = 1'b1;
        end else begin
          issue_lock_final_valid = 1'b1;
        end
      end else if (ret_pair) begin
        // The fill of a pair half installs its line in a probe. The half
        // keeps its lock and its pinned way until its final slot.
        slot.kind = SLOT_READ_RET;
        slot.probe = 1'b1;
        slot.entry = ret_ctx.entry;
        slot.writes_entry = 1'b1;
        slot.no_update = ret_poisoned;
        issue_tag_update_valid = 1'b1;
        issue_tag_update.entry = ret_ctx.entry;
        issue_tag_update.state = CS_DIRTY;
        issue_tag_update.fmt = ACC_NONE;
        issue_tag_update.poison = ret_poisoned;
        issue_tag_hosts_valid = 1'b1;
        issue_tag_hosts = '{entry: ret_ctx.entry, clear: 1'b1, set: '0};
        issue_park_valid = 1'b1;
        issue_park_owner = '{
            lock: ret_ctx.lock,
            rbuf: ret_ctx.rbuf,
            kind: ret_ctx.req_kind,
            cached: 1'b1,
            entry: ret_ctx.entry
        };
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
      slot_valid = 1'b1;
      slot.kind = SLOT_ERROR;
      slot.rbuf = err_head.rbuf;
      slot.status = err_head.status;
      slot.pair = LAM_PAIR && rbuf_issue_err_pair;
      slot.pair_entry = rbuf_issue_err_pair_entry;
    end else if (sel_ready) begin
      slot_valid = 1'b1;
      slot.rbuf = head.rbuf;
      slot.req_kind = head.kind;
      if (ready_head.poison_wb) begin
        slot.kind = SLOT_POISON_WB;
        slot.poison = 1'b1;
        lcache_mreq_wr_alloc_valid = 1'b1;
        lcache_mreq_wr_alloc.locked = 1'b1;
      end else if (head_evict) begin
        // The host leaves the holders. No cache entry or memory is read.
        slot.kind = SLOT_DROP;
        issue_lock_final_valid = 1'b1;
        issue_lock_holder_valid = 1'b1;
        issue_lock_holder_add = 1'b0;
      end else if (!head.cached && head_pair) begin
        // A pair half whose way wait ended probes without a line, and once
        // decided only answers.
        slot.kind = SLOT_DROP;
        slot.pair = 1'b1;
        slot.pair_entry = rbuf_issue_pair_entry;
        slot.probe = !head_final;
        slot.answer = head_final;
        slot.pair_out = rbuf_issue_pair_out;
        issue_lock_final_valid = head_final;
        issue_park_valid = !head_final;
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
        slot.grant = head_granted;
        slot.pair = pair_ctl;
        slot.pair_entry = rbuf_issue_pair_entry;
        slot.applied = pair_ctl && (!head_pair || (rbuf_issue_decided && rbuf_issue_applied));
        issue_tag_update_valid = changes_class(head.kind.cls) && !op_no_update;
        issue_tag_hosts_valid = (head.kind.cls == CL_POSTED);
        issue_lock_final_valid = 1'b1;
        issue_lock_holder_valid = head_granted;
        if (head_pair) begin
          // The fill probe did not tell the lock table that the line is
          // cached, so every final slot of a half does.
          issue_lock_final_fill  = 1'b1;
          issue_lock_final_entry = head.entry;
        end
        // Probes and answers run as single-stage slots, and neither writes
        // a result.
        if (!head_final) begin
          slot.probe = 1'b1;
          slot.four_stage = 1'b0;
          slot.no_update = op_poisoned;
          successor_spaced = 1'b0;
          issue_tag_update_valid = 1'b0;
          issue_lock_final_valid = 1'b0;
          issue_lock_final_fill = 1'b0;
          issue_park_valid = 1'b1;
        end else if (head_answer) begin
          slot.answer = 1'b1;
          slot.pair_out = rbuf_issue_pair_out;
          slot.four_stage = 1'b0;
          successor_spaced = 1'b0;
          slot.no_update = op_poisoned;
          issue_tag_update_valid = 1'b0;
        end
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
  end

  assign issue_pipe_valid = slot_valid;
  assign issue_pipe_slot  = slot;
  assign issue_pipe_data  = ret.data;

endmodule
