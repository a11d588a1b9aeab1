// Formal harness of the snoop filter's ways, recall slots and write queues.
module lam_sfilt_formal
  import lam_pkg::*;
#(
    parameter int unsigned SETS = 2,
    parameter int unsigned TAG_INDEX_W = 4,  // presented lines differ in these low tag bits only
    parameter bit INDUCTION = 1'b1,  // assert the state the induction step needs

    localparam int unsigned WAYS = SFILT_WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - 1 - SET_W,
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned ROOM_LIMIT = 1,  // writes a queue may hold and still take one that can wait
    localparam int unsigned QUEUE_BOUND = ROOM_LIMIT + 2,  // plus three pushes less one pop
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,

    // intake and lock table
    input logic                   lookup_valid,
    input logic [LINE_ADDR_W-1:0] lookup_line,
    input logic                   pin_valid,
    input logic [SFILT_WAY_W-1:0] pin_way,
    input logic                   reserve_valid,
    input logic [ LOCK_IDX_W-1:0] reserve_lock,
    input logic                   release_valid,
    input logic [LINE_ADDR_W-1:0] release_line,
    input logic [SFILT_WAY_W-1:0] release_way,
    input logic [  NUM_HOSTS-1:0] release_holders,

    // tracker
    input logic                    recall_ready,
    input logic                    recall_done_valid,
    input logic [RECALL_IDX_W-1:0] recall_done_slot,

    // registers and extent walk
    input logic [NUM_HOSTS-1:0] unresp,
    input logic                 walk_valid,
    input logic [ EXTENT_W-1:0] walk_extent,
    input logic [NUM_HOSTS-1:0] walk_hosts
);

  typedef struct packed {
    logic [TAG_BITS-1:0]  tag;
    logic [NUM_HOSTS-1:0] holders;
  } word_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    word_t            word;
  } write_t;

  typedef struct packed {
    logic                   walk;
    logic [SET_W-1:0]       set;
    logic [SFILT_WAY_W-1:0] way;
    logic [TAG_BITS-1:0]    victim_tag;
    logic [NUM_HOSTS-1:0]   hosts;
    word_t                  end_word;
    logic [LOCK_IDX_W-1:0]  lock;
  } slot_t;

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // SNOOP FILTER
  logic                    hit;
  logic [ SFILT_WAY_W-1:0] hit_way;
  logic [   NUM_HOSTS-1:0] hit_holders;
  logic                    recalling;
  logic [RECALL_IDX_W-1:0] recalling_slot;
  logic                    reserve_done;
  logic                    reserve_wait;
  logic [ SFILT_WAY_W-1:0] reserve_way;
  logic [RECALL_IDX_W-1:0] reserve_slot;
  logic                    offer_valid;
  logic [RECALL_IDX_W-1:0] offer_slot;
  logic [ LINE_ADDR_W-1:0] offer_line;
  logic [   NUM_HOSTS-1:0] offer_hosts;
  logic                    end_valid;
  logic [RECALL_IDX_W-1:0] end_slot;
  logic                    end_reserve_valid;
  logic [  LOCK_IDX_W-1:0] end_reserve_lock;
  logic [ SFILT_WAY_W-1:0] end_reserve_way;
  logic                    walk_hold;
  logic                    walk_done;
  logic                    unused_evt_recall;

  lam_sfilt #(
      .SETS    (SETS),
      .SLICE_ID(0)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .intake_sfilt_lookup_valid    (lookup_valid),
      .intake_sfilt_lookup_line     (lookup_line),
      .sfilt_intake_hit             (hit),
      .sfilt_intake_way             (hit_way),
      .sfilt_intake_holders         (hit_holders),
      .sfilt_intake_recalling       (recalling),
      .sfilt_intake_recall_slot     (recalling_slot),
      .intake_sfilt_pin_valid       (pin_valid),
      .intake_sfilt_pin_way         (pin_way),
      .intake_sfilt_reserve_valid   (reserve_valid),
      .intake_sfilt_reserve_lock    (reserve_lock),
      .sfilt_intake_reserve_done    (reserve_done),
      .sfilt_intake_reserve_wait    (reserve_wait),
      .sfilt_intake_reserve_way     (reserve_way),
      .sfilt_intake_reserve_slot    (reserve_slot),
      .lock_sfilt_release_valid     (release_valid),
      .lock_sfilt_release_line      (release_line),
      .lock_sfilt_release_way       (release_way),
      .lock_sfilt_release_holders   (release_holders),
      .sfilt_bi_recall_valid        (offer_valid),
      .sfilt_bi_recall_slot         (offer_slot),
      .sfilt_bi_recall_line         (offer_line),
      .sfilt_bi_recall_hosts        (offer_hosts),
      .bi_sfilt_recall_ready        (recall_ready),
      .bi_sfilt_recall_done_valid   (recall_done_valid),
      .bi_sfilt_recall_done_slot    (recall_done_slot),
      .sfilt_lock_recall_done_valid (end_valid),
      .sfilt_lock_recall_done_slot  (end_slot),
      .sfilt_lock_reserve_done_valid(end_reserve_valid),
      .sfilt_lock_reserve_done_lock (end_reserve_lock),
      .sfilt_lock_reserve_done_way  (end_reserve_way),
      .csr_sfilt_unresp             (unresp),
      .xtbl_sfilt_walk_valid        (walk_valid),
      .xtbl_sfilt_walk_extent       (walk_extent),
      .xtbl_sfilt_walk_hosts        (walk_hosts),
      .sfilt_intake_walk_hold       (walk_hold),
      .sfilt_xtbl_walk_done         (walk_done),
      .sfilt_evt_recall             (unused_evt_recall)
  );

  // UNIT STATE
  // The way RAMs are read through a generate loop, since a hierarchical
  // name takes no variable generate index.
  word_t [WAYS-1:0][SETS-1:0] ram_q;
  word_t [WAYS-1:0] read_word;
  slot_t [RECALL_SLOTS-1:0] unit_slot;
  write_t [WAYS-1:0][QUEUE_DEPTH-1:0] unit_queue;
  write_t [WAYS-1:0] unit_last;
  write_t [2:0] unit_push;
  word_t unit_buffer;

  for (genvar way = 0; way < WAYS; way++) begin : gen_ram
    for (genvar set = 0; set < SETS; set++) begin : gen_set
      assign ram_q[way][set] = dut.gen_way_ram[way].ram.gen_flops.memory_q[set];
    end
    assign read_word[way] = dut.gen_way_ram[way].read_data;
  end

  assign unit_slot = dut.slot_q;
  assign unit_queue = dut.queue_q;
  assign unit_last = dut.last_q;
  assign unit_push = dut.push_write;
  assign unit_buffer = dut.buffer_word_q;

  // The word of every way as the unit stores it: the RAM with the queued
  // writes on top, oldest first.
  word_t [SETS-1:0][WAYS-1:0] unit_word;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        unit_word[set][way] = ram_q[way][set];
        for (int index = 0; index < QUEUE_DEPTH; index++) begin
          if ((COUNT_W'(index) < dut.queue_count_q[way])
              && (unit_queue[way][index].set == SET_W'(set))) begin
            unit_word[set][way] = unit_queue[way][index].word;
          end
        end
      end
    end
  end

  // LINE FIELDS
  logic lookup_q;
  logic [LINE_ADDR_W-1:0] lookup_line_q;
  logic [SET_W-1:0] row_set;
  logic [TAG_BITS-1:0] row_tag;
  logic [SET_W-1:0] release_set;
  logic [TAG_BITS-1:0] release_tag;

  always_ff @(posedge clk) begin
    lookup_q <= rst_n && lookup_valid;
    lookup_line_q <= lookup_line;
  end

  assign row_set = lookup_line_q[SET_W:1];
  assign row_tag = lookup_line_q[LINE_ADDR_W-1:SET_W+1];
  assign release_set = release_line[SET_W:1];
  assign release_tag = release_line[LINE_ADDR_W-1:SET_W+1];

  // SHADOW STATE
  // Per way: valid, pinned, Recalling, its line's tag and its holders. Per
  // recall slot: busy, walk or reservation, its way, the victim's tag and
  // hosts, the word its end writes, its lock entry, and whether the tracker
  // has taken it and reported it done.
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] pinned_q;
  logic [SETS-1:0][WAYS-1:0] recalling_q;
  logic [SETS-1:0][WAYS-1:0][TAG_BITS-1:0] tag_q;
  logic [SETS-1:0][WAYS-1:0][NUM_HOSTS-1:0] holders_q;

  logic [RECALL_SLOTS-1:0] busy_q;
  logic [RECALL_SLOTS-1:0] walk_q;
  logic [RECALL_SLOTS-1:0] taken_q;
  logic [RECALL_SLOTS-1:0] done_q;
  logic [RECALL_SLOTS-1:0][SET_W-1:0] slot_set_q;
  logic [RECALL_SLOTS-1:0][SFILT_WAY_W-1:0] slot_way_q;
  logic [RECALL_SLOTS-1:0][TAG_BITS-1:0] victim_tag_q;
  logic [RECALL_SLOTS-1:0][NUM_HOSTS-1:0] hosts_q;
  logic [RECALL_SLOTS-1:0][TAG_BITS-1:0] end_tag_q;
  logic [RECALL_SLOTS-1:0][NUM_HOSTS-1:0] end_holders_q;
  logic [RECALL_SLOTS-1:0][LOCK_IDX_W-1:0] lock_q;

  // THIS CYCLE
  // The release and the recall end of this cycle are applied first, as the
  // unit's row view does. The lookup at intake 2 sees the result.
  logic release_keep;
  logic [SET_W-1:0] end_set;
  logic [SFILT_WAY_W-1:0] end_way;
  logic [SETS-1:0][WAYS-1:0] valid_now;
  logic [SETS-1:0][WAYS-1:0] pinned_now;
  logic [SETS-1:0][WAYS-1:0] recalling_now;
  logic [SETS-1:0][WAYS-1:0][TAG_BITS-1:0] tag_now;
  logic [SETS-1:0][WAYS-1:0][NUM_HOSTS-1:0] holders_now;

  assign release_keep = release_valid && valid_q[release_set][release_way]
      && pinned_q[release_set][release_way] && !recalling_q[release_set][release_way];
  assign end_set = slot_set_q[end_slot];
  assign end_way = slot_way_q[end_slot];

  always_comb begin
    valid_now = valid_q;
    pinned_now = pinned_q;
    recalling_now = recalling_q;
    tag_now = tag_q;
    holders_now = holders_q;
    if (release_keep) begin
      pinned_now[release_set][release_way] = 1'b0;
      valid_now[release_set][release_way] = (release_holders != '0);
      holders_now[release_set][release_way] = release_holders;
    end
    if (end_valid) begin
      recalling_now[end_set][end_way] = 1'b0;
      tag_now[end_set][end_way] = end_tag_q[end_slot];
      holders_now[end_set][end_way] = end_holders_q[end_slot];
      valid_now[end_set][end_way] = !walk_q[end_slot] || (end_holders_q[end_slot] != '0);
      if (!walk_q[end_slot]) begin
        pinned_now[end_set][end_way] = 1'b1;
      end
    end
  end

  // LOOKUP
  logic [WAYS-1:0] line_match;
  logic [WAYS-1:0] expect_hit_ways;
  logic [WAYS-1:0] expect_recall_ways;
  logic expect_hit;
  logic expect_recalling;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      line_match[way] = valid_now[row_set][way] && (tag_now[row_set][way] == row_tag);
    end
  end

  assign expect_hit_ways = line_match & ~recalling_now[row_set];
  assign expect_recall_ways = line_match & recalling_now[row_set];
  assign expect_hit = lookup_q && (expect_hit_ways != '0);
  assign expect_recalling = lookup_q && (expect_recall_ways != '0);

  // RESERVATION
  // The unit's choice is taken from inside it and checked against the
  // shadow, which then follows it.
  logic reserve_take;
  logic reserve_recall;
  logic [SFILT_WAY_W-1:0] victim_way;
  logic [RECALL_IDX_W-1:0] free_slot;
  logic [WAYS-1:0] candidate;
  logic [NUM_HOSTS-1:0] victim_holders;
  logic reserve_request;
  logic [RECALL_SLOTS-1:0] line_reserved;

  assign reserve_take = dut.reserve_take;
  assign reserve_recall = dut.reserve_recall;
  assign victim_way = dut.victim_way;
  assign free_slot = dut.free_slot;
  assign candidate = ~pinned_q[row_set] & ~recalling_q[row_set];
  assign victim_holders = valid_q[row_set][victim_way]
      ? (holders_q[row_set][victim_way] & ~unresp) : '0;
  assign reserve_request = lookup_q && reserve_valid && (candidate != '0);

  // The victim comes from the candidates whose write queue has room, and
  // from every candidate only when none has room.
  logic [WAYS-1:0] room;
  logic [WAYS-1:0] pool;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      room[way] = (dut.queue_count_q[way] <= COUNT_W'(ROOM_LIMIT));
    end
  end

  assign pool = ((candidate & room) != '0) ? (candidate & room) : candidate;

  always_comb begin
    for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
      line_reserved[slot] = busy_q[slot] && !walk_q[slot] && (slot_set_q[slot] == row_set)
          && (end_tag_q[slot] == row_tag);
    end
  end

  // WALK RECALL
  localparam logic [1:0] WALK_IDLE = 2'd0;  // encodings of the unit's walk states
  localparam logic [1:0] WALK_READ = 2'd1;

  logic walk_start;
  logic [SET_W-1:0] walk_set;
  logic [SFILT_WAY_W-1:0] walk_way;
  logic [NUM_HOSTS-1:0] walk_recall_hosts;
  logic walk_valid_q;
  logic [EXTENT_W-1:0] walk_extent_q;
  logic [NUM_HOSTS-1:0] walk_hosts_q;

  assign walk_start = dut.walk_start;
  assign walk_set = dut.buffer_set_q;
  assign walk_way = dut.buffer_way_q;
  assign walk_recall_hosts = holders_q[walk_set][walk_way] & walk_hosts & ~unresp;

  // SHADOW UPDATE
  logic offer_take;
  logic take_q;
  logic recall_q;
  logic [SFILT_WAY_W-1:0] victim_way_q;
  logic [RECALL_IDX_W-1:0] free_slot_q;

  assign offer_take = offer_valid && recall_ready;

  always_ff @(posedge clk) begin
    walk_valid_q <= rst_n && walk_valid;
    walk_extent_q <= walk_extent;
    walk_hosts_q <= walk_hosts;
    take_q <= rst_n && reserve_take;
    recall_q <= rst_n && reserve_recall;
    victim_way_q <= victim_way;
    free_slot_q <= free_slot;
    if (!rst_n) begin
      valid_q <= '0;
      pinned_q <= '0;
      recalling_q <= '0;
      busy_q <= '0;
      taken_q <= '0;
      done_q <= '0;
    end else begin
      valid_q <= valid_now;
      pinned_q <= pinned_now;
      recalling_q <= recalling_now;
      tag_q <= tag_now;
      holders_q <= holders_now;

      if (end_valid) begin
        busy_q[end_slot]  <= 1'b0;
        taken_q[end_slot] <= 1'b0;
        done_q[end_slot]  <= 1'b0;
      end
      if (offer_take) begin
        taken_q[offer_slot] <= 1'b1;
      end
      if (recall_done_valid) begin
        done_q[recall_done_slot] <= 1'b1;
      end

      if (pin_valid) begin
        pinned_q[row_set][pin_way] <= 1'b1;
      end

      if (reserve_take) begin
        valid_q[row_set][victim_way] <= 1'b1;
        pinned_q[row_set][victim_way] <= 1'b1;
        tag_q[row_set][victim_way] <= row_tag;
        holders_q[row_set][victim_way] <= '0;
      end
      if (reserve_recall) begin
        recalling_q[row_set][victim_way] <= 1'b1;
        busy_q[free_slot] <= 1'b1;
        walk_q[free_slot] <= 1'b0;
        taken_q[free_slot] <= 1'b0;
        done_q[free_slot] <= 1'b0;
        slot_set_q[free_slot] <= row_set;
        slot_way_q[free_slot] <= victim_way;
        victim_tag_q[free_slot] <= tag_q[row_set][victim_way];
        hosts_q[free_slot] <= victim_holders;
        end_tag_q[free_slot] <= row_tag;
        end_holders_q[free_slot] <= '0;
        lock_q[free_slot] <= reserve_lock;
      end

      if (walk_start) begin
        recalling_q[walk_set][walk_way] <= 1'b1;
        busy_q[free_slot] <= 1'b1;
        walk_q[free_slot] <= 1'b1;
        taken_q[free_slot] <= 1'b0;
        done_q[free_slot] <= (walk_recall_hosts == '0);
        slot_set_q[free_slot] <= walk_set;
        slot_way_q[free_slot] <= walk_way;
        victim_tag_q[free_slot] <= tag_q[walk_set][walk_way];
        hosts_q[free_slot] <= walk_recall_hosts;
        end_tag_q[free_slot] <= tag_q[walk_set][walk_way];
        end_holders_q[free_slot] <= holders_q[walk_set][walk_way] & ~walk_hosts;
        lock_q[free_slot] <= '0;
      end
    end
  end

  // ENVIRONMENT
  // Each assumption is a rule that the slice keeps:
  // - lines are of this slice, and only the low tag bits vary
  // - a pin comes with the lookup's hit at intake 2, for a way no entry pins
  // - a reservation comes with a lookup that neither hits nor finds the
  //   line Recalling, and never for a line whose reservation still waits
  // - a release names a way pinned by its own line, or a way nobody pins
  // - the tracker reports a recall done once, after taking it
  // - the extent and hosts of a walk hold until it is done, and the walk
  //   request falls only once the walk is done
  always_comb begin
    if (!rst_n) begin
      assume (!lookup_valid && !pin_valid && !reserve_valid && !release_valid
              && !recall_done_valid && !walk_valid);
    end else begin
      if (lookup_valid) begin
        assume (lookup_line[0] == 1'b0);
        assume ((lookup_line >> (SET_W + 1 + TAG_INDEX_W)) == '0);
      end
      if (release_valid) begin
        assume (release_line[0] == 1'b0);
        assume ((release_line >> (SET_W + 1 + TAG_INDEX_W)) == '0);
      end
      if (pin_valid) begin
        assume (expect_hit && !reserve_valid);
        assume (expect_hit_ways[pin_way] && !pinned_now[row_set][pin_way]);
      end
      if (reserve_valid) begin
        assume (lookup_q && !expect_hit && !expect_recalling);
        assume (line_reserved == '0);
      end
      if (release_valid && pinned_q[release_set][release_way]) begin
        assume (tag_q[release_set][release_way] == release_tag);
      end
      if (recall_done_valid) begin
        assume (taken_q[recall_done_slot] && !done_q[recall_done_slot]);
      end
      if (walk_valid && walk_valid_q) begin
        assume ((walk_extent == walk_extent_q) && (walk_hosts == walk_hosts_q));
      end
      if (walk_valid_q && !walk_valid) begin
        assume (walk_done);
      end
    end
  end

  // PROPERTIES
  int unsigned busy_count;
  int unsigned recalling_count;

  always_comb begin
    busy_count = 0;
    recalling_count = 0;
    if (rst_n) begin

      // one line per way: valid ways of a set hold different lines, and a
      // lookup finds its line in one way at most
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          for (int other = way + 1; other < WAYS; other++) begin
            if (valid_q[set][way] && valid_q[set][other]) begin
              assert (tag_q[set][way] != tag_q[set][other]);
            end
          end
        end
      end
      if (lookup_q) begin
        assert ((line_match & (line_match - 1'b1)) == '0);
        assert ((dut.hit_ways & (dut.hit_ways - 1'b1)) == '0);
      end

      // lookup result against the shadow
      assert (hit == expect_hit);
      assert (recalling == expect_recalling);
      if (expect_hit) begin
        assert (expect_hit_ways[hit_way]);
        assert (hit_holders == (holders_now[row_set][hit_way] & ~unresp));
      end
      if (expect_recalling) begin
        assert (expect_recall_ways[slot_way_q[recalling_slot]] && busy_q[recalling_slot]
                && (slot_set_q[recalling_slot] == row_set));
      end

      // a pinned way is never a victim, never recalled by the walk and
      // never retagged: only a release writes it
      if (reserve_take || reserve_recall) begin
        assert (reserve_request && pool[victim_way]);
        assert (!pinned_q[row_set][victim_way] && !recalling_q[row_set][victim_way]);
        if ((pool & ~valid_q[row_set]) != '0) begin
          assert (!valid_q[row_set][victim_way]);
        end
      end
      if (reserve_take) begin
        assert (victim_holders == '0);
      end
      if (reserve_recall) begin
        assert ((victim_holders != '0) && !busy_q[free_slot]);
      end
      if (reserve_request && (victim_holders == '0) && dut.reserve_room) begin
        assert (reserve_take);
      end
      if (reserve_request && (victim_holders != '0) && (busy_q != '1)) begin
        assert (reserve_recall);
      end
      if (walk_start) begin
        assert (valid_q[walk_set][walk_way] && !pinned_q[walk_set][walk_way]
                && !recalling_q[walk_set][walk_way] && !busy_q[free_slot]);
        assert (dut.walk_hosts == walk_recall_hosts);
      end
      if (dut.push_valid[0]) begin
        assert (pinned_q[unit_push[0].set][dut.push_way[0]]);
      end
      for (int push = 1; push < 3; push++) begin
        if (dut.push_valid[push]) begin
          assert (!pinned_q[unit_push[push].set][dut.push_way[push]]);
        end
      end
      assert (dut.push_valid[0] == (release_keep && (release_holders != '0)));
      assert (take_q == reserve_done);
      assert (recall_q == reserve_wait);
      if (take_q || recall_q) begin
        assert (reserve_way == victim_way_q);
      end
      if (recall_q) begin
        assert (reserve_slot == free_slot_q);
      end

      // a Recalling way and its busy recall slot agree one to one
      for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
        busy_count += int'(busy_q[slot]);
        if (busy_q[slot]) begin
          assert (recalling_q[slot_set_q[slot]][slot_way_q[slot]]);
          for (int other = slot + 1; other < RECALL_SLOTS; other++) begin
            if (busy_q[other]) begin
              assert ((slot_set_q[slot] != slot_set_q[other])
                      || (slot_way_q[slot] != slot_way_q[other]));
            end
          end
        end
      end
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          recalling_count += int'(recalling_q[set][way]);
        end
      end
      assert (busy_count == recalling_count);

      // a recall ends only once done, and retags only its own way
      if (end_valid) begin
        assert (busy_q[end_slot] && done_q[end_slot]);
        assert (dut.end_entry.set == end_set && dut.end_entry.way == end_way);
        assert (dut.push_valid[1] == (!walk_q[end_slot] || (end_holders_q[end_slot] != '0)));
        if (dut.push_valid[1]) begin
          assert ((unit_push[1].set == end_set) && (dut.push_way[1] == end_way)
                  && (unit_push[1].word.tag == end_tag_q[end_slot])
                  && (unit_push[1].word.holders == end_holders_q[end_slot]));
        end
      end
      assert (end_reserve_valid == (end_valid && !walk_q[end_slot]));
      if (end_reserve_valid) begin
        assert ((end_reserve_lock == lock_q[end_slot]) && (end_reserve_way == end_way));
      end

      // tracker handshake
      if (offer_valid) begin
        assert (busy_q[offer_slot] && !taken_q[offer_slot] && !done_q[offer_slot]);
        assert (offer_hosts == hosts_q[offer_slot] && (offer_hosts != '0));
        assert (offer_line == {victim_tag_q[offer_slot], slot_set_q[offer_slot], 1'b0});
      end

      // write queues never overflow
      for (int way = 0; way < WAYS; way++) begin
        assert (dut.queue_count_next[way] <= COUNT_W'(QUEUE_BOUND));
        assert (dut.queue_count_q[way] <= COUNT_W'(QUEUE_BOUND));
      end

      // unit state against the shadow
      assert (dut.valid_q == valid_q);
      assert (dut.pinned_q == pinned_q);
      assert (dut.recalling_q == recalling_q);
      assert (dut.slot_busy_q == busy_q);
      assert (dut.slot_done_q == done_q);
    end

    if (rst_n && INDUCTION) begin

      // shadow invariants
      assert ((pinned_q & ~valid_q) == '0);
      assert ((recalling_q & ~valid_q) == '0);
      assert ((pinned_q & recalling_q) == '0);
      for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
        if (busy_q[slot]) begin
          assert (victim_tag_q[slot] == tag_q[slot_set_q[slot]][slot_way_q[slot]]);
          if (walk_q[slot]) begin
            assert (end_tag_q[slot] == victim_tag_q[slot]);
          end else begin
            assert (end_holders_q[slot] == '0);
            for (int way = 0; way < WAYS; way++) begin
              assert (!valid_q[slot_set_q[slot]][way]
                      || (tag_q[slot_set_q[slot]][way] != end_tag_q[slot]));
            end
            for (int other = slot + 1; other < RECALL_SLOTS; other++) begin
              if (busy_q[other] && !walk_q[other]) begin
                assert ((slot_set_q[slot] != slot_set_q[other])
                        || (end_tag_q[slot] != end_tag_q[other]));
              end
            end
          end
          if (!taken_q[slot] && !done_q[slot]) begin
            assert (hosts_q[slot] != '0);
          end
          if (done_q[slot] && !walk_q[slot]) begin
            assert (taken_q[slot]);
          end
        end else begin
          assert (!taken_q[slot] && !done_q[slot]);
        end
      end

      // presented lines only: every tag held is in range
      if (lookup_q) begin
        assert ((row_tag >> TAG_INDEX_W) == '0);
      end
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (valid_q[set][way]) begin
            assert ((tag_q[set][way] >> TAG_INDEX_W) == '0);
          end
        end
      end
      for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
        if (busy_q[slot]) begin
          assert ((victim_tag_q[slot] >> TAG_INDEX_W) == '0);
          assert ((end_tag_q[slot] >> TAG_INDEX_W) == '0);
        end
      end
      for (int way = 0; way < WAYS; way++) begin
        for (int index = 0; index < QUEUE_DEPTH; index++) begin
          if (COUNT_W'(index) < dut.queue_count_q[way]) begin
            assert ((unit_queue[way][index].word.tag >> TAG_INDEX_W) == '0);
          end
        end
        if (dut.last_valid_q[way]) begin
          assert ((unit_last[way].word.tag >> TAG_INDEX_W) == '0);
        end
      end

      // recall slots and the offer
      for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
        assert (dut.slot_send_q[slot] == (busy_q[slot] && !taken_q[slot] && !done_q[slot]
                && !(dut.offer_valid_q && (dut.offer_slot_q == RECALL_IDX_W'(slot)))));
        if (busy_q[slot]) begin
          assert (unit_slot[slot].walk == walk_q[slot]);
          assert (unit_slot[slot].set == slot_set_q[slot]);
          assert (unit_slot[slot].way == slot_way_q[slot]);
          assert (unit_slot[slot].victim_tag == victim_tag_q[slot]);
          assert (unit_slot[slot].hosts == hosts_q[slot]);
          assert (unit_slot[slot].end_word.tag == end_tag_q[slot]);
          assert (unit_slot[slot].end_word.holders == end_holders_q[slot]);
          if (!walk_q[slot]) begin
            assert (unit_slot[slot].lock == lock_q[slot]);
          end
        end
      end

      // stored words
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (valid_q[set][way]) begin
            assert (unit_word[set][way].tag == tag_q[set][way]);
            assert (unit_word[set][way].holders == holders_q[set][way]);
          end
        end
      end

      // the last write made, and the row read in the cycle before
      assert (dut.row_lookup_q == lookup_q);
      assert (!(lookup_q && dut.row_walk_q));
      if (lookup_q) begin
        assert ((dut.row_set_q == row_set) && (dut.row_tag_q == row_tag));
      end
      for (int way = 0; way < WAYS; way++) begin
        if (dut.last_valid_q[way]) begin
          assert (ram_q[way][unit_last[way].set] == unit_last[way].word);
        end
        if ((lookup_q || dut.row_walk_q)
            && !(dut.last_valid_q[way] && (unit_last[way].set == dut.row_set_q))) begin
          assert (read_word[way] == ram_q[way][dut.row_set_q]);
        end
      end

      // walk buffer
      if (dut.row_walk_q) begin
        assert (dut.walk_state_q == WALK_READ);
      end
      if (dut.walk_state_q != WALK_IDLE) begin
        assert (walk_valid_q);
      end
      if (dut.buffer_valid_q) begin
        assert (dut.walk_state_q == WALK_READ);
        assert (valid_q[walk_set][walk_way] && !pinned_q[walk_set][walk_way]
                && !recalling_q[walk_set][walk_way]);
        assert (unit_buffer.tag == tag_q[walk_set][walk_way]);
        assert (unit_buffer.holders == holders_q[walk_set][walk_way]);
      end
    end
  end

  // ONE LINE A WAY
  // No two valid ways of a set store one line, Recalling ways included, and
  // a lookup's line matches one way of its row at most.
  logic line_in_one_way;

  always_comb begin
    line_in_one_way = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int other = way + 1; other < WAYS; other++) begin
          if (dut.valid_q[set][way] && dut.valid_q[set][other]
              && (unit_word[set][way].tag == unit_word[set][other].tag)) begin
            line_in_one_way = 1'b0;
          end
        end
      end
    end
    if (lookup_q && ((dut.row_match & (dut.row_match - 1'b1)) != '0)) begin
      line_in_one_way = 1'b0;
    end
    if (rst_n) begin
      line_in_one_way_a : assert (line_in_one_way);
    end
  end

  // PINNED WAYS KEPT
  // A pinned way is never a victim, never Recalling, never taken by a walk
  // recall, and only a release of its own line writes it. Unless this
  // cycle's release ends the pin, the way is still valid and pinned with
  // the same line in the next cycle.
  logic [SETS-1:0][WAYS-1:0] pin_stays;
  logic [SETS-1:0][WAYS-1:0] pin_stays_q;
  logic [SETS-1:0][WAYS-1:0][TAG_BITS-1:0] pinned_tag_q;
  logic pinned_way_kept;

  always_comb begin
    pin_stays = dut.pinned_q;
    if (dut.release_keep) begin
      pin_stays[release_set][release_way] = 1'b0;
    end

    pinned_way_kept = ((dut.pinned_q & dut.recalling_q) == '0);
    if ((reserve_take || reserve_recall) && dut.pinned_q[dut.row_set_q][victim_way]) begin
      pinned_way_kept = 1'b0;
    end
    if (walk_start && dut.pinned_q[walk_set][walk_way]) begin
      pinned_way_kept = 1'b0;
    end
    if (end_valid && dut.pinned_q[dut.end_entry.set][dut.end_entry.way]) begin
      pinned_way_kept = 1'b0;
    end
    for (int push = 1; push < 3; push++) begin
      if (dut.push_valid[push] && dut.pinned_q[unit_push[push].set][dut.push_way[push]]) begin
        pinned_way_kept = 1'b0;
      end
    end
    if (dut.push_valid[0]
        && (unit_push[0].word.tag != unit_word[unit_push[0].set][dut.push_way[0]].tag)) begin
      pinned_way_kept = 1'b0;
    end
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (pin_stays_q[set][way] && !(dut.valid_q[set][way] && dut.pinned_q[set][way]
            && (unit_word[set][way].tag == pinned_tag_q[set][way]))) begin
          pinned_way_kept = 1'b0;
        end
      end
    end
    if (rst_n) begin
      pinned_way_kept_a : assert (pinned_way_kept);
    end
  end

  always_ff @(posedge clk) begin
    pin_stays_q <= rst_n ? pin_stays : '0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        pinned_tag_q[set][way] <= unit_word[set][way].tag;
      end
    end
  end

  // SETS NOT YET FULLY READ
  // A set is unread from the start of a walk until a walk row of it finds
  // no way of the extent that is locked or has a removed host. The walk
  // never passes an unread set other than the one whose row is in flight,
  // and it leaves WALK_READ only once no set is unread.
  localparam logic [1:0] WALK_WAIT = 2'd2;
  localparam logic [1:0] WALK_DONE = 2'd3;

  logic [WAYS-1:0] row_open;
  logic [SETS-1:0] unread_q;
  logic walk_keeps_unread;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      row_open[way] = valid_now[dut.row_set_q][way] && !recalling_now[dut.row_set_q][way]
          && (tag_now[dut.row_set_q][way][TAG_BITS-1-:EXTENT_W] == walk_extent)
          && (pinned_now[dut.row_set_q][way]
              || ((holders_now[dut.row_set_q][way] & walk_hosts) != '0));
    end
    walk_keeps_unread = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      if ((dut.walk_state_q == WALK_READ) && unread_q[set]
          && !(dut.row_walk_q && (dut.row_set_q == SET_W'(set)))
          && (dut.walk_set_q > (SET_W + 1)'(set))) begin
        walk_keeps_unread = 1'b0;
      end
    end
    if (((dut.walk_state_q == WALK_WAIT) || (dut.walk_state_q == WALK_DONE))
        && (unread_q != '0)) begin
      walk_keeps_unread = 1'b0;
    end
    if (rst_n) begin
      walk_keeps_unread_a : assert (walk_keeps_unread);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (dut.walk_state_q == WALK_IDLE)) begin
      unread_q <= '1;
    end else if (dut.row_walk_q) begin
      unread_q[dut.row_set_q] <= (row_open != '0);
    end
  end

  // a row to read again while the walk already holds a lower set
  logic walk_holds_lower;

  assign walk_holds_lower = dut.row_walk_q && (row_open != '0)
      && (dut.walk_set_q < {1'b0, dut.row_set_q});

  // REACHABILITY
  int unsigned valid_count;

  always_comb begin
    valid_count = 0;
    for (int way = 0; way < WAYS; way++) begin
      valid_count += int'(valid_q[0][way]);
    end
    if (rst_n) begin
      cover (reserve_recall);
      cover (end_reserve_valid);
      cover (end_valid && walk_q[end_slot]);
      cover (expect_recalling);
      cover (expect_hit && take_q);
      cover (release_keep && end_valid);
      cover (dut.queue_count_q[0] == COUNT_W'(2));
      cover (lookup_q && reserve_valid && (candidate == '0));
      cover ((valid_count == WAYS) && reserve_take);
      cover (walk_holds_lower);
      cover (walk_holds_lower && dut.buffer_valid_q);
      cover (dut.walk_state_q == WALK_DONE);
      cover ((reserve_take || reserve_recall) && (pin_stays_q[dut.row_set_q] != '0));
    end
  end

endmodule
