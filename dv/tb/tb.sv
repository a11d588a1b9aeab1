module tb;
  timeunit 1ns; timeprecision 1ps;
  import lam_pkg::*;
  import lam_tb_pkg::*;
  import lam_test_pkg::*;

  localparam realtime ClockPeriod = 3.0ns;

  // CLOCK
  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // PORTS
  lam_ctl_if ctl (clk);
  lam_host_if host_port[NUM_HOSTS] (clk);
  lam_axi_if axi_port[NUM_SLICES] (clk);
  lam_apb_if apb_port (clk);

  logic          [ NUM_HOSTS-1:0] host_req_valid;
  logic          [ NUM_HOSTS-1:0] host_req_ready;
  lam_host_req_t [ NUM_HOSTS-1:0] host_req;
  logic          [ NUM_HOSTS-1:0] host_rsp_valid;
  logic          [ NUM_HOSTS-1:0] host_rsp_ready;
  lam_host_rsp_t [ NUM_HOSTS-1:0] host_rsp;
  logic          [ NUM_HOSTS-1:0] bi_valid;
  logic          [ NUM_HOSTS-1:0] bi_ready;
  lam_bi_t       [ NUM_HOSTS-1:0] bi;
  logic          [ NUM_HOSTS-1:0] bi_ack_valid;
  logic          [ NUM_HOSTS-1:0] bi_ack_ready;
  lam_bi_ack_t   [ NUM_HOSTS-1:0] bi_ack;
  logic          [NUM_SLICES-1:0] axi_awvalid;
  logic          [NUM_SLICES-1:0] axi_awready;
  lam_axi_ax_t   [NUM_SLICES-1:0] axi_aw;
  logic          [NUM_SLICES-1:0] axi_wvalid;
  logic          [NUM_SLICES-1:0] axi_wready;
  lam_axi_w_t    [NUM_SLICES-1:0] axi_w;
  logic          [NUM_SLICES-1:0] axi_bvalid;
  logic          [NUM_SLICES-1:0] axi_bready;
  lam_axi_b_t    [NUM_SLICES-1:0] axi_b;
  logic          [NUM_SLICES-1:0] axi_arvalid;
  logic          [NUM_SLICES-1:0] axi_arready;
  lam_axi_ax_t   [NUM_SLICES-1:0] axi_ar;
  logic          [NUM_SLICES-1:0] axi_rvalid;
  logic          [NUM_SLICES-1:0] axi_rready;
  lam_axi_r_t    [NUM_SLICES-1:0] axi_r;

  virtual lam_host_if host_vif[NUM_HOSTS];
  virtual lam_axi_if axi_vif[NUM_SLICES];

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : gen_host
    assign host_req_valid[h] = host_port[h].req_valid;
    assign host_req[h] = host_port[h].req;
    assign host_port[h].req_ready = host_req_ready[h];
    assign host_port[h].rsp_valid = host_rsp_valid[h];
    assign host_port[h].rsp = host_rsp[h];
    assign host_rsp_ready[h] = host_port[h].rsp_ready;
    assign host_port[h].bi_valid = bi_valid[h];
    assign host_port[h].bi = bi[h];
    assign bi_ready[h] = host_port[h].bi_ready;
    assign bi_ack_valid[h] = host_port[h].bi_ack_valid;
    assign bi_ack[h] = host_port[h].bi_ack;
    assign host_port[h].bi_ack_ready = bi_ack_ready[h];
    initial host_vif[h] = host_port[h];
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    assign axi_port[s].awvalid = axi_awvalid[s];
    assign axi_port[s].aw = axi_aw[s];
    assign axi_awready[s] = axi_port[s].awready;
    assign axi_port[s].wvalid = axi_wvalid[s];
    assign axi_port[s].w = axi_w[s];
    assign axi_wready[s] = axi_port[s].wready;
    assign axi_bvalid[s] = axi_port[s].bvalid;
    assign axi_b[s] = axi_port[s].b;
    assign axi_port[s].bready = axi_bready[s];
    assign axi_port[s].arvalid = axi_arvalid[s];
    assign axi_port[s].ar = axi_ar[s];
    assign axi_arready[s] = axi_port[s].arready;
    assign axi_rvalid[s] = axi_port[s].rvalid;
    assign axi_r[s] = axi_port[s].r;
    assign axi_port[s].rready = axi_rready[s];
    initial axi_vif[s] = axi_port[s];
  end

  // ENGINE
  lam_top dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req      (host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp      (host_rsp),
      .bi_valid      (bi_valid),
      .bi_ready      (bi_ready),
      .bi            (bi),
      .bi_ack_valid  (bi_ack_valid),
      .bi_ack_ready  (bi_ack_ready),
      .bi_ack        (bi_ack),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_aw        (axi_aw),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_w         (axi_w),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_b         (axi_b),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_ar        (axi_ar),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_r         (axi_r),
      .apb_psel      (apb_port.psel),
      .apb_penable   (apb_port.penable),
      .apb_pwrite    (apb_port.pwrite),
      .apb_paddr     (apb_port.paddr),
      .apb_pwdata    (apb_port.pwdata),
      .apb_pstrb     (apb_port.pstrb),
      .apb_pprot     (apb_port.pprot),
      .apb_pready    (apb_port.pready),
      .apb_prdata    (apb_port.prdata),
      .apb_pslverr   (apb_port.pslverr),
      .trace_valid   (ctl.trace_valid),
      .trace         (ctl.trace),
      .irq           (ctl.irq)
  );

  // PORT RULES
  logic powered = 1'b0;  // an edge has passed since power-up
  always @(posedge clk) powered <= 1'b1;

  lam_tb_chk port_chk (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .powered       (powered),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req      (host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp      (host_rsp),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_aw        (axi_aw),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_w         (axi_w),
      .axi_bready    (axi_bready),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_ar        (axi_ar),
      .axi_rready    (axi_rready),
      .apb_psel      (apb_port.psel),
      .apb_penable   (apb_port.penable),
      .apb_pready    (apb_port.pready),
      .apb_pslverr   (apb_port.pslverr),
      .trace_valid   (ctl.trace_valid),
      .irq           (ctl.irq)
  );

  // TEST
  lam_env env;
  lam_test test;
  string test_name;
  int unsigned seed;

  // The processes that draw numbers are seeded from +seed, so a run repeats
  // in any simulator.
  bit seeded;
  always @(posedge clk) begin
    if (env != null) begin
      if (!seeded) void'($urandom(seed));
      seeded = 1'b1;
      env.tick();
    end
  end

  bit drive_seeded;
  always @(negedge clk) begin
    if (env != null) begin
      if (!drive_seeded) void'($urandom(seed + 2));
      drive_seeded = 1'b1;
      env.drive();
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no test given: +test=NAME");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + 1));
    test = create_test(test_name);
    if (test == null) $fatal(1, "unknown test %s", test_name);
    wait (host_vif[NUM_HOSTS-1] != null && axi_vif[NUM_SLICES-1] != null);

    env = new(ctl, host_vif, axi_vif, apb_port, lam_cfg_pkg::LAM_COMBINE, lam_cfg_pkg::LAM_HALF,
              lam_cfg_pkg::LAM_ECC, lam_cfg_pkg::LAM_CAS128, seed);
    env.sb.verbose = $test$plusargs("verbose");
    test.env = env;
    env.mem.early = test.early_memory;
    test.cache_lines = lam_cfg_pkg::LAM_CACHE_LINES;
    test.back_invalidation = lam_cfg_pkg::LAM_BI;

    $display("test %s, seed %0d, build COMBINE=%0d HALF=%0d ECC=%0d CAS128=%0d BI=%0d", test_name, seed,
             lam_cfg_pkg::LAM_COMBINE, lam_cfg_pkg::LAM_HALF, lam_cfg_pkg::LAM_ECC, lam_cfg_pkg::LAM_CAS128,
             lam_cfg_pkg::LAM_BI);
    env.reset(16);
    if (test.needs_back_invalidation() && !lam_cfg_pkg::LAM_BI) begin
      $display("%s: the build has no back-invalidation, so the test checks only that READ_S and EVICT are refused",
               test_name);
      test.run_without_option();
    end else begin
      test.run();
    end
    env.finish(test.read_back);
    test.report();

    if (env.sb.errors != 0 || test.failed) $fatal(1, "FAIL %s: %0d errors", test_name, env.sb.errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
