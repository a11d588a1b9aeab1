// Host port: ingress queues per slice with the pair checks, request-buffer counts, tags, and the response and BI merges.
module lam_hport
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter  bit          LAM_BI      = 1'b1,
    parameter  bit          LAM_PAIR    = 1'b1,
    parameter  bit          LAM_CAS128  = 1'b1,
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned CAP         = HOST_CAP,
    parameter  int unsigned RESERVE     = HOST_RESERVE,
    localparam int unsigned SET_FIELD_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic xtbl_hport_ready,

    // HOST REQUEST AND RESPONSE
    input  logic          host_req_valid,
    output logic          host_req_ready,
    input  lam_host_req_t host_req,
    output logic          host_rsp_valid,
    input  logic          host_rsp_ready,
    output lam_host_rsp_t host_rsp,

    // ARBITER
    output logic [NUM_SLICES-1:0] hport_sarb_valid,
    output lam_host_req_t [NUM_SLICES-1:0] hport_sarb_req,
    output logic [NUM_SLICES-1:0][EXTENT_W-1:0] hport_sarb_extent,
    output logic [NUM_SLICES-1:0][SET_FIELD_W-1:0] hport_sarb_set,
    output lam_lock_rows_t [NUM_SLICES-1:0] hport_sarb_lock_rows,
    output logic [NUM_SLICES-1:0] hport_sarb_shared,  // a grant takes a shared entry
    output logic [NUM_SLICES-1:0] hport_sarb_release,  // a shared entry is returned
    output logic [NUM_SLICES-1:0] hport_sarb_pair,  // the head is a half of a pair
    output logic [NUM_SLICES-1:0] hport_sarb_pair_err,  // the head failed the pair checks
    input logic [NUM_SLICES-1:0] sarb_hport_grant,

    // SLICE RESPONSES FOR THIS HOST
    input  logic          [NUM_SLICES-1:0] slice_hport_rsp_valid,
    input  lam_host_rsp_t [NUM_SLICES-1:0] slice_hport_rsp,
    output logic          [NUM_SLICES-1:0] hport_slice_rsp_credit,
    input  logic          [NUM_SLICES-1:0] slice_hport_free,

    // BACK-INVALIDATION TOWARD THE HOST
    output logic        bi_valid,
    input  logic        bi_ready,
    output lam_bi_t     bi,
    input  logic        bi_ack_valid,
    output logic        bi_ack_ready,
    input  lam_bi_ack_t bi_ack,

    // BACK-INVALIDATION FROM AND TO THE SLICES
    input  logic       [NUM_SLICES-1:0] slice_hport_bi_valid,
    input  lam_bi_t    [NUM_SLICES-1:0] slice_hport_bi,
    output logic       [NUM_SLICES-1:0] hport_slice_bi_ready,
    output logic       [NUM_SLICES-1:0] hport_slice_bi_ack_valid,
    output lam_bi_id_t [NUM_SLICES-1:0] hport_slice_bi_ack,
    input  logic                        csr_hport_unresp           // this host's BI_UNRESP bit
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_CREDITS + 1);
  localparam int unsigned NUM_TAGS = 2 ** TAG_W;
  localparam int unsigned USE_W = $clog2(CAP + 1);
  localparam logic [USE_W-1:0] USE_RESERVE = USE_W'(RESERVE);
  localparam logic [USE_W-1:0] USE_CAP = USE_W'(CAP);
  localparam int unsigned ROUTE_W = EXTENT_W + SET_FIELD_W + $bits(lam_lock_rows_t);
  localparam int unsigned SET_LSB = LINE_OFFSET_W + 1;
  localparam int unsigned BLOCK_W = ADDR_W - SLICE_BIT - 1;  // PA[51:7]
  localparam int unsigned SLOT_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(QUEUE_DEPTH - 1);

  // Rank of a status when the two halves of a FLUSH are joined. Intake
  // errors outrank a memory error, in the order in which intake checks them.
  function automatic logic [2:0] status_rank(lam_status_e status);
    unique case (status)
      ST_DECODE_ERR:  return 3'd4;
      ST_REQUEST_ERR: return 3'd3;
      ST_ACCESS_ERR:  return 3'd2;
      ST_MEM_ERR:     return 3'd1;
      default:        return 3'd0;
    endcase
  endfunction

  // Request checks of one pair half, the same decode as at intake
  function automatic logic half_ok(lam_op_e op, lam_etype_e etype,
                                   logic [LINE_OFFSET_W-1:0] offset, logic poison);
    logic [3:0] size_log2;
    logic fetching;
    size_log2 = etype_log2_bytes(etype);
    fetching = is_fetching(op);
    return pair_form(op, etype, LAM_CAS128)
        && !(fetching && ((offset & ((LINE_OFFSET_W'(1) << size_log2) - 1'b1)) != '0))
        && !(fetching && poison);
  endfunction

  // INGRESS REGISTER
  // Every request is taken into this register, and its tag and room are
  // checked as it leaves, so host_req_ready comes from flops. A request whose
  // tag is busy stays here and holds the requests behind it.
  logic                                              ingress_valid_q;
  lam_host_req_t                                     ingress_q;
  logic                                              ingress_slice;
  logic                                              ingress_is_flush;
  logic                                              ingress_tag_busy;
  logic                                              ingress_room;
  logic                                              ingress_leave;
  logic                                              req_accept;
  logic          [NUM_SLICES-1:0]                    queue_in_valid;
  logic          [NUM_SLICES-1:0]                    queue_in_ready;
  logic          [NUM_SLICES-1:0]                    queue_out_valid;
  logic          [NUM_SLICES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  logic          [  NUM_TAGS-1:0]                    tag_busy_q;
  logic                                              flush_active_q;

  assign ingress_slice = ingress_q.addr[SLICE_BIT];
  assign ingress_is_flush = (ingress_q.op == OP_FLUSH);

  // PAIR CHECK
  // A message with pair set and PA[6] = 0 opens a pair when it leaves, and
  // the next message closes it. The check is made from the open-pair
  // register and the closing message in this register, and the first half
  // stays undecided in its queue until then.
  logic                                              open_q;
  logic          [NUM_SLICES-1:0]                    open_queued_q;  // queues that hold the first half
  logic          [NUM_SLICES-1:0][SLOT_W-1:0]        open_slot_q;
  logic                                              decided_q;
  logic                                              ingress_opens;
  logic                                              ingress_closes;
  logic                                              closing_match;
  logic                                              ingress_half_ok;
  logic                                              decide;
  logic                                              push_half;
  logic                                              push_err;

  assign ingress_half_ok = half_ok(ingress_q.op, ingress_q.etype, ingress_q.addr[LINE_OFFSET_W-1:0],
                                   ingress_q.poison);

  if (LAM_PAIR) begin : gen_pair_check
    logic               open_ok_q;
    logic [  TAG_W-1:0] open_tag_q;
    lam_op_e            open_op_q;
    lam_etype_e         open_etype_q;
    logic [BLOCK_W-1:0] open_block_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q    <= 1'b0;
        decided_q <= 1'b0;
      end else if (ingress_leave) begin
        open_q    <= ingress_opens;
        decided_q <= 1'b0;
      end else if (decide) begin
        decided_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (ingress_leave && ingress_opens) begin
        open_ok_q    <= ingress_half_ok;
        open_tag_q   <= ingress_q.tag;
        open_op_q    <= ingress_q.op;
        open_etype_q <= ingress_q.etype;
        open_block_q <= ingress_q.addr[ADDR_W-1:SLICE_BIT+1];
      end
    end

    assign ingress_opens = ingress_q.pair && !ingress_slice && !open_q;
    assign closing_match = open_ok_q && ingress_q.pair && ingress_slice
        && (ingress_q.tag == open_tag_q) && (ingress_q.op == open_op_q)
        && (ingress_q.etype == open_etype_q) && (ingress_q.addr[ADDR_W-1:SLICE_BIT+1] == open_block_q)
        && ingress_half_ok;
  end else begin : gen_no_pair_check
    logic unused_half_ok;

    assign open_q = 1'b0;
    assign decided_q = 1'b0;
    assign ingress_opens = 1'b0;
    assign closing_match = 1'b0;
    assign unused_half_ok = ingress_half_ok;
  end

  assign ingress_closes = open_q;
  assign decide = ingress_valid_q && open_q && !decided_q;
  assign push_half = ingress_opens || (ingress_closes && closing_match);
  assign push_err = ingress_closes ? !closing_match : ingress_q.pair && !ingress_opens;

  always_ff @(posedge clk) begin
    if (ingress_leave && ingress_opens) begin
      open_queued_q <= queue_in_valid;
    end
  end

  // The second half of a matching pair does not wait for its own tag.
  assign ingress_tag_busy = tag_busy_q[ingress_q.tag] && !(ingress_closes && closing_match);

  // A FLUSH needs room in both queues and waits while an earlier one is open.
  assign ingress_room = ingress_is_flush ? (&queue_in_ready && !flush_active_q)
                                         : queue_in_ready[ingress_slice];
  assign ingress_leave = ingress_valid_q && !ingress_tag_busy && ingress_room;

  assign host_req_ready = xtbl_hport_ready && (!ingress_valid_q || ingress_leave);
  assign req_accept = host_req_valid && host_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_valid_q <= 1'b0;
    end else if (host_req_ready) begin
      ingress_valid_q <= host_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      ingress_q <= host_req;
    end
  end

  // INGRESS QUEUES
  // Fall-through, so a request taken in cycle 0 is presented to the arbiter
  // in cycle 1. A narrow copy of each queue holds the fields that the
  // arbiter checks, so its eligibility logic does not wait for the wide
  // fall-through select.

  logic [   ROUTE_W-1:0]                    ingress_route;
  logic [NUM_SLICES-1:0]                    route_in_ready;
  logic [NUM_SLICES-1:0]                    route_out_valid;
  logic [NUM_SLICES-1:0][QUEUE_COUNT_W-1:0] route_count;

  assign ingress_route = {
    ingress_q.addr[EXTENT_LSB+:EXTENT_W],
    ingress_q.addr[SET_LSB+:SET_FIELD_W],
    lock_rows_of(ingress_q.addr[LINE_OFFSET_W+:LINE_ADDR_W])
  };

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_queue
    assign queue_in_valid[slice] = ingress_leave
        && (ingress_is_flush || (ingress_slice == 1'(slice)));

    lam_fifo #(
        .WIDTH       (ROUTE_W),
        .DEPTH       (QUEUE_DEPTH),
        .FALL_THROUGH(1'b1)
    ) route_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_in_valid[slice]),
        .in_ready (route_in_ready[slice]),
        .in_data  (ingress_route),
        .out_valid(route_out_valid[slice]),
        .out_ready(sarb_hport_grant[slice]),
        .out_data ({hport_sarb_extent[slice], hport_sarb_set[slice], hport_sarb_lock_rows[slice]}),
        .count    (route_count[slice])
    );

    // The payload queue stays in flops although it is above the RAM threshold.
    // Eight words use a quarter of the smallest macro, and a synchronous read
    // would need a head register and a bypass to keep the fall-through.
    lam_fifo #(
        .WIDTH       ($bits(lam_host_req_t)),
        .DEPTH       (QUEUE_DEPTH),
        .FALL_THROUGH(1'b1)
    ) queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_in_valid[slice]),
        .in_ready (queue_in_ready[slice]),
        .in_data  (ingress_q),
        .out_valid(queue_out_valid[slice]),
        .out_ready(sarb_hport_grant[slice]),
        .out_data (hport_sarb_req[slice]),
        .count    (queue_count[slice])
    );
  end

  // QUEUE MARKS
  // Each queue entry carries a pair mark, an error mark and an undecided
  // bit beside the queue, with pointers that follow the queue's own. The
  // error mark of a first half is set in place when its pair fails, and the
  // entry may be the head by then.
  logic [NUM_SLICES-1:0][QUEUE_DEPTH-1:0] mark_half_q;
  logic [NUM_SLICES-1:0][QUEUE_DEPTH-1:0] mark_err_q;
  logic [NUM_SLICES-1:0][QUEUE_DEPTH-1:0] mark_undecided_q;
  logic [NUM_SLICES-1:0][     SLOT_W-1:0] mark_write_q;
  logic [NUM_SLICES-1:0][     SLOT_W-1:0] mark_read_q;
  logic [NUM_SLICES-1:0]                  head_half;
  logic [NUM_SLICES-1:0]                  head_err;
  logic [NUM_SLICES-1:0]                  head_undecided;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_mark
    logic queue_empty;
    logic mark_store;
    logic mark_unload;

    assign queue_empty = (queue_count[slice] == '0);
    assign mark_store  = queue_in_valid[slice] && !(queue_empty && sarb_hport_grant[slice]);
    assign mark_unload = sarb_hport_grant[slice] && !queue_empty;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_write_q[slice]     <= '0;
        mark_read_q[slice]      <= '0;
        mark_half_q[slice]      <= '0;
        mark_err_q[slice]       <= '0;
        mark_undecided_q[slice] <= '0;
      end else begin
        if (mark_store) begin
          mark_write_q[slice] <= (mark_write_q[slice] == LAST_SLOT) ? '0 : mark_write_q[slice] + 1'b1;
        end
        if (mark_unload) begin
          mark_read_q[slice] <= (mark_read_q[slice] == LAST_SLOT) ? '0 : mark_read_q[slice] + 1'b1;
        end
        if (queue_in_valid[slice]) begin
          mark_half_q[slice][mark_write_q[slice]]      <= push_half;
          mark_err_q[slice][mark_write_q[slice]]       <= push_err;
          mark_undecided_q[slice][mark_write_q[slice]] <= ingress_opens;
        end
        if (decide && open_queued_q[slice]) begin
          mark_err_q[slice][open_slot_q[slice]]       <= !closing_match;
          mark_undecided_q[slice][open_slot_q[slice]] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ingress_leave && ingress_opens) begin
        open_slot_q[slice] <= mark_write_q[slice];
      end
    end

    // An entry that falls through shows the marks it is pushed with. They
    // are taken from the ingress register without its leave condition to
    // keep the tag lookup off the arbiter's path, and matter only while the
    // queue presents a head.
    always_comb begin
      if (queue_empty) begin
        head_half[slice]      = LAM_PAIR && push_half;
        head_err[slice]       = push_err;
        head_undecided[slice] = LAM_PAIR && ingress_opens;
      end else begin
        head_half[slice]      = LAM_PAIR && mark_half_q[slice][mark_read_q[slice]];
        head_err[slice]       = mark_err_q[slice][mark_read_q[slice]];
        head_undecided[slice] = LAM_PAIR && mark_undecided_q[slice][mark_read_q[slice]];
      end
    end

    assign hport_sarb_pair[slice] = head_half[slice] && !head_err[slice] && !head_undecided[slice];
    assign hport_sarb_pair_err[slice] = head_err[slice];
  end

  // REQUEST-BUFFER USE PER SLICE
  // A grant counts one entry, and the slice's report of a freed entry
  // uncounts one. A READ answered with a read error keeps its entry past its
  // response until its poison rewrite has its write response, so the count
  // follows the frees and not the responses. Use above the reserve is drawn
  // from the shared pool counted in the arbiter.
  logic [NUM_SLICES-1:0][USE_W-1:0] use_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_use
    logic use_up;
    logic use_down;

    assign use_up   = sarb_hport_grant[slice];
    assign use_down = slice_hport_free[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_q[slice] <= '0;
      end else if (use_up != use_down) begin
        use_q[slice] <= use_up ? use_q[slice] + 1'b1 : use_q[slice] - 1'b1;
      end
    end

    assign hport_sarb_valid[slice] = queue_out_valid[slice] && !head_undecided[slice]
        && (use_q[slice] < USE_CAP);
    assign hport_sarb_shared[slice] = (use_q[slice] >= USE_RESERVE);

    // A grant and a free in one cycle leave the shared use unchanged.
    assign hport_sarb_release[slice] = use_down
        && ((use_q[slice] > USE_RESERVE) || ((use_q[slice] == USE_RESERVE) && use_up));
  end

  // RESPONSE BUFFERS
  // Fall-through, so a response presented by a slice reaches the output
  // register in the same cycle.
  logic          [NUM_SLICES-1:0]                  rsp_in_ready;
  logic          [NUM_SLICES-1:0]                  rsp_head_valid;
  lam_host_rsp_t [NUM_SLICES-1:0]                  rsp_head;
  logic          [NUM_SLICES-1:0]                  rsp_pop;
  logic          [NUM_SLICES-1:0][RSP_COUNT_W-1:0] rsp_count;
  logic          [NUM_SLICES-1:0]                  credit_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_rsp_buffer
    lam_fifo #(
        .WIDTH       ($bits(lam_host_rsp_t)),
        .DEPTH       (RSP_CREDITS),
        .FALL_THROUGH(1'b1)
    ) rsp_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_hport_rsp_valid[slice]),
        .in_ready (rsp_in_ready[slice]),
        .in_data  (slice_hport_rsp[slice]),
        .out_valid(rsp_head_valid[slice]),
        .out_ready(rsp_pop[slice]),
        .out_data (rsp_head[slice]),
        .count    (rsp_count[slice])
    );
  end

  // One credit goes back to the slice for every response taken from its buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= rsp_pop;
    end
  end

  assign hport_slice_rsp_credit = credit_q;

  // FLUSH JOIN
  // The halves are taken from the response buffers as they arrive. A FLUSH
  // returns no data and no match bit, so only status, poison and flags are kept.
  logic          [     TAG_W-1:0] flush_tag_q;
  logic                           flush_pair_q;
  logic                           flush_side_q;  // PA[6] of a FLUSH with pair set
  logic          [NUM_SLICES-1:0] flush_half_q;
  lam_status_e                    flush_status_q;
  logic                           flush_poison_q;
  lam_fflags_t                    flush_flags_q;
  lam_status_e                    flush_status_next;
  logic                           flush_poison_next;
  lam_fflags_t                    flush_flags_next;
  logic          [NUM_SLICES-1:0] rsp_head_is_flush;
  logic          [NUM_SLICES-1:0] flush_absorb;
  logic                           flush_open;
  logic                           flush_joined;
  logic                           flush_release;
  lam_host_rsp_t                  flush_rsp;

  // While a FLUSH is open no other request of this host can carry its tag.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_flush_match
    assign rsp_head_is_flush[slice] = rsp_head_valid[slice] && flush_active_q
        && !flush_half_q[slice] && (rsp_head[slice].tag == flush_tag_q);
  end

  assign flush_absorb = rsp_head_is_flush;
  assign flush_joined = flush_active_q && (&flush_half_q);
  assign flush_open   = ingress_leave && ingress_is_flush;

  always_comb begin
    flush_status_next = flush_status_q;
    flush_poison_next = flush_poison_q;
    flush_flags_next  = flush_flags_q;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (flush_absorb[slice]) begin
        if (status_rank(rsp_head[slice].status) > status_rank(flush_status_next)) begin
          flush_status_next = rsp_head[slice].status;
        end
        flush_poison_next = flush_poison_next | rsp_head[slice].poison;
        flush_flags_next  = flush_flags_next | rsp_head[slice].flags;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
      flush_half_q   <= '0;
    end else if (flush_open) begin
      flush_active_q <= 1'b1;
      flush_half_q   <= '0;
    end else if (flush_release) begin
      flush_active_q <= 1'b0;
      flush_half_q   <= '0;
    end else begin
      flush_half_q <= flush_half_q | flush_absorb;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_open) begin
      flush_tag_q    <= ingress_q.tag;
      flush_pair_q   <= ingress_q.pair;
      flush_side_q   <= ingress_q.addr[SLICE_BIT];
      flush_status_q <= ST_OK;
      flush_poison_q <= 1'b0;
      flush_flags_q  <= '0;
    end else if (|flush_absorb) begin
      flush_status_q <= flush_status_next;
      flush_poison_q <= flush_poison_next;
      flush_flags_q  <= flush_flags_next;
    end
  end

  always_comb begin
    flush_rsp = '0;
    flush_rsp.pair = flush_pair_q;
    flush_rsp.half = flush_pair_q && flush_side_q;
    flush_rsp.tag = flush_tag_q;
    flush_rsp.status = flush_status_q;
    flush_rsp.poison = flush_poison_q;
    flush_rsp.flags = flush_flags_q;
  end

  // OUTPUT REGISTER
  // A joined FLUSH goes first. Otherwise the two slices take turns.
  logic                           out_valid_q;
  lam_host_rsp_t                  out_q;
  logic                           out_load_ok;
  logic          [NUM_SLICES-1:0] rsp_offer;
  logic          [NUM_SLICES-1:0] rsp_take;
  logic                           slice_turn_q;
  logic                           out_load;
  lam_host_rsp_t                  out_next;

  assign out_load_ok = !out_valid_q || host_rsp_ready;
  assign rsp_offer   = rsp_head_valid & ~rsp_head_is_flush;

  always_comb begin
    rsp_take = '0;
    flush_release = 1'b0;
    out_next = flush_rsp;
    if (out_load_ok) begin
      if (flush_joined) begin
        flush_release = 1'b1;
      end else if (rsp_offer[slice_turn_q]) begin
        rsp_take[slice_turn_q] = 1'b1;
        out_next = rsp_head[slice_turn_q];
      end else if (rsp_offer[!slice_turn_q]) begin
        rsp_take[!slice_turn_q] = 1'b1;
        out_next = rsp_head[!slice_turn_q];
      end
    end
  end

  assign out_load = flush_release || (|rsp_take);
  assign rsp_pop  = rsp_take | flush_absorb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      slice_turn_q <= 1'b0;
    end else begin
      if (out_load_ok) begin
        out_valid_q <= out_load;
      end
      if (|rsp_take) begin
        slice_turn_q <= rsp_take[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= out_next;
    end
  end

  assign host_rsp_valid = out_valid_q;
  assign host_rsp = out_q;

  // OUTSTANDING TAGS
  // A tag is busy from leaving the ingress register until its response is
  // taken by the host. The second half of a pair sets the second bit of its
  // tag, so the first of the pair's two responses only clears that bit.
  logic                rsp_deliver;
  logic [   TAG_W-1:0] deliver_tag;
  logic [NUM_TAGS-1:0] tag_second_q;

  assign rsp_deliver = host_rsp_valid && host_rsp_ready;
  assign deliver_tag = host_rsp.tag;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_tag
    logic tag_set;
    logic tag_deliver;
    logic tag_clear;

    assign tag_set = ingress_leave && (ingress_q.tag == TAG_W'(tag));
    assign tag_deliver = rsp_deliver && (deliver_tag == TAG_W'(tag));
    assign tag_clear = tag_deliver && !tag_second_q[tag];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_busy_q[tag] <= 1'b0;
      end else if (tag_set || tag_clear) begin
        tag_busy_q[tag] <= tag_set;
      end
    end

    if (LAM_PAIR) begin : gen_second
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_second_q[tag] <= 1'b0;
        end else if (tag_set && ingress_closes && closing_match) begin
          tag_second_q[tag] <= 1'b1;
        end else if (tag_deliver) begin
          tag_second_q[tag] <= 1'b0;
        end
      end
    end else begin : gen_no_second
      assign tag_second_q[tag] = 1'b0;
    end
  end

  // BACK-INVALIDATION
  logic       bi_valid_q;
  lam_bi_t    bi_q;
  logic       bi_ack_valid_q;
  lam_bi_id_t bi_ack_q;

  if (LAM_BI) begin : gen_bi
    // BI_ACK is taken from the first cycle after reset, and BIs are loaded
    // from the same cycle.
    logic                  bi_open_q;
    logic                  bi_load_ok;
    logic [NUM_SLICES-1:0] bi_take;
    logic                  bi_turn_q;
    lam_bi_t               bi_next;
    logic                  bi_ack_take;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bi_open_q <= 1'b0;
      end else begin
        bi_open_q <= 1'b1;
      end
    end

    // OUTPUT REGISTER
    // The two slices take turns, as for responses. The host's mark acts on
    // the BI output as a reset does. The BI held here is dropped in the
    // mark's first cycle, because its pair ends with the mark, and nothing
    // is loaded until the bit is cleared. A host reset after the mark can
    // then never take a BI of an ended pair and answer it after the clear.
    assign bi_load_ok = bi_open_q && !csr_hport_unresp && (!bi_valid_q || bi_ready);

    always_comb begin
      bi_take = '0;
      bi_next = slice_hport_bi[bi_turn_q];
      if (bi_load_ok) begin
        if (slice_hport_bi_valid[bi_turn_q]) begin
          bi_take[bi_turn_q] = 1'b1;
        end else if (slice_hport_bi_valid[!bi_turn_q]) begin
          bi_take[!bi_turn_q] = 1'b1;
          bi_next = slice_hport_bi[!bi_turn_q];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bi_valid_q <= 1'b0;
        bi_turn_q  <= 1'b0;
      end else begin
        if (csr_hport_unresp) begin
          bi_valid_q <= 1'b0;
        end else if (bi_load_ok) begin
          bi_valid_q <= |bi_take;
        end
        if (|bi_take) begin
          bi_turn_q <= bi_take[0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (|bi_take) begin
        bi_q <= bi_next;
      end
    end

    assign hport_slice_bi_ready = bi_take;
    assign bi_valid = bi_valid_q && !csr_hport_unresp;

    // BI_ACK INPUT
    assign bi_ack_take = bi_ack_valid && bi_open_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bi_ack_valid_q <= 1'b0;
      end else begin
        bi_ack_valid_q <= bi_ack_take;
      end
    end

    always_ff @(posedge clk) begin
      if (bi_ack_take) begin
        bi_ack_q <= bi_ack.id;
      end
    end

    assign bi_ack_ready = bi_open_q;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_ack_route
      assign hport_slice_bi_ack_valid[slice] = bi_ack_valid_q && (bi_ack_q.slice == 1'(slice));
    end
  end else begin : gen_no_bi
    assign bi_valid_q = 1'b0;
    assign bi_q = '0;
    assign bi_ack_valid_q = 1'b0;
    assign bi_ack_q = '0;
    assign bi_ack_ready = 1'b0;
    assign hport_slice_bi_ready = '0;
    assign hport_slice_bi_ack_valid = '0;

    logic unused_bi;

    assign bi_valid = 1'b0;
    assign unused_bi = ^{bi_ready, bi_ack_valid, bi_ack, slice_hport_bi_valid, slice_hport_bi,
                         bi_valid_q, bi_ack_valid_q, csr_hport_unresp};
  end

  assign bi = bi_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_ack_payload
    assign hport_slice_bi_ack[slice] = bi_ack_q;
  end

  // QUEUE STATUS
  // Read by the bound checker only.
  logic unused_queue_status;

  assign unused_queue_status = ^{queue_count, rsp_count, rsp_in_ready, route_in_ready,
                                 route_out_valid, route_count};

endmodule
