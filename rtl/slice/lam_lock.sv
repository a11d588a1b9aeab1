// Lock table of a slice: one entry per locked line, FIFO waiters and ownership handoff.
module lam_lock
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned ROWS = LOCK_ROWS,
    parameter int unsigned WAYS = LOCK_WAYS
) (
    input logic clk,
    input logic rst_n,

    // intake 2
    input  logic                                        intake_lock_valid,
    input  logic      [LINE_ADDR_W-1:0]                 intake_lock_line,
    input  logic      [       WAYS-1:0][LOCK_ROW_W-1:0] intake_lock_rows,
    input  logic      [ RBUF_IDX_W-1:0]                 intake_lock_rbuf,
    input  lam_kind_t                                   intake_lock_kind,
    output logic                                        lock_intake_stall,
    output logic                                        lock_intake_owner,
    output logic      [ LOCK_IDX_W-1:0]                 lock_intake_lock,

    // occupancy map, one cycle old
    output logic [ROWS*WAYS-1:0] lock_sarb_busy,

    // cache entry of the line
    input logic                   intake_lock_hint_valid,
    input logic [ LOCK_IDX_W-1:0] intake_lock_hint_lock,
    input logic [CACHE_IDX_W-1:0] intake_lock_hint_entry,

    // line lookups
    input  logic [ LOCK_IDX_W-1:0] issue_lock_line_lock,
    output logic [LINE_ADDR_W-1:0] lock_issue_line,
    input  logic [ LOCK_IDX_W-1:0] miss_lock_line_lock,
    output logic [LINE_ADDR_W-1:0] lock_miss_line,

    // final slot issued at D0
    input  logic                         issue_lock_final_valid,
    input  logic       [ LOCK_IDX_W-1:0] issue_lock_final_lock,
    input  logic                         issue_lock_final_fill,
    input  logic       [CACHE_IDX_W-1:0] issue_lock_final_entry,
    output logic                         lock_issue_route_valid,
    output lam_owner_t                   lock_issue_route,

    // write response of a WRITE miss or poison rewrite
    input logic                  pipe_lock_final_valid,
    input logic [LOCK_IDX_W-1:0] pipe_lock_final_lock,

    // release queue
    output logic       lock_release_route_valid,
    output lam_owner_t lock_release_route,

    // cache entry no longer locked
    output logic                   lock_tag_unpin_valid,
    output logic [CACHE_IDX_W-1:0] lock_tag_unpin_entry,

    // waiter links in the request buffer
    output logic                                       lock_rbuf_link_valid,
    output logic      [RBUF_IDX_W-1:0]                 lock_rbuf_link_idx,
    output lam_link_t                                  lock_rbuf_link,
    output logic      [           1:0][RBUF_IDX_W-1:0] lock_rbuf_next_idx,
    input  lam_link_t [           1:0]                 rbuf_lock_next
);

  localparam int unsigned ENTRIES = ROWS * WAYS;

  // PARAMETER CHECK
  if (ROWS > 2 ** LOCK_ROW_W || ENTRIES > 2 ** LOCK_IDX_W || WAYS > 2 ** LOCK_WAY_W)
  begin : gen_size_check
    $error("lam_lock has more rows, ways or entries than its index fields hold");
  end

  // ENTRIES
  // An entry lives while its line has an owner or a waiter. next holds the
  // owner's successor, a copy of the owner's link in the request buffer, so
  // a handoff needs no list read. An owner that has issued its final slot
  // with no successor stays in the release queue until the entry is freed
  // or, if a waiter was appended meanwhile, handed over.
  logic      [ENTRIES-1:0]                  valid_q;
  logic      [ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;
  logic      [ENTRIES-1:0][ RBUF_IDX_W-1:0] tail_q;
  logic      [ENTRIES-1:0]                  next_valid_q;
  lam_link_t [ENTRIES-1:0]                  next_q;
  logic      [ENTRIES-1:0]                  cached_q;
  logic      [ENTRIES-1:0][CACHE_IDX_W-1:0] entry_q;

  lam_link_t                                new_link;

  assign new_link = '{rbuf: intake_lock_rbuf, kind: intake_lock_kind};

  // RELEASE QUEUE
  logic [1:0] release_push;
  logic [1:0][LOCK_IDX_W-1:0] release_push_lock;
  logic release_valid;
  logic [LOCK_IDX_W-1:0] release_lock;
  logic release_handoff;
  logic release_free;
  logic [$clog2(ENTRIES+2)-1:0] unused_release_count;

  lam_lock_mfifo #(
      .WIDTH(LOCK_IDX_W),
      .DEPTH(ENTRIES),
      .PORTS(2),
      .INIT_INDEX(1'b0)
  ) release_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_push),
      .push_data (release_push_lock),
      .out_valid (release_valid),
      .out_data  (release_lock),
      .pop       (release_valid),
      .count     (unused_release_count)
  );

  assign release_handoff = release_valid && next_valid_q[release_lock];
  assign release_free = release_valid && !next_valid_q[release_lock];

  // INTAKE 2: MATCH, ALLOCATE OR APPEND
  // Entry row * WAYS + w is the candidate of way w at that row. At most
  // one candidate holds the line. An entry freed by the release queue in
  // this cycle counts as free, so a request to its line allocates again
  // rather than joining a dead entry.
  logic [WAYS-1:0][LOCK_IDX_W-1:0] candidate;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_match;
  logic [LOCK_WAY_W-1:0] match_way;
  logic [LOCK_WAY_W-1:0] free_way;
  logic [LOCK_WAY_W-1:0] intake_way;
  logic any_free;
  logic intake_alloc;
  logic intake_append;
  logic [LOCK_IDX_W-1:0] intake_lock;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      candidate[way] = LOCK_IDX_W'(intake_lock_rows[way] * WAYS + way);
      way_valid[way] = valid_q[candidate[way]]
          && !(release_free && (release_lock == candidate[way]));
      way_match[way] = way_valid[way] && (line_q[candidate[way]] == intake_lock_line);
    end
    match_way = '0;
    free_way  = '0;
    any_free  = 1'b0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_match[way]) begin
        match_way = LOCK_WAY_W'(way);
      end
      if (!way_valid[way]) begin
        free_way = LOCK_WAY_W'(way);
        any_free = 1'b1;
      end
    end
  end

  assign intake_append = intake_lock_valid && (way_match != '0);
  assign intake_alloc = intake_lock_valid && (way_match == '0) && any_free;
  assign intake_way = intake_append ? match_way : free_way;
  assign intake_lock = candidate[intake_way];

  assign lock_intake_stall = intake_lock_valid && (way_match == '0) && !any_free;

  // OCCUPANCY MAP
  // The arbiter holds a request while every candidate of its line is busy
  // in this copy of the valid bits. It lags a cycle, and the few requests
  // between the arbiter and intake 2 can still take the last free candidate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_sarb_busy <= '0;
    end else begin
      lock_sarb_busy <= valid_q;
    end
  end

  assign lock_intake_owner = intake_alloc;
  assign lock_intake_lock = intake_lock;

  // A waiter behind a lone owner goes only into the entry's copy. Behind a
  // waiter it is linked from the old tail in the request buffer.
  assign lock_rbuf_link_valid = intake_append && next_valid_q[intake_lock];
  assign lock_rbuf_link_idx = tail_q[intake_lock];
  assign lock_rbuf_link = new_link;

  // HANDOFF
  // Port 0 hands over at a final slot issued at D0, port 1 from the release
  // queue. The successor's own successor comes from its link, or is the
  // request appended in this cycle when the successor was the tail.
  logic [1:0] handoff;
  logic [1:0][LOCK_IDX_W-1:0] handoff_lock;
  logic [1:0] handoff_next_valid;
  lam_link_t [1:0] handoff_next;
  lam_owner_t [1:0] handoff_route;
  logic d0_fill_now;

  assign d0_fill_now = issue_lock_final_valid && issue_lock_final_fill;

  assign handoff[0] = issue_lock_final_valid && next_valid_q[issue_lock_final_lock];
  assign handoff_lock[0] = issue_lock_final_lock;
  assign handoff[1] = release_handoff;
  assign handoff_lock[1] = release_lock;

  for (genvar port = 0; port < 2; port++) begin : gen_handoff
    lam_link_t successor;
    logic successor_is_tail;
    logic append_here;

    assign successor = next_q[handoff_lock[port]];
    assign successor_is_tail = (successor.rbuf == tail_q[handoff_lock[port]]);
    assign append_here = intake_append && (intake_lock == handoff_lock[port]);
    assign lock_rbuf_next_idx[port] = successor.rbuf;
    assign handoff_next_valid[port] = !successor_is_tail || append_here;
    assign handoff_next[port] = successor_is_tail ? new_link : rbuf_lock_next[port];

    always_comb begin
      handoff_route[port].lock   = handoff_lock[port];
      handoff_route[port].rbuf   = successor.rbuf;
      handoff_route[port].kind   = successor.kind;
      handoff_route[port].cached = cached_q[handoff_lock[port]];
      handoff_route[port].entry  = entry_q[handoff_lock[port]];
      if ((port == 0) && d0_fill_now) begin
        handoff_route[port].cached = 1'b1;
        handoff_route[port].entry  = issue_lock_final_entry;
      end
    end
  end

  assign lock_issue_route_valid = handoff[0];
  assign lock_issue_route = handoff_route[0];
  assign lock_release_route_valid = handoff[1];
  assign lock_release_route = handoff_route[1];

  assign release_push[0] = issue_lock_final_valid && !next_valid_q[issue_lock_final_lock];
  assign release_push_lock[0] = issue_lock_final_lock;
  assign release_push[1] = pipe_lock_final_valid;
  assign release_push_lock[1] = pipe_lock_final_lock;

  // FREE
  assign lock_tag_unpin_valid = release_free && cached_q[release_lock];
  assign lock_tag_unpin_entry = entry_q[release_lock];

  // ENTRY UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      next_valid_q <= '0;
      cached_q <= '0;
    end else begin
      if (release_free) begin
        valid_q[release_lock] <= 1'b0;
      end
      for (int port = 0; port < 2; port++) begin
        if (handoff[port]) begin
          next_valid_q[handoff_lock[port]] <= handoff_next_valid[port];
        end
      end
      if (intake_append && !next_valid_q[intake_lock]) begin
        next_valid_q[intake_lock] <= 1'b1;
      end
      if (d0_fill_now) begin
        cached_q[issue_lock_final_lock] <= 1'b1;
      end
      if (intake_lock_hint_valid) begin
        cached_q[intake_lock_hint_lock] <= 1'b1;
      end
      if (intake_alloc) begin
        valid_q[intake_lock] <= 1'b1;
        next_valid_q[intake_lock] <= 1'b0;
        cached_q[intake_lock] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (handoff[port]) begin
        next_q[handoff_lock[port]] <= handoff_next[port];
      end
    end
    if (intake_append) begin
      tail_q[intake_lock] <= intake_lock_rbuf;
      if (!next_valid_q[intake_lock]) begin
        next_q[intake_lock] <= new_link;
      end
    end
    if (intake_alloc) begin
      line_q[intake_lock] <= intake_lock_line;
      tail_q[intake_lock] <= intake_lock_rbuf;
    end
    if (d0_fill_now) begin
      entry_q[issue_lock_final_lock] <= issue_lock_final_entry;
    end
    if (intake_lock_hint_valid) begin
      entry_q[intake_lock_hint_lock] <= intake_lock_hint_entry;
    end
  end

  // LINE LOOKUPS
  assign lock_issue_line = line_q[issue_lock_line_lock];
  assign lock_miss_line  = line_q[miss_lock_line_lock];

endmodule
