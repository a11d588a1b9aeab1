package lam_tb_pkg;
  import lam_pkg::*;

  `include "lam_model_dpi.svh"

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned RECORD_LEAD = 9;  // from a slot's issue to its trace record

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

  // LOCK TABLE INDEXING
  // Way w finds a line's row by folding the nine four-bit chunks of PA[40:7]
  // over GF(16), chunk k weighted by alpha^(w*k).
  localparam int unsigned LOCK_TABLE_WAYS = 8;
  localparam int unsigned LOCK_TABLE_ROWS = 16;
  localparam int unsigned LOCK_CHUNKS = 9;

  function automatic logic [3:0] gf16_times_alpha(logic [3:0] value);
    return {value[2:0], 1'b0} ^ (value[3] ? 4'b0011 : 4'b0000);
  endfunction

  function automatic logic [3:0] gf16_times(logic [3:0] a, logic [3:0] b);
    logic [3:0] product = '0;
    for (int i = 0; i < 4; i++) begin
      if (b[i]) product ^= a;
      a = gf16_times_alpha(a);
    end
    return product;
  endfunction

  // PA[7+4k+3:7+4k], and PA[40:39] for the last chunk
  function automatic logic [3:0] lock_chunk(line_t line, int unsigned k);
    logic [3:0] chunk = '0;
    for (int b = 0; b < 4; b++) begin
      if (1 + 4 * k + b < LINE_ADDR_W) chunk[b] = line[1+4*k+b];
    end
    return chunk;
  endfunction

  function automatic line_t with_lock_chunk(line_t line, int unsigned k, logic [3:0] chunk);
    for (int b = 0; b < 4; b++) begin
      if (1 + 4 * k + b < LINE_ADDR_W) line[1+4*k+b] = chunk[b];
    end
    return line;
  endfunction

  function automatic int unsigned lock_row_of(line_t line, int unsigned way);
    logic [3:0] row = '0;
    for (int k = 0; k < LOCK_CHUNKS; k++) begin
      logic [3:0] term = lock_chunk(line, k);
      repeat ((way * k) % 15) term = gf16_times_alpha(term);
      row ^= term;
    end
    return int'(row);
  endfunction

  typedef int unsigned lock_candidates_t[LOCK_TABLE_WAYS];

  // entry way * LOCK_TABLE_ROWS + row for each way
  function automatic lock_candidates_t lock_candidates_of(line_t line);
    lock_candidates_t entries;
    foreach (entries[w]) entries[w] = w * LOCK_TABLE_ROWS + lock_row_of(line, w);
    return entries;
  endfunction

  // LINES THAT SHARE LOCK ROWS
  // The rows of a line are the values at alpha^0 to alpha^7 of the polynomial
  // whose coefficients are its chunks. Adding a multiple of the product of
  // (z + alpha^w) over the first shared ways keeps the rows of those ways.
  // The multiplier's coefficients come from choice, four bits each, with two
  // bits for the top one so that chunk 8 stays within PA[40:39].
  function automatic line_t lock_neighbour(line_t line, int unsigned shared, int unsigned choice);
    logic [3:0] product[LOCK_CHUNKS];
    logic [3:0] multiplier[LOCK_CHUNKS];
    logic [3:0] root = 4'b0001;
    int unsigned top = LOCK_CHUNKS - 1 - shared;

    foreach (product[k]) product[k] = k == 0;
    for (int w = 0; w < shared; w++) begin
      for (int k = LOCK_CHUNKS - 1; k >= 0; k--)
        product[k] = gf16_times(product[k], root) ^ (k > 0 ? product[k-1] : 4'b0000);
      root = gf16_times_alpha(root);
    end

    foreach (multiplier[k]) multiplier[k] = '0;
    for (int k = 0; k <= top; k++) multiplier[k] = k == top ? 4'(choice >> 4 * k) & 4'b0011 : 4'(choice >> 4 * k);

    for (int k = 0; k < LOCK_CHUNKS; k++) begin
      logic [3:0] term = '0;
      for (int j = 0; j <= k; j++) term ^= gf16_times(multiplier[j], product[k-j]);
      line = with_lock_chunk(line, k, lock_chunk(line, k) ^ term);
    end
    return line;
  endfunction

  // Eight lines that take every candidate of the target if those are free
  // and the last is taken in after the others. The first seven share the
  // target's rows in ways 0 to 6 and not in way 7, so in any order they take
  // ways 0 to 6. The last shares every row, so it takes way 7. Two more
  // lines share every row with the target, and with the target they are
  // the lines that must then wait.
  function automatic void lock_fillers(line_t target, ref line_t fillers[$], ref line_t blocked[$]);
    for (int choice = 1; fillers.size() < LOCK_TABLE_WAYS - 1; choice++) begin
      line_t line = lock_neighbour(target, LOCK_TABLE_WAYS - 1, choice);
      if (lock_row_of(line, LOCK_TABLE_WAYS - 1) != lock_row_of(target, LOCK_TABLE_WAYS - 1)) fillers.push_back(line);
    end
    fillers.push_back(lock_neighbour(target, LOCK_TABLE_WAYS, 1));
    blocked.push_back(target);
    for (int choice = 2; choice < 4; choice++) blocked.push_back(lock_neighbour(target, LOCK_TABLE_WAYS, choice));
  endfunction

  `include "lam_lock_model.svh"

  typedef class lam_scoreboard;
  typedef class lam_torn_check;

  `include "lam_scoreboard.svh"
  `include "lam_torn_check.svh"
  `include "lam_bi_copies.svh"
  `include "lam_host_agent.svh"
  `include "lam_axi_mem.svh"
  `include "lam_apb_bfm.svh"
  `include "lam_env.svh"

endpackage
