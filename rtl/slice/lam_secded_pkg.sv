// Check matrix of the Hsiao (72,64) code that protects the cache data RAM.
package lam_secded_pkg;

  // SIZES
  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;
  localparam logic [SECDED_CHECK_W-1:0] SECDED_WEIGHT_FIVE = 8'h1F;

  // CHECK MATRIX
  // Column i holds the check bits that data bit i feeds. The 56 columns of
  // weight three come first, in lexicographic order of their bits, then the
  // eight rotations of 8'h1F, so that every check bit covers 26 data bits.
  // Check bit j has the column 1 << j. A shorter word uses the first columns.
  function automatic logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] secded_columns();
    logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] columns;
    int unsigned index;
    columns = '0;
    index   = 0;
    for (int unsigned first = 0; first < SECDED_CHECK_W; first++) begin
      for (int unsigned second = first + 1; second < SECDED_CHECK_W; second++) begin
        for (int unsigned third = second + 1; third < SECDED_CHECK_W; third++) begin
          columns[index] = SECDED_CHECK_W'((1 << first) | (1 << second) | (1 << third));
          index++;
        end
      end
    end
    for (int unsigned rotation = 0; rotation < SECDED_CHECK_W; rotation++) begin
      columns[index] = SECDED_CHECK_W'({SECDED_WEIGHT_FIVE, SECDED_WEIGHT_FIVE}
          >> (SECDED_CHECK_W - rotation));
      index++;
    end
    return columns;
  endfunction

  localparam logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] SECDED_COLUMNS = secded_columns();

  // Row j selects the data bits that check bit j covers.
  function automatic logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] secded_rows();
    logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] rows;
    for (int unsigned row = 0; row < SECDED_CHECK_W; row++) begin
      for (int unsigned column = 0; column < SECDED_DATA_W; column++) begin
        rows[row][column] = SECDED_COLUMNS[column][row];
      end
    end
    return rows;
  endfunction

  localparam logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] SECDED_ROWS = secded_rows();

endpackage
