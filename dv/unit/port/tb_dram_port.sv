`include "tb_dram.svh"

module tb_dram_port
  import dcf_pkg::*;
#(
    parameter int READS_TRACKED  = 64,
    parameter int WRITES_TRACKED = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic        [      DRAM_PORTS-1:0] ar_valid,
    output logic        [      DRAM_PORTS-1:0] ar_ready,
    input  dram_cmd_t   [      DRAM_PORTS-1:0] ar,
    input  logic        [DRAM_WRITE_PORTS-1:0] aw_valid,
    output logic        [DRAM_WRITE_PORTS-1:0] aw_ready,
    input  dram_cmd_t   [DRAM_WRITE_PORTS-1:0] aw,
    input  logic        [DRAM_WRITE_PORTS-1:0] w_valid,
    output logic        [DRAM_WRITE_PORTS-1:0] w_ready,
    input  dram_wbeat_t [DRAM_WRITE_PORTS-1:0] w,
    output logic        [      DRAM_PORTS-1:0] r_valid,
    input  logic        [      DRAM_PORTS-1:0] r_ready,
    output dram_rbeat_t                        r,
    output logic        [DRAM_WRITE_PORTS-1:0] b_valid,
    input  logic        [DRAM_WRITE_PORTS-1:0] b_ready,
    output dram_bresp_t                        b,
    output logic                               read_error_valid,
    output logic                               read_error_write,
    output logic        [        AXI_ID_W-1:0] read_error_id,
    output logic        [      AXI_ADDR_W-1:0] read_error_addr,
    output logic                               write_error_valid,
    output logic                               write_error_write,
    output logic        [        AXI_ID_W-1:0] write_error_id,
    output logic        [      AXI_ADDR_W-1:0] write_error_addr,
    `TB_AXI_PORTS
);

  dram_error_t read_error;
  dram_error_t write_error;

  assign read_error_write  = read_error.write;
  assign read_error_id     = read_error.id;
  assign read_error_addr   = read_error.addr;
  assign write_error_write = write_error.write;
  assign write_error_id    = write_error.id;
  assign write_error_addr  = write_error.addr;

  dcf_dram_port #(
      .READS_TRACKED (READS_TRACKED),
      .WRITES_TRACKED(WRITES_TRACKED)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_ar_valid         (ar_valid),
      .o_ar_ready         (ar_ready),
      .i_ar               (ar),
      .i_aw_valid         (aw_valid),
      .o_aw_ready         (aw_ready),
      .i_aw               (aw),
      .i_w_valid          (w_valid),
      .o_w_ready          (w_ready),
      .i_w                (w),
      .o_r_valid          (r_valid),
      .i_r_ready          (r_ready),
      .o_r                (r),
      .o_b_valid          (b_valid),
      .i_b_ready          (b_ready),
      .o_b                (b),
      .o_read_error_valid (read_error_valid),
      .o_read_error       (read_error),
      .o_write_error_valid(write_error_valid),
      .o_write_error      (write_error),
      .o_axi_awid         (axi_awid),
      .o_axi_awaddr       (axi_awaddr),
      .o_axi_awlen        (axi_awlen),
      .o_axi_awsize       (axi_awsize),
      .o_axi_awburst      (axi_awburst),
      .o_axi_awvalid      (axi_awvalid),
      .i_axi_awready      (axi_awready),
      .o_axi_wdata        (axi_wdata),
      .o_axi_wstrb        (axi_wstrb),
      .o_axi_wlast        (axi_wlast),
      .o_axi_wvalid       (axi_wvalid),
      .i_axi_wready       (axi_wready),
      .i_axi_bid          (axi_bid),
      .i_axi_bresp        (axi_bresp),
      .i_axi_bvalid       (axi_bvalid),
      .o_axi_bready       (axi_bready),
      .o_axi_arid         (axi_arid),
      .o_axi_araddr       (axi_araddr),
      .o_axi_arlen        (axi_arlen),
      .o_axi_arsize       (axi_arsize),
      .o_axi_arburst      (axi_arburst),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (axi_arready),
      .i_axi_rid          (axi_rid),
      .i_axi_rdata        (axi_rdata),
      .i_axi_rresp        (axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_axi_rvalid       (axi_rvalid),
      .o_axi_rready       (axi_rready)
  );

endmodule
