// Formal harness of the BI tracker at a reduced size, with a shadow of every BI pair.
module lam_bi_trk_formal
  import lam_pkg::*;
#(
    parameter int unsigned LOCK_SOURCES = 2,
    parameter int unsigned RECALL_SOURCES = 2,
    parameter int unsigned HOSTS = 2,
    parameter int unsigned TIMEOUT_W = 3,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter bit CHECK_TIME = 1'b1,  // time bound and its invariants
    localparam int unsigned SOURCES = LOCK_SOURCES + RECALL_SOURCES,
    localparam int unsigned LOCK_W = $clog2(LOCK_SOURCES),
    localparam int unsigned SOURCE_W = LOCK_W + 1,
    localparam int unsigned HOST_INDEX_W = $clog2(HOSTS),
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned AGE_W = TIMEOUT_W + SOURCE_W + 1
) (
    input logic clk,

    // requests
    input logic                    lock_valid,
    input logic [  LOCK_IDX_W-1:0] lock_index,
    input logic [ LINE_ADDR_W-1:0] lock_line,
    input logic [       HOSTS-1:0] lock_hosts,
    input logic                    recall_valid,
    input logic [RECALL_IDX_W-1:0] recall_slot,
    input logic [ LINE_ADDR_W-1:0] recall_line,
    input logic [       HOSTS-1:0] recall_hosts,

    // host ports
    input logic       [HOSTS-1:0] bi_ready,
    input logic       [HOSTS-1:0] ack_valid,
    input lam_bi_id_t [HOSTS-1:0] ack,

    // registers
    input logic [TIMEOUT_W-1:0] timeout,
    input logic [    HOSTS-1:0] unresp
);

  typedef logic [HOSTS-1:0] host_mask_t;

  // PARAMETER CHECK
  // The deadline of a busy source must not come round again before its
  // pairs have ended, or the time invariants below do not hold.
  if (2 ** TIMEOUT_W <= SOURCES + 2) begin : gen_size_check
    $error("lam_bi_trk_formal needs a cycle count longer than the sources plus two");
  end

  // IDENTIFIER DECODE
  function automatic logic [SOURCE_W-1:0] id_source(lam_bi_id_t id);
    return {id.recall, id.index[LOCK_W-1:0]};
  endfunction

  function automatic logic id_known(lam_bi_id_t id);
    return (id.slice == 1'b0) && (int'(id.index) < (id.recall ? RECALL_SOURCES : LOCK_SOURCES));
  endfunction

  function automatic logic source_known(logic [SOURCE_W-1:0] source);
    return source[SOURCE_W-1] ? (int'(source[LOCK_W-1:0]) < RECALL_SOURCES) : 1'b1;
  endfunction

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
  logic [HOSTS-1:0] bi_valid;
  lam_bi_t [HOSTS-1:0] bi;
  host_mask_t timeout_report;
  logic unused_err_valid;
  lam_err_rec_t unused_err;
  logic unused_evt_sent;
  logic unused_evt_timeout;
  logic unused_evt_stray;

  lam_bi_trk #(
      .SLICE_ID      (0),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .LOCK_SOURCES  (LOCK_SOURCES),
      .RECALL_SOURCES(RECALL_SOURCES),
      .HOSTS         (HOSTS),
      .TIMEOUT_W     (TIMEOUT_W)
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
  logic [SOURCES-1:0] busy;
  logic [SOURCES-1:0] unit_gen;
  host_mask_t [SOURCES-1:0] send;
  host_mask_t [SOURCES-1:0] pend;
  host_mask_t unit_own_mark;
  host_mask_t ack_match;
  host_mask_t timeout_hosts;
  logic timeout_valid;
  logic [SOURCE_W-1:0] timeout_source;
  host_mask_t clear_hosts;
  host_mask_t queue_pop;
  logic [HOSTS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  lam_bi_t [HOSTS-1:0][QUEUE_DEPTH-1:0] queue_entry;
  logic load_valid;
  logic [HOST_INDEX_W-1:0] load_host;
  logic [SOURCE_W-1:0] load_source;
  logic [LOCK_SOURCES-1:0] lock_done_waiting;
  logic [RECALL_SOURCES-1:0] recall_done_waiting;
  logic [TIMEOUT_W-1:0] now;
  logic [TIMEOUT_W-1:0] deadline[SOURCES];
  logic [SOURCES-1:0] expired;
  logic [SOURCE_W-1:0] timeout_last;
  logic timeout_pick_valid;
  logic [SOURCE_W-1:0] timeout_pick_index;

  assign busy = dut.busy_q;
  assign unit_gen = dut.gen_q;
  assign send = dut.send_q;
  assign pend = dut.pend_q;
  assign unit_own_mark = dut.own_mark_q;
  assign ack_match = dut.ack_match;
  assign timeout_hosts = dut.timeout_hosts;
  assign timeout_valid = dut.timeout_valid_q;
  assign timeout_source = dut.timeout_source_q;
  assign clear_hosts = dut.clear_hosts;
  assign queue_pop = dut.queue_pop;
  assign queue_count = dut.queue_count;
  assign queue_entry = dut.queue_entry;
  assign load_valid = dut.load_valid_q;
  assign load_host = dut.load_host_q;
  assign load_source = dut.load_source_q;
  assign lock_done_waiting = dut.lock_done_q;
  assign recall_done_waiting = dut.recall_done_q;
  assign now = dut.now_q;
  assign deadline = dut.deadline_q;
  assign expired = dut.expired_q;
  assign timeout_last = dut.timeout_arb.last_q;
  assign timeout_pick_valid = dut.timeout_pick_valid;
  assign timeout_pick_index = dut.timeout_pick_index;

  // REQUESTS AND DONE REPORTS OF THE CYCLE
  logic [SOURCE_W-1:0] lock_source;
  logic [SOURCE_W-1:0] recall_source;
  logic [SOURCES-1:0] request;
  host_mask_t [SOURCES-1:0] request_hosts;
  logic [SOURCES-1:0] done;
  logic [SOURCES-1:0] done_waiting;

  assign lock_source   = {1'b0, lock_index[LOCK_W-1:0]};
  assign recall_source = {1'b1, LOCK_W'(recall_slot)};
  assign done_waiting  = {recall_done_waiting, lock_done_waiting};

  always_comb begin
    request = '0;
    request_hosts = '0;
    done = '0;
    if (lock_valid) begin
      request[lock_source] = 1'b1;
      request_hosts[lock_source] = lock_hosts;
    end
    if (recall_valid) begin
      request[LOCK_SOURCES+int'(recall_slot)] = 1'b1;
      request_hosts[LOCK_SOURCES+int'(recall_slot)] = recall_hosts;
    end
    if (lock_done_valid) begin
      done[lock_done_index[LOCK_W-1:0]] = 1'b1;
    end
    if (recall_done_valid) begin
      done[LOCK_SOURCES+int'(recall_done_slot)] = 1'b1;
    end
  end

  // SHADOW STATE
  // A use runs from a request to its done report. A pair (source, host) is
  // open from the request until it ends by a matching BI_ACK, by the
  // source's timeout or by the host's mark, and sent once the port has
  // taken its BI.
  logic [SOURCES-1:0] outstanding_q;
  logic [SOURCES-1:0] gen_q;
  host_mask_t [SOURCES-1:0] open_q;
  host_mask_t [SOURCES-1:0] sent_q;
  host_mask_t own_mark_q;
  host_mask_t marked;
  host_mask_t ack_expected;
  host_mask_t [SOURCES-1:0] ack_end;
  host_mask_t [SOURCES-1:0] timeout_end;
  host_mask_t [SOURCES-1:0] mark_end;
  host_mask_t [SOURCES-1:0] open_next;
  logic [HOSTS-1:0][SOURCE_W-1:0] ack_source;
  logic [HOSTS-1:0][SOURCE_W-1:0] bi_source;
  host_mask_t ack_known;

  assign marked = unresp | own_mark_q;

  always_comb begin
    ack_end = '0;
    ack_expected = '0;
    for (int host = 0; host < HOSTS; host++) begin
      ack_source[host] = id_source(ack[host]);
      bi_source[host]  = id_source(bi[host].id);
      ack_known[host]  = id_known(ack[host]);
      if (ack_valid[host] && ack_known[host]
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
    for (int source = 0; source < SOURCES; source++) begin
      mark_end[source] = open_q[source] & clear_hosts & ~ack_end[source] & ~timeout_end[source];
      if (request[source]) begin
        open_next[source] = request_hosts[source] & ~clear_hosts;
      end else begin
        open_next[source] = open_q[source] & ~ack_end[source] & ~timeout_end[source]
            & ~mark_end[source];
      end
    end
  end

  // hosts marked in the cycle before
  host_mask_t marked_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      gen_q <= '0;
      open_q <= '0;
      sent_q <= '0;
      own_mark_q <= '0;
      marked_last_q <= '0;
    end else begin
      marked_last_q <= marked;
      outstanding_q <= (outstanding_q | request) & ~done;
      gen_q <= gen_q ^ request;
      open_q <= open_next;
      own_mark_q <= (own_mark_q | timeout_hosts) & ~unresp;
      for (int host = 0; host < HOSTS; host++) begin
        if (queue_pop[host]) begin
          sent_q[bi_source[host]][host] <= 1'b1;
        end
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (request[source]) begin
          sent_q[source] <= '0;
        end
      end
    end
  end

  // TIME OF EACH USE
  // age_q counts the cycles since the request and limit_q holds the timeout
  // taken with it. start_q holds the timeout pick's last choice at the
  // expiry, from which the wait for the timeout stage is measured.
  logic [SOURCES-1:0][AGE_W-1:0] age_q;
  logic [SOURCES-1:0][TIMEOUT_W-1:0] limit_q;
  logic [SOURCES-1:0][SOURCE_W-1:0] start_q;
  logic [SOURCE_W-1:0] timeout_next_last;

  assign timeout_next_last = timeout_pick_valid ? timeout_pick_index : timeout_last;

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (request[source]) begin
        age_q[source]   <= AGE_W'(1);
        limit_q[source] <= (timeout == '0) ? TIMEOUT_W'(1) : timeout;
      end else if (age_q[source] != '1) begin
        age_q[source] <= age_q[source] + 1'b1;
      end
      if (!expired[source]) begin
        start_q[source] <= timeout_next_last;
      end
    end
  end

  // cyclic distances in the timeout pick's order
  function automatic int travelled(logic [SOURCE_W-1:0] from, logic [SOURCE_W-1:0] to);
    return (to >= from) ? int'(to) - int'(from) : int'(to) + SOURCES - int'(from);
  endfunction

  function automatic int ahead(logic [SOURCE_W-1:0] from, logic [SOURCE_W-1:0] to);
    return (to > from) ? int'(to) - int'(from) : int'(to) + SOURCES - int'(from);
  endfunction

  // ENVIRONMENT
  // A source asks only while it has no use outstanding, and only the
  // sources that exist ask. BI_ACKs (any identifier), the ports' ready,
  // BI_TIMEOUT and BI_UNRESP are free.
  always_comb begin
    if (!rst_n) begin
      assume (!lock_valid && !recall_valid);
    end else begin
      if (lock_valid) begin
        assume ((int'(lock_index) < LOCK_SOURCES) && !outstanding_q[lock_source]);
      end
      if (recall_valid) begin
        assume ((int'(recall_slot) < RECALL_SOURCES)
                && !outstanding_q[LOCK_SOURCES+int'(recall_slot)]);
      end
    end
  end

  // PLACES OF EACH UNSENT PAIR
  // The load stage and the host queues hold the BIs picked but not yet taken
  // by a port. For each pair, count the places that hold its BI.
  logic [SOURCES-1:0][HOSTS-1:0][1:0] places;

  always_comb begin
    places = '0;
    for (int host = 0; host < HOSTS; host++) begin
      if (load_valid && (int'(load_host) == host) && source_known(load_source)) begin
        places[load_source][host] = places[load_source][host] + 2'd1;
      end
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if ((int'(queue_count[host]) > slot) && id_known(queue_entry[host][slot].id)) begin
          places[id_source(queue_entry[host][slot].id)][host] =
              places[id_source(queue_entry[host][slot].id)][host] + 2'd1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin

      // every pair ends exactly once, by its answer, its timeout or its
      // host's mark: the unit's masks are the open pairs
      for (int source = 0; source < SOURCES; source++) begin
        assert ((send[source] | pend[source]) == open_q[source]);
        assert ((send[source] & sent_q[source]) == '0);
        if (busy[source]) begin
          assert (outstanding_q[source]);
        end
      end
      if (timeout_hosts != '0) begin
        assert ((timeout_hosts & ~open_q[timeout_source]) == '0);
        assert ((timeout_hosts & ack_end[timeout_source]) == '0);
        assert ((open_q[timeout_source] & ~ack_end[timeout_source] & ~timeout_hosts & ~marked)
                == '0);
      end
      assert (clear_hosts == (marked | timeout_hosts));

      // a BI_ACK ends a pair only with the source's current generation,
      // once the port has taken the BI, also in the first cycle of its
      // host's mark, and every BI_ACK of a host marked in the cycle before
      // is a stray
      assert (ack_match == ack_expected);
      assert ((ack_valid & marked_last_q & ack_match) == '0);

      // a done report comes once a use, when nothing is unsent or pending,
      // and a use whose pairs have ended waits for its report
      if (lock_done_valid) begin
        assert (int'(lock_done_index) < LOCK_SOURCES);
        assert (outstanding_q[lock_done_index[LOCK_W-1:0]] && !busy[lock_done_index[LOCK_W-1:0]]
                && (open_q[lock_done_index[LOCK_W-1:0]] == '0));
      end
      if (recall_done_valid) begin
        assert (outstanding_q[LOCK_SOURCES+int'(recall_done_slot)]
                && !busy[LOCK_SOURCES+int'(recall_done_slot)]
                && (open_q[LOCK_SOURCES+int'(recall_done_slot)] == '0));
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (outstanding_q[source] && !busy[source]) begin
          assert (done_waiting[source] || done[source]);
        end
      end

      // every pair ends by the timeout stages after its timeout plus one
      // cycle for each source, and no timeout comes early
      for (int source = 0; source < SOURCES; source++) begin
        if (CHECK_TIME && (open_q[source] != '0)) begin
          assert (int'(age_q[source]) <= int'(limit_q[source]) + 2 + SOURCES);
        end
      end
      if (CHECK_TIME && (timeout_hosts != '0)) begin
        assert (int'(age_q[timeout_source]) >= int'(limit_q[timeout_source]) + 2);
      end

      // no BI to a marked host, and a BI that the port takes is of an open,
      // unsent pair with the source's generation
      for (int host = 0; host < HOSTS; host++) begin
        if (bi_valid[host]) begin
          assert (!marked[host]);
        end
        if (queue_pop[host]) begin
          assert (id_known(bi[host].id));
          assert (open_q[bi_source[host]][host] && !sent_q[bi_source[host]][host]);
          assert (bi[host].id.gen == gen_q[bi_source[host]]);
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // These hold in every reachable state and close the induction step.
  always_comb begin
    if (rst_n) begin
      assert (unit_gen == gen_q);
      assert (unit_own_mark == own_mark_q);

      // a source is busy, waits for its report or reports, one at a time,
      // exactly while its use is outstanding, and an idle source has no pair
      assert (outstanding_q == (busy | done_waiting | done));
      assert ((busy & done_waiting) == '0);
      assert ((busy & done) == '0);
      assert ((done_waiting & done) == '0);
      for (int source = 0; source < SOURCES; source++) begin
        assert ((send[source] & pend[source]) == '0);
        if (!busy[source]) begin
          assert ((send[source] | pend[source]) == '0);
        end
      end

      // a busy source counts down to its deadline, waits in the timeout
      // pick no longer than the pick takes to come round to it, and is
      // timed out the cycle after
      if (CHECK_TIME) begin
        assert (int'(timeout_last) < SOURCES);
        for (int source = 0; source < SOURCES; source++) begin
          if (busy[source]) begin
            assert (age_q[source] != '0);
            assert (TIMEOUT_W'(deadline[source] - now)
                    == TIMEOUT_W'(int'(limit_q[source]) - int'(age_q[source])));
            if (expired[source]) begin
              assert (int'(age_q[source]) >= int'(limit_q[source]) + 1);
              assert (int'(age_q[source]) - int'(limit_q[source]) - 1 <= travelled(
                  start_q[source], timeout_last
              ));
              assert (travelled(
                  start_q[source], timeout_last
              ) < ahead(
                  start_q[source], SOURCE_W'(source)
              ));
              assert (int'(start_q[source]) < SOURCES);
            end else if (timeout_valid && (int'(timeout_source) == source)) begin
              assert (int'(age_q[source]) >= int'(limit_q[source]) + 2);
              assert (int'(age_q[source]) <= int'(limit_q[source]) + 1 + SOURCES);
            end else if ((send[source] | pend[source]) != '0) begin
              assert (int'(age_q[source]) <= int'(limit_q[source]));
            end else begin
              assert (int'(age_q[source]) <= int'(limit_q[source]) + 2 + SOURCES);
            end
          end else begin
            assert (!expired[source]);
          end
        end
      end

      // the timeout and load stages name real sources and hosts
      if (timeout_valid) begin
        assert (source_known(timeout_source));
      end
      if (load_valid) begin
        assert (source_known(load_source) && (int'(load_host) < HOSTS));
      end

      // each pending pair whose BI no port has taken has it in exactly one
      // place, with the source's generation, and no other BI is held
      for (int host = 0; host < HOSTS; host++) begin
        assert (int'(queue_count[host]) + int'(load_valid && (int'(load_host) == host))
                <= QUEUE_DEPTH);
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (int'(queue_count[host]) > slot) begin
            assert (id_known(queue_entry[host][slot].id));
            assert (queue_entry[host][slot].id.gen == gen_q[id_source(queue_entry[host][slot].id)]);
          end
        end
        if (own_mark_q[host]) begin
          assert (queue_count[host] == '0);
          assert (!(load_valid && (int'(load_host) == host)));
        end
        if (marked_last_q[host]) begin
          for (int source = 0; source < SOURCES; source++) begin
            assert (!open_q[source][host]);
          end
        end
        for (int source = 0; source < SOURCES; source++) begin
          assert (places[source][host] == ((pend[source][host] && !sent_q[source][host]) ? 2'd1 : 2'd0));
          if (own_mark_q[host]) begin
            assert (!send[source][host] && !pend[source][host]);
          end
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
      cover ((mark_end[0] != '0) && (unresp == '0));
      cover (ack_match[0] && unresp[0] && !marked_last_q[0]);
      cover (queue_count[0] == QUEUE_COUNT_W'(QUEUE_DEPTH));
      cover ((timeout_hosts != '0)
             && (int'(age_q[timeout_source]) == int'(limit_q[timeout_source]) + 1 + SOURCES));
    end
  end

endmodule
