// Ports of the RAM wrapper, for proofs that keep the RAMs as black boxes.
(* blackbox *)
module lam_ram_1r1w #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS = 64,
    parameter int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [         BITS-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [         BITS-1:0] write_data
);
endmodule
