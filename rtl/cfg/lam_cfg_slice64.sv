// Build options of the slice layout: the defaults with a 64-line cache and 64 filter sets.
package lam_cfg_pkg;

  localparam bit LAM_COMBINE = 1'b1;
  localparam bit LAM_HALF = 1'b1;
  localparam bit LAM_ECC = 1'b1;
  localparam bit LAM_CAS128 = 1'b1;
  localparam bit LAM_BI = 1'b1;
  localparam bit LAM_PAIR = 1'b1;
  localparam int unsigned LAM_CACHE_LINES = 64;
  localparam int unsigned LAM_SFILT_SETS = 64;

endpackage
