// Assertions for lam_rbuf, bound into every instance.
module lam_rbuf_chk
  import lam_pkg::*;
#(
    parameter  int unsigned ENTRIES = RBUF_ENTRIES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    rbuf_intake_avail,
    input logic [            IDX_W-1:0]            rbuf_intake_idx,
    input logic                                    intake_rbuf_alloc,
    input logic [           HOST_W-1:0]            intake_rbuf_host,
    input logic                                    pipe_rbuf_wr_valid,
    input logic [            IDX_W-1:0]            pipe_rbuf_wr_idx,
    input logic                                    pipe_rbuf_rd_valid,
    input logic [            IDX_W-1:0]            pipe_rbuf_rd_idx,
    input logic                                    issue_rbuf_hold_valid,
    input logic [            IDX_W-1:0]            issue_rbuf_hold_idx,
    input logic                                    pipe_rbuf_release_valid,
    input logic [            IDX_W-1:0]            pipe_rbuf_release_idx,
    input logic                                    resp_rbuf_free_valid,
    input logic [            IDX_W-1:0]            resp_rbuf_free_idx,
    input logic                                    slice_hport_free_valid,
    input logic [           HOST_W-1:0]            slice_hport_free_host,
    input logic                                    release_free_q,
    input logic [           HOST_W-1:0]            release_free_host_q,
    input logic [                  1:0]            free_push,
    input logic [                  1:0][IDX_W-1:0] free_idx,
    input logic [          ENTRIES-1:0]            hold_q,
    input logic [$clog2(ENTRIES+2)-1:0]            free_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ALLOCATION SHADOW
  logic [ENTRIES-1:0] allocated_q;
  int unsigned allocated_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (free_push[port]) begin
          allocated_q[free_idx[port]] <= 1'b0;
        end
      end
      if (intake_rbuf_alloc) begin
        allocated_q[rbuf_intake_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    allocated_count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      allocated_count += int'(allocated_q[entry]);
    end
  end

  // FREE LIST
  alloc_when_free_a :
  assert property (intake_rbuf_alloc |-> rbuf_intake_avail && !allocated_q[rbuf_intake_idx]);

  no_double_free_a :
  assert property (free_push[0] |-> allocated_q[free_idx[0]]);

  no_double_free_second_a :
  assert property (free_push[1] |-> allocated_q[free_idx[1]]);

  two_frees_apart_a :
  assert property (free_push == 2'b11 |-> free_idx[0] != free_idx[1]);

  // Every entry is either allocated or on the free list.
  no_loss_a :
  assert property (int'(free_count) + int'(allocated_count) == ENTRIES);

  // RETURN AFTER RESPONSE AND RELEASE
  // An entry is responded from its response delivery and held from a hold
  // to its release. It must be back on the free list once it is responded
  // and not held.
  logic [ENTRIES-1:0] responded_q;
  logic [ENTRIES-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responded_q <= '0;
      held_q <= '0;
    end else begin
      if (resp_rbuf_free_valid) begin
        responded_q[resp_rbuf_free_idx] <= 1'b1;
      end
      if (issue_rbuf_hold_valid) begin
        held_q[issue_rbuf_hold_idx] <= 1'b1;
      end
      if (pipe_rbuf_release_valid) begin
        held_q[pipe_rbuf_release_idx] <= 1'b0;
      end
      if (intake_rbuf_alloc) begin
        responded_q[rbuf_intake_idx] <= 1'b0;
        held_q[rbuf_intake_idx] <= 1'b0;
      end
    end
  end

  offer_unallocated_a :
  assert property (rbuf_intake_avail |-> !allocated_q[rbuf_intake_idx]);

  offer_while_free_a :
  assert property (allocated_count < ENTRIES |-> rbuf_intake_avail);

  no_entry_stranded_a :
  assert property ((allocated_q & responded_q & ~held_q) == '0);

  // The free-list proof assumes these two of the slice.
  one_response_m :
  assume property (resp_rbuf_free_valid |-> !responded_q[resp_rbuf_free_idx]);

  hold_before_response_m :
  assume property (issue_rbuf_hold_valid |-> !responded_q[issue_rbuf_hold_idx]
      && !(resp_rbuf_free_valid && (resp_rbuf_free_idx == issue_rbuf_hold_idx)));

  // REQUEST RAM
  one_ram_writer_a :
  assert property (!(intake_rbuf_alloc && pipe_rbuf_wr_valid));

  read_allocated_a :
  assert property (pipe_rbuf_rd_valid |-> allocated_q[pipe_rbuf_rd_idx]);

  rewrite_allocated_a :
  assert property (pipe_rbuf_wr_valid |-> allocated_q[pipe_rbuf_wr_idx]);

  // POISON REWRITE HOLD
  hold_allocated_a :
  assert property (issue_rbuf_hold_valid |->
      allocated_q[issue_rbuf_hold_idx] && !hold_q[issue_rbuf_hold_idx]);

  release_held_a :
  assert property (pipe_rbuf_release_valid |-> hold_q[pipe_rbuf_release_idx]);

  delivered_allocated_a :
  assert property (resp_rbuf_free_valid |-> allocated_q[resp_rbuf_free_idx]);

  // FREES TO THE HOST PORTS
  // Per host, the entries taken in and not yet reported free are exactly its
  // allocated entries, and one more while a release waits for its report.
  logic [ENTRIES-1:0][HOST_W-1:0] owner_q;
  int charged_q[NUM_HOSTS];
  int owned[NUM_HOSTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        charged_q[host] <= 0;
      end
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        charged_q[host] <= charged_q[host]
            + int'(intake_rbuf_alloc && (intake_rbuf_host == HOST_W'(host)))
            - int'(slice_hport_free_valid && (slice_hport_free_host == HOST_W'(host)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_rbuf_alloc) begin
      owner_q[rbuf_intake_idx] <= intake_rbuf_host;
    end
  end

  always_comb begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      owned[host] = int'(release_free_q && (release_free_host_q == HOST_W'(host)));
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (allocated_q[entry]) begin
        owned[owner_q[entry]] += 1;
      end
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_charge
    charged_exact_a :
    assert property (charged_q[host] == owned[host]);
  end

  // A release is reported in a cycle without a delivery.
  release_report_alone_a :
  assert property (release_free_q |-> !resp_rbuf_free_valid);

  // KNOWN CONTROL
  control_known_a :
  assert property (!$isunknown({rbuf_intake_avail, free_push, free_count, slice_hport_free_valid}));

  free_host_known_a :
  assert property (slice_hport_free_valid |-> !$isunknown(slice_hport_free_host));

