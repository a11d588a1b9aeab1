// Extent table: one RAM copy per slice, clear walk after reset, and drained updates.
module lam_xtbl
  import lam_pkg::*;
#(
    parameter bit LAM_BI = 1'b1
) (
    input logic clk,
    input logic rst_n,

    output logic xtbl_ready,

    // SLICE LOOKUPS
    input  logic        [NUM_SLICES-1:0]               slice_xtbl_lookup_valid,
    input  logic        [NUM_SLICES-1:0][EXTENT_W-1:0] slice_xtbl_lookup_extent,
    output lam_extent_t [NUM_SLICES-1:0]               xtbl_slice_entry,
    output logic        [NUM_SLICES-1:0]               xtbl_slice_busy,
    output logic        [NUM_SLICES-1:0]               xtbl_slice_snapshot,
    input  logic        [NUM_SLICES-1:0]               slice_xtbl_drained,

    // FILTER WALK
    output logic                                       xtbl_slice_walk_valid,
    output logic        [  EXTENT_W-1:0]               xtbl_slice_walk_extent,
    output logic        [ NUM_HOSTS-1:0]               xtbl_slice_walk_hosts,
    input  logic        [NUM_SLICES-1:0]               slice_xtbl_walk_done,

    // ARBITER
    output logic                                xtbl_sarb_pending_valid,
    output logic [  EXTENT_W-1:0]               xtbl_sarb_pending_extent,
    input  logic [NUM_SLICES-1:0]               sarb_xtbl_valid,
    input  logic [NUM_SLICES-1:0][EXTENT_W-1:0] sarb_xtbl_extent,

    // REGISTER ACCESS
    input  logic                       csr_xtbl_valid,
    input  logic                       csr_xtbl_write,
    input  logic        [EXTENT_W-1:0] csr_xtbl_extent,
    input  lam_extent_t                csr_xtbl_wdata,
    output logic                       xtbl_csr_done,
    output lam_extent_t                xtbl_csr_rdata
);

  localparam int unsigned ENTRY_W = $bits(lam_extent_t);
  localparam int unsigned EXTENTS_PER_WORD = 4;
  localparam int unsigned SELECT_W = $clog2(EXTENTS_PER_WORD);
  localparam int unsigned WORDS = NUM_EXTENTS / EXTENTS_PER_WORD;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_W = ENTRY_W * EXTENTS_PER_WORD;
  localparam logic [WORD_ADDR_W-1:0] LAST_WORD = WORD_ADDR_W'(WORDS - 1);

  typedef enum logic [3:0] {
    XT_CLEAR,
    XT_IDLE,
    XT_READ,       // stealing the slice 0 lookup to read the word
    XT_READ_DATA,  // word from slice 0 copy
    XT_QUIESCE,    // waiting for the arbitrate registers to let go of the extent
    XT_SNAPSHOT,
    XT_DRAIN,
    XT_WALK,       // slices recalling the removed hosts' copies in the extent
    XT_WRITE
  } xtbl_state_e;

  xtbl_state_e                   state_q;
  xtbl_state_e                   state_next;
  logic        [WORD_ADDR_W-1:0] clear_addr_q;
  logic        [   EXTENT_W-1:0] extent_q;
  logic                          write_q;
  lam_extent_t                   wdata_q;
  logic        [     WORD_W-1:0] word_q;
  logic                          drain_wait_q;
  logic                          done_q;
  lam_extent_t                   rdata_q;
  logic        [  NUM_HOSTS-1:0] removed_q;
  logic        [ NUM_SLICES-1:0] busy_q;
  logic        [ NUM_SLICES-1:0] busy_next;
  logic                          snapshot_q;

  logic        [ NUM_SLICES-1:0] ram_enable;
  logic        [ NUM_SLICES-1:0] ram_write;
  logic        [WORD_ADDR_W-1:0] ram_addr       [NUM_SLICES];
  logic        [     WORD_W-1:0] ram_wdata;
  logic        [     WORD_W-1:0] ram_rdata      [NUM_SLICES];
  logic        [   SELECT_W-1:0] lookup_select_q[NUM_SLICES];

  logic        [WORD_ADDR_W-1:0] own_word_addr;
  logic        [   SELECT_W-1:0] own_select;
  logic        [     WORD_W-1:0] merged_word;
  lam_extent_t                   old_entry;
  logic                          arbiter_clear;
  logic                          drained;

  assign own_word_addr = (state_q == XT_CLEAR) ? clear_addr_q : extent_q[EXTENT_W-1:SELECT_W];
  assign own_select = extent_q[SELECT_W-1:0];

  // UPDATE SEQUENCE
  // An update holds new requests to the extent at the arbiter, waits until
  // the arbitrate registers hold none, snapshots both slices, waits for both
  // to drain and then writes both copies in one cycle. An update that
  // removes hosts has both slices walk their filters between the drain and
  // the write.
  always_comb begin
    arbiter_clear = 1'b1;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (sarb_xtbl_valid[slice] && (sarb_xtbl_extent[slice] == extent_q)) begin
        arbiter_clear = 1'b0;
      end
    end
  end

  assign drained = &slice_xtbl_drained;

  always_comb begin
    state_next = state_q;
    busy_next  = '0;
    unique case (state_q)
      XT_CLEAR: begin
        busy_next = '1;
        if (clear_addr_q == LAST_WORD) begin
          busy_next  = '0;
          state_next = XT_IDLE;
        end
      end
      XT_IDLE: begin
        if (csr_xtbl_valid && !done_q) begin
          busy_next[0] = 1'b1;
          state_next   = XT_READ;
        end
      end
      XT_READ: begin
        state_next = XT_READ_DATA;
      end
      XT_READ_DATA: begin
        state_next = write_q ? XT_QUIESCE : XT_IDLE;
      end
      XT_QUIESCE: begin
        if (arbiter_clear) begin
          state_next = XT_SNAPSHOT;
        end
      end
      XT_SNAPSHOT: begin
        state_next = XT_DRAIN;
      end
      XT_DRAIN: begin
        if (!drain_wait_q && drained) begin
          if (LAM_BI && (removed_q != '0)) begin
            state_next = XT_WALK;
          end else begin
            busy_next  = '1;
            state_next = XT_WRITE;
          end
        end
      end
      XT_WALK: begin
        if (&slice_xtbl_walk_done) begin
          busy_next  = '1;
          state_next = XT_WRITE;
        end
      end
      XT_WRITE: begin
        state_next = XT_IDLE;
      end
      default: begin
        state_next = XT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= XT_CLEAR;
      clear_addr_q <= '0;
      busy_q       <= '1;
      snapshot_q   <= 1'b0;
      drain_wait_q <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      state_q    <= state_next;
      busy_q     <= busy_next;
      snapshot_q <= (state_next == XT_SNAPSHOT) && (state_q != XT_SNAPSHOT);
      done_q     <= ((state_q == XT_READ_DATA) && !write_q) || (state_q == XT_WRITE);
      if (state_q == XT_CLEAR) begin
        clear_addr_q <= clear_addr_q + 1'b1;
      end

      // A slice may take a cycle to lower drained after the snapshot pulse.
      drain_wait_q <= (state_q == XT_SNAPSHOT);
    end
  end

  // REQUEST CAPTURE
  always_ff @(posedge clk) begin
    if ((state_q == XT_IDLE) && csr_xtbl_valid && !done_q) begin
      extent_q <= csr_xtbl_extent;
      write_q  <= csr_xtbl_write;
      wdata_q  <= csr_xtbl_wdata;
    end
  end

  // The slice 0 copy is read in XT_READ, so its data is valid in XT_READ_DATA.
  always_ff @(posedge clk) begin
    if (state_q == XT_READ_DATA) begin
      word_q    <= ram_rdata[0];
      rdata_q   <= old_entry;
      removed_q <= old_entry.host_mask & ~wdata_q.host_mask;
    end
  end

  assign old_entry = ram_rdata[0][own_select*ENTRY_W+:ENTRY_W];

  always_comb begin
    merged_word = word_q;
    merged_word[own_select*ENTRY_W+:ENTRY_W] = wdata_q;
  end

  // PENDING EXTENT
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if ((state_q == XT_IDLE) && csr_xtbl_valid && csr_xtbl_write && !done_q) begin
      pending_q <= 1'b1;
    end else if (state_q == XT_WRITE) begin
      pending_q <= 1'b0;
    end
  end

  assign xtbl_sarb_pending_valid = pending_q;
  assign xtbl_sarb_pending_extent = extent_q;

  // FILTER WALK
  assign xtbl_slice_walk_valid = (state_q == XT_WALK);
  assign xtbl_slice_walk_extent = extent_q;
  assign xtbl_slice_walk_hosts = removed_q;

  // RAM COPIES
  // The table's own access takes the RAM in cycles marked busy, and the
  // slice presents no lookup then.
  assign ram_wdata = (state_q == XT_CLEAR) ? '0 : merged_word;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_copy
    logic own_access;

    assign own_access = busy_q[slice];
    assign ram_enable[slice] = own_access || slice_xtbl_lookup_valid[slice];
    assign ram_write[slice] = own_access && ((state_q == XT_CLEAR) || (state_q == XT_WRITE));
    assign ram_addr[slice] = own_access ? own_word_addr
                                        : slice_xtbl_lookup_extent[slice][EXTENT_W-1:SELECT_W];

    lam_ram_1rw #(
        .WORDS(WORDS),
        .BITS (WORD_W)
    ) copy (
        .clk         (clk),
        .enable      (ram_enable[slice]),
        .write_enable(ram_write[slice]),
        .address     (ram_addr[slice]),
        .write_data  (ram_wdata),
        .read_data   (ram_rdata[slice])
    );

    always_ff @(posedge clk) begin
      if (slice_xtbl_lookup_valid[slice] && !busy_q[slice]) begin
        lookup_select_q[slice] <= slice_xtbl_lookup_extent[slice][SELECT_W-1:0];
      end
    end

    assign xtbl_slice_entry[slice] = ram_rdata[slice][lookup_select_q[slice]*ENTRY_W+:ENTRY_W];
  end

  assign xtbl_slice_busy = busy_q;
  assign xtbl_slice_snapshot = {NUM_SLICES{snapshot_q}};
  assign xtbl_ready = (state_q != XT_CLEAR);
  assign xtbl_csr_done = done_q;
  assign xtbl_csr_rdata = rdata_q;

endmodule
