// Assertions for lam_bi_trk, bound into every instance.
module lam_bi_trk_chk
  import lam_pkg::*;
#(
    parameter  int unsigned SLICE_ID       = 0,
    parameter  int unsigned QUEUE_DEPTH    = 2,
    parameter  int unsigned LOCK_SOURCES   = LOCK_ENTRIES,
    parameter  int unsigned RECALL_SOURCES = RECALL_SLOTS,
    parameter  int unsigned HOSTS          = NUM_HOSTS,
    parameter  int unsigned TIMEOUT_W      = BI_TIMEOUT_W,
    localparam int unsigned QUEUE_COUNT_W  = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned SOURCES        = LOCK_SOURCES + RECALL_SOURCES,
    localparam int unsigned LOCK_W         = $clog2(LOCK_SOURCES),
    localparam int unsigned SOURCE_W       = LOCK_W + 1,
    localparam int unsigned HOST_INDEX_W   = $clog2(HOSTS),
    localparam int unsigned BACKLOG_W      = 8
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 lock_bi_req_valid,
    input logic         [    LOCK_IDX_W-1:0]                    lock_bi_req_lock,
    input logic         [   LINE_ADDR_W-1:0]                    lock_bi_req_line,
    input logic         [         HOSTS-1:0]                    lock_bi_req_hosts,
    input logic                                                 bi_lock_done_valid,
    input logic         [    LOCK_IDX_W-1:0]                    bi_lock_done_lock,
    input logic                                                 sfilt_bi_recall_valid,
    input logic         [  RECALL_IDX_W-1:0]                    sfilt_bi_recall_slot,
    input logic         [   LINE_ADDR_W-1:0]                    sfilt_bi_recall_line,
    input logic         [         HOSTS-1:0]                    sfilt_bi_recall_hosts,
    input logic                                                 bi_sfilt_recall_done_valid,
    input logic         [  RECALL_IDX_W-1:0]                    bi_sfilt_recall_done_slot,
    input logic         [         HOSTS-1:0]                    slice_hport_bi_valid,
    input lam_bi_t      [         HOSTS-1:0]                    slice_hport_bi,
    input logic         [         HOSTS-1:0]                    hport_slice_bi_ready,
    input logic         [         HOSTS-1:0]                    hport_slice_bi_ack_valid,
    input lam_bi_id_t   [         HOSTS-1:0]                    hport_slice_bi_ack,
    input logic         [     TIMEOUT_W-1:0]                    csr_bi_timeout,
    input logic         [         HOSTS-1:0]                    csr_unresp,
    input logic         [         HOSTS-1:0]                    bi_csr_timeout,
    input logic                                                 bi_csr_err_valid,
    input lam_err_rec_t                                         bi_csr_err,
    input logic                                                 bi_evt_sent,
    input logic                                                 bi_evt_timeout,
    input logic                                                 bi_evt_stray,
    input logic         [       SOURCES-1:0]                    busy_q,
    input logic         [       SOURCES-1:0]                    unit_gen_q,
    input logic         [         HOSTS-1:0]                    unit_own_mark_q,
    input logic         [       SOURCES-1:0][        HOSTS-1:0] send_q,
    input logic         [       SOURCES-1:0][        HOSTS-1:0] pend_q,
    input logic         [         HOSTS-1:0]                    ack_match,
    input logic         [         HOSTS-1:0]                    ack_stray,
    input logic         [         HOSTS-1:0]                    timeout_hosts,
    input logic                                                 timeout_valid_q,
    input logic         [      SOURCE_W-1:0]                    timeout_source_q,
    input logic         [         HOSTS-1:0]                    clear_hosts,
    input logic                                                 load_valid_q,
    input logic         [  HOST_INDEX_W-1:0]                    load_host_q,
    input logic         [      SOURCE_W-1:0]                    load_source_q,
    input logic         [         HOSTS-1:0]                    queue_push,
    input logic         [         HOSTS-1:0]                    queue_pop,
    input logic         [         HOSTS-1:0][QUEUE_COUNT_W-1:0] queue_count,
    input lam_bi_t      [         HOSTS-1:0][  QUEUE_DEPTH-1:0] queue_entry,
    input logic         [     BACKLOG_W-1:0]                    sent_backlog_q,
    input logic         [     BACKLOG_W-1:0]                    timeout_backlog_q,
    input logic         [     BACKLOG_W-1:0]                    stray_backlog_q,
    input logic         [  LOCK_SOURCES-1:0]                    lock_done_q,
    input logic         [RECALL_SOURCES-1:0]                    recall_done_q
);

  localparam logic SLICE_BIT_VALUE = SLICE_ID[0];
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;
  localparam longint TIMEOUT_STAGES = 2;

  typedef logic [HOSTS-1:0] host_mask_t;

  function automatic logic [HOST_INDEX_W-1:0] lowest_host(host_mask_t hosts);
    for (int host = 0; host < HOSTS; host++) begin
      if (hosts[host]) begin
        return HOST_INDEX_W'(host);
      end
    end
    return '0;
  endfunction

  logic [SOURCE_W-1:0] lock_source;
  logic [SOURCE_W-1:0] done_source;

  assign lock_source = SOURCE_W'(lock_bi_req_lock);
  assign done_source = SOURCE_W'(bi_lock_done_lock);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SOURCES OF THE CYCLE
  logic       [SOURCES-1:0] request;
  host_mask_t [SOURCES-1:0] request_hosts;
  logic       [SOURCES-1:0] done;

  always_comb begin
    request = '0;
    request_hosts = '0;
    done = '0;
    if (lock_bi_req_valid) begin
      request[lock_source] = 1'b1;
      request_hosts[lock_source] = lock_bi_req_hosts;
    end
    if (sfilt_bi_recall_valid) begin
      request[LOCK_SOURCES+int'(sfilt_bi_recall_slot)] = 1'b1;
      request_hosts[LOCK_SOURCES+int'(sfilt_bi_recall_slot)] = sfilt_bi_recall_hosts;
    end
    if (bi_lock_done_valid) begin
      done[done_source] = 1'b1;
    end
    if (bi_sfilt_recall_done_valid) begin
      done[LOCK_SOURCES+int'(bi_sfilt_recall_done_slot)] = 1'b1;
    end
  end

  // SHADOW OF EVERY USE
  // A use runs from a request to its done report. open_q holds the pairs
  // that have not ended, sent_q those whose BI a port has taken.
  logic        [    SOURCES-1:0]               outstanding_q;
  logic        [    SOURCES-1:0]               gen_q;
  logic        [LINE_ADDR_W-1:0]               line_q          [SOURCES];
  longint                                      asked_cycle_q   [SOURCES];
  int unsigned                                 timeout_cycles_q[SOURCES];
  host_mask_t  [    SOURCES-1:0]               open_q;
  host_mask_t  [    SOURCES-1:0]               sent_q;
  host_mask_t                                  own_mark_q;
  longint                                      cycle_q;
  logic        [LINE_ADDR_W-1:0]               timeout_line_q;

  host_mask_t                                  marked;
  host_mask_t  [    SOURCES-1:0]               ack_end;
  host_mask_t  [    SOURCES-1:0]               timeout_end;
  host_mask_t  [    SOURCES-1:0]               mark_end;
  host_mask_t  [    SOURCES-1:0]               open_next;
  host_mask_t                                  ack_expected;
  logic        [      HOSTS-1:0][SOURCE_W-1:0] ack_source;
  logic        [      HOSTS-1:0][SOURCE_W-1:0] bi_source;
  host_mask_t                                  ack_known;

  assign marked = csr_unresp | own_mark_q;

  // BI_ACKS THAT MUST MATCH
  // Decoded here from the identifier, apart from the tracker's own match. A
  // host's pairs end with the first cycle of its mark, so a BI_ACK in that
  // cycle still answers one.
  always_comb begin
    ack_end = '0;
    ack_expected = '0;
    for (int host = 0; host < HOSTS; host++) begin
      ack_source[host] = {
        hport_slice_bi_ack[host].recall, hport_slice_bi_ack[host].index[LOCK_W-1:0]
      };
      bi_source[host] = {slice_hport_bi[host].id.recall, slice_hport_bi[host].id.index[LOCK_W-1:0]};
      ack_known[host] = (hport_slice_bi_ack[host].slice == SLICE_BIT_VALUE)
          && (int'(hport_slice_bi_ack[host].index)
              < (hport_slice_bi_ack[host].recall ? RECALL_SOURCES : LOCK_SOURCES));
      if (hport_slice_bi_ack_valid[host] && ack_known[host]
          && open_q[ack_source[host]][host] && sent_q[ack_source[host]][host]
          && (hport_slice_bi_ack[host].gen == gen_q[ack_source[host]])) begin
        ack_expected[host] = 1'b1;
        ack_end[ack_source[host]][host] = 1'b1;
      end
    end
  end

  // ENDS BY TIMEOUT AND BY MARK
  always_comb begin
    timeout_end = '0;
    if (timeout_hosts != '0) begin
      timeout_end[timeout_source_q] = timeout_hosts & open_q[timeout_source_q];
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      gen_q <= '0;
      open_q <= '0;
      sent_q <= '0;
      own_mark_q <= '0;
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      outstanding_q <= (outstanding_q | request) & ~done;
      gen_q <= gen_q ^ request;
      open_q <= open_next;
      own_mark_q <= (own_mark_q | timeout_hosts) & ~csr_unresp;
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

  always_ff @(posedge clk) begin
    timeout_line_q <= line_q[timeout_source_q];
    for (int source = 0; source < SOURCES; source++) begin
      if (request[source]) begin
        line_q[source] <= (source < LOCK_SOURCES) ? lock_bi_req_line : sfilt_bi_recall_line;
        asked_cycle_q[source] <= cycle_q;
        timeout_cycles_q[source] <= (csr_bi_timeout == '0) ? 1 : int'(csr_bi_timeout);
      end
    end
  end

  // REQUESTS
  // A source asks again only after its done report.
  ask_when_idle_m :
  assume property (lock_bi_req_valid |-> !outstanding_q[lock_source]);

  recall_when_idle_m :
  assume property (sfilt_bi_recall_valid
      |-> !outstanding_q[LOCK_SOURCES+int'(sfilt_bi_recall_slot)]);

  busy_within_use_a :
  assert property ((busy_q & ~outstanding_q) == '0);

  // PAIRS
  // The tracker's masks hold exactly the open pairs, so no pair ends without
  // an answer, its timeout or its host's mark, and none ends twice.
  masks_are_open_pairs_a :
  assert property ((send_q | pend_q) == open_q);

  unsent_never_taken_a :
  assert property ((send_q & sent_q) == '0);

  ack_match_exact_a :
  assert property (ack_match == ack_expected);

  // A BI_ACK with the old generation ends nothing.
  for (genvar host = 0; host < HOSTS; host++) begin : gen_old_gen
    old_gen_ack_dropped_a :
    assert property (hport_slice_bi_ack_valid[host] && ack_known[host]
        && (hport_slice_bi_ack[host].gen != gen_q[ack_source[host]]) |-> !ack_match[host]);
  end

  ack_stray_rest_a :
  assert property (ack_stray == (hport_slice_bi_ack_valid & ~ack_expected));

  // Once a host has been marked for a cycle, each of its BI_ACKs is a stray
  // until a cycle after the mark is cleared.
  host_mask_t marked_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_last_q <= '0;
    end else begin
      marked_last_q <= marked;
    end
  end

  marked_ack_stray_a :
  assert property ((hport_slice_bi_ack_valid & marked_last_q & ~ack_stray) == '0);

  timeout_of_open_pairs_a :
  assert property (timeout_hosts != '0
      |-> (timeout_hosts & ~open_q[timeout_source_q]) == '0
          && (timeout_hosts & ack_end[timeout_source_q]) == '0);

  // Every other host of the source is answered or marked in the same cycle,
  // so the source ends.
  timeout_takes_all_a :
  assert property (timeout_hosts != '0
      |-> (open_q[timeout_source_q] & ~ack_end[timeout_source_q] & ~timeout_hosts & ~marked)
          == '0);

  clear_only_marked_a :
  assert property (clear_hosts == (marked | timeout_hosts));

  // TIMEOUT ORDER
  // A use is due in the cycle after its deadline, T cycles after its
  // request, if it has not ended by then. The timeout stage takes one due
  // use a cycle, the first after the last one taken in source order, and
  // times out its open pairs in the next cycle. The model below gives the
  // cycle and source of every timeout, so each is checked exactly.
  logic       [ SOURCES-1:0] use_busy_q;
  logic       [ SOURCES-1:0] due_q;
  logic       [ SOURCES-1:0] use_end;
  logic       [ SOURCES-1:0] deadline_now;
  logic       [ SOURCES-1:0] take;
  logic                      take_valid;
  logic       [SOURCE_W-1:0] take_source;
  logic       [SOURCE_W-1:0] last_taken_q;
  logic                      timeout_due_q;
  logic       [SOURCE_W-1:0] timeout_due_source_q;
  host_mask_t                timeout_expected;

  always_comb begin
    logic found_after;
    take = '0;
    take_source = '0;
    found_after = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      use_end[source] = use_busy_q[source] && (open_q[source] == '0);
      deadline_now[source] = use_busy_q[source]
          && (cycle_q == asked_cycle_q[source] + longint'(timeout_cycles_q[source]));
    end
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (due_q[source] && source > int'(last_taken_q)) begin
        take_source = SOURCE_W'(source);
        found_after = 1'b1;
      end
    end
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (due_q[source] && !found_after) begin
        take_source = SOURCE_W'(source);
      end
    end
    take_valid = (due_q != '0);
    if (take_valid) begin
      take[take_source] = 1'b1;
    end
    timeout_expected = '0;
    if (timeout_due_q && use_busy_q[timeout_due_source_q]) begin
      timeout_expected = open_q[timeout_due_source_q] & ~ack_end[timeout_due_source_q] & ~marked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_busy_q <= '0;
      due_q <= '0;
      last_taken_q <= '0;
      timeout_due_q <= 1'b0;
      timeout_due_source_q <= '0;
    end else begin
      use_busy_q <= request | (use_busy_q & ~use_end);
      due_q <= (due_q | deadline_now) & ~take & use_busy_q & ~use_end;
      timeout_due_q <= take_valid;
      if (take_valid) begin
        last_taken_q <= take_source;
        timeout_due_source_q <= take_source;
      end
    end
  end

  use_busy_exact_a :
  assert property (busy_q == use_busy_q);

  timeout_stage_exact_a :
  assert property (timeout_valid_q == timeout_due_q
      && (!timeout_due_q || timeout_source_q == timeout_due_source_q));

  timeout_exact_a :
  assert property (timeout_hosts == timeout_expected);

  // The spec's bound, which the model above implies.
  timeout_not_early_a :
  assert property (timeout_hosts != '0
      |-> cycle_q >= asked_cycle_q[timeout_source_q]
          + longint'(timeout_cycles_q[timeout_source_q]) + TIMEOUT_STAGES);

  // BIS TO THE PORTS
  for (genvar host = 0; host < HOSTS; host++) begin : gen_host
    bi_of_open_pair_a :
    assert property (queue_pop[host]
        |-> open_q[bi_source[host]][host] && !sent_q[bi_source[host]][host]);

    bi_fields_a :
    assert property (queue_pop[host]
        |-> slice_hport_bi[host].id.slice == SLICE_BIT_VALUE
            && int'(slice_hport_bi[host].id.index)
               < (slice_hport_bi[host].id.recall ? RECALL_SOURCES : LOCK_SOURCES)
            && slice_hport_bi[host].id.gen == gen_q[bi_source[host]]
            && slice_hport_bi[host].line == line_q[bi_source[host]]);

    no_bi_to_marked_host_a :
    assert property (slice_hport_bi_valid[host] |-> !marked[host]);

    bi_held_until_taken_a :
    assert property (slice_hport_bi_valid[host] && !hport_slice_bi_ready[host]
        |=> (slice_hport_bi_valid[host] && $stable(
        slice_hport_bi[host]
    )) || marked[host]);

    bi_known_a :
    assert property (slice_hport_bi_valid[host] |-> !$isunknown(slice_hport_bi[host]));

    // QUEUE
    queue_count_range_a :
    assert property (int'(queue_count[host]) <= QUEUE_DEPTH);

    queue_credit_a :
    assert property (int'(queue_count[host])
        + int'(load_valid_q && load_host_q == HOST_INDEX_W'(host)) <= QUEUE_DEPTH);

    queue_count_step_a :
    assert property (1'b1 |=> int'(queue_count[host]) == ($past(
        clear_hosts[host]
    ) ? 0 : int'($past(
        queue_count[host]
    )) + int'($past(
        queue_push[host]
    )) - int'($past(
        queue_pop[host]
    ))));

    queue_valid_a :
    assert property (slice_hport_bi_valid[host] == (queue_count[host] != '0 && !marked[host]));

    no_push_to_cleared_host_a :
    assert property (queue_push[host] |-> !clear_hosts[host]);
  end

  // UNIT STATE
  // These hold in every reachable state. The proof at a reduced size needs
  // them as induction invariants, and here they are checked at full size.
  logic       [SOURCES-1:0] done_waiting;
  logic       [SOURCES-1:0] idle_with_pair;
  logic       [SOURCES-1:0] marked_with_pair;
  host_mask_t               queue_nonempty;
  host_mask_t [SOURCES-1:0] held;
  logic                     held_twice;
  logic                     held_unknown;
  logic                     held_old_gen;

  assign done_waiting = {recall_done_q, lock_done_q};

  function automatic logic source_known(logic [SOURCE_W-1:0] source);
    return !source[SOURCE_W-1] || (int'(source[LOCK_W-1:0]) < RECALL_SOURCES);
  endfunction

  function automatic logic id_known(lam_bi_id_t id);
    return (id.slice == SLICE_BIT_VALUE)
        && (int'(id.index) < (id.recall ? RECALL_SOURCES : LOCK_SOURCES));
  endfunction

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      idle_with_pair[source]   = !busy_q[source] && ((send_q[source] | pend_q[source]) != '0);
      marked_with_pair[source] = ((send_q[source] | pend_q[source]) & unit_own_mark_q) != '0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      queue_nonempty[host] = (queue_count[host] != '0);
    end
  end

  // places of the BIs picked and not yet taken by a port
  always_comb begin
    logic [SOURCE_W-1:0] source;
    source = '0;
    held = '0;
    held_twice = 1'b0;
    held_unknown = 1'b0;
    held_old_gen = 1'b0;
    if (load_valid_q) begin
      if (source_known(load_source_q) && int'(load_host_q) < HOSTS) begin
        held[load_source_q][load_host_q] = 1'b1;
      end else begin
        held_unknown = 1'b1;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (int'(queue_count[host]) > slot) begin
          source = {
            queue_entry[host][slot].id.recall, queue_entry[host][slot].id.index[LOCK_W-1:0]
          };
          if (!id_known(queue_entry[host][slot].id)) begin
            held_unknown = 1'b1;
          end else begin
            held_twice = held_twice || held[source][host];
            held_old_gen = held_old_gen || (queue_entry[host][slot].id.gen != gen_q[source]);
            held[source][host] = 1'b1;
          end
        end
      end
    end
  end

  unit_gen_a :
  assert property (unit_gen_q == gen_q);

  unit_own_mark_a :
  assert property (unit_own_mark_q == own_mark_q);

  use_state_a :
  assert property (outstanding_q == (busy_q | done_waiting | done)
      && (busy_q & done_waiting) == '0 && (busy_q & done) == '0 && (done_waiting & done) == '0);

  masks_apart_a :
  assert property ((send_q & pend_q) == '0 && idle_with_pair == '0);

  timeout_source_known_a :
  assert property (timeout_valid_q |-> source_known(timeout_source_q));

  // Each pending pair whose BI no port has taken holds it in exactly one
  // place with the current generation, and no other BI is held.
  bis_held_once_a :
  assert property (held == (pend_q & ~sent_q) && !held_twice && !held_unknown && !held_old_gen);

  // A host the tracker has marked holds no pair and no BI.
  marked_host_empty_a :
  assert property ((unit_own_mark_q & queue_nonempty) == '0 && marked_with_pair == '0
      && !(load_valid_q && unit_own_mark_q[load_host_q]));

  // DONE REPORTS
  // Exactly one report a use, after every pair has ended.
  lock_done_once_a :
  assert property (bi_lock_done_valid
      |-> outstanding_q[done_source] && !busy_q[done_source] && open_q[done_source] == '0);

  recall_done_once_a :
  assert property (bi_sfilt_recall_done_valid
      |-> outstanding_q[LOCK_SOURCES+int'(bi_sfilt_recall_done_slot)]
          && !busy_q[LOCK_SOURCES+int'(bi_sfilt_recall_done_slot)]
          && open_q[LOCK_SOURCES+int'(bi_sfilt_recall_done_slot)] == '0);

  // A use whose pairs have all ended waits for its report, so none is lost.
  // The report picks are round-robin, so each comes in time.
  for (genvar source = 0; source < SOURCES; source++) begin : gen_done
    if (source < LOCK_SOURCES) begin : gen_lock
      done_waits_a :
      assert property (outstanding_q[source] && !busy_q[source] |->
          lock_done_q[source] || done[source]);
    end else begin : gen_recall
      done_waits_a :
      assert property (outstanding_q[source] && !busy_q[source] |->
          recall_done_q[source-LOCK_SOURCES] || done[source]);
    end
  end

  // ERRORS
  err_when_cause_a :
  assert property (1'b1 |=> bi_csr_err_valid == $past(timeout_hosts != '0 || ack_stray != '0));

  host_mask_t stray_past_q;

  always_ff @(posedge clk) begin
    stray_past_q <= ack_stray;
  end

  err_timeout_first_a :
  assert property (timeout_hosts != '0 |=> bi_csr_err.cls == ERR_BI_TIMEOUT
      && bi_csr_err.host == lowest_host(
      bi_csr_timeout
  ) && bi_csr_err.addr == ADDR_W'({timeout_line_q, LINE_OFFSET_W'(0)}));

  err_stray_a :
  assert property (timeout_hosts == '0 && ack_stray != '0 |=> bi_csr_err.cls == ERR_BI_STRAY
      && bi_csr_err.addr == '0 && bi_csr_err.host == lowest_host(
      stray_past_q
  ));

  timeout_pulse_a :
  assert property (1'b1 |=> bi_csr_timeout == $past(timeout_hosts));

  // EVENTS
  // Each backlog holds exactly the events not yet pulsed. The sent backlog
  // is bounded by the queues, so it never saturates. Once the others have
  // saturated, their counts are no longer exact and are not checked.
  sent_backlog_bound_a :
  assert property (int'(sent_backlog_q) <= HOSTS * QUEUE_DEPTH + 1);

  longint sent_seen_q;
  longint sent_pulsed_q;
  longint timeout_seen_q;
  longint timeout_pulsed_q;
  longint stray_seen_q;
  longint stray_pulsed_q;
  logic   timeout_saturated_q;
  logic   stray_saturated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_seen_q <= 0;
      sent_pulsed_q <= 0;
      timeout_seen_q <= 0;
      timeout_pulsed_q <= 0;
      stray_seen_q <= 0;
      stray_pulsed_q <= 0;
      timeout_saturated_q <= 1'b0;
      stray_saturated_q <= 1'b0;
    end else begin
      sent_seen_q <= sent_seen_q + longint'($countones(queue_pop));
      sent_pulsed_q <= sent_pulsed_q + longint'(bi_evt_sent);
      timeout_seen_q <= timeout_seen_q + longint'($countones(timeout_hosts));
      timeout_pulsed_q <= timeout_pulsed_q + longint'(bi_evt_timeout);
      stray_seen_q <= stray_seen_q + longint'($countones(ack_stray));
      stray_pulsed_q <= stray_pulsed_q + longint'(bi_evt_stray);
      timeout_saturated_q <= timeout_saturated_q || (timeout_backlog_q == BACKLOG_MAX);
      stray_saturated_q <= stray_saturated_q || (stray_backlog_q == BACKLOG_MAX);
    end
  end

  sent_counted_a :
  assert property (sent_seen_q - sent_pulsed_q == longint'(sent_backlog_q));

  timeout_counted_a :
  assert property (!timeout_saturated_q && timeout_backlog_q != BACKLOG_MAX
      |-> timeout_seen_q - timeout_pulsed_q == longint'(timeout_backlog_q));

  stray_counted_a :
  assert property (!stray_saturated_q && stray_backlog_q != BACKLOG_MAX
      |-> stray_seen_q - stray_pulsed_q == longint'(stray_backlog_q));

  pulse_while_backlog_a :
  assert property ({bi_evt_sent, bi_evt_timeout, bi_evt_stray}
      == {sent_backlog_q != '0, timeout_backlog_q != '0, stray_backlog_q != '0});

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        slice_hport_bi_valid,
        bi_lock_done_valid,
        bi_sfilt_recall_done_valid,
        bi_csr_timeout,
        bi_csr_err_valid,
        bi_evt_sent,
        bi_evt_timeout,
        bi_evt_stray
      }
  ));

endmodule

bind lam_bi_trk lam_bi_trk_chk #(
    .SLICE_ID      (SLICE_ID),
    .QUEUE_DEPTH   (QUEUE_DEPTH),
    .LOCK_SOURCES  (LOCK_SOURCES),
    .RECALL_SOURCES(RECALL_SOURCES),
    .HOSTS         (HOSTS),
    .TIMEOUT_W     (TIMEOUT_W)
) bi_trk_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .lock_bi_req_valid         (lock_bi_req_valid),
    .lock_bi_req_lock          (lock_bi_req_lock),
    .lock_bi_req_line          (lock_bi_req_line),
    .lock_bi_req_hosts         (lock_bi_req_hosts),
    .bi_lock_done_valid        (bi_lock_done_valid),
    .bi_lock_done_lock         (bi_lock_done_lock),
    .sfilt_bi_recall_valid     (sfilt_bi_recall_valid),
    .sfilt_bi_recall_slot      (sfilt_bi_recall_slot),
    .sfilt_bi_recall_line      (sfilt_bi_recall_line),
    .sfilt_bi_recall_hosts     (sfilt_bi_recall_hosts),
    .bi_sfilt_recall_done_valid(bi_sfilt_recall_done_valid),
    .bi_sfilt_recall_done_slot (bi_sfilt_recall_done_slot),
    .slice_hport_bi_valid      (slice_hport_bi_valid),
    .slice_hport_bi            (slice_hport_bi),
    .hport_slice_bi_ready      (hport_slice_bi_ready),
    .hport_slice_bi_ack_valid  (hport_slice_bi_ack_valid),
    .hport_slice_bi_ack        (hport_slice_bi_ack),
    .csr_bi_timeout            (csr_bi_timeout),
    .csr_unresp                (csr_unresp),
    .bi_csr_timeout            (bi_csr_timeout),
    .bi_csr_err_valid          (bi_csr_err_valid),
    .bi_csr_err                (bi_csr_err),
    .bi_evt_sent               (bi_evt_sent),
    .bi_evt_timeout            (bi_evt_timeout),
    .bi_evt_stray              (bi_evt_stray),
    .busy_q                    (busy_q),
    .unit_gen_q                (gen_q),
    .unit_own_mark_q           (own_mark_q),
    .send_q                    (send_q),
    .pend_q                    (pend_q),
    .ack_match                 (ack_match),
    .ack_stray                 (ack_stray),
    .timeout_hosts             (timeout_hosts),
    .timeout_valid_q           (timeout_valid_q),
    .timeout_source_q          (timeout_source_q),
    .clear_hosts               (clear_hosts),
    .load_valid_q              (load_valid_q),
    .load_host_q               (load_host_q),
    .load_source_q             (load_source_q),
    .queue_push                (queue_push),
    .queue_pop                 (queue_pop),
    .queue_count               (queue_count),
    .queue_entry               (queue_entry),
    .sent_backlog_q            (sent_backlog_q),
    .timeout_backlog_q         (timeout_backlog_q),
    .stray_backlog_q           (stray_backlog_q),
    .lock_done_q               (lock_done_q),
    .recall_done_q             (recall_done_q)
);