endmodule

bind lam_rbuf lam_rbuf_chk #(
    .ENTRIES(ENTRIES)
) rbuf_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rbuf_intake_avail      (rbuf_intake_avail),
    .rbuf_intake_idx        (rbuf_intake_idx),
    .intake_rbuf_alloc      (intake_rbuf_alloc),
    .intake_rbuf_host       (intake_rbuf_payload.host),
    .pipe_rbuf_wr_valid     (pipe_rbuf_wr_valid),
    .pipe_rbuf_wr_idx       (pipe_rbuf_wr_idx),
    .pipe_rbuf_rd_valid     (pipe_rbuf_rd_valid),
    .pipe_rbuf_rd_idx       (pipe_rbuf_rd_idx),
    .issue_rbuf_hold_valid  (issue_rbuf_hold_valid),
    .issue_rbuf_hold_idx    (issue_rbuf_hold_idx),
    .pipe_rbuf_release_valid(pipe_rbuf_release_valid),
    .pipe_rbuf_release_idx  (pipe_rbuf_release_idx),
    .resp_rbuf_free_valid   (resp_rbuf_free_valid),
    .resp_rbuf_free_idx     (resp_rbuf_free_idx),
    .slice_hport_free_valid (slice_hport_free_valid),
    .slice_hport_free_host  (slice_hport_free_host),
    .release_free_q         (release_free_q),
    .release_free_host_q    (release_free_host_q),
    .free_push              (free_push),
    .free_idx               (free_idx),
    .hold_q                 (hold_q),
    .free_count             (unused_free_count)
);
