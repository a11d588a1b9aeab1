// Owners waiting at D0: ready FIFO, write queue, spacing wait line, error slots and read returns.
module lam_lcache_ready
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // owners ready to issue
    input logic       intake_issue_ready_valid,
    input lam_ready_t intake_issue_ready,
    input logic       lock_issue_route_valid,
    input lam_owner_t lock_issue_route,
    input logic       lock_release_route_valid,
    input lam_owner_t lock_release_route,
    input logic       lock_release_route_blocked,
    input logic       miss_issue_ready_valid,
    input lam_ready_t miss_issue_ready,
    input logic       park_issue_ready_valid,
    input lam_owner_t park_issue_ready,

    // error slots
    input  logic          intake_issue_err_valid,
    input  lam_err_slot_t intake_issue_err,
    output logic          issue_intake_err_space,

    // memory read returns
    input logic         mreq_lcache_ret_valid,
    input lam_mrd_ret_t mreq_lcache_ret,

    // write slots
    input logic mreq_lcache_wr_can_req,

    // candidates for the slot choice
    output logic          ready_issue_ret_valid,
    output lam_mrd_ret_t  ready_issue_ret,
    output logic          ready_issue_err_valid,
    output lam_err_slot_t ready_issue_err,
    output logic          ready_issue_owner_valid,
    output lam_ready_t    ready_issue_owner,
    output logic          ready_issue_rewrite_hold,

    // slot choice
    input logic issue_ready_err_pop,
    input logic issue_ready_owner_take,
    input logic issue_ready_owner_ok,
    input logic issue_ready_owner_fold,
    input logic issue_ready_successor_spaced
);

  localparam int unsigned ERR_DEPTH = 16;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  // Intake takes a request only while this many error slots or fewer wait,
  // which leaves room for every request in the intake stages.
  localparam int unsigned ERR_ROOM = ERR_DEPTH / 2;
  localparam int unsigned WAIT_STAGES = SPACING_WAIT_STAGES;
  localparam int unsigned PASS_MAX = 3;  // cycles in a row that the FIFO head may give way
  localparam int unsigned WRITE_PORTS = 4;  // arrival ports that can carry a request write
  localparam int unsigned PUSH_PORTS = 6;

  // OWNER CHOICE
  // D0 takes the offered owner in a cycle of issue_ready_owner_take, and
  // issues it if issue_ready_owner_ok is set. An owner taken but not issued
  // stays with this unit: a FIFO head goes to the back of the FIFO, and a
  // waiting owner joins it.
  logic owner_issued;
  logic owner_rotate;

  assign owner_issued = issue_ready_owner_take && issue_ready_owner_ok;
  assign owner_rotate = issue_ready_owner_take && !issue_ready_owner_ok;

  // READY FIFO
  // Port 1 carries the successor of a final slot issued by D0, or a push
  // back from this unit. The two never happen in one cycle. Port 4 takes an
  // owner leaving the spacing wait line without issuing, and port 5 a pair
  // half that may issue its final slot. Request writes (WRITE misses and
  // poison rewrites) arriving on ports 0 to 3 go to the write queue
  // instead. An EVICT or a pair half whose line is not cached is no request
  // write and stays in the FIFO.
  logic [PUSH_PORTS-1:0] ready_push;
  lam_ready_t [PUSH_PORTS-1:0] ready_push_data;
  logic [PUSH_PORTS-1:0] fifo_push;
  logic [WRITE_PORTS-1:0] write_push;
  lam_write_wait_t [WRITE_PORTS-1:0] write_push_data;
  logic own_push;
  lam_ready_t own_push_data;
  logic fifo_valid;
  lam_ready_t fifo_head;
  logic ready_pop;
  logic [$clog2(LOCK_ENTRIES+2)-1:0] unused_ready_count;

  logic issue_route_ready;
  logic release_route_ready;
  logic wait_push;
  lam_ready_t wait_push_data;
  logic [WAIT_STAGES-1:0] wait_valid_q;
  lam_ready_t [WAIT_STAGES-1:0] wait_q;
  logic wait_take_q;
  logic wait_leave;
  logic [1:0] passed_q;
  logic [1:0] passed_next;

  assign issue_route_ready = to_ready(lock_issue_route.cached, 1'b0, lock_issue_route.kind.cls,
      lock_issue_route.kind.pair);
  assign release_route_ready = to_ready(
      lock_release_route.cached, lock_release_route_blocked, lock_release_route.kind.cls,
      lock_release_route.kind.pair
  );

  assign ready_push[0] = intake_issue_ready_valid;
  assign ready_push_data[0] = intake_issue_ready;
  assign ready_push[1] = own_push
      || (lock_issue_route_valid && issue_route_ready && !issue_ready_successor_spaced);
  assign ready_push_data[1] = own_push ? own_push_data : '{
          poison_wb: 1'b0,
          owner: lock_issue_route
      };
  assign ready_push[2] = lock_release_route_valid && release_route_ready;
  assign ready_push_data[2] = '{poison_wb: 1'b0, owner: lock_release_route};
  assign ready_push[3] = miss_issue_ready_valid;
  assign ready_push_data[3] = miss_issue_ready;
  assign ready_push[4] = wait_leave;
  assign ready_push_data[4] = wait_q[WAIT_STAGES-1];
  assign ready_push[5] = park_issue_ready_valid;
  assign ready_push_data[5] = '{poison_wb: 1'b0, owner: park_issue_ready};

  for (genvar port = 0; port < PUSH_PORTS; port++) begin : gen_route
    logic request_write;
    assign request_write = ready_push_data[port].poison_wb
        || (!ready_push_data[port].owner.cached && !ready_push_data[port].owner.kind.pair
            && (ready_push_data[port].owner.kind.cls != CL_EVICT));
    if (port < WRITE_PORTS) begin : gen_write
      assign fifo_push[port] = ready_push[port] && !request_write;
      assign write_push[port] = ready_push[port] && request_write;
      assign write_push_data[port] = '{
              poison_wb: ready_push_data[port].poison_wb,
              lock: ready_push_data[port].owner.lock,
              rbuf: ready_push_data[port].owner.rbuf,
              kind: ready_push_data[port].owner.kind
          };
    end else begin : gen_cached
      // Only cached owners pass through the wait line, and the park unit
      // sends no request write.
      logic unused_request_write;
      assign unused_request_write = request_write;
      assign fifo_push[port] = ready_push[port];
    end
  end

  lam_lock_mfifo #(
      .WIDTH($bits(lam_ready_t)),
      .DEPTH(LOCK_ENTRIES),
      .PORTS(PUSH_PORTS),
      .INIT_INDEX(1'b0)
  ) ready_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_data (ready_push_data),
      .out_valid (fifo_valid),
      .out_data  (fifo_head),
      .pop       (ready_pop),
      .count     (unused_ready_count)
  );

  // WRITE QUEUE
  // A request write waits here, outside the ready FIFO, until a request
  // write slot is free, so that it never reaches the FIFO head unable to
  // issue. Every lock entry can be a request write at once, so the queue is
  // as deep as the ready FIFO.
  logic write_valid;
  lam_write_wait_t write_head;
  logic write_pop;
  logic [$clog2(LOCK_ENTRIES+2)-1:0] unused_write_count;

  lam_lock_mfifo #(
      .WIDTH($bits(lam_write_wait_t)),
      .DEPTH(LOCK_ENTRIES),
      .PORTS(WRITE_PORTS),
      .INIT_INDEX(1'b0)
  ) write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_data (write_push_data),
      .out_valid (write_valid),
      .out_data  (write_head),
      .pop       (write_pop),
      .count     (unused_write_count)
  );

  // ERROR SLOTS
  logic [ERR_COUNT_W-1:0] err_count;
  logic unused_err_ready;

  lam_fifo #(
      .WIDTH($bits(lam_err_slot_t)),
      .DEPTH(ERR_DEPTH),
      .FALL_THROUGH(1'b0)
  ) err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (intake_issue_err_valid),
      .in_ready (unused_err_ready),
      .in_data  (intake_issue_err),
      .out_valid(ready_issue_err_valid),
      .out_ready(issue_ready_err_pop),
      .out_data (ready_issue_err),
      .count    (err_count)
  );

  assign issue_intake_err_space = (err_count <= ERR_COUNT_W'(ERR_ROOM));

  // READ RETURN REGISTER
  logic ret_valid_q;
  lam_mrd_ret_t ret_q;
  lam_rd_ctx_t ret_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= mreq_lcache_ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mreq_lcache_ret_valid) begin
      ret_q <= mreq_lcache_ret;
    end
  end

  logic [CACHE_IDX_W-1:0] unused_ret_entry;

  assign ret_ctx = lam_rd_ctx_t'(ret_q.ctx[$bits(lam_rd_ctx_t)-1:0]);
  assign unused_ret_entry = ret_ctx.entry;

  assign ready_issue_ret_valid = ret_valid_q;
  assign ready_issue_ret = ret_q;

  // POISON REWRITE HOLD
  // A poison rewrite writes the line that its return slot stores in the
  // request RAM at D7. Every rewrite waits while a failed READ return is in
  // D1 to D6, so that the rewrite's own D1 read comes after that store.
  logic       read_ret_failed;
  logic [4:0] rewrite_wait_q;
  logic       rewrite_hold_q;

  assign read_ret_failed = ret_valid_q && (ret_ctx.kind == RD_READ) && ret_q.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_wait_q <= '0;
      rewrite_hold_q <= 1'b0;
    end else begin
      rewrite_wait_q <= {rewrite_wait_q[3:0], read_ret_failed};
      rewrite_hold_q <= read_ret_failed || (rewrite_wait_q != '0);
    end
  end

  assign ready_issue_rewrite_hold = rewrite_hold_q;

  // CANDIDATES
  // The write queue head is offered only when it can issue, and it takes
  // turns with the FIFO head. Its offer depends on flops alone, which keeps
  // the select in front of the cache-state read short.
  logic write_can_issue;
  logic write_turn_q;
  logic write_take;
  lam_ready_t write_ready;

  assign write_can_issue = write_valid && mreq_lcache_wr_can_req
      && !(write_head.poison_wb && rewrite_hold_q);
  assign write_take = !wait_take_q && write_can_issue && (write_turn_q || !fifo_valid);
  assign write_ready = '{
          poison_wb: write_head.poison_wb,
          owner: '{
              lock: write_head.lock,
              rbuf: write_head.rbuf,
              kind: write_head.kind,
              cached: 1'b0,
              entry: '0
          }
      };

  always_comb begin
    ready_issue_owner = fifo_head;
    if (wait_take_q) begin
      ready_issue_owner = wait_q[WAIT_STAGES-1];
    end else if (write_take) begin
      ready_issue_owner = write_ready;
    end
  end

  assign ready_issue_owner_valid = fifo_valid || wait_take_q || write_take;

  // POPS AND TURNS
  assign ready_pop = issue_ready_owner_take && !wait_take_q && !write_take;
  assign write_pop = issue_ready_owner_take && write_take;

  // The write queue and the FIFO head alternate while both could go.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else if (issue_ready_owner_take && !wait_take_q && write_can_issue && fifo_valid) begin
      write_turn_q <= !write_take;
    end
  end

  // PUSH BACK
  // A READ answered with an error keeps its lock for the poison rewrite,
  // which waits for a write slot in the write queue. A FIFO head that
  // cannot issue goes to the back of the FIFO so that it does not block
  // other lines.
  always_comb begin
    own_push = 1'b0;
    own_push_data = fifo_head;
    if (ret_valid_q) begin
      if (ret_ctx.kind == RD_READ) begin
        if (ret_q.err) begin
          own_push = 1'b1;
          own_push_data = '{
              poison_wb: 1'b1,
              owner: '{
                  lock: ret_ctx.lock,
                  rbuf: ret_ctx.rbuf,
                  kind: ret_ctx.req_kind,
                  cached: 1'b0,
                  entry: '0
              }
          };
        end
      end
    end
    if (owner_rotate && !wait_take_q && !write_take) begin
      own_push = 1'b1;
    end
  end

  // SPACING WAIT LINE
  // An owner that D0 knows to be spaced waits here instead of meeting the
  // FIFO head while its entry is busy: the successor handed over at a
  // four-stage final slot, and the owner of a fold slot. Four cycles after
  // its producer it is offered to D0 ahead of the FIFO head, and if it does
  // not issue then it joins the FIFO. The choice is registered so that it
  // adds only a 2:1 select in front of the cache-state read. To keep the
  // FIFO moving, its head gives way for at most PASS_MAX cycles in a row.
  assign wait_push = (lock_issue_route_valid && issue_route_ready && issue_ready_successor_spaced)
      || (owner_issued && issue_ready_owner_fold);
  assign wait_push_data = (owner_issued && issue_ready_owner_fold) ? ready_issue_owner : '{
          poison_wb: 1'b0,
          owner: lock_issue_route
      };
  assign wait_leave = wait_valid_q[WAIT_STAGES-1] && !(wait_take_q && owner_issued);

  always_comb begin
    passed_next = '0;
    if (wait_take_q && fifo_valid) begin
      passed_next = passed_q + 1'b1;
    end else if (wait_take_q) begin
      passed_next = passed_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_take_q  <= 1'b0;
      passed_q     <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[WAIT_STAGES-2:0], wait_push};
      wait_take_q  <= wait_valid_q[WAIT_STAGES-2] && (passed_next < 2'(PASS_MAX));
      passed_q     <= passed_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_q[0] <= wait_push_data;
    end
    for (int stage = 1; stage < WAIT_STAGES; stage++) begin
      if (wait_valid_q[stage-1]) begin
        wait_q[stage] <= wait_q[stage-1];
      end
    end
  end

endmodule
