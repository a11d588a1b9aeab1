// Assertions for lam_hport, bound into every host port.
module lam_hport_chk
  import lam_pkg::*;
#(
    parameter bit LAM_BI = 1'b1,
    parameter bit LAM_PAIR = 1'b1,
    parameter bit LAM_CAS128 = 1'b1,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned CAP = HOST_CAP,
    parameter int unsigned RESERVE = HOST_RESERVE,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned RSP_COUNT_W = $clog2(RSP_CREDITS + 1),
    localparam int unsigned USE_W = $clog2(CAP + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                              xtbl_hport_ready,
    input logic                                              host_req_valid,
    input logic                                              host_req_ready,
    input lam_host_req_t                                     host_req,
    input logic                                              host_rsp_valid,
    input logic                                              host_rsp_ready,
    input lam_host_rsp_t                                     host_rsp,
    input logic          [NUM_SLICES-1:0]                    hport_sarb_valid,
    input lam_host_req_t [NUM_SLICES-1:0]                    hport_sarb_req,
    input logic          [NUM_SLICES-1:0]                    hport_sarb_shared,
    input logic          [NUM_SLICES-1:0]                    hport_sarb_pair,
    input logic          [NUM_SLICES-1:0]                    hport_sarb_pair_err,
    input logic          [NUM_SLICES-1:0]                    sarb_hport_grant,
    input logic          [NUM_SLICES-1:0]                    slice_hport_rsp_valid,
    input lam_host_rsp_t [NUM_SLICES-1:0]                    slice_hport_rsp,
    input logic          [NUM_SLICES-1:0]                    hport_slice_rsp_credit,
    input logic          [NUM_SLICES-1:0]                    slice_hport_free,
    input logic                                              ingress_valid_q,
    input lam_host_req_t                                     ingress_q,
    input logic                                              ingress_leave,
    input logic          [NUM_SLICES-1:0]                    queue_in_valid,
    input logic          [NUM_SLICES-1:0]                    rsp_in_ready,
    input logic          [NUM_SLICES-1:0][QUEUE_COUNT_W-1:0] queue_count,
    input logic          [NUM_SLICES-1:0][  RSP_COUNT_W-1:0] rsp_count,
    input logic          [NUM_SLICES-1:0][        USE_W-1:0] use_q,
    input logic          [NUM_SLICES-1:0]                    flush_absorb,
    input logic                                              flush_active_q,
    input logic          [     TAG_W-1:0]                    flush_tag_q,
    input logic                                              out_valid_q,
    input logic          [  2**TAG_W-1:0]                    tag_busy_q,

    input logic                                              bi_valid,
    input logic                                              bi_ready,
    input lam_bi_t                                           bi,
    input logic                                              bi_ack_valid,
    input logic                                              bi_ack_ready,
    input lam_bi_ack_t                                       bi_ack,
    input logic          [NUM_SLICES-1:0]                    slice_hport_bi_valid,
    input lam_bi_t       [NUM_SLICES-1:0]                    slice_hport_bi,
    input logic          [NUM_SLICES-1:0]                    hport_slice_bi_ready,
    input logic          [NUM_SLICES-1:0]                    hport_slice_bi_ack_valid,
    input lam_bi_id_t    [NUM_SLICES-1:0]                    hport_slice_bi_ack,
    input logic                                              csr_hport_unresp
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HOST REQUEST (properties of the host)
  req_valid_held_a :
  assert property (host_req_valid && !host_req_ready |=> host_req_valid);

  req_payload_stable_a :
  assert property (host_req_valid && !host_req_ready |=> $stable(host_req));

  // HOST RESPONSE
  rsp_valid_held_a :
  assert property (host_rsp_valid && !host_rsp_ready |=> host_rsp_valid && $stable(host_rsp));

  // RESET AND CLEAR WALK
  ready_after_clear_a :
  assert property (!xtbl_hport_ready |-> !host_req_ready);

  // TAGS
  ingress_held_a :
  assert property (ingress_valid_q && !ingress_leave |=> ingress_valid_q && $stable(ingress_q));

  // A request leaves for its own slice whatever the other queue holds.
  leave_with_room_a :
  assert property (ingress_valid_q && (ingress_q.op != OP_FLUSH) && !tag_busy_q[ingress_q.tag]
      && (int'(queue_count[ingress_q.addr[SLICE_BIT]]) < QUEUE_DEPTH) |-> ingress_leave);

  deliver_busy_tag_a :
  assert property (host_rsp_valid && host_rsp_ready |-> tag_busy_q[host_rsp.tag]);

  // ARBITER HANDSHAKE
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    grant_needs_valid_a :
    assert property (sarb_hport_grant[slice] |-> hport_sarb_valid[slice]);

    use_at_most_cap_a :
    assert property (int'(use_q[slice]) <= CAP);

    use_no_underflow_a :
    assert property (slice_hport_free[slice] && !sarb_hport_grant[slice] |-> use_q[slice] != '0);

    rsp_buffer_room_a :
    assert property (slice_hport_rsp_valid[slice] |-> rsp_in_ready[slice]);

    rsp_buffer_bound_a :
    assert property (int'(rsp_count[slice]) <= RSP_CREDITS);

    head_stable_a :
    assert property (hport_sarb_valid[slice] && !sarb_hport_grant[slice]
        |=> queue_count[slice] != '0 && $stable(
        hport_sarb_req[slice]
    ));
  end

  // PAIR STREAM
  // A message with pair set and PA[6] = 0 opens a pair as it leaves the
  // ingress register, and the next message to leave closes it. The port
  // decides in the first cycle in which the closing message is in the
  // ingress register.
  localparam int unsigned BLOCK_W = ADDR_W - SLICE_BIT - 1;

  function automatic logic half_ok(lam_host_req_t req);
    logic [3:0] size_log2;
    logic [LINE_OFFSET_W-1:0] offset_low;
    logic fetching;
    size_log2 = etype_log2_bytes(req.etype);
    offset_low = req.addr[LINE_OFFSET_W-1:0] & ((LINE_OFFSET_W'(1) << size_log2) - 1'b1);
    fetching = is_fetching(req.op);
    return pair_form(req.op, req.etype, LAM_CAS128) && !(fetching && (offset_low != '0))
        && !(fetching && req.poison);
  endfunction

  logic                  open_q;
  logic                  open_seen_q;  // the closing message has been in the ingress register
  lam_host_req_t         open_req_q;
  logic [NUM_SLICES-1:0] open_queued_q;
  logic                  opens;
  logic                  closes_match;

  assign opens = LAM_PAIR && !open_q && ingress_q.pair && !ingress_q.addr[SLICE_BIT];
  assign closes_match = open_q && ingress_q.pair && ingress_q.addr[SLICE_BIT]
      && (ingress_q.tag == open_req_q.tag) && (ingress_q.op == open_req_q.op)
      && (ingress_q.etype == open_req_q.etype)
      && (ingress_q.addr[ADDR_W-1-:BLOCK_W] == open_req_q.addr[ADDR_W-1-:BLOCK_W])
      && half_ok(open_req_q) && half_ok(ingress_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_seen_q <= 1'b0;
    end else if (ingress_leave) begin
      open_q      <= opens;
      open_seen_q <= 1'b0;
    end else if (open_q && ingress_valid_q) begin
      open_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_leave && opens) begin
      open_req_q    <= ingress_q;
      open_queued_q <= queue_in_valid;
    end
  end

  // A first half is not granted before the message after it has been in
  // the ingress register. It is the last entry of its queue while it waits.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_undecided
    first_half_waits_a :
    assert property (open_q && !open_seen_q && open_queued_q[slice] && (queue_count[slice] <= 1)
        |-> !sarb_hport_grant[slice]);

    first_half_waits_at_push_a :
    assert property (ingress_leave && opens && queue_in_valid[slice] && (queue_count[slice] == '0)
        |-> !sarb_hport_grant[slice]);
  end

  // OUTSTANDING REQUESTS BY TAG
  // A tag is outstanding at the port from leaving the ingress register until
  // the host takes its response, and in a slice from its grant until the
  // slice answers. A FLUSH is outstanding in both slices, and a pair's tag
  // until both its responses are taken. An entry answered without a free is
  // kept by the slice until a later free without a response.
  logic [2**TAG_W-1:0][1:0] host_tags_q;  // requests outstanding per tag
  logic [2**TAG_W-1:0] pair_tags_q;  // tags of matched pairs
  logic [NUM_SLICES-1:0][2**TAG_W-1:0] slice_tags_q;
  logic [NUM_SLICES-1:0][USE_W-1:0] kept_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_kept
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q[slice] <= '0;
      end else if (slice_hport_rsp_valid[slice] && !slice_hport_free[slice]) begin
        kept_q[slice] <= kept_q[slice] + 1'b1;
      end else if (slice_hport_free[slice] && !slice_hport_rsp_valid[slice]) begin
        kept_q[slice] <= kept_q[slice] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tags_q  <= '0;
      pair_tags_q  <= '0;
      slice_tags_q <= '0;
    end else begin
      for (int tag = 0; tag < 2 ** TAG_W; tag++) begin
        host_tags_q[tag] <= host_tags_q[tag]
            + 2'(ingress_leave && (ingress_q.tag == TAG_W'(tag)))
            - 2'(host_rsp_valid && host_rsp_ready && (host_rsp.tag == TAG_W'(tag)));
      end
      if (host_rsp_valid && host_rsp_ready && (host_tags_q[host_rsp.tag] == 2'd1)) begin
        pair_tags_q[host_rsp.tag] <= 1'b0;
      end
      if (ingress_leave && closes_match) begin
        pair_tags_q[ingress_q.tag] <= 1'b1;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_hport_rsp_valid[slice]) begin
          slice_tags_q[slice][slice_hport_rsp[slice].tag] <= 1'b0;
        end
        if (sarb_hport_grant[slice]) begin
          slice_tags_q[slice][hport_sarb_req[slice].tag] <= 1'b1;
        end
      end
    end
  end

  // Only the second half of a matched pair leaves with its tag outstanding.
  leave_free_tag_a :
  assert property (ingress_leave && !closes_match |-> !tag_busy_q[ingress_q.tag]);

  tag_not_reused_a :
  assert property (ingress_leave && !closes_match |-> host_tags_q[ingress_q.tag] == '0);

  second_half_tag_a :
  assert property (ingress_leave && closes_match |-> host_tags_q[ingress_q.tag] == 2'd1);

  deliver_outstanding_a :
  assert property (host_rsp_valid && host_rsp_ready |-> host_tags_q[host_rsp.tag] != '0);

  // The tag is held until the last response of its requests is taken.
  for (genvar tag = 0; tag < 2 ** TAG_W; tag++) begin : gen_tag_held
    tag_held_a :
    assert property (tag_busy_q[tag] == (host_tags_q[tag] != '0));
  end

  // PAIR MARKS
  // A head offered as a pair half belongs to a matched pair, or to a pair
  // whose closing message matches in the ingress register. A
  // pair half is granted only with its partner, and a message of a matched
  // pair is never granted alone or with the error mark.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_pair_mark
    if (LAM_PAIR) begin : gen_pair_head
      pair_head_matched_a :
      assert property (hport_sarb_valid[slice] && hport_sarb_pair[slice] |-> hport_sarb_req[slice].pair
          && !hport_sarb_pair_err[slice] && (pair_tags_q[hport_sarb_req[slice].tag]
          || (open_q && ingress_valid_q && closes_match
          && hport_sarb_req[slice].tag == ingress_q.tag)));
    end else begin : gen_no_pair_head
      no_pair_head_a :
      assert property (!hport_sarb_pair[slice]);
    end

    pair_granted_together_a :
    assert property (sarb_hport_grant[slice] && hport_sarb_pair[slice]
        |-> sarb_hport_grant[1-slice] && hport_sarb_pair[1-slice]
        && hport_sarb_req[1-slice].tag == hport_sarb_req[slice].tag);

    matched_never_single_a :
    assert property (sarb_hport_grant[slice] && hport_sarb_valid[slice]
        && hport_sarb_req[slice].pair && pair_tags_q[hport_sarb_req[slice].tag]
        |-> hport_sarb_pair[slice]);

    // Every head with pair set carries one of the two marks.
    pair_set_marked_a :
    assert property (hport_sarb_valid[slice] && hport_sarb_req[slice].pair
        |-> hport_sarb_pair[slice] || hport_sarb_pair_err[slice]);
  end

  pair_heads_match_a :
  assert property (&(hport_sarb_valid & hport_sarb_pair) |-> !hport_sarb_req[0].addr[SLICE_BIT]
      && hport_sarb_req[1].addr[SLICE_BIT] && hport_sarb_req[0].op == hport_sarb_req[1].op
      && hport_sarb_req[0].etype == hport_sarb_req[1].etype
      && hport_sarb_req[0].addr[ADDR_W-1-:BLOCK_W] == hport_sarb_req[1].addr[ADDR_W-1-:BLOCK_W]
      && half_ok(hport_sarb_req[0]) && half_ok(hport_sarb_req[1]));

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice_tags
    grant_tag_free_a :
    assert property (sarb_hport_grant[slice] |-> !slice_tags_q[slice][hport_sarb_req[slice].tag]);

    // The proof assumes this of the slice.
    answer_held_tag_m :
    assume property (slice_hport_rsp_valid[slice] |-> slice_tags_q[slice][slice_hport_rsp[slice].tag]);

    // The proof assumes this of the slice.
    free_of_kept_m :
    assume property (slice_hport_free[slice] && !slice_hport_rsp_valid[slice] |-> kept_q[slice] != '0);

    slice_use_a :
    assert property (int'(use_q[slice]) == $countones(slice_tags_q[slice]) + int'(kept_q[slice]));

    // CAP AND RESERVE
    grant_below_cap_a :
    assert property (sarb_hport_grant[slice] |-> int'(use_q[slice]) < CAP);

    reserve_own_a :
    assert property (int'(use_q[slice]) < RESERVE |-> !hport_sarb_shared[slice]);
  end

  // FLUSH JOIN
  absorb_when_open_a :
  assert property (|flush_absorb |-> flush_active_q);

  // TAG VECTOR CONSISTENCY
  // Every outstanding request is held by exactly one item of this host. A
  // FLUSH holds one tag for its two halves, so its halves are tracked here
  // and counted once. The two halves of a pair are two requests.
  logic [NUM_SLICES-1:0][QUEUE_COUNT_W-1:0] flush_in_queue_q;
  logic [NUM_SLICES-1:0]                    flush_in_slice_q;
  logic [NUM_SLICES-1:0]                    flush_in_buffer_q;
  logic [NUM_SLICES-1:0]                    flush_rsp_arrive;
  int                                       held_items;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_flush_track
    logic push_flush;
    logic grant_flush;

    assign push_flush = queue_in_valid[slice] && (ingress_q.op == OP_FLUSH);
    assign grant_flush = sarb_hport_grant[slice] && (hport_sarb_req[slice].op == OP_FLUSH);
    assign flush_rsp_arrive[slice] = slice_hport_rsp_valid[slice] && flush_active_q
        && (slice_hport_rsp[slice].tag == flush_tag_q) && flush_in_slice_q[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_in_queue_q[slice]  <= '0;
        flush_in_slice_q[slice]  <= 1'b0;
        flush_in_buffer_q[slice] <= 1'b0;
      end else begin
        flush_in_queue_q[slice] <= flush_in_queue_q[slice] + QUEUE_COUNT_W'(push_flush)
            - QUEUE_COUNT_W'(grant_flush);
        if (grant_flush) begin
          flush_in_slice_q[slice] <= 1'b1;
        end else if (flush_rsp_arrive[slice]) begin
          flush_in_slice_q[slice] <= 1'b0;
        end
        if (flush_rsp_arrive[slice] && !flush_absorb[slice]) begin
          flush_in_buffer_q[slice] <= 1'b1;
        end else if (flush_absorb[slice]) begin
          flush_in_buffer_q[slice] <= 1'b0;
        end
      end
    end
  end

  int outstanding;

  always_comb begin
    outstanding = 0;
    for (int tag = 0; tag < 2 ** TAG_W; tag++) begin
      outstanding += int'(host_tags_q[tag]);
    end
  end

  always_comb begin
    held_items = int'(out_valid_q) + int'(flush_active_q);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      held_items += int'(queue_count[slice]) - int'(flush_in_queue_q[slice]);
      held_items += int'(use_q[slice]) - int'(kept_q[slice]) - int'(flush_in_slice_q[slice]);
      held_items += int'(rsp_count[slice]) - int'(flush_in_buffer_q[slice]);
    end
  end

  tag_count_a :
  assert property (outstanding == held_items);

  // CREDITS
  // Credits return one cycle after the response leaves the buffer.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_credit
    credit_after_pop_a :
    assert property (hport_slice_rsp_credit[slice] |-> $past(
        rsp_count[slice] != '0 || slice_hport_rsp_valid[slice]
    ));
  end

  // BI OUTPUT
  // A BI is held until it is taken or its host is marked, and is never
  // presented again after either. A marked host's port presents and loads
  // nothing.
  bi_held_a :
  assert property (bi_valid && !bi_ready |=> (bi_valid && $stable(bi)) || csr_hport_unresp);

  bi_presented_until_taken_a :
  assert property (bi_valid |-> $past(bi_valid && !bi_ready) || $past(hport_slice_bi_ready != '0));

  bi_quiet_while_marked_a :
  assert property (csr_hport_unresp |-> !bi_valid && hport_slice_bi_ready == '0);

  bi_one_slice_a :
  assert property ($onehot0(hport_slice_bi_ready));

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_bi_slice
    bi_take_offered_a :
    assert property (hport_slice_bi_ready[slice] |-> slice_hport_bi_valid[slice]);

    // A mark in the next cycle drops the BI just taken, as it drops any BI presented.
    bi_take_loads_a :
    assert property (hport_slice_bi_ready[slice] |=> csr_hport_unresp || (bi_valid && bi == $past(slice_hport_bi[slice])));

    // The other slice's head is taken next when both wait.
    bi_turns_a :
    assert property (hport_slice_bi_ready[slice] ##1 (&slice_hport_bi_valid && (!bi_valid || bi_ready))
        |-> hport_slice_bi_ready[1-slice]);
  end

  bi_load_when_free_a :
  assert property (bi_valid && !bi_ready |-> hport_slice_bi_ready == '0);

  // BI_ACK STEERING
  // Each BI_ACK taken reaches the slice named in its identifier one cycle
  // later, and no other.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_ack_slice
    ack_steered_a :
    assert property (bi_ack_valid && bi_ack_ready && (bi_ack.id.slice == 1'(slice))
        |=> hport_slice_bi_ack_valid[slice] && hport_slice_bi_ack[slice] == $past(bi_ack.id)
        && !hport_slice_bi_ack_valid[1-slice]);

    ack_from_host_a :
    assert property (hport_slice_bi_ack_valid[slice] |-> $past(
        bi_ack_valid && bi_ack_ready && bi_ack.id.slice == 1'(slice)
    ));
  end

  // RESET
  // Checked with the reset itself, from its second edge, as in lam_top_chk.
  bi_quiet_in_reset_a :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n [*2]
      |-> !bi_valid && !bi_ack_ready && hport_slice_bi_ready == '0 && hport_slice_bi_ack_valid == '0);

  if (LAM_BI) begin : gen_bi_open
    ack_ready_out_of_reset_a :
    assert property (rst_n && $past(rst_n) |-> bi_ack_ready);
  end else begin : gen_bi_closed
    bi_idle_a :
    assert property (@(posedge clk) disable iff (1'b0) !bi_valid && !bi_ack_ready
        && hport_slice_bi_ready == '0 && hport_slice_bi_ack_valid == '0);
  end

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {host_req_ready, host_rsp_valid, hport_sarb_valid, hport_slice_rsp_credit, bi_valid,
       bi_ack_ready, hport_slice_bi_ready, hport_slice_bi_ack_valid}
  ));

endmodule

bind lam_hport lam_hport_chk #(
    .LAM_BI(LAM_BI),
    .LAM_PAIR(LAM_PAIR),
    .LAM_CAS128(LAM_CAS128),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CAP(CAP),
    .RESERVE(RESERVE)
) hport_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .xtbl_hport_ready        (xtbl_hport_ready),
    .host_req_valid          (host_req_valid),
    .host_req_ready          (host_req_ready),
    .host_req                (host_req),
    .host_rsp_valid          (host_rsp_valid),
    .host_rsp_ready          (host_rsp_ready),
    .host_rsp                (host_rsp),
    .hport_sarb_valid        (hport_sarb_valid),
    .hport_sarb_req          (hport_sarb_req),
    .hport_sarb_shared       (hport_sarb_shared),
    .hport_sarb_pair         (hport_sarb_pair),
    .hport_sarb_pair_err     (hport_sarb_pair_err),
    .sarb_hport_grant        (sarb_hport_grant),
    .slice_hport_rsp_valid   (slice_hport_rsp_valid),
    .slice_hport_rsp         (slice_hport_rsp),
    .hport_slice_rsp_credit  (hport_slice_rsp_credit),
    .slice_hport_free        (slice_hport_free),
    .ingress_valid_q         (ingress_valid_q),
    .ingress_q               (ingress_q),
    .ingress_leave           (ingress_leave),
    .queue_in_valid          (queue_in_valid),
    .rsp_in_ready            (rsp_in_ready),
    .queue_count             (queue_count),
    .rsp_count               (rsp_count),
    .use_q                   (use_q),
    .flush_absorb            (flush_absorb),
    .flush_active_q          (flush_active_q),
    .flush_tag_q             (flush_tag_q),
    .out_valid_q             (out_valid_q),
    .tag_busy_q              (tag_busy_q),
    .bi_valid                (bi_valid),
    .bi_ready                (bi_ready),
    .bi                      (bi),
    .bi_ack_valid            (bi_ack_valid),
    .bi_ack_ready            (bi_ack_ready),
    .bi_ack                  (bi_ack),
    .slice_hport_bi_valid    (slice_hport_bi_valid),
    .slice_hport_bi          (slice_hport_bi),
    .hport_slice_bi_ready    (hport_slice_bi_ready),
    .hport_slice_bi_ack_valid(hport_slice_bi_ack_valid),
    .hport_slice_bi_ack      (hport_slice_bi_ack),
    .csr_hport_unresp        (csr_hport_unresp)
);
