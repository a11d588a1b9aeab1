// Slice arbiter: one age-weighted round-robin grant per slice per cycle.
module lam_sarb
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LAM_CACHE_LINES = 256,
    parameter int unsigned HOSTS = NUM_HOSTS,
    parameter int unsigned ENTRIES = RBUF_ENTRIES,
    parameter int unsigned RESERVE = HOST_RESERVE,
    localparam int unsigned SET_FIELD_W = 5,
    localparam int unsigned GRANT_W = $clog2(HOSTS)
) (
    input logic clk,
    input logic rst_n,

    // HOST PORTS
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_valid,
    input  lam_host_req_t  [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_req,
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0][   EXTENT_W-1:0] hport_sarb_extent,
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0][SET_FIELD_W-1:0] hport_sarb_set,
    input  lam_lock_rows_t [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_lock_rows,
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_shared,
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_release,
    output logic           [HOSTS-1:0][NUM_SLICES-1:0]                  sarb_hport_grant,

    // EXTENT UPDATE
    input logic                xtbl_sarb_pending_valid,
    input logic [EXTENT_W-1:0] xtbl_sarb_pending_extent,

    // SLICES
    input  logic           [NUM_SLICES-1:0][            31:0] slice_sarb_set_hold,
    input  logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0] slice_sarb_lock_busy,
    output logic           [NUM_SLICES-1:0]                   sarb_slice_valid,
    output lam_slice_req_t [NUM_SLICES-1:0]                   sarb_slice_req,
    input  logic           [NUM_SLICES-1:0]                   slice_sarb_ready
);

  localparam int unsigned CACHE_SETS = LAM_CACHE_LINES / CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned SHARED_ENTRIES = ENTRIES - HOSTS * RESERVE;
  localparam int unsigned POOL_W = $clog2(SHARED_ENTRIES + 1);
  localparam logic [POOL_W-1:0] POOL_FULL = POOL_W'(SHARED_ENTRIES);
  localparam int unsigned AGE_THRESHOLD = 16;
  localparam int unsigned AGE_W = $clog2(AGE_THRESHOLD + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(AGE_THRESHOLD);

  // PARAMETER CHECK
  if (CACHE_SETS > 32 || CACHE_SETS * CACHE_WAYS != LAM_CACHE_LINES) begin : gen_lines_check
    $error("lam_sarb supports 8-way caches of up to 32 sets");
  end

  logic [NUM_SLICES-1:0][POOL_W-1:0] pool_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    logic           [  HOSTS-1:0] eligible;
    logic           [  HOSTS-1:0] aged;
    logic           [  HOSTS-1:0] arb_request;
    logic           [  HOSTS-1:0] grant_onehot;
    logic           [  HOSTS-1:0] grant;
    logic                         grant_valid;
    logic           [GRANT_W-1:0] grant_index;
    logic                         take;
    logic                         pool_empty;
    logic                         pool_take;
    logic                         pool_give;
    logic           [  AGE_W-1:0] age_q         [HOSTS];
    logic                         out_valid_q;
    lam_slice_req_t               out_q;
    lam_host_req_t                granted_req;
    logic           [  HOSTS-1:0] shared;
    logic           [  HOSTS-1:0] release_entry;

    // ELIGIBILITY
    // A head is held while its extent has an update pending, while its cache
    // set is held by the slice, while every lock candidate of its line is
    // busy, and while it needs a shared entry and none is free.
    assign pool_empty = (pool_q[slice] == '0);

    for (genvar host = 0; host < HOSTS; host++) begin : gen_host
      logic                   extent_held;
      logic                   set_held;
      logic [  LOCK_WAYS-1:0] lock_way_busy;
      logic                   lock_full;
      logic [SET_FIELD_W-1:0] set_index;
      logic [   EXTENT_W-1:0] extent;

      // Set bits above the build's cache sets are zero.
      always_comb begin
        set_index = '0;
        set_index[SET_W-1:0] = hport_sarb_set[host][slice][SET_W-1:0];
      end

      assign extent = hport_sarb_extent[host][slice];
      assign extent_held = xtbl_sarb_pending_valid && (extent == xtbl_sarb_pending_extent);
      assign set_held = slice_sarb_set_hold[slice][set_index];

      // candidates busy in the occupancy map
      for (genvar way = 0; way < LOCK_WAYS; way++) begin : gen_way
        assign lock_way_busy[way] = slice_sarb_lock_busy[slice][
            LOCK_IDX_W'(hport_sarb_lock_rows[host][slice][way]*LOCK_WAYS+way)];
      end

      assign lock_full = &lock_way_busy;

      assign eligible[host] = hport_sarb_valid[host][slice] && !extent_held && !set_held && !lock_full
          && !(hport_sarb_shared[host][slice] && pool_empty);

      // Age of the waiting head, saturating at the threshold.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q[host] <= '0;
        end else if (grant[host] || !hport_sarb_valid[host][slice]) begin
          age_q[host] <= '0;
        end else if (age_q[host] != AGE_LIMIT) begin
          age_q[host] <= age_q[host] + 1'b1;
        end
      end

      assign aged[host] = eligible[host] && (age_q[host] == AGE_LIMIT);
    end

    // ARBITRATION
    // Heads that have waited AGE_THRESHOLD cycles go before the others, in round-robin order.
    assign take = !out_valid_q || slice_sarb_ready[slice];
    assign arb_request = (|aged) ? aged : eligible;

    lam_rr_arb #(
        .N(HOSTS)
    ) arbiter (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (arb_request),
        .grant_enable(take),
        .grant_valid (grant_valid),
        .grant       (grant_onehot),
        .grant_index (grant_index)
    );

    assign grant = take ? grant_onehot : '0;

    for (genvar host = 0; host < HOSTS; host++) begin : gen_grant
      assign sarb_hport_grant[host][slice] = grant[host];
    end

    always_comb begin
      granted_req = '0;
      for (int host = 0; host < HOSTS; host++) begin
        granted_req = granted_req | (grant_onehot[host] ? hport_sarb_req[host][slice] : '0);
      end
    end

    // ARBITRATE STAGE REGISTER
    logic [HOST_W-1:0] grant_host;

    always_comb begin
      grant_host = '0;
      grant_host[GRANT_W-1:0] = grant_index;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (take) begin
        out_valid_q <= grant_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (take && grant_valid) begin
        out_q.pair_err <= 1'b0;
        out_q.pair_entry <= '0;
        out_q.host <= grant_host;
        out_q.req  <= granted_req;
      end
    end

    assign sarb_slice_valid[slice] = out_valid_q;
    assign sarb_slice_req[slice]   = out_q;

    // SHARED POOL
    for (genvar host = 0; host < HOSTS; host++) begin : gen_pool_in
      assign shared[host] = hport_sarb_shared[host][slice];
      assign release_entry[host] = hport_sarb_release[host][slice];
    end

    assign pool_take = |(grant & shared);
    assign pool_give = |release_entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_q[slice] <= POOL_FULL;
      end else if (pool_take != pool_give) begin
        pool_q[slice] <= pool_take ? pool_q[slice] - 1'b1 : pool_q[slice] + 1'b1;
      end
    end
  end

endmodule
