// Intake stages of a slice: request checks, extent check, lock and tag lookup.
module lam_intake
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1,
    parameter bit LAM_CAS128 = 1'b1,
    parameter bit LAM_BI = 1'b1,
    parameter bit LAM_PAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // slice arbiter, intake 1
    input  logic           sarb_slice_valid,
    input  lam_slice_req_t sarb_slice_req,
    output logic           slice_sarb_ready,

    // extent table
    output logic                       slice_xtbl_lookup_valid,
    output logic        [EXTENT_W-1:0] slice_xtbl_lookup_extent,
    input  lam_extent_t                xtbl_slice_entry,
    input  logic                       xtbl_slice_busy,

    // request buffer
    input  logic                          rbuf_intake_avail,
    input  logic         [RBUF_IDX_W-1:0] rbuf_intake_idx,
    output logic                          intake_rbuf_alloc,
    output lam_payload_t                  intake_rbuf_payload,
    output logic                          intake_rbuf_pair_valid,
    output logic         [PAIR_IDX_W-1:0] intake_rbuf_pair_entry,

    // lock table, intake 2
    output logic                             intake_lock_valid,
    output logic           [LINE_ADDR_W-1:0] intake_lock_line,
    output lam_lock_rows_t                   intake_lock_rows,
    output logic           [ RBUF_IDX_W-1:0] intake_lock_rbuf,
    output lam_kind_t                        intake_lock_kind,
    input  logic                             lock_intake_stall,
    input  logic                             lock_intake_owner,
    input  logic           [ LOCK_IDX_W-1:0] lock_intake_lock,

    // snoop filter lookup, set at intake 1 and result at intake 2
    output logic                   intake_sfilt_lookup_valid,
    output logic [LINE_ADDR_W-1:0] intake_sfilt_lookup_line,
    input  logic                   sfilt_intake_walk_hold,
    input  logic                   lock_intake_covered,
    input  logic [  NUM_HOSTS-1:0] csr_intake_unresp,

    // reservation, asked at intake 2 and answered at intake 3
    output logic                   intake_sfilt_reserve_valid,
    output logic [ LOCK_IDX_W-1:0] intake_sfilt_reserve_lock,
    input  logic                   sfilt_intake_reserve_done,
    input  logic                   sfilt_intake_reserve_wait,
    input  logic [SFILT_WAY_W-1:0] sfilt_intake_reserve_way,
    output logic                   intake_lock_reserve_valid,
    output logic [ LOCK_IDX_W-1:0] intake_lock_reserve_lock,
    output logic                   intake_lock_reserve_done,
    output logic                   intake_lock_reserve_wait,
    output logic [SFILT_WAY_W-1:0] intake_lock_reserve_way,

    // owner wait, intake 3
    output logic                  intake_lock_owner_valid,
    output logic [LOCK_IDX_W-1:0] intake_lock_owner_lock,
    output lam_link_t             intake_lock_owner_link,
    output logic                  intake_lock_owner_blocked,
    input  logic                  lock_intake_owner_wait,

    // tag lookup, intake 3
    output logic                          intake_tag_valid,
    output logic        [LINE_ADDR_W-1:0] intake_tag_line,
    input  logic                          tag_intake_hit,
    input  logic        [CACHE_IDX_W-1:0] tag_intake_entry,
    input  lam_cstate_e                   tag_intake_state,
    output logic                          intake_tag_pin_valid,
    output logic        [CACHE_IDX_W-1:0] intake_tag_pin_entry,
    output logic                          intake_lock_hint_valid,
    output logic        [ LOCK_IDX_W-1:0] intake_lock_hint_lock,
    output logic        [CACHE_IDX_W-1:0] intake_lock_hint_entry,

    // owners and error slots
    output logic          intake_issue_ready_valid,
    output lam_ready_t    intake_issue_ready,
    output logic          intake_miss_valid,
    output lam_owner_t    intake_miss_owner,
    output logic          intake_issue_err_valid,
    output lam_err_slot_t intake_issue_err,

    // flow control
    input logic issue_intake_err_space,
    input logic pipe_intake_rewrite_next,

    // events and errors
    output logic         intake_evt_request,
    output logic         intake_evt_decode_err,
    output logic         intake_evt_access_err,
    output logic         intake_evt_request_err,
    output logic         intake_evt_lock_full,
    output logic         intake_evt_pair_admitted,
    output logic         intake_err_valid,
    output lam_err_rec_t intake_err
);

  // REQUEST IN THE INTAKE STAGES
  typedef struct packed {
    logic [HOST_W-1:0]      host;
    logic [RBUF_IDX_W-1:0]  rbuf;
    logic [ADDR_W-1:0]      addr;
    lam_kind_t              kind;
    logic [LINE_ADDR_W-1:0] line;
    lam_lock_rows_t         lock_rows;
    logic                   pair_err;     // failed the port's pair checks
    logic                   decode_err;
    logic                   request_err;
    logic                   atomic;
    logic                   flush;
    logic                   ext_held;     // extent entry captured
    lam_extent_t            ext;
  } intake_req_t;

  typedef struct packed {
    logic                   error;
    lam_status_e            status;
    logic [LOCK_IDX_W-1:0]  lock;
    logic [RBUF_IDX_W-1:0]  rbuf;
    lam_kind_t              kind;
    logic [LINE_ADDR_W-1:0] line;
  } intake_owner_t;

  // REQUEST CHECKS
  function automatic logic op_legal(lam_op_e op, lam_etype_e etype);
    logic word;
    word = etype inside {ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64};
    unique case (op)
      OP_READ, OP_WRITE: return 1'b1;
      OP_READ_S, OP_EVICT: return LAM_BI;
      OP_FETCH_ADD: return etype inside {ET_S32, ET_U32, ET_S64, ET_U64};
      OP_FETCH_FADD: return etype inside {ET_F32, ET_F64};
      OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX: return word;
      OP_CAS: return word || (LAM_CAS128 && (etype == ET_B128));
      OP_ADD_P, OP_MIN_P, OP_MAX_P:
      return etype inside {ET_S8, ET_S16, ET_S32, ET_S64, ET_U8, ET_U16, ET_U32, ET_U64};
      OP_FADD_P:
      return (etype inside {ET_F32, ET_F64}) || (LAM_HALF && (etype inside {ET_F16, ET_BF16}));
      default: return 1'b0;
    endcase
  endfunction

  // Every element must be set in the mask completely or not at all.
  function automatic logic mask_whole(logic [MASK_W-1:0] mask, logic [3:0] element_log2);
    logic whole;
    whole = 1'b1;
    for (int unsigned byte_index = 0; byte_index < MASK_W; byte_index++) begin
      for (int unsigned size = 1; size <= 3; size++) begin
        if ((element_log2 == 4'(size)) && (mask[byte_index] != mask[byte_index & ~((1 << size) - 1)]))
        begin
          whole = 1'b0;
        end
      end
    end
    return whole;
  endfunction

  function automatic lam_kind_t kind_of(lam_op_e op, lam_etype_e etype, logic poison,
                                        logic [MASK_W-1:0] mask, logic pair);
    lam_kind_t kind;
    if (op == OP_READ) begin
      kind.cls = CL_READ;
    end else if (op == OP_READ_S) begin
      kind.cls = CL_READ_S;
    end else if (op == OP_EVICT) begin
      kind.cls = CL_EVICT;
    end else if (op == OP_WRITE) begin
      kind.cls = CL_WRITE;
    end else if (is_posted(op)) begin
      kind.cls = CL_POSTED;
    end else begin
      kind.cls = CL_FETCH;
    end
    kind.four_stage = op inside {OP_FETCH_FADD, OP_FADD_P};
    kind.acc = ACC_NONE;
    if (LAM_COMBINE && (op == OP_FADD_P)) begin
      unique case (etype)
        ET_F32:  kind.acc = ACC_F32;
        ET_BF16: kind.acc = ACC_BF16;
        ET_F16:  kind.acc = ACC_F16;
        default: kind.acc = ACC_NONE;
      endcase
    end
    kind.poison = poison;
    kind.full   = &mask;
    kind.pair   = pair && (kind.cls inside {CL_WRITE, CL_FETCH});
    return kind;
  endfunction

  // INTAKE 1
  lam_host_req_t req;
  logic ready_q;
  logic accept;
  logic [SEQ_W-1:0] seq_q;
  intake_req_t incoming;
  logic [3:0] size_log2;
  logic fetching;
  logic posted;
  logic legal;
  logic whole_mask;
  logic [LINE_OFFSET_W-1:0] offset_low;
  logic misaligned;
  logic request_err;
  logic pair_err;
  logic admitted_half;

  assign req = sarb_slice_req.req;
  // While the extent walk waits for the filter's read port, no request is
  // taken in, and the walk reads in the cycles that the intake stages leave.
  assign slice_sarb_ready = ready_q && rbuf_intake_avail && !xtbl_slice_busy
      && !sfilt_intake_walk_hold;
  assign accept = sarb_slice_valid && slice_sarb_ready;

  assign size_log2 = etype_log2_bytes(req.etype);
  assign fetching = is_fetching(req.op);
  assign posted = is_posted(req.op);
  assign legal = op_legal(req.op, req.etype);
  assign whole_mask = mask_whole(req.mask, size_log2);
  assign offset_low = req.addr[LINE_OFFSET_W-1:0] & ((LINE_OFFSET_W'(1) << size_log2) - 1'b1);
  assign misaligned = fetching && (offset_low != '0);
  // A message that failed the port's pair checks is a request error whatever
  // its address or opcode. Without LAM_PAIR every message with pair set is.
  assign pair_err = sarb_slice_req.pair_err || (req.pair && !LAM_PAIR);
  assign admitted_half = req.pair && !pair_err;
  assign request_err = pair_err || !legal || misaligned || (posted && !whole_mask)
      || (req.poison && !(req.op inside {OP_READ, OP_READ_S, OP_EVICT, OP_WRITE, OP_FLUSH}));

  always_comb begin
    incoming.host = sarb_slice_req.host;
    incoming.rbuf = rbuf_intake_idx;
    incoming.addr = req.addr;
    incoming.kind = kind_of(req.op, req.etype, req.poison, req.mask, admitted_half);
    incoming.line = req.addr[POOL_ADDR_W-1:LINE_OFFSET_W];
    incoming.lock_rows = lock_rows_of(incoming.line);
    incoming.pair_err = pair_err;
    incoming.decode_err = (req.addr[ADDR_W-1:POOL_ADDR_W] != '0);
    incoming.request_err = request_err;
    incoming.atomic = fetching || posted;
    incoming.flush = (req.op == OP_FLUSH) && !pair_err;
    incoming.ext_held = 1'b0;
    incoming.ext = '0;
  end

  assign intake_rbuf_alloc = accept;
  assign intake_rbuf_payload = '{
          pair: req.pair,
          host: sarb_slice_req.host,
          tag: req.tag,
          op: req.op,
          etype: req.etype,
          offset: req.addr[LINE_OFFSET_W-1:0],
          poison: req.poison,
          seq: seq_q,
          line: req.addr[POOL_ADDR_W-1:LINE_OFFSET_W],
          mask: req.mask,
          data: req.data
      };
  assign intake_rbuf_pair_valid = admitted_half;
  assign intake_rbuf_pair_entry = sarb_slice_req.pair_entry;

  assign slice_xtbl_lookup_valid = accept;
  assign slice_xtbl_lookup_extent = req.addr[POOL_ADDR_W-1:EXTENT_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (accept) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // INTAKE 2
  // A request whose lock candidates are all busy waits here, and one request
  // taken in behind it waits in the skid register. The extent entry arrives
  // in the cycle after the lookup and is captured if it is still waiting.
  logic i2_valid_q;
  intake_req_t i2_q;
  logic skid_valid_q;
  intake_req_t skid_q;
  lam_extent_t i2_ext;
  logic access_err;
  lam_status_e i2_status;
  logic i2_advance;
  logic i2_take;

  assign i2_ext = i2_q.ext_held ? i2_q.ext : xtbl_slice_entry;
  assign access_err = !i2_ext.host_mask[i2_q.host] || (i2_q.atomic && !i2_ext.atomics_en);

  // A FLUSH has no request or extent check. It takes no lock and leaves the
  // intake stages here, and lam_flush completes it.
  always_comb begin
    if (i2_q.pair_err) begin
      i2_status = ST_REQUEST_ERR;
    end else if (i2_q.decode_err) begin
      i2_status = ST_DECODE_ERR;
    end else if (i2_q.flush) begin
      i2_status = ST_OK;
    end else if (i2_q.request_err) begin
      i2_status = ST_REQUEST_ERR;
    end else if (access_err) begin
      i2_status = ST_ACCESS_ERR;
    end else begin
      i2_status = ST_OK;
    end
  end

  assign intake_lock_valid = i2_valid_q && (i2_status == ST_OK) && !i2_q.flush;
  assign intake_lock_line = i2_q.line;
  assign intake_lock_rows = i2_q.lock_rows;
  assign intake_lock_rbuf = i2_q.rbuf;
  assign intake_lock_kind = i2_q.kind;

  assign i2_advance = i2_valid_q && !lock_intake_stall;
  assign i2_take = !i2_valid_q || i2_advance;

  // FILTER LOOKUP
  // The filter row is read for the request that is in intake 2 in the next
  // cycle. A request held in intake 2 reads its row again every cycle, so
  // that the result it allocates with is never older than one cycle.
  if (LAM_BI) begin : gen_lookup
    assign intake_sfilt_lookup_valid = i2_take ? (skid_valid_q || accept) : i2_valid_q;
    assign intake_sfilt_lookup_line = !i2_take ? i2_q.line
        : (skid_valid_q ? skid_q.line : incoming.line);
  end else begin : gen_no_lookup
    assign intake_sfilt_lookup_valid = 1'b0;
    assign intake_sfilt_lookup_line = '0;
  end

  // RESERVATION
  // A READ_S whose host is not marked asks the filter for a way when its
  // entry has neither a way nor a reservation.
  logic reserve_ask;

  assign reserve_ask = LAM_BI && i2_advance && (i2_status == ST_OK) && !i2_q.flush
      && (i2_q.kind.cls == CL_READ_S) && !csr_intake_unresp[i2_q.host] && !lock_intake_covered;
  assign intake_sfilt_reserve_valid = reserve_ask;
  assign intake_sfilt_reserve_lock = lock_intake_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i2_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (i2_take) begin
        i2_valid_q   <= skid_valid_q || accept;
        skid_valid_q <= 1'b0;
      end else if (accept) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i2_take) begin
      if (skid_valid_q) begin
        i2_q <= skid_q;
        if (!skid_q.ext_held) begin
          i2_q.ext_held <= 1'b1;
          i2_q.ext <= xtbl_slice_entry;
        end
      end else if (accept) begin
        i2_q <= incoming;
      end
    end else begin
      if (!i2_q.ext_held) begin
        i2_q.ext_held <= 1'b1;
        i2_q.ext <= xtbl_slice_entry;
      end
      if (accept) begin
        skid_q <= incoming;
      end else if (skid_valid_q && !skid_q.ext_held) begin
        skid_q.ext_held <= 1'b1;
        skid_q.ext <= xtbl_slice_entry;
      end
    end
  end

  // FLOW CONTROL
  // A request is taken in only when the skid register will be empty, the
  // error queue has room for every request in the intake stages, and the
  // request RAM's write port is not taken by a rewrite.
  logic skid_valid_next;

  assign skid_valid_next = !i2_take && (skid_valid_q || accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !skid_valid_next && issue_intake_err_space && !pipe_intake_rewrite_next;
    end
  end

  // INTAKE 3
  logic i3_valid_q;
  intake_owner_t i3_q;
  logic i3_reserve_q;
  logic i3_owner;
  logic hit;
  logic blocked;
  lam_owner_t owner;
  logic ready_route;
  logic owner_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i3_valid_q <= 1'b0;
      i3_reserve_q <= 1'b0;
    end else begin
      i3_valid_q <= i2_advance && ((i2_status != ST_OK) || lock_intake_owner);
      i3_reserve_q <= reserve_ask;
    end
  end

  always_ff @(posedge clk) begin
    if (i2_advance) begin
      i3_q.error  <= (i2_status != ST_OK);
      i3_q.status <= i2_status;
      i3_q.lock   <= lock_intake_lock;
      i3_q.rbuf   <= i2_q.rbuf;
      i3_q.kind   <= i2_q.kind;
      i3_q.line   <= i2_q.line;
    end
  end

  // A line found Evicting, or still Filling, is not usable. Its owner goes
  // to the miss queue and retries there until the eviction slot has issued.
  assign i3_owner = i3_valid_q && !i3_q.error;
  assign intake_tag_valid = i3_owner;
  assign intake_tag_line = i3_q.line;
  assign hit = tag_intake_hit
      && (tag_intake_state inside {CS_CLEAN, CS_DIRTY, CS_ACCUM, CS_FOLDING});
  assign blocked = tag_intake_hit && !hit;

  assign owner = '{
          lock: i3_q.lock,
          rbuf: i3_q.rbuf,
          kind: i3_q.kind,
          cached: hit,
          entry: hit ? tag_intake_entry : '0
      };
  assign ready_route = to_ready(hit, blocked, i3_q.kind.cls, i3_q.kind.pair);

  // An owner that must wait stays in its lock entry, which routes it when
  // the wait ends. i3_q.lock is also the entry of an appended READ_S.
  assign intake_lock_owner_valid = i3_owner;
  assign intake_lock_owner_lock = i3_q.lock;
  assign intake_lock_owner_link = '{rbuf: i3_q.rbuf, kind: i3_q.kind};
  assign intake_lock_owner_blocked = blocked;
  assign owner_wait = lock_intake_owner_wait;

  assign intake_lock_reserve_valid = i3_reserve_q;
  assign intake_lock_reserve_lock = i3_q.lock;
  assign intake_lock_reserve_done = i3_reserve_q && sfilt_intake_reserve_done;
  assign intake_lock_reserve_wait = i3_reserve_q && sfilt_intake_reserve_wait;
  assign intake_lock_reserve_way = sfilt_intake_reserve_way;

  assign intake_issue_ready_valid = i3_owner && ready_route && !owner_wait;
  assign intake_issue_ready = '{poison_wb: 1'b0, owner: owner};
  assign intake_miss_valid = i3_owner && !ready_route && !owner_wait;
  assign intake_miss_owner = owner;

  assign intake_tag_pin_valid = i3_owner && hit;
  assign intake_tag_pin_entry = tag_intake_entry;
  assign intake_lock_hint_valid = i3_owner && hit;
  assign intake_lock_hint_lock = i3_q.lock;
  assign intake_lock_hint_entry = tag_intake_entry;

  assign intake_issue_err_valid = i3_valid_q && i3_q.error;
  assign intake_issue_err = '{rbuf: i3_q.rbuf, status: i3_q.status};

  // EVENTS AND ERRORS
  always_comb begin
    intake_err = '{cls: ERR_REQUEST, host: i2_q.host, addr: i2_q.addr};
    unique case (i2_status)
      ST_DECODE_ERR: intake_err.cls = ERR_DECODE;
      ST_ACCESS_ERR: intake_err.cls = ERR_ACCESS;
      default: intake_err.cls = ERR_REQUEST;
    endcase
  end

  assign intake_err_valid = i2_advance && (i2_status != ST_OK);
  assign intake_evt_request = accept;
  assign intake_evt_pair_admitted = accept && admitted_half;
  assign intake_evt_decode_err = i2_advance && (i2_status == ST_DECODE_ERR);
  assign intake_evt_access_err = i2_advance && (i2_status == ST_ACCESS_ERR);
  assign intake_evt_request_err = i2_advance && (i2_status == ST_REQUEST_ERR);
  assign intake_evt_lock_full = i2_valid_q && lock_intake_stall && !sfilt_intake_walk_hold;

endmodule
