// Cover points seen at the engine's ports and on its commit trace.
module lam_cov
  import lam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [NUM_HOSTS-1:0] host_req_valid,
    input logic          [NUM_HOSTS-1:0] host_req_ready,
    input lam_host_req_t [NUM_HOSTS-1:0] host_req,
    input logic          [NUM_HOSTS-1:0] host_rsp_valid,
    input logic          [NUM_HOSTS-1:0] host_rsp_ready,
    input lam_host_rsp_t [NUM_HOSTS-1:0] host_rsp,

    input logic        [NUM_SLICES-1:0] axi_arvalid,
    input logic        [NUM_SLICES-1:0] axi_arready,
    input lam_axi_ax_t [NUM_SLICES-1:0] axi_ar,
    input logic        [NUM_SLICES-1:0] axi_rvalid,
    input logic        [NUM_SLICES-1:0] axi_rready,
    input lam_axi_r_t  [NUM_SLICES-1:0] axi_r,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,

    input logic       [NUM_SLICES-1:0] trace_valid,
    input lam_trace_t [NUM_SLICES-1:0] trace
);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef enum int {
    FP_ZERO,
    FP_SUBNORMAL,
    FP_NORMAL,
    FP_INFINITY,
    FP_NAN
  } fp_class_e;

  function automatic fp_class_e fp_class(logic [63:0] bits, int exp_w, int man_w);
    logic [63:0] exponent = (bits >> man_w) & ((64'd1 << exp_w) - 1);
    logic [63:0] mantissa = bits & ((64'd1 << man_w) - 1);
    if (exponent == 0) return (mantissa == 0) ? FP_ZERO : FP_SUBNORMAL;
    if (exponent == (64'd1 << exp_w) - 1) return (mantissa == 0) ? FP_INFINITY : FP_NAN;
    return FP_NORMAL;
  endfunction

  // OUTSTANDING REQUESTS
  // Keyed by host and tag, from host-port acceptance to the response.
  typedef struct {
    line_t       line;
    bit          flush;
    longint      accepted;
  } pending_t;

  longint cycle;
  pending_t pending[int];
  int line_count[line_t];
  int extent_count[int];
  lam_extent_t extents[int];
  line_t read_line[NUM_SLICES][int];
  logic [1:0] fill_resp[line_t];
  lam_trace_kind_e last_kind[line_t];
  longint last_cycle[line_t];
  bit last_eviction[line_t];

  function automatic int key_of(int host, logic [TAG_W-1:0] tag);
    return host * 256 + int'(tag);
  endfunction

  function automatic int extent_of(line_t line);
    return int'(line[LINE_ADDR_W-1:EXTENT_LSB-LINE_OFFSET_W]);
  endfunction

  // SAMPLED VALUES
  lam_trace_kind_e trace_kind;
  int outcome;
  lam_etype_e reduction_format;
  int contribution;
  int waiters;
  logic [1:0] error_resp;
  int revoke_kind;
  bit posted_fp;

  localparam int OUT_OK = 0;
  localparam int OUT_POISONED = 1;
  localparam int OUT_DECODE = 2;
  localparam int OUT_ACCESS = 3;
  localparam int OUT_REQUEST = 4;
  localparam int OUT_MEMORY = 5;

  localparam int CONTRIBUTION_NEG_ZERO = 0;
  localparam int CONTRIBUTION_POS_ZERO = 1;
  localparam int CONTRIBUTION_SNAN = 2;

  // TRACE SLOT KIND AND ERROR OUTCOME
  // Only the pairs that the specification allows are bins.
  covergroup slot_outcome_cg;
    slot_outcome: coverpoint {trace_kind, 3'(outcome)} {
      bins op_ok = {{TR_OP, 3'(OUT_OK)}};
      bins op_poisoned = {{TR_OP, 3'(OUT_POISONED)}};
      bins op_decode_error = {{TR_OP, 3'(OUT_DECODE)}};
      bins op_access_error = {{TR_OP, 3'(OUT_ACCESS)}};
      bins op_request_error = {{TR_OP, 3'(OUT_REQUEST)}};
      bins op_memory_error = {{TR_OP, 3'(OUT_MEMORY)}};
      bins fold_ok = {{TR_FOLD, 3'(OUT_OK)}};
      bins writeback_ok = {{TR_WRITEBACK, 3'(OUT_OK)}};
      bins writeback_poisoned = {{TR_WRITEBACK, 3'(OUT_POISONED)}};
      bins flush_ok = {{TR_FLUSH, 3'(OUT_OK)}};
      bins flush_decode_error = {{TR_FLUSH, 3'(OUT_DECODE)}};
      bins flush_memory_error = {{TR_FLUSH, 3'(OUT_MEMORY)}};
      bins poison_rewrite = {{TR_POISON_WB, 3'(OUT_POISONED)}};
    }
  endgroup

  // SIGNED ZEROS AND SNAN IN A COMBINED REDUCTION
  covergroup combined_reduction_cg;
    format: coverpoint reduction_format {
      bins f32 = {ET_F32};
      bins bf16 = {ET_BF16};
      bins f16 = {ET_F16};
    }
    contribution: coverpoint contribution {
      bins negative_zero = {CONTRIBUTION_NEG_ZERO};
      bins positive_zero = {CONTRIBUTION_POS_ZERO};
      bins signaling_nan = {CONTRIBUTION_SNAN};
    }
    format_x_contribution: cross format, contribution;
  endgroup

  // MEMORY ERROR ON A FILL, BY WAITERS
  covergroup fill_error_cg;
    response: coverpoint error_resp {
      bins slverr = {AXI_RESP_SLVERR};
      bins decerr = {AXI_RESP_DECERR};
    }
    waiters: coverpoint waiters {
      bins one_to_seven = {[1 : 7]};
      bins eight_or_more = {[8 : 1000]};
    }
    response_x_waiters: cross response, waiters;
  endgroup

  // EXTENT REVOKED
  // Sampled only while requests to the extent are in flight.
  covergroup extent_revoke_cg;
    revoked: coverpoint revoke_kind {
      bins hosts = {0};
      bins atomics = {1};
    }
  endgroup

  // CAS DURING A FOLD
  // The CAS was taken in before the fold record of its line, and its own
  // record is the next one on that line.
  covergroup cas_fold_cg;
    cas_during_fold: coverpoint trace_kind {bins cas = {TR_OP};}
  endgroup

  // REDUCTION TO A LINE CHOSEN FOR EVICTION
  // The reduction was taken in before its line's eviction record, and its own
  // record is the next one on that line, with the data from memory again.
  covergroup eviction_race_cg;
    reduction: coverpoint posted_fp {
      bins integer_posted = {0};
      bins fp_posted = {1};
    }
  endgroup

  slot_outcome_cg slot_outcome_cov = new;
  combined_reduction_cg combined_reduction_cov = new;
  fill_error_cg fill_error_cov = new;
  extent_revoke_cg extent_revoke_cov = new;
  cas_fold_cg cas_fold_cov = new;
  eviction_race_cg eviction_race_cov = new;

  // CONTRIBUTIONS
  function automatic void sample_reduction(lam_host_req_t req);
    int size = (req.etype == ET_F32) ? 32 : 16;
    int exp_w = (req.etype == ET_F16) ? 5 : 8;
    int man_w = (req.etype == ET_F32) ? 23 : (req.etype == ET_F16) ? 10 : 7;
    bit [2:0] seen = '0;
    for (int element = 0; element < DATA_W / size; element++) begin
      logic [63:0] bits;
      logic sign;
      bits = 64'(req.data >> (element * size)) & ((64'd1 << size) - 1);
      sign = bits[size-1];
      if (!req.mask[element*size/8]) continue;
      if (fp_class(bits, exp_w, man_w) == FP_ZERO) seen[sign ? CONTRIBUTION_NEG_ZERO : CONTRIBUTION_POS_ZERO] = 1'b1;
      if (fp_class(bits, exp_w, man_w) == FP_NAN && !bits[man_w-1]) seen[CONTRIBUTION_SNAN] = 1'b1;
    end
    reduction_format = req.etype;
    for (int kind = 0; kind < 3; kind++) begin
      if (seen[kind]) begin
        contribution = kind;
        combined_reduction_cov.sample();
      end
    end
  endfunction

  // TRACE RECORDS
  function automatic void sample_trace(lam_trace_t record);
    int key = key_of(int'(record.host), record.tag);
    line_t line = record.line;

    trace_kind = record.kind;
    unique case (record.status)
      ST_DECODE_ERR: outcome = OUT_DECODE;
      ST_ACCESS_ERR: outcome = OUT_ACCESS;
      ST_REQUEST_ERR: outcome = OUT_REQUEST;
      ST_MEM_ERR: outcome = OUT_MEMORY;
      default: outcome = record.poison ? OUT_POISONED : OUT_OK;
    endcase
    slot_outcome_cov.sample();

    if (record.kind == TR_OP && pending.exists(key)) begin
      // A fill that failed: the owner is a fetching or posted op that missed.
      if (record.status == ST_MEM_ERR && record.miss && !(record.op inside {OP_READ, OP_WRITE})
          && fill_resp.exists(line)) begin
        error_resp = fill_resp[line];
        waiters = line_count.exists(line) ? line_count[line] - 1 : 0;
        fill_error_cov.sample();
      end
      if (record.op == OP_CAS && last_cycle.exists(line) && last_kind[line] == TR_FOLD
          && pending[key].accepted < last_cycle[line]) begin
        cas_fold_cov.sample();
      end
      if (is_posted(record.op) && record.miss && last_cycle.exists(line) && last_eviction[line]
          && pending[key].accepted < last_cycle[line]) begin
        posted_fp = (record.op == OP_FADD_P);
        eviction_race_cov.sample();
      end
    end

    if (record.kind != TR_FLUSH) begin
      last_kind[line] = record.kind;
      last_cycle[line] = cycle;
      last_eviction[line] = (record.kind == TR_WRITEBACK) && (record.op == OP_READ);  // op 0: eviction
    end
  endfunction

  // EXTENT WRITES
  function automatic void sample_extent_write(int extent, lam_extent_t value);
    lam_extent_t old = extents.exists(extent) ? extents[extent] : '0;
    bit busy = extent_count.exists(extent) && extent_count[extent] > 0;
    if (busy && (old.host_mask & ~value.host_mask) != '0) begin
      revoke_kind = 0;
      extent_revoke_cov.sample();
    end
    if (busy && old.atomics_en && !value.atomics_en) begin
      revoke_kind = 1;
      extent_revoke_cov.sample();
    end
    extents[extent] = value;
  endfunction

  // SAMPLING
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      line_count.delete();
      extent_count.delete();
      extents.delete();
      fill_resp.delete();
      last_kind.delete();
      last_cycle.delete();
      last_eviction.delete();
    end else begin
      cycle++;

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (axi_arvalid[slice] && axi_arready[slice]) begin
          read_line[slice][int'(axi_ar[slice].id)] = line_t'(axi_ar[slice].addr >> LINE_OFFSET_W);
        end
        if (axi_rvalid[slice] && axi_rready[slice] && read_line[slice].exists(int'(axi_r[slice].id))) begin
          fill_resp[read_line[slice][int'(axi_r[slice].id)]] = axi_r[slice].resp;
        end
      end

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (trace_valid[slice]) sample_trace(trace[slice]);
      end

      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (host_rsp_valid[host] && host_rsp_ready[host]) begin
          int key;
          key = key_of(host, host_rsp[host].tag);
          if (pending.exists(key)) begin
            if (!pending[key].flush) begin
              line_count[pending[key].line]--;
              extent_count[extent_of(pending[key].line)]--;
            end
            pending.delete(key);
          end
        end
      end

      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (host_req_valid[host] && host_req_ready[host]) begin
          lam_host_req_t req;
          pending_t entry;
          req = host_req[host];
          entry.line = line_t'(req.addr[POOL_ADDR_W-1:LINE_OFFSET_W]);
          entry.flush = (req.op == OP_FLUSH);
          entry.accepted = cycle;
          pending[key_of(host, req.tag)] = entry;
          if (!entry.flush) begin
            line_count[entry.line] = (line_count.exists(entry.line) ? line_count[entry.line] : 0) + 1;
            extent_count[extent_of(entry.line)] =
                (extent_count.exists(extent_of(entry.line)) ? extent_count[extent_of(entry.line)] : 0) + 1;
          end
          if (lam_cfg_pkg::LAM_COMBINE && req.op == OP_FADD_P && req.etype inside {ET_F32, ET_BF16, ET_F16}) begin
            sample_reduction(req);
          end
        end
      end

      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr >= REG_EXTENT) begin
        sample_extent_write(int'((apb_paddr - REG_EXTENT) >> 2), lam_extent_t'(apb_pwdata[$bits(lam_extent_t)-1:0]));
      end
    end
  end

endmodule

bind lam_top lam_cov port_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_req      (host_req),
    .host_rsp_valid(host_rsp_valid),
    .host_rsp_ready(host_rsp_ready),
    .host_rsp      (host_rsp),
    .axi_arvalid   (axi_arvalid),
    .axi_arready   (axi_arready),
    .axi_ar        (axi_ar),
    .axi_rvalid    (axi_rvalid),
    .axi_rready    (axi_rready),
    .axi_r         (axi_r),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pready    (apb_pready),
    .trace_valid   (trace_valid),
    .trace         (trace)
);
