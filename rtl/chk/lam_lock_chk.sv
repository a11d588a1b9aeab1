// Assertions for lam_lock, bound into every instance.
module lam_lock_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter  int unsigned ROWS    = LOCK_ROWS,
    parameter  int unsigned WAYS    = LOCK_WAYS,
    localparam int unsigned ENTRIES = ROWS * WAYS
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [    ENTRIES-1:0]                  valid_q,
    input logic       [    ENTRIES-1:0][LINE_ADDR_W-1:0] line_q,
    input logic       [    ENTRIES-1:0]                  next_valid_q,
    input lam_link_t  [    ENTRIES-1:0]                  next_q,
    input logic                                          intake_lock_valid,
    input logic       [       WAYS-1:0][ LOCK_ROW_W-1:0] intake_lock_rows,
    input logic       [LINE_ADDR_W-1:0]                  intake_lock_line,
    input logic       [ RBUF_IDX_W-1:0]                  intake_lock_rbuf,
    input lam_kind_t                                     intake_lock_kind,
    input logic                                          intake_alloc,
    input logic                                          intake_append,
    input logic       [ LOCK_IDX_W-1:0]                  intake_lock,
    input logic                                          lock_intake_stall,
    input logic       [    ENTRIES-1:0]                  lock_sarb_busy,
    input logic                                          issue_lock_final_valid,
    input logic       [ LOCK_IDX_W-1:0]                  issue_lock_final_lock,
    input logic                                          pipe_lock_final_valid,
    input logic       [ LOCK_IDX_W-1:0]                  pipe_lock_final_lock,
    input logic                                          lock_issue_route_valid,
    input lam_owner_t                                    lock_issue_route,
    input logic                                          lock_release_route_valid,
    input lam_owner_t                                    lock_release_route,
    input logic                                          release_valid,
    input logic       [ LOCK_IDX_W-1:0]                  release_lock,
    input logic                                          release_free,
    input logic       [            2:0]                  release_push,
    input logic       [            2:0][ LOCK_IDX_W-1:0] release_push_lock,
    input logic                                          owner_park,
    input logic                                          intake_lock_owner_valid,
    input logic       [ LOCK_IDX_W-1:0]                  intake_lock_owner_lock,
    input lam_link_t                                     intake_lock_owner_link,
    input logic       [    ENTRIES-1:0]                  park_q,
    input logic       [    ENTRIES-1:0]                  next_wait,
    input logic       [    ENTRIES-1:0]                  hit_q,
    input logic       [    ENTRIES-1:0][SFILT_WAY_W-1:0] way_q,
    input logic       [    ENTRIES-1:0]                  reserve_q,
    input logic       [    ENTRIES-1:0]                  recall_q,
    input logic       [    ENTRIES-1:0][RECALL_IDX_W-1:0] recall_slot_q,
    input logic       [    ENTRIES-1:0]                  bi_q,
    input logic       [    ENTRIES-1:0][  NUM_HOSTS-1:0] holders_q,
    input logic       [  NUM_HOSTS-1:0]                  csr_lock_unresp,
    input logic                                          issue_lock_holder_valid,
    input logic                                          issue_lock_holder_add,
    input logic       [ LOCK_IDX_W-1:0]                  issue_lock_holder_lock,
    input logic       [     HOST_W-1:0]                  issue_lock_holder_host,
    input logic                                          issue_lock_final_evict,
    input logic                                          sfilt_lock_hit,
    input logic       [SFILT_WAY_W-1:0]                  sfilt_lock_way,
    input logic                                          sfilt_lock_recalling,
    input logic       [RECALL_IDX_W-1:0]                 sfilt_lock_recall_slot,
    input logic                                          lock_sfilt_release_valid,
    input logic                                          unpin_go,
    input logic       [ LOCK_IDX_W-1:0]                  unpin_lock_q,
    input logic       [    ENTRIES-1:0]                  unpinned_q,
    input logic                                          append_fresh,
    input logic                                          intake_lock_reserve_done,
    input logic                                          intake_lock_reserve_wait,
    input logic       [ LOCK_IDX_W-1:0]                  intake_lock_reserve_lock,
    input logic                                          sfilt_lock_reserve_done_valid,
    input logic       [ LOCK_IDX_W-1:0]                  sfilt_lock_reserve_done_lock,
    input logic                                          lock_bi_req_valid,
    input logic                                          bi_lock_req_ready,
    input logic       [ LOCK_IDX_W-1:0]                  lock_bi_req_lock,
    input logic       [  NUM_HOSTS-1:0]                  lock_bi_req_hosts,
    input logic       [LINE_ADDR_W-1:0]                  lock_bi_req_line,
    input logic                                          bi_lock_done_valid,
    input logic       [ LOCK_IDX_W-1:0]                  bi_lock_done_lock
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = RBUF_IDX_W + 1;
  localparam int unsigned OWNERLESS_W = $clog2(ENTRIES + 2);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RELEASE QUEUE SHADOW
  // Set while an entry's owner has issued its final slot and the entry has
  // not been freed or handed over.
  logic [ENTRIES-1:0] releasing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releasing_q <= '0;
    end else begin
      if (release_valid) begin
        releasing_q[release_lock] <= 1'b0;
      end
      for (int port = 0; port < 3; port++) begin
        if (release_push[port]) begin
          releasing_q[release_push_lock[port]] <= 1'b1;
        end
      end
    end
  end

  // OWNER AND WAITER SHADOW
  // An entry is owned from a grant to its owner's final slot. Each entry
  // counts the waiters appended to it and the waiters made owner, and each
  // waiter keeps the append count it saw as its ticket. A grant must serve
  // the waiter whose ticket equals the entry's served count, which is FIFO
  // order, and the waiter then leaves after exactly that many handoffs. A
  // new owner that waits at intake 3 becomes the entry's first waiter again,
  // with the ticket just below the served count.
  logic       [     ENTRIES-1:0]                  owned_q;
  logic       [     ENTRIES-1:0][    COUNT_W-1:0] appended_q;
  logic       [     ENTRIES-1:0][    COUNT_W-1:0] served_q;
  logic       [     ENTRIES-1:0][OWNERLESS_W-1:0] ownerless_q;
  logic       [RBUF_ENTRIES-1:0]                  waiting_q;
  logic       [RBUF_ENTRIES-1:0][ LOCK_IDX_W-1:0] waiter_lock_q;
  logic       [RBUF_ENTRIES-1:0][    COUNT_W-1:0] ticket_q;
  lam_kind_t  [RBUF_ENTRIES-1:0]                  waiter_kind_q;

  logic       [             1:0]                  grant;
  lam_owner_t [             1:0]                  route;

  assign grant = {lock_release_route_valid, lock_issue_route_valid};
  assign route = {lock_release_route, lock_issue_route};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      appended_q <= '0;
      served_q <= '0;
      ownerless_q <= '0;
      waiting_q <= '0;
    end else begin
      if (issue_lock_final_valid) begin
        owned_q[issue_lock_final_lock] <= 1'b0;
      end
      if (pipe_lock_final_valid) begin
        owned_q[pipe_lock_final_lock] <= 1'b0;
      end
      for (int port = 0; port < 2; port++) begin
        if (grant[port]) begin
          owned_q[route[port].lock]   <= 1'b1;
          served_q[route[port].lock]  <= served_q[route[port].lock] + 1'b1;
          waiting_q[route[port].rbuf] <= 1'b0;
        end
      end
      if (intake_alloc) begin
        owned_q[intake_lock] <= 1'b1;
      end
      if (owner_park) begin
        owned_q[intake_lock_owner_lock] <= 1'b0;
        served_q[intake_lock_owner_lock] <= served_q[intake_lock_owner_lock] - 1'b1;
        waiting_q[intake_lock_owner_link.rbuf] <= 1'b1;
      end
      if (intake_append) begin
        appended_q[intake_lock] <= appended_q[intake_lock] + 1'b1;
        waiting_q[intake_lock_rbuf] <= 1'b1;
      end
      for (int lock = 0; lock < ENTRIES; lock++) begin
        if (valid_q[lock] && !owned_q[lock] && !park_q[lock]) begin
          ownerless_q[lock] <= (ownerless_q[lock] == '1) ? ownerless_q[lock]
              : ownerless_q[lock] + 1'b1;
        end else begin
          ownerless_q[lock] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (owner_park) begin
      waiter_lock_q[intake_lock_owner_link.rbuf] <= intake_lock_owner_lock;
      ticket_q[intake_lock_owner_link.rbuf] <= served_q[intake_lock_owner_lock] - 1'b1;
      waiter_kind_q[intake_lock_owner_link.rbuf] <= intake_lock_owner_link.kind;
    end
    if (intake_append) begin
      waiter_lock_q[intake_lock_rbuf] <= intake_lock;
      ticket_q[intake_lock_rbuf] <= appended_q[intake_lock];
      waiter_kind_q[intake_lock_rbuf] <= intake_lock_kind;
    end
  end

  // OWNER CLASS SHADOW
  // The class of each entry's owner and the hosts marked when it was
  // granted. An entry allocated in the cycle before has its owner at
  // intake 3, where it may still be made to wait.
  lam_class_e [ENTRIES-1:0]                  owner_class_q;
  logic       [ENTRIES-1:0][  NUM_HOSTS-1:0] grant_marked_q;
  logic       [ENTRIES-1:0]                  fresh_q;
  logic                                      fresh_grant;

  assign fresh_grant = intake_lock_owner_valid && !owner_park;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= '0;
      if (intake_alloc) begin
        fresh_q[intake_lock] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (grant[port]) begin
        owner_class_q[route[port].lock]  <= route[port].kind.cls;
        grant_marked_q[route[port].lock] <= csr_lock_unresp;
      end
    end
    if (fresh_grant) begin
      grant_marked_q[intake_lock_owner_lock] <= csr_lock_unresp;
    end
    if (intake_alloc) begin
      owner_class_q[intake_lock] <= intake_lock_kind.cls;
    end
  end

  // ENVIRONMENT
  // The formal proof takes these as assumptions, so the tests check them.
  fresh_waiter_m :
  assume property (intake_lock_valid |-> !waiting_q[intake_lock_rbuf]);

  final_from_owner_m :
  assume property (issue_lock_final_valid |-> owned_q[issue_lock_final_lock]);

  write_final_from_owner_m :
  assume property (pipe_lock_final_valid |-> owned_q[pipe_lock_final_lock]);

  // An allocation's owner is at intake 3 in the next cycle, where it has
  // issued nothing and its request-buffer entry is not presented again.
  fresh_owner_m :
  assume property (intake_lock_owner_valid == (fresh_q != '0));

  fresh_owner_lock_m :
  assume property (intake_lock_owner_valid |-> fresh_q[intake_lock_owner_lock]);

  fresh_owner_entry_m :
  assume property (intake_lock_valid && intake_lock_owner_valid |->
      intake_lock_rbuf != intake_lock_owner_link.rbuf);

  fresh_owner_silent_m :
  assume property (!(issue_lock_final_valid && fresh_q[issue_lock_final_lock])
      && !(pipe_lock_final_valid && fresh_q[pipe_lock_final_lock])
      && !(issue_lock_holder_valid && fresh_q[issue_lock_holder_lock]));

  // Only a READ_S owner adds its host to the holders, and only an EVICT
  // owner removes one.
  holder_from_owner_m :
  assume property (issue_lock_holder_valid |-> owned_q[issue_lock_holder_lock]
      && (owner_class_q[issue_lock_holder_lock] == (issue_lock_holder_add ? CL_READ_S : CL_EVICT)));

  // An EVICT removes its host at its own final slot at D0, and the kind of
  // a final slot is known ahead of the slot choice.
  evict_at_final_m :
  assume property (issue_lock_holder_valid && !issue_lock_holder_add |->
      issue_lock_final_valid && (issue_lock_final_lock == issue_lock_holder_lock));

  final_evict_kind_m :
  assume property (issue_lock_final_valid |->
      (issue_lock_final_evict == (issue_lock_holder_valid && !issue_lock_holder_add)));

  // CANDIDATES
  // Entry row * WAYS + w is the candidate of way w at that row. The row
  // hash is checked at the package's size only, against a second form of it
  // in which way w evaluates the chunks as a polynomial at alpha^w by
  // Horner's rule, with a general GF(16) multiply.
  localparam bit PACKAGE_SIZE = (ROWS == LOCK_ROWS) && (WAYS == LOCK_WAYS);

  function automatic logic [LOCK_ROW_W-1:0] gf16_multiply(logic [LOCK_ROW_W-1:0] left,
                                                          logic [LOCK_ROW_W-1:0] right);
    logic [LOCK_ROW_W-1:0] product;
    product = '0;
    for (int bit_index = LOCK_ROW_W - 1; bit_index >= 0; bit_index--) begin
      product = {product[2:0], 1'b0} ^ (product[3] ? 4'b0011 : 4'b0000);
      if (right[bit_index]) begin
        product ^= left;
      end
    end
    return product;
  endfunction

  function automatic lam_lock_rows_t reference_rows(logic [LINE_ADDR_W-1:0] line);
    lam_lock_rows_t rows;
    logic [LOCK_ROW_W-1:0] point;
    logic [LOCK_ROW_W-1:0] chunk;
    point = 4'b0001;
    for (int way = 0; way < LOCK_WAYS; way++) begin
      rows[way] = '0;
      for (int chunk_index = LOCK_CHUNKS - 1; chunk_index >= 0; chunk_index--) begin
        chunk = '0;
        for (int bit_index = 0; bit_index < LOCK_ROW_W; bit_index++) begin
          if (1 + LOCK_ROW_W * chunk_index + bit_index < LINE_ADDR_W) begin
            chunk[bit_index] = line[1+LOCK_ROW_W*chunk_index+bit_index];
          end
        end
        rows[way] = gf16_multiply(rows[way], point) ^ chunk;
      end
      point = gf16_multiply(point, 4'b0010);
    end
    return rows;
  endfunction

  function automatic logic [LOCK_IDX_W-1:0] candidate_of(logic [LOCK_ROW_W-1:0] row, int way);
    return LOCK_IDX_W'(row * WAYS + way);
  endfunction

  logic [WAYS-1:0] intake_way_busy;  // valid and not freed in this cycle
  logic [WAYS-1:0] intake_way_is;  // intake_lock is this way's candidate
  logic [WAYS-1:0] lowest_free_way;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      intake_way_busy[way] = valid_q[candidate_of(intake_lock_rows[way], way)] &&
          !(release_free && (release_lock == candidate_of(intake_lock_rows[way], way)));
      intake_way_is[way] = (intake_lock == candidate_of(intake_lock_rows[way], way));
    end
    lowest_free_way = ~intake_way_busy & (intake_way_busy + 1'b1);
  end

  // AT MOST ONE ENTRY PER LINE
  // With every entry at a candidate of its line, two entries of one line
  // would sit in two ways at that line's rows.
  if (PACKAGE_SIZE) begin : gen_unique
    lam_lock_rows_t [ENTRIES-1:0] entry_rows;

    for (genvar lock = 0; lock < ENTRIES; lock++) begin : gen_hashed
      assign entry_rows[lock] = lock_rows_of(line_q[lock]);

      hashed_row_a :
      assert property (valid_q[lock] |-> (entry_rows[lock][lock%WAYS] == LOCK_ROW_W'(lock / WAYS)));

      for (genvar way = 0; way < WAYS; way++) begin : gen_way
        if (way != lock % WAYS) begin : gen_other
          logic [LOCK_IDX_W-1:0] other;

          assign other = candidate_of(entry_rows[lock][way], way);

          one_entry_per_line_a :
          assert property (!(valid_q[lock] && valid_q[other] && (line_q[other] == line_q[lock])));
        end
      end
    end
  end else begin : gen_unique_all
    for (genvar first = 0; first < ENTRIES; first++) begin : gen_first
      for (genvar second = first + 1; second < ENTRIES; second++) begin : gen_second
        one_entry_per_line_a :
        assert property (!(valid_q[first] && valid_q[second] && (line_q[first] == line_q[second])));
      end
    end
  end

  for (genvar lock = 0; lock < ENTRIES; lock++) begin : gen_entry
    waiter_needs_entry_a :
    assert property (next_valid_q[lock] |-> valid_q[lock]);

    // NOTHING LOST
    waiters_counted_a :
    assert property (valid_q[lock] |-> next_valid_q[lock] == (appended_q[lock] != served_q[lock]));

    // PROGRESS
    // Each ownerless entry that does not wait is in the release queue once,
    // and the queue pops every cycle.
    release_bound_a :
    assert property (ownerless_q[lock] <= OWNERLESS_W'(ENTRIES));

    // HOLDER STATE
    // A parked entry has a next owner and no owner. A reservation or a wait
    // never outlives the entry.
    park_has_waiter_a :
    assert property (park_q[lock] |-> valid_q[lock] && next_valid_q[lock] && !owned_q[lock]);

    park_not_releasing_a :
    assert property (park_q[lock] |-> !releasing_q[lock]);

    wait_needs_entry_a :
    assert property (reserve_q[lock] || recall_q[lock] || bi_q[lock] |-> valid_q[lock]);

    // No holder, BI wait or recall wait appears while an owner that changes
    // the line holds the entry. A host marked at the grant may stay in the
    // mask, and counts again only if its mark is cleared.
    changing_owner_clear_a :
    assert property (owned_q[lock] && !fresh_q[lock] && changes_class(owner_class_q[lock]) |->
        !bi_q[lock] && !recall_q[lock] && ((holders_q[lock] & ~grant_marked_q[lock]) == '0));
  end

  // CHANGING GRANTS
  // An owner that changes the line goes ahead, at intake 3 or at either
  // handoff port, only while its entry has no live holder, no host added in
  // that cycle, no BI wait and no recall wait. The host of an EVICT at D0
  // leaves the mask in that cycle, and does not count.
  logic [2:0] change_grant;
  logic [2:0][LOCK_IDX_W-1:0] change_grant_lock;
  logic [NUM_HOSTS-1:0] evicted_host;

  assign evicted_host = (issue_lock_holder_valid && !issue_lock_holder_add)
      ? (NUM_HOSTS'(1) << issue_lock_holder_host) : '0;

  assign change_grant[0] = fresh_grant && changes_class(intake_lock_owner_link.kind.cls);
  assign change_grant_lock[0] = intake_lock_owner_lock;
  assign change_grant[1] = lock_issue_route_valid && changes_class(lock_issue_route.kind.cls);
  assign change_grant_lock[1] = lock_issue_route.lock;
  assign change_grant[2] = lock_release_route_valid && changes_class(lock_release_route.kind.cls);
  assign change_grant_lock[2] = lock_release_route.lock;

  for (genvar path = 0; path < 3; path++) begin : gen_change_grant
    change_grant_clear_a :
    assert property (change_grant[path] |->
        ((holders_q[change_grant_lock[path]] & ~csr_lock_unresp
          & ~((issue_lock_holder_lock == change_grant_lock[path]) ? evicted_host : '0)) == '0)
        && !bi_q[change_grant_lock[path]] && !recall_q[change_grant_lock[path]]
        && !(issue_lock_holder_valid && issue_lock_holder_add
             && (issue_lock_holder_lock == change_grant_lock[path])));
  end

  // FREE
  free_without_wait_a :
  assert property (release_free |-> !reserve_q[release_lock] && !recall_q[release_lock]
      && !bi_q[release_lock] && !park_q[release_lock]);

  // A mask goes back to the filter at a free, or earlier from an entry in
  // the release queue with no owner and no waiter, once. Such an entry has
  // no way until a request is appended to it.
  free_writes_back_a :
  assert property (lock_sfilt_release_valid |-> unpin_go
      ? (releasing_q[unpin_lock_q] && !owned_q[unpin_lock_q] && !next_valid_q[unpin_lock_q]
         && hit_q[unpin_lock_q] && !(release_valid && (release_lock == unpin_lock_q)))
      : (release_free && hit_q[release_lock] && !unpinned_q[release_lock]));

  for (genvar lock = 0; lock < ENTRIES; lock++) begin : gen_unpinned
    unpinned_waits_free_a :
    assert property (unpinned_q[lock] && valid_q[lock] |->
        releasing_q[lock] && !owned_q[lock] && !next_valid_q[lock] && !hit_q[lock]);
  end

  // FILTER WAY
  // A lookup of a locked line with a way finds the line in that way, and in
  // no Recalling way. A request appended to an entry whose mask went back
  // takes the lookup as it is.
  hit_way_holds_line_a :
  assert property (intake_append && !append_fresh && hit_q[intake_lock] |->
      sfilt_lock_hit && (sfilt_lock_way == way_q[intake_lock]) && !sfilt_lock_recalling);

  recalling_line_waits_a :
  assert property (intake_append && !append_fresh && sfilt_lock_recalling |-> recall_q[intake_lock]
      && (recall_slot_q[intake_lock] == sfilt_lock_recall_slot));

  // RESERVATIONS AND BIS
  reserve_once_a :
  assert property (intake_lock_reserve_done || intake_lock_reserve_wait |->
      valid_q[intake_lock_reserve_lock] && !hit_q[intake_lock_reserve_lock]
      && !reserve_q[intake_lock_reserve_lock]);

  reserve_done_expected_a :
  assert property (sfilt_lock_reserve_done_valid |->
      valid_q[sfilt_lock_reserve_done_lock] && reserve_q[sfilt_lock_reserve_done_lock]);

  bi_request_parked_a :
  assert property (lock_bi_req_valid |->
      park_q[lock_bi_req_lock] && !bi_q[lock_bi_req_lock] && (lock_bi_req_hosts != '0));

  // A BI request is for the line of an entry whose oldest waiter changes it,
  // and names exactly the entry's live holders.
  bi_request_holders_a :
  assert property (lock_bi_req_valid |-> !owned_q[lock_bi_req_lock]
      && !recall_q[lock_bi_req_lock]
      && waiting_q[next_q[lock_bi_req_lock].rbuf]
      && (waiter_lock_q[next_q[lock_bi_req_lock].rbuf] == lock_bi_req_lock)
      && changes_class(waiter_kind_q[next_q[lock_bi_req_lock].rbuf].cls)
      && (lock_bi_req_hosts == (holders_q[lock_bi_req_lock] & ~csr_lock_unresp))
      && (lock_bi_req_line == line_q[lock_bi_req_lock]));

  bi_done_expected_a :
  assert property (bi_lock_done_valid |-> park_q[bi_lock_done_lock] && (bi_q[bi_lock_done_lock]
      || (lock_bi_req_valid && bi_lock_req_ready && (lock_bi_req_lock == bi_lock_done_lock))));

  // HOLDER UPDATES
  // A READ_S is granted only with a filter way and an unmarked host. An
  // EVICT takes exactly its own host out of the mask, and a BI done empties
  // it, as marked hosts are dropped from the mask at every update.
  grant_needs_way_a :
  assert property (issue_lock_holder_valid && issue_lock_holder_add |->
      hit_q[issue_lock_holder_lock] && !csr_lock_unresp[issue_lock_holder_host]);

  // The mask before the EVICT is sampled through a plain signal, because
  // the coverage simulator rejects a variable select inside $past.
  logic [NUM_HOSTS-1:0] holder_lock_mask;

  assign holder_lock_mask = holders_q[issue_lock_holder_lock];

  evict_removes_host_a :
  assert property (issue_lock_holder_valid && !issue_lock_holder_add |=>
      holders_q[$past(issue_lock_holder_lock)] == ($past(holder_lock_mask)
          & ~$past(csr_lock_unresp) & ~(NUM_HOSTS'(1) << $past(issue_lock_holder_host))));

  bi_done_clears_mask_a :
  assert property (bi_lock_done_valid |=> holders_q[$past(bi_lock_done_lock)] == '0);

  // PARKED ENTRY PROGRESS
  // A parked entry that must ask for BIs is taken within ENTRIES - 1
  // cycles in which the tracker is ready, and one whose wait has ended goes
  // back to the release queue within ENTRIES - 1 cycles. Its wait has ended
  // in the cycle after its BIs are done. Each count restarts when the entry
  // stops asking.
  logic [ENTRIES-1:0][OWNERLESS_W-1:0] ask_wait_q;
  logic [ENTRIES-1:0][OWNERLESS_W-1:0] wake_wait_q;
  logic [ENTRIES-1:0] bi_ask;
  logic [ENTRIES-1:0] bi_asked;
  logic [ENTRIES-1:0] wake;
  logic [ENTRIES-1:0] woken;

  always_comb begin
    for (int lock = 0; lock < ENTRIES; lock++) begin
      bi_ask[lock] = park_q[lock] && !bi_q[lock] && !recall_q[lock]
          && changes_class(next_q[lock].kind.cls) && ((holders_q[lock] & ~csr_lock_unresp) != '0);
      bi_asked[lock] = lock_bi_req_valid && bi_lock_req_ready
          && (lock_bi_req_lock == LOCK_IDX_W'(lock));
      wake[lock] = park_q[lock] && !next_wait[lock];
      woken[lock] = release_push[2] && (release_push_lock[2] == LOCK_IDX_W'(lock));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_wait_q  <= '0;
      wake_wait_q <= '0;
    end else begin
      for (int lock = 0; lock < ENTRIES; lock++) begin
        if (!bi_ask[lock] || bi_asked[lock]) begin
          ask_wait_q[lock] <= '0;
        end else if (bi_lock_req_ready && (ask_wait_q[lock] != '1)) begin
          ask_wait_q[lock] <= ask_wait_q[lock] + 1'b1;
        end
        if (!wake[lock] || woken[lock]) begin
          wake_wait_q[lock] <= '0;
        end else if (wake_wait_q[lock] != '1) begin
          wake_wait_q[lock] <= wake_wait_q[lock] + 1'b1;
        end
      end
    end
  end

  for (genvar lock = 0; lock < ENTRIES; lock++) begin : gen_progress
    bi_ask_bound_a :
    assert property (ask_wait_q[lock] <= OWNERLESS_W'(ENTRIES - 1));

    wake_bound_a :
    assert property (wake_wait_q[lock] <= OWNERLESS_W'(ENTRIES - 1));
  end

  bi_done_ends_wait_a :
  assert property (bi_lock_done_valid |=> !park_q[$past(bi_lock_done_lock)]
      || !next_wait[$past(bi_lock_done_lock)]);

  // ALLOCATE, APPEND AND STALL
  alloc_free_way_a :
  assert property (intake_alloc |->
      !valid_q[intake_lock] || (release_free && (release_lock == intake_lock)));

  alloc_unowned_a :
  assert property (intake_alloc |->
      !owned_q[intake_lock] && (appended_q[intake_lock] == served_q[intake_lock]));

  append_live_entry_a :
  assert property (intake_append |->
      valid_q[intake_lock] && !(release_free && (release_lock == intake_lock)));

  alloc_or_append_a :
  assert property (intake_lock_valid |-> $onehot({intake_alloc, intake_append, lock_intake_stall}));

  if (PACKAGE_SIZE) begin : gen_intake_hash
    intake_rows_a :
    assert property (intake_lock_valid |-> (intake_lock_rows == reference_rows(intake_lock_line)));
  end

  append_candidate_a :
  assert property (intake_append |-> (intake_way_is & intake_way_busy) != '0);

  alloc_lowest_free_way_a :
  assert property (intake_alloc |-> (lowest_free_way != '0) && (intake_way_is == lowest_free_way));

  stall_all_candidates_busy_a :
  assert property (lock_intake_stall |-> (intake_way_busy == '1));

  // OCCUPANCY MAP
  occupancy_map_a :
  assert property (lock_sarb_busy == $past(valid_q));

  // FINAL SLOTS AND RELEASE
  final_live_entry_a :
  assert property (issue_lock_final_valid |->
      valid_q[issue_lock_final_lock] && !releasing_q[issue_lock_final_lock]);

  write_final_live_entry_a :
  assert property (pipe_lock_final_valid |->
      valid_q[pipe_lock_final_lock] && !releasing_q[pipe_lock_final_lock]);

  two_finals_apart_a :
  assert property (issue_lock_final_valid && pipe_lock_final_valid |->
      issue_lock_final_lock != pipe_lock_final_lock);

  release_live_entry_a :
  assert property (release_valid |-> valid_q[release_lock] && releasing_q[release_lock]);

  release_not_final_a :
  assert property (release_valid && issue_lock_final_valid |->
      release_lock != issue_lock_final_lock);

  // OWNERLESS FREE
  ownerless_free_a :
  assert property (release_free |->
      !owned_q[release_lock] && (appended_q[release_lock] == served_q[release_lock]));

  // GRANTS
  // A grant serves the oldest waiter of its entry, once, and only after the
  // previous owner's final slot. A handoff at D0 goes with that entry's own
  // final slot.
  for (genvar port = 0; port < 2; port++) begin : gen_grant
    grant_waiter_a :
    assert property (grant[port] |->
        waiting_q[route[port].rbuf] && (waiter_lock_q[route[port].rbuf] == route[port].lock));

    grant_oldest_a :
    assert property (grant[port] |-> ticket_q[route[port].rbuf] == served_q[route[port].lock]);

    grant_kind_a :
    assert property (grant[port] |-> route[port].kind == waiter_kind_q[route[port].rbuf]);

    grant_live_entry_a :
    assert property (grant[port] |-> valid_q[route[port].lock] && next_valid_q[route[port].lock]);
  end

  issue_grant_own_final_a :
  assert property (lock_issue_route_valid |->
      issue_lock_final_valid && (lock_issue_route.lock == issue_lock_final_lock));

  release_grant_unowned_a :
  assert property (lock_release_route_valid |-> !owned_q[lock_release_route.lock]);

  grants_apart_a :
  assert property (grant == 2'b11 |-> lock_issue_route.lock != lock_release_route.lock);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {valid_q, next_valid_q, lock_intake_stall, intake_alloc, intake_append, release_valid, grant}
  ));

endmodule

bind lam_lock lam_lock_chk #(
    .ROWS(ROWS),
    .WAYS(WAYS)
) lock_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .valid_q                 (valid_q),
    .line_q                  (line_q),
    .next_valid_q            (next_valid_q),
    .next_q                  (next_q),
    .intake_lock_valid       (intake_lock_valid),
    .intake_lock_rows        (intake_lock_rows),
    .intake_lock_line        (intake_lock_line),
    .intake_lock_rbuf        (intake_lock_rbuf),
    .intake_lock_kind        (intake_lock_kind),
    .intake_alloc            (intake_alloc),
    .intake_append           (intake_append),
    .intake_lock             (intake_lock),
    .lock_intake_stall       (lock_intake_stall),
    .lock_sarb_busy          (lock_sarb_busy),
    .issue_lock_final_valid  (issue_lock_final_valid),
    .issue_lock_final_lock   (issue_lock_final_lock),
    .pipe_lock_final_valid   (pipe_lock_final_valid),
    .pipe_lock_final_lock    (pipe_lock_final_lock),
    .lock_issue_route_valid  (lock_issue_route_valid),
    .lock_issue_route        (lock_issue_route),
    .lock_release_route_valid(lock_release_route_valid),
    .lock_release_route      (lock_release_route),
    .release_valid           (release_valid),
    .release_lock            (release_lock),
    .release_free            (release_free),
    .release_push            (release_push),
    .release_push_lock       (release_push_lock),
    .owner_park              (owner_park),
    .intake_lock_owner_valid (intake_lock_owner_valid),
    .intake_lock_owner_lock  (intake_lock_owner_lock),
    .intake_lock_owner_link  (intake_lock_owner_link),
    .park_q                  (park_q),
    .next_wait               (next_wait),
    .hit_q                   (hit_q),
    .way_q                   (way_q),
    .reserve_q               (reserve_q),
    .recall_q                (recall_q),
    .recall_slot_q           (recall_slot_q),
    .bi_q                    (bi_q),
    .holders_q               (holders_q),
    .csr_lock_unresp         (csr_lock_unresp),
    .issue_lock_holder_valid (issue_lock_holder_valid),
    .issue_lock_holder_add   (issue_lock_holder_add),
    .issue_lock_holder_lock  (issue_lock_holder_lock),
    .issue_lock_holder_host  (issue_lock_holder_host),
    .issue_lock_final_evict  (issue_lock_final_evict),
    .sfilt_lock_hit          (sfilt_lock_hit),
    .sfilt_lock_way          (sfilt_lock_way),
    .sfilt_lock_recalling    (sfilt_lock_recalling),
    .sfilt_lock_recall_slot  (sfilt_lock_recall_slot),
    .lock_sfilt_release_valid(lock_sfilt_release_valid),
    .unpin_go                (unpin_go),
    .unpin_lock_q            (unpin_lock_q),
    .unpinned_q              (unpinned_q),
    .append_fresh            (append_fresh),
    .intake_lock_reserve_done(intake_lock_reserve_done),
    .intake_lock_reserve_wait(intake_lock_reserve_wait),
    .intake_lock_reserve_lock(intake_lock_reserve_lock),
    .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
    .sfilt_lock_reserve_done_lock(sfilt_lock_reserve_done_lock),
    .lock_bi_req_valid       (lock_bi_req_valid),
    .bi_lock_req_ready       (bi_lock_req_ready),
    .lock_bi_req_lock        (lock_bi_req_lock),
    .lock_bi_req_hosts       (lock_bi_req_hosts),
    .lock_bi_req_line        (lock_bi_req_line),
    .bi_lock_done_valid      (bi_lock_done_valid),
    .bi_lock_done_lock       (bi_lock_done_lock)
);
