module dcf_tb_top
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS
) (
    input logic i_clk,
    input logic i_rst_n,

    // host
    input  logic          i_cmd_valid,
    output logic          o_cmd_ready,
    input  host_cmd_t     i_cmd,
    input  logic          i_handle_valid,
    output logic          o_handle_ready,
    input  write_handle_t i_handle,
    output logic          o_result_valid,
    input  logic          i_result_ready,
    output read_result_t  o_result,
    output logic          o_cpl_valid,
    input  logic          i_cpl_ready,
    output completion_t   o_cpl,
    output logic          o_buffer_valid,
    input  logic          i_buffer_ready,
    output buffer_msg_t   o_buffer,

    // dies
    output logic                         o_die_valid,
    output logic        [     DIE_W-1:0] o_die_id,
    output logic                         o_die_first,
    output logic                         o_die_last,
    output logic        [DIE_BEAT_W-1:0] o_die_beat,
    input  logic        [  MAX_DIES-1:0] i_die_ready,
    input  logic        [  MAX_DIES-1:0] i_die_idle,
    input  logic                         i_status_valid,
    output logic                         o_status_ready,
    input  die_status_t                  i_status,

    // dram
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [ AXI_LEN_W-1:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic o_irq,

    // free pool monitor
    input  logic          i_pool_watch,
    input  logic [SB_W:0] i_pool_reserve,
    output logic [  31:0] o_pool_below,
    output logic [SB_W:0] o_pool_min
);

  dcf_top #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_top (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (i_cmd_valid),
      .o_cmd_ready   (o_cmd_ready),
      .i_cmd         (i_cmd),
      .i_handle_valid(i_handle_valid),
      .o_handle_ready(o_handle_ready),
      .i_handle      (i_handle),
      .o_result_valid(o_result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (o_result),
      .o_cpl_valid   (o_cpl_valid),
      .i_cpl_ready   (i_cpl_ready),
      .o_cpl         (o_cpl),
      .o_buffer_valid(o_buffer_valid),
      .i_buffer_ready(i_buffer_ready),
      .o_buffer      (o_buffer),
      .o_die_valid   (o_die_valid),
      .o_die_id      (o_die_id),
      .o_die_first   (o_die_first),
      .o_die_last    (o_die_last),
      .o_die_beat    (o_die_beat),
      .i_die_ready   (i_die_ready),
      .i_die_idle    (i_die_idle),
      .i_status_valid(i_status_valid),
      .o_status_ready(o_status_ready),
      .i_status      (i_status),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_apb_psel    (apb_psel),
      .i_apb_penable (apb_penable),
      .i_apb_pwrite  (apb_pwrite),
      .i_apb_paddr   (apb_paddr),
      .i_apb_pwdata  (apb_pwdata),
      .i_apb_pstrb   (apb_pstrb),
      .i_apb_pprot   (apb_pprot),
      .o_apb_prdata  (apb_prdata),
      .o_apb_pready  (apb_pready),
      .o_apb_pslverr (apb_pslverr),
      .o_irq         (o_irq)
  );

  // free pool against the reserve, every cycle out of reset while the test watches
  logic [SB_W:0] pool_count;

  assign pool_count = (SB_W + 1)'(u_top.u_valid.o_pool_count);

  always_ff @(posedge i_clk) begin
    if (!i_pool_watch) begin
      o_pool_below <= '0;
      o_pool_min   <= '1;
    end else if (i_rst_n) begin
      if (pool_count < i_pool_reserve) o_pool_below <= o_pool_below + 32'd1;
      if (pool_count < o_pool_min) o_pool_min <= pool_count;
    end
  end

endmodule
