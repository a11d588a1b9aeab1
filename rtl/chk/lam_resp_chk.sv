// Assertions for lam_resp, bound into every instance.
module lam_resp_chk
  import lam_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_resp_valid,
    input logic           [RBUF_IDX_W-1:0] pipe_resp_idx,
    input lam_slice_rsp_t                  pipe_resp,
    input logic                            wdone_resp_valid,
    input logic           [RBUF_IDX_W-1:0] wdone_resp_idx,
    input lam_slice_rsp_t                  wdone_resp,
    input logic                            resp_rbuf_free_valid,
    input logic           [RBUF_IDX_W-1:0] resp_rbuf_free_idx,
    input logic                            slice_hport_rsp_valid,
    input lam_slice_rsp_t                  slice_hport_rsp,
    input logic           [ NUM_HOSTS-1:0] hport_slice_rsp_credit,
    input logic                            pipe_resp_release,

    // internal state
    input logic [NUM_HOSTS-1:0] list_valid,
    input logic [NUM_HOSTS-1:0] has_credit,
    input logic                 pick_valid
);

  // SCOREBOARD
  // Each completion is kept by entry until it is sent, with its place in
  // its host's order, and credits are counted from the ports.
  logic [RBUF_ENTRIES-1:0] pending_q;
  lam_slice_rsp_t [RBUF_ENTRIES-1:0] stored_q;
  int order_q[RBUF_ENTRIES];
  int pushed_q[NUM_HOSTS];
  int sent_q[NUM_HOSTS];
  int credit_q[NUM_HOSTS];
  logic [HOST_W-1:0] sent_host;
  logic pair_same_host;
  lam_slice_rsp_t wdone_expected;

  assign sent_host = slice_hport_rsp.host;
  assign pair_same_host = pipe_resp_valid && wdone_resp_valid
      && (pipe_resp.host == wdone_resp.host);

  always_comb begin
    wdone_expected = wdone_resp;
    wdone_expected.rsp.data = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        pushed_q[host] <= 0;
        sent_q[host]   <= 0;
        credit_q[host] <= RSP_CREDITS;
      end
    end else begin
      if (slice_hport_rsp_valid) begin
        pending_q[resp_rbuf_free_idx] <= 1'b0;
        sent_q[sent_host] <= sent_q[sent_host] + 1;
      end
      if (pipe_resp_valid) begin
        pending_q[pipe_resp_idx] <= 1'b1;
        stored_q[pipe_resp_idx]  <= pipe_resp;
        order_q[pipe_resp_idx]   <= pushed_q[pipe_resp.host];
        pushed_q[pipe_resp.host] <= pushed_q[pipe_resp.host] + 1;
      end
      // The D7 completion goes first when both are for one host.
      if (wdone_resp_valid) begin
        pending_q[wdone_resp_idx] <= 1'b1;
        stored_q[wdone_resp_idx]  <= wdone_expected;
        order_q[wdone_resp_idx]   <= pushed_q[wdone_resp.host] + int'(pair_same_host);
        pushed_q[wdone_resp.host] <= pushed_q[wdone_resp.host] + 1 + int'(pair_same_host);
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        credit_q[host] <= credit_q[host] + int'(hport_slice_rsp_credit[host])
            - int'(slice_hport_rsp_valid && (sent_host == HOST_W'(host)));
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sampling the asynchronous reset on the clock is intended here.
  /* verilator lint_off SYNCASYNCNET */
  // Checked from the second edge in reset: a reset that is low from power-up
  // has no falling edge in simulation, so the flops take it at the first edge.
  valid_low_in_reset_a :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n [*2] |->
      !slice_hport_rsp_valid && !resp_rbuf_free_valid);
  /* verilator lint_on SYNCASYNCNET */

  // COMPLETIONS
  completion_to_free_entry_a :
  assert property (pipe_resp_valid |-> !pending_q[pipe_resp_idx]
      || (slice_hport_rsp_valid && (resp_rbuf_free_idx == pipe_resp_idx)));

  wdone_to_free_entry_a :
  assert property (wdone_resp_valid |-> !pending_q[wdone_resp_idx]
      || (slice_hport_rsp_valid && (resp_rbuf_free_idx == wdone_resp_idx)));

  completions_to_distinct_entries_a :
  assert property (pipe_resp_valid && wdone_resp_valid |-> pipe_resp_idx != wdone_resp_idx);

  // DELIVERY
  free_with_response_a :
  assert property (resp_rbuf_free_valid == slice_hport_rsp_valid);

  sent_entry_pending_a :
  assert property (slice_hport_rsp_valid |-> pending_q[resp_rbuf_free_idx]);

  sent_as_completed_a :
  assert property (slice_hport_rsp_valid |-> slice_hport_rsp === stored_q[resp_rbuf_free_idx]);

  sent_in_host_order_a :
  assert property (slice_hport_rsp_valid |-> order_q[resp_rbuf_free_idx] == sent_q[sent_host]);

  // CREDITS
  sent_with_credit_a :
  assert property (slice_hport_rsp_valid |-> credit_q[sent_host] > 0);

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_host
    credit_bounded_a :
    assert property (credit_q[host] <= RSP_CREDITS);
  end

  // PROGRESS
  // A host with a credit and a waiting response is never passed over for
  // no one, except in a cycle with a release.
  work_conserving_a :
  assert property ((list_valid & has_credit) != '0 && !pipe_resp_release |-> pick_valid);

  no_pick_at_release_a :
  assert property (pipe_resp_release |-> !pick_valid);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({slice_hport_rsp_valid, resp_rbuf_free_valid, list_valid}));

  response_known_a :
  assert property (slice_hport_rsp_valid |-> !$isunknown(
      {
        resp_rbuf_free_idx,
        slice_hport_rsp.host,
        slice_hport_rsp.rsp.tag,
        slice_hport_rsp.rsp.status
      }
  ));

  // COVERAGE
  every_host_waiting_c :
  cover property (&list_valid);

  host_out_of_credit_c :
  cover property (list_valid != '0 && (list_valid & has_credit) == '0);

endmodule

bind lam_resp lam_resp_chk resp_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_resp_valid       (pipe_resp_valid),
    .pipe_resp_idx         (pipe_resp_idx),
    .pipe_resp             (pipe_resp),
    .wdone_resp_valid      (wdone_resp_valid),
    .wdone_resp_idx        (wdone_resp_idx),
    .wdone_resp            (wdone_resp),
    .resp_rbuf_free_valid  (resp_rbuf_free_valid),
    .resp_rbuf_free_idx    (resp_rbuf_free_idx),
    .slice_hport_rsp_valid (slice_hport_rsp_valid),
    .slice_hport_rsp       (slice_hport_rsp),
    .hport_slice_rsp_credit(hport_slice_rsp_credit),
    .pipe_resp_release     (pipe_resp_release),
    .list_valid            (list_valid_q),
    .has_credit            (has_credit),
    .pick_valid            (pick_valid)
);
