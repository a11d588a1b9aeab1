// Assertions for lam_lock, bound into every instance.
module lam_lock_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [LOCK_ENTRIES-1:0]                  valid_q,
    input logic [LOCK_ENTRIES-1:0][LINE_ADDR_W-1:0] line_q,
    input logic [LOCK_ENTRIES-1:0]                  next_valid_q,
    input logic                                     intake_lock_valid,
    input logic [  LOCK_SET_W-1:0]                  intake_lock_set,
    input logic [ LINE_ADDR_W-1:0]                  intake_lock_line,
    input logic                                     intake_alloc,
    input logic                                     intake_append,
    input logic [  LOCK_IDX_W-1:0]                  intake_lock,
    input logic                                     lock_intake_stall,
    input logic                                     issue_lock_final_valid,
    input logic [  LOCK_IDX_W-1:0]                  issue_lock_final_lock,
    input logic                                     pipe_lock_final_valid,
    input logic [  LOCK_IDX_W-1:0]                  pipe_lock_final_lock,
    input logic                                     release_valid,
    input logic [  LOCK_IDX_W-1:0]                  release_lock,
    input logic                                     release_free,
    input logic [             1:0]                  release_push,
    input logic [             1:0][ LOCK_IDX_W-1:0] release_push_lock
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RELEASE QUEUE SHADOW
  // Set while an entry's owner has issued its final slot and the entry has
  // not been freed or handed over.
  logic [LOCK_ENTRIES-1:0] releasing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releasing_q <= '0;
    end else begin
      if (release_valid) begin
        releasing_q[release_lock] <= 1'b0;
      end
      for (int port = 0; port < 2; port++) begin
        if (release_push[port]) begin
          releasing_q[release_push_lock[port]] <= 1'b1;
        end
      end
    end
  end

  // AT MOST ONE ENTRY PER LINE
  for (genvar first = 0; first < LOCK_ENTRIES; first++) begin : gen_first
    for (genvar second = first + 1; second < LOCK_ENTRIES; second++) begin : gen_second
      if ((first / LOCK_WAYS) == (second / LOCK_WAYS)) begin : gen_same_set
        one_entry_per_line_a :
        assert property (!(valid_q[first] && valid_q[second] && (line_q[first] == line_q[second])));
      end
    end
  end

  // LINES LIVE IN THEIR HASHED SET
  for (genvar lock = 0; lock < LOCK_ENTRIES; lock++) begin : gen_entry
    hashed_set_a :
    assert property (valid_q[lock] |-> (lock_set_of(
        line_q[lock]
    ) == LOCK_SET_W'(lock / LOCK_WAYS)));

    waiter_needs_entry_a :
    assert property (next_valid_q[lock] |-> valid_q[lock]);
  end

  // ALLOCATE, APPEND AND STALL
  alloc_free_way_a :
  assert property (intake_alloc |->
      !valid_q[intake_lock] || (release_free && (release_lock == intake_lock)));

  append_live_entry_a :
  assert property (intake_append |->
      valid_q[intake_lock] && !(release_free && (release_lock == intake_lock)));

  alloc_or_append_a :
  assert property (intake_lock_valid |-> $onehot({intake_alloc, intake_append, lock_intake_stall}));

  intake_set_a :
  assert property (intake_lock_valid |-> (intake_lock_set == lock_set_of(intake_lock_line)));

  stall_set_full_a :
  assert property (lock_intake_stall |-> (valid_q[intake_lock_set*LOCK_WAYS+:LOCK_WAYS] == '1));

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

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {valid_q, next_valid_q, lock_intake_stall, intake_alloc, intake_append, release_valid}
  ));

endmodule

bind lam_lock lam_lock_chk lock_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .valid_q               (valid_q),
    .line_q                (line_q),
    .next_valid_q          (next_valid_q),
    .intake_lock_valid     (intake_lock_valid),
    .intake_lock_set       (intake_lock_set),
    .intake_lock_line      (intake_lock_line),
    .intake_alloc          (intake_alloc),
    .intake_append         (intake_append),
    .intake_lock           (intake_lock),
    .lock_intake_stall     (lock_intake_stall),
    .issue_lock_final_valid(issue_lock_final_valid),
    .issue_lock_final_lock (issue_lock_final_lock),
    .pipe_lock_final_valid (pipe_lock_final_valid),
    .pipe_lock_final_lock  (pipe_lock_final_lock),
    .release_valid         (release_valid),
    .release_lock          (release_lock),
    .release_free          (release_free),
    .release_push          (release_push),
    .release_push_lock     (release_push_lock)
);
