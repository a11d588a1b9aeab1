// Build options with LAM_BI off alone.
package lam_cfg_pkg;

  localparam bit LAM_COMBINE = 1'b1;
  localparam bit LAM_HALF = 1'b1;
  localparam bit LAM_ECC = 1'b1;
  localparam bit LAM_CAS128 = 1'b1;
  localparam bit LAM_BI = 1'b0;
  localparam bit LAM_PAIR = 1'b1;
  localparam int unsigned LAM_CACHE_LINES = 256;
  localparam int unsigned LAM_SFILT_SETS = 512;

endpackage
