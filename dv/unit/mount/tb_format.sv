`include "tb_dram.svh"

module tb_format
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = 12,
    parameter int NUM_PLANES = 3,
    parameter int NUM_SBS    = 16,
    parameter int NUM_WLS    = 4,
    parameter int NUM_LBAS   = 1001,
    parameter int BURSTS     = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   precleared,
    input  logic [DRAM_PAGE_W-1:0] map_page,
    input  logic [DRAM_PAGE_W-1:0] bitmap_page,
    input  logic [DRAM_PAGE_W-1:0] read_count_page,
    input  logic [DRAM_PAGE_W-1:0] bad_block_page,
    output logic                   busy,
    output logic                   done,
    output logic                   fail,
    output logic [            3:0] fail_cause,
    input  logic                   tracker_idle,
    output logic                   tracker_clear,
    output logic                   tracker_valid,
    input  logic                   tracker_ready,
    output logic [       SB_W-1:0] tracker_sb,
    output logic                   tracker_usable,
    output logic                   alloc_start,
    output logic                   seq_load,
    output logic [      SEQ_W-1:0] seq_start,
    output logic                   dram_error_valid,
    output logic                   dram_error_write,
    output logic [   AXI_ID_W-1:0] dram_error_id,
    output logic [ AXI_ADDR_W-1:0] dram_error_addr,
    input  logic [           15:0] error_at,
    input  logic [           15:0] read_error_at,
    `TB_AXI_PORTS
);

  localparam int FORMAT_PORT = 1 + int'(DRAM_CLIENT_MOUNT);

  logic                                hold_r = 1'b1;
  logic                                unit_rst_n;

  `TB_DRAM_CLIENTS
  fatal_cause_e                        cause;
  dram_error_t                         dram_error;
  logic                                format_aw_valid;
  dram_cmd_t                           format_aw;
  logic                                format_w_valid;
  dram_wbeat_t                         format_w;
  logic                                format_b_ready;
  logic                                format_ar_valid;
  dram_cmd_t                           format_ar;
  logic                                format_r_ready;
  logic         [                15:0] responses_r;
  logic         [      AXI_RESP_W-1:0] bresp;
  logic         [                15:0] read_beats_r;
  logic         [      AXI_RESP_W-1:0] rresp;

  // With random initial state the simulator can see a clock edge at time zero, before the test
  // drives reset, so the units are held in reset for that edge.
  always_ff @(posedge clk) begin
    hold_r <= 1'b0;
  end

  assign unit_rst_n = rst_n && !hold_r;

  // the format engine is the only client
  always_comb begin
    ar_valid = '0;
    ar = '0;
    aw_valid = '0;
    aw = '0;
    w_valid = '0;
    w = '0;
    r_ready = '0;
    b_ready = '0;
    aw_valid[FORMAT_PORT] = format_aw_valid;
    aw[FORMAT_PORT] = format_aw;
    w_valid[FORMAT_PORT] = format_w_valid;
    w[FORMAT_PORT] = format_w;
    b_ready[FORMAT_PORT] = format_b_ready;
    ar_valid[FORMAT_PORT] = format_ar_valid;
    ar[FORMAT_PORT] = format_ar;
    r_ready[FORMAT_PORT] = format_r_ready;
  end

  dcf_format #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS),
      .BURSTS    (BURSTS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (unit_rst_n),
      .i_start           (start),
      .i_precleared      (precleared),
      .i_map_page        (map_page),
      .i_bitmap_page     (bitmap_page),
      .i_read_count_page (read_count_page),
      .i_bad_block_page  (bad_block_page),
      .o_busy            (busy),
      .o_done            (done),
      .o_fail            (fail),
      .o_fail_cause      (cause),
      .i_tracker_idle    (tracker_idle),
      .o_tracker_clear   (tracker_clear),
      .o_tracker_valid   (tracker_valid),
      .i_tracker_ready   (tracker_ready),
      .o_tracker_sb      (tracker_sb),
      .o_tracker_usable  (tracker_usable),
      .o_alloc_start     (alloc_start),
      .o_seq_load        (seq_load),
      .o_seq_start       (seq_start),
      .o_dram_ar_valid   (format_ar_valid),
      .i_dram_ar_ready   (ar_ready[FORMAT_PORT]),
      .o_dram_ar         (format_ar),
      .i_dram_r_valid    (r_valid[FORMAT_PORT]),
      .o_dram_r_ready    (format_r_ready),
      .i_dram_r          (r),
      .o_dram_aw_valid   (format_aw_valid),
      .i_dram_aw_ready   (aw_ready[FORMAT_PORT]),
      .o_dram_aw         (format_aw),
      .o_dram_w_valid    (format_w_valid),
      .i_dram_w_ready    (w_ready[FORMAT_PORT]),
      .o_dram_w          (format_w),
      .i_dram_b_valid    (b_valid[FORMAT_PORT]),
      .o_dram_b_ready    (format_b_ready),
      .i_dram_b          (b),
      .o_dram_error_valid(dram_error_valid),
      .o_dram_error      (dram_error)
  );

  assign fail_cause = cause;
  assign dram_error_write = dram_error.write;
  assign dram_error_id = dram_error.id;
  assign dram_error_addr = dram_error.addr;

  // error response on write response number error_at, counted from 1 after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      responses_r <= '0;
    end else if (axi_bvalid && axi_bready) begin
      responses_r <= responses_r + 1'b1;
    end
  end

  assign bresp = (responses_r + 1'b1 == error_at) ? 2'b10 : axi_bresp;

  // error response on read beat number read_error_at, counted from 1 after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats_r <= '0;
    end else if (axi_rvalid && axi_rready) begin
      read_beats_r <= read_beats_r + 1'b1;
    end
  end

  assign rresp = (read_beats_r + 1'b1 == read_error_at) ? 2'b10 : axi_rresp;

  `TB_DRAM_PORT(unit_rst_n, bresp, rresp)

endmodule
