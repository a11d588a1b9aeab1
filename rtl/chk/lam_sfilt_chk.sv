// Assertions for lam_sfilt, bound into every instance.
module lam_sfilt_chk
  import lam_pkg::*;
#(
    parameter int unsigned SETS = SFILT_SETS,
    localparam int unsigned WAYS = SFILT_WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - 1 - SET_W,
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned PUSHES = 3,
    localparam int unsigned WORD_W = TAG_BITS + NUM_HOSTS,
    localparam int unsigned WRITE_W = SET_W + WORD_W,
    localparam int unsigned SLOT_W = 1 + SET_W + SFILT_WAY_W + TAG_BITS + NUM_HOSTS + WORD_W
        + LOCK_IDX_W
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [        SETS-1:0][       WAYS-1:0] valid_q,
    input logic [        SETS-1:0][       WAYS-1:0] pinned_q,
    input logic [        SETS-1:0][       WAYS-1:0] recalling_q,
    input logic [RECALL_SLOTS-1:0]                  slot_busy_q,
    input logic [RECALL_SLOTS-1:0]                  slot_send_q,
    input logic [RECALL_SLOTS-1:0]                  slot_done_q,
    input logic [RECALL_SLOTS-1:0][     SLOT_W-1:0] slot_q,
    input logic                                     offer_valid_q,
    input logic [RECALL_IDX_W-1:0]                  offer_slot_q,
    input logic [        WAYS-1:0][    COUNT_W-1:0] queue_count_q,
    input logic [        WAYS-1:0][    COUNT_W-1:0] queue_count_next,
    input logic [      PUSHES-1:0]                  push_valid,
    input logic [      PUSHES-1:0][SFILT_WAY_W-1:0] push_way,
    input logic [      PUSHES-1:0][    WRITE_W-1:0] push_write,
    input logic                                     row_lookup_q,
    input logic                                     row_walk_q,
    input logic [       SET_W-1:0]                  row_set_q,
    input logic [    TAG_BITS-1:0]                  row_tag_q,
    input logic [        WAYS-1:0][     WORD_W-1:0] row_word_stored,
    input logic [        WAYS-1:0]                  row_valid,
    input logic [        WAYS-1:0]                  row_pinned,
    input logic [        WAYS-1:0]                  row_recalling,
    input logic [        WAYS-1:0][     WORD_W-1:0] row_word,
    input logic [        WAYS-1:0]                  hit_ways,
    input logic [        WAYS-1:0]                  candidate,
    input logic [        WAYS-1:0]                  room,
    input logic [        WAYS-1:0]                  pool,
    input logic [ SFILT_WAY_W-1:0]                  victim_way,
    input logic [   NUM_HOSTS-1:0]                  victim_holders,
    input logic                                     reserve_room,
    input logic                                     reserve_take,
    input logic                                     reserve_recall,
    input logic [RECALL_IDX_W-1:0]                  free_slot,
    input logic                                     release_keep,
    input logic [       SET_W-1:0]                  release_set,
    input logic [    TAG_BITS-1:0]                  release_tag,
    input logic                                     end_valid,
    input logic [RECALL_IDX_W-1:0]                  end_slot,
    input logic                                     walk_start,
    input logic                                     buffer_valid_q,
    input logic [         SET_W:0]                  walk_set_q,
    input logic [       SET_W-1:0]                  buffer_set_q,
    input logic [ SFILT_WAY_W-1:0]                  buffer_way_q,
    input logic                                     intake_sfilt_pin_valid,
    input logic [ SFILT_WAY_W-1:0]                  intake_sfilt_pin_way,
    input logic                                     intake_sfilt_reserve_valid,
    input logic [  LOCK_IDX_W-1:0]                  intake_sfilt_reserve_lock,
    input logic                                     sfilt_intake_hit,
    input logic [ SFILT_WAY_W-1:0]                  sfilt_intake_way,
    input logic                                     sfilt_intake_recalling,
    input logic [RECALL_IDX_W-1:0]                  sfilt_intake_recall_slot,
    input logic                                     sfilt_intake_reserve_done,
    input logic                                     sfilt_intake_reserve_wait,
    input logic [RECALL_IDX_W-1:0]                  sfilt_intake_reserve_slot,
    input logic                                     lock_sfilt_release_valid,
    input logic [ SFILT_WAY_W-1:0]                  lock_sfilt_release_way,
    input logic                                     sfilt_bi_recall_valid,
    input logic [RECALL_IDX_W-1:0]                  sfilt_bi_recall_slot,
    input logic [ LINE_ADDR_W-1:0]                  sfilt_bi_recall_line,
    input logic [   NUM_HOSTS-1:0]                  sfilt_bi_recall_hosts,
    input logic                                     bi_sfilt_recall_ready,
    input logic                                     bi_sfilt_recall_done_valid,
    input logic [RECALL_IDX_W-1:0]                  bi_sfilt_recall_done_slot,
    input logic                                     sfilt_lock_recall_done_valid,
    input logic                                     sfilt_lock_reserve_done_valid,
    input logic [  LOCK_IDX_W-1:0]                  sfilt_lock_reserve_done_lock,
    input logic                                     xtbl_sfilt_walk_valid,
    input logic [    EXTENT_W-1:0]                  xtbl_sfilt_walk_extent,
    input logic [   NUM_HOSTS-1:0]                  xtbl_sfilt_walk_hosts,
    input logic                                     sfilt_intake_walk_hold,
    input logic                                     sfilt_xtbl_walk_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  // RECORDS
  // The same layouts as in lam_sfilt.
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

  slot_t [RECALL_SLOTS-1:0] slots;
  write_t [PUSHES-1:0] pushes;
  word_t [WAYS-1:0] row_stored;
  word_t [WAYS-1:0] row_view;

  assign slots = slot_q;
  assign pushes = push_write;
  assign row_stored = row_word_stored;
  assign row_view = row_word;

  default disable iff (!rst_n);

  // SHADOW OF THE WAY RAMS
  // Every queued write lands here at once, so a row read at intake 1 and
  // completed by the bypass must equal it.
  word_t shadow_q[SETS][WAYS];

  always_ff @(posedge clk) begin
    for (int push = 0; push < PUSHES; push++) begin
      if (push_valid[push]) begin
        shadow_q[pushes[push].set][push_way[push]] <= pushes[push].word;
      end
    end
  end

  // SLOT AND PUSH FIELDS
  logic [RECALL_SLOTS-1:0] slot_walk;
  logic [RECALL_SLOTS-1:0][SET_W-1:0] slot_set;
  logic [RECALL_SLOTS-1:0][SFILT_WAY_W-1:0] slot_way;
  logic [RECALL_SLOTS-1:0][LOCK_IDX_W-1:0] slot_lock;
  logic [RECALL_SLOTS-1:0][TAG_BITS-1:0] slot_victim_tag;
  logic [RECALL_SLOTS-1:0][TAG_BITS-1:0] slot_end_tag;
  logic [PUSHES-1:0][SET_W-1:0] push_set;

  always_comb begin
    for (int slot = 0; slot < RECALL_SLOTS; slot++) begin
      slot_walk[slot] = slots[slot].walk;
      slot_set[slot]  = slots[slot].set;
      slot_way[slot]  = slots[slot].way;
      slot_lock[slot] = slots[slot].lock;
      slot_victim_tag[slot] = slots[slot].victim_tag;
      slot_end_tag[slot] = slots[slot].end_word.tag;
    end
    for (int push = 0; push < PUSHES; push++) begin
      push_set[push] = pushes[push].set;
    end
  end

  // WAY STATE
  pinned_way_valid_a :
  assert property ((pinned_q & ~valid_q) == '0);

  recalling_way_valid_a :
  assert property ((recalling_q & ~valid_q) == '0);

  pinned_not_recalling_a :
  assert property ((pinned_q & recalling_q) == '0);

  // A Recalling way has exactly one busy slot: each busy slot names its own
  // Recalling way, and the counts agree.
  recalling_ways_match_slots_a :
  assert property ($countones(recalling_q) == $countones(slot_busy_q));

  for (genvar slot = 0; slot < RECALL_SLOTS; slot++) begin : gen_slot
    slot_way_recalling_a :
    assert property (slot_busy_q[slot] |-> recalling_q[slot_set[slot]][slot_way[slot]]);

    slot_send_busy_a :
    assert property (slot_send_q[slot] |-> slot_busy_q[slot]);

    slot_done_sent_a :
    assert property (slot_done_q[slot] |-> slot_busy_q[slot] && !slot_send_q[slot]
        && !(offer_valid_q && (offer_slot_q == RECALL_IDX_W'(slot))));

    // A Recalling way keeps its victim's line until the end, and a walk
    // recall gives the same line back.
    slot_way_keeps_victim_a :
    assert property (slot_busy_q[slot] |->
        shadow_q[slot_set[slot]][slot_way[slot]].tag == slot_victim_tag[slot]);

    walk_end_same_line_a :
    assert property (slot_busy_q[slot] && slot_walk[slot] |->
        slot_end_tag[slot] == slot_victim_tag[slot]);

    // One reservation a line: the line a slot will take is in no valid way
    // of its set and in no other waiting reservation.
    for (genvar way = 0; way < WAYS; way++) begin : gen_end_way
      end_line_not_held_a :
      assert property (slot_busy_q[slot] && !slot_walk[slot] && valid_q[slot_set[slot]][way] |->
          shadow_q[slot_set[slot]][way].tag != slot_end_tag[slot]);
    end

    for (genvar other = slot + 1; other < RECALL_SLOTS; other++) begin : gen_other
      end_lines_apart_a :
      assert property (slot_busy_q[slot] && slot_busy_q[other] && !slot_walk[slot]
          && !slot_walk[other] |->
          (slot_set[slot] != slot_set[other]) || (slot_end_tag[slot] != slot_end_tag[other]));

      slots_own_ways_a :
      assert property (slot_busy_q[slot] && slot_busy_q[other] |->
          (slot_set[slot] != slot_set[other]) || (slot_way[slot] != slot_way[other]));
    end
  end

  // LOOKUP
  // The bypass must give the row as written before it, for every valid way.
  for (genvar way = 0; way < WAYS; way++) begin : gen_row
    row_sees_every_write_a :
    assert property ((row_lookup_q || row_walk_q) && valid_q[row_set_q][way] |->
        row_stored[way] == shadow_q[row_set_q][way]);
  end

  one_way_per_line_a :
  assert property (row_lookup_q |-> $onehot0(hit_ways));

  // No two valid ways of the row hold one line, Recalling ways included.
  for (genvar way = 0; way < WAYS; way++) begin : gen_row_pair
    for (genvar other = way + 1; other < WAYS; other++) begin : gen_other
      row_line_in_one_way_a :
      assert property ((row_lookup_q || row_walk_q) && row_valid[way] && row_valid[other] |->
          row_view[way].tag != row_view[other].tag);
    end
  end

  // Every set written in the cycle before holds each line in one valid way
  // at most. A way turns valid or changes its line only by a write, so the
  // written sets are the only ones to check.
  logic [PUSHES-1:0] written_q;
  logic [PUSHES-1:0][SET_W-1:0] written_set_q;
  logic [PUSHES-1:0] written_lines_apart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    written_set_q <= push_set;
  end

  always_comb begin
    for (int push = 0; push < PUSHES; push++) begin
      written_lines_apart[push] = 1'b1;
      for (int way = 0; way < WAYS; way++) begin
        for (int other = way + 1; other < WAYS; other++) begin
          if (valid_q[written_set_q[push]][way] && valid_q[written_set_q[push]][other]
              && (shadow_q[written_set_q[push]][way].tag
                  == shadow_q[written_set_q[push]][other].tag)) begin
            written_lines_apart[push] = 1'b0;
          end
        end
      end
    end
  end

  line_in_one_way_a :
  assert property ((written_q & ~written_lines_apart) == '0);

  hit_not_recalling_a :
  assert property (sfilt_intake_hit |-> row_valid[sfilt_intake_way]
      && !row_recalling[sfilt_intake_way]);

  recalling_names_slot_a :
  assert property (sfilt_intake_recalling |-> slot_busy_q[sfilt_intake_recall_slot]
      && (slot_set[sfilt_intake_recall_slot] == row_set_q));

  // PIN
  pin_hit_way_a :
  assert property (intake_sfilt_pin_valid |-> sfilt_intake_hit
      && (intake_sfilt_pin_way == sfilt_intake_way) && !row_pinned[intake_sfilt_pin_way]);

  pin_or_reserve_a :
  assert property (!(intake_sfilt_pin_valid && intake_sfilt_reserve_valid));

  // RESERVATION
  reserve_at_lookup_a :
  assert property (intake_sfilt_reserve_valid |-> row_lookup_q);

  // A reservation follows a lookup that neither hit nor found its line
  // Recalling, and a line whose reservation waits for a recall reserves
  // nothing more. The formal proof of the filter assumes both.
  reserve_after_miss_m :
  assume property (intake_sfilt_reserve_valid |-> !sfilt_intake_hit && !sfilt_intake_recalling);

  for (genvar slot = 0; slot < RECALL_SLOTS; slot++) begin : gen_reserve_once
    reserve_line_once_m :
    assume property (intake_sfilt_reserve_valid && slot_busy_q[slot] && !slot_walk[slot] |->
        (slot_set[slot] != row_set_q) || (slot_end_tag[slot] != row_tag_q));
  end

  victim_candidate_a :
  assert property (reserve_take || reserve_recall |-> candidate[victim_way]
      && !pinned_q[row_set_q][victim_way] && !recalling_q[row_set_q][victim_way]);

  // The victim comes from the candidates whose queue has room, if any.
  victim_pool_a :
  assert property (row_lookup_q |->
      pool == (((candidate & room) != '0) ? (candidate & room) : candidate));

  victim_in_pool_a :
  assert property (reserve_take || reserve_recall |-> pool[victim_way]);

  victim_invalid_first_a :
  assert property ((reserve_take || reserve_recall)
      && ((pool & ~valid_q[row_set_q]) != '0) |-> !valid_q[row_set_q][victim_way]);

  // With a candidate that has room and a free recall slot, a reservation is
  // never refused.
  reserve_not_refused_a :
  assert property (row_lookup_q && intake_sfilt_reserve_valid && (hit_ways == '0)
      && ((candidate & room) != '0) && (slot_busy_q != '1) |-> reserve_take || reserve_recall);

  take_has_room_a :
  assert property (reserve_take |-> room[victim_way]);

  reserve_without_hit_a :
  assert property (reserve_take || reserve_recall |-> hit_ways == '0);

  // A reservation with a candidate is refused only for want of queue room
  // (a victim without holders) or of a free slot (a victim with holders).
  reserve_refused_for_cause_a :
  assert property (row_lookup_q && intake_sfilt_reserve_valid && (candidate != '0)
      && (hit_ways == '0) && ((victim_holders == '0) ? reserve_room : (slot_busy_q != '1)) |->
      reserve_take || reserve_recall);

  reserve_result_one_a :
  assert property (!(sfilt_intake_reserve_done && sfilt_intake_reserve_wait));

  reserve_wait_slot_a :
  assert property (reserve_recall |=> sfilt_intake_reserve_wait
      && slot_busy_q[sfilt_intake_reserve_slot] && !slot_walk[sfilt_intake_reserve_slot]
      && (slot_lock[sfilt_intake_reserve_slot] == $past(
      intake_sfilt_reserve_lock
  )));

  reserve_slot_free_a :
  assert property (reserve_recall || walk_start |-> !slot_busy_q[free_slot]);

  // RELEASE
  // A kept release writes the line that the way holds, and a release of a
  // way that holds another line, or none, is dropped.
  release_same_line_a :
  assert property (release_keep |-> valid_q[release_set][lock_sfilt_release_way]
      && (shadow_q[release_set][lock_sfilt_release_way].tag == release_tag));

  release_other_line_dropped_a :
  assert property (lock_sfilt_release_valid && (!valid_q[release_set][lock_sfilt_release_way]
      || (shadow_q[release_set][lock_sfilt_release_way].tag != release_tag)) |->
      !release_keep);

  // A pinned way is never retagged: only a release writes a pinned way.
  retag_not_pinned_a :
  assert property (push_valid[1] |-> !pinned_q[push_set[1]][push_way[1]]);

  reserve_write_not_pinned_a :
  assert property (push_valid[2] |-> !pinned_q[push_set[2]][push_way[2]]);

  release_write_pinned_a :
  assert property (push_valid[0] |-> pinned_q[push_set[0]][push_way[0]]);

  // A pinned way is never a victim, never Recalling, never taken by a walk
  // recall or a recall end, and only a release of its own line writes it.
  // It stays valid and pinned until a release ends the pin.
  logic [SETS-1:0][WAYS-1:0] pin_stays;
  logic [SETS-1:0][WAYS-1:0] pin_stays_q;
  logic pinned_way_taken;

  always_comb begin
    pin_stays = pinned_q;
    if (release_keep) begin
      pin_stays[release_set][lock_sfilt_release_way] = 1'b0;
    end
    pinned_way_taken = ((pinned_q & recalling_q) != '0)
        || ((reserve_take || reserve_recall) && pinned_q[row_set_q][victim_way])
        || (walk_start && pinned_q[buffer_set_q][buffer_way_q])
        || (end_valid && pinned_q[slot_set[end_slot]][slot_way[end_slot]])
        || (push_valid[1] && pinned_q[push_set[1]][push_way[1]])
        || (push_valid[2] && pinned_q[push_set[2]][push_way[2]])
        || (push_valid[0] && (shadow_q[push_set[0]][push_way[0]].tag != pushes[0].word.tag));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_stays_q <= '0;
    end else begin
      pin_stays_q <= pin_stays;
    end
  end

  pinned_way_kept_a :
  assert property (!pinned_way_taken && ((pin_stays_q & ~(valid_q & pinned_q)) == '0));

  // WRITE QUEUES
  for (genvar way = 0; way < WAYS; way++) begin : gen_queue
    queue_no_overflow_a :
    assert property (queue_count_next[way] <= COUNT_W'(QUEUE_DEPTH));
  end

  for (genvar first = 0; first < PUSHES; first++) begin : gen_push
    for (genvar second = first + 1; second < PUSHES; second++) begin : gen_pair
      pushes_distinct_ways_a :
      assert property (push_valid[first] && push_valid[second] |->
          (push_set[first] != push_set[second]) || (push_way[first] != push_way[second]));
    end
  end

  // TRACKER HANDSHAKE
  recall_offer_busy_a :
  assert property (sfilt_bi_recall_valid |-> slot_busy_q[sfilt_bi_recall_slot]
      && !slot_done_q[sfilt_bi_recall_slot] && (sfilt_bi_recall_hosts != '0));

  recall_offer_held_a :
  assert property (sfilt_bi_recall_valid && !bi_sfilt_recall_ready |=> sfilt_bi_recall_valid
      && $stable(
      sfilt_bi_recall_slot
  ) && $stable(
      sfilt_bi_recall_line
  ) && $stable(
      sfilt_bi_recall_hosts
  ));

  recall_done_after_offer_a :
  assert property (bi_sfilt_recall_done_valid |-> slot_busy_q[bi_sfilt_recall_done_slot]
      && !slot_send_q[bi_sfilt_recall_done_slot] && !slot_done_q[bi_sfilt_recall_done_slot]
      && !(offer_valid_q && (offer_slot_q == bi_sfilt_recall_done_slot)));

  // RECALL END
  recall_end_done_slot_a :
  assert property (end_valid |-> slot_done_q[end_slot]
      && recalling_q[slot_set[end_slot]][slot_way[end_slot]]);

  // The end writes only the way its slot recorded: the reserving line, or
  // the walk's line with the removed hosts taken out.
  recall_end_own_way_a :
  assert property (push_valid[1] |-> end_valid && (push_set[1] == slot_set[end_slot])
      && (push_way[1] == slot_way[end_slot]) && (pushes[1].word.tag == slot_end_tag[end_slot]));

  reserve_end_of_reservation_a :
  assert property (sfilt_lock_reserve_done_valid |-> sfilt_lock_recall_done_valid
      && !slot_walk[end_slot] && (sfilt_lock_reserve_done_lock == slot_lock[end_slot]));

  // WALK
  walk_inputs_stable_a :
  assert property (xtbl_sfilt_walk_valid && $past(
      xtbl_sfilt_walk_valid
  ) |-> $stable(
      xtbl_sfilt_walk_extent
  ) && $stable(
      xtbl_sfilt_walk_hosts
  ));

  walk_held_until_done_a :
  assert property ($fell(xtbl_sfilt_walk_valid) |-> sfilt_xtbl_walk_done);

  walk_done_while_valid_a :
  assert property (sfilt_xtbl_walk_done |-> xtbl_sfilt_walk_valid || $past(xtbl_sfilt_walk_valid));

  walk_hold_while_valid_a :
  assert property (sfilt_intake_walk_hold |-> $past(xtbl_sfilt_walk_valid));

  walk_recall_free_way_a :
  assert property (walk_start |-> valid_q[buffer_set_q][buffer_way_q]
      && !pinned_q[buffer_set_q][buffer_way_q] && !recalling_q[buffer_set_q][buffer_way_q]);

  // SETS NOT YET FULLY READ
  // A set is unread from the start of the walk until a walk row of it finds
  // no way of the extent that is locked or has a removed host. The walk
  // must never pass an unread set other than the one whose row is in
  // flight, and it may end only once no set is unread.
  logic [SETS-1:0] walk_unread_q;
  logic [WAYS-1:0] walk_row_open;
  logic [SET_W:0] walk_lowest_unread;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      walk_row_open[way] = row_valid[way] && !row_recalling[way]
          && (row_view[way].tag[TAG_BITS-1-:EXTENT_W] == xtbl_sfilt_walk_extent)
          && (row_pinned[way] || ((row_view[way].holders & xtbl_sfilt_walk_hosts) != '0));
    end
    walk_lowest_unread = (SET_W + 1)'(SETS);
    for (int set = SETS - 1; set >= 0; set--) begin
      if (walk_unread_q[set] && !(row_walk_q && (row_set_q == SET_W'(set)))) begin
        walk_lowest_unread = (SET_W + 1)'(set);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_unread_q <= '1;
    end else if (!xtbl_sfilt_walk_valid) begin
      walk_unread_q <= '1;
    end else if (row_walk_q) begin
      walk_unread_q[row_set_q] <= (walk_row_open != '0);
    end
  end

  walk_rewind_a :
  assert property (row_walk_q && (walk_row_open != '0) |=> walk_set_q <= {1'b0, $past(row_set_q)});

  walk_keeps_unread_sets_a :
  assert property (sfilt_intake_walk_hold |-> walk_set_q <= walk_lowest_unread);

  walk_buffer_set_unread_a :
  assert property (buffer_valid_q |-> walk_set_q <= {1'b0, buffer_set_q});

  walk_done_every_set_read_a :
  assert property (sfilt_xtbl_walk_done |-> walk_unread_q == '0);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        valid_q,
        pinned_q,
        recalling_q,
        slot_busy_q,
        slot_send_q,
        slot_done_q,
        offer_valid_q,
        queue_count_q,
        row_lookup_q,
        row_walk_q,
        sfilt_intake_hit,
        sfilt_intake_recalling,
        sfilt_intake_reserve_done,
        sfilt_intake_reserve_wait,
        sfilt_bi_recall_valid,
        sfilt_lock_recall_done_valid,
        sfilt_xtbl_walk_done,
        sfilt_intake_walk_hold
      }
  ));

endmodule

bind lam_sfilt lam_sfilt_chk #(
    .SETS(SETS)
) sfilt_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .valid_q                      (valid_q),
    .pinned_q                     (pinned_q),
    .recalling_q                  (recalling_q),
    .slot_busy_q                  (slot_busy_q),
    .slot_send_q                  (slot_send_q),
    .slot_done_q                  (slot_done_q),
    .slot_q                       (slot_q),
    .offer_valid_q                (offer_valid_q),
    .offer_slot_q                 (offer_slot_q),
    .queue_count_q                (queue_count_q),
    .queue_count_next             (queue_count_next),
    .push_valid                   (push_valid),
    .push_way                     (push_way),
    .push_write                   (push_write),
    .row_lookup_q                 (row_lookup_q),
    .row_walk_q                   (row_walk_q),
    .row_set_q                    (row_set_q),
    .row_tag_q                    (row_tag_q),
    .row_word_stored              (row_word_stored),
    .row_valid                    (row_valid),
    .row_pinned                   (row_pinned),
    .row_recalling                (row_recalling),
    .row_word                     (row_word),
    .hit_ways                     (hit_ways),
    .candidate                    (candidate),
    .room                         (room),
    .pool                         (pool),
    .victim_way                   (victim_way),
    .victim_holders               (victim_holders),
    .reserve_room                 (reserve_room),
    .reserve_take                 (reserve_take),
    .reserve_recall               (reserve_recall),
    .free_slot                    (free_slot),
    .release_keep                 (release_keep),
    .release_set                  (release_set),
    .release_tag                  (release_tag),
    .end_valid                    (end_valid),
    .end_slot                     (end_slot),
    .walk_start                   (walk_start),
    .buffer_valid_q               (buffer_valid_q),
    .walk_set_q                   (walk_set_q),
    .buffer_set_q                 (buffer_set_q),
    .buffer_way_q                 (buffer_way_q),
    .intake_sfilt_pin_valid       (intake_sfilt_pin_valid),
    .intake_sfilt_pin_way         (intake_sfilt_pin_way),
    .intake_sfilt_reserve_valid   (intake_sfilt_reserve_valid),
    .intake_sfilt_reserve_lock    (intake_sfilt_reserve_lock),
    .sfilt_intake_hit             (sfilt_intake_hit),
    .sfilt_intake_way             (sfilt_intake_way),
    .sfilt_intake_recalling       (sfilt_intake_recalling),
    .sfilt_intake_recall_slot     (sfilt_intake_recall_slot),
    .sfilt_intake_reserve_done    (sfilt_intake_reserve_done),
    .sfilt_intake_reserve_wait    (sfilt_intake_reserve_wait),
    .sfilt_intake_reserve_slot    (sfilt_intake_reserve_slot),
    .lock_sfilt_release_valid     (lock_sfilt_release_valid),
    .lock_sfilt_release_way       (lock_sfilt_release_way),
    .sfilt_bi_recall_valid        (sfilt_bi_recall_valid),
    .sfilt_bi_recall_slot         (sfilt_bi_recall_slot),
    .sfilt_bi_recall_line         (sfilt_bi_recall_line),
    .sfilt_bi_recall_hosts        (sfilt_bi_recall_hosts),
    .bi_sfilt_recall_ready        (bi_sfilt_recall_ready),
    .bi_sfilt_recall_done_valid   (bi_sfilt_recall_done_valid),
    .bi_sfilt_recall_done_slot    (bi_sfilt_recall_done_slot),
    .sfilt_lock_recall_done_valid (sfilt_lock_recall_done_valid),
    .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
    .sfilt_lock_reserve_done_lock (sfilt_lock_reserve_done_lock),
    .xtbl_sfilt_walk_valid        (xtbl_sfilt_walk_valid),
    .xtbl_sfilt_walk_extent       (xtbl_sfilt_walk_extent),
    .xtbl_sfilt_walk_hosts        (xtbl_sfilt_walk_hosts),
    .sfilt_intake_walk_hold       (sfilt_intake_walk_hold),
    .sfilt_xtbl_walk_done         (sfilt_xtbl_walk_done)
);
