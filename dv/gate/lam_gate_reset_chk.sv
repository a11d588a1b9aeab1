// Control outputs of the engine netlist, known at every edge after the first reset.
module lam_gate_reset_chk
  import lam_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [ NUM_HOSTS-1:0] host_req_ready,
    input logic [ NUM_HOSTS-1:0] host_rsp_valid,
    input logic [ NUM_HOSTS-1:0] bi_valid,
    input logic [ NUM_HOSTS-1:0] bi_ack_ready,
    input logic [NUM_SLICES-1:0] axi_awvalid,
    input logic [NUM_SLICES-1:0] axi_wvalid,
    input logic [NUM_SLICES-1:0] axi_bready,
    input logic [NUM_SLICES-1:0] axi_arvalid,
    input logic [NUM_SLICES-1:0] axi_rready,
    input logic                  apb_pready,
    input logic [NUM_SLICES-1:0] trace_valid,
    input logic                  irq
);

  localparam int unsigned CONTROL_BITS = 4 * NUM_HOSTS + 5 * NUM_SLICES + 1 + NUM_SLICES + 1;

  logic [CONTROL_BITS-1:0] control;

  assign control = {
    host_req_ready, host_rsp_valid, bi_valid, bi_ack_ready, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid,
    axi_rready, apb_pready, trace_valid, irq
  };

  int unsigned unknown_at_start;
  int unsigned checked_edges;
  int unsigned failed_edges;
  bit reset_seen;

  // START STATE
  // Sampled before the first reset, to show that the run starts from unknown
  // values rather than from zero.
  initial begin
    #0.5ns;
    for (int unsigned position = 0; position < CONTROL_BITS; position++) begin
      if ($isunknown(control[position])) unknown_at_start++;
    end
  end

  always @(negedge rst_n) reset_seen = 1'b1;

  // EVERY EDGE OUT OF RESET
  always @(posedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      checked_edges++;
      if ($isunknown(control)) begin
        failed_edges++;
        if (failed_edges <= 8) $error("reset from X: unknown control output at %0t: %b", $time, control);
      end
    end
  end

  final begin
    $display("reset from X: %0d of %0d control bits unknown before reset, %0d edges checked after it, %0d with an unknown",
             unknown_at_start, CONTROL_BITS, checked_edges, failed_edges);
    if (unknown_at_start == 0) $error("reset from X: every control output was known before reset");
    if (checked_edges == 0) $error("reset from X: no edge was checked after reset");
  end

endmodule

bind tb lam_gate_reset_chk reset_chk (
    .clk           (clk),
    .rst_n         (ctl.rst_n),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .bi_valid      (bi_valid),
    .bi_ack_ready  (bi_ack_ready),
    .axi_awvalid   (axi_awvalid),
    .axi_wvalid    (axi_wvalid),
    .axi_bready    (axi_bready),
    .axi_arvalid   (axi_arvalid),
    .axi_rready    (axi_rready),
    .apb_pready    (apb_port.pready),
    .trace_valid   (ctl.trace_valid),
    .irq           (ctl.irq)
);
