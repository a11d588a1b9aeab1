// Assertions for lam_lcache_issue, bound into every instance.
module lam_lcache_issue_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned WAIT_STAGES = 4,
    parameter int unsigned PASS_MAX = 3
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk,
    input logic                                    rst_n,
    input logic       [            4:0]            ready_push,
    input lam_ready_t [            4:0]            ready_push_data,
    input logic       [WAIT_STAGES-1:0]            wait_valid_q,
    input lam_ready_t [WAIT_STAGES-1:0]            wait_q,
    input logic                                    wait_take_q,
    input logic                                    wait_push,
    input logic       [            1:0]            passed_q,
    input logic                                    sel_ready,
    input logic                                    head_fold,
    input logic                                    head_spaced,
    input lam_ready_t                              ready_head,
    input logic                                    lock_issue_route_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE READY PLACE PER LOCK
  for (genvar first = 0; first < WAIT_STAGES; first++) begin : gen_wait
    for (genvar second = first + 1; second < WAIT_STAGES; second++) begin : gen_other
      wait_locks_differ_a :
      assert property (!(wait_valid_q[first] && wait_valid_q[second]
          && (wait_q[first].owner.lock == wait_q[second].owner.lock)));
    end

    // The last stage's owner may issue and hand its lock over in one cycle.
    for (genvar port = 0; port < 5; port++) begin : gen_port
      if (!((port == 4) && (first == WAIT_STAGES - 1))) begin : gen_not_own
        push_not_waiting_a :
        assert property (!(ready_push[port] && wait_valid_q[first]
            && (ready_push_data[port].owner.lock == wait_q[first].owner.lock)
            && !((first == WAIT_STAGES - 1) && wait_take_q && sel_ready)));
      end
    end

    issued_not_waiting_a :
    assert property (sel_ready && !wait_take_q |-> !(wait_valid_q[first]
        && (wait_q[first].owner.lock == ready_head.owner.lock)));
  end

  // WAIT LINE
  take_from_last_stage_a :
  assert property (wait_take_q |-> wait_valid_q[WAIT_STAGES-1]);

  waiting_owner_cached_a :
  assert property (wait_take_q |-> ready_head.owner.cached && !ready_head.poison_wb);

  fold_without_route_a :
  assert property (sel_ready && head_fold |-> !lock_issue_route_valid);

  head_gives_way_bounded_a :
  assert property (passed_q <= 2'(PASS_MAX));

  // SPACING
  issued_owner_spaced_a :
  assert property (sel_ready && ready_head.owner.cached && !ready_head.poison_wb |-> head_spaced);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({ready_push, wait_valid_q, wait_take_q, wait_push, sel_ready}));

endmodule

bind lam_lcache_issue lam_lcache_issue_chk #(
    .WAIT_STAGES(WAIT_STAGES),
    .PASS_MAX   (PASS_MAX)
) issue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ready_push            (ready_push),
    .ready_push_data       (ready_push_data),
    .wait_valid_q          (wait_valid_q),
    .wait_q                (wait_q),
    .wait_take_q           (wait_take_q),
    .wait_push             (wait_push),
    .passed_q              (passed_q),
    .sel_ready             (sel_ready),
    .head_fold             (head_fold),
    .head_spaced           (head_spaced),
    .ready_head            (ready_head),
    .lock_issue_route_valid(lock_issue_route_valid)
);
