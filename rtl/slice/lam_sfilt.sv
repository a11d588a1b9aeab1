// Snoop filter of one slice, with its recall slots and the extent walk.
module lam_sfilt
  import lam_pkg::*;
#(
    parameter int unsigned SETS = SFILT_SETS,
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // lookup, set at intake 1 and result at intake 2
    input  logic                    intake_sfilt_lookup_valid,
    input  logic [ LINE_ADDR_W-1:0] intake_sfilt_lookup_line,
    output logic                    sfilt_intake_hit,
    output logic [ SFILT_WAY_W-1:0] sfilt_intake_way,
    output logic [   NUM_HOSTS-1:0] sfilt_intake_holders,
    output logic                    sfilt_intake_recalling,
    output logic [RECALL_IDX_W-1:0] sfilt_intake_recall_slot,

    // pin at allocation, intake 2
    input logic                   intake_sfilt_pin_valid,
    input logic [SFILT_WAY_W-1:0] intake_sfilt_pin_way,

    // reservation at intake 2, result at intake 3
    input  logic                    intake_sfilt_reserve_valid,
    input  logic [  LOCK_IDX_W-1:0] intake_sfilt_reserve_lock,
    output logic                    sfilt_intake_reserve_done,
    output logic                    sfilt_intake_reserve_wait,
    output logic [ SFILT_WAY_W-1:0] sfilt_intake_reserve_way,
    output logic [RECALL_IDX_W-1:0] sfilt_intake_reserve_slot,

    // lock entry freed
    input logic                   lock_sfilt_release_valid,
    input logic [LINE_ADDR_W-1:0] lock_sfilt_release_line,
    input logic [SFILT_WAY_W-1:0] lock_sfilt_release_way,
    input logic [  NUM_HOSTS-1:0] lock_sfilt_release_holders,

    // recalls to the BI tracker
    output logic                    sfilt_bi_recall_valid,
    output logic [RECALL_IDX_W-1:0] sfilt_bi_recall_slot,
    output logic [ LINE_ADDR_W-1:0] sfilt_bi_recall_line,
    output logic [   NUM_HOSTS-1:0] sfilt_bi_recall_hosts,
    input  logic                    bi_sfilt_recall_ready,
    input  logic                    bi_sfilt_recall_done_valid,
    input  logic [RECALL_IDX_W-1:0] bi_sfilt_recall_done_slot,

    // recall ends to the lock table
    output logic                    sfilt_lock_recall_done_valid,
    output logic [RECALL_IDX_W-1:0] sfilt_lock_recall_done_slot,
    output logic                    sfilt_lock_reserve_done_valid,
    output logic [  LOCK_IDX_W-1:0] sfilt_lock_reserve_done_lock,
    output logic [ SFILT_WAY_W-1:0] sfilt_lock_reserve_done_way,

    // marked hosts
    input logic [NUM_HOSTS-1:0] csr_sfilt_unresp,

    // extent walk
    input  logic                 xtbl_sfilt_walk_valid,
    input  logic [ EXTENT_W-1:0] xtbl_sfilt_walk_extent,
    input  logic [NUM_HOSTS-1:0] xtbl_sfilt_walk_hosts,
    output logic                 sfilt_intake_walk_hold,
    output logic                 sfilt_xtbl_walk_done,
    output logic                 sfilt_evt_recall
);

  localparam int unsigned WAYS = SFILT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - 1 - SET_W;
  localparam int unsigned PLRU_W = WAYS - 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PUSHES = 3;

  // A write that can wait (a recall end or a reservation taken at once) is
  // queued only while its way's queue holds at most ROOM_LIMIT writes. A
  // release cannot wait, and it pushes at most one write a cycle against
  // one pop, so a queue never holds more than ROOM_LIMIT + PUSHES - 1.
  localparam int unsigned ROOM_LIMIT = 1;

  // PARAMETER CHECK
  if ((SETS < 2) || ((1 << SET_W) != SETS) || (SET_W + 1 > EXTENT_LSB - LINE_OFFSET_W)) begin : gen_size_check
    $error("lam_sfilt needs a power of two of sets below the extent bits");
  end

  typedef struct packed {
    logic [TAG_BITS-1:0]  tag;
    logic [NUM_HOSTS-1:0] holders;
  } word_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    word_t            word;
  } write_t;

  // A reservation's slot ends by retagging the way to end_word with the
  // way pinned, a walk's by writing end_word, the mask less the removed
  // hosts.
  typedef struct packed {
    logic                   walk;
    logic [SET_W-1:0]       set;
    logic [SFILT_WAY_W-1:0] way;
    logic [TAG_BITS-1:0]    victim_tag;
    logic [NUM_HOSTS-1:0]   hosts;
    word_t                  end_word;
    logic [LOCK_IDX_W-1:0]  lock;
  } slot_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_WAIT,
    WALK_DONE
  } walk_state_e;

  function automatic logic [SFILT_WAY_W-1:0] first_way(logic [WAYS-1:0] ways);
    logic [SFILT_WAY_W-1:0] way;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (ways[index]) begin
        way = SFILT_WAY_W'(index);
      end
    end
    return way;
  endfunction

  function automatic logic [RECALL_IDX_W-1:0] first_slot(logic [RECALL_SLOTS-1:0] slots);
    logic [RECALL_IDX_W-1:0] slot;
    slot = '0;
    for (int index = RECALL_SLOTS - 1; index >= 0; index--) begin
      if (slots[index]) begin
        slot = RECALL_IDX_W'(index);
      end
    end
    return slot;
  endfunction

  // WAY STATE
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] pinned_q;
  logic [SETS-1:0][WAYS-1:0] recalling_q;
  logic [SETS-1:0][PLRU_W-1:0] plru_q;
  logic touch_valid_q;  // pseudo-LRU touch not yet written
  logic [SET_W-1:0] touch_set_q;
  logic [SFILT_WAY_W-1:0] touch_way_q;

  // RECALL SLOTS
  logic [RECALL_SLOTS-1:0] slot_busy_q;
  logic [RECALL_SLOTS-1:0] slot_send_q;  // not yet offered to the tracker
  logic [RECALL_SLOTS-1:0] slot_done_q;  // tracker done, end not yet made
  slot_t [RECALL_SLOTS-1:0] slot_q;
  logic offer_valid_q;
  logic [RECALL_IDX_W-1:0] offer_slot_q;

  // WRITE QUEUES
  // One queue a way, oldest write at index 0, written at one a cycle. The
  // last write made is kept for one more cycle, since the row read in that
  // cycle did not see it.
  write_t [WAYS-1:0][QUEUE_DEPTH-1:0] queue_q;
  logic [WAYS-1:0][COUNT_W-1:0] queue_count_q;
  logic [WAYS-1:0] last_valid_q;
  write_t [WAYS-1:0] last_q;

  // ROW OWNER
  logic row_lookup_q;
  logic row_walk_q;
  logic [SET_W-1:0] row_set_q;
  logic [TAG_BITS-1:0] row_tag_q;

  // WALK
  walk_state_e walk_state_q;
  logic [SET_W:0] walk_set_q;  // next set to read, SETS once all are read
  logic buffer_valid_q;
  logic [SET_W-1:0] buffer_set_q;
  logic [SFILT_WAY_W-1:0] buffer_way_q;
  word_t buffer_word_q;

  // RESERVATION RESULT
  logic reserve_done_q;
  logic reserve_wait_q;
  logic [SFILT_WAY_W-1:0] reserve_way_q;
  logic [RECALL_IDX_W-1:0] reserve_slot_q;
  logic evt_recall_q;

  // LINE FIELDS
  // Bit 0 of a line is the slice.
  logic [SET_W-1:0] lookup_set;
  logic [TAG_BITS-1:0] lookup_tag;
  logic [SET_W-1:0] release_set;
  logic [TAG_BITS-1:0] release_tag;
  logic unused_line_bits;

  assign lookup_set = intake_sfilt_lookup_line[SET_W:1];
  assign lookup_tag = intake_sfilt_lookup_line[LINE_ADDR_W-1:SET_W+1];
  assign release_set = lock_sfilt_release_line[SET_W:1];
  assign release_tag = lock_sfilt_release_line[LINE_ADDR_W-1:SET_W+1];
  assign unused_line_bits = ^{intake_sfilt_lookup_line[0], lock_sfilt_release_line[0]};

  // READ PORT
  // The walk reads only in cycles that intake leaves free, and only while
  // its buffer is empty.
  logic walk_read;
  logic read_enable;
  logic [SET_W-1:0] read_set;
  word_t [WAYS-1:0] ram_word;

  assign walk_read = (walk_state_q == WALK_READ) && !intake_sfilt_lookup_valid
      && !buffer_valid_q && !walk_set_q[SET_W];
  assign read_enable = intake_sfilt_lookup_valid || walk_read;
  assign read_set = walk_read ? walk_set_q[SET_W-1:0] : lookup_set;

  for (genvar way = 0; way < WAYS; way++) begin : gen_way_ram
    logic [$bits(word_t)-1:0] read_data;

    lam_ram_1r1w #(
        .WORDS(SETS),
        .BITS ($bits(word_t))
    ) ram (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_set),
        .read_data    (read_data),
        .write_enable (queue_count_q[way] != '0),
        .write_address(queue_q[way][0].set),
        .write_data   (queue_q[way][0].word)
    );

    assign ram_word[way] = read_data;
  end

  // RELEASE
  // A pinned way is never retagged, so it still holds the line of the entry
  // that pinned it, and the pin stands for the tag check.
  logic  release_keep;
  logic  release_empty;
  logic  release_write;
  word_t release_word;

  assign release_keep = lock_sfilt_release_valid
      && valid_q[release_set][lock_sfilt_release_way]
      && pinned_q[release_set][lock_sfilt_release_way]
      && !recalling_q[release_set][lock_sfilt_release_way];
  assign release_empty = (lock_sfilt_release_holders == '0);
  assign release_write = release_keep && !release_empty;
  assign release_word = '{tag: release_tag, holders: lock_sfilt_release_holders};

  // RECALL END
  // One slot a cycle ends, once the tracker has reported it and its way's
  // queue has room.
  logic [RECALL_SLOTS-1:0] end_ready;
  logic end_valid;
  logic [RECALL_IDX_W-1:0] end_slot;
  slot_t end_entry;
  logic end_empty;
  logic end_write;
  logic unused_end_fields;

  always_comb begin
    for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
      end_ready[slot] = slot_done_q[slot]
          && (queue_count_q[slot_q[slot].way] <= COUNT_W'(ROOM_LIMIT));
    end
  end

  assign end_valid = (end_ready != '0);
  assign end_slot = first_slot(end_ready);
  assign end_entry = slot_q[end_slot];
  assign end_empty = end_entry.walk && (end_entry.end_word.holders == '0);
  assign end_write = end_valid && !end_empty;
  assign unused_end_fields = ^{end_entry.victim_tag, end_entry.hosts};

  assign sfilt_lock_recall_done_valid = end_valid;
  assign sfilt_lock_recall_done_slot = end_slot;
  assign sfilt_lock_reserve_done_valid = end_valid && !end_entry.walk;
  assign sfilt_lock_reserve_done_lock = end_entry.lock;
  assign sfilt_lock_reserve_done_way = end_entry.way;

  // ROW VIEW
  // The row read at intake 1 misses the writes still queued, the write
  // made in that cycle and the release and recall end of this cycle. The
  // newest of them wins for each way.
  word_t [WAYS-1:0] row_word_stored;
  word_t [WAYS-1:0] row_word;
  logic [WAYS-1:0] row_valid;
  logic [WAYS-1:0] row_pinned;
  logic [WAYS-1:0] row_recalling;
  logic [WAYS-1:0][RECALL_IDX_W-1:0] row_slot;
  word_t [WAYS-1:0] walk_word;
  logic [WAYS-1:0] walk_valid;
  logic [WAYS-1:0] walk_pinned;
  logic [WAYS-1:0] walk_recalling;
  logic row_released;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      row_word_stored[way] = ram_word[way];
      if (last_valid_q[way] && (last_q[way].set == row_set_q)) begin
        row_word_stored[way] = last_q[way].word;
      end
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if ((COUNT_W'(index) < queue_count_q[way]) && (queue_q[way][index].set == row_set_q)) begin
          row_word_stored[way] = queue_q[way][index].word;
        end
      end

      row_word[way] = row_word_stored[way];
      row_valid[way] = valid_q[row_set_q][way];
      row_pinned[way] = pinned_q[row_set_q][way];
      row_recalling[way] = recalling_q[row_set_q][way];

      // The walk's view leaves out this cycle's release, whose path from the
      // lock table's release queue through the buffer load missed the clock.
      // A row that meets a release of a line of the extent in its set
      // rewinds instead. Any other release changes no way that the walk
      // would match or wait for, because the way it unpins holds its line.
      walk_word[way] = row_word_stored[way];
      walk_valid[way] = row_valid[way];
      walk_pinned[way] = row_pinned[way];
      walk_recalling[way] = row_recalling[way];
      if (end_valid && (end_entry.set == row_set_q) && (end_entry.way == SFILT_WAY_W'(way))) begin
        walk_word[way] = end_entry.end_word;
        walk_valid[way] = !end_empty;
        walk_pinned[way] = !end_entry.walk;
        walk_recalling[way] = 1'b0;
      end

      // This is release_keep on the row's own bits. release_keep selects
      // its bits by the release line, and that select was the longest path
      // into the reservation.
      if (lock_sfilt_release_valid && (release_set == row_set_q)
          && (lock_sfilt_release_way == SFILT_WAY_W'(way))
          && row_valid[way] && row_pinned[way] && !row_recalling[way]) begin
        row_word[way]   = release_word;
        row_valid[way]  = !release_empty;
        row_pinned[way] = 1'b0;
      end
      if (end_valid && (end_entry.set == row_set_q) && (end_entry.way == SFILT_WAY_W'(way))) begin
        row_word[way] = end_entry.end_word;
        row_valid[way] = !end_empty;
        row_pinned[way] = !end_entry.walk;
        row_recalling[way] = 1'b0;
      end

      row_slot[way] = '0;
      for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
        if (slot_busy_q[slot] && (slot_q[slot].set == row_set_q)
            && (slot_q[slot].way == SFILT_WAY_W'(way))) begin
          row_slot[way] = RECALL_IDX_W'(slot);
        end
      end
    end
  end

  // LOOKUP
  logic [WAYS-1:0] row_match;
  logic [WAYS-1:0] hit_ways;
  logic [WAYS-1:0] recall_ways;
  logic [SFILT_WAY_W-1:0] recall_way;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      row_match[way] = row_valid[way] && (row_word[way].tag == row_tag_q);
    end
  end

  assign hit_ways = row_match & ~row_recalling;
  assign recall_ways = row_match & row_recalling;
  assign recall_way = first_way(recall_ways);

  assign sfilt_intake_hit = row_lookup_q && (hit_ways != '0);
  assign sfilt_intake_way = first_way(hit_ways);
  assign sfilt_intake_holders = row_word[sfilt_intake_way].holders & ~csr_sfilt_unresp;
  assign sfilt_intake_recalling = row_lookup_q && (recall_ways != '0);
  assign sfilt_intake_recall_slot = row_slot[recall_way];

  // RESERVATION
  // The candidates come from the flops as the cycle starts. The ways that a
  // release or a recall end changes in this cycle are pinned or Recalling
  // there, so they are never candidates. The victim is chosen among the
  // candidates whose write queue has room, if there are any, because a
  // reservation taken at once must write its way. Reservations land on the
  // first invalid way of their sets, so that way's queue is often busy.
  logic [WAYS-1:0] candidate;
  logic [WAYS-1:0] room;
  logic [WAYS-1:0] pool;
  logic [WAYS-1:0] invalid_way;
  logic [SFILT_WAY_W-1:0] victim_way;
  logic [NUM_HOSTS-1:0] victim_holders;
  logic [RECALL_SLOTS-1:0] free_slots;
  logic [RECALL_IDX_W-1:0] free_slot;
  logic reserve_room;
  logic reserve_request;
  logic reserve_take;
  logic reserve_recall;
  logic pin;
  logic [PLRU_W-1:0] row_plru;

  // The touch of a pin or a reservation is written to plru_q a cycle late,
  // which keeps the set decode off the reservation path. A lookup of the
  // same set in that cycle takes the touch from the bypass, so every
  // victim is the one that an immediate write would give.
  assign row_plru = (touch_valid_q && (touch_set_q == row_set_q))
      ? plru_touch(plru_q[row_set_q], touch_way_q) : plru_q[row_set_q];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      room[way] = (queue_count_q[way] <= COUNT_W'(ROOM_LIMIT));
    end
  end

  assign candidate = ~pinned_q[row_set_q] & ~recalling_q[row_set_q];
  assign pool = ((candidate & room) != '0) ? (candidate & room) : candidate;
  assign invalid_way = pool & ~valid_q[row_set_q];
  assign victim_way = (invalid_way != '0) ? first_way(
      invalid_way
  ) : plru_pick(
      row_plru, pool
  );
  assign victim_holders = valid_q[row_set_q][victim_way]
      ? (row_word[victim_way].holders & ~csr_sfilt_unresp) : '0;
  assign free_slots = ~slot_busy_q;
  assign free_slot = first_slot(free_slots);
  assign reserve_room = room[victim_way];

  assign reserve_request = row_lookup_q && intake_sfilt_reserve_valid && (candidate != '0)
      && (hit_ways == '0);
  assign reserve_take = reserve_request && (victim_holders == '0) && reserve_room;
  assign reserve_recall = reserve_request && (victim_holders != '0) && (free_slots != '0);
  assign pin = row_lookup_q && intake_sfilt_pin_valid;

  assign sfilt_intake_reserve_done = reserve_done_q;
  assign sfilt_intake_reserve_wait = reserve_wait_q;
  assign sfilt_intake_reserve_way = reserve_way_q;
  assign sfilt_intake_reserve_slot = reserve_slot_q;

  // WALK ROW
  // The first way of the row whose line is in the extent and whose mask has
  // a removed host goes to the buffer. A row that finds the buffer full is
  // dropped.
  //
  // A line of the extent can still be locked after the drain (a WRITE miss
  // waiting for its write response, a miss waiting for its poison rewrite),
  // and its mask then lives in the lock entry. The walk reads such a set
  // again until the entry has freed and written the mask back.
  //
  // A row with a match or a locked line sends the walk back to its set, or
  // keeps walk_set_q where it is if that is lower. The next set is read
  // while a row is in flight, so the row before may already have rewound,
  // and the walk must not pass that set. The buffer's set is then never
  // passed either, so a dropped buffer is read again.
  logic [WAYS-1:0] walk_match;
  logic [WAYS-1:0] walk_locked;
  logic [SFILT_WAY_W-1:0] walk_way;
  logic buffer_load;
  logic walk_rewind;
  logic [SET_W:0] walk_rewind_set;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      walk_match[way] = walk_valid[way] && !walk_pinned[way] && !walk_recalling[way]
          && (walk_word[way].tag[TAG_BITS-1-:EXTENT_W] == xtbl_sfilt_walk_extent)
          && ((walk_word[way].holders & xtbl_sfilt_walk_hosts) != '0);
      walk_locked[way] = walk_valid[way] && walk_pinned[way] && !walk_recalling[way]
          && (walk_word[way].tag[TAG_BITS-1-:EXTENT_W] == xtbl_sfilt_walk_extent);
    end
  end

  assign row_released = lock_sfilt_release_valid && (release_set == row_set_q)
      && (release_tag[TAG_BITS-1-:EXTENT_W] == xtbl_sfilt_walk_extent);
  assign walk_way = first_way(walk_match);
  assign buffer_load = row_walk_q && !buffer_valid_q && !row_released && (walk_match != '0);
  assign walk_rewind = row_walk_q && (row_released || ((walk_match | walk_locked) != '0));
  assign walk_rewind_set = ({1'b0, row_set_q} < walk_set_q) ? {1'b0, row_set_q} : walk_set_q;

  // WALK RECALL
  // Any change to the buffer's set drops the buffer, and the set is read
  // again. A walk recall waits for a cycle without a lookup at intake 2, so
  // it never meets a reservation.
  logic buffer_drop;
  logic walk_start;
  logic [NUM_HOSTS-1:0] walk_hosts;
  logic [RECALL_SLOTS-1:0] slot_in_extent;
  logic extent_busy;

  assign buffer_drop = buffer_valid_q && (
      (lock_sfilt_release_valid && (release_set == buffer_set_q))
      || (end_valid && (end_entry.set == buffer_set_q))
      || (row_lookup_q && (intake_sfilt_pin_valid || intake_sfilt_reserve_valid)
          && (row_set_q == buffer_set_q)));
  assign walk_start = (walk_state_q == WALK_READ) && buffer_valid_q && !buffer_drop && !row_lookup_q
      && (free_slots != '0);
  assign walk_hosts = buffer_word_q.holders & xtbl_sfilt_walk_hosts & ~csr_sfilt_unresp;

  // The walk also waits for reservation recalls of lines in the extent,
  // since their hosts keep the line until they end.
  always_comb begin
    for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
      slot_in_extent[slot] = slot_busy_q[slot]
          && (slot_q[slot].victim_tag[TAG_BITS-1-:EXTENT_W] == xtbl_sfilt_walk_extent);
    end
  end

  assign extent_busy = (slot_in_extent != '0);
  assign sfilt_intake_walk_hold = (walk_state_q == WALK_READ);
  assign sfilt_xtbl_walk_done = (walk_state_q == WALK_DONE);

  // TRACKER OFFER
  // The offer is held in flops until the tracker takes it.
  logic offer_load;

  assign offer_load = (!offer_valid_q || bi_sfilt_recall_ready) && (slot_send_q != '0);
  assign sfilt_bi_recall_valid = offer_valid_q;
  assign sfilt_bi_recall_slot = offer_slot_q;
  assign sfilt_bi_recall_line = {
    slot_q[offer_slot_q].victim_tag, slot_q[offer_slot_q].set, SLICE_ID[0]
  };
  assign sfilt_bi_recall_hosts = slot_q[offer_slot_q].hosts;
  assign sfilt_evt_recall = evt_recall_q;

  // QUEUE PUSHES
  // Release, recall end and reservation write different ways of the
  // filter, in this order.
  logic [PUSHES-1:0] push_valid;
  logic [PUSHES-1:0][SFILT_WAY_W-1:0] push_way;
  write_t [PUSHES-1:0] push_write;
  write_t [WAYS-1:0][QUEUE_DEPTH-1:0] queue_next;
  logic [WAYS-1:0][COUNT_W-1:0] queue_count_next;

  assign push_valid = {reserve_take, end_write, release_write};
  assign push_way = {victim_way, end_entry.way, lock_sfilt_release_way};
  assign push_write = {
    write_t'{set: row_set_q, word: '{tag: row_tag_q, holders: '0}},
    write_t'{set: end_entry.set, word: end_entry.end_word},
    write_t'{set: release_set, word: release_word}
  };

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [COUNT_W-1:0] count;
      count = queue_count_q[way];
      queue_next[way] = queue_q[way];
      if (count != '0) begin
        for (int index = 0; index < QUEUE_DEPTH - 1; index++) begin
          queue_next[way][index] = queue_q[way][index+1];
        end
        count = count - 1'b1;
      end
      for (int push = 0; push < PUSHES; push++) begin
        if (push_valid[push] && (push_way[push] == SFILT_WAY_W'(way))) begin
          queue_next[way][count[COUNT_W-2:0]] = push_write[push];
          count = count + 1'b1;
        end
      end
      queue_count_next[way] = count;
    end
  end

  // WALK NEXT STATE
  walk_state_e walk_state_next;

  always_comb begin
    walk_state_next = walk_state_q;
    unique case (walk_state_q)
      WALK_IDLE: begin
        if (xtbl_sfilt_walk_valid) begin
          walk_state_next = WALK_READ;
        end
      end
      WALK_READ: begin
        if (walk_set_q[SET_W] && !row_walk_q && !buffer_valid_q) begin
          walk_state_next = WALK_WAIT;
        end
      end
      WALK_WAIT: begin
        if (!extent_busy) begin
          walk_state_next = WALK_DONE;
        end
      end
      WALK_DONE: walk_state_next = WALK_DONE;
      default:   walk_state_next = WALK_IDLE;
    endcase
    if (!xtbl_sfilt_walk_valid) begin
      walk_state_next = WALK_IDLE;
    end
  end

  // UPDATE
  // Every change to the flops is made here, in the cycle of intake 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      pinned_q <= '0;
      recalling_q <= '0;
      plru_q <= '0;
      touch_valid_q <= 1'b0;
      slot_busy_q <= '0;
      slot_send_q <= '0;
      slot_done_q <= '0;
      offer_valid_q <= 1'b0;
      offer_slot_q <= '0;
      queue_count_q <= '0;
      last_valid_q <= '0;
      row_lookup_q <= 1'b0;
      row_walk_q <= 1'b0;
      walk_state_q <= WALK_IDLE;
      walk_set_q <= '0;
      buffer_valid_q <= 1'b0;
      reserve_done_q <= 1'b0;
      reserve_wait_q <= 1'b0;
      reserve_way_q <= '0;
      reserve_slot_q <= '0;
      evt_recall_q <= 1'b0;
    end else begin
      row_lookup_q <= intake_sfilt_lookup_valid;
      row_walk_q   <= walk_read;

      // release
      if (release_keep) begin
        pinned_q[release_set][lock_sfilt_release_way] <= 1'b0;
        if (release_empty) begin
          valid_q[release_set][lock_sfilt_release_way] <= 1'b0;
        end
      end

      // recall end
      if (end_valid) begin
        slot_busy_q[end_slot] <= 1'b0;
        slot_done_q[end_slot] <= 1'b0;
        recalling_q[end_entry.set][end_entry.way] <= 1'b0;
        valid_q[end_entry.set][end_entry.way] <= !end_empty;
        if (!end_entry.walk) begin
          pinned_q[end_entry.set][end_entry.way] <= 1'b1;
        end
      end
      if (bi_sfilt_recall_done_valid) begin
        slot_done_q[bi_sfilt_recall_done_slot] <= 1'b1;
      end

      // pin and reservation
      if (pin) begin
        pinned_q[row_set_q][intake_sfilt_pin_way] <= 1'b1;
      end
      touch_valid_q <= pin || reserve_take || reserve_recall;
      if (touch_valid_q) begin
        plru_q[touch_set_q] <= plru_touch(plru_q[touch_set_q], touch_way_q);
      end
      if (reserve_take) begin
        valid_q[row_set_q][victim_way]  <= 1'b1;
        pinned_q[row_set_q][victim_way] <= 1'b1;
      end
      if (reserve_recall) begin
        recalling_q[row_set_q][victim_way] <= 1'b1;
        slot_busy_q[free_slot] <= 1'b1;
        slot_send_q[free_slot] <= 1'b1;
      end
      reserve_done_q <= reserve_take;
      reserve_wait_q <= reserve_recall;
      if (reserve_request) begin
        reserve_way_q  <= victim_way;
        reserve_slot_q <= free_slot;
      end

      // walk recall, with no BI when every removed host is marked
      if (walk_start) begin
        recalling_q[buffer_set_q][buffer_way_q] <= 1'b1;
        slot_busy_q[free_slot] <= 1'b1;
        slot_send_q[free_slot] <= (walk_hosts != '0);
        slot_done_q[free_slot] <= (walk_hosts == '0);
      end
      evt_recall_q <= reserve_recall || (walk_start && (walk_hosts != '0));

      // tracker offer
      if (offer_load) begin
        offer_valid_q <= 1'b1;
        offer_slot_q <= first_slot(slot_send_q);
        slot_send_q[first_slot(slot_send_q)] <= 1'b0;
      end else if (bi_sfilt_recall_ready) begin
        offer_valid_q <= 1'b0;
      end

      // write queues
      queue_count_q <= queue_count_next;
      for (int way = 0; way < WAYS; way++) begin
        last_valid_q[way] <= (queue_count_q[way] != '0);
      end

      // walk
      walk_state_q <= walk_state_next;
      if (walk_state_q == WALK_IDLE) begin
        walk_set_q <= '0;
      end else if (walk_rewind) begin
        walk_set_q <= walk_rewind_set;
      end else if (walk_read) begin
        walk_set_q <= walk_set_q + 1'b1;
      end
      if (buffer_load) begin
        buffer_valid_q <= 1'b1;
      end else if (buffer_drop || walk_start || (walk_state_q == WALK_IDLE)) begin
        buffer_valid_q <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (read_enable) begin
      row_set_q <= read_set;
    end
    touch_set_q <= row_set_q;
    touch_way_q <= pin ? intake_sfilt_pin_way : victim_way;
    if (intake_sfilt_lookup_valid) begin
      row_tag_q <= lookup_tag;
    end
    queue_q <= queue_next;
    for (int way = 0; way < WAYS; way++) begin
      if (queue_count_q[way] != '0) begin
        last_q[way] <= queue_q[way][0];
      end
    end
    if (buffer_load) begin
      buffer_set_q  <= row_set_q;
      buffer_way_q  <= walk_way;
      buffer_word_q <= walk_word[walk_way];
    end
    if (reserve_recall) begin
      slot_q[free_slot] <= '{
          walk: 1'b0,
          set: row_set_q,
          way: victim_way,
          victim_tag: row_word[victim_way].tag,
          hosts: victim_holders,
          end_word: '{tag: row_tag_q, holders: '0},
          lock: intake_sfilt_reserve_lock
      };
    end
    if (walk_start) begin
      slot_q[free_slot] <= '{
          walk: 1'b1,
          set: buffer_set_q,
          way: buffer_way_q,
          victim_tag: buffer_word_q.tag,
          hosts: walk_hosts,
          end_word: '{
              tag: buffer_word_q.tag,
              holders: buffer_word_q.holders & ~xtbl_sfilt_walk_hosts
          },
          lock: '0
      };
    end
  end

endmodule
