module dcf_health_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 512
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  /* verilator lint_off PINCONNECTEMPTY */
  // the retire queue needs no fill level
  dcf_ram_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
