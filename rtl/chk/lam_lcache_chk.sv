// Assertions for lam_lcache_tag, bound into every instance.
module lam_lcache_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned LINES = 256,
    parameter int unsigned TAG_BITS = 29,
    localparam int unsigned ENTRY_W = $clog2(LINES)
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                         clk,
    input logic                                         rst_n,
    input lam_cstate_e     [  LINES-1:0]                state_q,
    input logic            [  LINES-1:0][ TAG_BITS-1:0] tag_q,
    input logic            [  LINES-1:0]                pinned_q,
    input logic            [  LINES-1:0]                writing_q,
    input logic                                         miss_tag_grant_valid,
    input logic                                         miss_tag_grant_evict,
    input logic                                         tag_miss_victim_valid,
    input lam_cstate_e                                  tag_miss_victim_state,
    input logic            [ENTRY_W-1:0]                victim_entry,
    input logic                                         intake_tag_pin_valid,
    input logic            [ENTRY_W-1:0]                pin_entry,
    input logic                                         lock_tag_unpin_valid,
    input logic            [ENTRY_W-1:0]                unpin_entry,
    input logic                                         issue_tag_update_valid,
    input lam_tag_update_t                              issue_tag_update,
    input logic            [ENTRY_W-1:0]                update_entry,
    input logic            [  LINES-1:0][NUM_HOSTS-1:0] hosts_q,
    input logic                                         issue_tag_hosts_valid,
    input lam_tag_hosts_t                               issue_tag_hosts,
    input logic            [ENTRY_W-1:0]                hosts_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE ENTRY PER LINE
  for (genvar first = 0; first < LINES; first++) begin : gen_first
    for (genvar second = first + 1; second < LINES; second++) begin : gen_second
      if ((first / CACHE_WAYS) == (second / CACHE_WAYS)) begin : gen_same_set
        one_entry_per_line_a :
        assert property (!((state_q[first] != CS_INVALID) && (state_q[second] != CS_INVALID)
            && (tag_q[first] == tag_q[second])));
      end
    end
  end

  // VICTIM CHOICE
  victim_candidate_a :
  assert property (miss_tag_grant_valid |-> tag_miss_victim_valid && !pinned_q[victim_entry]
      && (state_q[victim_entry] inside {CS_INVALID, CS_CLEAN, CS_DIRTY, CS_ACCUM}));

  clean_written_line_kept_a :
  assert property (miss_tag_grant_valid |->
      !(writing_q[victim_entry] && (state_q[victim_entry] == CS_CLEAN)));

  evict_dirty_only_a :
  assert property (miss_tag_grant_valid |->
      miss_tag_grant_evict == (tag_miss_victim_state inside {CS_DIRTY, CS_ACCUM}));

  // WRITERS MEET ON NO ENTRY
  grant_not_pinned_now_a :
  assert property (miss_tag_grant_valid && intake_tag_pin_valid |-> victim_entry != pin_entry);

  grant_not_updated_a :
  assert property (miss_tag_grant_valid && issue_tag_update_valid |-> victim_entry != update_entry);

  pin_not_unpinned_a :
  assert property (intake_tag_pin_valid && lock_tag_unpin_valid |-> pin_entry != unpin_entry);

  // PINS
  pin_stable_line_a :
  assert property (intake_tag_pin_valid |-> !pinned_q[pin_entry]
      && (state_q[pin_entry] inside {CS_CLEAN, CS_DIRTY, CS_ACCUM, CS_FOLDING}));

  unpin_pinned_a :
  assert property (lock_tag_unpin_valid |-> pinned_q[unpin_entry]);

  // Issue changes only entries that a lock pins or that are in flight, and
  // the entry of a walk writeback, which is the only update to Clean.
  update_owned_a :
  assert property (issue_tag_update_valid |-> pinned_q[update_entry]
      || (state_q[update_entry] inside {CS_FILLING, CS_EVICTING})
      || (issue_tag_update.state == CS_CLEAN));

  walk_writeback_of_written_state_a :
  assert property (issue_tag_update_valid && (issue_tag_update.state == CS_CLEAN) |->
      state_q[update_entry] inside {CS_DIRTY, CS_ACCUM, CS_FOLDING});

  // STATE TRANSITIONS
  fill_from_filling_a :
  assert property (issue_tag_update_valid && (state_q[update_entry] == CS_FILLING) |->
      issue_tag_update.state inside {CS_DIRTY, CS_ACCUM});

  evict_to_filling_a :
  assert property (issue_tag_update_valid && (state_q[update_entry] == CS_EVICTING) |->
      issue_tag_update.state == CS_FILLING && issue_tag_update.retag);

  // POSTING HOSTS
  // The hosts are cleared by the fill of a new line and by a writeback as
  // its slot issues, and a host is added only by a posted op of an owner,
  // whose entry is pinned. An entry with no line has none.
  hosts_clear_at_fill_or_writeback_a :
  assert property (issue_tag_hosts_valid && issue_tag_hosts.clear |->
      (state_q[hosts_entry] == CS_FILLING) || (issue_tag_update_valid
      && (update_entry == hosts_entry) && (issue_tag_update.retag
      || (issue_tag_update.state == CS_CLEAN))));

  hosts_set_by_one_owner_a :
  assert property (issue_tag_hosts_valid && (issue_tag_hosts.set != '0) |-> $onehot(
      issue_tag_hosts.set
  ) && pinned_q[hosts_entry]);

  hosts_update_not_victim_a :
  assert property (issue_tag_hosts_valid && miss_tag_grant_valid |-> hosts_entry != victim_entry);

  for (genvar entry = 0; entry < LINES; entry++) begin : gen_hosts
    hosts_only_with_line_a :
    assert property (state_q[entry] inside {CS_INVALID, CS_FILLING} |-> hosts_q[entry] == '0);
  end

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({state_q, pinned_q, miss_tag_grant_valid, issue_tag_update_valid}));

endmodule

bind lam_lcache_tag lam_lcache_chk #(
    .LINES   (LINES),
    .TAG_BITS(TAG_BITS)
) lcache_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .state_q               (state_q),
    .tag_q                 (tag_q),
    .pinned_q              (pinned_q),
    .writing_q             (writing_q),
    .miss_tag_grant_valid  (miss_tag_grant_valid),
    .miss_tag_grant_evict  (miss_tag_grant_evict),
    .tag_miss_victim_valid (tag_miss_victim_valid),
    .tag_miss_victim_state (tag_miss_victim_state),
    .victim_entry          (victim_entry),
    .intake_tag_pin_valid  (intake_tag_pin_valid),
    .pin_entry             (pin_entry),
    .lock_tag_unpin_valid  (lock_tag_unpin_valid),
    .unpin_entry           (unpin_entry),
    .issue_tag_update_valid(issue_tag_update_valid),
    .issue_tag_update      (issue_tag_update),
    .update_entry          (update_entry),
    .hosts_q               (hosts_q),
    .issue_tag_hosts_valid (issue_tag_hosts_valid),
    .issue_tag_hosts       (issue_tag_hosts),
    .hosts_entry           (hosts_entry)
);
