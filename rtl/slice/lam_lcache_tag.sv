// Tags, states, pins and pseudo-LRU of the atomic cache, with victim choice.
module lam_lcache_tag
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LAM_CACHE_LINES = 256,
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // intake 3 lookup
    input  logic        [LINE_ADDR_W-1:0] intake_tag_line,
    output logic                          tag_intake_hit,
    output logic        [CACHE_IDX_W-1:0] tag_intake_entry,
    output lam_cstate_e                   tag_intake_state,
    input  logic                          intake_tag_pin_valid,
    input  logic        [CACHE_IDX_W-1:0] intake_tag_pin_entry,

    // miss stage lookup and victim choice
    input  logic         [LINE_ADDR_W-1:0] miss_tag_line,
    output logic                           tag_miss_found,
    output logic                           tag_miss_victim_valid,
    output logic         [CACHE_IDX_W-1:0] tag_miss_victim_entry,
    output lam_cstate_e                    tag_miss_victim_state,
    output lam_acc_fmt_e                   tag_miss_victim_fmt,
    output logic         [LINE_ADDR_W-1:0] tag_miss_victim_line,
    output lam_fflags_t                    tag_miss_victim_flags,
    input  logic                           miss_tag_grant_valid,
    input  logic                           miss_tag_grant_evict,

    // issue stage
    input  logic            [CACHE_IDX_W-1:0] issue_tag_entry,
    output lam_tag_info_t                     tag_issue_info,
    input  logic            [CACHE_IDX_W-1:0] issue_tag_evict_entry,
    output logic                              tag_issue_evict_poison,
    input  logic                              issue_tag_update_valid,
    input  lam_tag_update_t                   issue_tag_update,

    // posting hosts at D0
    input  logic                             issue_tag_hosts_valid,
    input  lam_tag_hosts_t                   issue_tag_hosts,
    output logic           [  NUM_HOSTS-1:0] tag_issue_evict_hosts,
    input  logic           [CACHE_IDX_W-1:0] issue_tag_walk_entry,
    output logic           [  NUM_HOSTS-1:0] tag_issue_walk_hosts,

    // sticky flags at D7
    input  logic           pipe_tag_flags_valid,
    input  lam_tag_flags_t pipe_tag_flags,
    output lam_fflags_t    tag_pipe_flags,

    // uncorrectable ECC error at D3
    input logic                   pipe_tag_poison_valid,
    input logic [CACHE_IDX_W-1:0] pipe_tag_poison_entry,

    // lock released
    input logic                   lock_tag_unpin_valid,
    input logic [CACHE_IDX_W-1:0] lock_tag_unpin_entry,

    // flush walk
    input  logic          [CACHE_SET_W-1:0]                  flush_tag_scan_set,
    output logic          [ CACHE_WAYS-1:0][LINE_ADDR_W-1:0] tag_flush_scan_line,
    input  logic          [CACHE_SET_W-1:0]                  flush_tag_walk_set,
    output lam_tag_info_t [ CACHE_WAYS-1:0]                  tag_flush_walk_info,
    input  logic                                             flush_tag_hold_valid,
    input  logic          [CACHE_IDX_W-1:0]                  flush_tag_hold_entry,
    input  logic                                             flush_tag_dirty_valid,
    input  logic          [CACHE_IDX_W-1:0]                  flush_tag_dirty_entry,
    input  logic                                             flush_tag_wrote_valid,
    input  logic          [CACHE_IDX_W-1:0]                  flush_tag_wrote_entry
);

  localparam int unsigned LINES = LAM_CACHE_LINES;
  localparam int unsigned SETS = LINES / CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ENTRY_W = $clog2(LINES);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - 1 - SET_W;
  localparam int unsigned PLRU_W = CACHE_WAYS - 1;

  // PARAMETER CHECK
  if ((LINES != 256) && (LINES != 64)) begin : gen_size_check
    $error("lam_lcache_tag supports 256 or 64 lines");
  end

  // ENTRIES
  lam_cstate_e  [LINES-1:0]                state_q;
  logic         [LINES-1:0][ TAG_BITS-1:0] tag_q;
  lam_acc_fmt_e [LINES-1:0]                fmt_q;
  logic         [LINES-1:0]                poison_q;
  lam_fflags_t  [LINES-1:0]                flags_q;
  logic         [LINES-1:0][NUM_HOSTS-1:0] hosts_q;  // posted into since the last writeback
  logic         [LINES-1:0]                pinned_q;
  logic         [ SETS-1:0][   PLRU_W-1:0] plru_q;

  function automatic logic [ENTRY_W-1:0] entry_of(logic [SET_W-1:0] set,
                                                  logic [CACHE_WAY_W-1:0] way);
    return {set, way};
  endfunction

  // LINE FIELDS
  // Bit 0 of a line is the slice, and the entry index holds the set.
  logic [SET_W-1:0] intake_set;
  logic [TAG_BITS-1:0] intake_tag;
  logic [SET_W-1:0] miss_set;
  logic [TAG_BITS-1:0] miss_tag;
  logic [TAG_BITS-1:0] retag_tag;
  logic unused_line_bits;

  assign intake_set = intake_tag_line[SET_W:1];
  assign intake_tag = intake_tag_line[LINE_ADDR_W-1:SET_W+1];
  assign miss_set = miss_tag_line[SET_W:1];
  assign miss_tag = miss_tag_line[LINE_ADDR_W-1:SET_W+1];
  assign retag_tag = issue_tag_update.line[LINE_ADDR_W-1:SET_W+1];
  assign unused_line_bits = ^{intake_tag_line[0], miss_tag_line[0], issue_tag_update.line[SET_W:0]};

  // The 64-line build uses the low bits of each entry index.
  if (ENTRY_W < CACHE_IDX_W) begin : gen_narrow
    logic unused_entry_bits;

    assign unused_entry_bits = ^{
      intake_tag_pin_entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_evict_entry[CACHE_IDX_W-1:ENTRY_W],
      lock_tag_unpin_entry[CACHE_IDX_W-1:ENTRY_W],
      pipe_tag_flags.entry[CACHE_IDX_W-1:ENTRY_W],
      pipe_tag_poison_entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_update.entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_hosts.entry[CACHE_IDX_W-1:ENTRY_W],
      issue_tag_walk_entry[CACHE_IDX_W-1:ENTRY_W],
      flush_tag_scan_set[CACHE_SET_W-1:SET_W],
      flush_tag_walk_set[CACHE_SET_W-1:SET_W],
      flush_tag_hold_entry[CACHE_IDX_W-1:ENTRY_W],
      flush_tag_dirty_entry[CACHE_IDX_W-1:ENTRY_W],
      flush_tag_wrote_entry[CACHE_IDX_W-1:ENTRY_W]
    };
  end

  // INTAKE LOOKUP
  always_comb begin
    tag_intake_hit   = 1'b0;
    tag_intake_entry = '0;
    tag_intake_state = CS_INVALID;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = entry_of(intake_set, CACHE_WAY_W'(way));
      if ((state_q[entry] != CS_INVALID) && (tag_q[entry] == intake_tag)) begin
        tag_intake_hit = 1'b1;
        tag_intake_entry[ENTRY_W-1:0] = entry;
        tag_intake_state = state_q[entry];
      end
    end
  end

  // FLUSH WALK READS
  logic [SET_W-1:0] scan_set;
  logic [SET_W-1:0] walk_set;

  assign scan_set = flush_tag_scan_set[SET_W-1:0];
  assign walk_set = flush_tag_walk_set[SET_W-1:0];

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [ENTRY_W-1:0] scan_entry;
      logic [ENTRY_W-1:0] walk_entry;
      scan_entry = entry_of(scan_set, CACHE_WAY_W'(way));
      walk_entry = entry_of(walk_set, CACHE_WAY_W'(way));
      tag_flush_scan_line[way] = {tag_q[scan_entry], scan_set, SLICE_ID[0]};
      tag_flush_walk_info[way] = '{
          state: state_q[walk_entry],
          fmt: fmt_q[walk_entry],
          poison: poison_q[walk_entry]
      };
    end
  end

  // A line is no victim while a walk writeback of it is in flight, so that a
  // failed attempt finds its own line in the entry. The attempt makes the
  // line Dirty again if it is still Clean. The walk writeback is the only
  // update that makes a line Clean.
  logic [LINES-1:0] writing_q;
  logic [ENTRY_W-1:0] hold_entry;
  logic [ENTRY_W-1:0] redirty_entry;
  logic [ENTRY_W-1:0] wrote_entry;
  logic redirty;
  logic walk_writeback;

  assign hold_entry = flush_tag_hold_entry[ENTRY_W-1:0];
  assign redirty_entry = flush_tag_dirty_entry[ENTRY_W-1:0];
  assign wrote_entry = flush_tag_wrote_entry[ENTRY_W-1:0];
  assign redirty = flush_tag_dirty_valid && writing_q[redirty_entry]
      && (state_q[redirty_entry] == CS_CLEAN);
  assign walk_writeback = issue_tag_update_valid && (issue_tag_update.state == CS_CLEAN);

  // MISS LOOKUP AND VICTIM
  // Invalid ways go first, then the pseudo-LRU way among those that are
  // neither pinned by a lock nor in a transient state. A line being written
  // back by the flush walk is left out, and so is the entry that the walk
  // offers to the issue stage, because its slot changes the state without a
  // lock.
  logic [CACHE_WAYS-1:0] candidate;
  logic [CACHE_WAYS-1:0] invalid_way;
  logic [CACHE_WAY_W-1:0] first_invalid;
  logic [CACHE_WAY_W-1:0] victim_way;
  logic [ENTRY_W-1:0] victim_entry;

  always_comb begin
    tag_miss_found = 1'b0;
    first_invalid  = '0;
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      logic [ENTRY_W-1:0] entry;
      entry = entry_of(miss_set, CACHE_WAY_W'(way));
      candidate[way] = !pinned_q[entry]
          && (state_q[entry] inside {CS_INVALID, CS_CLEAN, CS_DIRTY, CS_ACCUM})
          && !writing_q[entry]
          && !(flush_tag_hold_valid && (hold_entry == entry));
      invalid_way[way] = !pinned_q[entry] && (state_q[entry] == CS_INVALID);
      if (invalid_way[way]) begin
        first_invalid = CACHE_WAY_W'(way);
      end
      if ((state_q[entry] != CS_INVALID) && (tag_q[entry] == miss_tag)) begin
        tag_miss_found = 1'b1;
      end
    end
  end

  assign victim_way = (invalid_way != '0) ? first_invalid : plru_pick(plru_q[miss_set], candidate);
  assign victim_entry = entry_of(miss_set, victim_way);

  assign tag_miss_victim_valid = (candidate != '0);
  always_comb begin
    tag_miss_victim_entry = '0;
    tag_miss_victim_entry[ENTRY_W-1:0] = victim_entry;
  end

  assign tag_miss_victim_state = state_q[victim_entry];
  assign tag_miss_victim_fmt   = fmt_q[victim_entry];
  assign tag_miss_victim_line  = {tag_q[victim_entry], miss_set, SLICE_ID[0]};
  assign tag_miss_victim_flags = flags_q[victim_entry];

  // ISSUE READS
  logic [ENTRY_W-1:0] issue_entry;
  logic [ENTRY_W-1:0] issue_evict_entry;

  assign issue_entry = issue_tag_entry[ENTRY_W-1:0];
  assign issue_evict_entry = issue_tag_evict_entry[ENTRY_W-1:0];

  assign tag_issue_info = '{
          state: state_q[issue_entry],
          fmt: fmt_q[issue_entry],
          poison: poison_q[issue_entry]
      };
  assign tag_issue_evict_poison = poison_q[issue_evict_entry];

  // POSTING HOSTS
  // A writeback takes the hosts of its line as its slot issues, and the
  // entry starts again from none. An evicted line may be replaced before its
  // write response returns.
  logic [ENTRY_W-1:0] hosts_entry;
  logic [ENTRY_W-1:0] walk_hosts_entry;

  assign hosts_entry = issue_tag_hosts.entry[ENTRY_W-1:0];
  assign walk_hosts_entry = issue_tag_walk_entry[ENTRY_W-1:0];
  assign tag_issue_evict_hosts = hosts_q[issue_evict_entry];
  assign tag_issue_walk_hosts = hosts_q[walk_hosts_entry];

  // FLAGS READ
  logic [ENTRY_W-1:0] flags_entry;

  assign flags_entry = pipe_tag_flags.entry[ENTRY_W-1:0];
  assign tag_pipe_flags = flags_q[flags_entry];

  // UPDATE
  // The writers touch disjoint entries: issue updates entries that are
  // pinned or transient, or the one the walk offers, the victim is none of
  // these, intake pins an unpinned stable entry, and the miss stage holds
  // off while intake 3 looks up a line of its set. A redirty touches a line
  // that is being written back, which is no victim, and it gives way to an
  // issue update.
  logic [ENTRY_W-1:0] update_entry;
  logic [ENTRY_W-1:0] pin_entry;
  logic [ENTRY_W-1:0] unpin_entry;
  logic [  SET_W-1:0] pin_set;

  assign update_entry = issue_tag_update.entry[ENTRY_W-1:0];
  assign pin_entry = intake_tag_pin_entry[ENTRY_W-1:0];
  assign unpin_entry = lock_tag_unpin_entry[ENTRY_W-1:0];
  assign pin_set = pin_entry[ENTRY_W-1:CACHE_WAY_W];

  // ECC POISON
  // An uncorrectable error poisons the entry, and a plain or accumulating
  // line becomes Dirty so that its eviction writes the poison to memory.
  // Issue's own update of the entry in the same cycle comes from a later
  // slot and wins. A clean victim taken in this cycle is dropped, error and
  // all, since memory holds its data.
  logic [ENTRY_W-1:0] ecc_entry;
  logic ecc_victim;
  logic ecc_poison;
  logic ecc_dirty;

  assign ecc_entry = pipe_tag_poison_entry[ENTRY_W-1:0];
  assign ecc_victim = miss_tag_grant_valid && (victim_entry == ecc_entry);
  assign ecc_poison = pipe_tag_poison_valid
      && (state_q[ecc_entry] inside {CS_CLEAN, CS_DIRTY, CS_ACCUM, CS_FOLDING, CS_EVICTING})
      && !(issue_tag_update_valid && (update_entry == ecc_entry))
      && !(ecc_victim && !miss_tag_grant_evict);
  assign ecc_dirty = ecc_poison && !ecc_victim
      && (state_q[ecc_entry] inside {CS_CLEAN, CS_DIRTY, CS_ACCUM});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: CS_INVALID};
      pinned_q <= '0;
      plru_q <= '0;
      fmt_q <= '{default: ACC_NONE};
      poison_q <= '0;
      flags_q <= '0;
      hosts_q <= '0;
      writing_q <= '0;
    end else begin
      if (flush_tag_wrote_valid) begin
        writing_q[wrote_entry] <= 1'b0;
      end
      if (issue_tag_update_valid && issue_tag_update.retag) begin
        writing_q[update_entry] <= 1'b0;
      end
      if (walk_writeback) begin
        writing_q[update_entry] <= 1'b1;
      end
      if (lock_tag_unpin_valid) begin
        pinned_q[unpin_entry] <= 1'b0;
      end
      if (intake_tag_pin_valid) begin
        pinned_q[pin_entry] <= 1'b1;
        plru_q[pin_set] <= plru_touch(plru_q[pin_set], pin_entry[CACHE_WAY_W-1:0]);
      end
      if (redirty) begin
        state_q[redirty_entry] <= CS_DIRTY;
      end
      if (miss_tag_grant_valid) begin
        pinned_q[victim_entry] <= 1'b1;
        plru_q[miss_set] <= plru_touch(plru_q[miss_set], victim_way);
        state_q[victim_entry] <= miss_tag_grant_evict ? CS_EVICTING : CS_FILLING;
        if (!miss_tag_grant_evict) begin
          hosts_q[victim_entry] <= '0;
        end
      end
      for (int entry = 0; entry < LINES; entry++) begin
        if (issue_tag_hosts_valid && (hosts_entry == ENTRY_W'(entry))) begin
          hosts_q[entry] <= (issue_tag_hosts.clear ? '0 : hosts_q[entry]) | issue_tag_hosts.set;
        end
      end
      if (issue_tag_update_valid) begin
        state_q[update_entry] <= issue_tag_update.state;
        fmt_q[update_entry] <= issue_tag_update.fmt;
        poison_q[update_entry] <= issue_tag_update.poison;
      end
      if (ecc_poison) begin
        poison_q[ecc_entry] <= 1'b1;
      end
      if (ecc_dirty) begin
        state_q[ecc_entry] <= CS_DIRTY;
        fmt_q[ecc_entry]   <= ACC_NONE;
      end
      if (pipe_tag_flags_valid) begin
        flags_q[flags_entry] <= (pipe_tag_flags.clear ? '0 : flags_q[flags_entry])
            | pipe_tag_flags.set;
        if (pipe_tag_flags.fold_done && (state_q[flags_entry] == CS_FOLDING)
            && !(issue_tag_update_valid && (update_entry == flags_entry))) begin
          state_q[flags_entry] <= CS_DIRTY;
        end
      end
    end
  end

  // A victim taken without writeback gets its new tag at once. An evicted
  // one keeps the old tag until its eviction slot issues.
  always_ff @(posedge clk) begin
    if (miss_tag_grant_valid && !miss_tag_grant_evict) begin
      tag_q[victim_entry] <= miss_tag;
    end
    if (issue_tag_update_valid && issue_tag_update.retag) begin
      tag_q[update_entry] <= retag_tag;
    end
  end

endmodule
