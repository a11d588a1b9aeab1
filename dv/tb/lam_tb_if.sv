// HOST PORT
interface lam_host_if (
    input logic clk
);
  import lam_pkg::*;

  logic          req_valid;
  logic          req_ready;
  lam_host_req_t req;
  logic          rsp_valid;
  logic          rsp_ready;
  lam_host_rsp_t rsp;

  // BACK-INVALIDATION
  logic          bi_valid;
  logic          bi_ready;
  lam_bi_t       bi;
  logic          bi_ack_valid;
  logic          bi_ack_ready;
  lam_bi_ack_t   bi_ack;
endinterface

// AXI4 MANAGER PORT
interface lam_axi_if (
    input logic clk
);
  import lam_pkg::*;

  logic        awvalid;
  logic        awready;
  lam_axi_ax_t aw;
  logic        wvalid;
  logic        wready;
  lam_axi_w_t  w;
  logic        bvalid;
  logic        bready;
  lam_axi_b_t  b;
  logic        arvalid;
  logic        arready;
  lam_axi_ax_t ar;
  logic        rvalid;
  logic        rready;
  lam_axi_r_t  r;
endinterface

// APB4 REQUESTER
interface lam_apb_if (
    input logic clk
);
  import lam_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
endinterface

// RESET, TRACE AND INTERRUPT
interface lam_ctl_if (
    input logic clk
);
  import lam_pkg::*;

  logic                            rst_n;
  logic       [NUM_SLICES-1:0]     trace_valid;
  lam_trace_t [NUM_SLICES-1:0]     trace;
  logic                            irq;
endinterface
