module tb_dcf_secded (
    input  logic [31:0] i_data,
    input  logic [38:0] i_flip,
    output logic [38:0] o_code,
    output logic [31:0] o_data,
    output logic [ 6:0] o_syndrome,
    output logic        o_single,
    output logic        o_double
);

  dcf_secded_enc u_enc (
      .i_data(i_data),
      .o_code(o_code)
  );

  dcf_secded_dec u_dec (
      .i_code    (o_code ^ i_flip),
      .o_data    (o_data),
      .o_syndrome(o_syndrome),
      .o_single  (o_single),
      .o_double  (o_double)
  );

endmodule
