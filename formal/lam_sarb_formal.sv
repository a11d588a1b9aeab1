// Formal harness of the slice arbiter's pair admission at three hosts, with a count of pairs per slice.
module lam_sarb_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned HOSTS = 3,
    parameter int unsigned ENTRIES = 6,
    parameter int unsigned RESERVE = 1,
    parameter int unsigned COUNT_W = 3,
    localparam int unsigned SET_FIELD_W = 5,
    localparam int unsigned GRANT_W = $clog2(HOSTS)
) (
    input logic clk,

    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_valid,
    input lam_host_req_t  [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_req,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0][   EXTENT_W-1:0] head_extent,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0][SET_FIELD_W-1:0] head_set,
    input lam_lock_rows_t [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_lock_rows,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_shared,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_release,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_pair,
    input logic           [     HOSTS-1:0][  NUM_SLICES-1:0]                  head_pair_err,
    input logic                                                               extent_pending_valid,
    input logic           [  EXTENT_W-1:0]                                    extent_pending,
    input logic           [NUM_SLICES-1:0][            31:0]                  set_hold,
    input logic           [NUM_SLICES-1:0][LOCK_ENTRIES-1:0]                  lock_busy,
    input logic           [NUM_SLICES-1:0]                                    slice_ready,
    input logic                                                               pair_free,
    input logic           [PAIR_IDX_W-1:0]                                    pair_entry
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // SLICE ARBITER
  logic           [     HOSTS-1:0][NUM_SLICES-1:0] grant;
  logic           [NUM_SLICES-1:0]                 slice_valid;
  lam_slice_req_t [NUM_SLICES-1:0]                 slice_req;
  logic                                            take;

  lam_sarb #(
      .LAM_PAIR       (1'b1),
      .LAM_CACHE_LINES(16),
      .HOSTS          (HOSTS),
      .ENTRIES        (ENTRIES),
      .RESERVE        (RESERVE)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_sarb_valid        (head_valid),
      .hport_sarb_req          (head_req),
      .hport_sarb_extent       (head_extent),
      .hport_sarb_set          (head_set),
      .hport_sarb_lock_rows    (head_lock_rows),
      .hport_sarb_shared       (head_shared),
      .hport_sarb_release      (head_release),
      .hport_sarb_pair         (head_pair),
      .hport_sarb_pair_err     (head_pair_err),
      .sarb_hport_grant        (grant),
      .xtbl_sarb_pending_valid (extent_pending_valid),
      .xtbl_sarb_pending_extent(extent_pending),
      .slice_sarb_set_hold     (set_hold),
      .slice_sarb_lock_busy    (lock_busy),
      .sarb_slice_valid        (slice_valid),
      .sarb_slice_req          (slice_req),
      .slice_sarb_ready        (slice_ready),
      .pair_sarb_free          (pair_free),
      .pair_sarb_entry         (pair_entry),
      .sarb_pair_take          (take)
  );

  // SHADOW
  // Pairs are numbered in admission order. Per slice, the Arbitrate
  // register holds at most one request, and the harness keeps whether it is
  // an admitted pair half, with the pair's number, host and entry, and
  // counts the pair halves the slice has taken.
  logic [NUM_SLICES-1:0] loads;
  logic [NUM_SLICES-1:0] taken;
  logic [NUM_SLICES-1:0] half_taken;
  logic [HOSTS-1:0] pair_host;
  logic [HOST_W-1:0] pair_host_index;

  logic [COUNT_W-1:0] admitted_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] taken_q;
  logic [NUM_SLICES-1:0] half_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] number_q;
  logic [NUM_SLICES-1:0][HOST_W-1:0] host_q;
  logic [NUM_SLICES-1:0][PAIR_IDX_W-1:0] entry_q;

  always_comb begin
    pair_host = '0;
    pair_host_index = '0;
    for (int host = 0; host < HOSTS; host++) begin
      pair_host[host] = grant[host][0] && grant[host][1];
      if (pair_host[host]) begin
        pair_host_index = HOST_W'(host);
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      loads[slice] = !slice_valid[slice] || slice_ready[slice];
      taken[slice] = slice_valid[slice] && slice_ready[slice];
      half_taken[slice] = taken[slice] && half_q[slice];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_q <= '0;
      taken_q    <= '0;
      half_q     <= '0;
    end else begin
      if (take) begin
        admitted_q <= admitted_q + 1'b1;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (half_taken[slice]) begin
          taken_q[slice] <= taken_q[slice] + 1'b1;
        end
        if (loads[slice]) begin
          half_q[slice]   <= take;
          number_q[slice] <= admitted_q;
          host_q[slice]   <= pair_host_index;
          entry_q[slice]  <= pair_entry;
        end
      end
    end
  end

  // ENVIRONMENT
  // A head with the pair mark is a pair half, and a head with the pair bit
  // but no pair mark carries the error mark, as the host ports make them
  // (head_pair_marks_a and head_pair_bit_marked_a in simulation).
  always_comb begin
    if (rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (head_valid[host][slice] && head_pair[host][slice]) begin
            assume (head_req[host][slice].pair && !head_pair_err[host][slice]);
          end
          if (head_valid[host][slice] && head_req[host][slice].pair && !head_pair[host][slice])
          begin
            assume (head_pair_err[host][slice]);
          end
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          // a pair half is granted only with its partner, in a pair cycle
          if (grant[host][slice] && head_pair[host][slice]) begin
            assert (take && grant[host][1-slice] && head_pair[host][1-slice]);
          end
        end
      end
      if (take) begin
        // a pair cycle admits one pair and loads it into both slices
        assert ((pair_host != '0) && ((pair_host & (pair_host - 1'b1)) == '0));
        for (int host = 0; host < HOSTS; host++) begin
          assert (grant[host] == {2{pair_host[host]}});
        end
        assert (loads == '1);
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        // each slice takes the admitted pair halves in admission order, so
        // the two slices take them in the same order
        if (half_taken[slice]) begin
          assert (number_q[slice] == taken_q[slice]);
        end
        // a half reaches the slice as an admitted pair half with its host
        // and entry, and any other request does not look like one
        if (slice_valid[slice]) begin
          assert (half_q[slice] == (slice_req[slice].req.pair && !slice_req[slice].pair_err));
          if (half_q[slice]) begin
            assert (slice_req[slice].host == host_q[slice]);
            assert (slice_req[slice].pair_entry == entry_q[slice]);
          end
        end
      end
    end
  end

  // INDUCTION STATE
  // A slice is at most one pair behind the admissions, and that pair is in
  // its Arbitrate register.
  always_comb begin
    if (rst_n) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (!half_q[slice] || slice_valid[slice]);
        if (slice_valid[slice] && half_q[slice]) begin
          assert (number_q[slice] == taken_q[slice]);
          assert (admitted_q == taken_q[slice] + 1'b1);
        end else begin
          assert (admitted_q == taken_q[slice]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (take && (slice_valid == 2'b11) && (half_q == 2'b10));
      cover (half_taken == 2'b10 && (admitted_q == 3'd2));
      cover (half_taken == 2'b01 && (taken_q[1] == 3'd2) && (taken_q[0] == 3'd1));
      cover (take && dut.gen_pair.turn_q);
      cover (taken[0] && !half_q[0] && slice_req[0].req.pair && slice_req[0].pair_err);
    end
  end

endmodule
