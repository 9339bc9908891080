module dcf_secded_dec
  import dcf_secded_pkg::*;
(
    input  logic          [SECDED_CODE_WIDTH-1:0] i_code,
    output logic          [SECDED_DATA_WIDTH-1:0] o_data,
    output secded_check_t                         o_syndrome,
    output logic                                  o_single,
    output logic                                  o_double
);

  logic          [SECDED_DATA_WIDTH-1:0] data;
  secded_check_t                         check;
  secded_check_t                         syndrome;
  logic          [SECDED_DATA_WIDTH-1:0] data_flip;
  logic                                  check_hit;

  assign data  = i_code[SECDED_DATA_WIDTH-1:0];
  assign check = i_code[SECDED_CODE_WIDTH-1:SECDED_DATA_WIDTH];

  // syndrome
  always_comb begin
    for (int row = 0; row < SECDED_CHECK_WIDTH; row++) begin
      syndrome[row] = check[row] ^ (^(data & SECDED_ROW_MASK[row]));
    end
  end

  // error location
  always_comb begin
    for (int bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
      data_flip[bit_index] = (syndrome == SECDED_COLUMN[bit_index]);
    end
  end

  always_comb begin
    check_hit = 1'b0;
    for (int row = 0; row < SECDED_CHECK_WIDTH; row++) begin
      check_hit |= (syndrome == secded_check_t'(1 << row));
    end
  end

  // An odd syndrome that matches no column comes from three or more flips, so it is
  // reported as uncorrectable rather than as a single error.
  assign o_data = data ^ data_flip;
  assign o_syndrome = syndrome;
  assign o_single = (|data_flip) | check_hit;
  assign o_double = (syndrome != '0) && !o_single;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_code)) begin
      assert (!(o_single && o_double))
      else $error("single and double error flagged together");
      assert ($onehot0(data_flip))
      else $error("more than one data bit corrected");
      assert (!o_single || ^syndrome)
      else $error("correction on an even syndrome");
    end
  end
`endif

endmodule
