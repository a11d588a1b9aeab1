// Assertions for lam_sarb.
module lam_sarb_chk
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_PAIR = 1'b1,
    parameter int unsigned LAM_CACHE_LINES = 256,
    localparam int unsigned SHARED_ENTRIES = RBUF_ENTRIES - NUM_HOSTS * HOST_RESERVE,
    localparam int unsigned POOL_W = $clog2(SHARED_ENTRIES + 1),
    localparam int unsigned SET_W = $clog2(LAM_CACHE_LINES / CACHE_WAYS)
) (
    input logic clk,
    input logic rst_n,

    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_valid,
    input lam_host_req_t  [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_req,
    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_shared,
    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_release,
    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_pair,
    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_pair_err,
    input logic           [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] sarb_hport_grant,
    input logic                                              xtbl_sarb_pending_valid,
    input logic           [  EXTENT_W-1:0]                   xtbl_sarb_pending_extent,
    input logic           [NUM_SLICES-1:0][            31:0] slice_sarb_set_hold,
    input lam_lock_rows_t [ NUM_HOSTS-1:0][  NUM_SLICES-1:0] hport_sarb_lock_rows,
    input logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0] slice_sarb_lock_busy,
    input logic           [NUM_SLICES-1:0]                   sarb_slice_valid,
    input lam_slice_req_t [NUM_SLICES-1:0]                   sarb_slice_req,
    input logic           [NUM_SLICES-1:0]                   slice_sarb_ready,
    input logic           [NUM_SLICES-1:0][      POOL_W-1:0] pool,
    input logic                                              pair_sarb_free,
    input logic           [PAIR_IDX_W-1:0]                   pair_sarb_entry,
    input logic                                              sarb_pair_take
);

  localparam int unsigned SET_LSB = LINE_OFFSET_W + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every $past and $stable below takes a module-level signal. Verilator 5.052
  // resolves a sampled-value function of a signal declared inside a generate
  // loop to the first iteration's copy, so slice 1 and host 1 onwards would
  // compare against slice 0 and host 0.
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] grant;
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] release_entry;
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] shared_grant;
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] head_free;  // valid, no hold, and the slice can take
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] single_grantable;
  logic [ NUM_HOSTS-1:0]                pair_grantable;
  logic [ NUM_HOSTS-1:0]                pair_admitted;
  logic [NUM_SLICES-1:0]                take;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_host
      assign grant[slice][host] = sarb_hport_grant[host][slice];
      assign release_entry[slice][host] = hport_sarb_release[host][slice];
      assign shared_grant[slice][host] = grant[slice][host] && hport_sarb_shared[host][slice];

      // GRANT RULES
      grant_needs_valid_a :
      assert property (grant[slice][host] |-> hport_sarb_valid[host][slice]);

      no_grant_pending_extent_a :
      assert property (grant[slice][host] && xtbl_sarb_pending_valid
          |-> hport_sarb_req[host][slice].addr[EXTENT_LSB+:EXTENT_W] != xtbl_sarb_pending_extent);

      no_grant_held_set_a :
      assert property (grant[slice][host]
          |-> !slice_sarb_set_hold[slice][hport_sarb_req[host][slice].addr[SET_LSB+:SET_W]]);

      // The route copy carries the rows of the queued request's own line,
      // and no head is granted while every candidate is busy in the map.
      lam_lock_rows_t head_rows;
      logic [LOCK_WAYS-1:0] head_way_busy;

      assign head_rows = lock_rows_of(hport_sarb_req[host][slice].addr[LINE_OFFSET_W+:LINE_ADDR_W]);

      for (genvar way = 0; way < LOCK_WAYS; way++) begin : gen_way
        assign head_way_busy[way] =
            slice_sarb_lock_busy[slice][LOCK_IDX_W'(head_rows[way]*LOCK_WAYS+way)];
      end

      route_rows_a :
      assert property (hport_sarb_valid[host][slice] |-> hport_sarb_lock_rows[host][slice] == head_rows);

      no_grant_all_candidates_busy_a :
      assert property (grant[slice][host] |-> head_way_busy != '1);

      no_grant_empty_pool_a :
      assert property (grant[slice][host] && hport_sarb_shared[host][slice] |-> pool[slice] != '0);

      assign head_free[slice][host] = hport_sarb_valid[host][slice] && take[slice]
          && !(xtbl_sarb_pending_valid
          && hport_sarb_req[host][slice].addr[EXTENT_LSB+:EXTENT_W] == xtbl_sarb_pending_extent)
          && !slice_sarb_set_hold[slice][hport_sarb_req[host][slice].addr[SET_LSB+:SET_W]]
          && (head_way_busy != '1) && !(hport_sarb_shared[host][slice] && pool[slice] == '0);
      assign single_grantable[slice][host] = head_free[slice][host] && !hport_sarb_pair[host][slice];

      // PAIR HALVES
      // A pair half is granted only in a pair cycle, together with its
      // partner, and a single grant carries its head's error mark.
      pair_half_not_alone_a :
      assert property (grant[slice][host] && hport_sarb_pair[host][slice]
          |-> sarb_pair_take && grant[1-slice][host]);

      single_carries_error_mark_a :
      assert property (grant[slice][host] && !sarb_pair_take
          |=> sarb_slice_req[slice].pair_err == $past(
          hport_sarb_pair_err[host][slice]
      ));

      // The granted request reaches the slice with its host index.
      grant_lands_a :
      assert property (grant[slice][host] |=> sarb_slice_valid[slice]
          && sarb_slice_req[slice].host == HOST_W'(host)
          && sarb_slice_req[slice].req == $past(
          hport_sarb_req[host][slice]
      ));
    end

    // ONE GRANT PER SLICE PER CYCLE
    one_grant_a :
    assert property ($onehot0(grant[slice]));

    assign take[slice] = !sarb_slice_valid[slice] || slice_sarb_ready[slice];

    // A pair cycle grants its pair and nothing else in either slice, and
    // both Arbitrate registers get the halves with the offered entry.
    pair_cycle_grants_pair_a :
    assert property (sarb_pair_take |-> grant[slice] == pair_admitted);

    pair_lands_a :
    assert property (sarb_pair_take |=> sarb_slice_valid[slice] && !sarb_slice_req[slice].pair_err
        && sarb_slice_req[slice].req.pair && sarb_slice_req[slice].pair_entry == $past(
        pair_sarb_entry
    ));

    one_release_a :
    assert property ($onehot0(release_entry[slice]));

    no_grant_when_stalled_a :
    assert property (sarb_slice_valid[slice] && !slice_sarb_ready[slice] |-> grant[slice] == '0);

    // ARBITRATE REGISTER
    slice_valid_held_a :
    assert property (sarb_slice_valid[slice] && !slice_sarb_ready[slice]
        |=> sarb_slice_valid[slice] && $stable(
        sarb_slice_req[slice]
    ));

    // SHARED POOL
    pool_bound_a :
    assert property (int'(pool[slice]) <= SHARED_ENTRIES);

    pool_step_a :
    assert property (1'b1 |=> int'(pool[slice]) == int'($past(
        pool[slice]
    )) - int'($past(
        |shared_grant[slice]
    )) + int'($past(
        |release_entry[slice]
    )));
  end

  // PAIR ADMISSION
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_pair_host
    assign pair_grantable[host] = LAM_PAIR && pair_sarb_free && head_free[0][host]
        && head_free[1][host] && hport_sarb_pair[host][0] && hport_sarb_pair[host][1];
    assign pair_admitted[host] = sarb_pair_take && grant[0][host] && grant[1][host];
  end

  one_pair_a :
  assert property (sarb_pair_take |-> $onehot(pair_admitted) && pair_sarb_free);

  pair_admitted_grantable_a :
  assert property (sarb_pair_take |-> (pair_admitted & ~pair_grantable) == '0);

  same_host_in_both_a :
  assert property (sarb_pair_take |=> sarb_slice_req[0].host == sarb_slice_req[1].host);

  // A grantable pair is admitted unless the last cycle admitted one and a
  // single head is grantable, and pairs in two cycles in a row leave no
  // single head waiting.
  pair_when_grantable_a :
  assert property ((|pair_grantable) && !($past(
      sarb_pair_take
  ) && (|single_grantable)) |-> sarb_pair_take);

  pairs_take_turns_a :
  assert property (sarb_pair_take && $past(sarb_pair_take) |-> single_grantable == '0);

  // PAIR ORDER
  // A pair cycle loads the halves into both Arbitrate registers at once.
  // Pairs are numbered in admission order, and each slice must take its
  // halves in that order with their host and entry, so the two slices take
  // them in the same order. Only an admitted half reaches a slice with pair
  // set and no error mark.
  logic [ NUM_HOSTS-1:0]                 pair_host;
  logic [    HOST_W-1:0]                 pair_host_index;
  logic [NUM_SLICES-1:0]                 half_taken;
  logic [           5:0]                 admitted_q;
  logic [NUM_SLICES-1:0][           5:0] taken_q;
  logic [NUM_SLICES-1:0]                 half_q;
  logic [NUM_SLICES-1:0][           5:0] number_q;
  logic [NUM_SLICES-1:0][    HOST_W-1:0] host_q;
  logic [NUM_SLICES-1:0][PAIR_IDX_W-1:0] entry_q;

  always_comb begin
    pair_host_index = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      pair_host[host] = grant[0][host] && grant[1][host];
      if (pair_host[host]) begin
        pair_host_index = HOST_W'(host);
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      half_taken[slice] = sarb_slice_valid[slice] && slice_sarb_ready[slice] && half_q[slice];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
      taken_q    <= '0;
      half_q     <= '0;
      number_q   <= '0;
      host_q     <= '0;
      entry_q    <= '0;
    end else begin
      if (sarb_pair_take) begin
        admitted_q <= admitted_q + 1'b1;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (half_taken[slice]) begin
          taken_q[slice] <= taken_q[slice] + 1'b1;
        end
        if (take[slice]) begin
          half_q[slice]   <= sarb_pair_take;
          number_q[slice] <= admitted_q;
          host_q[slice]   <= pair_host_index;
          entry_q[slice]  <= pair_sarb_entry;
        end
      end
    end
  end

  pair_loads_both_a :
  assert property (sarb_pair_take |-> take == '1);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_order_slice
    pair_order_a :
    assert property (half_taken[slice] |-> number_q[slice] == taken_q[slice]);

    pair_half_marked_a :
    assert property (sarb_slice_valid[slice] |-> half_q[slice]
        == (sarb_slice_req[slice].req.pair && !sarb_slice_req[slice].pair_err));

    pair_half_fields_a :
    assert property (sarb_slice_valid[slice] && half_q[slice]
        |-> (sarb_slice_req[slice].host == host_q[slice])
        && (sarb_slice_req[slice].pair_entry == entry_q[slice]));

    pair_one_behind_a :
    assert property (admitted_q == taken_q[slice] + 6'(sarb_slice_valid[slice] && half_q[slice]));

    // The host ports mark every head with the pair bit as an admissible
    // half or as an error.
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_order_host
      head_pair_marks_a :
      assert property (hport_sarb_valid[host][slice] && hport_sarb_pair[host][slice]
          |-> hport_sarb_req[host][slice].pair && !hport_sarb_pair_err[host][slice]);

      head_pair_bit_marked_a :
      assert property (hport_sarb_valid[host][slice] && hport_sarb_req[host][slice].pair
          && !hport_sarb_pair[host][slice] |-> hport_sarb_pair_err[host][slice]);
    end
  end

  // WAIT BOUNDS
  // A pair grantable in every cycle from t is admitted by t + 15, and a
  // single head grantable in every cycle from t is granted by t + 31.
  localparam int unsigned PAIR_BOUND = 15;
  localparam int unsigned SINGLE_BOUND = 31;

  logic [NUM_HOSTS-1:0][5:0] pair_wait_q;
  logic [NUM_SLICES-1:0][NUM_HOSTS-1:0][5:0] single_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_wait_q   <= '0;
      single_wait_q <= '0;
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (pair_grantable[host] && !pair_admitted[host]) begin
          pair_wait_q[host] <= pair_wait_q[host] + 6'(pair_wait_q[host] != '1);
        end else begin
          pair_wait_q[host] <= '0;
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (single_grantable[slice][host] && !grant[slice][host]) begin
            single_wait_q[slice][host] <= single_wait_q[slice][host]
                + 6'(single_wait_q[slice][host] != '1);
          end else begin
            single_wait_q[slice][host] <= '0;
          end
        end
      end
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_bound_host
    pair_bound_a :
    assert property (pair_grantable[host] && int'(pair_wait_q[host]) >= PAIR_BOUND
        |-> pair_admitted[host]);

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_bound_slice
      single_bound_a :
      assert property (single_grantable[slice][host]
          && int'(single_wait_q[slice][host]) >= SINGLE_BOUND |-> grant[slice][host]);
    end
  end

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({sarb_hport_grant, sarb_slice_valid, sarb_pair_take}));

endmodule

bind lam_sarb lam_sarb_chk #(
    .LAM_PAIR(LAM_PAIR),
    .LAM_CACHE_LINES(LAM_CACHE_LINES)
) sarb_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hport_sarb_valid        (hport_sarb_valid),
    .hport_sarb_req          (hport_sarb_req),
    .hport_sarb_shared       (hport_sarb_shared),
    .hport_sarb_release      (hport_sarb_release),
    .hport_sarb_pair         (hport_sarb_pair),
    .hport_sarb_pair_err     (hport_sarb_pair_err),
    .sarb_hport_grant        (sarb_hport_grant),
    .xtbl_sarb_pending_valid (xtbl_sarb_pending_valid),
    .xtbl_sarb_pending_extent(xtbl_sarb_pending_extent),
    .slice_sarb_set_hold     (slice_sarb_set_hold),
    .hport_sarb_lock_rows    (hport_sarb_lock_rows),
    .slice_sarb_lock_busy    (slice_sarb_lock_busy),
    .sarb_slice_valid        (sarb_slice_valid),
    .sarb_slice_req          (sarb_slice_req),
    .slice_sarb_ready        (slice_sarb_ready),
    .pool                    (pool_q),
    .pair_sarb_free          (pair_sarb_free),
    .pair_sarb_entry         (pair_sarb_entry),
    .sarb_pair_take          (sarb_pair_take)
);
