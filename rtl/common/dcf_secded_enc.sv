module dcf_secded_enc
  import dcf_secded_pkg::*;
(
    input  logic [SECDED_DATA_WIDTH-1:0] i_data,
    output logic [SECDED_CODE_WIDTH-1:0] o_code
);

  secded_check_t check;

  always_comb begin
    for (int row = 0; row < SECDED_CHECK_WIDTH; row++) begin
      check[row] = ^(i_data & SECDED_ROW_MASK[row]);
    end
  end

  assign o_code = {check, i_data};

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_data)) begin
      assert ($countones(check) % 2 == $countones(i_data) % 2)
      else $error("check parity does not follow data parity");
    end
  end
`endif

endmodule
