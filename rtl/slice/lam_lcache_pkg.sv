// Types shared by the intake, lock, request-buffer and cache units of a slice.
package lam_lcache_pkg;

  import lam_pkg::*;

  // SIZES
  localparam int unsigned CACHE_IDX_W = 8;  // entry index field, sized for 256 lines
  localparam int unsigned LOCK_ROW_W = 4;  // a GF(16) element
  localparam int unsigned LOCK_WAY_W = $clog2(LOCK_WAYS);
  localparam int unsigned CACHE_WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned CACHE_SET_W = CACHE_IDX_W - CACHE_WAY_W;  // set index field
  localparam int unsigned STAMP_W = 8;  // miss wait stamps, twice the hold threshold
  localparam int unsigned SPACING_WAIT_STAGES = 4;  // D0 wait line, four-stage producer to consumer

  // REQUEST KIND
  // Decoded once at intake and carried with every reference to the request.
  typedef enum logic [2:0] {
    CL_READ   = 3'd0,
    CL_WRITE  = 3'd1,
    CL_FETCH  = 3'd2,
    CL_POSTED = 3'd3,
    CL_READ_S = 3'd4,  // READ that may leave the host a copy
    CL_EVICT  = 3'd5   // host drops its copy, no data
  } lam_class_e;

  typedef enum logic [1:0] {
    ACC_NONE = 2'd0,
    ACC_F32  = 2'd1,
    ACC_BF16 = 2'd2,
    ACC_F16  = 2'd3
  } lam_acc_fmt_e;

  typedef struct packed {
    lam_class_e   cls;
    logic         four_stage;  // result only at the end of D6
    lam_acc_fmt_e acc;         // posted FP add that accumulates wide
    logic         poison;      // WRITE with poisoned data
    logic         full;        // WRITE with every byte set
    logic         pair;        // WRITE or fetching half of an admitted pair: probe, then final
  } lam_kind_t;

  // An owner ready to proceed, routed to the ready FIFO or the miss queue.
  typedef struct packed {
    logic [LOCK_IDX_W-1:0]  lock;
    logic [RBUF_IDX_W-1:0]  rbuf;
    lam_kind_t              kind;
    logic                   cached;
    logic [CACHE_IDX_W-1:0] entry;
  } lam_owner_t;

  // Ready FIFO entry: an owner, or a poison rewrite still to be issued.
  typedef struct packed {
    logic       poison_wb;
    lam_owner_t owner;
  } lam_ready_t;

  // Write queue entry at D0: a request write waiting for a write slot. It
  // reads no cache entry, so the entry fields of its owner are dropped.
  typedef struct packed {
    logic                  poison_wb;
    logic [LOCK_IDX_W-1:0] lock;
    logic [RBUF_IDX_W-1:0] rbuf;
    lam_kind_t             kind;
  } lam_write_wait_t;

  // Error slot waiting for the data pipeline
  typedef struct packed {
    logic [RBUF_IDX_W-1:0] rbuf;
    lam_status_e           status;
  } lam_err_slot_t;

  // Waiter link kept per request-buffer entry and per lock entry
  typedef struct packed {
    logic [RBUF_IDX_W-1:0] rbuf;
    lam_kind_t             kind;
  } lam_link_t;

  // CACHE ENTRY STATE
  typedef enum logic [2:0] {
    CS_INVALID  = 3'd0,
    CS_FILLING  = 3'd1,
    CS_CLEAN    = 3'd2,
    CS_DIRTY    = 3'd3,
    CS_ACCUM    = 3'd4,
    CS_FOLDING  = 3'd5,
    CS_EVICTING = 3'd6
  } lam_cstate_e;

  typedef struct packed {
    lam_cstate_e  state;
    lam_acc_fmt_e fmt;
    logic         poison;
  } lam_tag_info_t;

  // State change made at D0
  typedef struct packed {
    logic [CACHE_IDX_W-1:0] entry;
    lam_cstate_e            state;
    lam_acc_fmt_e           fmt;
    logic                   poison;
    logic                   retag;   // eviction slot: the entry now holds line
    logic [LINE_ADDR_W-1:0] line;
  } lam_tag_update_t;

  // Flag update made at D7
  typedef struct packed {
    logic [CACHE_IDX_W-1:0] entry;
    logic                   clear;      // read or replace the sticky flags
    lam_fflags_t            set;        // ORed in after the clear
    logic                   fold_done;  // a fold has written the line
  } lam_tag_flags_t;

  // Posting hosts changed at D0
  typedef struct packed {
    logic [CACHE_IDX_W-1:0] entry;
    logic                   clear;  // line filled or written back
    logic [NUM_HOSTS-1:0]   set;    // ORed in after the clear
  } lam_tag_hosts_t;

  // MEMORY CONTEXTS
  typedef enum logic {
    RD_READ = 1'b0,
    RD_FILL = 1'b1
  } lam_rd_kind_e;

  typedef struct packed {
    lam_rd_kind_e           kind;
    logic [LOCK_IDX_W-1:0]  lock;
    logic [RBUF_IDX_W-1:0]  rbuf;
    logic [CACHE_IDX_W-1:0] entry;
    lam_kind_t              req_kind;
  } lam_rd_ctx_t;

  typedef enum logic [1:0] {
    WR_REQUEST  = 2'd0,
    WR_POISON   = 2'd1,
    WR_EVICTION = 2'd2,
    WR_FLUSH    = 2'd3
  } lam_wr_kind_e;

  typedef struct packed {
    lam_wr_kind_e          kind;
    logic [LOCK_IDX_W-1:0] lock;
    logic [RBUF_IDX_W-1:0] rbuf;
    logic [WR_SLOT_W-1:0]  slot;
  } lam_wr_ctx_t;

  // EVICTION AND REFILL
  typedef struct packed {
    logic [CACHE_IDX_W-1:0] entry;
    logic [LINE_ADDR_W-1:0] victim_line;
    logic                   fold;         // victim was accumulating
    lam_acc_fmt_e           fmt;
    logic [LINE_ADDR_W-1:0] fill_line;
    logic [LOCK_IDX_W-1:0]  fill_lock;
    logic [RBUF_IDX_W-1:0]  fill_rbuf;
    lam_kind_t              fill_kind;
  } lam_evict_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    lam_rd_ctx_t            ctx;
  } lam_fill_ar_t;

  // MISS QUEUE ENTRY
  typedef struct packed {
    logic [LOCK_IDX_W-1:0] lock;
    logic [RBUF_IDX_W-1:0] rbuf;
    lam_kind_t             kind;
    logic                  waiting;  // has failed to find a way
    logic                  held;     // holds its cache set
    logic [STAMP_W-1:0]    stamp;    // cycle of the first failure
  } lam_miss_t;

  // DATA PIPELINE SLOT
  typedef enum logic [3:0] {
    SLOT_ERROR      = 4'd0,
    SLOT_OP         = 4'd1,
    SLOT_FOLD       = 4'd2,
    SLOT_WRITE_MISS = 4'd3,
    SLOT_POISON_WB  = 4'd4,
    SLOT_READ_RET   = 4'd5,
    SLOT_FILL       = 4'd6,
    SLOT_EVICT      = 4'd7,
    SLOT_FLUSH_WB   = 4'd8,
    SLOT_FLUSH      = 4'd9,
    SLOT_DROP       = 4'd10   // EVICT: no cache entry, no memory, zero data
  } lam_slot_e;

  // Outcome of a pair half whose pair is not applied, which its answer slot
  // turns into the response: its own no vote, or the other half's class
  // after a yes vote.
  typedef enum logic [2:0] {
    PO_RETRY       = 3'd0,  // ST_RETRY, data 0
    PO_COMPARE     = 3'd1,  // ST_OK, old element, match 0
    PO_POISON      = 3'd2,  // own probe found the line poisoned: ST_OK, old element, poison 1
    PO_MEM_ERR     = 3'd3,  // own fill failed: ST_MEM_ERR, data 0, poison 1
    PO_NOT_APPLIED = 3'd4   // other half's no vote of class other: ST_NOT_APPLIED, old element
  } lam_pair_out_e;

  typedef struct packed {
    lam_slot_e              kind;
    logic [RBUF_IDX_W-1:0]  rbuf;
    logic [CACHE_IDX_W-1:0] entry;
    logic                   reads_entry;   // operand from the cache entry
    logic                   writes_entry;  // result written to the entry at D7
    logic                   four_stage;
    lam_kind_t              req_kind;
    lam_acc_fmt_e           fmt;           // accumulator format of the entry
    logic                   acc;           // entry accumulates in the request's format
    logic                   fold;
    logic                   poison;        // entry or memory poison seen by the slot
    logic                   no_update;     // poisoned: the line is left as it is
    logic                   mem_err;       // read return with SLVERR or DECERR
    logic [WR_SLOT_W-1:0]   wr_slot;
    lam_status_e            status;        // intake status of an error slot, or a FLUSH's
    lam_fflags_t            flags;         // FLUSH completion
    logic                   grant;         // READ_S: the host may keep the line
    logic [LINE_ADDR_W-1:0] line;          // writeback slots
    logic                   pair;          // slot of a half of an admitted pair
    logic [PAIR_IDX_W-1:0]  pair_entry;
    logic                   probe;         // reads the line and votes, writes no result
    logic                   answer;        // final slot of a half not applied, writes no result
    logic                   applied;       // final slot of a half of an applied pair
    lam_pair_out_e          pair_out;      // answer: what it answers
  } lam_slot_t;

  // Request fields carried from D2 to D7
  typedef struct packed {
    logic                     pair;   // the message had pair set
    logic [HOST_W-1:0]        host;
    logic [TAG_W-1:0]         tag;
    lam_op_e                  op;
    lam_etype_e               etype;
    logic [LINE_OFFSET_W-1:0] offset;
    logic                     poison;
    logic [SEQ_W-1:0]         seq;
    logic [LINE_ADDR_W-1:0]   line;
    logic [MASK_W-1:0]        mask;
  } lam_req_info_t;

  // FLUSH SLOT
  // A walk writeback carries the entry's current state, read in the issue cycle.
  typedef struct packed {
    logic                   done;    // completion slot, else a walk writeback
    logic [HOST_W-1:0]      host;
    logic [RBUF_IDX_W-1:0]  rbuf;    // the FLUSH's own entry
    logic [CACHE_IDX_W-1:0] entry;
    logic [LINE_ADDR_W-1:0] line;
    lam_tag_info_t          info;
    lam_status_e            status;
    lam_fflags_t            flags;
  } lam_flush_slot_t;

  // REQUEST PAYLOAD
  // Everything of a request that is first needed at D2, in the request RAM.
  typedef struct packed {
    logic                     pair;   // the message had pair set
    logic [HOST_W-1:0]        host;
    logic [TAG_W-1:0]         tag;
    lam_op_e                  op;
    lam_etype_e               etype;
    logic [LINE_OFFSET_W-1:0] offset;
    logic                     poison;
    logic [SEQ_W-1:0]         seq;
    logic [LINE_ADDR_W-1:0]   line;
    logic [MASK_W-1:0]        mask;
    logic [DATA_W-1:0]        data;
  } lam_payload_t;

  // HELPERS
  // Owners of cached lines, WRITE misses and EVICTs issue from the ready
  // FIFO. Every other owner goes to memory first, and so does a WRITE whose
  // line was still leaving the cache when it was taken in. A WRITE half of a
  // pair allocates its line like an atomic.
  function automatic logic to_ready(logic cached, logic blocked, lam_class_e cls, logic pair);
    return cached || ((cls == CL_WRITE) && !pair && !blocked) || (cls == CL_EVICT);
  endfunction

  // Classes after which no host may keep an old copy of the line
  function automatic logic changes_class(lam_class_e cls);
    return cls inside {CL_WRITE, CL_FETCH, CL_POSTED};
  endfunction

  function automatic lam_etype_e acc_etype(lam_acc_fmt_e fmt);
    unique case (fmt)
      ACC_BF16: return ET_BF16;
      ACC_F16:  return ET_F16;
      default:  return ET_F32;
    endcase
  endfunction

  // LOCK ROW HASH
  // Way w takes the 4-bit chunks of PA[40:7], the last one zero-extended,
  // multiplies chunk k by alpha^(w*k mod 15) in GF(16) with x^4 + x + 1, and
  // XORs the products. Way 0 is the plain XOR fold. Every product is a fixed
  // XOR network, so the rows are XOR only.
  localparam int unsigned LOCK_CHUNKS = (LINE_ADDR_W - 1 + LOCK_ROW_W - 1) / LOCK_ROW_W;
  localparam int unsigned GF16_ORDER = 15;

  typedef logic [LOCK_WAYS-1:0][LOCK_ROW_W-1:0] lam_lock_rows_t;

  function automatic logic [LOCK_ROW_W-1:0] gf16_times_alpha(logic [LOCK_ROW_W-1:0] value);
    return {value[2:0], 1'b0} ^ (value[3] ? 4'b0011 : 4'b0000);
  endfunction

  function automatic logic [LOCK_ROW_W-1:0] gf16_times_alpha_power(logic [LOCK_ROW_W-1:0] value,
                                                                   int unsigned power);
    logic [LOCK_ROW_W-1:0] product;
    product = value;
    for (int unsigned step = 0; step < GF16_ORDER; step++) begin
      if (step < power) begin
        product = gf16_times_alpha(product);
      end
    end
    return product;
  endfunction

  function automatic lam_lock_rows_t lock_rows_of(logic [LINE_ADDR_W-1:0] line);
    lam_lock_rows_t rows;
    logic [LOCK_ROW_W-1:0] chunk;
    rows = '0;
    for (int unsigned chunk_index = 0; chunk_index < LOCK_CHUNKS; chunk_index++) begin
      chunk = '0;
      for (int unsigned bit_index = 0; bit_index < LOCK_ROW_W; bit_index++) begin
        if (1 + LOCK_ROW_W * chunk_index + bit_index < LINE_ADDR_W) begin
          chunk[bit_index] = line[1+LOCK_ROW_W*chunk_index+bit_index];
        end
      end
      for (int unsigned way = 0; way < LOCK_WAYS; way++) begin
        rows[way] ^= gf16_times_alpha_power(chunk, (way * chunk_index) % GF16_ORDER);
      end
    end
    return rows;
  endfunction

endpackage
