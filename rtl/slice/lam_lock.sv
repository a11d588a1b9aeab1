// Lock table of a slice: one entry per locked line, FIFO waiters and ownership handoff.
module lam_lock
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned ROWS = LOCK_ROWS,
    parameter int unsigned WAYS = LOCK_WAYS,
    parameter bit LAM_BI = 1'b1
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
    output logic       lock_release_route_blocked,

    // hosts marked unresponsive
    input logic [NUM_HOSTS-1:0] csr_lock_unresp,

    // filter lookup at intake 2
    input  logic                    sfilt_lock_hit,
    input  logic [ SFILT_WAY_W-1:0] sfilt_lock_way,
    input  logic [   NUM_HOSTS-1:0] sfilt_lock_holders,
    input  logic                    sfilt_lock_recalling,
    input  logic [RECALL_IDX_W-1:0] sfilt_lock_recall_slot,
    output logic                    lock_sfilt_pin_valid,
    output logic [ SFILT_WAY_W-1:0] lock_sfilt_pin_way,
    output logic                    lock_intake_covered,

    // owner at intake 3
    input  logic                  intake_lock_owner_valid,
    input  logic [LOCK_IDX_W-1:0] intake_lock_owner_lock,
    input  lam_link_t             intake_lock_owner_link,
    input  logic                  intake_lock_owner_blocked,
    output logic                  lock_intake_owner_wait,

    // reservation answered at intake 3
    input logic                   intake_lock_reserve_valid,
    input logic [ LOCK_IDX_W-1:0] intake_lock_reserve_lock,
    input logic                   intake_lock_reserve_done,
    input logic                   intake_lock_reserve_wait,
    input logic [SFILT_WAY_W-1:0] intake_lock_reserve_way,

    // reservation and recall ends
    input logic                    sfilt_lock_reserve_done_valid,
    input logic [  LOCK_IDX_W-1:0] sfilt_lock_reserve_done_lock,
    input logic [ SFILT_WAY_W-1:0] sfilt_lock_reserve_done_way,
    input logic                    sfilt_lock_recall_done_valid,
    input logic [RECALL_IDX_W-1:0] sfilt_lock_recall_done_slot,

    // holder mask written back at free
    output logic                   lock_sfilt_release_valid,
    output logic [LINE_ADDR_W-1:0] lock_sfilt_release_line,
    output logic [SFILT_WAY_W-1:0] lock_sfilt_release_way,
    output logic [  NUM_HOSTS-1:0] lock_sfilt_release_holders,

    // BIs to the holders before a change
    output logic                   lock_bi_req_valid,
    output logic [ LOCK_IDX_W-1:0] lock_bi_req_lock,
    output logic [LINE_ADDR_W-1:0] lock_bi_req_line,
    output logic [  NUM_HOSTS-1:0] lock_bi_req_hosts,
    input  logic                   bi_lock_req_ready,
    input  logic                   bi_lock_done_valid,
    input  logic [ LOCK_IDX_W-1:0] bi_lock_done_lock,

    // READ_S and EVICT slots at D0
    input  logic [LOCK_IDX_W-1:0] issue_lock_grant_lock,
    input  logic [    HOST_W-1:0] issue_lock_grant_host,
    output logic                  lock_issue_grantable,
    input  logic                  issue_lock_holder_valid,
    input  logic                  issue_lock_holder_add,
    input  logic [LOCK_IDX_W-1:0] issue_lock_holder_lock,
    input  logic [    HOST_W-1:0] issue_lock_holder_host,
    input  logic                  issue_lock_final_evict,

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

  // HOLDER STATE
  // The filter way of a locked line is pinned and its holder mask lives
  // here until the entry frees. A next owner that must wait stays in next
  // with park_q set, so that the handoff is simply made later, from the
  // release queue. blocked_q keeps an intake owner's Evicting or Filling
  // line across its wait, so that it still goes to the miss queue.
  logic      [ENTRIES-1:0]                   hit_q;
  logic      [ENTRIES-1:0][ SFILT_WAY_W-1:0] way_q;
  logic      [ENTRIES-1:0][   NUM_HOSTS-1:0] holders_q;
  logic      [ENTRIES-1:0]                   reserve_q;      // reservation waits for a recall
  logic      [ENTRIES-1:0]                   recall_q;       // line is being recalled
  logic      [ENTRIES-1:0][RECALL_IDX_W-1:0] recall_slot_q;
  logic      [ENTRIES-1:0]                   bi_q;           // BIs pending at the tracker
  logic      [ENTRIES-1:0]                   park_q;         // next owner waits in the entry
  logic      [ENTRIES-1:0]                   blocked_q;
  logic      [ENTRIES-1:0]                   unpinned_q;     // mask back in the filter before the free

  // An entry left without owner and waiter hands its mask back to the
  // filter from the release queue, and a request appended to it afterwards
  // takes the line's filter state from its own lookup.
  logic                  unpin_go;
  logic [LOCK_IDX_W-1:0] unpin_lock_q;
  logic                  append_fresh;

  lam_link_t                                 new_link;

  assign new_link = '{rbuf: intake_lock_rbuf, kind: intake_lock_kind};

  // WAIT CONDITIONS
  // Each entry works out from its own flops whether its next owner must
  // wait for something other than a holder, and which holders a changing
  // next owner would wait for. A route selects these by lock index and
  // applies the unresponsive-host marks after the select, because the marks
  // come in late from the register block and the select is 128 entries deep.
  //
  // An EVICT hands its line over at its own slot at D0, which removes its
  // host from the mask only at the clock edge. The wait of a handoff at D0
  // therefore leaves that host out already, so that a change right behind
  // the last holder's EVICT goes ahead in that cycle.
  logic [ENTRIES-1:0] holders_live;  // an unmarked host holds the line
  logic [ENTRIES-1:0] next_wait;
  logic [ENTRIES-1:0] other_wait;  // a BI, a recall or a reservation keeps the next owner waiting
  logic [ENTRIES-1:0][NUM_HOSTS-1:0] change_holders;  // holders that a changing next owner waits for

  always_comb begin
    for (int lock = 0; lock < ENTRIES; lock++) begin
      holders_live[lock] = (holders_q[lock] & ~csr_lock_unresp) != '0;
      other_wait[lock] = bi_q[lock] || recall_q[lock]
          || ((next_q[lock].kind.cls == CL_READ_S) && reserve_q[lock]);
      change_holders[lock] = changes_class(next_q[lock].kind.cls) ? holders_q[lock] : '0;
      next_wait[lock] = other_wait[lock]
          || (changes_class(next_q[lock].kind.cls) && holders_live[lock]);
    end
  end

  // RELEASE QUEUE
  // Port 2 takes back an entry whose next owner has ended its wait.
  logic [2:0] release_push;
  logic [2:0][LOCK_IDX_W-1:0] release_push_lock;
  logic release_valid;
  logic [LOCK_IDX_W-1:0] release_lock;
  logic release_handoff;
  logic release_free;
  logic [$clog2(ENTRIES+2)-1:0] unused_release_count;

  lam_lock_mfifo #(
      .WIDTH(LOCK_IDX_W),
      .DEPTH(ENTRIES),
      .PORTS(3),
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
  logic [WAYS-1:0] way_freed;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_line;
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
      way_freed[way] = release_free && (release_lock == candidate[way]);
      way_valid[way] = valid_q[candidate[way]] && !way_freed[way];
      way_line[way]  = valid_q[candidate[way]] && (line_q[candidate[way]] == intake_lock_line);
      way_match[way] = way_line[way] && !way_freed[way];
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

  // INTAKE 3: OWNER WAIT
  // A new owner that must wait moves into next of its entry, as if it had
  // been appended to an entry without owner. A request appended in the same
  // cycle is then linked behind it in the request buffer.
  logic owner_park;
  logic owner_reserving;

  assign owner_reserving = intake_lock_reserve_wait
      && (intake_lock_reserve_lock == intake_lock_owner_lock);
  assign owner_park = LAM_BI && intake_lock_owner_valid && (bi_q[intake_lock_owner_lock]
      || recall_q[intake_lock_owner_lock]
      || (changes_class(intake_lock_owner_link.kind.cls) && holders_live[intake_lock_owner_lock])
      || ((intake_lock_owner_link.kind.cls == CL_READ_S)
          && (reserve_q[intake_lock_owner_lock] || owner_reserving)));
  assign lock_intake_owner_wait = owner_park;

  logic park_append;  // the owner parked now is the tail of its entry

  assign park_append = owner_park && intake_append && (intake_lock == intake_lock_owner_lock);

  // A waiter behind a lone owner goes only into the entry's copy. Behind a
  // waiter it is linked from the old tail in the request buffer.
  assign lock_rbuf_link_valid = intake_append && (next_valid_q[intake_lock] || park_append);
  assign lock_rbuf_link_idx = tail_q[intake_lock];
  assign lock_rbuf_link = new_link;

  // HANDOFF
  // Port 0 hands over at a final slot issued at D0, port 1 from the release
  // queue. The successor's own successor comes from its link, or is the
  // request appended in this cycle when the successor was the tail. A
  // successor that must wait is not handed over, and its entry is parked.
  logic [1:0] handoff;
  logic [1:0][LOCK_IDX_W-1:0] handoff_lock;
  logic [1:0] handoff_wait;
  logic [1:0] handoff_go;
  logic [1:0] handoff_park;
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
    logic reserving_here;
    logic granted_here;

    assign successor = next_q[handoff_lock[port]];
    assign successor_is_tail = (successor.rbuf == tail_q[handoff_lock[port]]);
    assign append_here = intake_append && (intake_lock == handoff_lock[port]);
    assign lock_rbuf_next_idx[port] = successor.rbuf;
    assign handoff_next_valid[port] = !successor_is_tail || append_here;
    assign handoff_next[port] = successor_is_tail ? new_link : rbuf_lock_next[port];

    // Two changes of this cycle are not in the entry's flops yet: a READ_S
    // granted by the final slot itself, and a reservation that intake 3
    // has just seen start a recall.
    assign reserving_here = intake_lock_reserve_wait
        && (intake_lock_reserve_lock == handoff_lock[port]) && (successor.kind.cls == CL_READ_S);
    assign granted_here = issue_lock_holder_valid && issue_lock_holder_add
        && (issue_lock_holder_lock == handoff_lock[port]) && changes_class(successor.kind.cls);
    logic route_wait;

    assign route_wait = other_wait[handoff_lock[port]]
        || ((change_holders[handoff_lock[port]] & ~csr_lock_unresp) != '0);
    if (port == 0) begin : gen_evict_host
      logic evict_frees;

      // The EVICT's host is the line's only live holder
      assign evict_frees = issue_lock_final_evict && !other_wait[handoff_lock[port]]
          && ((holders_q[handoff_lock[port]] & ~csr_lock_unresp)
              == (NUM_HOSTS'(1) << issue_lock_holder_host));
      assign handoff_wait[port] = LAM_BI
          && ((route_wait && !evict_frees) || reserving_here || granted_here);
    end else begin : gen_release_wait
      assign handoff_wait[port] = LAM_BI && (route_wait || reserving_here || granted_here);
    end
    assign handoff_go[port] = handoff[port] && !handoff_wait[port];
    assign handoff_park[port] = handoff[port] && handoff_wait[port];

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

  assign lock_issue_route_valid = handoff_go[0];
  assign lock_issue_route = handoff_route[0];
  assign lock_release_route_valid = handoff_go[1];
  assign lock_release_route = handoff_route[1];
  assign lock_release_route_blocked = blocked_q[release_lock];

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
        if (handoff_go[port]) begin
          next_valid_q[handoff_lock[port]] <= handoff_next_valid[port];
        end
      end
      if (intake_append && !next_valid_q[intake_lock]) begin
        next_valid_q[intake_lock] <= 1'b1;
      end
      if (owner_park) begin
        next_valid_q[intake_lock_owner_lock] <= 1'b1;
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
      if (handoff_go[port]) begin
        next_q[handoff_lock[port]] <= handoff_next[port];
      end
    end
    if (intake_append) begin
      tail_q[intake_lock] <= intake_lock_rbuf;
      if (!next_valid_q[intake_lock] && !park_append) begin
        next_q[intake_lock] <= new_link;
      end
    end
    if (owner_park) begin
      next_q[intake_lock_owner_lock] <= intake_lock_owner_link;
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

  // HOLDERS
  if (LAM_BI) begin : gen_holders
    // A line allocated again in the cycle its old entry frees keeps the old
    // entry's filter state, because the lookup was read before the old
    // entry's mask went back to the filter. That write-back and the pin are
    // then left out, and the way stays pinned. A recall that ends in the
    // cycle of the lookup is not reported as Recalling by the filter's row
    // view, so the recall wait copies the lookup as it is.
    logic reborn;
    logic append_here;
    logic unused_reserve_valid;
    logic alloc_hit;
    logic [SFILT_WAY_W-1:0] alloc_way;
    logic [NUM_HOSTS-1:0] alloc_holders;
    logic alloc_recall;

    assign reborn = intake_alloc && ((way_line & way_freed) != '0) && !unpinned_q[release_lock];
    assign unused_reserve_valid = intake_lock_reserve_valid;
    assign alloc_hit = reborn ? hit_q[release_lock] : sfilt_lock_hit;
    assign alloc_way = reborn ? way_q[release_lock] : sfilt_lock_way;
    assign alloc_holders = !alloc_hit ? '0
        : (reborn ? holders_q[release_lock] : sfilt_lock_holders) & ~csr_lock_unresp;
    assign alloc_recall = !reborn && sfilt_lock_recalling;

    assign append_here = unpinned_q[intake_lock] || (unpin_go && (unpin_lock_q == intake_lock));
    assign append_fresh = intake_append && append_here;
    assign lock_sfilt_pin_valid = ((intake_alloc && !reborn) || append_fresh) && sfilt_lock_hit;
    assign lock_sfilt_pin_way = sfilt_lock_way;

    // A READ_S asks for a reservation only if its entry has neither a way nor
    // a reservation, counting one that intake 3 got in this cycle. One that
    // was refused there does not count, so the READ_S behind it asks again.
    // A line that sits in a Recalling way reserves nothing until that recall
    // has ended, so the filter never holds one line in two ways.
    assign lock_intake_covered = ((intake_append && !append_here)
        ? (hit_q[intake_lock] || reserve_q[intake_lock] || recall_q[intake_lock])
        : (alloc_hit || alloc_recall))
        || ((intake_lock_reserve_done || intake_lock_reserve_wait)
            && (intake_lock_reserve_lock == intake_lock));

    // UNPIN
    // Once the last owner has issued its final slot or had its write
    // response, with no waiter behind it, the mask can change no more. One
    // such entry a cycle then writes its mask back and unpins its way, in
    // a cycle in which the free from the release queue does not write.
    // Without this the way would stay pinned until the entry leaves the
    // queue, which a backlog there can hold past the response.
    //
    // The round-robin pick is registered, and the write goes out in the
    // next cycle from the registered index, so that neither the arbiter nor
    // a select by its grant lies on the filter's release port. The entry is
    // checked again in that cycle, and a pick that no longer qualifies, or
    // that meets a free that writes, is dropped and comes round again.
    logic [ENTRIES-1:0] final_q;  // in the release queue after a final slot or write response
    logic [ENTRIES-1:0] unpin_want;
    logic [ENTRIES-1:0] unpin_request;
    logic unpin_valid;
    logic [ENTRIES-1:0] unused_unpin_pick;
    logic [LOCK_IDX_W-1:0] unpin_pick;
    logic unpin_held_q;  // unpin_lock_q holds a pick
    logic free_writes;

    assign unpin_want = final_q & ~next_valid_q & hit_q;

    always_comb begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        unpin_request[lock] = unpin_want[lock]
            && !(unpin_held_q && (unpin_lock_q == LOCK_IDX_W'(lock)));
      end
    end

    lam_rr_arb #(
        .N(ENTRIES)
    ) unpin_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (unpin_request),
        .grant_enable(1'b1),
        .grant_valid (unpin_valid),
        .grant       (unused_unpin_pick),
        .grant_index (unpin_pick)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unpin_held_q <= 1'b0;
        unpin_lock_q <= '0;
      end else begin
        unpin_held_q <= unpin_valid;
        if (unpin_valid) begin
          unpin_lock_q <= unpin_pick;
        end
      end
    end

    assign free_writes = release_free && hit_q[release_lock];
    assign unpin_go = unpin_held_q && unpin_want[unpin_lock_q] && !free_writes
        && !(release_valid && (release_lock == unpin_lock_q));

    // FREE
    // Each source selects its own fields, and the two meet in one mux at the
    // port.
    logic [LINE_ADDR_W-1:0] freeing_line;
    logic [SFILT_WAY_W-1:0] freeing_way;
    logic [  NUM_HOSTS-1:0] freeing_holders;
    logic [LINE_ADDR_W-1:0] unpin_line;
    logic [SFILT_WAY_W-1:0] unpin_way;
    logic [  NUM_HOSTS-1:0] unpin_holders;

    assign freeing_line = line_q[release_lock];
    assign freeing_way = way_q[release_lock];
    assign freeing_holders = holders_q[release_lock];
    assign unpin_line = line_q[unpin_lock_q];
    assign unpin_way = way_q[unpin_lock_q];
    assign unpin_holders = holders_q[unpin_lock_q];

    assign lock_sfilt_release_valid = (free_writes && !reborn) || unpin_go;
    assign lock_sfilt_release_line = unpin_go ? unpin_line : freeing_line;
    assign lock_sfilt_release_way = unpin_go ? unpin_way : freeing_way;
    assign lock_sfilt_release_holders = (unpin_go ? unpin_holders : freeing_holders)
        & ~csr_lock_unresp;

    // GRANT AT D0
    assign lock_issue_grantable = hit_q[issue_lock_grant_lock]
        && !csr_lock_unresp[issue_lock_grant_host];

    // BI REQUESTS
    // A parked entry whose next owner changes the line asks the tracker for
    // BIs to its unmarked holders, once its recall wait is over.
    logic [ENTRIES-1:0] bi_want;
    logic bi_pick_valid;
    logic [ENTRIES-1:0] unused_bi_pick;
    logic [LOCK_IDX_W-1:0] bi_pick;
    logic bi_take;

    always_comb begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        bi_want[lock] = park_q[lock] && !bi_q[lock] && !recall_q[lock]
            && changes_class(next_q[lock].kind.cls) && holders_live[lock];
      end
    end

    lam_rr_arb #(
        .N(ENTRIES)
    ) bi_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (bi_want),
        .grant_enable(bi_lock_req_ready),
        .grant_valid (bi_pick_valid),
        .grant       (unused_bi_pick),
        .grant_index (bi_pick)
    );

    assign lock_bi_req_valid = bi_pick_valid;
    assign lock_bi_req_lock = bi_pick;
    assign lock_bi_req_line = line_q[bi_pick];
    assign lock_bi_req_hosts = holders_q[bi_pick] & ~csr_lock_unresp;
    assign bi_take = bi_pick_valid && bi_lock_req_ready;

    // WAKE
    // One parked entry a cycle whose wait has ended goes back to the release
    // queue, which hands it over after checking the wait once more.
    logic [ENTRIES-1:0] wake_want;
    logic wake_valid;
    logic [ENTRIES-1:0] unused_wake_pick;
    logic [LOCK_IDX_W-1:0] wake_lock;

    assign wake_want = park_q & ~next_wait;

    lam_rr_arb #(
        .N(ENTRIES)
    ) wake_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (wake_want),
        .grant_enable(1'b1),
        .grant_valid (wake_valid),
        .grant       (unused_wake_pick),
        .grant_index (wake_lock)
    );

    assign release_push[2] = wake_valid;
    assign release_push_lock[2] = wake_lock;

    // STATE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_q <= '0;
        reserve_q <= '0;
        recall_q <= '0;
        bi_q <= '0;
        park_q <= '0;
        blocked_q <= '0;
        final_q <= '0;
        unpinned_q <= '0;
      end else begin
        if (release_valid) begin
          final_q[release_lock] <= 1'b0;
        end
        for (int port = 0; port < 2; port++) begin
          if (release_push[port]) begin
            final_q[release_push_lock[port]] <= 1'b1;
          end
        end
        if (unpin_go) begin
          hit_q[unpin_lock_q] <= 1'b0;
          unpinned_q[unpin_lock_q] <= 1'b1;
        end
        for (int lock = 0; lock < ENTRIES; lock++) begin
          if (sfilt_lock_recall_done_valid && (recall_slot_q[lock] == sfilt_lock_recall_done_slot))
          begin
            recall_q[lock] <= 1'b0;
          end
        end
        if (sfilt_lock_reserve_done_valid) begin
          reserve_q[sfilt_lock_reserve_done_lock] <= 1'b0;
          hit_q[sfilt_lock_reserve_done_lock] <= 1'b1;
        end
        if (intake_lock_reserve_done) begin
          hit_q[intake_lock_reserve_lock] <= 1'b1;
        end
        if (intake_lock_reserve_wait) begin
          reserve_q[intake_lock_reserve_lock] <= 1'b1;
        end
        if (bi_take) begin
          bi_q[bi_pick] <= 1'b1;
        end
        if (bi_lock_done_valid) begin
          bi_q[bi_lock_done_lock] <= 1'b0;
        end
        if (wake_valid) begin
          park_q[wake_lock] <= 1'b0;
        end
        for (int port = 0; port < 2; port++) begin
          if (handoff_park[port]) begin
            park_q[handoff_lock[port]] <= 1'b1;
          end
        end
        if (handoff_go[1]) begin
          blocked_q[release_lock] <= 1'b0;
        end
        if (owner_park) begin
          park_q[intake_lock_owner_lock] <= 1'b1;
          blocked_q[intake_lock_owner_lock] <= intake_lock_owner_blocked;
        end
        if (append_fresh) begin
          hit_q[intake_lock] <= alloc_hit;
          recall_q[intake_lock] <= alloc_recall;
          unpinned_q[intake_lock] <= 1'b0;
        end
        if (intake_alloc) begin
          hit_q[intake_lock] <= alloc_hit;
          unpinned_q[intake_lock] <= 1'b0;
          reserve_q[intake_lock] <= 1'b0;
          recall_q[intake_lock] <= alloc_recall;
          bi_q[intake_lock] <= 1'b0;
          park_q[intake_lock] <= 1'b0;
          blocked_q[intake_lock] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (sfilt_lock_reserve_done_valid) begin
        way_q[sfilt_lock_reserve_done_lock] <= sfilt_lock_reserve_done_way;
      end
      if (intake_lock_reserve_done) begin
        way_q[intake_lock_reserve_lock] <= intake_lock_reserve_way;
      end
      if (issue_lock_holder_valid) begin
        holders_q[issue_lock_holder_lock] <= issue_lock_holder_add
            ? (holders_q[issue_lock_holder_lock] & ~csr_lock_unresp)
              | (NUM_HOSTS'(1) << issue_lock_holder_host)
            : holders_q[issue_lock_holder_lock] & ~csr_lock_unresp
              & ~(NUM_HOSTS'(1) << issue_lock_holder_host);
      end
      if (bi_lock_done_valid) begin
        holders_q[bi_lock_done_lock] <= '0;
      end
      if (intake_alloc || append_fresh) begin
        way_q[intake_lock] <= alloc_way;
        holders_q[intake_lock] <= alloc_holders;
        recall_slot_q[intake_lock] <= sfilt_lock_recall_slot;
      end
    end
  end else begin : gen_no_holders
    logic unused_holder_inputs;

    assign unused_holder_inputs = ^{csr_lock_unresp, sfilt_lock_hit, sfilt_lock_way,
        sfilt_lock_holders, sfilt_lock_recalling, sfilt_lock_recall_slot, intake_lock_owner_blocked,
        intake_lock_reserve_valid, intake_lock_reserve_done, intake_lock_reserve_way,
        sfilt_lock_reserve_done_valid, sfilt_lock_reserve_done_lock, sfilt_lock_reserve_done_way,
        sfilt_lock_recall_done_valid, sfilt_lock_recall_done_slot, bi_lock_req_ready,
        bi_lock_done_valid, bi_lock_done_lock, issue_lock_grant_lock, issue_lock_grant_host,
        issue_lock_holder_valid, issue_lock_holder_add, issue_lock_holder_lock,
        issue_lock_holder_host, way_freed, way_line, holders_live, next_wait, handoff_park, hit_q,
        way_q, recall_slot_q, park_q, unpinned_q, unpin_go, unpin_lock_q, append_fresh,
        issue_lock_final_evict, other_wait, change_holders};

    assign hit_q = '0;
    assign way_q = '0;
    assign holders_q = '0;
    assign reserve_q = '0;
    assign recall_q = '0;
    assign recall_slot_q = '0;
    assign bi_q = '0;
    assign park_q = '0;
    assign blocked_q = '0;
    assign unpinned_q = '0;
    assign unpin_go = 1'b0;
    assign unpin_lock_q = '0;
    assign append_fresh = 1'b0;
    assign lock_sfilt_pin_valid = 1'b0;
    assign lock_sfilt_pin_way = '0;
    assign lock_intake_covered = 1'b0;
    assign lock_sfilt_release_valid = 1'b0;
    assign lock_sfilt_release_line = '0;
    assign lock_sfilt_release_way = '0;
    assign lock_sfilt_release_holders = '0;
    assign lock_issue_grantable = 1'b0;
    assign lock_bi_req_valid = 1'b0;
    assign lock_bi_req_lock = '0;
    assign lock_bi_req_line = '0;
    assign lock_bi_req_hosts = '0;
    assign release_push[2] = 1'b0;
    assign release_push_lock[2] = '0;
  end

endmodule
