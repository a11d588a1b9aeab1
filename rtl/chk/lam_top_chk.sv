// Assertions across the front end and the slices, bound into lam_top.
module lam_top_chk
  import lam_pkg::*;
#(
    parameter bit LAM_PAIR = 1'b1
) (
    input logic clk,
    input logic rst_sync_n,

    input logic [NUM_HOSTS-1:0] host_req_ready,
    input logic [NUM_HOSTS-1:0] host_rsp_valid,
    input logic [NUM_HOSTS-1:0] bi_valid,
    input logic [NUM_HOSTS-1:0] bi_ack_ready,
    input logic                 apb_pready,
    input logic                 irq,

    input logic           [NUM_SLICES-1:0]                slice_hport_rsp_valid,
    input lam_slice_rsp_t [NUM_SLICES-1:0]                slice_hport_rsp,
    input logic           [NUM_SLICES-1:0][NUM_HOSTS-1:0] hport_slice_rsp_credit,

    input logic       [NUM_SLICES-1:0][NUM_HOSTS-1:0] slice_hport_bi_valid,
    input logic       [NUM_SLICES-1:0][NUM_HOSTS-1:0] hport_slice_bi_ready,
    input logic       [NUM_SLICES-1:0][NUM_HOSTS-1:0] hport_slice_bi_ack_valid,
    input lam_bi_id_t [NUM_SLICES-1:0][NUM_HOSTS-1:0] hport_slice_bi_ack,

    input logic                                  sarb_pair_take,
    input logic           [      PAIR_IDX_W-1:0] pair_sarb_entry,
    input logic           [      NUM_SLICES-1:0] sarb_slice_valid,
    input lam_slice_req_t [      NUM_SLICES-1:0] sarb_slice_req
);

  localparam int unsigned SHARED_ENTRIES = RBUF_ENTRIES - NUM_HOSTS * HOST_RESERVE;
  localparam int unsigned CREDIT_COUNT_W = $clog2(RSP_CREDITS + 1);
  localparam int unsigned USE_W = $clog2(HOST_CAP + 1);
  localparam int unsigned POOL_W = $clog2(SHARED_ENTRIES + 1);
  localparam int unsigned RBUF_COUNT_W = $clog2(RBUF_ENTRIES + 2);

  // INTERNAL STATE
  // Reached by upward names from the instance that lam_top binds.
  logic [NUM_HOSTS-1:0][NUM_SLICES-1:0][USE_W-1:0] hport_use;
  logic [NUM_SLICES-1:0][POOL_W-1:0] pool_free;
  logic [NUM_SLICES-1:0][RBUF_COUNT_W-1:0] rbuf_free;
  logic [NUM_SLICES-1:0] rbuf_avail;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_use
    assign hport_use[host] = gen_hport[host].hport.use_q;
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_rbuf
    assign rbuf_free[slice]  = gen_slice[slice].slice_unit.u_rbuf.unused_free_count;
    assign rbuf_avail[slice] = gen_slice[slice].slice_unit.u_rbuf.rbuf_intake_avail;
  end

  assign pool_free = sarb.pool_q;

  default clocking @(posedge clk);
  endclocking

  // RESET
  // Checked with the synchronized reset, so these hold while it is
  // asserted. Checked from its second edge low: a reset that is low from
  // power-up has no falling edge in simulation, so the flops take it at the
  // first edge.
  quiet_in_reset_a :
  assert property (@(posedge clk) !rst_sync_n [*2] |-> host_req_ready == '0 && host_rsp_valid == '0
      && bi_valid == '0 && bi_ack_ready == '0 && !apb_pready && !irq);

  // SHARED POOL
  // Per slice, the free shared entries and every host's use above its
  // reserve add up to the pool size.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_pool
    int shared_total;

    always_comb begin
      shared_total = int'(pool_free[slice]);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (int'(hport_use[host][slice]) > HOST_RESERVE) begin
          shared_total += int'(hport_use[host][slice]) - HOST_RESERVE;
        end
      end
    end

    pool_conserved_a :
    assert property (disable iff (!rst_sync_n) shared_total == SHARED_ENTRIES);
  end

  // RESERVE IN THE REQUEST BUFFER
  // Per slice, the request buffer has a free entry for every entry that a
  // host has left of its reserve, so intake never stalls a host below it.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_reserve
    int   unused_reserve;
    logic below_reserve;

    always_comb begin
      unused_reserve = 0;
      below_reserve  = 1'b0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (int'(hport_use[host][slice]) < HOST_RESERVE) begin
          unused_reserve += HOST_RESERVE - int'(hport_use[host][slice]);
          below_reserve = 1'b1;
        end
      end
    end

    reserve_room_a :
    assert property (disable iff (!rst_sync_n) int'(rbuf_free[slice]) >= unused_reserve);

    intake_open_below_reserve_a :
    assert property (disable iff (!rst_sync_n) below_reserve |-> rbuf_avail[slice]);
  end

  // RESPONSE CREDITS
  // A slice starts with RSP_CREDITS per host and sends a response only while
  // it holds one.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_credit_slice
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_credit_host
      logic [CREDIT_COUNT_W-1:0] credits_q;
      logic                      spend;
      logic                      refund;

      assign spend = slice_hport_rsp_valid[slice] && (slice_hport_rsp[slice].host == HOST_W'(host));
      assign refund = hport_slice_rsp_credit[slice][host];

      always_ff @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          credits_q <= CREDIT_COUNT_W'(RSP_CREDITS);
        end else begin
          credits_q <= credits_q - CREDIT_COUNT_W'(spend) + CREDIT_COUNT_W'(refund);
        end
      end

      response_with_credit_a :
      assert property (disable iff (!rst_sync_n) spend |-> credits_q != '0);

      credit_bound_a :
      assert property (disable iff (!rst_sync_n) int'(credits_q) <= RSP_CREDITS);
    end
  end

  // BACK-INVALIDATION
  // A slice sees only BI_ACKs that name it, and a port takes only a head
  // that its slice offers.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_bi_slice
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_bi_host
      ack_to_named_slice_a :
      assert property (disable iff (!rst_sync_n) hport_slice_bi_ack_valid[slice][host]
          |-> hport_slice_bi_ack[slice][host].slice == 1'(slice));

      bi_take_offered_a :
      assert property (disable iff (!rst_sync_n) hport_slice_bi_ready[slice][host]
          |-> slice_hport_bi_valid[slice][host]);
    end
  end

  // TWO-LINE OPERATIONS
  // An admitted pair loads both Arbitrate registers with its halves and the
  // entry that was offered. Without LAM_PAIR every message with pair set is
  // a request error.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_pair_slice
    if (LAM_PAIR) begin : gen_pair
      take_loads_half_a :
      assert property (disable iff (!rst_sync_n) sarb_pair_take
          |=> sarb_slice_valid[slice] && sarb_slice_req[slice].req.pair
          && !sarb_slice_req[slice].pair_err
          && (sarb_slice_req[slice].req.addr[SLICE_BIT] == 1'(slice))
          && (sarb_slice_req[slice].pair_entry == $past(pair_sarb_entry)));

      applied_only_pair_a :
      assert property (disable iff (!rst_sync_n) slice_hport_rsp_valid[slice]
          && slice_hport_rsp[slice].rsp.applied |-> slice_hport_rsp[slice].rsp.pair);
    end else begin : gen_no_pair
      no_admitted_half_a :
      assert property (disable iff (!rst_sync_n) sarb_slice_valid[slice]
          && sarb_slice_req[slice].req.pair |-> sarb_slice_req[slice].pair_err);

      pair_request_error_a :
      assert property (disable iff (!rst_sync_n) slice_hport_rsp_valid[slice]
          && slice_hport_rsp[slice].rsp.pair
          |-> (slice_hport_rsp[slice].rsp.status == ST_REQUEST_ERR)
          && !slice_hport_rsp[slice].rsp.applied);
    end
  end

  // Both halves of one pair come from one host with one tag.
  if (LAM_PAIR) begin : gen_pair_halves
    halves_match_a :
    assert property (disable iff (!rst_sync_n) sarb_pair_take
        |=> (sarb_slice_req[0].host == sarb_slice_req[1].host)
        && (sarb_slice_req[0].req.tag == sarb_slice_req[1].req.tag)
        && (sarb_slice_req[0].req.op == sarb_slice_req[1].req.op));
  end

endmodule

bind lam_top lam_top_chk #(
    .LAM_PAIR(LAM_PAIR)
) top_chk (
    .clk                     (clk),
    .rst_sync_n              (rst_sync_n),
    .host_req_ready          (host_req_ready),
    .host_rsp_valid          (host_rsp_valid),
    .apb_pready              (apb_pready),
    .irq                     (irq),
    .slice_hport_rsp_valid   (slice_hport_rsp_valid),
    .slice_hport_rsp         (slice_hport_rsp),
    .hport_slice_rsp_credit  (hport_slice_rsp_credit),
    .bi_valid                (bi_valid),
    .bi_ack_ready            (bi_ack_ready),
    .slice_hport_bi_valid    (slice_hport_bi_valid),
    .hport_slice_bi_ready    (hport_slice_bi_ready),
    .hport_slice_bi_ack_valid(hport_slice_bi_ack_valid),
    .hport_slice_bi_ack      (hport_slice_bi_ack),
    .sarb_pair_take          (sarb_pair_take),
    .pair_sarb_entry         (pair_sarb_entry),
    .sarb_slice_valid        (sarb_slice_valid),
    .sarb_slice_req          (sarb_slice_req)
);
