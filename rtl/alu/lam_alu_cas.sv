// CAS compare over the element bytes and the swapped new value.
module lam_alu_cas
  import lam_pkg::*;
(
    input  logic [MASK_W-1:0] mask,        // the element's bytes
    input  logic [MASK_W-1:0] byte_equal,  // old line against data, per byte
    input  logic [DATA_W-1:0] data,
    output logic              match,
    output logic [MASK_W-1:0] write_mask,
    output logic [DATA_W-1:0] new_value
);

  localparam int unsigned HALF_W = DATA_W / 2;

  // The compare is bytewise, so one reduction serves 32, 64 and 128-bit
  // elements alike.
  assign match = &(byte_equal | ~mask);
  assign write_mask = match ? mask : '0;

  // The new value sits at the element's bytes of the other half of the line.
  assign new_value = {data[HALF_W-1:0], data[DATA_W-1:HALF_W]};

endmodule
