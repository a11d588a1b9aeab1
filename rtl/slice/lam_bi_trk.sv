// BI tracker of a slice: BI sources, per-host BI queues, BI_ACK matching and timeouts.
module lam_bi_trk
  import lam_pkg::*;
#(
    parameter  int unsigned SLICE_ID       = 0,
    parameter  int unsigned QUEUE_DEPTH    = 2,
    parameter  int unsigned LOCK_SOURCES   = LOCK_ENTRIES,
    parameter  int unsigned RECALL_SOURCES = RECALL_SLOTS,
    parameter  int unsigned HOSTS          = NUM_HOSTS,
    parameter  int unsigned TIMEOUT_W      = BI_TIMEOUT_W,
    localparam int unsigned QUEUE_COUNT_W  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // lock entries
    input  logic                   lock_bi_req_valid,
    input  logic [ LOCK_IDX_W-1:0] lock_bi_req_lock,
    input  logic [LINE_ADDR_W-1:0] lock_bi_req_line,
    input  logic [      HOSTS-1:0] lock_bi_req_hosts,
    output logic                   bi_lock_req_ready,
    output logic                   bi_lock_done_valid,
    output logic [ LOCK_IDX_W-1:0] bi_lock_done_lock,

    // recall slots
    input  logic                    sfilt_bi_recall_valid,
    input  logic [RECALL_IDX_W-1:0] sfilt_bi_recall_slot,
    input  logic [ LINE_ADDR_W-1:0] sfilt_bi_recall_line,
    input  logic [       HOSTS-1:0] sfilt_bi_recall_hosts,
    output logic                    bi_sfilt_recall_ready,
    output logic                    bi_sfilt_recall_done_valid,
    output logic [RECALL_IDX_W-1:0] bi_sfilt_recall_done_slot,

    // host ports
    output logic       [HOSTS-1:0] slice_hport_bi_valid,
    output lam_bi_t    [HOSTS-1:0] slice_hport_bi,
    input  logic       [HOSTS-1:0] hport_slice_bi_ready,
    input  logic       [HOSTS-1:0] hport_slice_bi_ack_valid,
    input  lam_bi_id_t [HOSTS-1:0] hport_slice_bi_ack,

    // registers
    input  logic         [TIMEOUT_W-1:0] csr_bi_timeout,
    input  logic         [    HOSTS-1:0] csr_unresp,
    output logic         [    HOSTS-1:0] bi_csr_timeout,
    output logic                         bi_csr_err_valid,
    output lam_err_rec_t                 bi_csr_err,
    output logic                         bi_evt_sent,
    output logic                         bi_evt_timeout,
    output logic                         bi_evt_stray
);

  localparam int unsigned SOURCES = LOCK_SOURCES + RECALL_SOURCES;
  localparam int unsigned LOCK_W = $clog2(LOCK_SOURCES);
  localparam int unsigned RECALL_W = (RECALL_SOURCES > 1) ? $clog2(RECALL_SOURCES) : 1;
  localparam int unsigned SOURCE_W = LOCK_W + 1;
  localparam int unsigned HOST_INDEX_W = $clog2(HOSTS);
  localparam logic SLICE_BIT_VALUE = SLICE_ID[0];
  localparam int unsigned BACKLOG_W = 8;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  // PARAMETER CHECK
  // A source number is {recall, index}, so the lock sources must be a power
  // of two and fill the low bits of the index field. Fewer sources, hosts or
  // timeout bits than the package gives are for the proofs only.
  if (LOCK_SOURCES != 2 ** LOCK_W || LOCK_SOURCES < 2 || LOCK_SOURCES > LOCK_ENTRIES
      || RECALL_SOURCES < 1 || RECALL_SOURCES > LOCK_SOURCES || RECALL_SOURCES > RECALL_SLOTS
      || HOSTS < 2 || HOSTS > NUM_HOSTS || TIMEOUT_W < 2 || QUEUE_DEPTH < 2)
  begin : gen_size_check
    $error("lam_bi_trk needs a power-of-two lock index, recall sources within it and two hosts");
  end

  typedef logic [HOSTS-1:0] host_mask_t;

  function automatic logic [HOST_INDEX_W-1:0] lowest_host(host_mask_t hosts);
    logic [HOST_INDEX_W-1:0] host_index;
    host_index = '0;
    for (int host = HOSTS - 1; host >= 0; host--) begin
      if (hosts[host]) begin
        host_index = HOST_INDEX_W'(host);
      end
    end
    return host_index;
  endfunction

  function automatic logic [HOST_INDEX_W:0] host_count(host_mask_t hosts);
    logic [HOST_INDEX_W:0] count;
    count = '0;
    for (int host = 0; host < HOSTS; host++) begin
      count = count + (HOST_INDEX_W + 1)'(hosts[host]);
    end
    return count;
  endfunction

  // SOURCE STATE
  // A source is busy from its request until both masks are empty. A pair
  // moves from send_q to pend_q when its BI is picked, so pend_q also holds
  // BIs still in the load stage or a host queue.
  logic       [    SOURCES-1:0] busy_q;
  logic       [    SOURCES-1:0] gen_q;
  logic       [    SOURCES-1:0] expired_q;
  host_mask_t [    SOURCES-1:0] send_q;
  host_mask_t [    SOURCES-1:0] pend_q;
  logic       [LINE_ADDR_W-1:0] line_q        [SOURCES];
  logic       [  TIMEOUT_W-1:0] deadline_q    [SOURCES];

  logic       [    SOURCES-1:0] request;
  logic       [    SOURCES-1:0] source_end;
  host_mask_t [    SOURCES-1:0] pick_taken;
  host_mask_t [    SOURCES-1:0] ack_taken;
  host_mask_t [    SOURCES-1:0] send_next;
  host_mask_t [    SOURCES-1:0] pend_next;

  // MARKED HOSTS
  // A host this slice times out is held as marked until the register shows
  // it, so that no BI reaches it in the cycles the register takes.
  host_mask_t                   own_mark_q;
  host_mask_t                   marked;
  host_mask_t                   timeout_hosts;
  host_mask_t                   clear_hosts;

  assign marked = csr_unresp | own_mark_q;
  assign clear_hosts = marked | timeout_hosts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_mark_q <= '0;
    end else begin
      own_mark_q <= (own_mark_q | timeout_hosts) & ~csr_unresp;
    end
  end

  // DEADLINES
  // A free-running cycle count and a deadline per source stand in for a
  // down-counter per source, so the idle sources toggle no flops. The
  // deadline is never the current count, because the timeout is 1 to 65535.
  logic [TIMEOUT_W-1:0] now_q;
  logic [TIMEOUT_W-1:0] timeout_cycles;
  logic [TIMEOUT_W-1:0] request_deadline;

  assign timeout_cycles   = (csr_bi_timeout == '0) ? TIMEOUT_W'(1) : csr_bi_timeout;
  assign request_deadline = now_q + timeout_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // REQUESTS
  assign bi_lock_req_ready = 1'b1;
  assign bi_sfilt_recall_ready = 1'b1;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_source
    host_mask_t request_hosts;
    logic [LINE_ADDR_W-1:0] request_line;

    if (source < LOCK_SOURCES) begin : gen_lock
      assign request[source] = lock_bi_req_valid && (lock_bi_req_lock == LOCK_IDX_W'(source));
      assign request_hosts = lock_bi_req_hosts;
      assign request_line = lock_bi_req_line;
    end else begin : gen_recall
      assign request[source] = sfilt_bi_recall_valid
          && (sfilt_bi_recall_slot == RECALL_IDX_W'(source - LOCK_SOURCES));
      assign request_hosts = sfilt_bi_recall_hosts;
      assign request_line = sfilt_bi_recall_line;
    end

    // masks
    assign source_end[source] = busy_q[source] && (send_q[source] == '0) && (pend_q[source] == '0);

    always_comb begin
      if (request[source]) begin
        send_next[source] = request_hosts & ~clear_hosts;
        pend_next[source] = '0;
      end else begin
        send_next[source] = send_q[source] & ~pick_taken[source] & ~clear_hosts;
        pend_next[source] = (pend_q[source] | pick_taken[source]) & ~ack_taken[source]
            & ~clear_hosts;
      end
    end

    // line and deadline, read only while the source is busy
    always_ff @(posedge clk) begin
      if (request[source]) begin
        line_q[source] <= request_line;
        deadline_q[source] <= request_deadline;
      end
    end
  end

  // BI PICK
  // A host in turn among those with a BI to send and room in their queue,
  // counting the BI in the load stage, then a source in turn for that host.
  logic       [       HOSTS-1:0][      SOURCES-1:0] want;
  logic       [       HOSTS-1:0][      SOURCES-1:0] source_pick;
  logic       [       HOSTS-1:0][     SOURCE_W-1:0] source_pick_index;
  host_mask_t                                       host_want;
  host_mask_t                                       host_room;
  host_mask_t                                       host_request;
  host_mask_t                                       host_grant;
  logic                                             host_pick_valid;
  logic       [HOST_INDEX_W-1:0]                    host_pick_index;

  logic                                             load_valid_q;
  logic       [HOST_INDEX_W-1:0]                    load_host_q;
  logic       [    SOURCE_W-1:0]                    load_source_q;
  logic       [       HOSTS-1:0][QUEUE_COUNT_W-1:0] queue_count;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_pick
    logic load_to_host;

    for (genvar source = 0; source < SOURCES; source++) begin : gen_want
      assign want[host][source] = send_q[source][host];
    end

    lam_bi_trk_pick #(
        .N(SOURCES)
    ) source_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .request   (want[host]),
        .advance   (host_grant[host]),
        .pick_valid(host_want[host]),
        .pick      (source_pick[host]),
        .pick_index(source_pick_index[host])
    );

    assign load_to_host = load_valid_q && (load_host_q == HOST_INDEX_W'(host));
    assign host_room[host] = (int'(queue_count[host]) + int'(load_to_host)) < QUEUE_DEPTH;
    assign host_request[host] = host_want[host] && host_room[host] && !marked[host];
  end

  lam_rr_arb #(
      .N(HOSTS)
  ) host_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (host_request),
      .grant_enable(1'b1),
      .grant_valid (host_pick_valid),
      .grant       (host_grant),
      .grant_index (host_pick_index)
  );

  for (genvar source = 0; source < SOURCES; source++) begin : gen_taken
    for (genvar host = 0; host < HOSTS; host++) begin : gen_host
      assign pick_taken[source][host] = host_grant[host] && source_pick[host][source];
    end
  end

  // LOAD STAGE
  // The picked BI reads its line and enters its host's queue a cycle later.
  // A host marked meanwhile drops it.
  logic    load_push;
  logic    load_in_range;
  lam_bi_t load_bi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= host_pick_valid && !clear_hosts[host_pick_index];
    end
  end

  always_ff @(posedge clk) begin
    if (host_pick_valid) begin
      load_host_q   <= host_pick_index;
      load_source_q <= source_pick_index[host_pick_index];
    end
  end

  // The picks never name a source past the last recall slot. The load and
  // timeout reads are still gated by the range, so that neither passes the
  // end of an array and the netlist has no value left open for the
  // equivalence proof. The BI_ACK decode below does read past the arrays
  // for an unknown identifier, and ack_known masks what it reads.
  assign load_in_range = int'(load_source_q) < SOURCES;
  assign load_push = load_valid_q && !clear_hosts[load_host_q];
  assign load_bi.line = load_in_range ? line_q[load_source_q] : '0;
  assign load_bi.id.slice = SLICE_BIT_VALUE;
  assign load_bi.id.recall = load_source_q[SOURCE_W-1];
  assign load_bi.id.index = load_source_q[LOCK_W-1:0];
  assign load_bi.id.gen = load_in_range && gen_q[load_source_q];

  // HOST QUEUES
  // Shift registers with the head in slot 0. A marked host's queue is
  // emptied, and its BIs end with the mark.
  host_mask_t queue_push;
  host_mask_t queue_pop;
  lam_bi_t [HOSTS-1:0][QUEUE_DEPTH-1:0] queue_entry;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_queue
    logic    [QUEUE_COUNT_W-1:0] count_q;
    logic    [QUEUE_COUNT_W-1:0] count_next;
    lam_bi_t [  QUEUE_DEPTH-1:0] entry_q;
    lam_bi_t [  QUEUE_DEPTH-1:0] entry_next;

    assign queue_push[host] = load_push && (load_host_q == HOST_INDEX_W'(host));
    assign queue_pop[host]  = slice_hport_bi_valid[host] && hport_slice_bi_ready[host];

    always_comb begin
      entry_next = entry_q;
      count_next = count_q;
      if (queue_pop[host]) begin
        for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) begin
          entry_next[slot] = entry_q[slot+1];
        end
        count_next = count_q - 1'b1;
      end
      if (queue_push[host]) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (count_next == QUEUE_COUNT_W'(slot)) begin
            entry_next[slot] = load_bi;
          end
        end
        count_next = count_next + 1'b1;
      end
      if (clear_hosts[host]) begin
        count_next = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= count_next;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push[host] || queue_pop[host]) begin
        entry_q <= entry_next;
      end
    end

    assign queue_count[host] = count_q;
    assign queue_entry[host] = entry_q;
    assign slice_hport_bi_valid[host] = (count_q != '0) && !marked[host];
    assign slice_hport_bi[host] = entry_q[0];
  end

  // BI_ACK MATCH
  // A BI_ACK answers a pending pair of its host whose BI the port has taken,
  // with the source's current generation. Anything else is a stray. A mark
  // clears the host's pairs at the end of its first cycle, so a BI_ACK that
  // the port took in the cycle before the mark still answers its pair, and
  // every later one of the marked host is a stray.
  logic       [HOSTS-1:0][SOURCE_W-1:0] ack_source;
  host_mask_t                           ack_known;
  host_mask_t                           ack_queued;
  host_mask_t                           ack_match;
  host_mask_t                           ack_stray;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_ack
    lam_bi_id_t ack;

    assign ack = hport_slice_bi_ack[host];
    assign ack_source[host] = {ack.recall, ack.index[LOCK_W-1:0]};
    assign ack_known[host] = (ack.slice == SLICE_BIT_VALUE)
        && (!ack.recall || (int'(ack.index) < RECALL_SOURCES))
        && (ack.recall || (int'(ack.index) < LOCK_SOURCES));

    // not yet taken by the port
    always_comb begin
      ack_queued[host] = load_valid_q && (load_host_q == HOST_INDEX_W'(host))
          && (load_source_q == ack_source[host]);
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if ((int'(queue_count[host]) > slot)
            && ({queue_entry[host][slot].id.recall, queue_entry[host][slot].id.index[LOCK_W-1:0]}
                == ack_source[host])) begin
          ack_queued[host] = 1'b1;
        end
      end
    end

    assign ack_match[host] = hport_slice_bi_ack_valid[host] && ack_known[host]
        && pend_q[ack_source[host]][host] && (gen_q[ack_source[host]] == ack.gen)
        && !ack_queued[host];
    assign ack_stray[host] = hport_slice_bi_ack_valid[host] && !ack_match[host];
  end

  for (genvar source = 0; source < SOURCES; source++) begin : gen_ack_taken
    for (genvar host = 0; host < HOSTS; host++) begin : gen_host
      assign ack_taken[source][host] = ack_match[host] && (ack_source[host] == SOURCE_W'(source));
    end
  end

  // TIMEOUTS
  // An expired source waits for the timeout stage, which takes one source a
  // cycle, two cycles after the deadline at the earliest. Every host still
  // unsent or pending on it then times out, except one answered in that
  // cycle, and is marked at once.
  logic       [    SOURCES-1:0] expire_now;
  logic       [    SOURCES-1:0] timeout_pick;
  logic                         timeout_pick_valid;
  logic       [   SOURCE_W-1:0] timeout_pick_index;
  logic                         timeout_valid_q;
  logic       [   SOURCE_W-1:0] timeout_source_q;
  logic                         timeout_in_range;
  host_mask_t                   timeout_acked;
  logic       [LINE_ADDR_W-1:0] timeout_line;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_expire
    assign expire_now[source] = busy_q[source] && (deadline_q[source] == now_q);
  end

  lam_bi_trk_pick #(
      .N(SOURCES)
  ) timeout_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (expired_q),
      .advance   (1'b1),
      .pick_valid(timeout_pick_valid),
      .pick      (timeout_pick),
      .pick_index(timeout_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_valid_q <= 1'b0;
    end else begin
      timeout_valid_q <= timeout_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (timeout_pick_valid) begin
      timeout_source_q <= timeout_pick_index;
    end
  end

  for (genvar host = 0; host < HOSTS; host++) begin : gen_timeout_acked
    assign timeout_acked[host] = ack_match[host] && (ack_source[host] == timeout_source_q);
  end

  assign timeout_in_range = int'(timeout_source_q) < SOURCES;
  assign timeout_hosts = (timeout_valid_q && timeout_in_range && busy_q[timeout_source_q])
      ? ((send_q[timeout_source_q] | pend_q[timeout_source_q]) & ~timeout_acked & ~marked) : '0;
  assign timeout_line = timeout_in_range ? line_q[timeout_source_q] : '0;

  // SOURCE FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      gen_q <= '0;
      expired_q <= '0;
      send_q <= '0;
      pend_q <= '0;
    end else begin
      busy_q <= request | (busy_q & ~source_end);
      gen_q <= gen_q ^ request;
      expired_q <= (expired_q | expire_now) & ~timeout_pick & busy_q & ~source_end;
      send_q <= send_next;
      pend_q <= pend_next;
    end
  end

  // DONE REPORTS
  // Ends wait in a vector per kind, and one of each kind is reported a cycle.
  logic [  LOCK_SOURCES-1:0] lock_done_q;
  logic [  LOCK_SOURCES-1:0] lock_done_pick;
  logic                      lock_done_pick_valid;
  logic [        LOCK_W-1:0] lock_done_pick_index;
  logic [RECALL_SOURCES-1:0] recall_done_q;
  logic [RECALL_SOURCES-1:0] recall_done_pick;
  logic                      recall_done_pick_valid;
  logic [      RECALL_W-1:0] recall_done_pick_index;

  lam_bi_trk_pick #(
      .N(LOCK_SOURCES)
  ) lock_done_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (lock_done_q),
      .advance   (1'b1),
      .pick_valid(lock_done_pick_valid),
      .pick      (lock_done_pick),
      .pick_index(lock_done_pick_index)
  );

  lam_rr_arb #(
      .N(RECALL_SOURCES)
  ) recall_done_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (recall_done_q),
      .grant_enable(1'b1),
      .grant_valid (recall_done_pick_valid),
      .grant       (recall_done_pick),
      .grant_index (recall_done_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_done_q <= '0;
      recall_done_q <= '0;
      bi_lock_done_valid <= 1'b0;
      bi_lock_done_lock <= '0;
      bi_sfilt_recall_done_valid <= 1'b0;
      bi_sfilt_recall_done_slot <= '0;
    end else begin
      lock_done_q <= (lock_done_q & ~lock_done_pick) | source_end[LOCK_SOURCES-1:0];
      recall_done_q <= (recall_done_q & ~recall_done_pick) | source_end[SOURCES-1:LOCK_SOURCES];
      bi_lock_done_valid <= lock_done_pick_valid;
      bi_sfilt_recall_done_valid <= recall_done_pick_valid;
      if (lock_done_pick_valid) begin
        bi_lock_done_lock <= lock_done_pick_index;
      end
      if (recall_done_pick_valid) begin
        bi_sfilt_recall_done_slot <= recall_done_pick_index;
      end
    end
  end

  // ERROR RECORD
  // The cycle's timeout is logged ahead of its strays, and a stray of a
  // lower host ahead of a higher one. The rest reach only the counts.
  lam_err_rec_t err_next;

  always_comb begin
    err_next = '0;
    if (timeout_hosts != '0) begin
      err_next.cls  = ERR_BI_TIMEOUT;
      err_next.host = lowest_host(timeout_hosts);
      err_next.addr = ADDR_W'({timeout_line, LINE_OFFSET_W'(0)});
    end else begin
      err_next.cls  = ERR_BI_STRAY;
      err_next.host = lowest_host(ack_stray);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_csr_timeout <= '0;
      bi_csr_err_valid <= 1'b0;
      bi_csr_err <= '0;
    end else begin
      bi_csr_timeout   <= timeout_hosts;
      bi_csr_err_valid <= (timeout_hosts != '0) || (ack_stray != '0);
      if ((timeout_hosts != '0) || (ack_stray != '0)) begin
        bi_csr_err <= err_next;
      end
    end
  end

  // EVENT BACKLOGS
  // A cycle can take up to eight BIs, see up to eight strays and time out up
  // to eight pairs, but each event output pulses at most once a cycle. Each
  // event keeps a count of the events not yet pulsed and pulses while it is
  // not zero, so the registers count them all, a few cycles late. The sent
  // count never passes the BIs the queues hold. The other two saturate, which
  // loses counts only while strays arrive faster than one a cycle for some
  // 250 cycles.
  logic [BACKLOG_W-1:0] sent_backlog_q;
  logic [BACKLOG_W-1:0] timeout_backlog_q;
  logic [BACKLOG_W-1:0] stray_backlog_q;

  function automatic logic [BACKLOG_W-1:0] backlog_step(logic [BACKLOG_W-1:0] backlog,
                                                        logic [HOST_INDEX_W:0] events);
    logic [BACKLOG_W:0] total;
    total = {1'b0, backlog} + (BACKLOG_W + 1)'(events) - (BACKLOG_W + 1)'(backlog != '0);
    return (total > {1'b0, BACKLOG_MAX}) ? BACKLOG_MAX : total[BACKLOG_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_backlog_q <= '0;
      timeout_backlog_q <= '0;
      stray_backlog_q <= '0;
    end else begin
      sent_backlog_q <= backlog_step(sent_backlog_q, host_count(queue_pop));
      timeout_backlog_q <= backlog_step(timeout_backlog_q, host_count(timeout_hosts));
      stray_backlog_q <= backlog_step(stray_backlog_q, host_count(ack_stray));
    end
  end

  assign bi_evt_sent = (sent_backlog_q != '0);
  assign bi_evt_timeout = (timeout_backlog_q != '0);
  assign bi_evt_stray = (stray_backlog_q != '0);

endmodule
