package lam_tb_pkg;
  import lam_pkg::*;

  `include "lam_model_dpi.svh"

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // ADDRESS FIELDS
  function automatic line_t line_of(logic [ADDR_W-1:0] addr);
    return addr[POOL_ADDR_W-1:LINE_OFFSET_W];
  endfunction

  function automatic int unsigned slice_of(line_t line);
    return int'(line[SLICE_BIT-LINE_OFFSET_W]);
  endfunction

  function automatic int unsigned extent_of_line(line_t line);
    return int'(line[LINE_ADDR_W-1:EXTENT_LSB-LINE_OFFSET_W]);
  endfunction

  function automatic int unsigned cache_set_of(line_t line, int unsigned cache_lines);
    int unsigned sets = cache_lines / CACHE_WAYS;
    return int'(line[5:1]) % sets;
  endfunction

  // XOR fold of PA[40:7] to four bits
  function automatic int unsigned lock_set_of(line_t line);
    logic [3:0] set = '0;
    for (int i = 1; i < LINE_ADDR_W; i += 4) begin
      for (int b = 0; b < 4; b++) begin
        if (i + b < LINE_ADDR_W) set[b] ^= line[i+b];
      end
    end
    return int'(set);
  endfunction

  typedef class lam_scoreboard;

  `include "lam_scoreboard.svh"
  `include "lam_host_agent.svh"
  `include "lam_axi_mem.svh"
  `include "lam_apb_bfm.svh"
  `include "lam_env.svh"

endpackage
