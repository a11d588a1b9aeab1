// FP datapath of the ALU: FP adds, accumulation and fold across the lanes.
module lam_alu_fp
  import lam_pkg::*;
  import lam_alu_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      valid_d3,  // an FP slot
    input  lam_alu_ctl_t              ctl_d3,
    input  lam_cline_t                line_d3,
    input  logic         [DATA_W-1:0] data_d3,
    output lam_cline_t                base_d3,   // the line before any FP result lands
    input  lam_cline_t                base_d6,
    output lam_cline_t                line_d6,
    output lam_fflags_t               flags_d6
);

  localparam int unsigned PLAIN_LANES = DATA_W / LANE_W;  // lanes of an F64 line
  localparam int unsigned WORDS = DATA_W / 32;  // 32-bit words of a plain line
  localparam int unsigned HALVES = DATA_W / 16;  // 16-bit elements of a plain line

  lam_fp_kind_e kind;
  logic half_format;
  logic acc;
  logic accumulate;
  logic [NUM_LANES-1:0] f64_elements;
  logic [NUM_LANES-1:0] write_low;
  logic [NUM_LANES-1:0] write_high;
  logic [ACC_ELEMS-1:0] touched_by_op;
  logic [CLINE_W-1:0] spread_f32;
  logic [CLINE_W-1:0] spread_h16;
  logic [DATA_W-1:0] narrow_f32;
  logic [DATA_W-1:0] narrow_h16;

  logic valid_d4;
  logic valid_d5;
  logic valid_d6;
  lam_fp_kind_e kind_d4;
  lam_fp_kind_e kind_d5;
  lam_fp_kind_e kind_d6;
  logic [NUM_LANES-1:0] write_low_d4;
  logic [NUM_LANES-1:0] write_low_d5;
  logic [NUM_LANES-1:0] write_low_d6;
  logic [NUM_LANES-1:0] write_high_d4;
  logic [NUM_LANES-1:0] write_high_d5;
  logic [NUM_LANES-1:0] write_high_d6;

  logic [NUM_LANES-1:0][63:0] result_low;
  logic [NUM_LANES-1:0][31:0] result_high;
  lam_fflags_t [NUM_LANES-1:0] flags_low;
  lam_fflags_t [NUM_LANES-1:0] flags_high;

  // DECODE
  assign half_format = ctl_d3.etype inside {ET_BF16, ET_F16};
  assign acc = LAM_COMBINE && ctl_d3.acc;
  assign accumulate = LAM_COMBINE && ctl_d3.combine && (ctl_d3.op == OP_FADD_P);

  always_comb begin
    kind = FPK_NONE;
    if (LAM_COMBINE && ctl_d3.fold) begin
      if (ctl_d3.etype == ET_F32) begin
        kind = FPK_F32_FOLD;
      end else if (LAM_HALF && half_format) begin
        kind = FPK_H16_FOLD;
      end
    end else if (ctl_d3.op inside {OP_FETCH_FADD, OP_FADD_P}) begin
      if (ctl_d3.etype == ET_F64) begin
        kind = FPK_F64;
      end else if (ctl_d3.etype == ET_F32) begin
        kind = accumulate ? FPK_F32_ACC : FPK_F32;
      end else if (LAM_HALF && half_format) begin
        kind = accumulate ? FPK_H16_ACC : FPK_H16;
      end
    end
  end

  // ELEMENTS WRITTEN
  // Masks cover whole elements, so the first byte of each stands for it.
  always_comb begin
    f64_elements = '0;
    for (int i = 0; i < PLAIN_LANES; i++) begin
      f64_elements[i] = ctl_d3.mask[i*8];
    end
  end

  always_comb begin
    write_low = '0;
    write_high = '0;
    touched_by_op = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      unique case (kind)
        FPK_F64: write_low[i] = f64_elements[i];
        FPK_F32, FPK_F32_ACC: write_low[i] = ctl_d3.mask[i*4];
        FPK_F32_FOLD: write_low[i] = line_d3.touched[i];
        FPK_H16, FPK_H16_ACC: begin
          write_low[i]  = ctl_d3.mask[i*4];
          write_high[i] = ctl_d3.mask[i*4+2];
        end
        FPK_H16_FOLD: begin
          write_low[i]  = line_d3.touched[i*2];
          write_high[i] = line_d3.touched[i*2+1];
        end
        FPK_NONE: ;
      endcase
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      if (kind == FPK_F32_ACC) begin
        touched_by_op[i] = write_low[i];
      end else if (kind == FPK_H16_ACC) begin
        touched_by_op[i*2]   = write_low[i];
        touched_by_op[i*2+1] = write_high[i];
      end
    end
  end

  // ACCUMULATOR LAYOUT
  // A plain line entering accumulation keeps each element's stored bits in
  // the low end of its accumulator slot, and the fold moves them back.
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      spread_f32[w*64+:64] = 64'(line_d3.data[w*32+:32]);
      narrow_f32[w*32+:32] = line_d3.data[w*64+:32];
    end
    for (int h = 0; h < HALVES; h++) begin
      spread_h16[h*32+:32] = 32'(line_d3.data[h*16+:16]);
      narrow_h16[h*16+:16] = line_d3.data[h*32+:16];
    end
  end

  always_comb begin
    base_d3 = line_d3;
    unique case (kind)
      FPK_F32_ACC: begin
        base_d3.data = acc ? line_d3.data : spread_f32;
        base_d3.touched = (acc ? line_d3.touched : '0) | touched_by_op;
      end
      FPK_H16_ACC: begin
        base_d3.data = acc ? line_d3.data : spread_h16;
        base_d3.touched = (acc ? line_d3.touched : '0) | touched_by_op;
      end
      FPK_F32_FOLD: base_d3 = '{touched: '0, data: CLINE_W'(narrow_f32)};
      FPK_H16_FOLD: base_d3 = '{touched: '0, data: CLINE_W'(narrow_h16)};
      FPK_NONE, FPK_F64, FPK_F32, FPK_H16: ;
    endcase
  end

  // LANES
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_lane
    logic [63:0] wide_data;
    logic touched_low;

    if (i < PLAIN_LANES) begin : gen_wide_data
      assign wide_data = data_d3[i*LANE_W+:LANE_W];
    end else begin : gen_no_wide_data
      assign wide_data = '0;
    end

    assign touched_low = (kind == FPK_F32_ACC) ? line_d3.touched[i] : line_d3.touched[i*2];

    lam_alu_fp_lane #(
        .LAM_HALF(LAM_HALF)
    ) lane (
        .clk(clk),
        .rst_n(rst_n),
        .valid_low(valid_d3 && write_low[i]),
        .valid_high(valid_d3 && write_high[i]),
        .kind(kind),
        .half_bf16(ctl_d3.etype == ET_BF16),
        .acc(acc),
        .touched_low(touched_low),
        .touched_high(line_d3.touched[i*2+1]),
        .wide_line(line_d3.data[i*LANE_W+:LANE_W]),
        .spread_line(line_d3.data[i*32+:32]),
        .wide_data(wide_data),
        .spread_data(data_d3[i*32+:32]),
        .result_low(result_low[i]),
        .flags_low(flags_low[i]),
        .result_high(result_high[i]),
        .flags_high(flags_high[i])
    );
  end

  // CONTROL PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4 <= 1'b0;
      valid_d5 <= 1'b0;
      valid_d6 <= 1'b0;
    end else begin
      valid_d4 <= valid_d3;
      valid_d5 <= valid_d4;
      valid_d6 <= valid_d5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      kind_d4 <= kind;
      write_low_d4 <= write_low;
      write_high_d4 <= write_high;
    end
    if (valid_d4) begin
      kind_d5 <= kind_d4;
      write_low_d5 <= write_low_d4;
      write_high_d5 <= write_high_d4;
    end
    if (valid_d5) begin
      kind_d6 <= kind_d5;
      write_low_d6 <= write_low_d5;
      write_high_d6 <= write_high_d5;
    end
  end

  // MERGE
  always_comb begin
    line_d6  = base_d6;
    flags_d6 = '0;
    if (valid_d6) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        if (write_low_d6[i]) begin
          flags_d6 |= flags_low[i];
          unique case (kind_d6)
            FPK_F64, FPK_F32_ACC: line_d6.data[i*64+:64] = result_low[i];
            FPK_F32, FPK_F32_FOLD: line_d6.data[i*32+:32] = result_low[i][31:0];
            FPK_H16, FPK_H16_FOLD: line_d6.data[i*32+:16] = result_low[i][15:0];
            FPK_H16_ACC: line_d6.data[i*64+:32] = result_low[i][31:0];
            FPK_NONE: ;
          endcase
        end
        if (write_high_d6[i]) begin
          flags_d6 |= flags_high[i];
          unique case (kind_d6)
            FPK_H16, FPK_H16_FOLD: line_d6.data[i*32+16+:16] = result_high[i][15:0];
            FPK_H16_ACC: line_d6.data[i*64+32+:32] = result_high[i];
            FPK_NONE, FPK_F64, FPK_F32, FPK_F32_ACC, FPK_F32_FOLD: ;
          endcase
        end
      end
    end
  end

endmodule
