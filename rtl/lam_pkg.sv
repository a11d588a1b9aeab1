// Shared types, opcodes, message structs and sizes of the Lamprey-AMO engine.
package lam_pkg;

  // SIZES
  localparam int unsigned NUM_HOSTS = 8;
  localparam int unsigned HOST_W = $clog2(NUM_HOSTS);
  localparam int unsigned NUM_SLICES = 2;

  localparam int unsigned ADDR_W = 52;  // device physical address
  localparam int unsigned POOL_ADDR_W = 41;  // 2 TB pool, PA[40:0]
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = POOL_ADDR_W - LINE_OFFSET_W;  // PA[40:6]
  localparam int unsigned SLICE_BIT = 6;  // PA[6] selects the slice
  localparam int unsigned TAG_W = 8;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned DATA_W = 8 * LINE_BYTES;
  localparam int unsigned MASK_W = LINE_BYTES;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned NUM_LANES = 16;
  localparam int unsigned CLINE_W = NUM_LANES * LANE_W;  // 128-byte cache entry
  localparam int unsigned ACC_ELEMS = 32;  // widest accumulator element count

  localparam int unsigned EXTENT_LSB = 28;  // 256 MB extents
  localparam int unsigned NUM_EXTENTS = 8192;
  localparam int unsigned EXTENT_W = $clog2(NUM_EXTENTS);

  localparam int unsigned RBUF_ENTRIES = 256;
  localparam int unsigned RBUF_IDX_W = $clog2(RBUF_ENTRIES);
  localparam int unsigned HOST_RESERVE = 8;
  localparam int unsigned HOST_CAP = 96;

  localparam int unsigned LOCK_ROWS = 16;  // rows of each way
  localparam int unsigned LOCK_WAYS = 8;
  localparam int unsigned LOCK_ENTRIES = LOCK_ROWS * LOCK_WAYS;
  localparam int unsigned LOCK_IDX_W = $clog2(LOCK_ENTRIES);

  localparam int unsigned CACHE_WAYS = 8;
  localparam int unsigned SET_HOLD_CYCLES = 64;

  localparam int unsigned RD_SLOTS = 64;
  localparam int unsigned WR_SLOTS = 34;
  localparam int unsigned WB_RESERVED_SLOTS = 2;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned WR_SLOT_W = $clog2(WR_SLOTS);

  // Response buffering between a slice and a host port, per host per slice
  localparam int unsigned RSP_CREDITS = 2;

  // TWO-LINE OPERATIONS
  localparam int unsigned PAIR_ENTRIES = 32;
  localparam int unsigned PAIR_IDX_W = $clog2(PAIR_ENTRIES);

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RD_CTX_W = 34;
  localparam int unsigned WR_CTX_W = 32;

  // SNOOP FILTER AND BACK-INVALIDATION
  localparam int unsigned SFILT_SETS = 512;  // PA[15:7], full size
  localparam int unsigned SFILT_WAYS = 8;
  localparam int unsigned SFILT_WAY_W = $clog2(SFILT_WAYS);
  localparam int unsigned RECALL_SLOTS = 8;
  localparam int unsigned RECALL_IDX_W = $clog2(RECALL_SLOTS);
  localparam int unsigned BI_SOURCES = LOCK_ENTRIES + RECALL_SLOTS;
  localparam int unsigned BI_TIMEOUT_W = 16;
  localparam logic [BI_TIMEOUT_W-1:0] BI_TIMEOUT_RESET = 16'd1024;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // OPCODES
  typedef enum logic [3:0] {
    OP_READ       = 4'd0,
    OP_WRITE      = 4'd1,
    OP_FETCH_ADD  = 4'd2,
    OP_FETCH_FADD = 4'd3,
    OP_SWAP       = 4'd4,
    OP_FETCH_MIN  = 4'd5,
    OP_FETCH_MAX  = 4'd6,
    OP_CAS        = 4'd7,
    OP_ADD_P      = 4'd8,
    OP_MIN_P      = 4'd9,
    OP_MAX_P      = 4'd10,
    OP_FADD_P     = 4'd11,
    OP_FLUSH      = 4'd12,
    OP_READ_S     = 4'd13,
    OP_EVICT      = 4'd14
  } lam_op_e;

  // Element types. Add, swap and CAS ignore signedness.
  typedef enum logic [3:0] {
    ET_S8   = 4'd0,
    ET_S16  = 4'd1,
    ET_S32  = 4'd2,
    ET_S64  = 4'd3,
    ET_U8   = 4'd4,
    ET_U16  = 4'd5,
    ET_U32  = 4'd6,
    ET_U64  = 4'd7,
    ET_F16  = 4'd8,
    ET_BF16 = 4'd9,
    ET_F32  = 4'd10,
    ET_F64  = 4'd11,
    ET_B128 = 4'd12
  } lam_etype_e;

  typedef enum logic [2:0] {
    ST_OK          = 3'd0,
    ST_DECODE_ERR  = 3'd1,
    ST_ACCESS_ERR  = 3'd2,
    ST_REQUEST_ERR = 3'd3,
    ST_MEM_ERR     = 3'd4,
    ST_RETRY       = 3'd5,  // half of a pair that waited too long, send it again
    ST_NOT_APPLIED = 3'd6   // half of a pair that the other half's vote failed
  } lam_status_e;

  // IEEE 754 exception flags
  typedef struct packed {
    logic nv;
    logic dz;
    logic of;
    logic uf;
    logic nx;
  } lam_fflags_t;

  // HOST MESSAGES
  // FLUSH carries its range length in bytes in data[63:0].
  typedef struct packed {
    logic                  pair;      // half of a two-line operation
    lam_op_e               op;
    lam_etype_e            etype;
    logic [ADDR_W-1:0]     addr;
    logic [TAG_W-1:0]      tag;
    logic                  poison;
    logic [MASK_W-1:0]     mask;
    logic [DATA_W-1:0]     data;
  } lam_host_req_t;

  typedef struct packed {
    logic                  pair;      // answers a message with pair set
    logic                  half;      // with pair: PA[6] of the line answered
    logic                  applied;   // with pair: the pair took effect
    logic [TAG_W-1:0]      tag;
    lam_status_e           status;
    logic                  poison;
    logic                  match;
    logic                  grant;     // READ_S: the host may keep the line
    lam_fflags_t           flags;
    logic [DATA_W-1:0]     data;
  } lam_host_rsp_t;

  // BACK-INVALIDATION MESSAGES
  // The source is a lock entry, or with recall set a recall slot in
  // index[RECALL_IDX_W-1:0]. gen flips each time the source sends BIs.
  typedef struct packed {
    logic                  slice;
    logic                  recall;
    logic [LOCK_IDX_W-1:0] index;
    logic                  gen;
  } lam_bi_id_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;     // PA[40:6]
    lam_bi_id_t             id;
  } lam_bi_t;

  typedef struct packed {
    lam_bi_id_t            id;
  } lam_bi_ack_t;

  // SLICE INTAKE
  // One granted request from the slice arbiter to a slice. A message with
  // pair set is a half of an admitted pair with its entry, unless pair_err
  // is set: then it failed the port's pair checks and is a request error.
  typedef struct packed {
    logic                  pair_err;
    logic [PAIR_IDX_W-1:0] pair_entry;
    logic [HOST_W-1:0]     host;
    lam_host_req_t         req;
  } lam_slice_req_t;

  // TWO-LINE VOTES AND DECISIONS
  // A no vote's class, and the class that a not-applied decision passes on
  // to a half that voted yes.
  typedef enum logic [1:0] {
    PV_RETRY   = 2'd0,  // way wait ended, or a parked half withdrew
    PV_COMPARE = 2'd1,  // CAS compare failed
    PV_OTHER   = 2'd2   // poison, fill error or intake error
  } lam_pair_cls_e;

  typedef enum logic [1:0] {
    PV_YES      = 2'd0,
    PV_NO       = 2'd1,
    PV_WITHDRAW = 2'd2  // a parked half whose cache set is held, retry if undecided
  } lam_pair_vote_e;

  // Vote of one half, slice to lam_pair
  typedef struct packed {
    logic [PAIR_IDX_W-1:0] entry;
    lam_pair_vote_e        vote;
    lam_pair_cls_e         cls;
  } lam_pair_vote_t;

  // Decision for a half that voted yes, lam_pair to a slice
  typedef struct packed {
    logic [PAIR_IDX_W-1:0] entry;
    logic                  applied;
    lam_pair_cls_e         cls;      // the other half's no vote when not applied
  } lam_pair_dec_t;

  // Response from a slice to the host ports, one per slice per cycle.
  typedef struct packed {
    logic [HOST_W-1:0]     host;
    lam_host_rsp_t         rsp;
  } lam_slice_rsp_t;

  // EXTENT TABLE
  typedef struct packed {
    logic                  atomics_en;
    logic [NUM_HOSTS-1:0]  host_mask;
  } lam_extent_t;

  // CACHE ENTRY DATA
  // A plain line uses data[DATA_W-1:0]. An accumulating line holds one wide
  // element per lane slot and keeps untouched elements as raw storage bits,
  // with a bit per element in touched.
  typedef struct packed {
    logic [ACC_ELEMS-1:0]  touched;
    logic [CLINE_W-1:0]    data;
  } lam_cline_t;

  // ALU
  typedef struct packed {
    lam_op_e               op;
    lam_etype_e            etype;
    logic [MASK_W-1:0]     mask;      // element bytes, aligned to the line
    logic                  acc;       // line is accumulating, in format etype
    logic                  fold;      // fold slot: narrow the accumulator
    logic                  combine;   // posted FP32/BF16/F16 accumulate wide
  } lam_alu_ctl_t;

  // MEMORY MANAGER
  typedef struct packed {
    logic [HOST_W-1:0]      host;     // for the error log
    logic [LINE_ADDR_W-1:0] line;
    logic [RD_CTX_W-1:0]    ctx;
  } lam_mrd_req_t;

  typedef struct packed {
    logic [RD_CTX_W-1:0]   ctx;
    logic                  err;       // SLVERR or DECERR
    logic                  poison;    // RUSER
    logic [DATA_W-1:0]     data;
  } lam_mrd_ret_t;

  typedef struct packed {
    logic                   writeback;  // reissued once after an error
    logic                   locked;     // holds its line's lock, never takes a reserved slot
    logic [NUM_HOSTS-1:0]   hosts;      // posted into the line since its last writeback
    logic [HOST_W-1:0]      host;       // for the error log
    logic [LINE_ADDR_W-1:0] line;
    logic [WR_CTX_W-1:0]    ctx;
  } lam_mwr_alloc_t;

  typedef struct packed {
    logic [WR_SLOT_W-1:0]  slot;
    logic                  poison;
    logic [MASK_W-1:0]     strb;
    logic [DATA_W-1:0]     data;
  } lam_mwr_data_t;

  typedef struct packed {
    logic [WR_CTX_W-1:0]   ctx;
    logic                  writeback;
    logic                  err;       // final outcome after any reissue
  } lam_mwr_done_t;

  // AXI4 CHANNELS
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [POOL_ADDR_W-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
  } lam_axi_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [MASK_W-1:0]     strb;
    logic                  last;
    logic                  user;      // poison
  } lam_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
  } lam_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [DATA_W-1:0]     data;
    logic [1:0]            resp;
    logic                  last;
    logic                  user;      // poison
  } lam_axi_r_t;

  // COMMIT TRACE
  typedef enum logic [2:0] {
    TR_OP        = 3'd0,  // a request's own slot
    TR_FOLD      = 3'd1,  // accumulator rounded to storage format
    TR_WRITEBACK = 3'd2,  // line value sent to memory
    TR_FLUSH     = 3'd3,  // FLUSH completion
    TR_POISON_WB = 3'd4,  // poisoned line rewritten after a READ miss error
    TR_PROBE     = 3'd5   // a pair half's probe, which casts its vote
  } lam_trace_kind_e;

  typedef struct packed {
    logic                   pair;        // probe or final slot of a pair half
    logic [PAIR_IDX_W-1:0]  pair_entry;
    logic                   applied;     // TR_OP of a pair half: the pair took effect
    lam_trace_kind_e        kind;
    logic [HOST_W-1:0]      host;
    logic [TAG_W-1:0]       tag;
    lam_op_e                op;
    lam_etype_e             etype;
    logic [LINE_ADDR_W-1:0] line;
    logic [SEQ_W-1:0]       seq;
    lam_status_e            status;
    logic                   miss;     // the slot's data came from or went to memory
    logic                   poison;
    logic                   grant;    // READ_S answered with the grant bit
    lam_fflags_t            flags;
  } lam_trace_t;

  // EVENTS AND ERRORS
  typedef enum logic [3:0] {
    ERR_DECODE     = 4'd0,
    ERR_ACCESS     = 4'd1,
    ERR_REQUEST    = 4'd2,
    ERR_MEM_READ   = 4'd3,
    ERR_MEM_WRITE  = 4'd4,
    ERR_WRITEBACK  = 4'd5,
    ERR_ECC_CORR   = 4'd6,
    ERR_ECC_UNCORR = 4'd7,
    ERR_BI_TIMEOUT = 4'd8,
    ERR_BI_STRAY   = 4'd9
  } lam_err_class_e;
  localparam int unsigned NUM_ERR_CLASSES = 10;
  localparam int unsigned NUM_ERR_PORTS = 5;  // per slice: intake, pipeline, read, write, BI

  typedef struct packed {
    lam_err_class_e        cls;
    logic [HOST_W-1:0]     host;
    logic [ADDR_W-1:0]     addr;
  } lam_err_rec_t;

  // One-cycle event pulses from a slice, counted in the registers
  typedef struct packed {
    logic                  request;
    logic                  decode_err;
    logic                  access_err;
    logic                  request_err;
    logic                  hit;
    logic                  miss;
    logic                  eviction;
    logic                  writeback;
    logic                  fold;
    logic                  lock_full;
    logic                  set_hold;
    logic                  ecc_corr;
    logic                  ecc_uncorr;
    logic                  mem_read_err;
    logic                  mem_write_err;
    logic                  writeback_err;
    logic                  contained;
    logic                  bi_sent;         // BIs taken by the host ports
    logic                  bi_timeout;      // pending BIs ended by their timeout
    logic                  bi_stray;        // BI_ACKs that matched nothing
    logic                  recall;          // recalls started
    logic                  grant_refused;   // READ_S answered with grant clear
    logic                  pair_admitted;   // pair halves granted
    logic                  pair_applied;    // pair halves answered applied
    logic                  pair_failed;     // pair halves answered not applied
    logic                  pair_retry;      // pair halves answered ST_RETRY
  } lam_slice_evt_t;
  localparam int unsigned NUM_EVENTS = $bits(lam_slice_evt_t);

  // REGISTER MAP (byte offsets on APB)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_FFLAGS0 = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_FFLAGS1 = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_BI_TIMEOUT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_BI_UNRESP = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG = 16'h0100;  // 16 bytes a class
  localparam logic [APB_ADDR_W-1:0] REG_COUNTERS = 16'h0200;  // 128 bytes a slice
  localparam logic [APB_ADDR_W-1:0] REG_EXTENT = 16'h8000;  // 4 bytes an extent
  localparam logic [3:0] LAM_VERSION_MAJOR = 4'd1;
  localparam logic [3:0] LAM_VERSION_MINOR = 4'd2;
  localparam logic [31:0] LAM_ID_VALUE = {24'h4C_414D, LAM_VERSION_MAJOR, LAM_VERSION_MINOR};

  // HELPERS
  // Tree pseudo-LRU of eight ways, shared by the cache tags and the snoop
  // filter. The tree points each node toward its older half. Touching a way
  // turns the nodes on its path away from it.
  localparam int unsigned PLRU_WAYS = 8;
  localparam int unsigned PLRU_WAY_W = $clog2(PLRU_WAYS);
  localparam int unsigned PLRU_NODES = PLRU_WAYS - 1;

  function automatic logic [PLRU_NODES-1:0] plru_touch(logic [PLRU_NODES-1:0] plru,
                                                       logic [PLRU_WAY_W-1:0] way);
    logic [PLRU_NODES-1:0] next;
    next = plru;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+way[2:1]] = !way[0];
    return next;
  endfunction

  // Follows the tree but never into a half with no candidate.
  function automatic logic [PLRU_WAY_W-1:0] plru_pick(logic [PLRU_NODES-1:0] plru,
                                                      logic [PLRU_WAYS-1:0] allowed);
    logic [3:0] pair;
    logic [1:0] half;
    logic [PLRU_WAY_W-1:0] way;
    for (int index = 0; index < 4; index++) begin
      pair[index] = allowed[2*index] || allowed[2*index+1];
    end
    half[0] = pair[0] || pair[1];
    half[1] = pair[2] || pair[3];
    way[2]  = half[1] && (plru[0] || !half[0]);
    way[1]  = pair[{way[2], 1'b1}] && (plru[1+way[2]] || !pair[{way[2], 1'b0}]);
    way[0]  = allowed[{way[2:1], 1'b1}] && (plru[3+way[2:1]] || !allowed[{way[2:1], 1'b0}]);
    return way;
  endfunction

  function automatic logic [3:0] etype_log2_bytes(lam_etype_e etype);
    unique case (etype)
      ET_S8, ET_U8: return 4'd0;
      ET_S16, ET_U16, ET_F16, ET_BF16: return 4'd1;
      ET_S32, ET_U32, ET_F32: return 4'd2;
      ET_S64, ET_U64, ET_F64: return 4'd3;
      ET_B128: return 4'd4;
      default: return 4'd0;
    endcase
  endfunction

  function automatic logic is_posted(lam_op_e op);
    return op inside {OP_ADD_P, OP_MIN_P, OP_MAX_P, OP_FADD_P};
  endfunction

  // Operations after which no host may keep an old copy of the line
  function automatic logic changes_line(lam_op_e op);
    return op inside {OP_WRITE, OP_FETCH_ADD, OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX,
                      OP_CAS, OP_ADD_P, OP_MIN_P, OP_MAX_P, OP_FADD_P};
  endfunction

  function automatic logic is_fetching(lam_op_e op);
    return op inside {OP_FETCH_ADD, OP_FETCH_FADD, OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX, OP_CAS};
  endfunction

  // The opcodes and element types that have a two-line form in a build
  function automatic logic pair_form(lam_op_e op, lam_etype_e etype, logic cas128);
    unique case (op)
      OP_READ, OP_WRITE: return 1'b1;
      OP_FETCH_ADD: return etype inside {ET_S32, ET_U32, ET_S64, ET_U64};
      OP_FETCH_FADD: return etype inside {ET_F32, ET_F64};
      OP_SWAP, OP_FETCH_MIN, OP_FETCH_MAX:
      return etype inside {ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64};
      OP_CAS:
      return (etype inside {ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64})
          || (cas128 && (etype == ET_B128));
      default: return 1'b0;
    endcase
  endfunction

endpackage
