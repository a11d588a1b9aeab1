// Types shared by the ALU and its submodules.
package lam_alu_pkg;

  // FP FORMATS
  typedef enum logic [1:0] {
    FMT_F64  = 2'd0,
    FMT_F32  = 2'd1,
    FMT_BF16 = 2'd2,
    FMT_F16  = 2'd3
  } lam_fp_fmt_e;

  // FP SLOT KINDS
  // Plain kinds round in the storage format. ACC kinds add into the wide
  // accumulator, FOLD kinds narrow it back to the storage format.
  typedef enum logic [2:0] {
    FPK_NONE     = 3'd0,
    FPK_F64      = 3'd1,
    FPK_F32      = 3'd2,
    FPK_F32_ACC  = 3'd3,
    FPK_F32_FOLD = 3'd4,
    FPK_H16      = 3'd5,
    FPK_H16_ACC  = 3'd6,
    FPK_H16_FOLD = 3'd7
  } lam_fp_kind_e;

  // Integer lane control
  typedef struct packed {
    logic [1:0] size_log2;   // element of 8, 16, 32 or 64 bits
    logic       subtract;    // compare instead of add
    logic       signed_cmp;
    logic       fp_cmp;      // IEEE 754-2019 minimum and maximum
    logic       take_max;
  } lam_int_ctl_t;

  localparam logic [63:0] QNAN_F64 = 64'h7FF8_0000_0000_0000;
  localparam logic [31:0] QNAN_F32 = 32'h7FC0_0000;
  localparam logic [15:0] QNAN_BF16 = 16'h7FC0;
  localparam logic [15:0] QNAN_F16 = 16'h7E00;

endpackage
