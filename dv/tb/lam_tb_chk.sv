module lam_tb_chk
  import lam_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           powered,
    input logic          [ NUM_HOSTS-1:0] host_req_valid,
    input logic          [ NUM_HOSTS-1:0] host_req_ready,
    input lam_host_req_t [ NUM_HOSTS-1:0] host_req,
    input logic          [ NUM_HOSTS-1:0] host_rsp_valid,
    input logic          [ NUM_HOSTS-1:0] host_rsp_ready,
    input lam_host_rsp_t [ NUM_HOSTS-1:0] host_rsp,
    input logic          [NUM_SLICES-1:0] axi_awvalid,
    input logic          [NUM_SLICES-1:0] axi_awready,
    input lam_axi_ax_t   [NUM_SLICES-1:0] axi_aw,
    input logic          [NUM_SLICES-1:0] axi_wvalid,
    input logic          [NUM_SLICES-1:0] axi_wready,
    input lam_axi_w_t    [NUM_SLICES-1:0] axi_w,
    input logic          [NUM_SLICES-1:0] axi_bready,
    input logic          [NUM_SLICES-1:0] axi_arvalid,
    input logic          [NUM_SLICES-1:0] axi_arready,
    input lam_axi_ax_t   [NUM_SLICES-1:0] axi_ar,
    input logic          [NUM_SLICES-1:0] axi_rready,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic          [NUM_SLICES-1:0] trace_valid,
    input logic                           irq
);

  default clocking @(posedge clk);
  endclocking

  // QUIET IN RESET
  // Not at the first edge after power-up: a flop whose synchronized reset
  // starts low sees no falling edge and resets only at that clock edge.
  in_reset_a :
  assert property (powered && !rst_n |-> host_req_ready == '0 && host_rsp_valid == '0 && axi_awvalid == '0
                   && axi_wvalid == '0 && axi_arvalid == '0 && axi_rready == '0 && axi_bready == '0
                   && trace_valid == '0 && !apb_pready && !irq);

  // KNOWN CONTROL OUT OF RESET
  control_known_a :
  assert property (disable iff (!rst_n) !$isunknown(
      {host_req_ready, host_rsp_valid, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, trace_valid, irq}
  ));

  apb_known_a :
  assert property (disable iff (!rst_n) apb_psel && apb_penable |-> !$isunknown({apb_pready, apb_pslverr}));

  // RESPONSE CHANNELS HOLD UNTIL TAKEN
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : gen_host
    rsp_hold_a :
    assert property (disable iff (!rst_n)
        host_rsp_valid[h] && !host_rsp_ready[h] |=> host_rsp_valid[h] && $stable(host_rsp[h]));

    rsp_known_a :
    assert property (disable iff (!rst_n) host_rsp_valid[h] |-> !$isunknown(host_rsp[h]));
  end

  // AXI REQUEST CHANNELS HOLD UNTIL TAKEN
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    ar_hold_a :
    assert property (disable iff (!rst_n) axi_arvalid[s] && !axi_arready[s] |=> axi_arvalid[s] && $stable(axi_ar[s]));

    aw_hold_a :
    assert property (disable iff (!rst_n) axi_awvalid[s] && !axi_awready[s] |=> axi_awvalid[s] && $stable(axi_aw[s]));

    w_hold_a :
    assert property (disable iff (!rst_n) axi_wvalid[s] && !axi_wready[s] |=> axi_wvalid[s] && $stable(axi_w[s]));

    // RREADY and BREADY stay high once raised
    rready_held_a :
    assert property (disable iff (!rst_n) axi_rready[s] |=> axi_rready[s]);

    bready_held_a :
    assert property (disable iff (!rst_n) axi_bready[s] |=> axi_bready[s]);

    ax_known_a :
    assert property (disable iff (!rst_n)
        (axi_arvalid[s] |-> !$isunknown(axi_ar[s])) and (axi_awvalid[s] |-> !$isunknown(axi_aw[s]))
        and (axi_wvalid[s] |-> !$isunknown(axi_w[s])));
  end

endmodule
