// Request buffer of a slice: free list, request RAM, waiter links and drain tracking.
module lam_rbuf
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter  bit          LAM_PAIR = 1'b1,
    parameter  int unsigned ENTRIES  = RBUF_ENTRIES,
    localparam int unsigned IDX_W    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // allocation at intake 1
    output logic                     rbuf_intake_avail,
    output logic         [IDX_W-1:0] rbuf_intake_idx,
    input  logic                     intake_rbuf_alloc,
    input  lam_payload_t             intake_rbuf_payload,

    // request RAM, read at D1 and rewritten at D7
    input  logic                     pipe_rbuf_rd_valid,
    input  logic         [IDX_W-1:0] pipe_rbuf_rd_idx,
    output lam_payload_t             rbuf_pipe_rd_payload,
    input  logic                     pipe_rbuf_wr_valid,
    input  logic         [IDX_W-1:0] pipe_rbuf_wr_idx,
    input  lam_payload_t             pipe_rbuf_wr_payload,

    // requesting host
    input  logic [ IDX_W-1:0] issue_rbuf_host_idx,
    output logic [HOST_W-1:0] rbuf_issue_host,
    input  logic [ IDX_W-1:0] miss_rbuf_host_idx,
    output logic [HOST_W-1:0] rbuf_miss_host,

    // pair control, written at intake 1 and when a pair half is decided
    input  logic                           intake_rbuf_pair_valid,
    input  logic          [PAIR_IDX_W-1:0] intake_rbuf_pair_entry,
    input  logic                           park_rbuf_decided_valid,
    input  logic          [     IDX_W-1:0] park_rbuf_decided_idx,
    input  logic                           park_rbuf_applied,
    input  lam_pair_out_e                  park_rbuf_out,
    output logic                           rbuf_issue_pair,
    output logic          [PAIR_IDX_W-1:0] rbuf_issue_pair_entry,
    output logic                           rbuf_issue_decided,
    output logic                           rbuf_issue_applied,
    output lam_pair_out_e                  rbuf_issue_pair_out,
    input  logic          [     IDX_W-1:0] issue_rbuf_err_idx,
    output logic                           rbuf_issue_err_pair,
    output logic          [PAIR_IDX_W-1:0] rbuf_issue_err_pair_entry,

    // waiter links
    input  logic                             lock_rbuf_link_valid,
    input  logic      [IDX_W-1:0]            lock_rbuf_link_idx,
    input  lam_link_t                        lock_rbuf_link,
    input  logic      [      1:0][IDX_W-1:0] lock_rbuf_next_idx,
    output lam_link_t [      1:0]            rbuf_lock_next,

    // entries kept for a poison rewrite
    input logic             issue_rbuf_hold_valid,
    input logic [IDX_W-1:0] issue_rbuf_hold_idx,
    input logic             pipe_rbuf_release_valid,
    input logic [IDX_W-1:0] pipe_rbuf_release_idx,

    // response delivered
    input logic              resp_rbuf_free_valid,
    input logic [ IDX_W-1:0] resp_rbuf_free_idx,
    input logic [HOST_W-1:0] resp_rbuf_free_host,

    // entry freed, to the host ports
    output logic              slice_hport_free_valid,
    output logic [HOST_W-1:0] slice_hport_free_host,

    // request record has left the slice
    input logic             pipe_rbuf_done_valid,
    input logic [IDX_W-1:0] pipe_rbuf_done_idx,

    // extent update drain
    input  logic xtbl_slice_snapshot,
    output logic slice_xtbl_drained
);

  localparam int unsigned PAYLOAD_W = $bits(lam_payload_t);

  // FREE LIST
  // An entry kept for a poison rewrite is freed by whichever comes last of
  // its response delivery and the rewrite's write response.
  logic [ENTRIES-1:0] hold_q;
  logic [ENTRIES-1:0] delivered_q;
  logic [1:0] free_push;
  logic [1:0][IDX_W-1:0] free_idx;
  logic same_release;
  logic [$clog2(ENTRIES+2)-1:0] unused_free_count;

  assign same_release = pipe_rbuf_release_valid && resp_rbuf_free_valid
      && (pipe_rbuf_release_idx == resp_rbuf_free_idx);

  assign free_push[0] = resp_rbuf_free_valid && (!hold_q[resp_rbuf_free_idx] || same_release);
  assign free_idx[0] = resp_rbuf_free_idx;
  assign free_push[1] = pipe_rbuf_release_valid && delivered_q[pipe_rbuf_release_idx];
  assign free_idx[1] = pipe_rbuf_release_idx;

  lam_lock_mfifo #(
      .WIDTH(IDX_W),
      .DEPTH(ENTRIES),
      .PORTS(2),
      .INIT_INDEX(1'b1)
  ) free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push),
      .push_data (free_idx),
      .out_valid (rbuf_intake_avail),
      .out_data  (rbuf_intake_idx),
      .pop       (intake_rbuf_alloc),
      .count     (unused_free_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      delivered_q <= '0;
    end else begin
      if (issue_rbuf_hold_valid) begin
        hold_q[issue_rbuf_hold_idx] <= 1'b1;
      end
      if (resp_rbuf_free_valid && hold_q[resp_rbuf_free_idx] && !same_release) begin
        delivered_q[resp_rbuf_free_idx] <= 1'b1;
      end
      if (pipe_rbuf_release_valid) begin
        hold_q[pipe_rbuf_release_idx] <= 1'b0;
        delivered_q[pipe_rbuf_release_idx] <= 1'b0;
      end
    end
  end

  // REQUEST RAM
  // A rewrite at D7 takes the write port, and intake holds off in that cycle.
  logic ram_write;
  logic [IDX_W-1:0] ram_write_idx;
  lam_payload_t ram_write_data;
  logic [PAYLOAD_W-1:0] ram_read_data;

  assign ram_write = intake_rbuf_alloc || pipe_rbuf_wr_valid;
  assign ram_write_idx = pipe_rbuf_wr_valid ? pipe_rbuf_wr_idx : rbuf_intake_idx;
  assign ram_write_data = pipe_rbuf_wr_valid ? pipe_rbuf_wr_payload : intake_rbuf_payload;

  lam_ram_1r1w #(
      .WORDS(ENTRIES),
      .BITS (PAYLOAD_W)
  ) payload_ram (
      .clk          (clk),
      .read_enable  (pipe_rbuf_rd_valid),
      .read_address (pipe_rbuf_rd_idx),
      .read_data    (ram_read_data),
      .write_enable (ram_write),
      .write_address(ram_write_idx),
      .write_data   (ram_write_data)
  );

  assign rbuf_pipe_rd_payload = lam_payload_t'(ram_read_data);

  // HOSTS
  logic [ENTRIES-1:0][HOST_W-1:0] host_q;

  always_ff @(posedge clk) begin
    if (intake_rbuf_alloc) begin
      host_q[rbuf_intake_idx] <= intake_rbuf_payload.host;
    end
  end

  assign rbuf_issue_host = host_q[issue_rbuf_host_idx];
  assign rbuf_miss_host  = host_q[miss_rbuf_host_idx];

  // PAIR CONTROL
  // Read by the issue unit with the host, indexed by the same ready head or
  // read return, and by the error slot at the head of its queue.
  if (LAM_PAIR) begin : gen_pair
    logic          [ENTRIES-1:0]                 pair_q;
    logic          [ENTRIES-1:0]                 decided_q;
    logic          [ENTRIES-1:0]                 applied_q;
    logic          [ENTRIES-1:0][PAIR_IDX_W-1:0] pair_entry_q;
    lam_pair_out_e [ENTRIES-1:0]                 out_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_q <= '0;
        decided_q <= '0;
      end else begin
        if (park_rbuf_decided_valid) begin
          decided_q[park_rbuf_decided_idx] <= 1'b1;
        end
        if (intake_rbuf_alloc) begin
          pair_q[rbuf_intake_idx] <= intake_rbuf_pair_valid;
          decided_q[rbuf_intake_idx] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (intake_rbuf_alloc) begin
        pair_entry_q[rbuf_intake_idx] <= intake_rbuf_pair_entry;
      end
      if (park_rbuf_decided_valid) begin
        applied_q[park_rbuf_decided_idx] <= park_rbuf_applied;
        out_q[park_rbuf_decided_idx] <= park_rbuf_out;
      end
    end

    assign rbuf_issue_pair = pair_q[issue_rbuf_host_idx];
    assign rbuf_issue_pair_entry = pair_entry_q[issue_rbuf_host_idx];
    assign rbuf_issue_decided = decided_q[issue_rbuf_host_idx];
    assign rbuf_issue_applied = applied_q[issue_rbuf_host_idx];
    assign rbuf_issue_pair_out = out_q[issue_rbuf_host_idx];
    assign rbuf_issue_err_pair = pair_q[issue_rbuf_err_idx];
    assign rbuf_issue_err_pair_entry = pair_entry_q[issue_rbuf_err_idx];
  end else begin : gen_no_pair
    logic unused_pair_inputs;

    assign unused_pair_inputs = ^{intake_rbuf_pair_valid, intake_rbuf_pair_entry,
        park_rbuf_decided_valid, park_rbuf_decided_idx, park_rbuf_applied, park_rbuf_out,
        issue_rbuf_err_idx};

    assign rbuf_issue_pair = 1'b0;
    assign rbuf_issue_pair_entry = '0;
    assign rbuf_issue_decided = 1'b0;
    assign rbuf_issue_applied = 1'b0;
    assign rbuf_issue_pair_out = PO_RETRY;
    assign rbuf_issue_err_pair = 1'b0;
    assign rbuf_issue_err_pair_entry = '0;
  end

  // FREES TO THE HOST PORTS
  // A free at response delivery is reported with the response. A free at a
  // release is reported one cycle later, a cycle in which the response stage
  // delivers nothing, so the host ports see at most one free per cycle.
  logic              release_free_q;
  logic [HOST_W-1:0] release_free_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_free_q <= 1'b0;
    end else begin
      release_free_q <= free_push[1];
    end
  end

  always_ff @(posedge clk) begin
    if (free_push[1]) begin
      release_free_host_q <= host_q[pipe_rbuf_release_idx];
    end
  end

  assign slice_hport_free_valid = free_push[0] || release_free_q;
  assign slice_hport_free_host  = release_free_q ? release_free_host_q : resp_rbuf_free_host;

  // WAITER LINKS
  // A link is written when a waiter is appended behind the entry and read
  // only after that, so the array needs no reset.
  lam_link_t [ENTRIES-1:0] next_q;

  always_ff @(posedge clk) begin
    if (lock_rbuf_link_valid) begin
      next_q[lock_rbuf_link_idx] <= lock_rbuf_link;
    end
  end

  assign rbuf_lock_next[0] = next_q[lock_rbuf_next_idx[0]];
  assign rbuf_lock_next[1] = next_q[lock_rbuf_next_idx[1]];

  // DRAIN
  // The snapshot takes every entry taken in and not yet traced, including
  // one taken in the snapshot cycle.
  logic [ENTRIES-1:0] inflight_q;
  logic [ENTRIES-1:0] inflight_next;
  logic [ENTRIES-1:0] snap_q;
  logic [ENTRIES-1:0] snap_next;
  logic drained_q;

  always_comb begin
    inflight_next = inflight_q;
    if (intake_rbuf_alloc) begin
      inflight_next[rbuf_intake_idx] = 1'b1;
    end
    if (pipe_rbuf_done_valid) begin
      inflight_next[pipe_rbuf_done_idx] = 1'b0;
    end
    snap_next = xtbl_slice_snapshot ? inflight_next : (snap_q & inflight_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      snap_q <= '0;
      drained_q <= 1'b1;
    end else begin
      inflight_q <= inflight_next;
      snap_q <= snap_next;
      drained_q <= (snap_next == '0);
    end
  end

  assign slice_xtbl_drained = drained_q;

endmodule
