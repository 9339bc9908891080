`include "tb_dram.svh"

module tb_valid_tracker
  import dcf_pkg::*;
#(
    parameter int NUM_DIES = 4,
    parameter int NUM_PLANES = 4,
    parameter int NUM_SBS = 32,
    parameter int WORDS = 8,
    parameter int CHECKPOINT_ALLOWANCE = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [    DRAM_PAGE_W-1:0] bitmap_page,
    input  logic [             SB_W:0] reserve,
    input  logic                       mounted,
    input  logic [               15:0] epoch_closes,
    input  logic                       op_valid,
    output logic                       op_ready,
    input  logic                       op_clear,
    input  logic [          PPA_W-1:0] op_clear_ppa,
    input  logic                       op_set,
    input  logic [          PPA_W-1:0] op_set_ppa,
    input  logic                       victim_valid,
    output logic                       victim_ready,
    input  logic [          PPA_W-1:0] victim_ppa,
    input  logic                       pool_req_valid,
    output logic                       pool_req_ready,
    input  logic [       STREAM_W-1:0] pool_req_stream,
    input  logic                       pool_req_redrive,
    output logic                       pool_grant_valid,
    output logic [           SB_W-1:0] pool_grant_sb,
    output logic [             SB_W:0] pool_count,
    output logic                       pool_low,
    input  logic                       checkpoint_pool_valid,
    output logic                       checkpoint_pool_ready,
    output logic                       checkpoint_grant_valid,
    output logic                       no_superblock,
    input  logic                       closed_valid,
    output logic                       closed_ready,
    input  logic [           SB_W-1:0] closed_sb,
    input  logic                       update_valid,
    output logic                       update_ready,
    input  logic [                1:0] update_kind,
    input  logic [           SB_W-1:0] update_sb,
    input  logic [                2:0] update_state,
    input  logic [     SB_READERS-1:0] read_valid,
    output logic [     SB_READERS-1:0] read_ready,
    input  logic [SB_READERS*SB_W-1:0] read_sb,
    output logic [     SB_READERS-1:0] report_valid,
    output logic [           SB_W-1:0] report_sb,
    output logic [        COUNT_W-1:0] report_count,
    output logic [                2:0] report_state,
    output logic                       report_protected,
    output logic [SB_GENERATION_W-1:0] report_generation,
    output logic [  CLOSE_EPOCH_W-1:0] report_epoch,
    output logic                       event_valid,
    output logic [                2:0] event_kind,
    output logic [           SB_W-1:0] event_sb,
    output logic [        COUNT_W-1:0] event_count,
    output logic [        COUNT_W-1:0] event_previous_count,
    output logic [                2:0] event_state,
    output logic                       event_protected,
    output logic [  CLOSE_EPOCH_W-1:0] event_epoch,
    output logic [                2:0] event_previous_state,
    output logic                       event_previous_protected,
    output logic [  CLOSE_EPOCH_W-1:0] event_previous_epoch,
    output logic                       event_epoch_end,
    input  logic                       event_room,
    input  logic                       format_clear,
    input  logic                       format_valid,
    output logic                       format_ready,
    input  logic [           SB_W-1:0] format_sb,
    input  logic                       format_usable,
    input  logic [          SEQ_W-1:0] seq_next,
    input  logic [          SEQ_W-1:0] durable_seq,
    input  logic [               31:0] gate_timeout,
    output logic [           SB_W-1:0] gate_sb,
    input  logic                       gate_held,
    output logic                       gate_barrier_valid,
    input  logic                       gate_barrier_ready,
    output logic [          SEQ_W-1:0] gate_barrier_target,
    input  logic                       gate_barrier_done,
    output logic                       epoch_flip,
    input  logic                       epoch_drained,
    output logic [             SB_W:0] gated_count,
    output logic                       idle,
    output logic                       dram_error,
    `TB_AXI_PORTS
);

  localparam logic [2:0] VALID_CLIENT = DRAM_CLIENT_VALID;

  valid_op_t valid_op;
  sb_update_t update;
  sb_report_t report;
  sb_report_t sb_event;
  sb_op_t event_op;
  sb_info_t event_previous;
  dram_cmd_t ar;
  dram_cmd_t aw;
  dram_wbeat_t w;
  dram_rbeat_t r;
  dram_bresp_t b;

  assign valid_op.clear = op_clear;
  assign valid_op.clear_ppa = op_clear_ppa;
  assign valid_op.set = op_set;
  assign valid_op.set_ppa = op_set_ppa;
  assign update.kind = sb_update_e'(update_kind);
  assign update.sb = update_sb;
  assign update.state = sb_state_e'(update_state);

  dcf_valid_tracker #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS             (NUM_SBS),
      .WORDS               (WORDS),
      .CHECKPOINT_ALLOWANCE(CHECKPOINT_ALLOWANCE)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_bitmap_page        (bitmap_page),
      .i_reserve            (reserve),
      .i_mounted            (mounted),
      .i_epoch_closes       (epoch_closes),
      .i_valid_op_valid     (op_valid),
      .o_valid_op_ready     (op_ready),
      .i_valid_op           (valid_op),
      .i_replay_valid       (1'b0),
      .o_replay_ready       (),
      .i_replay             ('0),
      .i_rebuild_valid      (1'b0),
      .o_rebuild_ready      (),
      .i_rebuild            ('0),
      .i_victim_clear_valid (victim_valid),
      .o_victim_clear_ready (victim_ready),
      .i_victim_clear       (ppa_t'(victim_ppa)),
      .i_pool_req_valid     (pool_req_valid),
      .o_pool_req_ready     (pool_req_ready),
      .i_pool_req_stream    (stream_e'(pool_req_stream)),
      .i_pool_req_redrive   (pool_req_redrive),
      .o_gate_sb            (gate_sb),
      .i_gate_held          (gate_held),
      .o_pool_grant_valid   (pool_grant_valid),
      .o_pool_grant_sb      (pool_grant_sb),
      .o_pool_count         (pool_count),
      .o_pool_low           (pool_low),
      .i_checkpoint_pool_valid (checkpoint_pool_valid),
      .o_checkpoint_pool_ready (checkpoint_pool_ready),
      .o_checkpoint_grant_valid(checkpoint_grant_valid),
      .o_no_superblock      (no_superblock),
      .i_sb_closed_valid    (closed_valid),
      .o_sb_closed_ready    (closed_ready),
      .i_sb_closed_sb       (closed_sb),
      .i_sb_update_valid    (update_valid),
      .o_sb_update_ready    (update_ready),
      .i_sb_update          (update),
      .i_sb_read_valid      (read_valid),
      .o_sb_read_ready      (read_ready),
      .i_sb_read_sb         (read_sb),
      .o_sb_report_valid    (report_valid),
      .o_sb_report          (report),
      .o_sb_event_valid     (event_valid),
      .o_sb_event_op        (event_op),
      .o_sb_event_previous  (event_previous),
      .o_sb_event           (sb_event),
      .o_sb_event_epoch_end (event_epoch_end),
      .i_sb_event_room      (event_room),
      .i_format_clear       (format_clear),
      .i_format_valid       (format_valid),
      .o_format_ready       (format_ready),
      .i_format_sb          (format_sb),
      .i_format_usable      (format_usable),
      .i_seq_next           (seq_next),
      .i_durable_seq        (durable_seq),
      .i_gate_timeout       (gate_timeout),
      .o_gate_barrier_valid (gate_barrier_valid),
      .i_gate_barrier_ready (gate_barrier_ready),
      .o_gate_barrier_target(gate_barrier_target),
      .i_gate_barrier_done  (gate_barrier_done),
      .o_epoch_flip         (epoch_flip),
      .i_epoch_drained      (epoch_drained),
      .o_gated_count        (gated_count),
      .o_dram_ar_valid      (axi_arvalid),
      .i_dram_ar_ready      (axi_arready),
      .o_dram_ar            (ar),
      .i_dram_r_valid       (axi_rvalid),
      .o_dram_r_ready       (axi_rready),
      .i_dram_r             (r),
      .o_dram_aw_valid      (axi_awvalid),
      .i_dram_aw_ready      (axi_awready),
      .o_dram_aw            (aw),
      .o_dram_w_valid       (axi_wvalid),
      .i_dram_w_ready       (axi_wready),
      .o_dram_w             (w),
      .i_dram_b_valid       (axi_bvalid),
      .o_dram_b_ready       (axi_bready),
      .i_dram_b             (b),
      .i_drain_sb           ('0),
      .o_drain_busy         (),
      .o_idle               (idle),
      .o_dram_error         (dram_error)
  );

  assign report_sb = report.sb;
  assign report_count = report.info.count;
  assign report_state = report.info.state;
  assign report_protected = report.info.is_protected;
  assign report_generation = report.info.generation;
  assign report_epoch = report.info.close_epoch;
  assign event_kind = event_op.kind;
  assign event_sb = sb_event.sb;
  assign event_count = sb_event.info.count;
  assign event_previous_count = event_previous.count;
  assign event_state = sb_event.info.state;
  assign event_protected = sb_event.info.is_protected;
  assign event_epoch = sb_event.info.close_epoch;
  assign event_previous_state = event_previous.state;
  assign event_previous_protected = event_previous.is_protected;
  assign event_previous_epoch = event_previous.close_epoch;

  // AXI fields the DRAM port would add
  assign axi_arid = {1'b1, VALID_CLIENT, ar.tag[DRAM_SUB_W-1:0]};
  assign axi_araddr = ar.addr;
  assign axi_arlen = ar.len;
  assign axi_arsize = AXI_SIZE_16;
  assign axi_arburst = AXI_BURST_INCR;
  assign axi_awid = {1'b1, VALID_CLIENT, aw.tag[DRAM_SUB_W-1:0]};
  assign axi_awaddr = aw.addr;
  assign axi_awlen = aw.len;
  assign axi_awsize = AXI_SIZE_16;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_wdata = w.data;
  assign axi_wstrb = w.strb;
  assign axi_wlast = w.last;
  assign r.tag = DRAM_TAG_W'(axi_rid[DRAM_SUB_W-1:0]);
  assign r.data = axi_rdata;
  assign r.resp = axi_rresp;
  assign r.last = axi_rlast;
  assign b.tag = DRAM_TAG_W'(axi_bid[DRAM_SUB_W-1:0]);
  assign b.resp = axi_bresp;

endmodule
