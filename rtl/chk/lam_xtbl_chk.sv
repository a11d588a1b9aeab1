// Assertions for lam_xtbl.
module lam_xtbl_chk
  import lam_pkg::*;
#(
    parameter bit LAM_BI = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                                       xtbl_ready,
    input logic        [NUM_SLICES-1:0]               slice_xtbl_lookup_valid,
    input logic        [NUM_SLICES-1:0]               xtbl_slice_busy,
    input logic        [NUM_SLICES-1:0]               xtbl_slice_snapshot,
    input logic        [NUM_SLICES-1:0]               slice_xtbl_drained,
    input logic                                       xtbl_sarb_pending_valid,
    input logic        [  EXTENT_W-1:0]               xtbl_sarb_pending_extent,
    input logic        [NUM_SLICES-1:0]               sarb_xtbl_valid,
    input logic        [NUM_SLICES-1:0][EXTENT_W-1:0] sarb_xtbl_extent,
    input logic                                       csr_xtbl_valid,
    input logic                                       csr_xtbl_write,
    input logic        [  EXTENT_W-1:0]               csr_xtbl_extent,
    input lam_extent_t                                csr_xtbl_wdata,
    input logic                                       xtbl_csr_done,
    input logic        [NUM_SLICES-1:0]               ram_write,
    input logic                                       xtbl_slice_walk_valid,
    input logic        [  EXTENT_W-1:0]               xtbl_slice_walk_extent,
    input logic        [ NUM_HOSTS-1:0]               xtbl_slice_walk_hosts,
    input logic        [NUM_SLICES-1:0]               slice_xtbl_walk_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LOOKUPS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    no_lookup_when_busy_a :
    assert property (slice_xtbl_lookup_valid[slice] |-> !xtbl_slice_busy[slice]);

    write_only_when_busy_a :
    assert property (ram_write[slice] |-> xtbl_slice_busy[slice]);
  end

  // CLEAR WALK
  ready_stays_a :
  assert property (xtbl_ready |=> xtbl_ready);

  busy_during_clear_a :
  assert property (!xtbl_ready |-> &xtbl_slice_busy);

  // UPDATE SEQUENCE
  snapshot_pulse_a :
  assert property (xtbl_slice_snapshot[0] |=> !xtbl_slice_snapshot[0]);

  snapshot_both_a :
  assert property (xtbl_slice_snapshot == '0 || xtbl_slice_snapshot == '1);

  snapshot_while_pending_a :
  assert property (xtbl_slice_snapshot[0] |-> xtbl_sarb_pending_valid);

  // No request to the extent sits in an arbitrate register at the snapshot.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_quiet
    snapshot_after_arbiter_a :
    assert property (xtbl_slice_snapshot[0]
        |-> !(sarb_xtbl_valid[slice] && sarb_xtbl_extent[slice] == xtbl_sarb_pending_extent));
  end

  // Both copies are written together, only after a snapshot has drained.
  write_both_copies_a :
  assert property (xtbl_ready && ram_write != '0 |-> ram_write == '1);

  write_after_drain_a :
  assert property (xtbl_ready && ram_write[0] |-> $past(&slice_xtbl_drained));

  pending_until_write_a :
  assert property (xtbl_ready && ram_write[0] |-> xtbl_sarb_pending_valid);

  pending_clears_after_write_a :
  assert property (xtbl_ready && ram_write[0] |=> !xtbl_sarb_pending_valid);

  pending_extent_stable_a :
  assert property (xtbl_sarb_pending_valid && $past(
      xtbl_sarb_pending_valid
  ) |-> $stable(
      xtbl_sarb_pending_extent
  ));

  // FILTER WALK
  walk_removes_hosts_a :
  assert property (xtbl_slice_walk_valid |-> xtbl_slice_walk_hosts != '0);

  walk_after_drain_a :
  assert property ($rose(xtbl_slice_walk_valid) |-> &slice_xtbl_drained && xtbl_sarb_pending_valid);

  walk_held_a :
  assert property (xtbl_slice_walk_valid && !(&slice_xtbl_walk_done) |=> xtbl_slice_walk_valid
      && $stable({xtbl_slice_walk_extent, xtbl_slice_walk_hosts}));

  walk_extent_pending_a :
  assert property (xtbl_slice_walk_valid |-> xtbl_slice_walk_extent == xtbl_sarb_pending_extent);

  // The copies are written only after both slices end the walk.
  no_write_during_walk_a :
  assert property (xtbl_slice_walk_valid |-> ram_write == '0);

  walk_then_write_a :
  assert property (xtbl_slice_walk_valid && (&slice_xtbl_walk_done) |=> !xtbl_slice_walk_valid
      && ram_write == '1);

  if (!LAM_BI) begin : gen_no_walk
    no_walk_a :
    assert property (!xtbl_slice_walk_valid);
  end

  // REGISTER REQUEST (properties of lam_csr)
  request_held_a :
  assert property (csr_xtbl_valid && !xtbl_csr_done |=> csr_xtbl_valid);

  request_stable_a :
  assert property (csr_xtbl_valid && !xtbl_csr_done |=> $stable(
      {csr_xtbl_write, csr_xtbl_extent, csr_xtbl_wdata}
  ));

  request_drops_after_done_a :
  assert property (xtbl_csr_done |=> !csr_xtbl_valid);

  done_pulse_a :
  assert property (xtbl_csr_done |-> csr_xtbl_valid);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {xtbl_ready, xtbl_slice_busy, xtbl_slice_snapshot, xtbl_sarb_pending_valid, xtbl_csr_done}
  ));

endmodule

bind lam_xtbl lam_xtbl_chk #(
    .LAM_BI(LAM_BI)
) xtbl_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .xtbl_ready              (xtbl_ready),
    .slice_xtbl_lookup_valid (slice_xtbl_lookup_valid),
    .xtbl_slice_busy         (xtbl_slice_busy),
    .xtbl_slice_snapshot     (xtbl_slice_snapshot),
    .slice_xtbl_drained      (slice_xtbl_drained),
    .xtbl_sarb_pending_valid (xtbl_sarb_pending_valid),
    .xtbl_sarb_pending_extent(xtbl_sarb_pending_extent),
    .sarb_xtbl_valid         (sarb_xtbl_valid),
    .sarb_xtbl_extent        (sarb_xtbl_extent),
    .csr_xtbl_valid          (csr_xtbl_valid),
    .csr_xtbl_write          (csr_xtbl_write),
    .csr_xtbl_extent         (csr_xtbl_extent),
    .csr_xtbl_wdata          (csr_xtbl_wdata),
    .xtbl_csr_done           (xtbl_csr_done),
    .ram_write               (ram_write),
    .xtbl_slice_walk_valid   (xtbl_slice_walk_valid),
    .xtbl_slice_walk_extent  (xtbl_slice_walk_extent),
    .xtbl_slice_walk_hosts   (xtbl_slice_walk_hosts),
    .slice_xtbl_walk_done    (slice_xtbl_walk_done)
);
