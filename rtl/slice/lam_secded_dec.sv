// SECDED check and single-bit correction for a row of words, one Hsiao code word each.
module lam_secded_dec
  import lam_secded_pkg::*;
#(
    parameter int unsigned WORDS  = 1,
    parameter int unsigned WORD_W = SECDED_DATA_W
) (
    input  logic [WORDS-1:0][        WORD_W-1:0] data,
    input  logic [WORDS-1:0][SECDED_CHECK_W-1:0] check,
    output logic [WORDS-1:0][        WORD_W-1:0] corrected_data,
    output logic [WORDS-1:0]                     corrected,       // one bit was wrong
    output logic [WORDS-1:0]                     uncorrectable
);

  // PARAMETER CHECK
  if ((WORD_W == 0) || (WORD_W > SECDED_DATA_W)) begin : gen_width_check
    $error("lam_secded_dec takes words of 1 to %0d bits", SECDED_DATA_W);
  end

  for (genvar word = 0; word < WORDS; word++) begin : gen_word
    logic [SECDED_CHECK_W-1:0] syndrome;
    logic [        WORD_W-1:0] data_flip;
    logic [SECDED_CHECK_W-1:0] check_flip;

    // SYNDROME
    for (genvar row = 0; row < SECDED_CHECK_W; row++) begin : gen_row
      assign syndrome[row]   = check[word][row] ^ ^(data[word] & SECDED_ROWS[row][WORD_W-1:0]);
      assign check_flip[row] = (syndrome == SECDED_CHECK_W'(1 << row));
    end

    // CORRECTION
    for (genvar column = 0; column < WORD_W; column++) begin : gen_column
      assign data_flip[column] = (syndrome == SECDED_COLUMNS[column]);
    end

    // Every column has odd weight, so a double error leaves an even syndrome
    // that matches none. An odd syndrome that matches none comes from three
    // or more flipped bits, or from a column that a shortened word omits.
    assign corrected_data[word] = data[word] ^ data_flip;
    assign corrected[word] = |{data_flip, check_flip};
    assign uncorrectable[word] = (syndrome != '0) && !corrected[word];
  end

endmodule
