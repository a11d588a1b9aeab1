// Read slots and the AR and R channels of a slice's memory manager.
module lam_mreq_rd
  import lam_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    localparam int unsigned READ_COUNT_W = $clog2(RD_SLOTS + 1),
    localparam int unsigned SLOT_LINE_W = LINE_ADDR_W - 1
) (
    input logic clk,
    input logic rst_n,

    // read requests and returns
    input  logic         lcache_mreq_rd_valid,
    input  lam_mrd_req_t lcache_mreq_rd_req,
    output logic         mreq_lcache_rd_ready,
    output logic         mreq_lcache_ret_valid,
    output lam_mrd_ret_t mreq_lcache_ret,

    // hazards against the write slots
    output logic [ SLOT_LINE_W-1:0] rd_wr_line,
    input  logic                    wr_rd_hold_valid,
    input  logic [   WR_SLOT_W-1:0] wr_rd_hold_slot,
    input  logic                    wr_rd_alloc_valid,
    input  logic [ SLOT_LINE_W-1:0] wr_rd_alloc_line,
    input  logic [   WR_SLOT_W-1:0] wr_rd_alloc_slot,
    output logic [READ_COUNT_W-1:0] rd_wr_wait_count,
    input  logic                    wr_rd_free_valid,
    input  logic [   WR_SLOT_W-1:0] wr_rd_free_slot,
    output logic                    rd_wr_release_valid,
    output logic [   WR_SLOT_W-1:0] rd_wr_release_slot,
    input  logic                    wr_rd_contained,

    // AXI4 read channels
    output logic        axi_arvalid,
    input  logic        axi_arready,
    output lam_axi_ax_t axi_ar,
    input  logic        axi_rvalid,
    output logic        axi_rready,
    input  lam_axi_r_t  axi_r,

    // errors
    output logic         mreq_csr_rd_err_valid,
    output lam_err_rec_t mreq_csr_rd_err,
    output logic         mreq_evt_rd_err
);

  // LINES
  // Line bit 0 is the slice bit, the same for every line of this slice, so
  // slots keep only the bits above it.
  localparam logic SLICE_BIT_VALUE = SLICE_ID[0];
  localparam logic [RD_SLOTS-1:0] ONE_SLOT = RD_SLOTS'(1);

  typedef logic [SLOT_LINE_W-1:0] slot_line_t;

  typedef struct packed {
    logic [HOST_W-1:0]   host;
    logic [RD_CTX_W-1:0] ctx;
  } slot_info_t;

  // The slot number is the AXI ID, every ID names a slot, and the slice bit
  // is line bit 0.
  if ((RD_SLOT_W != AXI_ID_W) || (RD_SLOTS != 2 ** RD_SLOT_W) || (SLICE_BIT != LINE_OFFSET_W))
  begin : gen_layout_check
    $error("lam_mreq_rd: slot and line layout do not match lam_pkg");
  end

  // SLOT STATE
  logic [RD_SLOTS-1:0] busy_q;
  logic [RD_SLOTS-1:0] issued_q;  // taken by the AR issue stage
  logic [RD_SLOTS-1:0] hold_valid_q;  // waiting for a write slot of its line
  logic [RD_SLOTS-1:0][WR_SLOT_W-1:0] hold_slot_q;
  logic [RD_SLOTS-1:0] waiter_valid_q;  // a write slot waits for this read
  logic [RD_SLOTS-1:0][WR_SLOT_W-1:0] waiter_slot_q;
  slot_line_t [RD_SLOTS-1:0] line_q;
  slot_info_t [RD_SLOTS-1:0] info_q;

  logic [RD_SLOT_W-1:0] free_slot;
  logic alloc;
  logic [RD_SLOTS-1:0] alloc_onehot;

  logic rready_q;
  logic return_beat;
  logic return_take;
  logic [RD_SLOT_W-1:0] return_slot;
  logic [RD_SLOTS-1:0] return_onehot;

  logic [RD_SLOTS-1:0] write_waits;
  logic [RD_SLOTS-1:0] write_waits_q;

  logic [RD_SLOTS-1:0] eligible;
  logic [RD_SLOTS-1:0] pick_onehot;
  logic [RD_SLOT_W-1:0] pick_slot;

  // SLOT RESERVATION
  always_comb begin
    free_slot = '0;
    for (int slot = RD_SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = RD_SLOT_W'(slot);
      end
    end
  end

  assign mreq_lcache_rd_ready = !(&busy_q);
  assign alloc = lcache_mreq_rd_valid && mreq_lcache_rd_ready;
  assign alloc_onehot = alloc ? (ONE_SLOT << free_slot) : '0;
  assign rd_wr_line = lcache_mreq_rd_req.line[LINE_ADDR_W-1:1];

  // RETURN TAKEN THIS CYCLE
  // An R whose ID names no slot with an AR out is a memory protocol error.
  // It is dropped, so that it cannot free a slot or reach the pipeline.
  assign return_beat = axi_rvalid && rready_q;
  assign return_slot = axi_r.id;
  assign return_take = return_beat && busy_q[return_slot] && issued_q[return_slot];
  assign return_onehot = return_take ? (ONE_SLOT << return_slot) : '0;

  // WRITE RESERVED THIS CYCLE
  // Line order follows reservation order. A new write waits for the busy
  // reads of its line that no earlier write waits for already, because a
  // later write is chained behind that earlier one anyway. A read returning
  // in the same cycle still counts, and its capture below passes the new
  // waiter on, which keeps the R channel out of this compare.
  for (genvar slot = 0; slot < RD_SLOTS; slot++) begin : gen_write_match
    assign write_waits[slot] = wr_rd_alloc_valid && busy_q[slot] && !waiter_valid_q[slot]
        && (line_q[slot] == wr_rd_alloc_line);
  end

  // The count goes out in the next cycle, which keeps the 64-way count off
  // the reservation path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_waits_q <= '0;
    end else begin
      write_waits_q <= write_waits;
    end
  end

  assign rd_wr_wait_count = READ_COUNT_W'($countones(write_waits_q));

  // SLOT STATE UPDATE
  for (genvar slot = 0; slot < RD_SLOTS; slot++) begin : gen_slot
    logic hold_release;

    assign hold_release = wr_rd_free_valid && (hold_slot_q[slot] == wr_rd_free_slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot]) begin
        busy_q[slot] <= 1'b1;
      end else if (return_onehot[slot]) begin
        busy_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot]) begin
        issued_q[slot] <= 1'b0;
      end else if (pick_onehot[slot]) begin
        issued_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[slot] <= 1'b0;
        hold_slot_q[slot]  <= '0;
      end else if (alloc_onehot[slot]) begin
        hold_valid_q[slot] <= wr_rd_hold_valid;
        hold_slot_q[slot]  <= wr_rd_hold_slot;
      end else if (hold_valid_q[slot] && hold_release) begin
        hold_valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiter_valid_q[slot] <= 1'b0;
        waiter_slot_q[slot]  <= '0;
      end else if (alloc_onehot[slot]) begin
        waiter_valid_q[slot] <= 1'b0;
      end else if (write_waits[slot]) begin
        waiter_valid_q[slot] <= 1'b1;
        waiter_slot_q[slot]  <= wr_rd_alloc_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_onehot[slot]) begin
        line_q[slot] <= lcache_mreq_rd_req.line[LINE_ADDR_W-1:1];
        info_q[slot] <= '{host: lcache_mreq_rd_req.host, ctx: lcache_mreq_rd_req.ctx};
      end
    end
  end

  // AR ISSUE
  assign eligible = busy_q & ~issued_q & ~hold_valid_q;

  lam_mreq_issue #(
      .N(RD_SLOTS)
  ) ar_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (eligible),
      .pick_onehot(pick_onehot),
      .pick_slot  (pick_slot),
      .pick_line  ({line_q[pick_slot], SLICE_BIT_VALUE}),
      .ax_valid   (axi_arvalid),
      .ax_ready   (axi_arready),
      .ax         (axi_ar)
  );

  // R CAPTURE
  // RREADY stays low in reset and high after it.
  logic                       return_valid_q;
  logic                       return_error_q;
  logic                       return_poison_q;
  logic       [   DATA_W-1:0] return_data_q;
  slot_info_t                 return_info_q;
  slot_line_t                 return_line_q;
  logic                       return_waiter_valid_q;
  logic       [WR_SLOT_W-1:0] return_waiter_slot_q;
  logic                       unused_return_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign axi_rready = rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
      return_waiter_valid_q <= 1'b0;
    end else begin
      return_valid_q <= return_take;
      return_waiter_valid_q <= return_take
          && (waiter_valid_q[return_slot] || write_waits[return_slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (return_beat) begin
      return_error_q <= axi_r.resp[1];
      return_poison_q <= axi_r.user;
      return_data_q <= axi_r.data;
      return_info_q <= info_q[return_slot];
      return_line_q <= line_q[return_slot];
      return_waiter_slot_q <= write_waits[return_slot] ? wr_rd_alloc_slot
          : waiter_slot_q[return_slot];
    end
  end

  // Single beats, and EXOKAY counts as OKAY.
  assign unused_return_fields = ^{axi_r.last, axi_r.resp[0]};

  // RETURN TO THE PIPELINE
  // After a writeback has failed twice, memory may hold stale data that reads
  // as good, so every later return is marked poisoned.
  assign mreq_lcache_ret_valid = return_valid_q;
  assign mreq_lcache_ret = '{
          ctx: return_info_q.ctx,
          err: return_error_q,
          poison: return_poison_q || wr_rd_contained,
          data: return_data_q
      };

  assign rd_wr_release_valid = return_valid_q && return_waiter_valid_q;
  assign rd_wr_release_slot = return_waiter_slot_q;

  // ERRORS
  assign mreq_csr_rd_err_valid = return_valid_q && return_error_q;
  assign mreq_csr_rd_err = '{
          cls: ERR_MEM_READ,
          host: return_info_q.host,
          addr: ADDR_W'({return_line_q, SLICE_BIT_VALUE, LINE_OFFSET_W'(0)})
      };
  assign mreq_evt_rd_err = mreq_csr_rd_err_valid;

endmodule
