// Formal harness of the BI tracker at its full size, with a shadow of every BI pair.
module lam_bi_trk_formal
  import lam_pkg::*;
#(
    parameter int unsigned LOCKS_USED = 2,  // lock entries that ask, from entry 0
    parameter int unsigned RECALLS_USED = 2,  // recall slots that ask, from slot 0
    parameter int unsigned TIMEOUT_MAX = 6,  // largest BI_TIMEOUT presented

    localparam int unsigned SOURCE_W = $clog2(BI_SOURCES)
) (
    input logic clk,

    // requests
    input logic                    lock_valid,
    input logic [  LOCK_IDX_W-1:0] lock_index,
    input logic [ LINE_ADDR_W-1:0] lock_line,
    input logic [   NUM_HOSTS-1:0] lock_hosts,
    input logic                    recall_valid,
    input logic [RECALL_IDX_W-1:0] recall_slot,
    input logic [ LINE_ADDR_W-1:0] recall_line,
    input logic [   NUM_HOSTS-1:0] recall_hosts,

    // host ports
    input logic       [NUM_HOSTS-1:0] bi_ready,
    input logic       [NUM_HOSTS-1:0] ack_valid,
    input lam_bi_id_t [NUM_HOSTS-1:0] ack,

    // registers
    input logic [BI_TIMEOUT_W-1:0] timeout,
    input logic [   NUM_HOSTS-1:0] unresp
);

  typedef logic [NUM_HOSTS-1:0] host_mask_t;

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // BI TRACKER
  logic lock_ready;
  logic lock_done_valid;
  logic [LOCK_IDX_W-1:0] lock_done_index;
  logic recall_ready;
  logic recall_done_valid;
  logic [RECALL_IDX_W-1:0] recall_done_slot;
  logic [NUM_HOSTS-1:0] bi_valid;
  lam_bi_t [NUM_HOSTS-1:0] bi;
  host_mask_t timeout_report;
  logic unused_err_valid;
  lam_err_rec_t unused_err;
  logic unused_evt_sent;
  logic unused_evt_timeout;
  logic unused_evt_stray;

  lam_bi_trk #(
      .SLICE_ID(0)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lock_bi_req_valid         (lock_valid),
      .lock_bi_req_lock          (lock_index),
      .lock_bi_req_line          (lock_line),
      .lock_bi_req_hosts         (lock_hosts),
      .bi_lock_req_ready         (lock_ready),
      .bi_lock_done_valid        (lock_done_valid),
      .bi_lock_done_lock         (lock_done_index),
      .sfilt_bi_recall_valid     (recall_valid),
      .sfilt_bi_recall_slot      (recall_slot),
      .sfilt_bi_recall_line      (recall_line),
      .sfilt_bi_recall_hosts     (recall_hosts),
      .bi_sfilt_recall_ready     (recall_ready),
      .bi_sfilt_recall_done_valid(recall_done_valid),
      .bi_sfilt_recall_done_slot (recall_done_slot),
      .slice_hport_bi_valid      (bi_valid),
      .slice_hport_bi            (bi),
      .hport_slice_bi_ready      (bi_ready),
      .hport_slice_bi_ack_valid  (ack_valid),
      .hport_slice_bi_ack        (ack),
      .csr_bi_timeout            (timeout),
      .csr_unresp                (unresp),
      .bi_csr_timeout            (timeout_report),
      .bi_csr_err_valid          (unused_err_valid),
      .bi_csr_err                (unused_err),
      .bi_evt_sent               (unused_evt_sent),
      .bi_evt_timeout            (unused_evt_timeout),
      .bi_evt_stray              (unused_evt_stray)
  );

  // UNIT SIGNALS
  logic [BI_SOURCES-1:0] busy;
  host_mask_t [BI_SOURCES-1:0] send;
  host_mask_t [BI_SOURCES-1:0] pend;
  host_mask_t ack_match;
  host_mask_t timeout_hosts;
  logic [SOURCE_W-1:0] timeout_source;
  host_mask_t clear_hosts;
  host_mask_t queue_pop;

  assign busy = dut.busy_q;
  assign send = dut.send_q;
  assign pend = dut.pend_q;
  assign ack_match = dut.ack_match;
  assign timeout_hosts = dut.timeout_hosts;
  assign timeout_source = dut.timeout_source_q;
  assign clear_hosts = dut.clear_hosts;
  assign queue_pop = dut.queue_pop;

  // REQUESTS AND DONE REPORTS OF THE CYCLE
  logic [SOURCE_W-1:0] lock_source;
  logic [SOURCE_W-1:0] recall_source;
  logic [BI_SOURCES-1:0] request;
  host_mask_t [BI_SOURCES-1:0] request_hosts;
  logic [BI_SOURCES-1:0] done;

  assign lock_source = SOURCE_W'(lock_index);
  assign recall_source = SOURCE_W'(LOCK_ENTRIES + int'(recall_slot));

  always_comb begin
    request = '0;
    request_hosts = '0;
    done = '0;
    if (lock_valid) begin
      request[lock_source] = 1'b1;
      request_hosts[lock_source] = lock_hosts;
    end
    if (recall_valid) begin
      request[recall_source] = 1'b1;
      request_hosts[recall_source] = recall_hosts;
    end
    if (lock_done_valid) begin
      done[lock_done_index] = 1'b1;
    end
    if (recall_done_valid) begin
      done[LOCK_ENTRIES+int'(recall_done_slot)] = 1'b1;
    end
  end

  // SHADOW STATE
  // A use runs from a request to its done report. A pair (source, host) is
  // open from the request until it ends by a matching BI_ACK, by the
  // source's timeout or by the host's mark, and sent once the port has
  // taken its BI.
  logic [BI_SOURCES-1:0] outstanding_q;
  logic [BI_SOURCES-1:0] gen_q;
  host_mask_t [BI_SOURCES-1:0] open_q;
  host_mask_t [BI_SOURCES-1:0] sent_q;
  host_mask_t own_mark_q;
  host_mask_t marked;
  host_mask_t ack_expected;
  host_mask_t [BI_SOURCES-1:0] ack_end;
  host_mask_t [BI_SOURCES-1:0] timeout_end;
  host_mask_t [BI_SOURCES-1:0] mark_end;
  host_mask_t [BI_SOURCES-1:0] open_next;
  logic [NUM_HOSTS-1:0][SOURCE_W-1:0] ack_source;
  logic [NUM_HOSTS-1:0][SOURCE_W-1:0] bi_source;
  host_mask_t ack_known;

  assign marked = unresp | own_mark_q;

  always_comb begin
    ack_end = '0;
    ack_expected = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      ack_source[host] = {ack[host].recall, ack[host].index};
      bi_source[host] = {bi[host].id.recall, bi[host].id.index};
      ack_known[host] = (ack[host].slice == 1'b0)
          && (!ack[host].recall || (int'(ack[host].index) < RECALL_SLOTS));
      if (ack_valid[host] && ack_known[host] && !marked[host]
          && open_q[ack_source[host]][host] && sent_q[ack_source[host]][host]
          && (ack[host].gen == gen_q[ack_source[host]])) begin
        ack_expected[host] = 1'b1;
        ack_end[ack_source[host]][host] = 1'b1;
      end
    end
    timeout_end = '0;
    if (timeout_hosts != '0) begin
      timeout_end[timeout_source] = timeout_hosts & open_q[timeout_source];
    end
    for (int source = 0; source < BI_SOURCES; source++) begin
      mark_end[source] = open_q[source] & clear_hosts & ~ack_end[source] & ~timeout_end[source];
      if (request[source]) begin
        open_next[source] = request_hosts[source] & ~clear_hosts;
      end else begin
        open_next[source] = open_q[source] & ~ack_end[source] & ~timeout_end[source]
            & ~mark_end[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      gen_q <= '0;
      open_q <= '0;
      sent_q <= '0;
      own_mark_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q | request) & ~done;
      gen_q <= gen_q ^ request;
      open_q <= open_next;
      own_mark_q <= (own_mark_q | timeout_hosts) & ~unresp;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (queue_pop[host]) begin
          sent_q[bi_source[host]][host] <= 1'b1;
        end
      end
      for (int source = 0; source < BI_SOURCES; source++) begin
        if (request[source]) begin
          sent_q[source] <= '0;
        end
      end
    end
  end

  // ENVIRONMENT
  // A source asks only while it has no use outstanding. The search is cut
  // down by letting only the first sources ask and keeping BI_TIMEOUT small.
  // BI_ACKs, the ports' ready and the marks are free.
  always_comb begin
    if (!rst_n) begin
      assume (!lock_valid && !recall_valid);
    end else begin
      if (lock_valid) begin
        assume (!outstanding_q[lock_source] && (int'(lock_index) < LOCKS_USED));
      end
      if (recall_valid) begin
        assume (!outstanding_q[recall_source] && (int'(recall_slot) < RECALLS_USED));
      end
      assume (int'(timeout) <= TIMEOUT_MAX);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin

      // every pair ends exactly once, by its answer, its timeout or its
      // host's mark: the unit's masks are the open pairs
      for (int source = 0; source < BI_SOURCES; source++) begin
        assert ((send[source] | pend[source]) == open_q[source]);
        assert ((send[source] & sent_q[source]) == '0);
        if (busy[source]) begin
          assert (outstanding_q[source]);
        end
      end
      if (timeout_hosts != '0) begin
        assert ((timeout_hosts & ~open_q[timeout_source]) == '0);
        assert ((timeout_hosts & ack_end[timeout_source]) == '0);
      end
      assert (clear_hosts == (marked | timeout_hosts));

      // a BI_ACK ends a pair only with the source's current generation,
      // once the port has taken the BI
      assert (ack_match == ack_expected);

      // a done report comes once a use, when nothing is unsent or pending
      if (lock_done_valid) begin
        assert (outstanding_q[lock_done_index] && !busy[lock_done_index]
                && (open_q[lock_done_index] == '0));
      end
      if (recall_done_valid) begin
        assert (outstanding_q[LOCK_ENTRIES+int'(recall_done_slot)]
                && !busy[LOCK_ENTRIES+int'(recall_done_slot)]
                && (open_q[LOCK_ENTRIES+int'(recall_done_slot)] == '0));
      end

      // no BI to a marked host, and a BI that the port takes is of an open,
      // unsent pair with the source's generation
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (bi_valid[host]) begin
          assert (!marked[host]);
        end
        if (queue_pop[host]) begin
          assert (open_q[bi_source[host]][host] && !sent_q[bi_source[host]][host]);
          assert (bi[host].id.gen == gen_q[bi_source[host]]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (lock_done_valid);
      cover (recall_done_valid);
      cover (ack_match != '0);
      cover (timeout_hosts != '0);
      cover (ack_valid[0] && ack_known[0] && open_q[ack_source[0]][0]
             && sent_q[ack_source[0]][0] && (ack[0].gen != gen_q[ack_source[0]]));
      cover ((timeout_hosts != '0) && (ack_match != '0));
    end
  end

endmodule
