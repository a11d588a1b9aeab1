// Lamprey-AMO engine: eight host ports, two slices, extent table and registers.
module lam_top
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_COMBINE = lam_cfg_pkg::LAM_COMBINE,
    parameter bit LAM_HALF = lam_cfg_pkg::LAM_HALF,
    parameter bit LAM_ECC = lam_cfg_pkg::LAM_ECC,
    parameter bit LAM_CAS128 = lam_cfg_pkg::LAM_CAS128,
    parameter bit LAM_BI = lam_cfg_pkg::LAM_BI,
    parameter bit LAM_PAIR = lam_cfg_pkg::LAM_PAIR,
    parameter int unsigned LAM_CACHE_LINES = lam_cfg_pkg::LAM_CACHE_LINES,
    parameter int unsigned LAM_SFILT_SETS = lam_cfg_pkg::LAM_SFILT_SETS
) (
    input logic clk,
    input logic rst_n,

    // HOST PORTS
    input  logic          [NUM_HOSTS-1:0] host_req_valid,
    output logic          [NUM_HOSTS-1:0] host_req_ready,
    input  lam_host_req_t [NUM_HOSTS-1:0] host_req,
    output logic          [NUM_HOSTS-1:0] host_rsp_valid,
    input  logic          [NUM_HOSTS-1:0] host_rsp_ready,
    output lam_host_rsp_t [NUM_HOSTS-1:0] host_rsp,

    // BACK-INVALIDATION
    output logic        [NUM_HOSTS-1:0] bi_valid,
    input  logic        [NUM_HOSTS-1:0] bi_ready,
    output lam_bi_t     [NUM_HOSTS-1:0] bi,
    input  logic        [NUM_HOSTS-1:0] bi_ack_valid,
    output logic        [NUM_HOSTS-1:0] bi_ack_ready,
    input  lam_bi_ack_t [NUM_HOSTS-1:0] bi_ack,

    // AXI4 MANAGERS
    output logic        [NUM_SLICES-1:0] axi_awvalid,
    input  logic        [NUM_SLICES-1:0] axi_awready,
    output lam_axi_ax_t [NUM_SLICES-1:0] axi_aw,
    output logic        [NUM_SLICES-1:0] axi_wvalid,
    input  logic        [NUM_SLICES-1:0] axi_wready,
    output lam_axi_w_t  [NUM_SLICES-1:0] axi_w,
    input  logic        [NUM_SLICES-1:0] axi_bvalid,
    output logic        [NUM_SLICES-1:0] axi_bready,
    input  lam_axi_b_t  [NUM_SLICES-1:0] axi_b,
    output logic        [NUM_SLICES-1:0] axi_arvalid,
    input  logic        [NUM_SLICES-1:0] axi_arready,
    output lam_axi_ax_t [NUM_SLICES-1:0] axi_ar,
    input  logic        [NUM_SLICES-1:0] axi_rvalid,
    output logic        [NUM_SLICES-1:0] axi_rready,
    input  lam_axi_r_t  [NUM_SLICES-1:0] axi_r,

    // APB4 SUBORDINATE
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // COMMIT TRACE
    output logic       [NUM_SLICES-1:0] trace_valid,
    output lam_trace_t [NUM_SLICES-1:0] trace,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  lam_rst_sync reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // HOST PORTS TO ARBITER
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_valid;
  lam_host_req_t  [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_req;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0][EXTENT_W-1:0] hport_sarb_extent;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0][         4:0] hport_sarb_set;
  lam_lock_rows_t [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_lock_rows;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_shared;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_release;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_pair;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_sarb_pair_err;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               sarb_hport_grant;

  // ARBITER TO SLICES
  logic           [NUM_SLICES-1:0]                                 sarb_slice_valid;
  lam_slice_req_t [NUM_SLICES-1:0]                                 sarb_slice_req;
  logic           [NUM_SLICES-1:0]                                 slice_sarb_ready;
  logic           [NUM_SLICES-1:0][            31:0]               slice_sarb_set_hold;
  logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0]               slice_sarb_lock_busy;

  // EXTENT TABLE
  logic                                                            xtbl_ready;
  logic                                                            xtbl_sarb_pending_valid;
  logic           [  EXTENT_W-1:0]                                 xtbl_sarb_pending_extent;
  logic           [NUM_SLICES-1:0]                                 slice_xtbl_lookup_valid;
  logic           [NUM_SLICES-1:0][    EXTENT_W-1:0]               slice_xtbl_lookup_extent;
  lam_extent_t    [NUM_SLICES-1:0]                                 xtbl_slice_entry;
  logic           [NUM_SLICES-1:0]                                 xtbl_slice_busy;
  logic           [NUM_SLICES-1:0]                                 xtbl_slice_snapshot;
  logic           [NUM_SLICES-1:0]                                 slice_xtbl_drained;
  logic           [NUM_SLICES-1:0][    EXTENT_W-1:0]               sarb_xtbl_extent;
  logic                                                            xtbl_slice_walk_valid;
  logic           [  EXTENT_W-1:0]                                 xtbl_slice_walk_extent;
  logic           [ NUM_HOSTS-1:0]                                 xtbl_slice_walk_hosts;
  logic           [NUM_SLICES-1:0]                                 slice_xtbl_walk_done;

  logic                                                            csr_xtbl_valid;
  logic                                                            csr_xtbl_write;
  logic           [  EXTENT_W-1:0]                                 csr_xtbl_extent;
  lam_extent_t                                                     csr_xtbl_wdata;
  logic                                                            xtbl_csr_done;
  lam_extent_t                                                     xtbl_csr_rdata;

  // SLICE RESPONSES
  logic           [NUM_SLICES-1:0]                                 slice_hport_rsp_valid;
  lam_slice_rsp_t [NUM_SLICES-1:0]                                 slice_hport_rsp;
  logic           [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               hport_slice_rsp_credit;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               hport_rsp_credit;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               slice_rsp_valid_for_host;
  lam_host_rsp_t  [NUM_SLICES-1:0]                                 slice_rsp_payload;
  logic           [NUM_SLICES-1:0]                                 slice_hport_free_valid;
  logic           [NUM_SLICES-1:0][      HOST_W-1:0]               slice_hport_free_host;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               slice_free_for_host;

  // BACK-INVALIDATION
  logic           [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               slice_hport_bi_valid;
  lam_bi_t        [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               slice_hport_bi;
  logic           [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               hport_slice_bi_ready;
  logic           [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               hport_slice_bi_ack_valid;
  lam_bi_id_t     [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               hport_slice_bi_ack;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               host_bi_valid;
  lam_bi_t        [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               host_bi;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               host_bi_ready;
  logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               host_bi_ack_valid;
  lam_bi_id_t     [ NUM_HOSTS-1:0][  NUM_SLICES-1:0]               host_bi_ack;
  logic           [  BI_TIMEOUT_W-1:0]                             csr_slice_bi_timeout;
  logic           [ NUM_HOSTS-1:0]                                 csr_slice_unresp;
  logic           [NUM_SLICES-1:0][   NUM_HOSTS-1:0]               slice_csr_bi_timeout;

  // SLICES TO REGISTERS
  logic           [NUM_SLICES-1:0]                                 slice_csr_trace_valid;
  lam_trace_t     [NUM_SLICES-1:0]                                 slice_csr_trace;
  lam_slice_evt_t [NUM_SLICES-1:0]                                 slice_csr_evt;
  logic           [NUM_SLICES-1:0][NUM_ERR_PORTS-1:0]              slice_csr_err_valid;
  lam_err_rec_t   [NUM_SLICES-1:0][NUM_ERR_PORTS-1:0]              slice_csr_err;
  logic           [NUM_SLICES-1:0]                                 slice_csr_fflags_valid;
  lam_fflags_t    [NUM_SLICES-1:0]                                 slice_csr_fflags;
  logic           [NUM_SLICES-1:0]                                 slice_csr_contained;

  // PAIR ENTRIES
  logic                                                            pair_sarb_free;
  logic           [PAIR_IDX_W-1:0]                                 pair_sarb_entry;
  logic                                                            sarb_pair_take;
  logic           [NUM_SLICES-1:0]                                 slice_pair_vote_valid;
  lam_pair_vote_t [NUM_SLICES-1:0]                                 slice_pair_vote;
  logic           [NUM_SLICES-1:0]                                 pair_slice_dec_valid;
  lam_pair_dec_t  [NUM_SLICES-1:0]                                 pair_slice_dec;
  logic           [NUM_SLICES-1:0]                                 slice_pair_final_valid;
  logic           [NUM_SLICES-1:0][  PAIR_IDX_W-1:0]               slice_pair_final_entry;

  // RESPONSE ROUTING
  // Each slice response and each request-buffer free is steered to the port
  // of its host, and each port returns its credits to the slice that sent
  // the response.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_rsp_payload
    assign slice_rsp_payload[slice] = slice_hport_rsp[slice].rsp;
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_rsp_route
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_route_slice
      assign slice_rsp_valid_for_host[host][slice] = slice_hport_rsp_valid[slice]
          && (slice_hport_rsp[slice].host == HOST_W'(host));
      assign hport_slice_rsp_credit[slice][host] = hport_rsp_credit[host][slice];
      assign slice_free_for_host[host][slice] = slice_hport_free_valid[slice]
          && (slice_hport_free_host[slice] == HOST_W'(host));
    end
  end

  // BACK-INVALIDATION ROUTING
  // The slices hold their BI heads and BI_ACK inputs per host, and each port
  // sees one of each per slice.
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_bi_route
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_route_slice
      assign host_bi_valid[host][slice] = slice_hport_bi_valid[slice][host];
      assign host_bi[host][slice] = slice_hport_bi[slice][host];
      assign hport_slice_bi_ready[slice][host] = host_bi_ready[host][slice];
      assign hport_slice_bi_ack_valid[slice][host] = host_bi_ack_valid[host][slice];
      assign hport_slice_bi_ack[slice][host] = host_bi_ack[host][slice];
    end
  end

  // HOST PORTS
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_hport
    lam_hport #(
        .LAM_BI    (LAM_BI),
        .LAM_PAIR  (LAM_PAIR),
        .LAM_CAS128(LAM_CAS128)
    ) hport (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .xtbl_hport_ready        (xtbl_ready),
        .host_req_valid          (host_req_valid[host]),
        .host_req_ready          (host_req_ready[host]),
        .host_req                (host_req[host]),
        .host_rsp_valid          (host_rsp_valid[host]),
        .host_rsp_ready          (host_rsp_ready[host]),
        .host_rsp                (host_rsp[host]),
        .hport_sarb_valid        (hport_sarb_valid[host]),
        .hport_sarb_req          (hport_sarb_req[host]),
        .hport_sarb_extent       (hport_sarb_extent[host]),
        .hport_sarb_set          (hport_sarb_set[host]),
        .hport_sarb_lock_rows    (hport_sarb_lock_rows[host]),
        .hport_sarb_shared       (hport_sarb_shared[host]),
        .hport_sarb_release      (hport_sarb_release[host]),
        .hport_sarb_pair         (hport_sarb_pair[host]),
        .hport_sarb_pair_err     (hport_sarb_pair_err[host]),
        .sarb_hport_grant        (sarb_hport_grant[host]),
        .slice_hport_rsp_valid   (slice_rsp_valid_for_host[host]),
        .slice_hport_rsp         (slice_rsp_payload),
        .hport_slice_rsp_credit  (hport_rsp_credit[host]),
        .slice_hport_free        (slice_free_for_host[host]),
        .bi_valid                (bi_valid[host]),
        .bi_ready                (bi_ready[host]),
        .bi                      (bi[host]),
        .bi_ack_valid            (bi_ack_valid[host]),
        .bi_ack_ready            (bi_ack_ready[host]),
        .bi_ack                  (bi_ack[host]),
        .slice_hport_bi_valid    (host_bi_valid[host]),
        .slice_hport_bi          (host_bi[host]),
        .hport_slice_bi_ready    (host_bi_ready[host]),
        .hport_slice_bi_ack_valid(host_bi_ack_valid[host]),
        .hport_slice_bi_ack      (host_bi_ack[host]),
        .csr_hport_unresp        (csr_slice_unresp[host])
    );
  end

  // SLICE ARBITER
  lam_sarb #(
      .LAM_PAIR       (LAM_PAIR),
      .LAM_CACHE_LINES(LAM_CACHE_LINES)
  ) sarb (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .hport_sarb_valid        (hport_sarb_valid),
      .hport_sarb_req          (hport_sarb_req),
      .hport_sarb_extent       (hport_sarb_extent),
      .hport_sarb_set          (hport_sarb_set),
      .hport_sarb_lock_rows    (hport_sarb_lock_rows),
      .hport_sarb_shared       (hport_sarb_shared),
      .hport_sarb_release      (hport_sarb_release),
      .hport_sarb_pair         (hport_sarb_pair),
      .hport_sarb_pair_err     (hport_sarb_pair_err),
      .sarb_hport_grant        (sarb_hport_grant),
      .xtbl_sarb_pending_valid (xtbl_sarb_pending_valid),
      .xtbl_sarb_pending_extent(xtbl_sarb_pending_extent),
      .slice_sarb_set_hold     (slice_sarb_set_hold),
      .slice_sarb_lock_busy    (slice_sarb_lock_busy),
      .sarb_slice_valid        (sarb_slice_valid),
      .sarb_slice_req          (sarb_slice_req),
      .slice_sarb_ready        (slice_sarb_ready),
      .pair_sarb_free          (pair_sarb_free),
      .pair_sarb_entry         (pair_sarb_entry),
      .sarb_pair_take          (sarb_pair_take)
  );

  // PAIR ENTRIES
  // Without LAM_PAIR no entry is ever offered, so no pair is admitted and
  // the slices see no decision.
  if (LAM_PAIR) begin : gen_pair
    lam_pair pair_unit (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .pair_sarb_free        (pair_sarb_free),
        .pair_sarb_entry       (pair_sarb_entry),
        .sarb_pair_take        (sarb_pair_take),
        .slice_pair_vote_valid (slice_pair_vote_valid),
        .slice_pair_vote       (slice_pair_vote),
        .pair_slice_dec_valid  (pair_slice_dec_valid),
        .pair_slice_dec        (pair_slice_dec),
        .slice_pair_final_valid(slice_pair_final_valid),
        .slice_pair_final_entry(slice_pair_final_entry)
    );
  end else begin : gen_no_pair
    logic unused_pair;

    assign unused_pair = ^{sarb_pair_take, slice_pair_vote_valid, slice_pair_vote,
        slice_pair_final_valid, slice_pair_final_entry};
    assign pair_sarb_free = 1'b0;
    assign pair_sarb_entry = '0;
    assign pair_slice_dec_valid = '0;
    assign pair_slice_dec = '0;
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_sarb_extent
    assign sarb_xtbl_extent[slice] = sarb_slice_req[slice].req.addr[EXTENT_LSB+:EXTENT_W];
  end

  // EXTENT TABLE
  lam_xtbl #(
      .LAM_BI(LAM_BI)
  ) xtbl (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .xtbl_ready              (xtbl_ready),
      .slice_xtbl_lookup_valid (slice_xtbl_lookup_valid),
      .slice_xtbl_lookup_extent(slice_xtbl_lookup_extent),
      .xtbl_slice_entry        (xtbl_slice_entry),
      .xtbl_slice_busy         (xtbl_slice_busy),
      .xtbl_slice_snapshot     (xtbl_slice_snapshot),
      .slice_xtbl_drained      (slice_xtbl_drained),
      .xtbl_slice_walk_valid   (xtbl_slice_walk_valid),
      .xtbl_slice_walk_extent  (xtbl_slice_walk_extent),
      .xtbl_slice_walk_hosts   (xtbl_slice_walk_hosts),
      .slice_xtbl_walk_done    (slice_xtbl_walk_done),
      .xtbl_sarb_pending_valid (xtbl_sarb_pending_valid),
      .xtbl_sarb_pending_extent(xtbl_sarb_pending_extent),
      .sarb_xtbl_valid         (sarb_slice_valid),
      .sarb_xtbl_extent        (sarb_xtbl_extent),
      .csr_xtbl_valid          (csr_xtbl_valid),
      .csr_xtbl_write          (csr_xtbl_write),
      .csr_xtbl_extent         (csr_xtbl_extent),
      .csr_xtbl_wdata          (csr_xtbl_wdata),
      .xtbl_csr_done           (xtbl_csr_done),
      .xtbl_csr_rdata          (xtbl_csr_rdata)
  );

  // REGISTERS AND TRACE
  lam_csr #(
      .LAM_COMBINE    (LAM_COMBINE),
      .LAM_HALF       (LAM_HALF),
      .LAM_ECC        (LAM_ECC),
      .LAM_CAS128     (LAM_CAS128),
      .LAM_BI         (LAM_BI),
      .LAM_PAIR       (LAM_PAIR),
      .LAM_CACHE_LINES(LAM_CACHE_LINES)
  ) csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .xtbl_csr_ready        (xtbl_ready),
      .csr_xtbl_valid        (csr_xtbl_valid),
      .csr_xtbl_write        (csr_xtbl_write),
      .csr_xtbl_extent       (csr_xtbl_extent),
      .csr_xtbl_wdata        (csr_xtbl_wdata),
      .xtbl_csr_done         (xtbl_csr_done),
      .xtbl_csr_rdata        (xtbl_csr_rdata),
      .slice_csr_trace_valid (slice_csr_trace_valid),
      .slice_csr_trace       (slice_csr_trace),
      .slice_csr_evt         (slice_csr_evt),
      .slice_csr_err_valid   (slice_csr_err_valid),
      .slice_csr_err         (slice_csr_err),
      .slice_csr_fflags_valid(slice_csr_fflags_valid),
      .slice_csr_fflags      (slice_csr_fflags),
      .slice_csr_contained   (slice_csr_contained),
      .slice_csr_bi_timeout  (slice_csr_bi_timeout),
      .csr_slice_bi_timeout  (csr_slice_bi_timeout),
      .csr_slice_unresp      (csr_slice_unresp),
      .trace_valid           (trace_valid),
      .trace                 (trace),
      .irq                   (irq)
  );

  // SLICES
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    lam_slice #(
        .LAM_COMBINE    (LAM_COMBINE),
        .LAM_HALF       (LAM_HALF),
        .LAM_ECC        (LAM_ECC),
        .LAM_CAS128     (LAM_CAS128),
        .LAM_BI         (LAM_BI),
        .LAM_PAIR       (LAM_PAIR),
        .LAM_CACHE_LINES(LAM_CACHE_LINES),
        .LAM_SFILT_SETS (LAM_SFILT_SETS),
        .SLICE_ID       (slice)
    ) slice_unit (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .sarb_slice_valid        (sarb_slice_valid[slice]),
        .sarb_slice_req          (sarb_slice_req[slice]),
        .slice_sarb_ready        (slice_sarb_ready[slice]),
        .slice_sarb_set_hold     (slice_sarb_set_hold[slice]),
        .slice_sarb_lock_busy    (slice_sarb_lock_busy[slice]),
        .slice_xtbl_lookup_valid (slice_xtbl_lookup_valid[slice]),
        .slice_xtbl_lookup_extent(slice_xtbl_lookup_extent[slice]),
        .xtbl_slice_entry        (xtbl_slice_entry[slice]),
        .xtbl_slice_busy         (xtbl_slice_busy[slice]),
        .xtbl_slice_snapshot     (xtbl_slice_snapshot[slice]),
        .slice_xtbl_drained      (slice_xtbl_drained[slice]),
        .xtbl_slice_walk_valid   (xtbl_slice_walk_valid),
        .xtbl_slice_walk_extent  (xtbl_slice_walk_extent),
        .xtbl_slice_walk_hosts   (xtbl_slice_walk_hosts),
        .slice_xtbl_walk_done    (slice_xtbl_walk_done[slice]),
        .slice_hport_rsp_valid   (slice_hport_rsp_valid[slice]),
        .slice_hport_rsp         (slice_hport_rsp[slice]),
        .hport_slice_rsp_credit  (hport_slice_rsp_credit[slice]),
        .slice_hport_free_valid  (slice_hport_free_valid[slice]),
        .slice_hport_free_host   (slice_hport_free_host[slice]),
        .slice_hport_bi_valid    (slice_hport_bi_valid[slice]),
        .slice_hport_bi          (slice_hport_bi[slice]),
        .hport_slice_bi_ready    (hport_slice_bi_ready[slice]),
        .hport_slice_bi_ack_valid(hport_slice_bi_ack_valid[slice]),
        .hport_slice_bi_ack      (hport_slice_bi_ack[slice]),
        .axi_awvalid             (axi_awvalid[slice]),
        .axi_awready             (axi_awready[slice]),
        .axi_aw                  (axi_aw[slice]),
        .axi_wvalid              (axi_wvalid[slice]),
        .axi_wready              (axi_wready[slice]),
        .axi_w                   (axi_w[slice]),
        .axi_bvalid              (axi_bvalid[slice]),
        .axi_bready              (axi_bready[slice]),
        .axi_b                   (axi_b[slice]),
        .axi_arvalid             (axi_arvalid[slice]),
        .axi_arready             (axi_arready[slice]),
        .axi_ar                  (axi_ar[slice]),
        .axi_rvalid              (axi_rvalid[slice]),
        .axi_rready              (axi_rready[slice]),
        .axi_r                   (axi_r[slice]),
        .slice_csr_trace_valid   (slice_csr_trace_valid[slice]),
        .slice_csr_trace         (slice_csr_trace[slice]),
        .slice_csr_evt           (slice_csr_evt[slice]),
        .slice_csr_err_valid     (slice_csr_err_valid[slice]),
        .slice_csr_err           (slice_csr_err[slice]),
        .slice_csr_fflags_valid  (slice_csr_fflags_valid[slice]),
        .slice_csr_fflags        (slice_csr_fflags[slice]),
        .slice_csr_contained     (slice_csr_contained[slice]),
        .csr_slice_bi_timeout    (csr_slice_bi_timeout),
        .csr_slice_unresp        (csr_slice_unresp),
        .slice_csr_bi_timeout    (slice_csr_bi_timeout[slice]),
        .slice_pair_vote_valid   (slice_pair_vote_valid[slice]),
        .slice_pair_vote         (slice_pair_vote[slice]),
        .pair_slice_dec_valid    (pair_slice_dec_valid[slice]),
        .pair_slice_dec          (pair_slice_dec[slice]),
        .slice_pair_final_valid  (slice_pair_final_valid[slice]),
        .slice_pair_final_entry  (slice_pair_final_entry[slice])
    );
  end

endmodule
