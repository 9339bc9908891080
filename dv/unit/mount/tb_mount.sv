`include "tb_dram.svh"

module tb_mount
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = 4,
    parameter int NUM_PLANES = 2,
    parameter int NUM_SBS    = 16,
    parameter int NUM_WLS    = 8,
    parameter int NUM_LBAS   = 100000
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic                                        ar_hold,
    input  logic [                     DRAM_PAGE_W-1:0] map_page,
    input  logic [                     DRAM_PAGE_W-1:0] bitmap_page,
    input  logic [                     DRAM_PAGE_W-1:0] bad_block_page,
    input  logic [                     DRAM_PAGE_W-1:0] read_count_page,
    input  logic [                     DRAM_PAGE_W-1:0] sort_page,
    input  logic [                     DRAM_PAGE_W-1:0] sort_size,
    input  logic [                     DRAM_PAGE_W-1:0] scratch_page,
    output logic                                        busy,
    output logic                                        mounted,
    output logic                                        done,
    output logic                                        fail,
    output logic [                                 3:0] fail_cause,
    output logic                                        summary_lost,
    output logic                                        die_valid,
    input  logic                                        die_ready,
    output logic [                           DIE_W-1:0] die_id,
    output logic                                        die_first,
    output logic                                        die_last,
    output logic [                      DIE_BEAT_W-1:0] die_data,
    input  logic [                        MAX_DIES-1:0] die_ready_bits,
    input  logic [                        MAX_DIES-1:0] die_open,
    input  logic                                        status_valid,
    output logic                                        status_ready,
    input  logic [             $bits(die_status_t)-1:0] status,
    output logic                                        pad_fail_valid,
    output logic [             $bits(media_fail_t)-1:0] pad_fail,
    output logic                                        cursor_load,
    output logic [            $bits(root_cursor_t)-1:0] cursor,
    output logic                                        committed_load,
    output logic [        $bits(checkpoint_info_t)-1:0] committed,
    output logic                                        replay_valid,
    input  logic                                        replay_ready,
    output logic [               $bits(valid_op_t)-1:0] replay,
    output logic                                        seq_load,
    output logic [                           SEQ_W-1:0] seq_start,
    output logic                                        resume_load,
    output logic [$bits(resume_position_t)*STREAMS-1:0] resume,
    output logic                                        mount_root_valid,
    output logic                                        mount_checkpoint_valid,
    output logic [  $bits(root_position_t)*STREAMS-1:0] mount_positions,
    input  logic                                        mount_root_ready,
    input  logic                                        root_done,
    input  logic                                        root_fail,
    input  logic                                        no_superblock,
    output logic                                        rebuild_valid,
    input  logic                                        rebuild_ready,
    output logic [              $bits(sb_report_t)-1:0] rebuild,
    `TB_AXI_PORTS
);

  localparam int MOUNT_PORT = 1 + int'(DRAM_CLIENT_MOUNT);

  logic hold_r = 1'b1;
  logic unit_rst_n;

  `TB_DRAM_CLIENTS
  logic                          mount_ar_valid;
  logic                          port_stalled_r;
  logic                          ar_block;
  dram_cmd_t                     mount_ar;
  logic                          mount_r_ready;
  logic                          mount_aw_valid;
  dram_cmd_t                     mount_aw;
  logic                          mount_w_valid;
  dram_wbeat_t                   mount_w;
  logic                          mount_b_ready;

  regs_config_t                  config_bits;
  die_beat_t                     beat;
  fatal_cause_e                  cause;
  logic         [AXI_RESP_W-1:0] bresp;
  logic         [AXI_RESP_W-1:0] rresp;

  // With random initial state the simulator can see a clock edge at time zero, before the test
  // drives reset, so the units are held in reset for that edge.
  always_ff @(posedge clk) begin
    hold_r <= 1'b0;
  end

  assign unit_rst_n = rst_n && !hold_r;

  always_comb begin
    config_bits = '0;
    config_bits.map_base = map_page;
    config_bits.bitmap_base = bitmap_page;
    config_bits.bad_block_base = bad_block_page;
    config_bits.read_count_base = read_count_page;
    config_bits.sort_base = sort_page;
    config_bits.sort_size = sort_size;
    config_bits.scratch_base = scratch_page;
  end

  // The mount sequencer is the only client, so ar_hold stands in for the other clients winning the
  // read address arbitration. It never starts while the port holds a request it has not taken, so
  // the port still sees a stable request.
  always_ff @(posedge clk) begin
    port_stalled_r <= unit_rst_n && ar_valid[MOUNT_PORT] && !ar_ready[MOUNT_PORT];
  end

  assign ar_block = ar_hold && !port_stalled_r;

  always_comb begin
    ar_valid = '0;
    ar = '0;
    aw_valid = '0;
    aw = '0;
    w_valid = '0;
    w = '0;
    r_ready = '0;
    b_ready = '0;
    ar_valid[MOUNT_PORT] = mount_ar_valid && !ar_block;
    ar[MOUNT_PORT] = mount_ar;
    r_ready[MOUNT_PORT] = mount_r_ready;
    aw_valid[MOUNT_PORT] = mount_aw_valid;
    aw[MOUNT_PORT] = mount_aw;
    w_valid[MOUNT_PORT] = mount_w_valid;
    w[MOUNT_PORT] = mount_w;
    b_ready[MOUNT_PORT] = mount_b_ready;
  end

  dcf_mount #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_dut (
      .i_clk                   (clk),
      .i_rst_n                 (unit_rst_n),
      .i_start                 (start),
      .i_config                (config_bits),
      .o_busy                  (busy),
      .o_mounted               (mounted),
      .o_done                  (done),
      .o_fail                  (fail),
      .o_fail_cause            (cause),
      .o_summary_lost          (summary_lost),
      .o_die_valid             (die_valid),
      .i_die_ready             (die_ready),
      .o_die                   (beat),
      .i_die_ready_bits        (die_ready_bits),
      .i_die_open              (die_open),
      .i_status_valid          (status_valid),
      .o_status_ready          (status_ready),
      .i_status                (die_status_t'(status)),
      .o_pad_fail_valid        (pad_fail_valid),
      .o_pad_fail              (pad_fail),
      .o_dram_ar_valid         (mount_ar_valid),
      .i_dram_ar_ready         (ar_ready[MOUNT_PORT] && !ar_block),
      .o_dram_ar               (mount_ar),
      .i_dram_r_valid          (r_valid[MOUNT_PORT]),
      .o_dram_r_ready          (mount_r_ready),
      .i_dram_r                (r),
      .o_dram_aw_valid         (mount_aw_valid),
      .i_dram_aw_ready         (aw_ready[MOUNT_PORT]),
      .o_dram_aw               (mount_aw),
      .o_dram_w_valid          (mount_w_valid),
      .i_dram_w_ready          (w_ready[MOUNT_PORT]),
      .o_dram_w                (mount_w),
      .i_dram_b_valid          (b_valid[MOUNT_PORT]),
      .o_dram_b_ready          (mount_b_ready),
      .i_dram_b                (b),
      .o_dram_error_valid      (),
      .o_dram_error            (),
      .o_cursor_load           (cursor_load),
      .o_cursor                (cursor),
      .o_committed_load        (committed_load),
      .o_committed             (committed),
      .o_replay_valid          (replay_valid),
      .i_replay_ready          (replay_ready),
      .i_tracker_idle          (1'b1),
      .o_replay                (replay),
      .o_seq_load              (seq_load),
      .o_seq_start             (seq_start),
      .o_resume_load           (resume_load),
      .o_resume                (resume),
      .o_mount_root_valid      (mount_root_valid),
      .o_mount_checkpoint_valid(mount_checkpoint_valid),
      .o_mount_positions       (mount_positions),
      .i_mount_root_ready      (mount_root_ready),
      .i_root_done             (root_done),
      .i_root_fail             (root_fail),
      .i_no_superblock         (no_superblock),
      .o_rebuild_valid         (rebuild_valid),
      .i_rebuild_ready         (rebuild_ready),
      .o_rebuild               (rebuild)
  );

  assign fail_cause = cause;
  assign die_id = beat.die;
  assign die_first = beat.first;
  assign die_last = beat.last;
  assign die_data = beat.data;
  assign bresp = axi_bresp;
  assign rresp = axi_rresp;

  `TB_DRAM_PORT(unit_rst_n, bresp, rresp)

endmodule
