// Formal harness of the lock table at four entries, with two hosts' requests over eight lines.
module lam_lock_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned ROWS = 2,
    parameter int unsigned WAYS = 2,
    parameter int unsigned LINES = 8,
    parameter int unsigned SLOTS = 2,  // request-buffer entries per host
    parameter int unsigned RELEASE_BOUND = ROWS * WAYS - 1,  // cycles an entry goes unowned
    parameter bit LAM_BI = 1'b0,

    localparam int unsigned ENTRIES = ROWS * WAYS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned LINE_NUM_W = $clog2(LINES),
    localparam int unsigned HOSTS = 2,
    localparam int unsigned HOST_NUM_W = $clog2(HOSTS),
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned IDS = HOSTS * SLOTS,
    localparam int unsigned ID_W = $clog2(IDS),
    localparam int unsigned COUNT_W = $clog2(IDS + 1),
    localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 2)
) (
    input logic clk,

    // intake 2
    input logic                       request_valid,
    input logic      [LINE_NUM_W-1:0] request_line,
    input logic      [HOST_NUM_W-1:0] request_host,
    input logic      [    SLOT_W-1:0] request_slot,
    input lam_kind_t                  request_kind,

    // final slots and write responses
    input logic                   issue_final_valid,
    input logic [    ENTRY_W-1:0] issue_final_lock,
    input logic                   issue_final_fill,
    input logic [CACHE_IDX_W-1:0] issue_final_entry,
    input logic                   write_final_valid,
    input logic [    ENTRY_W-1:0] write_final_lock,

    // cache hints and line lookups, which no property reads
    input logic                   hint_valid,
    input logic [    ENTRY_W-1:0] hint_lock,
    input logic [CACHE_IDX_W-1:0] hint_entry,
    input logic [    ENTRY_W-1:0] issue_line_lock,
    input logic [    ENTRY_W-1:0] miss_line_lock,

    // filter, tracker and holder inputs, which only LAM_BI reads
    input logic [   NUM_HOSTS-1:0] unresp,
    input logic                    lookup_hit,
    input logic [ SFILT_WAY_W-1:0] lookup_way,
    input logic [   NUM_HOSTS-1:0] lookup_holders,
    input logic                    lookup_recalling,
    input logic [RECALL_IDX_W-1:0] lookup_recall_slot,
    input logic                    owner_blocked,
    input logic                    reserve_done_now,
    input logic                    reserve_wait_now,
    input logic [ SFILT_WAY_W-1:0] reserve_way,
    input logic                    reserve_end_valid,
    input logic [     ENTRY_W-1:0] reserve_end_lock,
    input logic [ SFILT_WAY_W-1:0] reserve_end_way,
    input logic                    recall_end_valid,
    input logic [RECALL_IDX_W-1:0] recall_end_slot,
    input logic                    bi_ready,
    input logic                    bi_done_valid,
    input logic [     ENTRY_W-1:0] bi_done_lock,
    input logic                    holder_valid,
    input logic                    holder_add,
    input logic [     ENTRY_W-1:0] holder_lock,
    input logic [      HOST_W-1:0] holder_host,
    input logic                    final_evict
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // REQUEST BUFFER LINKS
  // The request buffer keeps one link per entry, written behind the tail
  // and read at a handoff. The harness models IDS of them.
  lam_link_t [IDS-1:0] link_q;
  logic lock_rbuf_link_valid;
  logic [RBUF_IDX_W-1:0] lock_rbuf_link_idx;
  lam_link_t lock_rbuf_link;
  logic [1:0][RBUF_IDX_W-1:0] lock_rbuf_next_idx;
  lam_link_t [1:0] rbuf_lock_next;

  always_ff @(posedge clk) begin
    if (lock_rbuf_link_valid) begin
      link_q[ID_W'(lock_rbuf_link_idx)] <= lock_rbuf_link;
    end
  end

  assign rbuf_lock_next[0] = link_q[ID_W'(lock_rbuf_next_idx[0])];
  assign rbuf_lock_next[1] = link_q[ID_W'(lock_rbuf_next_idx[1])];

  // LOCK TABLE
  logic [ID_W-1:0] request_id;
  logic [WAYS-1:0][LOCK_ROW_W-1:0] request_rows;
  logic lock_intake_stall;
  logic lock_intake_owner;
  logic [LOCK_IDX_W-1:0] lock_intake_lock;
  logic lock_issue_route_valid;
  lam_owner_t lock_issue_route;
  logic lock_release_route_valid;
  lam_owner_t lock_release_route;
  logic unused_unpin_valid;
  logic [CACHE_IDX_W-1:0] unused_unpin_entry;
  logic [LINE_ADDR_W-1:0] unused_issue_line;
  logic [LINE_ADDR_W-1:0] unused_miss_line;
  logic [ENTRIES-1:0] lock_busy;
  logic [ENTRIES-1:0] valid_past_q;
  logic lock_intake_covered;
  logic lock_intake_owner_wait;
  logic lock_bi_req_valid;
  logic [LOCK_IDX_W-1:0] lock_bi_req_lock;
  logic [LINE_ADDR_W-1:0] lock_bi_req_line;
  logic [NUM_HOSTS-1:0] lock_bi_req_hosts;

  // Rows and ways are powers of two, and entry row * WAYS + w is the
  // candidate of way w at that row. Way 0 takes its row from the line's low
  // bits and way w > 0 XORs in the line shifted right by w, so two lines that
  // share a row in one way can have different rows in another.
  function automatic logic [LINE_NUM_W-1:0] row_of_line(logic [LINE_NUM_W-1:0] line, int way);
    logic [LINE_NUM_W-1:0] mixed;
    mixed = (way == 0) ? line : (line ^ (line >> way));
    return mixed & LINE_NUM_W'(ROWS - 1);
  endfunction

  function automatic logic [LINE_NUM_W-1:0] row_of_entry(logic [ENTRY_W-1:0] lock);
    return LINE_NUM_W'(lock >> $clog2(WAYS));
  endfunction

  function automatic int way_of_entry(logic [ENTRY_W-1:0] lock);
    return int'(lock) % WAYS;
  endfunction

  // An entry is a candidate of a line when it sits at the line's row in its own way.
  function automatic logic is_candidate(logic [ENTRY_W-1:0] lock, logic [LINE_NUM_W-1:0] line);
    return row_of_entry(lock) == row_of_line(line, way_of_entry(lock));
  endfunction

  assign request_id = {request_host, request_slot};

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      request_rows[way] = LOCK_ROW_W'(row_of_line(request_line, way));
    end
  end

  // INTAKE 3
  // The owner of an allocation is at intake 3 in the next cycle, and so is
  // the reservation of a READ_S whose entry had neither a way nor a
  // reservation. Without LAM_BI the table reads neither.
  logic fresh_valid_q;  // owner at intake 3
  logic [ENTRY_W-1:0] fresh_lock_q;
  logic [ID_W-1:0] fresh_id_q;
  lam_kind_t fresh_kind_q;
  logic reserve_ask;
  logic reserve_valid_q;
  logic [ENTRY_W-1:0] reserve_lock_q;
  logic [ID_W-1:0] reserve_id_q;

  assign reserve_ask = request_valid && !lock_intake_stall && (request_kind.cls == CL_READ_S)
      && !unresp[request_host] && !lock_intake_covered;

  always_ff @(posedge clk) begin
    fresh_valid_q <= rst_n && request_valid && lock_intake_owner;
    fresh_lock_q <= ENTRY_W'(lock_intake_lock);
    fresh_id_q <= request_id;
    fresh_kind_q <= request_kind;
    reserve_valid_q <= rst_n && reserve_ask;
    reserve_lock_q <= ENTRY_W'(lock_intake_lock);
    reserve_id_q <= request_id;
  end

  lam_lock #(
      .ROWS  (ROWS),
      .WAYS  (WAYS),
      .LAM_BI(LAM_BI)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_lock_valid       (request_valid),
      .intake_lock_line        (LINE_ADDR_W'(request_line)),
      .intake_lock_rows        (request_rows),
      .intake_lock_rbuf        (RBUF_IDX_W'(request_id)),
      .intake_lock_kind        (request_kind),
      .lock_intake_stall       (lock_intake_stall),
      .lock_intake_owner       (lock_intake_owner),
      .lock_intake_lock        (lock_intake_lock),
      .lock_sarb_busy          (lock_busy),
      .intake_lock_hint_valid  (hint_valid),
      .intake_lock_hint_lock   (LOCK_IDX_W'(hint_lock)),
      .intake_lock_hint_entry  (hint_entry),
      .issue_lock_line_lock    (LOCK_IDX_W'(issue_line_lock)),
      .lock_issue_line         (unused_issue_line),
      .miss_lock_line_lock     (LOCK_IDX_W'(miss_line_lock)),
      .lock_miss_line          (unused_miss_line),
      .issue_lock_final_valid  (issue_final_valid),
      .issue_lock_final_lock   (LOCK_IDX_W'(issue_final_lock)),
      .issue_lock_final_fill   (issue_final_fill),
      .issue_lock_final_entry  (issue_final_entry),
      .lock_issue_route_valid  (lock_issue_route_valid),
      .lock_issue_route        (lock_issue_route),
      .pipe_lock_final_valid   (write_final_valid),
      .pipe_lock_final_lock    (LOCK_IDX_W'(write_final_lock)),
      .lock_release_route_valid(lock_release_route_valid),
      .lock_release_route      (lock_release_route),
      .lock_release_route_blocked(),
      .csr_lock_unresp         (unresp),
      .sfilt_lock_hit          (lookup_hit),
      .sfilt_lock_way          (lookup_way),
      .sfilt_lock_holders      (lookup_holders),
      .sfilt_lock_recalling    (lookup_recalling),
      .sfilt_lock_recall_slot  (lookup_recall_slot),
      .lock_sfilt_pin_valid    (),
      .lock_sfilt_pin_way      (),
      .lock_intake_covered     (lock_intake_covered),
      .intake_lock_owner_valid (fresh_valid_q),
      .intake_lock_owner_lock  (LOCK_IDX_W'(fresh_lock_q)),
      .intake_lock_owner_link  ('{rbuf: RBUF_IDX_W'(fresh_id_q), kind: fresh_kind_q}),
      .intake_lock_owner_blocked(owner_blocked),
      .lock_intake_owner_wait  (lock_intake_owner_wait),
      .intake_lock_reserve_valid(reserve_valid_q),
      .intake_lock_reserve_lock(LOCK_IDX_W'(reserve_lock_q)),
      .intake_lock_reserve_done(reserve_valid_q && reserve_done_now),
      .intake_lock_reserve_wait(reserve_valid_q && reserve_wait_now),
      .intake_lock_reserve_way (reserve_way),
      .sfilt_lock_reserve_done_valid(reserve_end_valid),
      .sfilt_lock_reserve_done_lock(LOCK_IDX_W'(reserve_end_lock)),
      .sfilt_lock_reserve_done_way(reserve_end_way),
      .sfilt_lock_recall_done_valid(recall_end_valid),
      .sfilt_lock_recall_done_slot(recall_end_slot),
      .lock_sfilt_release_valid(),
      .lock_sfilt_release_line (),
      .lock_sfilt_release_way  (),
      .lock_sfilt_release_holders(),
      .lock_bi_req_valid       (lock_bi_req_valid),
      .lock_bi_req_lock        (lock_bi_req_lock),
      .lock_bi_req_line        (lock_bi_req_line),
      .lock_bi_req_hosts       (lock_bi_req_hosts),
      .bi_lock_req_ready       (bi_ready),
      .bi_lock_done_valid      (bi_done_valid),
      .bi_lock_done_lock       (LOCK_IDX_W'(bi_done_lock)),
      .issue_lock_grant_lock   (LOCK_IDX_W'(holder_lock)),
      .issue_lock_grant_host   (holder_host),
      .lock_issue_grantable    (),
      .issue_lock_holder_valid (holder_valid),
      .issue_lock_holder_add   (holder_add),
      .issue_lock_holder_lock  (LOCK_IDX_W'(holder_lock)),
      .issue_lock_holder_host  (holder_host),
      .issue_lock_final_evict  (final_evict),
      .lock_tag_unpin_valid    (unused_unpin_valid),
      .lock_tag_unpin_entry    (unused_unpin_entry),
      .lock_rbuf_link_valid    (lock_rbuf_link_valid),
      .lock_rbuf_link_idx      (lock_rbuf_link_idx),
      .lock_rbuf_link          (lock_rbuf_link),
      .lock_rbuf_next_idx      (lock_rbuf_next_idx),
      .rbuf_lock_next          (rbuf_lock_next)
  );

  // SHADOW STATE
  // Per lock entry: live from its allocation to its free, owned from a
  // grant to the owner's final slot, the line it holds, and its waiters
  // oldest first. The waiter count is the count appended minus the count
  // served. Per request: waiting, its entry and its kind.
  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] owned_q;
  logic [ENTRIES-1:0][LINE_NUM_W-1:0] entry_line_q;
  logic [ENTRIES-1:0][COUNT_W-1:0] waiters_q;
  logic [ENTRIES-1:0][IDS-1:0][ID_W-1:0] order_q;
  logic [ENTRIES-1:0][WAIT_W-1:0] ownerless_q;
  logic [IDS-1:0] waiting_q;
  logic [IDS-1:0][ENTRY_W-1:0] waiter_entry_q;
  lam_kind_t [IDS-1:0] waiter_kind_q;
  logic [IDS-1:0][COUNT_W-1:0] handoffs_left_q;  // handoffs of its entry until it owns

  // With LAM_BI, per lock entry also the class of its owner and the hosts
  // that were marked when that owner was granted.
  lam_class_e [ENTRIES-1:0] owner_class_q;
  logic [ENTRIES-1:0][NUM_HOSTS-1:0] grant_marked_q;
  logic [ENTRIES-1:0] bi_ended_q;  // BIs done since the last grant, for the covers

  // EVENTS OF THE CYCLE
  logic allocate;
  logic append;
  logic [ENTRY_W-1:0] request_lock;
  logic [1:0] grant;
  lam_owner_t [1:0] route;
  logic [1:0][ID_W-1:0] served;
  logic [1:0][ENTRY_W-1:0] served_lock;
  logic [1:0] final_valid;
  logic [1:0][ENTRY_W-1:0] final_lock;
  logic [ENTRIES-1:0] final_entry;
  logic [ENTRIES-1:0] granted;
  logic free;
  logic [ENTRY_W-1:0] free_lock;
  logic [ENTRIES-1:0] freed;
  logic [ENTRIES-1:0] held;  // live after this cycle's free
  logic [ENTRIES-1:0] line_match;
  logic [ENTRIES-1:0] lower_way;  // in a way below the request's entry
  logic fresh_grant;  // owner at intake 3 goes ahead
  logic fresh_park;  // owner at intake 3 waits in its entry
  logic [ENTRIES-1:0] parked_next;

  assign allocate = request_valid && lock_intake_owner;
  assign append = request_valid && !lock_intake_stall && !lock_intake_owner;
  assign request_lock = ENTRY_W'(lock_intake_lock);
  assign grant = {lock_release_route_valid, lock_issue_route_valid};
  assign route = {lock_release_route, lock_issue_route};
  assign final_valid = {write_final_valid, issue_final_valid};
  assign final_lock = {write_final_lock, issue_final_lock};
  assign free = dut.release_free;
  assign free_lock = ENTRY_W'(dut.release_lock);
  assign fresh_grant = fresh_valid_q && !lock_intake_owner_wait;
  assign fresh_park = fresh_valid_q && lock_intake_owner_wait;

  // Park flags of the next cycle: set by a wait at a handoff or at intake 3,
  // cleared by a wake into the release queue.
  always_comb begin
    parked_next = dut.park_q;
    if (dut.release_push[2]) begin
      parked_next[ENTRY_W'(dut.release_push_lock[2])] = 1'b0;
    end
    for (int port = 0; port < 2; port++) begin
      if (dut.handoff_park[port]) begin
        parked_next[ENTRY_W'(dut.handoff_lock[port])] = 1'b1;
      end
    end
    if (fresh_park) begin
      parked_next[fresh_lock_q] = 1'b1;
    end
  end

  always_comb begin
    final_entry = '0;
    granted = '0;
    freed = '0;
    for (int port = 0; port < 2; port++) begin
      served[port] = ID_W'(route[port].rbuf);
      served_lock[port] = waiter_entry_q[served[port]];
      if (final_valid[port]) begin
        final_entry[final_lock[port]] = 1'b1;
      end
      if (grant[port]) begin
        granted[served_lock[port]] = 1'b1;
      end
    end
    if (free) begin
      freed[free_lock] = 1'b1;
    end
    held = live_q & ~freed;
    for (int lock = 0; lock < ENTRIES; lock++) begin
      line_match[lock] = held[lock] && (entry_line_q[lock] == request_line);
      lower_way[lock]  = way_of_entry(ENTRY_W'(lock)) < way_of_entry(request_lock);
    end
  end

  // ENVIRONMENT
  // Intake 2 presents a request with the rows of its line. A request-buffer
  // entry is not presented again while it waits in a list. A final slot or
  // write response comes only from an owner granted in an earlier cycle,
  // once per owner.
  always_comb begin
    if (!rst_n) begin
      assume (!request_valid && !issue_final_valid && !write_final_valid);
    end else begin
      if (request_valid) begin
        assume (!waiting_q[request_id]);
      end
      if (issue_final_valid) begin
        assume (live_q[issue_final_lock] && owned_q[issue_final_lock]);
      end
      if (write_final_valid) begin
        assume (live_q[write_final_lock] && owned_q[write_final_lock]);
      end
      if (issue_final_valid && write_final_valid) begin
        assume (issue_final_lock != write_final_lock);
      end
    end
  end

  // With LAM_BI, the owner at intake 3 has issued nothing and keeps its
  // request-buffer entry. Only a READ_S owner adds its host to the holders
  // and only an EVICT owner removes one, from its grant to its final slot.
  // The filter ends only a reservation that waits, and the tracker reports
  // done only for an entry whose BIs it was asked for.
  always_comb begin
    if (LAM_BI && rst_n) begin
      if (fresh_valid_q) begin
        if (request_valid) begin
          assume (request_id != fresh_id_q);
        end
        if (issue_final_valid) begin
          assume (issue_final_lock != fresh_lock_q);
        end
        if (write_final_valid) begin
          assume (write_final_lock != fresh_lock_q);
        end
        if (holder_valid) begin
          assume (holder_lock != fresh_lock_q);
        end
      end
      if (holder_valid) begin
        assume (live_q[holder_lock] && owned_q[holder_lock]);
        assume (owner_class_q[holder_lock] == (holder_add ? CL_READ_S : CL_EVICT));
      end
      // An EVICT removes its host at its own final slot, and the kind of a
      // final slot comes with it.
      if (holder_valid && !holder_add) begin
        assume (issue_final_valid && (issue_final_lock == holder_lock));
      end
      if (issue_final_valid) begin
        assume (final_evict == (holder_valid && !holder_add));
      end
      assume (!(reserve_done_now && reserve_wait_now));
      // The row view already clears Recalling for a slot that ends now.
      if (lookup_recalling && recall_end_valid) begin
        assume (recall_end_slot != lookup_recall_slot);
      end
      if (reserve_end_valid) begin
        assume (dut.reserve_q[reserve_end_lock]);
      end
      if (bi_done_valid) begin
        assume (dut.bi_q[bi_done_lock] || (lock_bi_req_valid && bi_ready
            && (lock_bi_req_lock == LOCK_IDX_W'(bi_done_lock))));
      end
    end
  end

  // PROPERTIES
  int unsigned busy;

  always_comb begin
    busy = 0;
    if (rst_n) begin
      // ownerless free: only a live entry with no owner and no waiter
      if (free) begin
        assert (dut.release_lock < LOCK_IDX_W'(ENTRIES));
        assert (live_q[free_lock] && !owned_q[free_lock] && (waiters_q[free_lock] == '0));
        assert (!granted[free_lock]);
      end

      // allocation only for a line without a live entry, into the free
      // candidate of the lowest-numbered way
      if (allocate) begin
        assert (line_match == '0);
        assert (lock_intake_lock < LOCK_IDX_W'(ENTRIES));
        assert (!held[request_lock]);
        assert (is_candidate(request_lock, request_line));
        for (int lock = 0; lock < ENTRIES; lock++) begin
          if (lower_way[lock] && is_candidate(ENTRY_W'(lock), request_line)) begin
            assert (held[lock]);
          end
        end
      end

      // append never lost: into the live entry of its line
      if (append) begin
        assert (lock_intake_lock < LOCK_IDX_W'(ENTRIES));
        assert (line_match[request_lock]);
      end

      // stall only while every candidate holds another line
      if (request_valid && lock_intake_stall) begin
        for (int lock = 0; lock < ENTRIES; lock++) begin
          if (is_candidate(ENTRY_W'(lock), request_line) && held[lock]) begin
            busy++;
          end
        end
        assert (busy == WAYS);
        assert (line_match == '0);
      end

      // occupancy map: the valid bits of the cycle before
      assert (lock_busy == valid_past_q);

      // grants: the oldest waiter of the entry, never twice, one owner
      for (int port = 0; port < 2; port++) begin
        if (grant[port]) begin
          assert (route[port].rbuf == RBUF_IDX_W'(served[port]));
          assert (waiting_q[served[port]]);
          assert (route[port].lock == LOCK_IDX_W'(served_lock[port]));
          assert (live_q[served_lock[port]]);
          assert (waiters_q[served_lock[port]] != '0);
          assert (order_q[served_lock[port]][0] == served[port]);
          assert (route[port].kind == waiter_kind_q[served[port]]);
        end
      end
      if (grant[1]) begin
        assert (!owned_q[served_lock[1]]);
      end
      if (grant == 2'b11) begin
        assert (served_lock[0] != served_lock[1]);
      end

      // a handoff at D0 goes with the final slot of its own entry
      if (grant[0]) begin
        assert (issue_final_valid && (issue_final_lock == served_lock[0]));
      end

      // one live entry per line
      for (int lock = 0; lock < ENTRIES; lock++) begin
        for (int other = lock + 1; other < ENTRIES; other++) begin
          if (live_q[lock] && live_q[other]) begin
            assert (entry_line_q[lock] != entry_line_q[other]);
          end
        end
      end

      // progress: a waiter owns at the handoff its place promised, at most
      // IDS handoffs after its append
      for (int port = 0; port < 2; port++) begin
        if (grant[port]) begin
          assert (handoffs_left_q[served[port]] == COUNT_W'(1));
        end
      end
      for (int id = 0; id < IDS; id++) begin
        if (waiting_q[id]) begin
          assert ((handoffs_left_q[id] != '0) && (handoffs_left_q[id] <= COUNT_W'(IDS)));
        end
      end

      // progress: an ownerless entry is freed or handed over within the bound
      for (int lock = 0; lock < ENTRIES; lock++) begin
        assert (ownerless_q[lock] <= WAIT_W'(RELEASE_BOUND));
      end
    end
  end

  // HOLDER PROPERTIES
  // An owner that changes the line is granted only while its entry has no
  // live holder, no host added in that cycle, no BI wait and no recall
  // wait. The host of an EVICT that hands over at D0 leaves in that cycle
  // and does not count. None of these appears while it owns. A BI request
  // names exactly the live holders of an entry whose next owner changes the
  // line.
  function automatic logic clear_to_change(logic [ENTRY_W-1:0] lock, logic at_final);
    logic [NUM_HOSTS-1:0] leaving;
    leaving = (at_final && holder_valid && !holder_add && (holder_lock == lock))
        ? (NUM_HOSTS'(1) << holder_host) : '0;
    return ((dut.holders_q[lock] & ~unresp & ~leaving) == '0) && !dut.bi_q[lock]
        && !dut.recall_q[lock] && !(holder_valid && holder_add && (holder_lock == lock));
  endfunction

  logic [ENTRY_W-1:0] bi_lock;
  logic [ID_W-1:0] bi_next_id;

  assign bi_lock = ENTRY_W'(lock_bi_req_lock);
  assign bi_next_id = order_q[bi_lock][0];

  always_comb begin
    if (LAM_BI && rst_n) begin
      if (fresh_grant && changes_class(fresh_kind_q.cls)) begin
        assert (clear_to_change(fresh_lock_q, 1'b0));
      end
      for (int port = 0; port < 2; port++) begin
        if (grant[port] && changes_class(route[port].kind.cls)) begin
          assert (clear_to_change(served_lock[port], port == 0));
        end
      end

      for (int lock = 0; lock < ENTRIES; lock++) begin
        if (owned_q[lock] && !(fresh_valid_q && (fresh_lock_q == lock))
            && changes_class(owner_class_q[lock])) begin
          assert (!dut.bi_q[lock] && !dut.recall_q[lock]);
          assert ((dut.holders_q[lock] & ~grant_marked_q[lock]) == '0);
        end
      end

      if (lock_bi_req_valid) begin
        assert (lock_bi_req_lock < LOCK_IDX_W'(ENTRIES));
        assert (live_q[bi_lock] && !owned_q[bi_lock] && (waiters_q[bi_lock] != '0));
        assert (changes_class(waiter_kind_q[bi_next_id].cls));
        assert (!dut.bi_q[bi_lock] && !dut.recall_q[bi_lock]);
        assert (lock_bi_req_hosts == (dut.holders_q[bi_lock] & ~unresp));
        assert (lock_bi_req_hosts != '0);
        assert (lock_bi_req_line == LINE_ADDR_W'(entry_line_q[bi_lock]));
      end
    end
  end

  // PROGRESS OF WAITING ENTRIES
  // A parked entry whose next owner changes the line, with live holders and
  // no BI or recall wait, is taken by the tracker within ENTRIES - 1 cycles
  // in which the tracker is ready and takes another entry. The cycle after
  // its BIs are done its wait has ended, and a parked entry whose wait has
  // ended goes back to the release queue within ENTRIES - 1 cycles. Each count restarts
  // when the entry stops asking. The counts are tied to the round-robin
  // pointers below, so the bound holds by induction.
  if (LAM_BI) begin : gen_progress
    localparam int unsigned DIST_W = $clog2(ENTRIES + 1);

    logic [ENTRIES-1:0] ask;
    logic [ENTRIES-1:0] asked;
    logic [ENTRIES-1:0] wake;
    logic [ENTRIES-1:0] woken;
    logic [ENTRIES-1:0][WAIT_W-1:0] ask_wait_q;
    logic [ENTRIES-1:0][WAIT_W-1:0] wake_wait_q;
    logic [ENTRIES-1:0] done_q;  // BIs reported done in the cycle before

    always_comb begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        ask[lock] = dut.park_q[lock] && !dut.bi_q[lock] && !dut.recall_q[lock]
            && changes_class(dut.next_q[lock].kind.cls) && ((dut.holders_q[lock] & ~unresp) != '0);
        asked[lock] = lock_bi_req_valid && bi_ready && (lock_bi_req_lock == LOCK_IDX_W'(lock));
        wake[lock] = dut.park_q[lock] && !dut.next_wait[lock];
        woken[lock] = dut.release_push[2] && (dut.release_push_lock[2] == LOCK_IDX_W'(lock));
      end
    end

    always_ff @(posedge clk) begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        done_q[lock] <= rst_n && bi_done_valid && (bi_done_lock == ENTRY_W'(lock));
        if (!rst_n || !ask[lock] || asked[lock]) begin
          ask_wait_q[lock] <= '0;
        end else if (bi_ready) begin
          ask_wait_q[lock] <= ask_wait_q[lock] + 1'b1;
        end
        if (!rst_n || !wake[lock] || woken[lock]) begin
          wake_wait_q[lock] <= '0;
        end else begin
          wake_wait_q[lock] <= wake_wait_q[lock] + 1'b1;
        end
      end
    end

    // Requesters that a round-robin arbiter can still serve before
    // requester i: those after its last grant and up to i, in turn. Its
    // mask holds the requesters above the last grant, or none after reset
    // or a grant of the top one.
    function automatic logic [DIST_W-1:0] turns_to(logic [ENTRIES-1:0] above, int requester);
      int last;
      last = ENTRIES - 1;
      for (int bit_index = ENTRIES - 1; bit_index >= 0; bit_index--) begin
        if (above[bit_index]) begin
          last = bit_index - 1;
        end
      end
      return DIST_W'((requester - last + ENTRIES) % ENTRIES == 0 ? ENTRIES
                     : (requester - last + ENTRIES) % ENTRIES);
    endfunction

    function automatic logic thermometer(logic [ENTRIES-1:0] above);
      return (above == '0) || ((above | (above - 1'b1)) == '1);
    endfunction

    always_comb begin
      if (rst_n) begin
        assert (thermometer(dut.gen_holders.bi_arb.above_grant_q));
        assert (thermometer(dut.gen_holders.wake_arb.above_grant_q));
        for (int lock = 0; lock < ENTRIES; lock++) begin
          assert (!(done_q[lock] && dut.park_q[lock]) || wake[lock]);
          assert (ask_wait_q[lock] <= WAIT_W'(ENTRIES - 1));
          assert (wake_wait_q[lock] <= WAIT_W'(ENTRIES - 1));
          assert (32'(ask_wait_q[lock]) + 32'(turns_to(dut.gen_holders.bi_arb.above_grant_q, lock))
                  <= ENTRIES);
          assert (32'(wake_wait_q[lock]) + 32'(turns_to(dut.gen_holders.wake_arb.above_grant_q, lock))
                  <= ENTRIES);
        end
        cover (ask_wait_q[0] == WAIT_W'(ENTRIES - 1));
        cover (wake_wait_q[0] == WAIT_W'(1));
      end
    end
  end

  // REACHABILITY
  // Each case must be reached, so that the assumptions are known not to
  // rule it out.
  always_comb begin
    if (rst_n) begin
      cover (request_valid && lock_intake_stall);
      cover (grant[0] && (waiters_q[served_lock[0]] == COUNT_W'(1)) && append
             && (request_lock == served_lock[0]));
      cover (grant[1] && (waiters_q[served_lock[1]] >= COUNT_W'(2)));
      cover (grant == 2'b11);
      cover (write_final_valid && issue_final_valid && (grant == 2'b00));
      cover (allocate && free && (request_lock == free_lock));
      cover (allocate && free && (entry_line_q[free_lock] == request_line));
      cover (waiters_q[0] == COUNT_W'(IDS));
      cover (ownerless_q[0] == WAIT_W'(RELEASE_BOUND));
      cover (allocate && (way_of_entry(request_lock) == WAYS - 1));
    end
  end

  // A stall while an entry that is no candidate of the line is free shows
  // the rows of the ways apart.
  if (ROWS > 1) begin : gen_skew_cover
    always_comb begin
      if (rst_n) begin
        cover (request_valid && lock_intake_stall && (held != '1));
      end
    end
  end

  if (LAM_BI) begin : gen_holder_cover
    always_comb begin
      if (rst_n) begin
        cover (fresh_park && changes_class(fresh_kind_q.cls)
               && ((dut.holders_q[fresh_lock_q] & ~unresp) != '0));
        cover (fresh_park && dut.recall_q[fresh_lock_q]);
        cover (lock_bi_req_valid && bi_ready && (lock_bi_req_hosts != '1));
        cover (dut.handoff_park[0] && holder_valid && holder_add
               && (holder_lock == issue_final_lock));
        cover (grant[1] && changes_class(route[1].kind.cls) && bi_ended_q[served_lock[1]]);
        cover (grant[0] && changes_class(route[0].kind.cls) && holder_valid && !holder_add
               && (holder_lock == issue_final_lock));
        cover (fresh_grant && changes_class(fresh_kind_q.cls)
               && (dut.holders_q[fresh_lock_q] != '0));
        cover (dut.unpin_go && free);
        cover (dut.append_fresh && lookup_hit);
      end
    end
  end

  // SUPPORTING INVARIANTS
  // These tie the lock table, its release queue and the request-buffer
  // links to the shadow state, so that induction needs one step only.
  // Each is a property of the design as well.
  localparam int unsigned PTR_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0][2:0] queued_count;
  logic [ENTRIES-1:0] stored_valid;  // release queue storage, oldest first
  logic [ENTRIES-1:0][LOCK_IDX_W-1:0] stored_lock;
  logic [IDS-1:0] listed;
  lam_link_t [IDS-1:0] waiter_link;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      waiter_link[id] = '{rbuf: RBUF_IDX_W'(id), kind: waiter_kind_q[id]};
    end
  end

  always_comb begin
    queued_count = '0;
    listed = '0;
    for (int lock = 0; lock < ENTRIES; lock++) begin
      for (int place = 0; place < IDS; place++) begin
        if (place < waiters_q[lock]) begin
          listed[order_q[lock][place]] = 1'b1;
        end
      end
    end
    if (dut.release_queue.head_valid_q) begin
      queued_count[ENTRY_W'(dut.release_queue.head_q)] += 1'b1;
    end
    for (int slot = 0; slot < ENTRIES; slot++) begin
      stored_valid[slot] = slot < dut.release_queue.store_count_q;
      stored_lock[slot]  = dut.release_queue.storage_q[PTR_W'(dut.release_queue.read_ptr_q+slot)];
      if (stored_valid[slot]) begin
        queued_count[ENTRY_W'(stored_lock[slot])] += 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // shadow lists
      for (int lock = 0; lock < ENTRIES; lock++) begin
        assert (waiters_q[lock] <= COUNT_W'(IDS));
        if (!live_q[lock]) begin
          assert (!owned_q[lock] && (waiters_q[lock] == '0));
        end
        if (live_q[lock] && !owned_q[lock] && !dut.park_q[lock]) begin
          assert (ownerless_q[lock] != '0);
        end else begin
          assert (ownerless_q[lock] == '0);
        end
        for (int place = 0; place < IDS; place++) begin
          if (place < waiters_q[lock]) begin
            assert (waiting_q[order_q[lock][place]]);
            assert (waiter_entry_q[order_q[lock][place]] == ENTRY_W'(lock));
            for (int later = place + 1; later < IDS; later++) begin
              if (later < waiters_q[lock]) begin
                assert (order_q[lock][place] != order_q[lock][later]);
              end
            end
          end
        end
      end
      for (int id = 0; id < IDS; id++) begin
        if (waiting_q[id]) begin
          assert (listed[id]);
        end
      end

      // lock entries
      for (int lock = 0; lock < ENTRIES; lock++) begin
        assert (dut.valid_q[lock] == live_q[lock]);
        if (live_q[lock]) begin
          assert (is_candidate(ENTRY_W'(lock), entry_line_q[lock]));
          assert (dut.line_q[lock] == LINE_ADDR_W'(entry_line_q[lock]));
          assert (dut.next_valid_q[lock] == (waiters_q[lock] != '0));
        end
      end

      // waiter lists: head copy, tail and links
      for (int lock = 0; lock < ENTRIES; lock++) begin
        for (int place = 0; place < IDS; place++) begin
          if (place < waiters_q[lock]) begin
            assert (handoffs_left_q[order_q[lock][place]] == COUNT_W'(place + 1));
            if (place == 0) begin
              assert (dut.next_q[lock] == waiter_link[order_q[lock][place]]);
            end
            if (place == waiters_q[lock] - 1) begin
              assert (dut.tail_q[lock] == RBUF_IDX_W'(order_q[lock][place]));
            end else if (place < IDS - 1) begin
              assert (link_q[order_q[lock][place]] == waiter_link[order_q[lock][place+1]]);
            end
          end
        end
      end

      // release queue: each ownerless entry once, popped within the bound
      assert (dut.release_queue.write_ptr_q
              == PTR_W'(dut.release_queue.read_ptr_q + dut.release_queue.store_count_q));
      assert (dut.release_queue.store_count_q < ENTRIES);
      if (!dut.release_queue.head_valid_q) begin
        assert (dut.release_queue.store_count_q == '0);
      end else begin
        assert (dut.release_queue.head_q < LOCK_IDX_W'(ENTRIES));
      end
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (stored_valid[slot]) begin
          assert (stored_lock[slot] < LOCK_IDX_W'(ENTRIES));
        end
      end
      for (int lock = 0; lock < ENTRIES; lock++) begin
        assert (queued_count[lock] == 3'(live_q[lock] && !owned_q[lock] && !dut.park_q[lock]));
        for (int slot = 0; slot < ENTRIES; slot++) begin
          if (stored_valid[slot] && (stored_lock[slot] == LOCK_IDX_W'(lock))) begin
            assert (ownerless_q[lock] + slot + 1 <= RELEASE_BOUND);
          end
        end
      end
    end
  end

  // With LAM_BI: a parked entry has no owner and a waiter, and a BI or
  // recall wait belongs to a parked entry or its new owner. A recall wait
  // can also come with a waiter appended to an entry in the release queue
  // whose mask has gone back to the filter. A reservation
  // that waits, and one that intake 3 holds, has a READ_S waiting for it.
  // The owner at intake 3 is its entry's only request.
  logic [ENTRIES-1:0] read_s_waits;

  always_comb begin
    read_s_waits = '0;
    for (int id = 0; id < IDS; id++) begin
      if (waiting_q[id] && (waiter_kind_q[id].cls == CL_READ_S)) begin
        read_s_waits[waiter_entry_q[id]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (LAM_BI && rst_n) begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        if (dut.park_q[lock]) begin
          assert (live_q[lock] && !owned_q[lock] && (waiters_q[lock] != '0));
        end
        if (dut.bi_q[lock]) begin
          assert (dut.park_q[lock] && !dut.recall_q[lock]);
          assert (changes_class(dut.next_q[lock].kind.cls));
        end
        if (dut.recall_q[lock]) begin
          assert (dut.park_q[lock] || (fresh_valid_q && (fresh_lock_q == lock))
                  || (dut.gen_holders.final_q[lock] && (waiters_q[lock] != '0)));
        end
        if (dut.reserve_q[lock]) begin
          assert (read_s_waits[lock]);
        end
        if (dut.gen_holders.final_q[lock]) begin
          assert (live_q[lock] && !owned_q[lock] && !dut.park_q[lock]);
        end
        if (dut.unpinned_q[lock] && live_q[lock]) begin
          assert (dut.gen_holders.final_q[lock] && (waiters_q[lock] == '0) && !dut.hit_q[lock]);
        end
      end
      if (dut.gen_holders.unpin_held_q) begin
        assert (dut.unpin_lock_q < LOCK_IDX_W'(ENTRIES));
      end
      if (reserve_valid_q) begin
        if (fresh_valid_q) begin
          assert ((fresh_id_q == reserve_id_q) && (fresh_lock_q == reserve_lock_q));
          assert (fresh_kind_q.cls == CL_READ_S);
        end else begin
          assert (waiting_q[reserve_id_q] && (waiter_entry_q[reserve_id_q] == reserve_lock_q));
          assert (waiter_kind_q[reserve_id_q].cls == CL_READ_S);
        end
      end
      if (fresh_valid_q) begin
        assert (live_q[fresh_lock_q] && owned_q[fresh_lock_q] && (waiters_q[fresh_lock_q] == '0));
        assert (!dut.park_q[fresh_lock_q] && !dut.bi_q[fresh_lock_q]);
        assert (!waiting_q[fresh_id_q]);
        assert (dut.tail_q[fresh_lock_q] == RBUF_IDX_W'(fresh_id_q));
        assert (owner_class_q[fresh_lock_q] == fresh_kind_q.cls);
      end
    end
  end

  // SHADOW UPDATE
  logic [ENTRIES-1:0] live_next;
  logic [ENTRIES-1:0] owned_next;
  logic [ENTRIES-1:0][COUNT_W-1:0] waiters_next;
  logic [ENTRIES-1:0][IDS-1:0][ID_W-1:0] order_next;

  always_comb begin
    live_next = live_q & ~freed;
    owned_next = owned_q & ~final_entry;
    waiters_next = waiters_q;
    order_next = order_q;

    for (int port = 0; port < 2; port++) begin
      if (grant[port]) begin
        owned_next[served_lock[port]]   = 1'b1;
        waiters_next[served_lock[port]] = waiters_q[served_lock[port]] - 1'b1;
        for (int place = 0; place < IDS - 1; place++) begin
          order_next[served_lock[port]][place] = order_q[served_lock[port]][place+1];
        end
      end
    end

    if (allocate) begin
      live_next[request_lock] = 1'b1;
      owned_next[request_lock] = 1'b1;
      waiters_next[request_lock] = '0;
    end

    // A new owner that waits becomes its entry's first waiter.
    if (fresh_park) begin
      owned_next[fresh_lock_q] = 1'b0;
      order_next[fresh_lock_q][0] = fresh_id_q;
      waiters_next[fresh_lock_q] = COUNT_W'(1);
    end

    if (append) begin
      for (int place = 0; place < IDS; place++) begin
        if (place == waiters_next[request_lock]) begin
          order_next[request_lock][place] = request_id;
        end
      end
      waiters_next[request_lock] = waiters_next[request_lock] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    valid_past_q <= rst_n ? dut.valid_q : '0;
    if (!rst_n) begin
      live_q <= '0;
      owned_q <= '0;
      waiters_q <= '0;
      waiting_q <= '0;
      ownerless_q <= '0;
    end else begin
      live_q <= live_next;
      owned_q <= owned_next;
      waiters_q <= waiters_next;
      order_q <= order_next;
      for (int lock = 0; lock < ENTRIES; lock++) begin
        if (live_next[lock] && !owned_next[lock] && !parked_next[lock]) begin
          ownerless_q[lock] <= (ownerless_q[lock] == '1) ? ownerless_q[lock]
              : ownerless_q[lock] + 1'b1;
        end else begin
          ownerless_q[lock] <= '0;
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (grant[port]) begin
          waiting_q[served[port]] <= 1'b0;
          for (int id = 0; id < IDS; id++) begin
            if (waiting_q[id] && (waiter_entry_q[id] == served_lock[port])) begin
              handoffs_left_q[id] <= handoffs_left_q[id] - 1'b1;
            end
          end
        end
      end
      if (allocate) begin
        entry_line_q[request_lock] <= request_line;
      end
      if (fresh_park) begin
        waiting_q[fresh_id_q] <= 1'b1;
        waiter_entry_q[fresh_id_q] <= fresh_lock_q;
        waiter_kind_q[fresh_id_q] <= fresh_kind_q;
        handoffs_left_q[fresh_id_q] <= COUNT_W'(1);
      end
      if (append) begin
        waiting_q[request_id] <= 1'b1;
        waiter_entry_q[request_id] <= request_lock;
        waiter_kind_q[request_id] <= request_kind;
        handoffs_left_q[request_id] <= waiters_next[request_lock];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lock = 0; lock < ENTRIES; lock++) begin
      if (bi_done_valid && (bi_done_lock == lock)) begin
        bi_ended_q[lock] <= 1'b1;
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (grant[port]) begin
        owner_class_q[served_lock[port]] <= route[port].kind.cls;
        grant_marked_q[served_lock[port]] <= unresp;
        bi_ended_q[served_lock[port]] <= 1'b0;
      end
    end
    if (fresh_grant) begin
      grant_marked_q[fresh_lock_q] <= unresp;
    end
    if (allocate) begin
      owner_class_q[request_lock] <= request_kind.cls;
      bi_ended_q[request_lock] <= 1'b0;
    end
    if (!rst_n) begin
      bi_ended_q <= '0;
    end
  end

endmodule
