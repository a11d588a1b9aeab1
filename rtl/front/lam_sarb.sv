// Slice arbiter: one age-weighted round-robin grant per slice per cycle, or one pair in both slices.
module lam_sarb
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_PAIR = 1'b1,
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
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_pair,
    input  logic           [HOSTS-1:0][NUM_SLICES-1:0]                  hport_sarb_pair_err,
    output logic           [HOSTS-1:0][NUM_SLICES-1:0]                  sarb_hport_grant,

    // EXTENT UPDATE
    input logic                xtbl_sarb_pending_valid,
    input logic [EXTENT_W-1:0] xtbl_sarb_pending_extent,

    // SLICES
    input  logic           [NUM_SLICES-1:0][            31:0] slice_sarb_set_hold,
    input  logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0] slice_sarb_lock_busy,
    output logic           [NUM_SLICES-1:0]                   sarb_slice_valid,
    output lam_slice_req_t [NUM_SLICES-1:0]                   sarb_slice_req,
    input  logic           [NUM_SLICES-1:0]                   slice_sarb_ready,

    // PAIR ENTRIES
    input  logic                  pair_sarb_free,
    input  logic [PAIR_IDX_W-1:0] pair_sarb_entry,
    output logic                  sarb_pair_take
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
  logic [NUM_SLICES-1:0][ HOSTS-1:0] eligible_all;  // no hold applies to the head
  logic [NUM_SLICES-1:0]             take_all;  // the Arbitrate register can load
  logic [NUM_SLICES-1:0]             single_any;  // a single head is grantable
  logic                              pair_cycle;
  logic [     HOSTS-1:0]             pair_grant;
  logic [   GRANT_W-1:0]             pair_index;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    logic           [  HOSTS-1:0] eligible;
    logic           [  HOSTS-1:0] single;
    logic           [  HOSTS-1:0] aged;
    logic           [  HOSTS-1:0] arb_request;
    logic           [  HOSTS-1:0] grant_onehot;
    logic           [  HOSTS-1:0] grant;
    logic                         grant_valid;
    logic           [GRANT_W-1:0] grant_index;
    logic           [  HOSTS-1:0] load_onehot;
    logic           [GRANT_W-1:0] load_index;
    logic                         load_err;
    logic                         take;
    logic                         single_enable;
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
      assign single[host] = eligible[host] && !hport_sarb_pair[host][slice];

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

      assign aged[host] = single[host] && (age_q[host] == AGE_LIMIT);
    end

    // ARBITRATION
    // Heads that have waited AGE_THRESHOLD cycles go before the others, in
    // round-robin order. Pair halves are granted only by the pair arbiter,
    // and a pair cycle holds the single arbiter's pointer.
    assign take = !out_valid_q || slice_sarb_ready[slice];
    assign arb_request = (|aged) ? aged : single;
    assign single_enable = take && !pair_cycle;

    assign eligible_all[slice] = eligible;
    assign take_all[slice] = take;
    assign single_any[slice] = take && (|single);

    lam_rr_arb #(
        .N(HOSTS)
    ) arbiter (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (arb_request),
        .grant_enable(single_enable),
        .grant_valid (grant_valid),
        .grant       (grant_onehot),
        .grant_index (grant_index)
    );

    assign grant = pair_cycle ? pair_grant : (single_enable ? grant_onehot : '0);
    assign load_onehot = pair_cycle ? pair_grant : grant_onehot;
    assign load_index = pair_cycle ? pair_index : grant_index;

    for (genvar host = 0; host < HOSTS; host++) begin : gen_grant
      assign sarb_hport_grant[host][slice] = grant[host];
    end

    always_comb begin
      granted_req = '0;
      load_err = 1'b0;
      for (int host = 0; host < HOSTS; host++) begin
        granted_req = granted_req | (load_onehot[host] ? hport_sarb_req[host][slice] : '0);
        load_err = load_err | (grant_onehot[host] && hport_sarb_pair_err[host][slice]);
      end
    end

    // ARBITRATE STAGE REGISTER
    logic [HOST_W-1:0] grant_host;

    always_comb begin
      grant_host = '0;
      grant_host[GRANT_W-1:0] = load_index;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (take) begin
        out_valid_q <= grant_valid || pair_cycle;
      end
    end

    always_ff @(posedge clk) begin
      if (take && (grant_valid || pair_cycle)) begin
        out_q.pair_err   <= load_err && !pair_cycle;
        out_q.pair_entry <= pair_sarb_entry;
        out_q.host       <= grant_host;
        out_q.req        <= granted_req;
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

  // PAIR ADMISSION
  // A host requests a pair when both its heads are pair halves and each is
  // eligible in its own slice. After a pair cycle a waiting single head goes
  // first, so pairs and single requests take turns.
  if (LAM_PAIR) begin : gen_pair
    logic [HOSTS-1:0] pair_request;
    logic             pair_valid;
    logic             turn_q;  // the last cycle admitted a pair

    for (genvar host = 0; host < HOSTS; host++) begin : gen_pair_host
      assign pair_request[host] = hport_sarb_pair[host][0] && hport_sarb_pair[host][1]
          && eligible_all[0][host] && eligible_all[1][host];
    end

    lam_rr_arb #(
        .N(HOSTS)
    ) pair_arbiter (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (pair_request),
        .grant_enable(pair_cycle),
        .grant_valid (pair_valid),
        .grant       (pair_grant),
        .grant_index (pair_index)
    );

    assign pair_cycle = pair_valid && pair_sarb_free && (&take_all) && !(turn_q && (|single_any));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= 1'b0;
      end else begin
        turn_q <= pair_cycle;
      end
    end
  end else begin : gen_no_pair
    logic unused_pair;

    assign pair_cycle = 1'b0;
    assign pair_grant = '0;
    assign pair_index = '0;
    assign unused_pair = ^{pair_sarb_free, single_any, take_all, eligible_all};
  end

  assign sarb_pair_take = pair_cycle;

endmodule
