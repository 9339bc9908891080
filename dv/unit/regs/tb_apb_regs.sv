module tb_apb_regs
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = 4,
    parameter int NUM_PLANES = 2,
    parameter int NUM_SBS    = 32,
    parameter int NUM_WLS    = 6,
    parameter int NUM_LBAS   = 8192
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic [           APB_ADDR_W-1:0] apb_paddr,
    input  logic [           APB_DATA_W-1:0] apb_pwdata,
    input  logic [           APB_STRB_W-1:0] apb_pstrb,
    input  logic [                      2:0] apb_pprot,
    output logic [           APB_DATA_W-1:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    output logic [          DRAM_PAGE_W-1:0] map_base,
    output logic [          DRAM_PAGE_W-1:0] bitmap_base,
    output logic [          DRAM_PAGE_W-1:0] bad_block_base,
    output logic [          DRAM_PAGE_W-1:0] read_count_base,
    output logic [          DRAM_PAGE_W-1:0] journal_base,
    output logic [          DRAM_PAGE_W-1:0] sort_base,
    output logic [          DRAM_PAGE_W-1:0] sort_size,
    output logic [          DRAM_PAGE_W-1:0] scratch_base,
    output logic [                   SB_W:0] gc_start,
    output logic [                   SB_W:0] gc_stop,
    output logic [                   SB_W:0] reserve,
    output logic [                     31:0] erase_gate_timeout,
    output logic [                     15:0] read_disturb,
    output logic [          CORRECTED_W-1:0] corrected_limit,
    output logic [                     15:0] epoch_closes,
    output logic [                     15:0] checkpoint_opens,
    output logic [                SEQ_W-1:0] seq_span_mark,
    input  logic                             root_sb,
    input  logic                             dies_idle,
    input  logic                             gc_active,
    input  logic                             throttled,
    input  logic                             checkpointing,
    input  logic [                   SB_W:0] free_pool,
    input  logic [                   SB_W:0] quarantined,
    input  logic [              STREAMS-1:0] stream_open,
    input  logic [                 WL_W-1:0] hot_wl,
    input  logic [                 SB_W-1:0] hot_sb,
    input  logic [                 WL_W-1:0] cold_wl,
    input  logic [                 SB_W-1:0] cold_sb,
    input  logic [                 WL_W-1:0] gc_wl,
    input  logic [                 SB_W-1:0] gc_sb,
    input  logic [                SEQ_W-1:0] checkpoint_seq,
    input  logic [                SEQ_W-1:0] root_seq,
    input  logic [                SEQ_W-1:0] next_seq,
    input  logic                             tables_ready,
    output logic                             mounted,
    output logic                             format_start,
    output logic                             format_precleared,
    input  logic                             format_done,
    input  logic                             format_fail,
    input  logic [                      3:0] format_cause,
    output logic                             mount_start,
    input  logic                             mount_done,
    input  logic                             mount_fail,
    input  logic [                      3:0] mount_cause,
    output logic                             checkpoint_start,
    input  logic                             stop_valid,
    input  logic [                      3:0] stop_cause,
    input  logic                             dram_read_error_valid,
    input  logic [             AXI_ID_W-1:0] dram_read_error_id,
    input  logic [           AXI_ADDR_W-1:0] dram_read_error_addr,
    input  logic                             dram_write_error_valid,
    input  logic [             AXI_ID_W-1:0] dram_write_error_id,
    input  logic [           AXI_ADDR_W-1:0] dram_write_error_addr,
    input  logic                             media_error_valid,
    input  logic [                      2:0] media_error_unit,
    input  logic [                      2:0] media_error_result,
    input  logic [                PPA_W-1:0] media_error_ppa,
    output logic                             command_error,
    output logic                             sb_read_valid,
    input  logic                             sb_read_ready,
    output logic [                 SB_W-1:0] sb_read_sb,
    input  logic                             sb_report_valid,
    input  logic [                 SB_W-1:0] report_sb,
    input  logic [              COUNT_W-1:0] report_count,
    input  logic [                      2:0] report_state,
    input  logic                             report_protected,
    input  logic [                      7:0] report_generation,
    input  logic [                      7:0] report_epoch,
    input  logic                             checkpoint_done,
    input  logic                             checkpoint_fail,
    input  logic [ $bits(stat_events_t)-1:0] stat_events,
    input  logic [$bits(error_events_t)-1:0] error_events,
    output logic                             irq
);

  regs_config_t config_bits;
  regs_status_t status_bits;
  dram_error_t  dram_read_error;
  dram_error_t  dram_write_error;
  media_error_t media_error;
  sb_report_t   report;
  logic         hold_r = 1'b1;
  logic         unit_rst_n;

  // With random initial state the simulator can see a clock edge at time zero, before the test
  // drives reset, so the block is held in reset for that edge.
  always_ff @(posedge clk) begin
    hold_r <= 1'b0;
  end

  assign unit_rst_n = rst_n && !hold_r;

  always_comb begin
    status_bits = '0;
    status_bits.root_sb = root_sb;
    status_bits.dies_idle = dies_idle;
    status_bits.gc_active = gc_active;
    status_bits.throttled = throttled;
    status_bits.checkpointing = checkpointing;
    status_bits.free_pool = free_pool;
    status_bits.quarantined = quarantined;
    status_bits.streams[STREAM_HOT] = '{open: stream_open[0], wl: hot_wl, sb: hot_sb};
    status_bits.streams[STREAM_COLD] = '{open: stream_open[1], wl: cold_wl, sb: cold_sb};
    status_bits.streams[STREAM_GC] = '{open: stream_open[2], wl: gc_wl, sb: gc_sb};
    status_bits.checkpoint_seq = checkpoint_seq;
    status_bits.root_seq = root_seq;
    status_bits.next_seq = next_seq;
  end

  assign dram_read_error = '{write: 1'b0, id: dram_read_error_id, addr: dram_read_error_addr};
  assign dram_write_error = '{write: 1'b1, id: dram_write_error_id, addr: dram_write_error_addr};
  assign media_error = '{
          unit: die_unit_e'(media_error_unit),
          result: die_result_e'(media_error_result),
          ppa: ppa_t'(media_error_ppa)
      };

  assign report = '{
          sb: report_sb,
          info: '{
              count: report_count,
              state: sb_state_e'(report_state),
              is_protected: report_protected,
              generation: report_generation,
              close_epoch: report_epoch
          }
      };

  dcf_apb_regs #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_dut (
      .i_clk                   (clk),
      .i_rst_n                 (unit_rst_n),
      .i_apb_psel              (apb_psel),
      .i_apb_penable           (apb_penable),
      .i_apb_pwrite            (apb_pwrite),
      .i_apb_paddr             (apb_paddr),
      .i_apb_pwdata            (apb_pwdata),
      .i_apb_pstrb             (apb_pstrb),
      .i_apb_pprot             (apb_pprot),
      .o_apb_prdata            (apb_prdata),
      .o_apb_pready            (apb_pready),
      .o_apb_pslverr           (apb_pslverr),
      .o_config                (config_bits),
      .i_status                (status_bits),
      .i_tables_ready          (tables_ready),
      .o_mounted               (mounted),
      .o_format_start          (format_start),
      .o_format_precleared     (format_precleared),
      .i_format_done           (format_done),
      .i_format_fail           (format_fail),
      .i_format_cause          (fatal_cause_e'(format_cause)),
      .o_mount_start           (mount_start),
      .i_mount_done            (mount_done),
      .i_mount_fail            (mount_fail),
      .i_mount_cause           (fatal_cause_e'(mount_cause)),
      .o_checkpoint_start      (checkpoint_start),
      .i_stop_valid            (stop_valid),
      .i_stop_cause            (fatal_cause_e'(stop_cause)),
      .i_dram_read_error_valid (dram_read_error_valid),
      .i_dram_read_error       (dram_read_error),
      .i_dram_write_error_valid(dram_write_error_valid),
      .i_dram_write_error      (dram_write_error),
      .i_media_error_valid     (media_error_valid),
      .i_media_error           (media_error),
      .o_command_error         (command_error),
      .o_sb_read_valid         (sb_read_valid),
      .i_sb_read_ready         (sb_read_ready),
      .o_sb_read_sb            (sb_read_sb),
      .i_sb_report_valid       (sb_report_valid),
      .i_sb_report             (report),
      .i_checkpoint_done       (checkpoint_done),
      .i_checkpoint_fail       (checkpoint_fail),
      .i_stat_events           (stat_events_t'(stat_events)),
      .i_error_events          (error_events_t'(error_events)),
      .o_irq                   (irq)
  );

  assign map_base = config_bits.map_base;
  assign bitmap_base = config_bits.bitmap_base;
  assign bad_block_base = config_bits.bad_block_base;
  assign read_count_base = config_bits.read_count_base;
  assign journal_base = config_bits.journal_base;
  assign sort_base = config_bits.sort_base;
  assign sort_size = config_bits.sort_size;
  assign scratch_base = config_bits.scratch_base;
  assign gc_start = config_bits.gc_start;
  assign gc_stop = config_bits.gc_stop;
  assign reserve = config_bits.reserve;
  assign erase_gate_timeout = config_bits.erase_gate_timeout;
  assign read_disturb = config_bits.read_disturb;
  assign corrected_limit = config_bits.corrected_limit;
  assign epoch_closes = config_bits.epoch_closes;
  assign checkpoint_opens = config_bits.checkpoint_opens;
  assign seq_span_mark = config_bits.seq_span_mark;

endmodule
