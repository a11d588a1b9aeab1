// Leading-zero count in two levels of byte groups.
module lam_alu_lzc #(
    parameter  int unsigned WIDTH   = 56,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] count   // WIDTH when value is zero
);

  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PADDED_W = GROUPS * GROUP_W;

  logic [PADDED_W-1:0] padded;
  logic [GROUPS-1:0] group_zero;
  logic [GROUPS-1:0][2:0] group_count;

  // Padding sits below the value, so it only shows when the value is zero.
  if (PADDED_W > WIDTH) begin : gen_pad
    assign padded = {value, {(PADDED_W - WIDTH) {1'b0}}};
  end else begin : gen_no_pad
    assign padded = value;
  end

  // GROUP COUNTS
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] bits;
      bits = padded[PADDED_W-1-g*GROUP_W-:GROUP_W];
      group_zero[g] = (bits == '0);
      group_count[g] = 3'd7;
      for (int b = 0; b < GROUP_W; b++) begin
        if (bits[b]) begin
          group_count[g] = 3'(GROUP_W - 1 - b);
        end
      end
    end
  end

  // FIRST NONZERO GROUP
  always_comb begin
    count = COUNT_W'(WIDTH);
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!group_zero[g]) begin
        count = COUNT_W'(g * GROUP_W) + COUNT_W'(group_count[g]);
      end
    end
  end

endmodule
