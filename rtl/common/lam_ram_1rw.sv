// Single-port RAM with a synchronous read.
module lam_ram_1rw #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned BITS = 36,
    localparam int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [         BITS-1:0] write_data,
    output logic [         BITS-1:0] read_data
);

  // A cycle with enable and write_enable writes and does not read. Read data
  // is valid in the cycle after a read only, because the macros do not say
  // what their output does during a write.

`ifdef LAM_ASAP7_MACROS
  localparam bit USE_MACROS = (WORDS * BITS > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : gen_flops

    // BEHAVIORAL ARRAY
    logic [BITS-1:0] memory_q[WORDS];

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        memory_q[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_data <= memory_q[address];
      end
    end

  end else begin : gen_macros

    // TILE GEOMETRY
    localparam int unsigned MACRO_WORDS = (WORDS > 256) ? 2048 : 256;
    localparam int unsigned MACRO_BITS = (MACRO_WORDS == 2048) ? 39 : 32;
    localparam int unsigned MACRO_ADDRESS_WIDTH = $clog2(MACRO_WORDS);
    localparam int unsigned BANKS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (BITS + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned PADDED_BITS = COLUMNS * MACRO_BITS;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_address;
    logic [BANK_WIDTH-1:0] bank;
    logic [PADDED_BITS-1:0] write_data_padded;
    logic [PADDED_BITS-1:0] bank_read_data[2**BANK_WIDTH];

    // ADDRESS SPLIT
    if (BANKS > 1) begin : gen_banked
      assign macro_address = address[MACRO_ADDRESS_WIDTH-1:0];
      assign bank = address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : gen_single_bank
      always_comb begin
        macro_address = '0;
        macro_address[ADDRESS_WIDTH-1:0] = address;
      end

      assign bank = '0;
    end

    always_comb begin
      write_data_padded = '0;
      write_data_padded[BITS-1:0] = write_data;
    end

    // MACRO ARRAY
    for (genvar bank_index = 0; bank_index < BANKS; bank_index++) begin : gen_bank
      logic bank_enable;

      assign bank_enable = enable && (bank == BANK_WIDTH'(bank_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_BITS-1:0] tile_write_data;
        logic [MACRO_BITS-1:0] tile_read_data;

        assign tile_write_data = write_data_padded[column*MACRO_BITS+:MACRO_BITS];
        assign bank_read_data[bank_index][column*MACRO_BITS+:MACRO_BITS] = tile_read_data;

        if (MACRO_WORDS == 2048) begin : gen_2048x39
          fakeram7_2048x39 macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else begin : gen_256x32
          fakeram7_256x32 macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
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
        if (enable && !write_enable) begin
          read_bank_q <= bank;
        end
      end

      assign read_data = bank_read_data[read_bank_q][BITS-1:0];
    end else begin : gen_one_bank
      assign read_data = bank_read_data[0][BITS-1:0];
    end

  end

endmodule
