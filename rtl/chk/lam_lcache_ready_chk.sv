// Assertions for lam_lcache_ready, bound into every instance.
module lam_lcache_ready_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned WAIT_STAGES = 4,
    parameter int unsigned PASS_MAX = 3,
    parameter int unsigned WRITE_PORTS = 4,
    parameter int unsigned PUSH_PORTS = 6
) (
    // Whole records come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic       [ PUSH_PORTS-1:0] ready_push,
    input lam_ready_t [ PUSH_PORTS-1:0] ready_push_data,
    input logic       [ PUSH_PORTS-1:0] fifo_push,
    input logic       [WRITE_PORTS-1:0] write_push,
    input logic                         fifo_valid,
    input logic                         write_valid,
    input logic                         write_can_issue,
    input logic                         write_take,
    input logic                         write_turn_q,
    input logic                         write_pop,
    input logic                         owner_take,
    input logic                         owner_ok,
    input logic                         owner_fold,
    input logic                         owner_issued,
    input lam_ready_t                   owner,
    input logic                         mreq_lcache_wr_can_req,
    input logic                         rewrite_hold_q,
    input logic       [WAIT_STAGES-1:0] wait_valid_q,
    input lam_ready_t [WAIT_STAGES-1:0] wait_q,
    input logic                         wait_take_q,
    input logic                         wait_push,
    input logic       [            1:0] passed_q,
    input logic                         lock_issue_route_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [WRITE_PORTS-1:0] pair_push;

  for (genvar port = 0; port < WRITE_PORTS; port++) begin : gen_pair_push
    assign pair_push[port] = ready_push_data[port].owner.kind.pair;
  end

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
    for (genvar port = 0; port < PUSH_PORTS; port++) begin : gen_port
      if (!((port == 4) && (first == WAIT_STAGES - 1))) begin : gen_not_own
        push_not_waiting_a :
        assert property (!(ready_push[port] && wait_valid_q[first]
            && (ready_push_data[port].owner.lock == wait_q[first].owner.lock)
            && !((first == WAIT_STAGES - 1) && wait_take_q && owner_issued)));
      end
    end

    issued_not_waiting_a :
    assert property (owner_issued && !wait_take_q |-> !(wait_valid_q[first]
        && (wait_q[first].owner.lock == owner.owner.lock)));
  end

  // WAIT LINE
  take_from_last_stage_a :
  assert property (wait_take_q |-> wait_valid_q[WAIT_STAGES-1]);

  waiting_owner_cached_a :
  assert property (wait_take_q |-> owner.owner.cached && !owner.poison_wb);

  fold_without_route_a :
  assert property (owner_issued && owner_fold |-> !lock_issue_route_valid);

  head_gives_way_bounded_a :
  assert property (passed_q <= 2'(PASS_MAX));

  // WRITE QUEUE
  // Request writes wait in the write queue and every other owner in the
  // FIFO, so the FIFO head never waits for a write slot. An EVICT and a
  // pair half whose way wait ended need no cache entry.
  for (genvar port = 0; port < PUSH_PORTS; port++) begin : gen_route
    fifo_holds_cached_a :
    assert property (fifo_push[port] |->
        (ready_push_data[port].owner.cached || (ready_push_data[port].owner.kind.cls == CL_EVICT)
        || ready_push_data[port].owner.kind.pair) && !ready_push_data[port].poison_wb);

    if (port < WRITE_PORTS) begin : gen_write
      arrival_routed_once_a :
      assert property (ready_push[port] == (fifo_push[port] || write_push[port])
          && !(fifo_push[port] && write_push[port]));
    end
  end

  park_push_pair_a :
  assert property (ready_push[5] |-> ready_push_data[5].owner.kind.pair && fifo_push[5]);

  write_queue_no_pair_a :
  assert property (write_push != '0 |-> !(|(write_push & pair_push)));

  wait_line_cached_a :
  assert property (ready_push[4] |-> ready_push_data[4].owner.cached
      && !ready_push_data[4].poison_wb);

  write_offer_a :
  assert property (write_take |-> write_valid && mreq_lcache_wr_can_req && !wait_take_q
      && !(owner.poison_wb && rewrite_hold_q));

  write_offer_issues_a :
  assert property (write_take |-> owner_ok && (owner_take == owner_issued));

  write_pop_when_issued_a :
  assert property (write_pop == (owner_issued && write_take));

  write_head_is_request_a :
  assert property (write_take |-> owner.poison_wb || !owner.owner.cached);

  // The FIFO head gives way to the write queue for one owner choice at a time.
  write_turns_a :
  assert property (owner_take && write_take && fifo_valid |=> !write_turn_q);

  fifo_turns_a :
  assert property (owner_take && !wait_take_q && write_can_issue && fifo_valid && !write_take
      |=> write_turn_q);

  write_waits_turn_a :
  assert property (write_take && fifo_valid |-> write_turn_q);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown(
      {
        ready_push,
        fifo_push,
        write_push,
        write_take,
        write_pop,
        write_turn_q,
        wait_valid_q,
        wait_take_q,
        wait_push,
        owner_issued
      }
  ));

endmodule

bind lam_lcache_ready lam_lcache_ready_chk #(
    .WAIT_STAGES(WAIT_STAGES),
    .PASS_MAX   (PASS_MAX),
    .WRITE_PORTS(WRITE_PORTS),
    .PUSH_PORTS (PUSH_PORTS)
) ready_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ready_push            (ready_push),
    .ready_push_data       (ready_push_data),
    .fifo_push             (fifo_push),
    .write_push            (write_push),
    .fifo_valid            (fifo_valid),
    .write_valid           (write_valid),
    .write_can_issue       (write_can_issue),
    .write_take            (write_take),
    .write_turn_q          (write_turn_q),
    .write_pop             (write_pop),
    .owner_take            (issue_ready_owner_take),
    .owner_ok              (issue_ready_owner_ok),
    .owner_fold            (issue_ready_owner_fold),
    .owner_issued          (owner_issued),
    .owner                 (ready_issue_owner),
    .mreq_lcache_wr_can_req(mreq_lcache_wr_can_req),
    .rewrite_hold_q        (rewrite_hold_q),
    .wait_valid_q          (wait_valid_q),
    .wait_q                (wait_q),
    .wait_take_q           (wait_take_q),
    .wait_push             (wait_push),
    .passed_q              (passed_q),
    .lock_issue_route_valid(lock_issue_route_valid)
);
