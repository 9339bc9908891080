`include "tb_dram.svh"

module tb_checkpoint
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = 4,
    parameter int NUM_PLANES = 2,
    parameter int NUM_SBS    = 16,
    parameter int NUM_WLS    = 4,
    parameter int NUM_LBAS   = 4096
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [                   DRAM_PAGE_W-1:0] map_page,
    input  logic [                   DRAM_PAGE_W-1:0] bitmap_page,
    input  logic [                   DRAM_PAGE_W-1:0] bad_block_page,
    input  logic [                   DRAM_PAGE_W-1:0] read_count_page,
    input  logic [                   DRAM_PAGE_W-1:0] scratch_page,
    input  logic [                              15:0] checkpoint_opens,
    input  logic                                      enable,
    input  logic                                      request,
    input  logic                                      gc_request,
    input  logic                                      stream_open,
    input  logic                                      span_ok,
    input  logic                                      gc_active,
    input  logic                                      no_victim,
    input  logic [                         SEQ_W-1:0] seq_next,
    input  logic [                  STREAMS*SB_W-1:0] stream_sb,
    input  logic [         STREAMS*MEMBER_MASK_W-1:0] stream_members,
    input  logic                                      dwl_open_valid,
    input  logic [                  $bits(dwl_t)-1:0] dwl_open,
    input  logic                                      dwl_done_valid,
    input  logic [             $bits(dwl_done_t)-1:0] dwl_done,
    output logic                                      clean_start,
    input  logic                                      clean_done,
    input  logic                                      writeback_fail,
    input  logic                                      tracker_idle,
    output logic                                      table_read_valid,
    input  logic                                      table_read_ready,
    output logic [                          SB_W-1:0] table_read_sb,
    input  logic                                      table_report_valid,
    input  logic [            $bits(sb_report_t)-1:0] table_report,
    output logic                                      pool_req_valid,
    input  logic                                      pool_req_ready,
    input  logic                                      pool_grant_valid,
    input  logic [                          SB_W-1:0] pool_grant_sb,
    output logic                                      sb_update_valid,
    input  logic                                      sb_update_ready,
    output logic [            $bits(sb_update_t)-1:0] sb_update,
    input  logic                                      sb_event_valid,
    input  logic [                $bits(sb_op_t)-1:0] sb_event_op,
    input  logic [              $bits(sb_info_t)-1:0] sb_event_previous,
    input  logic [            $bits(sb_report_t)-1:0] sb_event,
    output logic                                      barrier_valid,
    input  logic                                      barrier_ready,
    output logic [                         SEQ_W-1:0] barrier_target,
    input  logic                                      barrier_done,
    output logic                                      s0_load,
    output logic [                         SEQ_W-1:0] s0,
    input  logic                                      cursor_load,
    input  logic [          $bits(root_cursor_t)-1:0] cursor_in,
    input  logic                                      committed_load,
    input  logic [      $bits(checkpoint_info_t)-1:0] committed_in,
    input  logic                                      mount_root_valid,
    input  logic                                      mount_checkpoint_valid,
    input  logic [$bits(root_position_t)*STREAMS-1:0] mount_positions,
    output logic                                      mount_root_ready,
    input  logic                                      format_valid,
    output logic                                      format_ready,
    output logic                                      root_done,
    output logic                                      root_fail,
    output logic [          $bits(root_cursor_t)-1:0] cursor_out,
    output logic [      $bits(checkpoint_info_t)-1:0] committed_out,
    output logic                                      checkpointing,
    output logic                                      done,
    output logic                                      fail,
    output logic                                      media_fail_valid,
    output logic                                      media_fail_erase,
    output logic [           $bits(media_fail_t)-1:0] media_fail,
    output logic                                      die_valid,
    output logic [                         DIE_W-1:0] die_id,
    output logic                                      die_first,
    output logic                                      die_last,
    output logic [                    DIE_BEAT_W-1:0] die_beat,
    input  logic [                      MAX_DIES-1:0] die_ready,
    input  logic [                      MAX_DIES-1:0] die_idle,
    input  logic                                      status_valid,
    output logic                                      status_ready,
    input  logic [           $bits(die_status_t)-1:0] status,
    input  logic                                      read_error,
    input  logic                                      write_error,
    `TB_AXI_PORTS
);

  localparam int CKPT_PORT = 1 + int'(DRAM_CLIENT_CKPT);
  localparam int CKPT_CLIENT = int'(DIE_UNIT_CKPT);

  logic                               hold_r = 1'b1;
  logic                               unit_rst_n;

  `TB_DRAM_CLIENTS
  logic                               ckpt_ar_valid;
  dram_cmd_t                          ckpt_ar;
  logic                               ckpt_r_ready;
  logic                               ckpt_aw_valid;
  dram_cmd_t                          ckpt_aw;
  logic                               ckpt_w_valid;
  dram_wbeat_t                        ckpt_w;
  logic                               ckpt_b_ready;

  logic        [     DIE_CLIENTS-1:0] cmd_valid;
  logic        [     DIE_CLIENTS-1:0] cmd_ready;
  die_beat_t   [     DIE_CLIENTS-1:0] cmd;
  logic        [     DIE_CLIENTS-1:0] client_status_valid;
  logic        [     DIE_CLIENTS-1:0] client_status_ready;
  die_status_t                        client_status;
  logic        [        MAX_DIES-1:0] dies_open;
  logic                               ckpt_die_valid;
  die_beat_t                          ckpt_die;
  logic                               ckpt_status_ready;

  // With random initial state the simulator can see a clock edge at time zero, before the test
  // drives reset, so the units are held in reset for that edge.
  always_ff @(posedge clk) begin
    hold_r <= 1'b0;
  end

  assign unit_rst_n = rst_n && !hold_r;

  always_comb begin
    ar_valid = '0;
    ar = '0;
    aw_valid = '0;
    aw = '0;
    w_valid = '0;
    w = '0;
    r_ready = '1;
    b_ready = '1;
    ar_valid[CKPT_PORT] = ckpt_ar_valid;
    ar[CKPT_PORT] = ckpt_ar;
    r_ready[CKPT_PORT] = ckpt_r_ready;
    aw_valid[CKPT_PORT] = ckpt_aw_valid;
    aw[CKPT_PORT] = ckpt_aw;
    w_valid[CKPT_PORT] = ckpt_w_valid;
    w[CKPT_PORT] = ckpt_w;
    b_ready[CKPT_PORT] = ckpt_b_ready;
  end

  always_comb begin
    cmd_valid = '0;
    cmd = '0;
    client_status_ready = '1;
    cmd_valid[CKPT_CLIENT] = ckpt_die_valid;
    cmd[CKPT_CLIENT] = ckpt_die;
    client_status_ready[CKPT_CLIENT] = ckpt_status_ready;
  end

  dcf_checkpoint #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_dut (
      .i_clk                   (clk),
      .i_rst_n                 (unit_rst_n),
      .i_map_page              (map_page),
      .i_bitmap_page           (bitmap_page),
      .i_bad_block_page        (bad_block_page),
      .i_read_count_page       (read_count_page),
      .i_scratch_page          (scratch_page),
      .i_checkpoint_opens      (checkpoint_opens),
      .i_enable                (enable),
      .i_request               (request),
      .i_gc_request            (gc_request),
      .i_stream_open           (stream_open),
      .i_span_ok               (span_ok),
      .i_gc_active             (gc_active),
      .i_no_victim             (no_victim),
      .i_seq_next              (seq_next),
      .i_stream_sb             (stream_sb),
      .i_stream_members        (stream_members),
      .i_dwl_open_valid        (dwl_open_valid),
      .i_dwl_open              (dwl_open),
      .i_dwl_done_valid        (dwl_done_valid),
      .i_dwl_done              (dwl_done),
      .o_clean_start           (clean_start),
      .i_clean_done            (clean_done),
      .i_writeback_fail        (writeback_fail),
      .i_tracker_idle          (tracker_idle),
      .o_table_read_valid      (table_read_valid),
      .i_table_read_ready      (table_read_ready),
      .o_table_read_sb         (table_read_sb),
      .i_table_report_valid    (table_report_valid),
      .i_table_report          (table_report),
      .o_pool_req_valid        (pool_req_valid),
      .i_pool_req_ready        (pool_req_ready),
      .i_pool_grant_valid      (pool_grant_valid),
      .i_pool_grant_sb         (pool_grant_sb),
      .i_no_superblock         (1'b0),
      .o_sb_update_valid       (sb_update_valid),
      .i_sb_update_ready       (sb_update_ready),
      .o_sb_update             (sb_update),
      .i_sb_event_valid        (sb_event_valid),
      .i_sb_event_op           (sb_event_op),
      .i_sb_event_previous     (sb_event_previous),
      .i_sb_event              (sb_event),
      .o_barrier_valid         (barrier_valid),
      .i_barrier_ready         (barrier_ready),
      .o_barrier_target        (barrier_target),
      .i_barrier_done          (barrier_done),
      .o_s0_load               (s0_load),
      .o_s0                    (s0),
      .i_cursor_load           (cursor_load),
      .i_cursor                (cursor_in),
      .i_committed_load        (committed_load),
      .i_committed             (committed_in),
      .i_mount_root_valid      (mount_root_valid),
      .i_mount_checkpoint_valid(mount_checkpoint_valid),
      .i_mount_positions       (mount_positions),
      .o_mount_root_ready      (mount_root_ready),
      .i_format_valid          (format_valid),
      .o_format_ready          (format_ready),
      .o_root_done             (root_done),
      .o_root_fail             (root_fail),
      .o_cursor                (cursor_out),
      .o_committed             (committed_out),
      .o_checkpointing         (checkpointing),
      .o_done                  (done),
      .o_fail                  (fail),
      .o_media_fail_valid      (media_fail_valid),
      .o_media_fail_erase      (media_fail_erase),
      .o_media_fail            (media_fail),
      .i_dies_ready            (die_ready),
      .i_dies_open             (dies_open),
      .o_die_valid             (ckpt_die_valid),
      .i_die_ready             (cmd_ready[CKPT_CLIENT]),
      .o_die                   (ckpt_die),
      .i_status_valid          (client_status_valid[CKPT_CLIENT]),
      .o_status_ready          (ckpt_status_ready),
      .i_status                (client_status),
      .o_dram_ar_valid         (ckpt_ar_valid),
      .i_dram_ar_ready         (ar_ready[CKPT_PORT]),
      .o_dram_ar               (ckpt_ar),
      .i_dram_r_valid          (r_valid[CKPT_PORT]),
      .o_dram_r_ready          (ckpt_r_ready),
      .i_dram_r                (r),
      .o_dram_aw_valid         (ckpt_aw_valid),
      .i_dram_aw_ready         (aw_ready[CKPT_PORT]),
      .o_dram_aw               (ckpt_aw),
      .o_dram_w_valid          (ckpt_w_valid),
      .i_dram_w_ready          (w_ready[CKPT_PORT]),
      .o_dram_w                (ckpt_w),
      .i_dram_b_valid          (b_valid[CKPT_PORT]),
      .o_dram_b_ready          (ckpt_b_ready),
      .i_dram_b                (b)
  );

  dcf_die_port #(
      .NUM_DIES(NUM_DIES)
  ) u_die_port (
      .i_clk             (clk),
      .i_rst_n           (unit_rst_n),
      .i_cmd_valid       (cmd_valid),
      .o_cmd_ready       (cmd_ready),
      .i_cmd             (cmd),
      .o_die_valid       (die_valid),
      .o_die_id          (die_id),
      .o_die_first       (die_first),
      .o_die_last        (die_last),
      .o_die_beat        (die_beat),
      .i_die_ready       (die_ready),
      .i_die_idle        (die_idle),
      .o_die_open        (dies_open),
      .i_status_valid    (status_valid),
      .o_status_ready    (status_ready),
      .i_status          (status),
      .o_status_valid    (client_status_valid),
      .i_status_ready    (client_status_ready),
      .o_status          (client_status),
      .i_epoch_flip      (1'b0),
      .o_epoch           (),
      .i_read_begin_valid(1'b0),
      .i_read_begin_epoch(1'b0),
      .i_read_end_valid  ('0),
      .i_read_end_epoch  ('0),
      .o_epoch_drained   (),
      .o_dies_idle       (),
      .o_slots_data      (),
      .o_slots_relocation(),
      .o_slots_padding   (),
      .o_slots_summary   (),
      .o_slots_checkpoint(),
      .o_nand_read       (),
      .o_nand_program    (),
      .o_nand_erase      (),
      .o_program_fail    (),
      .o_erase_fail      (),
      .o_uncorrectable   ()
  );

  `TB_DRAM_PORT(unit_rst_n, write_error ? 2'b10 : axi_bresp, read_error ? 2'b10 : axi_rresp)

endmodule
