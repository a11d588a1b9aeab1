// APB4 registers: identification, status, interrupts, error log, counters and trace port.
module lam_csr
  import lam_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1,
    parameter bit LAM_ECC = 1'b1,
    parameter bit LAM_CAS128 = 1'b1,
    parameter bit LAM_BI = 1'b1,
    parameter bit LAM_PAIR = 1'b1,
    parameter int unsigned LAM_CACHE_LINES = 256
) (
    input logic clk,
    input logic rst_n,

    // APB4 SUBORDINATE
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // EXTENT TABLE
    input  logic                       xtbl_csr_ready,
    output logic                       csr_xtbl_valid,
    output logic                       csr_xtbl_write,
    output logic        [EXTENT_W-1:0] csr_xtbl_extent,
    output lam_extent_t                csr_xtbl_wdata,
    input  logic                       xtbl_csr_done,
    input  lam_extent_t                xtbl_csr_rdata,

    // SLICES
    input  logic           [NUM_SLICES-1:0]                     slice_csr_trace_valid,
    input  lam_trace_t     [NUM_SLICES-1:0]                     slice_csr_trace,
    input  lam_slice_evt_t [NUM_SLICES-1:0]                     slice_csr_evt,
    input  logic           [NUM_SLICES-1:0][NUM_ERR_PORTS-1:0] slice_csr_err_valid,
    input  lam_err_rec_t   [NUM_SLICES-1:0][NUM_ERR_PORTS-1:0] slice_csr_err,
    input  logic           [NUM_SLICES-1:0]                     slice_csr_fflags_valid,
    input  lam_fflags_t    [NUM_SLICES-1:0]                     slice_csr_fflags,
    input  logic           [NUM_SLICES-1:0]                     slice_csr_contained,
    input  logic           [NUM_SLICES-1:0][    NUM_HOSTS-1:0] slice_csr_bi_timeout,
    output logic           [ BI_TIMEOUT_W-1:0]                  csr_slice_bi_timeout,
    output logic           [    NUM_HOSTS-1:0]                  csr_slice_unresp,

    // TRACE PORT AND INTERRUPT
    output logic       [NUM_SLICES-1:0] trace_valid,
    output lam_trace_t [NUM_SLICES-1:0] trace,
    output logic                        irq
);

  localparam int unsigned ERR_PORTS = NUM_ERR_PORTS;
  localparam int unsigned ERR_SOURCES = NUM_SLICES * ERR_PORTS;
  localparam int unsigned FLAGS_W = $bits(lam_fflags_t);
  localparam int unsigned ENTRY_W = $bits(lam_extent_t);
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_INDEX_W = 5;
  localparam int unsigned COUNTER_SLICE_STRIDE = 'h80;
  localparam int unsigned ERR_LOG_STRIDE = 'h10;
  localparam int unsigned ADDR_LOW_W = 32;
  localparam int unsigned ADDR_HIGH_W = ADDR_W - ADDR_LOW_W;
  localparam int unsigned LINES_W = 16;
  localparam int unsigned LOG_CLASS_W = $clog2(NUM_ERR_CLASSES);

  // FIELD POSITIONS
  localparam int unsigned BUILD_COMBINE_BIT = 0;
  localparam int unsigned BUILD_HALF_BIT = 1;
  localparam int unsigned BUILD_ECC_BIT = 2;
  localparam int unsigned BUILD_CAS128_BIT = 3;
  localparam int unsigned BUILD_BI_BIT = 4;
  localparam int unsigned BUILD_PAIR_BIT = 5;
  localparam int unsigned BUILD_LINES_LSB = 16;
  localparam int unsigned STATUS_READY_BIT = 0;
  localparam int unsigned STATUS_CONTAINED_LSB = 8;
  localparam int unsigned LOG_VALID_BIT = 0;
  localparam logic [1:0] LOG_WORD_VALID = 2'd0;
  localparam logic [1:0] LOG_WORD_HOST = 2'd1;
  localparam logic [1:0] LOG_WORD_ADDR_LO = 2'd2;
  localparam logic [1:0] LOG_WORD_ADDR_HI = 2'd3;

  localparam logic [APB_ADDR_W-1:0] ERR_LOG_END =
      REG_ERR_LOG + APB_ADDR_W'(NUM_ERR_CLASSES * ERR_LOG_STRIDE);
  localparam logic [APB_ADDR_W-1:0] COUNTERS_END =
      REG_COUNTERS + APB_ADDR_W'(NUM_SLICES * COUNTER_SLICE_STRIDE);

  // Classes and counters that the build has. Those left out read 0 and
  // ignore writes, but stay mapped.
  localparam int unsigned BI_CLASSES = 2;
  localparam logic [NUM_ERR_CLASSES-1:0] CLASS_MASK =
      LAM_BI ? '1 : NUM_ERR_CLASSES'((1 << (NUM_ERR_CLASSES - BI_CLASSES)) - 1);
  localparam lam_slice_evt_t BI_EVENTS = '{
      bi_sent: 1'b1,
      bi_timeout: 1'b1,
      bi_stray: 1'b1,
      recall: 1'b1,
      grant_refused: 1'b1,
      default: 1'b0
  };
  localparam lam_slice_evt_t PAIR_EVENTS = '{
      pair_admitted: 1'b1,
      pair_applied: 1'b1,
      pair_failed: 1'b1,
      pair_retry: 1'b1,
      default: 1'b0
  };
  localparam lam_slice_evt_t BUILT_EVENTS =
      ~((LAM_BI ? '0 : BI_EVENTS) | (LAM_PAIR ? '0 : PAIR_EVENTS));

  // PARAMETER CHECK
  if (NUM_EVENTS > 2 ** COUNTER_INDEX_W || NUM_EVENTS * 4 > COUNTER_SLICE_STRIDE)
  begin : gen_counter_check
    $error("lam_csr counter window is too small for the event vector");
  end

  if (ERR_LOG_END > REG_COUNTERS || int'(ERR_BI_TIMEOUT) != NUM_ERR_CLASSES - BI_CLASSES)
  begin : gen_class_check
    $error("lam_csr error classes do not fit the error log or the BI class mask");
  end

  // APB ACCESS
  // An access starts when PSEL is seen and the extent table is out of its
  // clear walk. Register accesses answer in the next cycle, which is the
  // access phase of a setup seen in time, so they take no wait state.
  logic                  active_q;
  logic                  pready_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  extent_request_q;
  logic                  start;
  logic                  extent_access;
  logic                  aligned;
  logic                  reg_write;
  logic                  reg_mapped;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic                  extent_done;

  assign start = apb_psel && !active_q && xtbl_csr_ready;
  assign aligned = (apb_paddr[1:0] == 2'b00);
  assign extent_access = (apb_paddr >= REG_EXTENT);
  assign reg_write = start && apb_pwrite && !extent_access && aligned && reg_mapped;
  assign extent_done = extent_request_q && xtbl_csr_done;

  // PENABLE follows PSEL by one cycle, and PSTRB and PPROT are ignored.
  logic unused_apb;

  assign unused_apb = ^{apb_penable, apb_pstrb, apb_pprot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      pready_q         <= 1'b0;
      pslverr_q        <= 1'b0;
      extent_request_q <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      if (start) begin
        active_q <= 1'b1;
        if (extent_access && aligned) begin
          extent_request_q <= 1'b1;
        end else begin
          pready_q  <= 1'b1;
          pslverr_q <= !aligned || !reg_mapped;
        end
      end else if (extent_done) begin
        extent_request_q <= 1'b0;
        pready_q         <= 1'b1;
        pslverr_q        <= 1'b0;
      end else if (pready_q) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && !(extent_access && aligned)) begin
      prdata_q <= (aligned && reg_mapped && !apb_pwrite) ? reg_rdata : '0;
    end else if (extent_done) begin
      prdata_q <= csr_xtbl_write ? '0 : APB_DATA_W'(xtbl_csr_rdata);
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = prdata_q;

  // EXTENT WINDOW
  logic        [EXTENT_W-1:0] extent_q;
  logic                       extent_write_q;
  lam_extent_t                extent_wdata_q;

  always_ff @(posedge clk) begin
    if (start && extent_access) begin
      extent_q       <= apb_paddr[2+:EXTENT_W];
      extent_write_q <= apb_pwrite;
      extent_wdata_q <= apb_pwdata[ENTRY_W-1:0];
    end
  end

  assign csr_xtbl_valid  = extent_request_q;
  assign csr_xtbl_write  = extent_write_q;
  assign csr_xtbl_extent = extent_q;
  assign csr_xtbl_wdata  = extent_wdata_q;

  // INPUT REGISTERS
  lam_slice_evt_t [ NUM_SLICES-1:0] evt_q;
  logic           [ERR_SOURCES-1:0] err_valid_q;
  lam_err_rec_t   [ERR_SOURCES-1:0] err_q;
  logic           [ NUM_SLICES-1:0] contained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q       <= '0;
      err_valid_q <= '0;
      contained_q <= '0;
    end else begin
      evt_q       <= slice_csr_evt;
      err_valid_q <= slice_csr_err_valid;
      contained_q <= slice_csr_contained;
    end
  end

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : gen_err_in
    always_ff @(posedge clk) begin
      if (slice_csr_err_valid[source/ERR_PORTS][source%ERR_PORTS]) begin
        err_q[source] <= slice_csr_err[source/ERR_PORTS][source%ERR_PORTS];
      end
    end
  end

  // ERROR LOG
  // Each class keeps its first record since it was cleared. Records that
  // arrive together are taken from the lowest source, so slice 0 goes first.
  logic [NUM_ERR_CLASSES-1:0]             log_valid_q;
  logic [NUM_ERR_CLASSES-1:0][HOST_W-1:0] log_host_q;
  logic [NUM_ERR_CLASSES-1:0][ADDR_W-1:0] log_addr_q;
  logic [NUM_ERR_CLASSES-1:0]             class_seen;
  logic [NUM_ERR_CLASSES-1:0]             log_clear;

  for (genvar cls = 0; cls < NUM_ERR_CLASSES; cls++) begin : gen_log
    logic         [ERR_SOURCES-1:0] hit;
    logic         [ERR_SOURCES-1:0] first;
    lam_err_rec_t                   record;
    logic                           capture;

    for (genvar source = 0; source < ERR_SOURCES; source++) begin : gen_source
      assign hit[source] = err_valid_q[source] && (err_q[source].cls == lam_err_class_e'(cls));
    end

    assign first = hit & ~(hit - 1'b1);
    assign class_seen[cls] = |hit;
    assign capture = class_seen[cls] && (!log_valid_q[cls] || log_clear[cls]);

    always_comb begin
      record = '0;
      for (int source = 0; source < ERR_SOURCES; source++) begin
        record = record | (first[source] ? err_q[source] : '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_valid_q[cls] <= 1'b0;
      end else if (log_clear[cls] || class_seen[cls]) begin
        log_valid_q[cls] <= class_seen[cls];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_host_q[cls] <= '0;
        log_addr_q[cls] <= '0;
      end else if (capture) begin
        log_host_q[cls] <= record.host;
        log_addr_q[cls] <= record.addr;
      end
    end
  end

  // INTERRUPT
  // The output is registered from the next values, so it follows
  // IRQ_STATUS and IRQ_ENABLE in the same cycle without a glitch.
  logic [NUM_ERR_CLASSES-1:0] irq_status_q;
  logic [NUM_ERR_CLASSES-1:0] irq_enable_q;
  logic [NUM_ERR_CLASSES-1:0] irq_status_next;
  logic [NUM_ERR_CLASSES-1:0] irq_enable_next;
  logic [NUM_ERR_CLASSES-1:0] irq_status_clear;
  logic                       irq_enable_write;
  logic                       irq_q;

  assign irq_status_next = (irq_status_q & ~irq_status_clear) | class_seen;
  assign irq_enable_next = irq_enable_write ? apb_pwdata[NUM_ERR_CLASSES-1:0] & CLASS_MASK
                                             : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // STICKY FP FLAGS
  logic [NUM_SLICES-1:0][FLAGS_W-1:0] fflags_q;
  logic [NUM_SLICES-1:0][FLAGS_W-1:0] fflags_clear;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_fflags
    logic [FLAGS_W-1:0] fflags_set;

    assign fflags_set = slice_csr_fflags_valid[slice] ? slice_csr_fflags[slice] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fflags_q[slice] <= '0;
      end else begin
        fflags_q[slice] <= (fflags_q[slice] & ~fflags_clear[slice]) | fflags_set;
      end
    end
  end

  // EVENT COUNTERS
  // Counter i counts field i of lam_slice_evt_t in declaration order, and
  // the first declared field is the top bit of the packed struct.
  logic [NUM_SLICES-1:0][NUM_EVENTS-1:0][COUNTER_W-1:0] counter_q;
  logic [NUM_SLICES-1:0][NUM_EVENTS-1:0]                counter_write;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_counter_slice
    for (genvar index = 0; index < NUM_EVENTS; index++) begin : gen_counter
      logic event_pulse;

      assign event_pulse = evt_q[slice][NUM_EVENTS-1-index];

      if (BUILT_EVENTS[NUM_EVENTS-1-index]) begin : gen_built
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            counter_q[slice][index] <= '0;
          end else if (counter_write[slice][index]) begin
            counter_q[slice][index] <= apb_pwdata;
          end else if (event_pulse) begin
            counter_q[slice][index] <= counter_q[slice][index] + 1'b1;
          end
        end
      end else begin : gen_left_out
        logic unused_event;

        assign unused_event = ^{event_pulse, counter_write[slice][index]};
        assign counter_q[slice][index] = '0;
      end
    end
  end

  // BACK-INVALIDATION REGISTERS
  // Timeouts are registered on entry like the error records. The records
  // pass one more register in the slice, so a host's BI_UNRESP bit is set a
  // cycle before its log record and its interrupt.
  logic [BI_TIMEOUT_W-1:0] bi_timeout_q;
  logic [   NUM_HOSTS-1:0] unresp_q;
  logic [   NUM_HOSTS-1:0] unresp_set;
  logic [   NUM_HOSTS-1:0] unresp_clear;
  logic                    bi_timeout_write;

  if (LAM_BI) begin : gen_bi_regs
    logic [NUM_SLICES-1:0][NUM_HOSTS-1:0] timeout_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_q <= '0;
      end else begin
        timeout_q <= slice_csr_bi_timeout;
      end
    end

    always_comb begin
      unresp_set = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        unresp_set = unresp_set | timeout_q[slice];
      end
    end

    // A timeout in the cycle of a clear leaves its bit set.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unresp_q     <= '0;
        bi_timeout_q <= BI_TIMEOUT_RESET;
      end else begin
        unresp_q <= (unresp_q & ~unresp_clear) | unresp_set;
        if (bi_timeout_write) begin
          bi_timeout_q <= apb_pwdata[BI_TIMEOUT_W-1:0];
        end
      end
    end
  end else begin : gen_no_bi_regs
    logic unused_bi;

    assign unresp_set = '0;
    assign unused_bi = ^{slice_csr_bi_timeout, unresp_clear, unresp_set, bi_timeout_write};
    assign unresp_q = '0;
    assign bi_timeout_q = '0;
  end

  // A timeout of 0 would end a BI in the cycle it is sent, so it acts as 1.
  assign csr_slice_bi_timeout = (bi_timeout_q == '0) ? BI_TIMEOUT_W'(1) : bi_timeout_q;
  assign csr_slice_unresp = unresp_q;

  // REGISTER DECODE
  logic                       in_err_log;
  logic                       in_counters;
  logic [    LOG_CLASS_W-1:0] log_class;
  logic [                1:0] log_word;
  logic                       counter_slice;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic                       counter_mapped;
  logic                       log_valid_read;
  logic [         HOST_W-1:0] log_host_read;
  logic [         ADDR_W-1:0] log_addr_read;

  assign in_err_log = (apb_paddr >= REG_ERR_LOG) && (apb_paddr < ERR_LOG_END);
  assign in_counters = (apb_paddr >= REG_COUNTERS) && (apb_paddr < COUNTERS_END);
  assign log_class = apb_paddr[4+:LOG_CLASS_W];
  assign log_word = apb_paddr[3:2];
  assign counter_slice = apb_paddr[7];
  assign counter_index = apb_paddr[2+:COUNTER_INDEX_W];
  assign counter_mapped = in_counters && (32'(counter_index) < NUM_EVENTS);

  // The class field has codes past the last class, so the record is picked
  // by compare and not by index.
  always_comb begin
    log_valid_read = 1'b0;
    log_host_read  = '0;
    log_addr_read  = '0;
    for (int cls = 0; cls < NUM_ERR_CLASSES; cls++) begin
      if (log_class == LOG_CLASS_W'(cls)) begin
        log_valid_read = log_valid_q[cls];
        log_host_read  = log_host_q[cls];
        log_addr_read  = log_addr_q[cls];
      end
    end
  end

  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    if (in_err_log) begin
      unique case (log_word)
        LOG_WORD_VALID:   reg_rdata[LOG_VALID_BIT] = log_valid_read;
        LOG_WORD_HOST:    reg_rdata[HOST_W-1:0] = log_host_read;
        LOG_WORD_ADDR_LO: reg_rdata = log_addr_read[ADDR_LOW_W-1:0];
        LOG_WORD_ADDR_HI: reg_rdata[ADDR_HIGH_W-1:0] = log_addr_read[ADDR_W-1:ADDR_LOW_W];
        default:          reg_rdata = '0;
      endcase
    end else if (counter_mapped) begin
      for (int index = 0; index < NUM_EVENTS; index++) begin
        if (counter_index == COUNTER_INDEX_W'(index)) begin
          reg_rdata = counter_q[counter_slice][index];
        end
      end
    end else begin
      unique case (apb_paddr)
        REG_ID: reg_rdata = LAM_ID_VALUE;
        REG_BUILD: begin
          reg_rdata[BUILD_COMBINE_BIT] = LAM_COMBINE;
          reg_rdata[BUILD_HALF_BIT] = LAM_HALF;
          reg_rdata[BUILD_ECC_BIT] = LAM_ECC;
          reg_rdata[BUILD_CAS128_BIT] = LAM_CAS128;
          reg_rdata[BUILD_BI_BIT] = LAM_BI;
          reg_rdata[BUILD_PAIR_BIT] = LAM_PAIR;
          reg_rdata[BUILD_LINES_LSB+:LINES_W] = LINES_W'(LAM_CACHE_LINES);
        end
        REG_STATUS: begin
          reg_rdata[STATUS_READY_BIT] = xtbl_csr_ready;
          reg_rdata[STATUS_CONTAINED_LSB+:NUM_SLICES] = contained_q;
        end
        REG_IRQ_STATUS: reg_rdata[NUM_ERR_CLASSES-1:0] = irq_status_q;
        REG_IRQ_ENABLE: reg_rdata[NUM_ERR_CLASSES-1:0] = irq_enable_q;
        REG_FFLAGS0: reg_rdata[FLAGS_W-1:0] = fflags_q[0];
        REG_FFLAGS1: reg_rdata[FLAGS_W-1:0] = fflags_q[1];
        REG_BI_TIMEOUT: reg_rdata[BI_TIMEOUT_W-1:0] = bi_timeout_q;
        REG_BI_UNRESP: reg_rdata[NUM_HOSTS-1:0] = unresp_q;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  // REGISTER WRITES
  always_comb begin
    log_clear = '0;
    irq_status_clear = '0;
    irq_enable_write = 1'b0;
    fflags_clear = '0;
    counter_write = '0;
    unresp_clear = '0;
    bi_timeout_write = 1'b0;
    if (reg_write) begin
      if (in_err_log) begin
        for (int cls = 0; cls < NUM_ERR_CLASSES; cls++) begin
          log_clear[cls] = (log_word == LOG_WORD_VALID) && (log_class == LOG_CLASS_W'(cls))
              && apb_pwdata[LOG_VALID_BIT];
        end
      end else if (counter_mapped) begin
        for (int index = 0; index < NUM_EVENTS; index++) begin
          counter_write[counter_slice][index] = (counter_index == COUNTER_INDEX_W'(index));
        end
      end else begin
        unique case (apb_paddr)
          REG_IRQ_STATUS: irq_status_clear = apb_pwdata[NUM_ERR_CLASSES-1:0];
          REG_IRQ_ENABLE: irq_enable_write = 1'b1;
          REG_FFLAGS0: fflags_clear[0] = apb_pwdata[FLAGS_W-1:0];
          REG_FFLAGS1: fflags_clear[1] = apb_pwdata[FLAGS_W-1:0];
          REG_BI_TIMEOUT: bi_timeout_write = 1'b1;
          REG_BI_UNRESP: unresp_clear = apb_pwdata[NUM_HOSTS-1:0];
          default: ;
        endcase
      end
    end
  end

  // TRACE PORT
  logic       [NUM_SLICES-1:0] trace_valid_q;
  lam_trace_t [NUM_SLICES-1:0] trace_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid_q <= '0;
    end else begin
      trace_valid_q <= slice_csr_trace_valid;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_trace
    always_ff @(posedge clk) begin
      if (slice_csr_trace_valid[slice]) begin
        trace_q[slice] <= slice_csr_trace[slice];
      end
    end
  end

  assign trace_valid = trace_valid_q;
  assign trace = trace_q;

endmodule
