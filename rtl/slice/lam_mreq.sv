// AXI4 manager of a slice, with its read and write slots.
module lam_mreq
  import lam_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // read slots
    input  logic         lcache_mreq_rd_valid,
    input  lam_mrd_req_t lcache_mreq_rd_req,
    output logic         mreq_lcache_rd_ready,
    output logic         mreq_lcache_ret_valid,
    output lam_mrd_ret_t mreq_lcache_ret,

    // write slots
    output logic                           mreq_lcache_wr_can_req,
    output logic                           mreq_lcache_wr_can_wb,
    output logic           [WR_SLOT_W-1:0] mreq_lcache_wr_slot,
    input  logic                           lcache_mreq_wr_alloc_valid,
    input  lam_mwr_alloc_t                 lcache_mreq_wr_alloc,
    input  logic                           lcache_mreq_wr_data_valid,
    input  lam_mwr_data_t                  lcache_mreq_wr_data,
    output logic                           mreq_lcache_wr_done_valid,
    output lam_mwr_done_t                  mreq_lcache_wr_done,
    output logic                           mreq_flush_wr_fail_valid,
    output logic           [WR_SLOT_W-1:0] mreq_flush_wr_fail_slot,
    output logic           [NUM_HOSTS-1:0] mreq_flush_wr_fail_hosts,

    // AXI4 manager
    output logic        axi_awvalid,
    input  logic        axi_awready,
    output lam_axi_ax_t axi_aw,
    output logic        axi_wvalid,
    input  logic        axi_wready,
    output lam_axi_w_t  axi_w,
    input  logic        axi_bvalid,
    output logic        axi_bready,
    input  lam_axi_b_t  axi_b,
    output logic        axi_arvalid,
    input  logic        axi_arready,
    output lam_axi_ax_t axi_ar,
    input  logic        axi_rvalid,
    output logic        axi_rready,
    input  lam_axi_r_t  axi_r,

    // errors and events
    output logic         mreq_csr_rd_err_valid,
    output lam_err_rec_t mreq_csr_rd_err,
    output logic         mreq_csr_wr_err_valid,
    output lam_err_rec_t mreq_csr_wr_err,
    output logic         mreq_evt_rd_err,
    output logic         mreq_evt_wr_err,
    output logic         mreq_evt_writeback_err,
    output logic         mreq_evt_contained,
    output logic         mreq_contained
);

  localparam int unsigned READ_COUNT_W = $clog2(RD_SLOTS + 1);
  localparam int unsigned SLOT_LINE_W = LINE_ADDR_W - 1;

  // HAZARD EXCHANGE
  logic [ SLOT_LINE_W-1:0] rd_wr_line;
  logic                    wr_rd_hold_valid;
  logic [   WR_SLOT_W-1:0] wr_rd_hold_slot;
  logic [READ_COUNT_W-1:0] rd_wr_wait_count;
  logic                    wr_rd_free_valid;
  logic [   WR_SLOT_W-1:0] wr_rd_free_slot;
  logic                    rd_wr_release_valid;
  logic [   WR_SLOT_W-1:0] rd_wr_release_slot;
  logic                    wr_rd_contained;

  // READ SIDE
  lam_mreq_rd #(
      .SLICE_ID(SLICE_ID)
  ) read_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lcache_mreq_rd_valid (lcache_mreq_rd_valid),
      .lcache_mreq_rd_req   (lcache_mreq_rd_req),
      .mreq_lcache_rd_ready (mreq_lcache_rd_ready),
      .mreq_lcache_ret_valid(mreq_lcache_ret_valid),
      .mreq_lcache_ret      (mreq_lcache_ret),
      .rd_wr_line           (rd_wr_line),
      .wr_rd_hold_valid     (wr_rd_hold_valid),
      .wr_rd_hold_slot      (wr_rd_hold_slot),
      .wr_rd_alloc_valid    (lcache_mreq_wr_alloc_valid),
      .wr_rd_alloc_line     (lcache_mreq_wr_alloc.line[LINE_ADDR_W-1:1]),
      .wr_rd_alloc_slot     (mreq_lcache_wr_slot),
      .rd_wr_wait_count     (rd_wr_wait_count),
      .wr_rd_free_valid     (wr_rd_free_valid),
      .wr_rd_free_slot      (wr_rd_free_slot),
      .rd_wr_release_valid  (rd_wr_release_valid),
      .rd_wr_release_slot   (rd_wr_release_slot),
      .wr_rd_contained      (wr_rd_contained),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_ar               (axi_ar),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_r                (axi_r),
      .mreq_csr_rd_err_valid(mreq_csr_rd_err_valid),
      .mreq_csr_rd_err      (mreq_csr_rd_err),
      .mreq_evt_rd_err      (mreq_evt_rd_err)
  );

  // WRITE SIDE
  lam_mreq_wr #(
      .SLICE_ID(SLICE_ID)
  ) write_slots (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
      .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
      .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
      .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
      .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
      .lcache_mreq_wr_data_valid (lcache_mreq_wr_data_valid),
      .lcache_mreq_wr_data       (lcache_mreq_wr_data),
      .mreq_lcache_wr_done_valid (mreq_lcache_wr_done_valid),
      .mreq_lcache_wr_done       (mreq_lcache_wr_done),
      .mreq_flush_wr_fail_valid  (mreq_flush_wr_fail_valid),
      .mreq_flush_wr_fail_slot   (mreq_flush_wr_fail_slot),
      .mreq_flush_wr_fail_hosts  (mreq_flush_wr_fail_hosts),
      .rd_wr_line                (rd_wr_line),
      .wr_rd_hold_valid          (wr_rd_hold_valid),
      .wr_rd_hold_slot           (wr_rd_hold_slot),
      .rd_wr_wait_count          (rd_wr_wait_count),
      .wr_rd_free_valid          (wr_rd_free_valid),
      .wr_rd_free_slot           (wr_rd_free_slot),
      .rd_wr_release_valid       (rd_wr_release_valid),
      .rd_wr_release_slot        (rd_wr_release_slot),
      .wr_rd_contained           (wr_rd_contained),
      .axi_awvalid               (axi_awvalid),
      .axi_awready               (axi_awready),
      .axi_aw                    (axi_aw),
      .axi_wvalid                (axi_wvalid),
      .axi_wready                (axi_wready),
      .axi_w                     (axi_w),
      .axi_bvalid                (axi_bvalid),
      .axi_bready                (axi_bready),
      .axi_b                     (axi_b),
      .mreq_csr_wr_err_valid     (mreq_csr_wr_err_valid),
      .mreq_csr_wr_err           (mreq_csr_wr_err),
      .mreq_evt_wr_err           (mreq_evt_wr_err),
      .mreq_evt_writeback_err    (mreq_evt_writeback_err),
      .mreq_evt_contained        (mreq_evt_contained)
  );

  assign mreq_contained = wr_rd_contained;

endmodule
