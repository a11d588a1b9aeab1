// Unit testbench of lam_sfilt against a reference model of the snoop filter.
module tb_sfilt;
  import lam_pkg::*;

`ifdef SFILT_TB_SETS
  localparam int unsigned SETS = `SFILT_TB_SETS;
`else
  localparam int unsigned SETS = SFILT_SETS;
`endif
  localparam int unsigned WAYS = SFILT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - 1 - SET_W;
  localparam int unsigned POOL_SETS = 4;
  localparam int unsigned POOL_TAGS = 12;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [EXTENT_W-1:0] FIRST_EXTENT = 13'h0a5;

  typedef enum {
    ENTRY_HIT,
    ENTRY_WAIT
  } entry_kind_e;

  typedef struct {
    entry_kind_e            kind;
    logic [SFILT_WAY_W-1:0] way;
    logic [NUM_HOSTS-1:0]   holders;
    int unsigned            lock;
    longint unsigned        since;
  } entry_t;

  typedef struct {
    logic                   busy;
    logic                   walk;
    logic                   offered;
    logic                   done;
    logic [SET_W-1:0]       set;
    logic [SFILT_WAY_W-1:0] way;
    logic [TAG_BITS-1:0]    victim_tag;
    logic [TAG_BITS-1:0]    new_tag;
    logic [NUM_HOSTS-1:0]   hosts;
    int unsigned            lock;
  } slot_model_t;

  typedef struct {
    logic [RECALL_IDX_W-1:0] slot;
    longint unsigned         due;
  } tracker_item_t;

  typedef struct {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            lock;
    logic [WAYS-1:0]        candidate;
    logic [WAYS-1:0]        pool;
    logic                   slots_full;
    logic                   room;
    logic [NUM_HOSTS-1:0]   unresp;
  } reserve_check_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // DUT PORTS
  logic intake_sfilt_lookup_valid;
  logic [LINE_ADDR_W-1:0] intake_sfilt_lookup_line;
  logic sfilt_intake_hit;
  logic [SFILT_WAY_W-1:0] sfilt_intake_way;
  logic [NUM_HOSTS-1:0] sfilt_intake_holders;
  logic sfilt_intake_recalling;
  logic [RECALL_IDX_W-1:0] sfilt_intake_recall_slot;
  logic intake_sfilt_pin_valid;
  logic [SFILT_WAY_W-1:0] intake_sfilt_pin_way;
  logic intake_sfilt_reserve_valid;
  logic [LOCK_IDX_W-1:0] intake_sfilt_reserve_lock;
  logic sfilt_intake_reserve_done;
  logic sfilt_intake_reserve_wait;
  logic [SFILT_WAY_W-1:0] sfilt_intake_reserve_way;
  logic [RECALL_IDX_W-1:0] sfilt_intake_reserve_slot;
  logic lock_sfilt_release_valid;
  logic [LINE_ADDR_W-1:0] lock_sfilt_release_line;
  logic [SFILT_WAY_W-1:0] lock_sfilt_release_way;
  logic [NUM_HOSTS-1:0] lock_sfilt_release_holders;
  logic sfilt_bi_recall_valid;
  logic [RECALL_IDX_W-1:0] sfilt_bi_recall_slot;
  logic [LINE_ADDR_W-1:0] sfilt_bi_recall_line;
  logic [NUM_HOSTS-1:0] sfilt_bi_recall_hosts;
  logic bi_sfilt_recall_ready;
  logic bi_sfilt_recall_done_valid;
  logic [RECALL_IDX_W-1:0] bi_sfilt_recall_done_slot;
  logic sfilt_lock_recall_done_valid;
  logic [RECALL_IDX_W-1:0] sfilt_lock_recall_done_slot;
  logic sfilt_lock_reserve_done_valid;
  logic [LOCK_IDX_W-1:0] sfilt_lock_reserve_done_lock;
  logic [SFILT_WAY_W-1:0] sfilt_lock_reserve_done_way;
  logic [NUM_HOSTS-1:0] csr_sfilt_unresp;
  logic xtbl_sfilt_walk_valid;
  logic [EXTENT_W-1:0] xtbl_sfilt_walk_extent;
  logic [NUM_HOSTS-1:0] xtbl_sfilt_walk_hosts;
  logic sfilt_intake_walk_hold;
  logic sfilt_xtbl_walk_done;
  logic sfilt_evt_recall;

  always #5 clk = !clk;

  lam_sfilt #(
      .SETS    (SETS),
      .SLICE_ID(0)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .intake_sfilt_lookup_valid    (intake_sfilt_lookup_valid),
      .intake_sfilt_lookup_line     (intake_sfilt_lookup_line),
      .sfilt_intake_hit             (sfilt_intake_hit),
      .sfilt_intake_way             (sfilt_intake_way),
      .sfilt_intake_holders         (sfilt_intake_holders),
      .sfilt_intake_recalling       (sfilt_intake_recalling),
      .sfilt_intake_recall_slot     (sfilt_intake_recall_slot),
      .intake_sfilt_pin_valid       (intake_sfilt_pin_valid),
      .intake_sfilt_pin_way         (intake_sfilt_pin_way),
      .intake_sfilt_reserve_valid   (intake_sfilt_reserve_valid),
      .intake_sfilt_reserve_lock    (intake_sfilt_reserve_lock),
      .sfilt_intake_reserve_done    (sfilt_intake_reserve_done),
      .sfilt_intake_reserve_wait    (sfilt_intake_reserve_wait),
      .sfilt_intake_reserve_way     (sfilt_intake_reserve_way),
      .sfilt_intake_reserve_slot    (sfilt_intake_reserve_slot),
      .lock_sfilt_release_valid     (lock_sfilt_release_valid),
      .lock_sfilt_release_line      (lock_sfilt_release_line),
      .lock_sfilt_release_way       (lock_sfilt_release_way),
      .lock_sfilt_release_holders   (lock_sfilt_release_holders),
      .sfilt_bi_recall_valid        (sfilt_bi_recall_valid),
      .sfilt_bi_recall_slot         (sfilt_bi_recall_slot),
      .sfilt_bi_recall_line         (sfilt_bi_recall_line),
      .sfilt_bi_recall_hosts        (sfilt_bi_recall_hosts),
      .bi_sfilt_recall_ready        (bi_sfilt_recall_ready),
      .bi_sfilt_recall_done_valid   (bi_sfilt_recall_done_valid),
      .bi_sfilt_recall_done_slot    (bi_sfilt_recall_done_slot),
      .sfilt_lock_recall_done_valid (sfilt_lock_recall_done_valid),
      .sfilt_lock_recall_done_slot  (sfilt_lock_recall_done_slot),
      .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
      .sfilt_lock_reserve_done_lock (sfilt_lock_reserve_done_lock),
      .sfilt_lock_reserve_done_way  (sfilt_lock_reserve_done_way),
      .csr_sfilt_unresp             (csr_sfilt_unresp),
      .xtbl_sfilt_walk_valid        (xtbl_sfilt_walk_valid),
      .xtbl_sfilt_walk_extent       (xtbl_sfilt_walk_extent),
      .xtbl_sfilt_walk_hosts        (xtbl_sfilt_walk_hosts),
      .sfilt_intake_walk_hold       (sfilt_intake_walk_hold),
      .sfilt_xtbl_walk_done         (sfilt_xtbl_walk_done),
      .sfilt_evt_recall             (sfilt_evt_recall)
  );

  // REFERENCE MODEL
  logic m_valid[SETS][WAYS];
  logic m_pinned[SETS][WAYS];
  logic m_recalling[SETS][WAYS];
  logic [TAG_BITS-1:0] m_tag[SETS][WAYS];
  logic [NUM_HOSTS-1:0] m_holders[SETS][WAYS];
  slot_model_t m_slot[RECALL_SLOTS];
  entry_t entries[logic [LINE_ADDR_W-1:0]];
  logic lock_used[LOCK_ENTRIES];
  tracker_item_t tracker[$];

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  int unsigned traffic_cycles = 60000;
  int unsigned lookup_percent = 70;
  int unsigned release_percent = 25;
  int unsigned long_recall_percent = 5;
  int unsigned walks_wanted = 24;
  int unsigned walk_release_percent = 3;

  int unsigned counts[string];

  // Intake 2 and walk state of the bench.
  logic l2_valid;
  logic [LINE_ADDR_W-1:0] l2_line;
  reserve_check_t reserve_check;
  logic released_now;
  logic [SET_W-1:0] released_set;
  logic [SFILT_WAY_W-1:0] released_way;
  logic ended_now;
  logic [SET_W-1:0] ended_set;
  logic [SFILT_WAY_W-1:0] ended_way;
  logic draining;
  longint unsigned drain_since;
  logic walking;
  logic ending;
  int unsigned walks_done = 0;
  logic [LINE_ADDR_W-1:0] sweep[$];  // looked up after a walk, with no allocation
  logic lookup_sweep;
  logic l2_sweep;

  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_W-1:0] line);
    return line[SET_W:1];
  endfunction

  function automatic logic [TAG_BITS-1:0] tag_of(logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:SET_W+1];
  endfunction

  function automatic logic [EXTENT_W-1:0] extent_of_tag(logic [TAG_BITS-1:0] tag);
    return tag[TAG_BITS-1-:EXTENT_W];
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] pool_line(int unsigned set_index,
                                                       int unsigned tag_index);
    logic [TAG_BITS-1:0] tag;
    logic [SET_W-1:0] set;
    tag = '0;
    tag[TAG_BITS-1-:EXTENT_W] = FIRST_EXTENT + EXTENT_W'(tag_index % 2);
    tag[7:0] = 8'(tag_index);
    set = SET_W'(3 + set_index + 10 * (set_index / 3));
    return {tag, set, 1'b0};
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] random_line();
    return pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int free_lock();
    for (int lock = 0; lock < LOCK_ENTRIES; lock++) begin
      if (!lock_used[lock]) begin
        return lock;
      end
    end
    return -1;
  endfunction

  // Recall end reported by the unit in this cycle.
  task automatic model_recall_end();
    logic [RECALL_IDX_W-1:0] slot;
    ended_now = 1'b0;
    if (sfilt_lock_recall_done_valid !== 1'b1) begin
      if (sfilt_lock_reserve_done_valid !== 1'b0) begin
        fail("reservation end without a recall end");
      end
      return;
    end
    slot = sfilt_lock_recall_done_slot;
    checks++;
    if (!m_slot[slot].busy) begin
      // A walk recall whose removed hosts are all marked sends no BI.
      if (!walking || sfilt_lock_reserve_done_valid) begin
        fail($sformatf("recall end of idle slot %0d", slot));
      end
      return;
    end
    if (!m_slot[slot].done) begin
      fail($sformatf("slot %0d ends before the tracker reported it", slot));
    end
    ended_now = 1'b1;
    ended_set = m_slot[slot].set;
    ended_way = m_slot[slot].way;
    if (m_slot[slot].walk) begin
      if (sfilt_lock_reserve_done_valid) begin
        fail("walk recall reported as a reservation");
      end
    end else begin
      logic [LINE_ADDR_W-1:0] line;
      line = {m_slot[slot].new_tag, m_slot[slot].set, 1'b0};
      if (!sfilt_lock_reserve_done_valid || (sfilt_lock_reserve_done_lock != m_slot[slot].lock)
          || (sfilt_lock_reserve_done_way != m_slot[slot].way)) begin
        fail($sformatf(
             "reservation end of slot %0d: lock %0d way %0d",
             slot,
             sfilt_lock_reserve_done_lock,
             sfilt_lock_reserve_done_way
             ));
      end
      m_recalling[ended_set][ended_way] = 1'b0;
      m_valid[ended_set][ended_way] = 1'b1;
      m_pinned[ended_set][ended_way] = 1'b1;
      m_tag[ended_set][ended_way] = m_slot[slot].new_tag;
      m_holders[ended_set][ended_way] = '0;
      if (!entries.exists(line) || (entries[line].kind != ENTRY_WAIT)) begin
        fail("reservation end for a line that does not wait");
      end else begin
        entries[line].kind = ENTRY_HIT;
        entries[line].way = ended_way;
        entries[line].holders = '0;
        entries[line].since = cycle;
      end
      counts["reservation after recall"]++;
    end
    m_recalling[ended_set][ended_way] = 1'b0;
    m_slot[slot].busy = 1'b0;
  endtask

  // Registered result of the reservation of the last cycle.
  task automatic model_reserve_result();
    logic [SET_W-1:0] set;
    logic [SFILT_WAY_W-1:0] way;
    logic [NUM_HOSTS-1:0] unmarked;
    if (!reserve_check.valid) begin
      if (sfilt_intake_reserve_done || sfilt_intake_reserve_wait) begin
        fail("reservation result without a reservation");
      end
      return;
    end
    checks++;
    reserve_check.valid = 1'b0;
    set = set_of(reserve_check.line);
    way = sfilt_intake_reserve_way;
    if (!sfilt_intake_reserve_done && !sfilt_intake_reserve_wait) begin
      if ((reserve_check.candidate != '0) && !reserve_check.slots_full && reserve_check.room) begin
        fail("reservation refused with a candidate, a free slot and queue room");
      end
      lock_used[reserve_check.lock] = 1'b0;
      counts["reservation refused"]++;
      return;
    end
    if (!reserve_check.candidate[way]) begin
      fail($sformatf("victim way %0d is pinned or Recalling", way));
      return;
    end
    if (!reserve_check.pool[way]) begin
      fail($sformatf("victim way %0d chosen over a candidate whose write queue has room", way));
    end
    for (int other = 0; other < WAYS; other++) begin
      if (reserve_check.pool[other] && !m_valid[set][other] && m_valid[set][way]) begin
        fail("valid victim chosen over an invalid way");
      end
    end
    unmarked = m_valid[set][way] ? (m_holders[set][way] & ~reserve_check.unresp) : '0;
    if (sfilt_intake_reserve_done) begin
      if (unmarked != '0) begin
        fail("victim with holders taken at once");
      end
      m_valid[set][way] = 1'b1;
      m_pinned[set][way] = 1'b1;
      m_tag[set][way] = tag_of(reserve_check.line);
      m_holders[set][way] = '0;
      entries[reserve_check.line] = '{ENTRY_HIT, way, '0, reserve_check.lock, cycle};
      counts["reservation at once"]++;
    end else begin
      logic [RECALL_IDX_W-1:0] slot;
      slot = sfilt_intake_reserve_slot;
      if (unmarked == '0) begin
        fail("recall of a victim without holders");
      end
      if (m_slot[slot].busy) begin
        fail($sformatf("reservation took busy slot %0d", slot));
      end
      m_recalling[set][way] = 1'b1;
      m_slot[slot] = '{
          busy: 1'b1,
          walk: 1'b0,
          offered: 1'b0,
          done: 1'b0,
          set: set,
          way: way,
          victim_tag: m_tag[set][way],
          new_tag: tag_of(reserve_check.line),
          hosts: unmarked,
          lock: reserve_check.lock
      };
      entries[reserve_check.line] = '{ENTRY_WAIT, way, '0, reserve_check.lock, cycle};
      counts["reservation with recall"]++;
    end
  endtask

  // Release driven in this cycle.
  task automatic model_release();
    logic [SET_W-1:0] set;
    logic [SFILT_WAY_W-1:0] way;
    released_now = 1'b0;
    if (!lock_sfilt_release_valid) begin
      return;
    end
    set = set_of(lock_sfilt_release_line);
    way = lock_sfilt_release_way;
    if (m_valid[set][way] && m_pinned[set][way] && (m_tag[set][way] == tag_of(
            lock_sfilt_release_line
        ))) begin
      released_now = 1'b1;
      released_set = set;
      released_way = way;
      m_pinned[set][way] = 1'b0;
      m_holders[set][way] = lock_sfilt_release_holders;
      m_valid[set][way] = (lock_sfilt_release_holders != '0);
    end
  endtask

  // Lookup at intake 2, and the pin or reservation that it leads to.
  task automatic model_lookup();
    logic [SET_W-1:0] set;
    logic [TAG_BITS-1:0] tag;
    logic expect_hit;
    logic [SFILT_WAY_W-1:0] expect_way;
    logic expect_recalling;
    logic [RECALL_IDX_W-1:0] expect_slot;
    if (!l2_valid) begin
      return;
    end
    checks++;
    set = set_of(l2_line);
    tag = tag_of(l2_line);
    expect_hit = 1'b0;
    expect_way = '0;
    expect_recalling = 1'b0;
    expect_slot = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (m_valid[set][way] && (m_tag[set][way] == tag)) begin
        if (m_recalling[set][way]) begin
          expect_recalling = 1'b1;
          for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
            if (m_slot[slot].busy && (m_slot[slot].set == set) && (m_slot[slot].way == way)) begin
              expect_slot = RECALL_IDX_W'(slot);
            end
          end
        end else begin
          if (expect_hit) begin
            fail("model holds a line in two ways");
          end
          expect_hit = 1'b1;
          expect_way = SFILT_WAY_W'(way);
        end
      end
    end
    if ((sfilt_intake_hit !== expect_hit) || (sfilt_intake_recalling !== expect_recalling)) begin
      fail($sformatf(
           "lookup %h: hit %b recalling %b, expected %b %b",
           l2_line,
           sfilt_intake_hit,
           sfilt_intake_recalling,
           expect_hit,
           expect_recalling
           ));
      return;
    end
    if (expect_hit && ((sfilt_intake_way !== expect_way)
        || (sfilt_intake_holders !== (m_holders[set][expect_way] & ~csr_sfilt_unresp)))) begin
      fail($sformatf(
           "lookup %h: way %0d holders %b, expected %0d %b",
           l2_line,
           sfilt_intake_way,
           sfilt_intake_holders,
           expect_way,
           m_holders[set][expect_way] & ~csr_sfilt_unresp
           ));
    end
    if (expect_recalling && (sfilt_intake_recall_slot !== expect_slot)) begin
      fail(
          $sformatf(
          "lookup %h: recall slot %0d, expected %0d", l2_line, sfilt_intake_recall_slot, expect_slot
          ));
    end
    counts[expect_hit?"lookup hit" : (expect_recalling?"lookup recalling" : "lookup miss")]++;
    if (entries.exists(l2_line) || ending || l2_sweep) begin
      return;
    end

    // allocation
    if (expect_hit && ($urandom_range(99) < 80)) begin
      int lock;
      lock = free_lock();
      if (lock >= 0) begin
        lock_used[lock] = 1'b1;
        intake_sfilt_pin_valid = 1'b1;
        intake_sfilt_pin_way = expect_way;
        m_pinned[set][expect_way] = 1'b1;
        entries[l2_line] = '{
            ENTRY_HIT,
            expect_way,
            m_holders[set][expect_way] & ~csr_sfilt_unresp,
            lock,
            cycle
        };
      end
    end else if (!expect_hit && !expect_recalling && ($urandom_range(99) < 60)) begin
      int lock;
      int busy_slots;
      lock = free_lock();
      if (lock >= 0) begin
        lock_used[lock] = 1'b1;
        intake_sfilt_reserve_valid = 1'b1;
        intake_sfilt_reserve_lock = LOCK_IDX_W'(lock);
        busy_slots = 0;
        for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
          busy_slots += int'(m_slot[slot].busy);
        end
        reserve_check.valid = 1'b1;
        reserve_check.line = l2_line;
        reserve_check.lock = lock;
        reserve_check.slots_full = (busy_slots == RECALL_SLOTS);
        reserve_check.room = dut.reserve_room;
        reserve_check.unresp = csr_sfilt_unresp;
        for (int way = 0; way < WAYS; way++) begin
          reserve_check.candidate[way] = !m_pinned[set][way] && !m_recalling[set][way]
              && !(released_now && (released_set == set) && (released_way == way))
              && !(ended_now && (ended_set == set) && (ended_way == way));
        end
        // The victim comes from the candidates whose write queue has room,
        // and from every candidate only when none has room.
        reserve_check.pool = reserve_check.candidate & dut.room;
        if (reserve_check.pool == '0) begin
          reserve_check.pool = reserve_check.candidate;
        end
      end
    end
  endtask

  // Recall offered to the tracker and taken in this cycle.
  task automatic model_recall_offer();
    logic [RECALL_IDX_W-1:0] slot;
    logic [SET_W-1:0] set;
    logic [TAG_BITS-1:0] tag;
    if (!(sfilt_bi_recall_valid && bi_sfilt_recall_ready)) begin
      return;
    end
    checks++;
    slot = sfilt_bi_recall_slot;
    set  = set_of(sfilt_bi_recall_line);
    tag  = tag_of(sfilt_bi_recall_line);
    if (sfilt_bi_recall_line[0] !== 1'b0) begin
      fail("recall line of the other slice");
    end
    if (m_slot[slot].busy) begin
      if (m_slot[slot].walk || m_slot[slot].offered || (m_slot[slot].set != set)
          || (m_slot[slot].victim_tag != tag) || (m_slot[slot].hosts != sfilt_bi_recall_hosts)) begin
        fail($sformatf(
             "recall of slot %0d: line %h hosts %b",
             slot,
             sfilt_bi_recall_line,
             sfilt_bi_recall_hosts
             ));
      end
    end else begin
      logic found;
      found = 1'b0;
      if (!walking || (extent_of_tag(tag) != xtbl_sfilt_walk_extent)) begin
        fail($sformatf("recall of line %h outside a walk's extent", sfilt_bi_recall_line));
      end
      for (int way = 0; way < WAYS; way++) begin
        if (m_valid[set][way] && (m_tag[set][way] == tag) && !m_recalling[set][way]) begin
          found = 1'b1;
          if ((sfilt_bi_recall_hosts & ~(m_holders[set][way] & xtbl_sfilt_walk_hosts)) != '0) begin
            fail("walk recall of a host that is not removed or not a holder");
          end
          m_slot[slot] = '{
              busy: 1'b1,
              walk: 1'b1,
              offered: 1'b0,
              done: 1'b0,
              set: set,
              way: way,
              victim_tag: tag,
              new_tag: tag,
              hosts: sfilt_bi_recall_hosts,
              lock: 0
          };
        end
      end
      if (!found) begin
        fail($sformatf("walk recall of line %h that the filter does not hold", sfilt_bi_recall_line
             ));
      end
      counts["walk recall"]++;
    end
    m_slot[slot].offered = 1'b1;
    tracker.push_back('{slot,
                      cycle
                      + (
                      (
                      $urandom_range(99) < long_recall_percent
                      ) ?
                      $urandom_range(100, 300)
                      : $urandom_range(
                          1, 30
                      )
                      )
                      });
  endtask

  // The removed hosts leave every line of the extent once the walk is done,
  // and every line of the extent is then looked up before other traffic.
  task automatic model_walk_done();
    for (int set_index = 0; set_index < POOL_SETS; set_index++) begin
      logic [SET_W-1:0] set;
      set = set_of(pool_line(set_index, 0));
      for (int way = 0; way < WAYS; way++) begin
        if (m_valid[set][way] && (extent_of_tag(m_tag[set][way]) == xtbl_sfilt_walk_extent)) begin
          if (m_pinned[set][way]) begin
            fail($sformatf("walk done while line %h of the extent is locked",
                           {m_tag[set][way], set, 1'b0}));
          end
          m_holders[set][way] &= ~xtbl_sfilt_walk_hosts;
          m_valid[set][way] = (m_holders[set][way] != '0);
        end
      end
      for (int tag_index = 0; tag_index < POOL_TAGS; tag_index++) begin
        if (extent_of_tag(tag_of(pool_line(set_index, tag_index))) == xtbl_sfilt_walk_extent) begin
          sweep.push_back(pool_line(set_index, tag_index));
        end
      end
    end
  endtask

  // A walk starts with lines of its extent locked, but not while a
  // reservation of a line of the extent waits, as the drain of the engine
  // completes such a request first.
  function automatic logic extent_waiting(logic [EXTENT_W-1:0] extent);
    foreach (entries[line]) begin
      if ((entries[line].kind == ENTRY_WAIT) && (extent_of_tag(tag_of(line)) == extent)) begin
        return 1'b1;
      end
    end
    return reserve_check.valid && (extent_of_tag(tag_of(reserve_check.line)) == extent);
  endfunction

  function automatic int unsigned extent_locks(logic [EXTENT_W-1:0] extent);
    int unsigned count = 0;
    foreach (entries[line]) begin
      count += int'(extent_of_tag(tag_of(line)) == extent);
    end
    return count;
  endfunction

  // DRIVER
  task automatic drive_inputs();
    intake_sfilt_lookup_valid = 1'b0;
    lookup_sweep = 1'b0;
    lock_sfilt_release_valid = 1'b0;
    bi_sfilt_recall_done_valid = 1'b0;
    bi_sfilt_recall_ready = ($urandom_range(99) < 85);

    // tracker
    foreach (tracker[index]) begin
      if (tracker[index].due <= cycle) begin
        bi_sfilt_recall_done_valid = 1'b1;
        bi_sfilt_recall_done_slot = tracker[index].slot;
        m_slot[tracker[index].slot].done = 1'b1;
        tracker.delete(index);
        break;
      end
    end

    // marked hosts
    if ($urandom_range(1999) == 0) begin
      csr_sfilt_unresp ^= NUM_HOSTS'(1) << $urandom_range(NUM_HOSTS - 1);
    end

    // walk
    if (!draining && !walking && !ending && (walks_done < walks_wanted) && ($urandom_range(
            4999
        ) == 0)) begin
      draining = 1'b1;
      drain_since = cycle;
      xtbl_sfilt_walk_extent = FIRST_EXTENT + EXTENT_W'($urandom_range(1));
      xtbl_sfilt_walk_hosts = NUM_HOSTS'($urandom_range(1, (1 << NUM_HOSTS) - 1));
    end
    // A lookup presented before the drain began can still allocate a line of
    // the extent, so the drain lasts a few cycles at least.
    if (draining && (cycle > drain_since + 3) && !extent_waiting(xtbl_sfilt_walk_extent)) begin
      draining = 1'b0;
      walking = 1'b1;
      xtbl_sfilt_walk_valid = 1'b1;
      counts["walk"]++;
      if (extent_locks(xtbl_sfilt_walk_extent) > 0) begin
        counts["walk with lines of the extent locked"]++;
      end
    end

    // lookup, first of the lines swept after a walk
    if (!walking && !sfilt_intake_walk_hold && (sweep.size() > 0)) begin
      intake_sfilt_lookup_valid = 1'b1;
      intake_sfilt_lookup_line  = sweep.pop_front();
      lookup_sweep = 1'b1;
      counts["sweep lookup"]++;
    end else if (!walking && !sfilt_intake_walk_hold && ($urandom_range(99) < lookup_percent)) begin
      logic [LINE_ADDR_W-1:0] line;
      line = random_line();
      if (!(draining && (extent_of_tag(tag_of(line)) == xtbl_sfilt_walk_extent))) begin
        intake_sfilt_lookup_valid = 1'b1;
        intake_sfilt_lookup_line  = line;
      end
    end

    // release of a lock entry, or now and then of a way that no entry pins
    if ($urandom_range(99) < (walking ? walk_release_percent : release_percent)) begin
      logic [LINE_ADDR_W-1:0] chosen[$];
      foreach (entries[line]) begin
        if ((entries[line].kind == ENTRY_HIT) && (entries[line].since + 2 < cycle)) begin
          chosen.push_back(line);
        end
      end
      if (chosen.size() > 0) begin
        logic [LINE_ADDR_W-1:0] line;
        logic [  NUM_HOSTS-1:0] holders;
        line = chosen[$urandom_range(chosen.size()-1)];
        holders = entries[line].holders;
        holders |= NUM_HOSTS'($urandom_range(3) == 0 ? 0 : (1 << $urandom_range(NUM_HOSTS - 1)));
        if ($urandom_range(3) == 0) begin
          holders &= ~(NUM_HOSTS'(1) << $urandom_range(NUM_HOSTS - 1));
        end
        if ($urandom_range(9) == 0) begin
          holders = '0;
        end
        lock_sfilt_release_valid = 1'b1;
        lock_sfilt_release_line = line;
        lock_sfilt_release_way = entries[line].way;
        lock_sfilt_release_holders = holders;
        lock_used[entries[line].lock] = 1'b0;
        entries.delete(line);
        counts["release"]++;
      end
    end else if (!reserve_check.valid && ($urandom_range(99) < 2)) begin
      logic [LINE_ADDR_W-1:0] line;
      logic [SFILT_WAY_W-1:0] way;
      line = random_line();
      way  = SFILT_WAY_W'($urandom_range(WAYS - 1));
      if (!m_pinned[set_of(line)][way]) begin
        lock_sfilt_release_valid = 1'b1;
        lock_sfilt_release_line = line;
        lock_sfilt_release_way = way;
        lock_sfilt_release_holders = NUM_HOSTS'($urandom);
        counts["stray release"]++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
    l2_valid <= rst_n && intake_sfilt_lookup_valid;
    l2_line  <= intake_sfilt_lookup_line;
    l2_sweep <= lookup_sweep;
    #1;
    intake_sfilt_pin_valid = 1'b0;
    intake_sfilt_reserve_valid = 1'b0;
    if (rst_n) begin
      drive_inputs();
    end
  end

  // CHECKER
  always @(negedge clk) begin
    if (rst_n) begin
      model_reserve_result();
      model_release();
      model_recall_end();
      model_lookup();
      model_recall_offer();
      if (dut.row_walk_q && dut.buffer_valid_q && (dut.walk_locked != '0)) begin
        counts["walk row locked behind a full buffer"]++;
      end
      if (dut.buffer_drop) begin
        counts["walk buffer dropped"]++;
      end
      if (walking && sfilt_xtbl_walk_done) begin
        model_walk_done();
        xtbl_sfilt_walk_valid = 1'b0;
        walking = 1'b0;
        walks_done++;
      end
    end
  end

  // TEST
  initial begin
    int unsigned seed_items;
    intake_sfilt_lookup_valid = 1'b0;
    intake_sfilt_lookup_line = '0;
    intake_sfilt_pin_valid = 1'b0;
    intake_sfilt_pin_way = '0;
    intake_sfilt_reserve_valid = 1'b0;
    intake_sfilt_reserve_lock = '0;
    lock_sfilt_release_valid = 1'b0;
    lock_sfilt_release_line = '0;
    lock_sfilt_release_way = '0;
    lock_sfilt_release_holders = '0;
    bi_sfilt_recall_ready = 1'b1;
    bi_sfilt_recall_done_valid = 1'b0;
    bi_sfilt_recall_done_slot = '0;
    csr_sfilt_unresp = '0;
    xtbl_sfilt_walk_valid = 1'b0;
    xtbl_sfilt_walk_extent = '0;
    xtbl_sfilt_walk_hosts = '0;
    reserve_check = '{default: '0};
    draining = 1'b0;
    walking = 1'b0;
    ending = 1'b0;
    lookup_sweep = 1'b0;
    l2_sweep = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        m_valid[set][way] = 1'b0;
        m_pinned[set][way] = 1'b0;
        m_recalling[set][way] = 1'b0;
      end
    end
    for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
      m_slot[slot] = '{default: '0};
    end
    for (int lock = 0; lock < LOCK_ENTRIES; lock++) begin
      lock_used[lock] = 1'b0;
    end
    if ($value$plusargs("cycles=%d", seed_items)) begin
      traffic_cycles = seed_items;
    end

    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    // traffic, with walks now and then
    repeat (traffic_cycles) @(posedge clk);

    // force the walks that have not happened yet
    while (walks_done < walks_wanted) begin
      if (!draining && !walking) begin
        xtbl_sfilt_walk_extent = FIRST_EXTENT + EXTENT_W'(walks_done % 2);
        xtbl_sfilt_walk_hosts = NUM_HOSTS'($urandom_range(1, (1 << NUM_HOSTS) - 1));
        draining = 1'b1;
        drain_since = cycle;
      end
      @(posedge clk);
    end

    // drain: no new entries, every recall and entry ends
    ending = 1'b1;
    while ((entries.size() > 0) || (tracker.size() > 0) || reserve_check.valid) begin
      @(posedge clk);
    end
    release_percent = 0;
    repeat (50) @(posedge clk);

    // sweep of every line with nothing locked
    ending = 1'b1;
    lookup_percent = 0;
    for (int set_index = 0; set_index < POOL_SETS; set_index++) begin
      for (int tag_index = 0; tag_index < POOL_TAGS; tag_index++) begin
        @(posedge clk);
        #2 intake_sfilt_lookup_valid = 1'b1;
        intake_sfilt_lookup_line = pool_line(set_index, tag_index);
      end
    end
    @(posedge clk);
    repeat (5) @(posedge clk);

    foreach (counts[name]) begin
      $display("sfilt: %0d %s", counts[name], name);
    end
    if (counts["reservation with recall"] == 0 || counts["walk recall"] == 0
        || counts["reservation refused"] == 0 || counts["lookup recalling"] == 0
        || counts["walk row locked behind a full buffer"] == 0) begin
      fail("a case of the filter was never reached");
    end
    $display("sfilt: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("sfilt: all checks passed");
    end else begin
      $fatal(1, "sfilt: %0d errors", errors);
    end
    $finish;
  end

endmodule
