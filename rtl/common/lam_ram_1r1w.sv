// RAM with one synchronous read port and one write port.
module lam_ram_1r1w #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS = 64,
    localparam int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [         BITS-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [         BITS-1:0] write_data
);

  // A read of the address written in the same cycle returns the old data.
  // Read data holds until the next read.

`ifdef LAM_ASAP7_MACROS
  localparam bit USE_MACROS = (WORDS * BITS > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : gen_flops

    // BEHAVIORAL ARRAY
    logic [BITS-1:0] memory_q[WORDS];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_q[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory_q[read_address];
      end
    end

  end else begin : gen_macros

    // TILE GEOMETRY
    // Deeper arrays are tiled with 64-word macros. The 128-word macro's M4
    // power shapes start 24 nm from its signal pins, which the router cannot
    // reach without spacing violations.
    localparam int unsigned MACRO_WORDS = (WORDS > 32) ? 64 : 32;
    localparam int unsigned MACRO_BITS = (MACRO_WORDS == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDRESS_WIDTH = $clog2(MACRO_WORDS);
    localparam int unsigned BANKS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (BITS + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned PADDED_BITS = COLUMNS * MACRO_BITS;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_read_address;
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_write_address;
    logic [BANK_WIDTH-1:0] read_bank;
    logic [BANK_WIDTH-1:0] write_bank;
    logic [PADDED_BITS-1:0] write_data_padded;
    logic [PADDED_BITS-1:0] bank_read_data[2**BANK_WIDTH];

    // ADDRESS SPLIT
    if (BANKS > 1) begin : gen_banked
      assign macro_read_address = read_address[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_write_address = write_address[MACRO_ADDRESS_WIDTH-1:0];
      assign read_bank = read_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign write_bank = write_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : gen_single_bank
      always_comb begin
        macro_read_address = '0;
        macro_write_address = '0;
        macro_read_address[ADDRESS_WIDTH-1:0] = read_address;
        macro_write_address[ADDRESS_WIDTH-1:0] = write_address;
      end

      assign read_bank  = '0;
      assign write_bank = '0;
    end

    always_comb begin
      write_data_padded = '0;
      write_data_padded[BITS-1:0] = write_data;
    end

    // MACRO ARRAY
    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic bank_read_enable;
      logic bank_write_enable;

      assign bank_read_enable  = read_enable && (read_bank == BANK_WIDTH'(bank));
      assign bank_write_enable = write_enable && (write_bank == BANK_WIDTH'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_BITS-1:0] tile_write_data;
        logic [MACRO_BITS-1:0] tile_read_data;

        assign tile_write_data = write_data_padded[column*MACRO_BITS+:MACRO_BITS];
        assign bank_read_data[bank][column*MACRO_BITS+:MACRO_BITS] = tile_read_data;

        if (MACRO_WORDS == 64) begin : gen_64x64
          fakeregfile_64x64 macro (
              .rclk     (clk),
              .ren_in   (bank_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (bank_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (tile_write_data),
              .wmask_in ('1)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 macro (
              .rclk     (clk),
              .ren_in   (bank_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (bank_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (tile_write_data),
              .wmask_in ('1)
          );
        end
      end
    end

    // Bank numbers past the last bank read zero, so that the select below
    // has no undefined value when the bank count is no power of two.
    for (genvar spare = BANKS; spare < 2 ** BANK_WIDTH; spare++) begin : gen_spare_bank
      assign bank_read_data[spare] = '0;
    end

    // BANK SELECT
    if (BANKS > 1) begin : gen_bank_select
      logic [BANK_WIDTH-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_data = bank_read_data[read_bank_q][BITS-1:0];
    end else begin : gen_one_bank
      assign read_data = bank_read_data[0][BITS-1:0];
    end

  end

endmodule
