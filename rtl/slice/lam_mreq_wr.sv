// Write slots, write data buffer and the AW, W and B channels of a slice's memory manager.
module lam_mreq_wr
  import lam_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    parameter int unsigned SLOTS = WR_SLOTS,
    parameter int unsigned RESERVED = WB_RESERVED_SLOTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned READ_COUNT_W = $clog2(RD_SLOTS + 1),
    localparam int unsigned SLOT_LINE_W = LINE_ADDR_W - 1
) (
    input logic clk,
    input logic rst_n,

    // write slots
    output logic                           mreq_lcache_wr_can_req,
    output logic                           mreq_lcache_wr_can_wb,
    output logic           [   SLOT_W-1:0] mreq_lcache_wr_slot,
    input  logic                           lcache_mreq_wr_alloc_valid,
    input  lam_mwr_alloc_t                 lcache_mreq_wr_alloc,
    input  logic                           lcache_mreq_wr_data_valid,
    input  lam_mwr_data_t                  lcache_mreq_wr_data,
    output logic                           mreq_lcache_wr_done_valid,
    output lam_mwr_done_t                  mreq_lcache_wr_done,
    output logic                           mreq_flush_wr_fail_valid,
    output logic           [   SLOT_W-1:0] mreq_flush_wr_fail_slot,
    output logic           [NUM_HOSTS-1:0] mreq_flush_wr_fail_hosts,

    // hazards against the read slots
    input  logic [ SLOT_LINE_W-1:0] rd_wr_line,
    output logic                    wr_rd_hold_valid,
    output logic [      SLOT_W-1:0] wr_rd_hold_slot,
    input  logic [READ_COUNT_W-1:0] rd_wr_wait_count,
    output logic                    wr_rd_free_valid,
    output logic [      SLOT_W-1:0] wr_rd_free_slot,
    input  logic                    rd_wr_release_valid,
    input  logic [      SLOT_W-1:0] rd_wr_release_slot,
    output logic                    wr_rd_contained,

    // AXI4 write channels
    output logic        axi_awvalid,
    input  logic        axi_awready,
    output lam_axi_ax_t axi_aw,
    output logic        axi_wvalid,
    input  logic        axi_wready,
    output lam_axi_w_t  axi_w,
    input  logic        axi_bvalid,
    output logic        axi_bready,
    input  lam_axi_b_t  axi_b,

    // errors and events
    output logic         mreq_csr_wr_err_valid,
    output lam_err_rec_t mreq_csr_wr_err,
    output logic         mreq_evt_wr_err,
    output logic         mreq_evt_writeback_err,
    output logic         mreq_evt_contained
);

  // LINES
  // Line bit 0 is the slice bit, the same for every line of this slice, so
  // slots keep only the bits above it.
  localparam logic SLICE_BIT_VALUE = SLICE_ID[0];
  localparam logic [SLOTS-1:0] ONE_SLOT = SLOTS'(1);
  localparam int unsigned FREE_COUNT_W = $clog2(SLOTS + 1);
  localparam logic [FREE_COUNT_W-1:0] ALL_FREE = FREE_COUNT_W'(SLOTS);
  localparam logic [FREE_COUNT_W-1:0] WRITEBACK_ONLY = FREE_COUNT_W'(RESERVED);

  typedef logic [SLOT_LINE_W-1:0] slot_line_t;

  typedef struct packed {
    logic                 writeback;
    logic [NUM_HOSTS-1:0] hosts;
    logic [HOST_W-1:0]    host;
    logic [WR_CTX_W-1:0]  ctx;
  } slot_info_t;

  typedef struct packed {
    logic              poison;
    logic [MASK_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } data_entry_t;

  // The slot number is the AXI ID, and the slice bit is line bit 0.
  if ((SLOT_W > AXI_ID_W) || (SLICE_BIT != LINE_OFFSET_W)) begin : gen_layout_check
    $error("lam_mreq_wr: slot and line layout do not match lam_pkg");
  end

  function automatic logic [SLOT_W-1:0] slot_index(logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (onehot[slot]) begin
        index |= SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // SLOT STATE
  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] data_valid_q;  // write data is in the buffer
  logic [SLOTS-1:0] issued_q;  // taken by the AW issue stage
  logic [SLOTS-1:0] retry_q;  // first writeback attempt failed
  logic [SLOTS-1:0] tail_q;  // youngest busy slot of its line
  logic [SLOTS-1:0] pred_valid_q;  // an older busy slot has the same line
  logic [SLOTS-1:0][SLOT_W-1:0] pred_slot_q;
  logic [SLOTS-1:0][READ_COUNT_W-1:0] read_wait_q;  // older reads of the line still busy
  slot_line_t [SLOTS-1:0] line_q;
  slot_info_t [SLOTS-1:0] info_q;
  logic [FREE_COUNT_W-1:0] free_count_q;
  logic [FREE_COUNT_W-1:0] free_count_d;
  logic can_req_q;
  logic can_wb_q;
  logic contained_q;

  logic [SLOT_W-1:0] free_slot;
  logic alloc;
  logic [SLOTS-1:0] alloc_onehot;
  logic [SLOTS-1:0] data_onehot;
  logic [SLOTS-1:0] release_onehot;
  slot_line_t alloc_line;
  slot_line_t read_line;
  logic [SLOTS-1:0] live_tail;
  logic [SLOTS-1:0] alloc_match;
  logic [SLOTS-1:0] read_match;
  logic read_alloc_match;

  logic finish;
  logic reissue;
  logic [SLOTS-1:0] finish_onehot;
  logic [SLOTS-1:0] reissue_onehot;

  logic [SLOTS-1:0] eligible;
  logic [SLOTS-1:0] pick_onehot;
  logic [SLOT_W-1:0] pick_slot;

  // SLOT RESERVATION
  // The lowest free slot is offered every cycle. Request writes leave the
  // last RESERVED free slots to writebacks.
  always_comb begin
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  assign mreq_lcache_wr_slot = free_slot;
  assign mreq_lcache_wr_can_req = can_req_q;
  assign mreq_lcache_wr_can_wb = can_wb_q;

  assign alloc = lcache_mreq_wr_alloc_valid;
  assign alloc_onehot = alloc ? (ONE_SLOT << free_slot) : '0;
  assign data_onehot = lcache_mreq_wr_data_valid ? (ONE_SLOT << lcache_mreq_wr_data.slot) : '0;
  assign release_onehot = rd_wr_release_valid ? (ONE_SLOT << rd_wr_release_slot) : '0;

  always_comb begin
    free_count_d = free_count_q;
    if (alloc && !finish) begin
      free_count_d = free_count_q - 1'b1;
    end else if (!alloc && finish) begin
      free_count_d = free_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= ALL_FREE;
      can_req_q <= 1'b1;
      can_wb_q <= 1'b1;
    end else if (alloc != finish) begin
      free_count_q <= free_count_d;
      can_req_q <= (free_count_d > WRITEBACK_ONLY);
      can_wb_q <= (free_count_d != '0);
    end
  end

  // READ COUNT
  // The number of older reads a new write waits for arrives one cycle after
  // its reservation, and the slot is not issued before it is loaded.
  logic count_pending_q;
  logic [SLOT_W-1:0] count_slot_q;
  logic [SLOTS-1:0] count_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pending_q <= 1'b0;
      count_slot_q <= '0;
    end else begin
      count_pending_q <= alloc;
      if (alloc) begin
        count_slot_q <= free_slot;
      end
    end
  end

  assign count_onehot = count_pending_q ? (ONE_SLOT << count_slot_q) : '0;

  // LINE HAZARDS
  // Accesses to one line go to memory in reservation order. The busy write
  // slots of a line form a chain, and only its youngest (the tail) is
  // compared. A new write waits for the tail, and a new read waits for the
  // tail or for a write reserved in the same cycle. A slot freed this cycle
  // no longer counts.
  assign alloc_line = lcache_mreq_wr_alloc.line[LINE_ADDR_W-1:1];
  assign read_line = rd_wr_line;
  assign live_tail = busy_q & tail_q & ~finish_onehot;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_match
    assign alloc_match[slot] = live_tail[slot] && (line_q[slot] == alloc_line);
    assign read_match[slot]  = live_tail[slot] && (line_q[slot] == read_line);
  end

  assign read_alloc_match = alloc && (alloc_line == read_line);
  assign wr_rd_hold_valid = read_alloc_match || (read_match != '0);
  assign wr_rd_hold_slot  = read_alloc_match ? free_slot : slot_index(read_match);

  // SLOT STATE UPDATE
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    logic pred_release;

    assign pred_release = finish && (pred_slot_q[slot] == wr_rd_free_slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot]) begin
        busy_q[slot] <= 1'b1;
      end else if (finish_onehot[slot]) begin
        busy_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_valid_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot] || finish_onehot[slot]) begin
        data_valid_q[slot] <= 1'b0;
      end else if (data_onehot[slot]) begin
        data_valid_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot] || reissue_onehot[slot]) begin
        issued_q[slot] <= 1'b0;
      end else if (pick_onehot[slot]) begin
        issued_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retry_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot]) begin
        retry_q[slot] <= 1'b0;
      end else if (reissue_onehot[slot]) begin
        retry_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[slot] <= 1'b0;
      end else if (alloc_onehot[slot]) begin
        tail_q[slot] <= 1'b1;
      end else if (alloc && alloc_match[slot]) begin
        tail_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pred_valid_q[slot] <= 1'b0;
        pred_slot_q[slot]  <= '0;
      end else if (alloc_onehot[slot]) begin
        pred_valid_q[slot] <= (alloc_match != '0);
        pred_slot_q[slot]  <= slot_index(alloc_match);
      end else if (pred_valid_q[slot] && pred_release) begin
        pred_valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_wait_q[slot] <= '0;
      end else if (alloc_onehot[slot]) begin
        read_wait_q[slot] <= '0;
      end else if (count_onehot[slot]) begin
        read_wait_q[slot] <= rd_wr_wait_count - READ_COUNT_W'(release_onehot[slot]);
      end else if (release_onehot[slot]) begin
        read_wait_q[slot] <= read_wait_q[slot] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_onehot[slot]) begin
        line_q[slot] <= alloc_line;
        info_q[slot] <= '{
            writeback: lcache_mreq_wr_alloc.writeback,
            hosts: lcache_mreq_wr_alloc.hosts,
            host: lcache_mreq_wr_alloc.host,
            ctx: lcache_mreq_wr_alloc.ctx
        };
      end
    end
  end

  // SLOT CLASS
  // The issue stage picks the class from can_req and can_wb, and only the
  // checker reads it back.
  logic unused_alloc_class;
  assign unused_alloc_class = lcache_mreq_wr_alloc.locked;

  // WRITE DATA BUFFER
  // One entry per slot, written at D7 and read in AW order, so a slot held
  // behind its line never blocks another slot's data, and a reissue reads its
  // own entry again. The buffer has a word for every slot number the ID can
  // hold, so no address passes its end. The macro build uses one 64-word
  // macro for 34 words as well.
  localparam int unsigned BUFFER_WORDS = 2 ** SLOT_W;
  localparam int unsigned W_QUEUE_COUNT_W = $clog2(SLOTS + 1);

  data_entry_t data_write;
  data_entry_t data_entry;
  logic w_queue_valid;
  logic w_queue_ready;
  logic [SLOT_W-1:0] w_queue_slot;
  logic [W_QUEUE_COUNT_W-1:0] w_queue_count;
  logic w_advance;
  logic w_read;
  logic wvalid_q;
  logic w_retry_q;
  logic unused_w_queue;

  assign data_write = '{
          poison: lcache_mreq_wr_data.poison,
          strb: lcache_mreq_wr_data.strb,
          data: lcache_mreq_wr_data.data
      };

  lam_ram_1r1w #(
      .WORDS(BUFFER_WORDS),
      .BITS ($bits(data_entry_t))
  ) data_buffer (
      .clk          (clk),
      .read_enable  (w_read),
      .read_address (w_queue_slot),
      .read_data    (data_entry),
      .write_enable (lcache_mreq_wr_data_valid),
      .write_address(lcache_mreq_wr_data.slot[SLOT_W-1:0]),
      .write_data   (data_write)
  );

  // AW ISSUE
  // A slot may go once it has its data and no older busy access to its line.
  // Slot numbers are wider than the slot arrays need, so the arrays are read
  // through one-hot selects, where a number past the last slot selects
  // nothing.
  logic [SLOTS-1:0] pick_select;
  slot_line_t pick_line;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_eligible
    assign eligible[slot] = busy_q[slot] && data_valid_q[slot] && !issued_q[slot]
        && !pred_valid_q[slot] && !count_onehot[slot] && (read_wait_q[slot] == '0);
  end

  assign pick_select = ONE_SLOT << pick_slot;

  always_comb begin
    pick_line = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pick_select[slot]) begin
        pick_line |= line_q[slot];
      end
    end
  end

  lam_mreq_issue #(
      .N(SLOTS)
  ) aw_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (eligible),
      .pick_onehot(pick_onehot),
      .pick_slot  (pick_slot),
      .pick_line  ({pick_line, SLICE_BIT_VALUE}),
      .ax_valid   (axi_awvalid),
      .ax_ready   (axi_awready),
      .ax         (axi_aw)
  );

  // W ORDER
  // Slots enter this queue when their AW is accepted, so W never leads AW
  // and every queued slot has its data. At most one entry per slot.
  lam_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_awvalid && axi_awready),
      .in_ready (w_queue_ready),
      .in_data  (axi_aw.id[SLOT_W-1:0]),
      .out_valid(w_queue_valid),
      .out_ready(w_advance),
      .out_data (w_queue_slot),
      .count    (w_queue_count)
  );

  // The queue holds at most one entry per slot, so it never fills.
  assign unused_w_queue = ^{w_queue_ready, w_queue_count};

  // W OUTPUT
  // The beat comes straight from the buffer's read register, which holds
  // while WREADY is low. A reissue forces full strobes and WUSER.
  assign w_advance = !wvalid_q || axi_wready;
  assign w_read = w_queue_valid && w_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q  <= 1'b0;
      w_retry_q <= 1'b0;
    end else if (w_advance) begin
      wvalid_q <= w_queue_valid;
      if (w_queue_valid) begin
        w_retry_q <= (retry_q & (ONE_SLOT << w_queue_slot)) != '0;
      end
    end
  end

  assign axi_wvalid = wvalid_q;
  assign axi_w = '{
          data: data_entry.data,
          strb: w_retry_q ? '1 : data_entry.strb,
          last: 1'b1,
          user: data_entry.poison || w_retry_q
      };

  // B CAPTURE
  // BREADY stays low in reset and high after it. The slot's fields are
  // looked up here so that the response logic works from flops.
  logic                    bready_q;
  logic                    b_take;
  logic       [SLOT_W-1:0] b_slot;
  logic       [ SLOTS-1:0] b_select;
  logic                    b_known;
  logic                    b_retried;
  slot_info_t              b_info;
  slot_line_t              b_line;
  logic                    b_valid_q;
  logic       [SLOT_W-1:0] b_slot_q;
  logic                    b_error_q;
  logic                    b_retried_q;
  slot_info_t              b_info_q;
  slot_line_t              b_line_q;
  logic                    unused_b_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign axi_bready = bready_q;
  assign b_take = axi_bvalid && bready_q;
  assign b_slot = axi_b.id[SLOT_W-1:0];
  assign b_select = ONE_SLOT << axi_b.id;

  // A B whose ID names no slot with an AW out is a memory protocol error. It
  // is dropped, so that it cannot free or reissue a slot. The slot answered
  // in the cycle before no longer waits.
  assign b_known = (b_select & busy_q & issued_q & ~finish_onehot & ~reissue_onehot) != '0;

  always_comb begin
    b_retried = 1'b0;
    b_info = '0;
    b_line = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (b_select[slot]) begin
        b_retried |= retry_q[slot];
        b_info |= info_q[slot];
        b_line |= line_q[slot];
      end
    end
  end

  // EXOKAY counts as OKAY.
  assign unused_b_fields = axi_b.resp[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_take && b_known;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_slot_q <= b_slot;
      b_error_q <= axi_b.resp[1];
      b_retried_q <= b_retried;
      b_info_q <= b_info;
      b_line_q <= b_line;
    end
  end

  // WRITE RESPONSE
  // A failed writeback keeps its slot and goes out once more. Its second
  // failure puts the slice in containment.
  assign reissue = b_valid_q && b_error_q && b_info_q.writeback && !b_retried_q;
  assign finish = b_valid_q && !reissue;
  assign finish_onehot = finish ? (ONE_SLOT << b_slot_q) : '0;
  assign reissue_onehot = reissue ? (ONE_SLOT << b_slot_q) : '0;

  assign mreq_lcache_wr_done_valid = finish;
  assign mreq_lcache_wr_done = '{
          ctx: b_info_q.ctx,
          writeback: b_info_q.writeback,
          err: b_error_q || b_retried_q
      };

  assign wr_rd_free_valid = finish;
  assign wr_rd_free_slot = b_slot_q;

  // FLUSH ATTEMPTS
  // The FLUSH unit counts every failed attempt, a writeback's first one
  // included, and sees only the B responses taken for a waiting slot. The
  // slot keeps its hosts through the reissue.
  assign mreq_flush_wr_fail_valid = b_valid_q && b_error_q;
  assign mreq_flush_wr_fail_slot = b_slot_q;
  assign mreq_flush_wr_fail_hosts = b_info_q.hosts;

  // CONTAINMENT
  logic contain;

  assign contain = b_valid_q && b_error_q && b_info_q.writeback && b_retried_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contained_q <= 1'b0;
    end else if (contain) begin
      contained_q <= 1'b1;
    end
  end

  assign wr_rd_contained = contained_q;

  // ERRORS AND EVENTS
  assign mreq_csr_wr_err_valid = b_valid_q && b_error_q;
  assign mreq_csr_wr_err = '{
          cls: b_info_q.writeback ? ERR_WRITEBACK : ERR_MEM_WRITE,
          host: b_info_q.host,
          addr: ADDR_W'({b_line_q, SLICE_BIT_VALUE, LINE_OFFSET_W'(0)})
      };
  assign mreq_evt_wr_err = mreq_csr_wr_err_valid && !b_info_q.writeback;
  assign mreq_evt_writeback_err = mreq_csr_wr_err_valid && b_info_q.writeback;
  assign mreq_evt_contained = contain && !contained_q;

endmodule
