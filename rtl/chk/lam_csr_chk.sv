// Assertions for lam_csr.
module lam_csr_chk
  import lam_pkg::*;
#(
    parameter bit LAM_BI = 1'b1,
    parameter bit LAM_PAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  xtbl_csr_ready,

    input logic       [NUM_SLICES-1:0] slice_csr_trace_valid,
    input lam_trace_t [NUM_SLICES-1:0] slice_csr_trace,
    input logic       [NUM_SLICES-1:0] trace_valid,
    input lam_trace_t [NUM_SLICES-1:0] trace,

    input logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] slice_csr_bi_timeout,
    input logic [BI_TIMEOUT_W-1:0]              csr_slice_bi_timeout,
    input logic [   NUM_HOSTS-1:0]              csr_slice_unresp,
    input logic [   NUM_HOSTS-1:0]              unresp_q,
    input logic [   NUM_HOSTS-1:0]              unresp_set,
    input logic [   NUM_HOSTS-1:0]              unresp_clear
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB MANAGER (properties of the manager)
  setup_then_access_a :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);

  access_held_a :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata}
  ));

  // APB SUBORDINATE
  ready_in_access_a :
  assert property (apb_pready |-> apb_psel && apb_penable);

  ready_pulse_a :
  assert property (apb_pready |=> !apb_pready);

  slverr_with_ready_a :
  assert property (apb_pslverr |-> apb_pready);

  no_access_in_clear_a :
  assert property (!xtbl_csr_ready |-> !apb_pready);

  // Register accesses take no wait state.
  register_no_wait_a :
  assert property (xtbl_csr_ready && apb_psel && !apb_penable && (apb_paddr < REG_EXTENT)
      |=> apb_pready);

  // TRACE PORT
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_trace
    trace_delay_a :
    assert property (trace_valid[slice] == $past(slice_csr_trace_valid[slice]));

    trace_payload_a :
    assert property (trace_valid[slice] |-> trace[slice] == $past(slice_csr_trace[slice]));

    if (!LAM_PAIR) begin : gen_no_pair
      no_pair_fields_a :
      assert property (trace_valid[slice] |-> !trace[slice].pair && (trace[slice].pair_entry == '0)
          && !trace[slice].applied && (trace[slice].kind != TR_PROBE));
    end
  end

  // BI_UNRESP
  unresp_out_a :
  assert property (csr_slice_unresp == unresp_q);

  timeout_nonzero_a :
  assert property (csr_slice_bi_timeout != '0);

  // Hosts that timed out in either slice, kept in a module-level vector
  // because the coverage simulator samples a signal declared in a generate
  // loop from its first iteration in |=> and $past.
  logic [NUM_HOSTS-1:0] timed_out;

  always_comb begin
    timed_out = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      timed_out = timed_out | slice_csr_bi_timeout[slice];
    end
  end

  if (LAM_BI) begin : gen_unresp
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_host
      set_from_timeout_a :
      assert property (timed_out[host] |=> unresp_set[host]);

      set_has_timeout_a :
      assert property (unresp_set[host] |-> $past(timed_out[host]));

      // A set in the cycle of a clear wins.
      set_wins_a :
      assert property (unresp_set[host] |=> unresp_q[host]);

      clear_a :
      assert property (unresp_clear[host] && !unresp_set[host] |=> !unresp_q[host]);

      hold_a :
      assert property (!unresp_clear[host] && !unresp_set[host] |=> $stable(unresp_q[host]));
    end
  end else begin : gen_no_unresp
    unresp_zero_a :
    assert property (unresp_q == '0);
  end

endmodule

bind lam_csr lam_csr_chk #(
    .LAM_BI  (LAM_BI),
    .LAM_PAIR(LAM_PAIR)
) csr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .xtbl_csr_ready       (xtbl_csr_ready),
    .slice_csr_trace_valid(slice_csr_trace_valid),
    .slice_csr_trace      (slice_csr_trace),
    .trace_valid          (trace_valid),
    .trace                (trace),
    .slice_csr_bi_timeout (slice_csr_bi_timeout),
    .csr_slice_bi_timeout (csr_slice_bi_timeout),
    .csr_slice_unresp     (csr_slice_unresp),
    .unresp_q             (unresp_q),
    .unresp_set           (unresp_set),
    .unresp_clear         (unresp_clear)
);
