// Formal harness of the request buffer's free list and poison-rewrite holds.
module lam_rbuf_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,

    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 2)
) (
    input logic clk,

    input logic              alloc,
    input logic [HOST_W-1:0] alloc_host,
    input logic              resp_valid,
    input logic [ IDX_W-1:0] resp_idx,
    input logic              hold_valid,
    input logic [ IDX_W-1:0] hold_idx,
    input logic              release_valid,
    input logic [ IDX_W-1:0] release_idx
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // REQUEST BUFFER
  // The request RAM, links and drain tracking take constant inputs, and no
  // property reads them. The host of each entry is free, and a delivery
  // carries the host of its entry.
  logic avail;
  logic [IDX_W-1:0] alloc_idx;
  lam_payload_t unused_payload;
  logic [HOST_W-1:0] unused_issue_host;
  logic [HOST_W-1:0] unused_miss_host;
  lam_link_t [1:0] unused_next;
  logic unused_drained;
  lam_payload_t alloc_payload;
  logic free_valid;
  logic [HOST_W-1:0] free_host;
  logic [ENTRIES-1:0][HOST_W-1:0] owner_q;

  always_comb begin
    alloc_payload = '0;
    alloc_payload.host = alloc_host;
  end

  lam_rbuf #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rbuf_intake_avail      (avail),
      .rbuf_intake_idx        (alloc_idx),
      .intake_rbuf_alloc      (alloc),
      .intake_rbuf_payload    (alloc_payload),
      .pipe_rbuf_rd_valid     (1'b0),
      .pipe_rbuf_rd_idx       ('0),
      .rbuf_pipe_rd_payload   (unused_payload),
      .pipe_rbuf_wr_valid     (1'b0),
      .pipe_rbuf_wr_idx       ('0),
      .pipe_rbuf_wr_payload   ('0),
      .issue_rbuf_host_idx    ('0),
      .rbuf_issue_host        (unused_issue_host),
      .miss_rbuf_host_idx     ('0),
      .rbuf_miss_host         (unused_miss_host),
      .lock_rbuf_link_valid   (1'b0),
      .lock_rbuf_link_idx     ('0),
      .lock_rbuf_link         ('0),
      .lock_rbuf_next_idx     ('0),
      .rbuf_lock_next         (unused_next),
      .issue_rbuf_hold_valid  (hold_valid),
      .issue_rbuf_hold_idx    (hold_idx),
      .pipe_rbuf_release_valid(release_valid),
      .pipe_rbuf_release_idx  (release_idx),
      .resp_rbuf_free_valid   (resp_valid),
      .resp_rbuf_free_idx     (resp_idx),
      .resp_rbuf_free_host    (owner_q[resp_idx]),
      .slice_hport_free_valid (free_valid),
      .slice_hport_free_host  (free_host),
      .pipe_rbuf_done_valid   (1'b0),
      .pipe_rbuf_done_idx     ('0),
      .xtbl_slice_snapshot    (1'b0),
      .slice_xtbl_drained     (unused_drained)
  );

  // SHADOW STATE
  // Per entry: allocated from intake until it is returned, responded once
  // its response is delivered, and held from a hold to its release. An
  // entry is returned by whichever comes last of its response and the
  // release of its hold.
  logic [ENTRIES-1:0] allocated_q;
  logic [ENTRIES-1:0] responded_q;
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] returned;
  int unsigned allocated_count;
  logic release_reported_q;  // a release free waits for its report
  logic [HOST_W-1:0] release_host_q;
  logic [NUM_HOSTS-1:0][IDX_W:0] charged_q;  // taken in and not reported free

  always_comb begin
    returned = '0;
    if (resp_valid && (!held_q[resp_idx] || (release_valid && (release_idx == resp_idx)))) begin
      returned[resp_idx] = 1'b1;
    end
    if (release_valid && responded_q[release_idx]) begin
      returned[release_idx] = 1'b1;
    end
    allocated_count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      allocated_count += int'(allocated_q[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      owner_q[alloc_idx] <= alloc_host;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
      responded_q <= '0;
      held_q <= '0;
      release_reported_q <= 1'b0;
      charged_q <= '0;
    end else begin
      release_reported_q <= release_valid && responded_q[release_idx];
      release_host_q <= owner_q[release_idx];
      for (int host = 0; host < NUM_HOSTS; host++) begin
        charged_q[host] <= charged_q[host] + (IDX_W + 1)'(alloc && (alloc_host == HOST_W'(host)))
            - (IDX_W + 1)'(free_valid && (free_host == HOST_W'(host)));
      end
      if (resp_valid) begin
        responded_q[resp_idx] <= 1'b1;
      end
      if (hold_valid) begin
        held_q[hold_idx] <= 1'b1;
      end
      if (release_valid) begin
        held_q[release_idx] <= 1'b0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (returned[entry]) begin
          allocated_q[entry] <= 1'b0;
          responded_q[entry] <= 1'b0;
          held_q[entry] <= 1'b0;
        end
      end
      if (alloc) begin
        allocated_q[alloc_idx] <= 1'b1;
        responded_q[alloc_idx] <= 1'b0;
        held_q[alloc_idx] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // Intake takes an entry only while one is offered. A response is
  // delivered once per allocation, and never in the cycle after a release.
  // A hold is placed on an allocated entry before its response, and a
  // release comes only for a held entry, in a later cycle than its hold.
  logic release_before_q;

  always_ff @(posedge clk) begin
    release_before_q <= rst_n && release_valid;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!alloc && !resp_valid && !hold_valid && !release_valid);
    end else begin
      if (alloc) begin
        assume (avail);
      end
      if (resp_valid) begin
        assume (allocated_q[resp_idx] && !responded_q[resp_idx]);
        assume (!release_before_q);
      end
      if (hold_valid) begin
        assume (allocated_q[hold_idx] && !held_q[hold_idx] && !responded_q[hold_idx]);
        assume (!(resp_valid && (resp_idx == hold_idx)));
      end
      if (release_valid) begin
        assume (held_q[release_idx]);
        assume (!(hold_valid && (hold_idx == release_idx)));
      end
    end
  end

  // PROPERTIES
  localparam int unsigned PTR_W = $clog2(ENTRIES);

  logic [1:0] free_push;
  logic [1:0][IDX_W-1:0] free_idx;
  logic [COUNT_W-1:0] free_count;
  logic [PTR_W-1:0] slot_ptr;
  int unsigned copies;
  int unsigned owned[NUM_HOSTS];

  assign free_push  = dut.free_push;
  assign free_idx   = dut.free_idx;
  assign free_count = dut.unused_free_count;

  always_comb begin
    slot_ptr = '0;
    copies   = 0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      owned[host] = int'(release_reported_q && (release_host_q == HOST_W'(host)));
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owned[host] += int'(allocated_q[entry] && (owner_q[entry] == HOST_W'(host)));
      end
    end
    if (rst_n) begin
      // host ports: per host, the entries taken in and not reported free
      // are its allocated entries, and one more while a release waits for
      // its report, which comes in a cycle without a delivery
      for (int host = 0; host < NUM_HOSTS; host++) begin
        assert (int'(charged_q[host]) == owned[host]);
      end
      if (release_reported_q) begin
        assert (!resp_valid && free_valid && (free_host == release_host_q));
      end
      assert (dut.release_free_q == release_reported_q);
      if (release_reported_q) begin
        assert (dut.release_free_host_q == release_host_q);
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (allocated_q[entry]) begin
          assert (dut.host_q[entry] == owner_q[entry]);
        end
      end

      // no entry duplicated: an offered entry is not allocated, and a
      // push returns an allocated entry once
      if (avail) begin
        assert (!allocated_q[alloc_idx]);
      end
      for (int port = 0; port < 2; port++) begin
        if (free_push[port]) begin
          assert (allocated_q[free_idx[port]] && returned[free_idx[port]]);
        end
      end
      if (free_push == 2'b11) begin
        assert (free_idx[0] != free_idx[1]);
      end

      // no entry lost: every returned entry is pushed, and every entry is
      // allocated or free
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (returned[entry]) begin
          assert ((free_push[0] && (free_idx[0] == IDX_W'(entry)))
                  || (free_push[1] && (free_idx[1] == IDX_W'(entry))));
        end
      end
      assert (int'(free_count) + allocated_count == ENTRIES);
      if (allocated_count < ENTRIES) begin
        assert (avail);
      end

      // hold state, for the induction step
      assert (((held_q | responded_q) & ~allocated_q) == '0);
      assert (dut.hold_q == held_q);
      assert (dut.delivered_q == (held_q & responded_q));

      // free list: each entry that is not allocated exactly once
      assert (int'(dut.free_list.store_count_q) <= ENTRIES);
      assert (dut.free_list.write_ptr_q
              == PTR_W'(dut.free_list.read_ptr_q + dut.free_list.store_count_q));
      for (int entry = 0; entry < ENTRIES; entry++) begin
        copies = int'(dut.free_list.head_valid_q && (dut.free_list.head_q == IDX_W'(entry)));
        for (int place = 0; place < ENTRIES; place++) begin
          slot_ptr = PTR_W'(dut.free_list.read_ptr_q + PTR_W'(place));
          if ((place < int'(dut.free_list.store_count_q))
              && (dut.free_list.storage_q[slot_ptr] == IDX_W'(entry))) begin
            copies++;
          end
        end
        assert (copies == int'(!allocated_q[entry]));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (allocated_count == ENTRIES);
      cover ((free_count == COUNT_W'(1)) && alloc && resp_valid);
      cover (free_push == 2'b11);
      cover (resp_valid && release_valid && (resp_idx == release_idx));
      cover (release_valid && responded_q[release_idx]);
      cover (resp_valid && held_q[resp_idx] && !release_valid);
      cover (release_reported_q && alloc && (alloc_host != release_host_q));
    end
  end

endmodule
