package dcf_secded_pkg;

  localparam int SECDED_DATA_WIDTH = 32;
  localparam int SECDED_CHECK_WIDTH = 7;
  localparam int SECDED_CODE_WIDTH = SECDED_DATA_WIDTH + SECDED_CHECK_WIDTH;

  typedef logic [SECDED_CHECK_WIDTH-1:0] secded_check_t;

  // Hsiao columns of the data bits, the first 32 weight-3 values in increasing order.
  // Check bit r sits at code bit 32 + r and has the weight-1 column (1 << r).
  localparam secded_check_t SECDED_COLUMN[SECDED_DATA_WIDTH] = '{
      7'h07,
      7'h0b,
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62
  };

  typedef logic [SECDED_CHECK_WIDTH-1:0][SECDED_DATA_WIDTH-1:0] secded_row_mask_t;

  function automatic secded_row_mask_t secded_row_masks();
    secded_row_mask_t masks;
    for (int row = 0; row < SECDED_CHECK_WIDTH; row++) begin
      for (int bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
        masks[row][bit_index] = SECDED_COLUMN[bit_index][row];
      end
    end
    return masks;
  endfunction

  // data bits that feed each check bit
  localparam secded_row_mask_t SECDED_ROW_MASK = secded_row_masks();

endpackage
