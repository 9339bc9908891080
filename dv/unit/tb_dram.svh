`ifndef TB_DRAM_SVH
`define TB_DRAM_SVH

// AXI manager ports of a unit testbench, ending its port list
`define TB_AXI_PORTS \
    output logic [  AXI_ID_W-1:0] axi_awid, \
    output logic [AXI_ADDR_W-1:0] axi_awaddr, \
    output logic [ AXI_LEN_W-1:0] axi_awlen, \
    output logic [           2:0] axi_awsize, \
    output logic [           1:0] axi_awburst, \
    output logic                  axi_awvalid, \
    input  logic                  axi_awready, \
    output logic [AXI_DATA_W-1:0] axi_wdata, \
    output logic [AXI_STRB_W-1:0] axi_wstrb, \
    output logic                  axi_wlast, \
    output logic                  axi_wvalid, \
    input  logic                  axi_wready, \
    input  logic [  AXI_ID_W-1:0] axi_bid, \
    input  logic [AXI_RESP_W-1:0] axi_bresp, \
    input  logic                  axi_bvalid, \
    output logic                  axi_bready, \
    output logic [  AXI_ID_W-1:0] axi_arid, \
    output logic [AXI_ADDR_W-1:0] axi_araddr, \
    output logic [ AXI_LEN_W-1:0] axi_arlen, \
    output logic [           2:0] axi_arsize, \
    output logic [           1:0] axi_arburst, \
    output logic                  axi_arvalid, \
    input  logic                  axi_arready, \
    input  logic [  AXI_ID_W-1:0] axi_rid, \
    input  logic [AXI_DATA_W-1:0] axi_rdata, \
    input  logic [AXI_RESP_W-1:0] axi_rresp, \
    input  logic                  axi_rlast, \
    input  logic                  axi_rvalid, \
    output logic                  axi_rready

// client arrays between a unit testbench and its DRAM port
`define TB_DRAM_CLIENTS \
  logic        [      DRAM_PORTS-1:0] ar_valid; \
  logic        [      DRAM_PORTS-1:0] ar_ready; \
  dram_cmd_t   [      DRAM_PORTS-1:0] ar; \
  logic        [DRAM_WRITE_PORTS-1:0] aw_valid; \
  logic        [DRAM_WRITE_PORTS-1:0] aw_ready; \
  dram_cmd_t   [DRAM_WRITE_PORTS-1:0] aw; \
  logic        [DRAM_WRITE_PORTS-1:0] w_valid; \
  logic        [DRAM_WRITE_PORTS-1:0] w_ready; \
  dram_wbeat_t [DRAM_WRITE_PORTS-1:0] w; \
  logic        [      DRAM_PORTS-1:0] r_valid; \
  logic        [      DRAM_PORTS-1:0] r_ready; \
  dram_rbeat_t                        r; \
  logic        [DRAM_WRITE_PORTS-1:0] b_valid; \
  logic        [DRAM_WRITE_PORTS-1:0] b_ready; \
  dram_bresp_t                        b;

// DRAM port between the client arrays and the AXI ports, with the response codes it sees given
// apart so that a testbench can inject errors, and its error reports left open
`define TB_DRAM_PORT(RESET, BRESP, RRESP) \
  dcf_dram_port u_dram_port ( \
      .i_clk              (clk), \
      .i_rst_n            (RESET), \
      .i_ar_valid         (ar_valid), \
      .o_ar_ready         (ar_ready), \
      .i_ar               (ar), \
      .i_aw_valid         (aw_valid), \
      .o_aw_ready         (aw_ready), \
      .i_aw               (aw), \
      .i_w_valid          (w_valid), \
      .o_w_ready          (w_ready), \
      .i_w                (w), \
      .o_r_valid          (r_valid), \
      .i_r_ready          (r_ready), \
      .o_r                (r), \
      .o_b_valid          (b_valid), \
      .i_b_ready          (b_ready), \
      .o_b                (b), \
      .o_read_error_valid (), \
      .o_read_error       (), \
      .o_write_error_valid(), \
      .o_write_error      (), \
      .o_axi_awid         (axi_awid), \
      .o_axi_awaddr       (axi_awaddr), \
      .o_axi_awlen        (axi_awlen), \
      .o_axi_awsize       (axi_awsize), \
      .o_axi_awburst      (axi_awburst), \
      .o_axi_awvalid      (axi_awvalid), \
      .i_axi_awready      (axi_awready), \
      .o_axi_wdata        (axi_wdata), \
      .o_axi_wstrb        (axi_wstrb), \
      .o_axi_wlast        (axi_wlast), \
      .o_axi_wvalid       (axi_wvalid), \
      .i_axi_wready       (axi_wready), \
      .i_axi_bid          (axi_bid), \
      .i_axi_bresp        (BRESP), \
      .i_axi_bvalid       (axi_bvalid), \
      .o_axi_bready       (axi_bready), \
      .o_axi_arid         (axi_arid), \
      .o_axi_araddr       (axi_araddr), \
      .o_axi_arlen        (axi_arlen), \
      .o_axi_arsize       (axi_arsize), \
      .o_axi_arburst      (axi_arburst), \
      .o_axi_arvalid      (axi_arvalid), \
      .i_axi_arready      (axi_arready), \
      .i_axi_rid          (axi_rid), \
      .i_axi_rdata        (axi_rdata), \
      .i_axi_rresp        (RRESP), \
      .i_axi_rlast        (axi_rlast), \
      .i_axi_rvalid       (axi_rvalid), \
      .o_axi_rready       (axi_rready) \
  );

`endif
