// SECDED check bits for a row of words, one Hsiao code word each.
module lam_secded_enc
  import lam_secded_pkg::*;
#(
    parameter int unsigned WORDS  = 1,
    parameter int unsigned WORD_W = SECDED_DATA_W
) (
    input  logic [WORDS-1:0][        WORD_W-1:0] data,
    output logic [WORDS-1:0][SECDED_CHECK_W-1:0] check
);

  // PARAMETER CHECK
  if ((WORD_W == 0) || (WORD_W > SECDED_DATA_W)) begin : gen_width_check
    $error("lam_secded_enc takes words of 1 to %0d bits", SECDED_DATA_W);
  end

  // CHECK BITS
  for (genvar word = 0; word < WORDS; word++) begin : gen_word
    for (genvar row = 0; row < SECDED_CHECK_W; row++) begin : gen_row
      assign check[word][row] = ^(data[word] & SECDED_ROWS[row][WORD_W-1:0]);
    end
  end

endmodule
