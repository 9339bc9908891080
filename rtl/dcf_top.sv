module dcf_top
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

    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [AXI_RESP_W-1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [AXI_RESP_W-1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  /* verilator lint_off PINCONNECTEMPTY */
  // outputs that go to units not in this build are left open

  // DRAM port numbers, the map cache first and then one per DRAM client
  localparam int PORT_MAP = 0;
  localparam int PORT_VALID = 1 + int'(DRAM_CLIENT_VALID);
  localparam int PORT_JOURNAL = 1 + int'(DRAM_CLIENT_JOURNAL);
  localparam int PORT_HEALTH = 1 + int'(DRAM_CLIENT_HEALTH);
  localparam int PORT_CKPT = 1 + int'(DRAM_CLIENT_CKPT);
  localparam int PORT_MOUNT = 1 + int'(DRAM_CLIENT_MOUNT);
  localparam int PORT_GC = 1 + int'(DRAM_CLIENT_GC);
  localparam int PORT_ALLOC = 1 + int'(DRAM_CLIENT_ALLOC);

  // map update throttle
  localparam int THROTTLE_MARGIN = 65536;

  // readers of the superblock table
  localparam int READER_REGS = 0;
  localparam int READER_HEALTH = 1;
  localparam int READER_GC = 2;

  // buffer stream sources
  localparam int BUFFER_FRONTEND = 0;
  localparam int BUFFER_ALLOC = 1;
  localparam int BUFFER_GC = 2;
  localparam int BUFFER_SOURCES = 3;

  // registers
  /* verilator lint_off UNUSEDSIGNAL */
  // settings for units not in this build
  regs_config_t                                                           config_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  regs_status_t                                                           status_bits;
  logic                                                                   mounted;
  logic                                                                   format_start;
  logic                                                                   format_precleared;
  logic                                                                   format_done;
  logic                                                                   format_fail;
  fatal_cause_e                                                           format_cause;
  logic                                                                   dram_read_error_valid;
  dram_error_t                                                            dram_read_error;
  logic                                                                   dram_write_error_valid;
  dram_error_t                                                            dram_write_error;

  // statistics and error events
  regs_status_t                                                           regs_status;
  stat_events_t                                                           stat_events;
  error_events_t                                                          error_events;
  logic                                                                   ecc_corrected;
  logic                                                                   ecc_double;
  logic                                                                   frontend_read;
  logic                                                                   frontend_write;
  logic                                                                   frontend_trim;
  logic                                                                   frontend_flush;
  logic                                                                   frontend_read_block;
  logic                                                                   frontend_write_block;
  logic                                                                   map_hit;
  logic                                                                   map_miss;
  logic                                                                   map_relocation;
  logic                                                                   map_cas_failed;
  logic             [                  STAT_POISON_W-1:0]                 map_poisoned;
  logic             [                   STAT_SLOTS_W-1:0]                 port_slots_data;
  logic             [                   STAT_SLOTS_W-1:0]                 port_slots_relocation;
  logic             [                   STAT_SLOTS_W-1:0]                 port_slots_padding;
  logic             [                   STAT_SLOTS_W-1:0]                 port_slots_summary;
  logic             [                   STAT_SLOTS_W-1:0]                 port_slots_checkpoint;
  logic                                                                   port_nand_read;
  logic                                                                   port_nand_program;
  logic                                                                   port_nand_erase;
  logic                                                                   port_program_fail;
  logic                                                                   port_erase_fail;
  logic                                                                   port_uncorrectable;

  // map arbiter and cache
  logic             [                    MAP_CLIENTS-1:0]                 map_req_valid;
  logic             [                    MAP_CLIENTS-1:0]                 map_req_ready;
  map_req_t         [                    MAP_CLIENTS-1:0]                 map_req;
  logic                                                                   map_op_valid;
  logic                                                                   map_op_ready;
  map_req_t                                                               map_op;
  logic                                                                   map_accept_valid;
  logic                                                                   map_reject_valid;
  logic             [          dcf_map_pkg::CLIENT_W-1:0]                 map_decided_client;
  logic             [                   MAP_REQ_ID_W-1:0]                 map_decided_id;
  logic             [                    MAP_INDEX_W-1:0]                 map_decided_lba;
  logic                                                                   map_resp_valid;
  map_resp_t                                                              map_resp;
  logic                                                                   map_record_valid;
  logic                                                                   map_record_ready;
  map_record_t                                                            map_record;
  logic                                                                   valid_op_valid;
  logic                                                                   valid_op_ready;
  valid_op_t                                                              valid_op;
  logic             [                          SEQ_W-1:0]                 seq_next;
  logic                                                                   map_idle;

  // front end and allocator
  logic                                                                   write_block_valid;
  logic                                                                   write_block_ready;
  write_block_t                                                           write_block;
  logic                                                                   block_done_valid;
  logic             [                          TAG_W-1:0]                 block_done_tag;
  logic                                                                   query_valid;
  logic                                                                   query_ready;
  ppa_t                                                                   query_ppa;
  logic                                                                   answer_valid;
  query_answer_t                                                          answer;
  logic                                                                   retain_sent;
  logic             [dcf_journal_pkg::NOSLOT_COUNT_W-1:0]                 trim_credit;
  logic             [ dcf_journal_pkg::NOSLOT_TAKE_W-1:0]                 trim_credit_take;
  logic                                                                   trim_credit_return;
  logic                                                                   barrier_req_valid;
  logic                                                                   barrier_req_ready;
  logic             [                          SEQ_W-1:0]                 barrier_req;
  logic                                                                   barrier_done;
  logic                                                                   read_epoch;
  logic                                                                   read_begin_valid;
  logic                                                                   read_begin_epoch;
  logic             [                                1:0]                 read_end_valid;
  logic             [                                1:0]                 read_end_epoch;
  logic                                                                   alloc_start;
  logic                                                                   seq_load;
  logic             [                          SEQ_W-1:0]                 seq_start;
  logic                                                                   alloc_running;
  logic             [                        STREAMS-1:0][      SB_W-1:0] stream_sb;
  logic             [                        STREAMS-1:0][      WL_W-1:0] stream_wl;
  member_mask_t     [                        STREAMS-1:0]                 stream_members;
  logic             [                        STREAMS-1:0]                 successor_wait;
  logic                                                                   stream_stop;

  // buffer stream
  logic             [                 BUFFER_SOURCES-1:0]                 buffer_valid;
  logic             [                 BUFFER_SOURCES-1:0]                 buffer_ready;
  buffer_msg_t      [                 BUFFER_SOURCES-1:0]                 buffer;

  // allocator, tracker and journal
  logic                                                                   pool_req_valid;
  logic                                                                   pool_req_ready;
  stream_e                                                                pool_req_stream;
  logic                                                                   pool_req_redrive;
  logic                                                                   gate_held;
  logic             [                           SB_W-1:0]                 gate_sb;
  logic                                                                   pool_grant_valid;
  logic             [                           SB_W-1:0]                 pool_grant_sb;
  logic             [                             SB_W:0]                 pool_count;
  logic                                                                   pool_low;
  logic                                                                   gc_active;
  logic                                                                   sb_closed_valid;
  logic                                                                   sb_closed_ready;
  logic             [                           SB_W-1:0]                 sb_closed_sb;
  logic                                                                   dwl_open_valid;
  logic                                                                   dwl_open_ready;
  logic             [                        STREAMS-1:0][  NUM_DIES-1:0] dwl_open_full;
  dwl_t                                                                   dwl_open;
  logic                                                                   dwl_open_records;
  logic                                                                   redrive_busy;
  logic                                                                   dwl_seal_valid;
  logic                                                                   dwl_seal_ready;
  dwl_seal_t                                                              dwl_seal;
  logic                                                                   dwl_staged_valid;
  dwl_staged_t                                                            dwl_staged;
  logic                                                                   journal_done_valid;
  logic                                                                   journal_done_ready;
  dwl_done_t                                                              journal_done;
  logic                                                                   control_valid;
  logic                                                                   control_ready;
  control_record_t                                                        control;
  logic                                                                   extra_valid;
  logic                                                                   extra_ready;
  dwl_ref_t                                                               extra;
  logic                                                                   pad_valid;
  logic                                                                   pad_ready;
  dwl_ref_t                                                               pad;
  logic                                                                   open_durable_valid;
  stream_e                                                                open_durable_stream;

  // valid tracker table and format
  logic             [                     SB_READERS-1:0]                 sb_read_valid;
  logic             [                     SB_READERS-1:0]                 sb_read_ready;
  logic             [                     SB_READERS-1:0][      SB_W-1:0] sb_read_sb;
  logic             [                     SB_READERS-1:0]                 sb_report_valid;
  sb_report_t                                                             sb_report;
  logic                                                                   tracker_idle;
  logic                                                                   sb_event_valid;
  sb_op_t                                                                 sb_event_op;
  sb_info_t                                                               sb_event_previous;
  sb_report_t                                                             sb_event;
  logic                                                                   sb_event_epoch_end;
  logic                                                                   sb_event_room;
  logic                                                                   format_clear;
  logic                                                                   format_valid;
  logic                                                                   format_ready;
  logic             [                           SB_W-1:0]                 format_sb;
  logic                                                                   format_usable;

  // die port
  logic             [                    DIE_CLIENTS-1:0]                 die_cmd_valid;
  logic             [                       MAX_DIES-1:0]                 die_open;
  logic             [                    DIE_CLIENTS-1:0]                 die_cmd_ready;
  die_beat_t        [                    DIE_CLIENTS-1:0]                 die_cmd;
  logic             [                    DIE_CLIENTS-1:0]                 die_status_valid;
  logic             [                    DIE_CLIENTS-1:0]                 die_status_ready;
  die_status_t                                                            die_status;
  logic                                                                   dies_idle;
  logic                                                                   epoch_flip;

  // GC engine
  logic                                                                   victim_req_valid;
  logic                                                                   victim_req_ready;
  logic                                                                   victim_valid;
  logic                                                                   victim_found;
  logic             [                           SB_W-1:0]                 victim_sb;
  logic                                                                   no_victim;
  logic                                                                   sb_update_valid;
  logic                                                                   sb_update_ready;
  sb_update_t                                                             sb_update;
  logic                                                                   victim_clear_valid;
  logic                                                                   victim_clear_ready;
  ppa_t                                                                   victim_clear;
  logic                                                                   reloc_valid;
  logic                                                                   reloc_ready;
  relocation_t                                                            reloc;
  logic                                                                   reloc_done_valid;
  relocation_done_t                                                       reloc_done;
  logic                                                                   gc_pad;
  logic                                                                   pacing;
  logic             [                        GRANT_W-1:0]                 host_grant;
  logic             [                   HOST_STREAMS-1:0]                 grant_take_valid;
  logic             [                   HOST_STREAMS-1:0][DWL_SLOT_W-1:0] grant_take_slots;
  logic                                                                   quarantine_valid;
  logic             [                             SB_W:0]                 quarantined_r;
  logic                                                                   gc_collecting;

  // erase gate
  logic                                                                   gate_barrier_valid;
  logic                                                                   gate_barrier_ready;
  logic             [                          SEQ_W-1:0]                 gate_barrier_target;
  logic                                                                   gate_barrier_done;
  logic             [                          SEQ_W-1:0]                 durable_seq;
  logic                                                                   epoch_drained;

  // health manager
  logic                                                                   poison_valid;
  logic                                                                   poison_ready;
  poison_req_t                                                            poison;
  logic             [dcf_journal_pkg::NOSLOT_COUNT_W-1:0]                 poison_credit;
  logic                                                                   poison_credit_take;
  logic                                                                   poison_credit_return;
  logic                                                                   program_fail_valid;
  media_fail_t                                                            program_fail;
  logic                                                                   erase_fail_valid;
  media_fail_t                                                            erase_fail;
  logic                                                                   retire_valid;
  logic                                                                   retire_ready;
  control_record_t                                                        retire;
  logic                                                                   lost_valid;
  logic                                                                   lost_ready;
  ppa_t                                                                   lost;
  logic                                                                   lost_done_valid;
  logic                                                                   lost_done_clear;
  logic                                                                   drain_busy;
  logic             [                           SB_W-1:0]                 drain_sb;
  logic                                                                   count_hold;
  logic             [                       MAX_DIES-1:0]                 counted_dies_ready;
  logic                                                                   refresh_valid;
  logic                                                                   refresh_ready;
  refresh_req_t                                                           refresh;
  logic                                                                   media_error_valid;
  media_error_t                                                           media_error;

  // checkpoint unit
  logic                                                                   checkpoint_start;
  logic                                                                   checkpoint_gc_request;
  logic                                                                   span_ok;
  logic                                                                   clean_start;
  logic                                                                   clean_done;
  logic                                                                   writeback_fail;
  logic                                                                   table_read_valid;
  logic                                                                   table_read_ready;
  logic             [                           SB_W-1:0]                 table_read_sb;
  logic                                                                   table_report_valid;
  logic                                                                   table_owner_r;
  logic                                                                   table_outstanding_r;
  logic                                                                   regs_read_valid;
  logic                                                                   regs_read_ready;
  logic             [                           SB_W-1:0]                 regs_read_sb;
  logic                                                                   regs_report_valid;
  logic                                                                   checkpoint_pool_valid;
  logic                                                                   checkpoint_pool_ready;
  logic                                                                   checkpoint_grant_valid;
  logic                                                                   checkpoint_update_valid;
  logic                                                                   checkpoint_update_ready;
  sb_update_t                                                             checkpoint_update;
  logic                                                                   gc_update_valid;
  logic                                                                   gc_update_ready;
  sb_update_t                                                             gc_update;
  logic                                                                   update_hold_r;
  logic                                                                   update_checkpoint_r;
  logic                                                                   update_pick;
  logic                                                                   checkpoint_barrier_valid;
  logic                                                                   checkpoint_barrier_ready;
  logic             [                          SEQ_W-1:0]                 checkpoint_barrier_target;
  logic                                                                   checkpoint_barrier_done;
  logic                                                                   s0_load;
  logic             [                          SEQ_W-1:0]                 s0;
  logic                                                                   format_request_r;
  logic                                                                   format_root_r;
  logic                                                                   format_root_ready;
  logic                                                                   root_done;
  logic                                                                   root_fail;
  logic                                                                   no_superblock;
  /* verilator lint_off UNUSEDSIGNAL */
  // the registers show the root superblock, the root sequence and S0
  root_cursor_t                                                           root_cursor;
  checkpoint_info_t                                                       committed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                   checkpointing;
  logic                                                                   checkpoint_done;
  logic                                                                   checkpoint_fail;
  logic                                                                   checkpoint_failure_valid;
  logic                                                                   checkpoint_failure_erase;
  media_fail_t                                                            checkpoint_failure;
  logic                                                                   throttle_r;
  logic             [                          SEQ_W-1:0]                 span_r;
  logic             [                          SEQ_W-1:0]                 throttle_span;

  // mount sequencer and format
  logic                                                                   mount_start;
  logic                                                                   mount_done;
  logic                                                                   mount_fail;
  fatal_cause_e                                                           mount_cause;
  logic                                                                   pad_fail_valid;
  media_fail_t                                                            pad_fail;
  logic                                                                   summary_lost;
  logic                                                                   cursor_load;
  root_cursor_t                                                           mount_cursor;
  logic                                                                   committed_load;
  checkpoint_info_t                                                       mount_committed;
  logic                                                                   replay_valid;
  logic                                                                   replay_ready;
  valid_op_t                                                              replay;
  logic                                                                   rebuild_valid;
  logic                                                                   rebuild_ready;
  sb_report_t                                                             rebuild;
  logic                                                                   mount_seq_load;
  logic             [                          SEQ_W-1:0]                 mount_seq_start;
  logic                                                                   format_seq_load;
  logic             [                          SEQ_W-1:0]                 format_seq_start;
  logic                                                                   resume_load;
  resume_position_t [                        STREAMS-1:0]                 resume;
  logic                                                                   mount_root_valid;
  logic                                                                   mount_checkpoint_valid;
  root_position_t   [                        STREAMS-1:0]                 mount_positions;
  logic                                                                   mount_root_ready;
  logic                                                                   format_busy;
  logic                                                                   format_engine_done;
  logic                                                                   format_engine_fail;
  fatal_cause_e                                                           format_engine_cause;
  logic                                                                   format_ar_valid;
  dram_cmd_t                                                              format_ar;
  logic                                                                   format_aw_valid;
  dram_cmd_t                                                              format_aw;
  logic                                                                   format_w_valid;
  dram_wbeat_t                                                            format_w;
  logic                                                                   format_r_ready;
  logic                                                                   format_b_ready;
  logic                                                                   mount_ar_valid;
  dram_cmd_t                                                              mount_ar;
  logic                                                                   mount_aw_valid;
  dram_cmd_t                                                              mount_aw;
  logic                                                                   mount_w_valid;
  dram_wbeat_t                                                            mount_w;
  logic                                                                   mount_r_ready;
  logic                                                                   mount_b_ready;

  // DRAM port
  logic             [                     DRAM_PORTS-1:0]                 dram_ar_valid;
  logic             [                     DRAM_PORTS-1:0]                 dram_ar_ready;
  dram_cmd_t        [                     DRAM_PORTS-1:0]                 dram_ar;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_aw_valid;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_aw_ready;
  dram_cmd_t        [               DRAM_WRITE_PORTS-1:0]                 dram_aw;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_w_valid;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_w_ready;
  dram_wbeat_t      [               DRAM_WRITE_PORTS-1:0]                 dram_w;
  logic             [                     DRAM_PORTS-1:0]                 dram_r_valid;
  logic             [                     DRAM_PORTS-1:0]                 dram_r_ready;
  dram_rbeat_t                                                            dram_r;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_b_valid;
  logic             [               DRAM_WRITE_PORTS-1:0]                 dram_b_ready;
  dram_bresp_t                                                            dram_b;

  // status for the registers
  always_comb begin
    status_bits = '0;
    status_bits.dies_idle = dies_idle;
    status_bits.gc_active = gc_collecting;
    status_bits.free_pool = pool_count;
    status_bits.quarantined = quarantined_r;
    status_bits.next_seq = seq_next;
    // a full root superblock hands the next root to the other one
    status_bits.root_sb = root_cursor.root_sb ^ root_cursor.full;
    status_bits.root_seq = root_cursor.root_seq;
    status_bits.checkpoint_seq = committed.s0;
    status_bits.checkpointing = checkpointing;
    status_bits.throttled = throttle_r;
    for (int stream = 0; stream < STREAMS; stream++) begin
      status_bits.streams[stream].open = alloc_running;
      status_bits.streams[stream].sb   = stream_sb[stream];
      status_bits.streams[stream].wl   = stream_wl[stream];
    end
  end

  dcf_apb_regs #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_regs (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_apb_psel              (i_apb_psel),
      .i_apb_penable           (i_apb_penable),
      .i_apb_pwrite            (i_apb_pwrite),
      .i_apb_paddr             (i_apb_paddr),
      .i_apb_pwdata            (i_apb_pwdata),
      .i_apb_pstrb             (i_apb_pstrb),
      .i_apb_pprot             (i_apb_pprot),
      .o_apb_prdata            (o_apb_prdata),
      .o_apb_pready            (o_apb_pready),
      .o_apb_pslverr           (o_apb_pslverr),
      .o_config                (config_bits),
      .i_status                (regs_status),
      .i_tables_ready          (map_idle),
      .o_mounted               (mounted),
      .o_format_start          (format_start),
      .o_format_precleared     (format_precleared),
      .i_format_done           (format_done),
      .i_format_fail           (format_fail),
      .i_format_cause          (format_cause),
      .o_mount_start           (mount_start),
      .i_checkpoint_done       (checkpoint_done),
      .i_checkpoint_fail       (checkpoint_fail),
      .i_mount_done            (mount_done),
      .i_mount_fail            (mount_fail),
      .i_mount_cause           (mount_cause),
      .o_checkpoint_start      (checkpoint_start),
      // stream stops
      .i_stop_valid            (stream_stop),
      .i_stop_cause            (FATAL_NO_OPEN_PLACE),
      .i_dram_read_error_valid (dram_read_error_valid),
      .i_dram_read_error       (dram_read_error),
      .i_dram_write_error_valid(dram_write_error_valid),
      .i_dram_write_error      (dram_write_error),
      .i_media_error_valid     (media_error_valid),
      .i_media_error           (media_error),
      .o_command_error         (),
      .o_sb_read_valid         (regs_read_valid),
      .i_sb_read_ready         (regs_read_ready),
      .o_sb_read_sb            (regs_read_sb),
      .i_sb_report_valid       (regs_report_valid),
      .i_sb_report             (sb_report),
      .i_stat_events           (stat_events),
      .i_error_events          (error_events),
      .o_irq                   (o_irq)
  );

  // The allocator holds no reset on its stream positions, so a stream that is not open shows 0.
  always_comb begin
    regs_status = status_bits;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!status_bits.streams[stream].open) begin
        regs_status.streams[stream] = '0;
      end
    end
  end

  // statistics and error events
  always_comb begin
    stat_events = '0;
    stat_events.host_reads = frontend_read;
    stat_events.host_writes = frontend_write;
    stat_events.host_trims = frontend_trim;
    stat_events.host_flushes = frontend_flush;
    stat_events.host_read_blocks = frontend_read_block;
    stat_events.host_write_blocks = frontend_write_block;
    stat_events.slots_data = port_slots_data;
    stat_events.slots_relocation = port_slots_relocation;
    stat_events.slots_padding = port_slots_padding;
    stat_events.slots_summary = port_slots_summary;
    stat_events.slots_checkpoint = port_slots_checkpoint;
    stat_events.nand_reads = port_nand_read;
    stat_events.nand_programs = port_nand_program;
    stat_events.nand_erases = port_nand_erase;
    stat_events.relocations = map_relocation;
    stat_events.cas_failed = map_cas_failed;
    stat_events.poisoned = map_poisoned;
    stat_events.map_hits = map_hit;
    stat_events.map_misses = map_miss;
  end

  always_comb begin
    error_events = '0;
    error_events.ecc_corrected = ecc_corrected;
    error_events.ecc_double = ecc_double;
    error_events.program_fail = port_program_fail;
    error_events.erase_fail = port_erase_fail;
    error_events.uncorrectable = port_uncorrectable;
    error_events.summary_lost = summary_lost;
  end

  // quarantined superblocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarantined_r <= '0;
    end else if (quarantine_valid ||
                 (rebuild_valid && rebuild_ready && rebuild.info.state == SB_QUARANTINE)) begin
      quarantined_r <= quarantined_r + 1'b1;
    end
  end

  // The die clients whose commands the health manager counts see no ready die while its count
  // queue is nearly full, so no read count event is lost. These are the readers (front end and GC)
  // and every unit that erases (allocator, checkpoint unit and mount sequencer).
  assign counted_dies_ready = count_hold ? '0 : i_die_ready;

  dcf_cmd_frontend #(
      .NUM_LBAS(NUM_LBAS),
      .CREDIT_W(dcf_journal_pkg::NOSLOT_COUNT_W)
  ) u_frontend (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_mounted           (mounted),
      .i_throttle          (throttle_r),
      .i_cmd_valid         (i_cmd_valid),
      .o_cmd_ready         (o_cmd_ready),
      .i_cmd               (i_cmd),
      .i_handle_valid      (i_handle_valid),
      .o_handle_ready      (o_handle_ready),
      .i_handle            (i_handle),
      .o_result_valid      (o_result_valid),
      .i_result_ready      (i_result_ready),
      .o_result            (o_result),
      .o_cpl_valid         (o_cpl_valid),
      .i_cpl_ready         (i_cpl_ready),
      .o_cpl               (o_cpl),
      .o_map_req_valid     (map_req_valid[MAP_CLIENT_FRONTEND]),
      .i_map_req_ready     (map_req_ready[MAP_CLIENT_FRONTEND]),
      .o_map_req           (map_req[MAP_CLIENT_FRONTEND]),
      .i_map_resp_valid    (map_resp_valid),
      .i_map_resp          (map_resp),
      .i_seq_next          (seq_next),
      .o_write_block_valid (write_block_valid),
      .i_write_block_ready (write_block_ready),
      .o_write_block       (write_block),
      .i_block_done_valid  (block_done_valid),
      .i_block_done        (block_done_tag),
      .o_query_valid       (query_valid),
      .i_query_ready       (query_ready),
      .o_query             (query_ppa),
      .i_query_answer_valid(answer_valid),
      .i_query_answer      (answer),
      .i_retain_sent       (retain_sent),
      .i_die_ready         (counted_dies_ready),
      .o_die_read_valid    (die_cmd_valid[DIE_UNIT_FRONTEND]),
      .i_die_read_ready    (die_cmd_ready[DIE_UNIT_FRONTEND]),
      .o_die_read          (die_cmd[DIE_UNIT_FRONTEND]),
      .i_die_status_valid  (die_status_valid[DIE_UNIT_FRONTEND]),
      .o_die_status_ready  (die_status_ready[DIE_UNIT_FRONTEND]),
      .i_die_status        (die_status),
      .i_trim_credit       (trim_credit),
      .o_trim_credit_take  (trim_credit_take),
      .o_trim_credit_return(trim_credit_return),
      .o_barrier_req_valid (barrier_req_valid),
      .i_barrier_req_ready (barrier_req_ready),
      .o_barrier_req       (barrier_req),
      .i_barrier_done      (barrier_done),
      .i_read_epoch        (read_epoch),
      .o_read_begin_valid  (read_begin_valid),
      .o_read_begin_epoch  (read_begin_epoch),
      .o_read_end_valid    (read_end_valid),
      .o_read_end_epoch    (read_end_epoch),
      .o_poison_req_valid  (poison_valid),
      .i_poison_req_ready  (poison_ready),
      .o_poison_req        (poison),
      .o_buffer_valid      (buffer_valid[BUFFER_FRONTEND]),
      .i_buffer_ready      (buffer_ready[BUFFER_FRONTEND]),
      .o_buffer            (buffer[BUFFER_FRONTEND]),
      .o_stat_read         (frontend_read),
      .o_stat_write        (frontend_write),
      .o_stat_trim         (frontend_trim),
      .o_stat_flush        (frontend_flush),
      .o_stat_read_block   (frontend_read_block),
      .o_stat_write_block  (frontend_write_block)
  );

  dcf_map_arbiter u_map_arbiter (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (map_req_valid),
      .o_req_ready     (map_req_ready),
      .i_req           (map_req),
      .o_op_valid      (map_op_valid),
      .i_op_ready      (map_op_ready),
      .o_op            (map_op),
      .i_accept_valid  (map_accept_valid),
      .i_reject_valid  (map_reject_valid),
      .i_decided_client(map_decided_client),
      .i_decided_id    (map_decided_id),
      .i_decided_lba   (map_decided_lba)
  );

  dcf_map_cache u_map_cache (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_map_page       (config_bits.map_base),
      .i_op_valid       (map_op_valid),
      .o_op_ready       (map_op_ready),
      .i_op             (map_op),
      .o_accept_valid   (map_accept_valid),
      .o_reject_valid   (map_reject_valid),
      .o_decided_client (map_decided_client),
      .o_decided_id     (map_decided_id),
      .o_decided_lba    (map_decided_lba),
      .o_resp_valid     (map_resp_valid),
      .o_resp           (map_resp),
      .o_record_valid   (map_record_valid),
      .i_record_ready   (map_record_ready),
      .o_record         (map_record),
      .o_valid_op_valid (valid_op_valid),
      .i_valid_op_ready (valid_op_ready),
      .o_valid_op       (valid_op),
      .o_seq_next       (seq_next),
      .i_seq_load       (seq_load),
      .i_seq_start      (seq_start),
      // the journal takes its barrier targets from seq_next, so no drain epoch
      .i_drain_flip     (1'b0),
      .o_drain_done     (),
      .i_clean_start    (clean_start),
      .o_clean_done     (clean_done),
      .o_dram_ar_valid  (dram_ar_valid[PORT_MAP]),
      .i_dram_ar_ready  (dram_ar_ready[PORT_MAP]),
      .o_dram_ar        (dram_ar[PORT_MAP]),
      .i_dram_r_valid   (dram_r_valid[PORT_MAP]),
      .o_dram_r_ready   (dram_r_ready[PORT_MAP]),
      .i_dram_r         (dram_r),
      .o_dram_aw_valid  (dram_aw_valid[PORT_MAP]),
      .i_dram_aw_ready  (dram_aw_ready[PORT_MAP]),
      .o_dram_aw        (dram_aw[PORT_MAP]),
      .o_dram_w_valid   (dram_w_valid[PORT_MAP]),
      .i_dram_w_ready   (dram_w_ready[PORT_MAP]),
      .o_dram_w         (dram_w[PORT_MAP]),
      .i_dram_b_valid   (dram_b_valid[PORT_MAP]),
      .o_dram_b_ready   (dram_b_ready[PORT_MAP]),
      .i_dram_b         (dram_b),
      .o_writeback_fail (writeback_fail),
      .o_ecc_corrected  (ecc_corrected),
      .o_ecc_double     (ecc_double),
      .o_idle           (map_idle),
      .o_stat_hit       (map_hit),
      .o_stat_miss      (map_miss),
      .o_stat_relocation(map_relocation),
      .o_stat_cas_failed(map_cas_failed),
      .o_stat_poisoned  (map_poisoned)
  );

  dcf_write_alloc #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS)
  ) u_alloc (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (alloc_start),
      .i_resume_load        (resume_load),
      .i_resume             (resume),
      .i_bbt_page           (config_bits.bad_block_base),
      .i_seq_next           (seq_next),
      .o_running            (alloc_running),
      .o_stream_sb          (stream_sb),
      .o_stream_wl          (stream_wl),
      // checkpoint unit, not yet wired
      .o_stream_members     (stream_members),
      .o_successor_wait     (successor_wait),
      .i_throttle           (throttle_r),
      .o_stop               (stream_stop),
      .i_write_valid        (write_block_valid),
      .o_write_ready        (write_block_ready),
      .i_write              (write_block),
      .o_block_done_valid   (block_done_valid),
      .o_block_done_tag     (block_done_tag),
      .i_query_valid        (query_valid),
      .o_query_ready        (query_ready),
      .i_query_ppa          (query_ppa),
      .o_answer_valid       (answer_valid),
      .o_answer             (answer),
      .o_retain_sent        (retain_sent),
      .i_reloc_valid        (reloc_valid),
      .o_reloc_ready        (reloc_ready),
      .i_reloc              (reloc),
      .o_reloc_done_valid   (reloc_done_valid),
      .o_reloc_done         (reloc_done),
      .o_map_valid          (map_req_valid[MAP_CLIENT_ALLOC]),
      .i_map_ready          (map_req_ready[MAP_CLIENT_ALLOC]),
      .o_map                (map_req[MAP_CLIENT_ALLOC]),
      .i_map_resp_valid     (map_resp_valid),
      .i_map_resp           (map_resp),
      .o_buffer_valid       (buffer_valid[BUFFER_ALLOC]),
      .i_buffer_ready       (buffer_ready[BUFFER_ALLOC]),
      .o_buffer             (buffer[BUFFER_ALLOC]),
      .i_dies_ready         (counted_dies_ready),
      .i_dies_open          (die_open),
      .o_die_valid          (die_cmd_valid[DIE_UNIT_ALLOC]),
      .i_die_ready          (die_cmd_ready[DIE_UNIT_ALLOC]),
      .o_die                (die_cmd[DIE_UNIT_ALLOC]),
      .i_status_valid       (die_status_valid[DIE_UNIT_ALLOC]),
      .o_status_ready       (die_status_ready[DIE_UNIT_ALLOC]),
      .i_status             (die_status),
      .o_dram_ar_valid      (dram_ar_valid[PORT_ALLOC]),
      .i_dram_ar_ready      (dram_ar_ready[PORT_ALLOC]),
      .o_dram_ar            (dram_ar[PORT_ALLOC]),
      .i_dram_r_valid       (dram_r_valid[PORT_ALLOC]),
      .o_dram_r_ready       (dram_r_ready[PORT_ALLOC]),
      .i_dram_r             (dram_r),
      .o_pool_req_valid     (pool_req_valid),
      .i_pool_req_ready     (pool_req_ready),
      .o_pool_req_stream    (pool_req_stream),
      .o_pool_req_redrive   (pool_req_redrive),
      .i_pool_grant_valid   (pool_grant_valid),
      .i_pool_grant_sb      (pool_grant_sb),
      .o_sb_closed_valid    (sb_closed_valid),
      .i_sb_closed_ready    (sb_closed_ready),
      .o_sb_closed_sb       (sb_closed_sb),
      .o_tracker_done_valid (),
      // the valid tracker has no die word line input
      .i_tracker_done_ready (1'b1),
      .o_tracker_done       (),
      .o_dwl_open_valid     (dwl_open_valid),
      .i_dwl_open_ready     (dwl_open_ready),
      .i_dwl_open_full      (dwl_open_full),
      .o_dwl_open           (dwl_open),
      .o_dwl_open_records   (dwl_open_records),
      .i_close_valid        (refresh_valid && refresh_ready),
      .i_close_sb           (refresh.sb),
      .o_redrive_busy       (redrive_busy),
      .i_gate_sb            (gate_sb),
      .o_gate_held          (gate_held),
      .o_dwl_seal_valid     (dwl_seal_valid),
      .i_dwl_seal_ready     (dwl_seal_ready),
      .o_dwl_seal           (dwl_seal),
      .i_dwl_staged_valid   (dwl_staged_valid),
      .i_dwl_staged         (dwl_staged),
      .o_journal_done_valid (journal_done_valid),
      .i_journal_done_ready (journal_done_ready),
      .o_journal_done       (journal_done),
      .o_control_valid      (control_valid),
      .i_control_ready      (control_ready),
      .o_control            (control),
      .i_extra_valid        (extra_valid),
      .o_extra_ready        (extra_ready),
      .i_extra              (extra),
      .i_pad_valid          (pad_valid),
      .o_pad_ready          (pad_ready),
      .i_pad                (pad),
      .i_gc_pad             (gc_pad),
      .i_open_durable_valid (open_durable_valid),
      .i_open_durable_stream(open_durable_stream),
      .i_pacing             (pacing),
      .i_host_grant         (host_grant),
      .o_grant_take_valid   (grant_take_valid),
      .o_grant_take_slots   (grant_take_slots),
      .o_program_fail_valid (program_fail_valid),
      .o_program_fail       (program_fail),
      .o_erase_fail_valid   (erase_fail_valid),
      .o_erase_fail         (erase_fail),
      .o_dram_error         (),
      .o_fatal              ()
  );

  // one ordered buffer stream
  dcf_alloc_merge #(
      .N(BUFFER_SOURCES),
      .T(buffer_msg_t)
  ) u_buffer_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(buffer_valid),
      .o_ready(buffer_ready),
      .i_data (buffer),
      .i_last ('1),
      .o_valid(o_buffer_valid),
      .i_ready(i_buffer_ready),
      .o_data (o_buffer)
  );

  dcf_journal #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES)
  ) u_journal (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_journal_page        (config_bits.journal_base),
      .i_seq_next            (seq_next),
      .i_seq_load            (seq_load),
      .i_seq_start           (seq_start),
      .i_s0_load             (s0_load),
      .i_s0                  (s0),
      .i_span_mark           (config_bits.seq_span_mark),
      .o_span_ok             (span_ok),
      .o_durable_seq         (durable_seq),
      .i_record_valid        (map_record_valid),
      .o_record_ready        (map_record_ready),
      .i_record              (map_record),
      .i_control_valid       (control_valid),
      .o_control_ready       (control_ready),
      .i_control             (control),
      .i_retire_valid        (retire_valid),
      .o_retire_ready        (retire_ready),
      .i_retire              (retire),
      .o_trim_credit         (trim_credit),
      .i_trim_credit_take    (trim_credit_take),
      .i_trim_credit_return  (trim_credit_return),
      .o_poison_credit       (poison_credit),
      .i_poison_credit_take  (poison_credit_take),
      .i_poison_credit_return(poison_credit_return),
      .i_dwl_open_valid      (dwl_open_valid),
      .o_dwl_open_ready      (dwl_open_ready),
      .o_dwl_open_full       (dwl_open_full),
      .i_dwl_open            (dwl_open),
      .i_dwl_open_records    (dwl_open_records),
      .i_redrive_busy        (redrive_busy),
      .i_dwl_seal_valid      (dwl_seal_valid),
      .o_dwl_seal_ready      (dwl_seal_ready),
      .i_dwl_seal            (dwl_seal),
      .o_dwl_staged_valid    (dwl_staged_valid),
      .o_dwl_staged          (dwl_staged),
      .i_dwl_done_valid      (journal_done_valid),
      .o_dwl_done_ready      (journal_done_ready),
      .i_dwl_done            (journal_done),
      .i_successor_wait      (successor_wait),
      .o_extra_valid         (extra_valid),
      .i_extra_ready         (extra_ready),
      .o_extra               (extra),
      .o_pad_valid           (pad_valid),
      .i_pad_ready           (pad_ready),
      .o_pad                 (pad),
      .o_open_durable_valid  (open_durable_valid),
      .o_open_durable_stream (open_durable_stream),
      .i_flush_valid         (barrier_req_valid),
      .o_flush_ready         (barrier_req_ready),
      .i_flush_target        (barrier_req),
      .o_flush_done          (barrier_done),
      .i_gate_valid          (gate_barrier_valid),
      .o_gate_ready          (gate_barrier_ready),
      .i_gate_target         (gate_barrier_target),
      .o_gate_done           (gate_barrier_done),
      .i_ckpt_valid          (checkpoint_barrier_valid),
      .o_ckpt_ready          (checkpoint_barrier_ready),
      .i_ckpt_target         (checkpoint_barrier_target),
      .o_ckpt_done           (checkpoint_barrier_done),
      .o_failed_valid        (),
      // health manager, failed die word lines dropped until it exists
      .i_failed_ready        (1'b1),
      .o_failed_dwl          (),
      .o_failed_page         (),
      .o_failed_records      (),
      .i_release_valid       (1'b0),
      .o_release_ready       (),
      .i_release             ('0),
      .o_dram_ar_valid       (dram_ar_valid[PORT_JOURNAL]),
      .i_dram_ar_ready       (dram_ar_ready[PORT_JOURNAL]),
      .o_dram_ar             (dram_ar[PORT_JOURNAL]),
      .i_dram_r_valid        (dram_r_valid[PORT_JOURNAL]),
      .o_dram_r_ready        (dram_r_ready[PORT_JOURNAL]),
      .i_dram_r              (dram_r),
      .o_dram_aw_valid       (dram_aw_valid[PORT_JOURNAL]),
      .i_dram_aw_ready       (dram_aw_ready[PORT_JOURNAL]),
      .o_dram_aw             (dram_aw[PORT_JOURNAL]),
      .o_dram_w_valid        (dram_w_valid[PORT_JOURNAL]),
      .i_dram_w_ready        (dram_w_ready[PORT_JOURNAL]),
      .o_dram_w              (dram_w[PORT_JOURNAL]),
      .i_dram_b_valid        (dram_b_valid[PORT_JOURNAL]),
      .o_dram_b_ready        (dram_b_ready[PORT_JOURNAL]),
      .i_dram_b              (dram_b),
      .o_dram_error          (),
      .o_idle                ()
  );

  dcf_victim_select #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS)
  ) u_victim (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sb_event_valid    (sb_event_valid),
      .i_sb_event_op       (sb_event_op),
      .i_sb_event_previous (sb_event_previous),
      .i_sb_event          (sb_event),
      .i_sb_event_epoch_end(sb_event_epoch_end),
      .o_sb_event_room     (sb_event_room),
      .i_victim_req_valid  (victim_req_valid),
      .o_victim_req_ready  (victim_req_ready),
      .o_victim_valid      (victim_valid),
      .o_victim_found      (victim_found),
      .o_victim_sb         (victim_sb),
      .o_no_victim         (no_victim)
  );

  dcf_gc_engine #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_gc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (mounted),
      .i_gc_start          (config_bits.gc_start),
      .i_gc_stop           (config_bits.gc_stop),
      .i_pool_count        (pool_count),
      .i_pool_low          (pool_low),
      .i_bitmap_page       (config_bits.bitmap_base),
      .i_bbt_page          (config_bits.bad_block_base),
      .o_victim_req_valid  (victim_req_valid),
      .i_victim_req_ready  (victim_req_ready),
      .i_victim_valid      (victim_valid),
      .i_victim_found      (victim_found),
      .i_victim_sb         (victim_sb),
      .i_no_victim         (no_victim),
      .i_refresh_valid     (refresh_valid),
      .o_refresh_ready     (refresh_ready),
      .i_refresh           (refresh),
      .o_sb_read_valid     (sb_read_valid[READER_GC]),
      .i_sb_read_ready     (sb_read_ready[READER_GC]),
      .o_sb_read_sb        (sb_read_sb[READER_GC]),
      .i_sb_report_valid   (sb_report_valid[READER_GC]),
      .i_sb_report         (sb_report),
      .i_sb_event_valid    (sb_event_valid),
      .i_sb_event_op       (sb_event_op),
      .i_sb_event          (sb_event),
      .o_sb_update_valid   (gc_update_valid),
      .i_sb_update_ready   (gc_update_ready),
      .o_sb_update         (gc_update),
      .o_victim_clear_valid(victim_clear_valid),
      .i_victim_clear_ready(victim_clear_ready),
      .o_victim_clear      (victim_clear),
      .i_tracker_idle      (tracker_idle),
      .o_drain_sb          (drain_sb),
      .i_drain_busy        (drain_busy),
      .o_reloc_valid       (reloc_valid),
      .i_reloc_ready       (reloc_ready),
      .o_reloc             (reloc),
      .i_reloc_done_valid  (reloc_done_valid),
      .i_reloc_done        (reloc_done),
      .o_gc_pad            (gc_pad),
      .o_pacing            (pacing),
      .o_host_grant        (host_grant),
      .i_grant_take_valid  (grant_take_valid),
      .i_grant_take_slots  (grant_take_slots),
      .o_buffer_valid      (buffer_valid[BUFFER_GC]),
      .i_buffer_ready      (buffer_ready[BUFFER_GC]),
      .o_buffer            (buffer[BUFFER_GC]),
      .i_dies_ready        (counted_dies_ready),
      .o_die_valid         (die_cmd_valid[DIE_UNIT_GC]),
      .i_die_ready         (die_cmd_ready[DIE_UNIT_GC]),
      .o_die               (die_cmd[DIE_UNIT_GC]),
      .i_status_valid      (die_status_valid[DIE_UNIT_GC]),
      .o_status_ready      (die_status_ready[DIE_UNIT_GC]),
      .i_status            (die_status),
      .o_dram_ar_valid     (dram_ar_valid[PORT_GC]),
      .i_dram_ar_ready     (dram_ar_ready[PORT_GC]),
      .o_dram_ar           (dram_ar[PORT_GC]),
      .i_dram_r_valid      (dram_r_valid[PORT_GC]),
      .o_dram_r_ready      (dram_r_ready[PORT_GC]),
      .i_dram_r            (dram_r),
      .o_lost_valid        (lost_valid),
      .i_lost_ready        (lost_ready),
      .o_lost              (lost),
      .i_lost_done_valid   (lost_done_valid),
      .i_lost_done_clear   (lost_done_clear),
      // counted for the registers, which keep no list of superblocks
      .o_quarantine_valid  (quarantine_valid),
      .i_quarantine_ready  (1'b1),
      .o_quarantine_sb     (),
      .o_checkpoint_request(checkpoint_gc_request),
      .o_collecting        (gc_collecting),
      .o_active            (gc_active),
      .o_dram_error        ()
  );

  dcf_valid_tracker #(
      .NUM_DIES            (NUM_DIES),
      .NUM_PLANES          (NUM_PLANES),
      .NUM_SBS             (NUM_SBS),
      .CHECKPOINT_ALLOWANCE(checkpoint_allowance(NUM_DIES, NUM_PLANES, NUM_SBS, NUM_WLS, NUM_LBAS))
  ) u_valid (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_bitmap_page           (config_bits.bitmap_base),
      .i_reserve               (config_bits.reserve),
      .i_mounted               (mounted),
      .i_epoch_closes          (config_bits.epoch_closes),
      .i_valid_op_valid        (valid_op_valid),
      .o_valid_op_ready        (valid_op_ready),
      .i_valid_op              (valid_op),
      .i_replay_valid          (replay_valid),
      .o_replay_ready          (replay_ready),
      .i_replay                (replay),
      .i_rebuild_valid         (rebuild_valid),
      .o_rebuild_ready         (rebuild_ready),
      .i_rebuild               (rebuild),
      .i_victim_clear_valid    (victim_clear_valid),
      .o_victim_clear_ready    (victim_clear_ready),
      .i_victim_clear          (victim_clear),
      .i_pool_req_valid        (pool_req_valid),
      .o_pool_req_ready        (pool_req_ready),
      .i_pool_req_stream       (pool_req_stream),
      .i_pool_req_redrive      (pool_req_redrive),
      .o_gate_sb               (gate_sb),
      .i_gate_held             (gate_held),
      .o_pool_grant_valid      (pool_grant_valid),
      .o_pool_grant_sb         (pool_grant_sb),
      .o_pool_count            (pool_count),
      .o_pool_low              (pool_low),
      .i_checkpoint_pool_valid (checkpoint_pool_valid),
      .o_checkpoint_pool_ready (checkpoint_pool_ready),
      .o_checkpoint_grant_valid(checkpoint_grant_valid),
      .o_no_superblock         (no_superblock),
      .i_sb_closed_valid       (sb_closed_valid),
      .o_sb_closed_ready       (sb_closed_ready),
      .i_sb_closed_sb          (sb_closed_sb),
      .i_sb_update_valid       (sb_update_valid),
      .o_sb_update_ready       (sb_update_ready),
      .i_sb_update             (sb_update),
      .i_sb_read_valid         (sb_read_valid),
      .o_sb_read_ready         (sb_read_ready),
      .i_sb_read_sb            (sb_read_sb),
      .o_sb_report_valid       (sb_report_valid),
      .o_sb_report             (sb_report),
      .o_sb_event_valid        (sb_event_valid),
      .o_sb_event_op           (sb_event_op),
      .o_sb_event_previous     (sb_event_previous),
      .o_sb_event              (sb_event),
      .o_sb_event_epoch_end    (sb_event_epoch_end),
      .i_sb_event_room         (sb_event_room),
      .i_format_clear          (format_clear),
      .i_format_valid          (format_valid),
      .o_format_ready          (format_ready),
      .i_format_sb             (format_sb),
      .i_format_usable         (format_usable),
      .i_seq_next              (seq_next),
      .i_durable_seq           (durable_seq),
      .i_gate_timeout          (config_bits.erase_gate_timeout),
      .o_gate_barrier_valid    (gate_barrier_valid),
      .i_gate_barrier_ready    (gate_barrier_ready),
      .o_gate_barrier_target   (gate_barrier_target),
      .i_gate_barrier_done     (gate_barrier_done),
      .o_epoch_flip            (epoch_flip),
      .i_epoch_drained         (epoch_drained),
      // no status field for the gated count
      .o_gated_count           (),
      .o_dram_ar_valid         (dram_ar_valid[PORT_VALID]),
      .i_dram_ar_ready         (dram_ar_ready[PORT_VALID]),
      .o_dram_ar               (dram_ar[PORT_VALID]),
      .i_dram_r_valid          (dram_r_valid[PORT_VALID]),
      .o_dram_r_ready          (dram_r_ready[PORT_VALID]),
      .i_dram_r                (dram_r),
      .o_dram_aw_valid         (dram_aw_valid[PORT_VALID]),
      .i_dram_aw_ready         (dram_aw_ready[PORT_VALID]),
      .o_dram_aw               (dram_aw[PORT_VALID]),
      .o_dram_w_valid          (dram_w_valid[PORT_VALID]),
      .i_dram_w_ready          (dram_w_ready[PORT_VALID]),
      .o_dram_w                (dram_w[PORT_VALID]),
      .i_dram_b_valid          (dram_b_valid[PORT_VALID]),
      .o_dram_b_ready          (dram_b_ready[PORT_VALID]),
      .i_dram_b                (dram_b),
      .i_drain_sb              (drain_sb),
      .o_drain_busy            (drain_busy),
      .o_idle                  (tracker_idle),
      .o_dram_error            ()
  );

  dcf_format #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_format (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (format_start),
      .i_precleared      (format_precleared),
      .i_map_page        (config_bits.map_base),
      .i_bitmap_page     (config_bits.bitmap_base),
      .i_read_count_page (config_bits.read_count_base),
      .i_bad_block_page  (config_bits.bad_block_base),
      .o_busy            (format_busy),
      .o_done            (format_engine_done),
      .o_fail            (format_engine_fail),
      .o_fail_cause      (format_engine_cause),
      .i_tracker_idle    (tracker_idle),
      .o_tracker_clear   (format_clear),
      .o_tracker_valid   (format_valid),
      .i_tracker_ready   (format_ready),
      .o_tracker_sb      (format_sb),
      .o_tracker_usable  (format_usable),
      .o_alloc_start     (alloc_start),
      .o_seq_load        (format_seq_load),
      .o_seq_start       (format_seq_start),
      .o_dram_ar_valid   (format_ar_valid),
      .i_dram_ar_ready   (dram_ar_ready[PORT_MOUNT]),
      .o_dram_ar         (format_ar),
      .i_dram_r_valid    (dram_r_valid[PORT_MOUNT] && format_busy),
      .o_dram_r_ready    (format_r_ready),
      .i_dram_r          (dram_r),
      .o_dram_aw_valid   (format_aw_valid),
      .i_dram_aw_ready   (dram_aw_ready[PORT_MOUNT]),
      .o_dram_aw         (format_aw),
      .o_dram_w_valid    (format_w_valid),
      .i_dram_w_ready    (dram_w_ready[PORT_MOUNT]),
      .o_dram_w          (format_w),
      .i_dram_b_valid    (dram_b_valid[PORT_MOUNT] && format_busy),
      .o_dram_b_ready    (format_b_ready),
      .i_dram_b          (dram_b),
      .o_dram_error_valid(),
      .o_dram_error      ()
  );

  // mount and format share DRAM client 4 and never run at the same time
  assign seq_load = format_seq_load || mount_seq_load;
  assign seq_start = format_seq_load ? format_seq_start : mount_seq_start;
  assign dram_ar_valid[PORT_MOUNT] = format_busy ? format_ar_valid : mount_ar_valid;
  assign dram_ar[PORT_MOUNT] = format_busy ? format_ar : mount_ar;
  assign dram_aw_valid[PORT_MOUNT] = format_busy ? format_aw_valid : mount_aw_valid;
  assign dram_aw[PORT_MOUNT] = format_busy ? format_aw : mount_aw;
  assign dram_w_valid[PORT_MOUNT] = format_busy ? format_w_valid : mount_w_valid;
  assign dram_w[PORT_MOUNT] = format_busy ? format_w : mount_w;
  assign dram_r_ready[PORT_MOUNT] = format_busy ? format_r_ready : mount_r_ready;
  assign dram_b_ready[PORT_MOUNT] = format_busy ? format_b_ready : mount_b_ready;

  // Format ends with the checkpoint unit's first root, asked for once every stream has opened
  // its first superblock so that the root names them. A stream or the checkpoint that finds no
  // superblock ends it at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      format_request_r <= 1'b0;
      format_root_r <= 1'b0;
    end else begin
      if (format_engine_done) begin
        format_request_r <= 1'b1;
        format_root_r <= 1'b1;
      end else if (no_superblock || (format_request_r && alloc_running && format_root_ready)) begin
        format_request_r <= 1'b0;
      end
      if (format_root_r && (no_superblock || (!format_request_r && (root_done || root_fail)))) begin
        format_root_r <= 1'b0;
      end
    end
  end

  assign format_done = format_root_r && !format_request_r && root_done;
  assign format_fail = format_engine_fail ||
      (format_root_r && (no_superblock || (!format_request_r && root_fail)));
  assign format_cause = format_engine_fail ? format_engine_cause :
      (no_superblock ? FATAL_NO_SUPERBLOCK : FATAL_ROOT_WRITE);

  // The register reader is shared with the checkpoint unit's table reads and changes hands only
  // while no report is outstanding.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_owner_r <= 1'b0;
      table_outstanding_r <= 1'b0;
    end else begin
      if (sb_read_valid[READER_REGS] && sb_read_ready[READER_REGS]) begin
        table_outstanding_r <= 1'b1;
      end else if (sb_report_valid[READER_REGS]) begin
        table_outstanding_r <= 1'b0;
      end
      if (!table_outstanding_r && !(sb_read_valid[READER_REGS] && sb_read_ready[READER_REGS])) begin
        if (table_read_valid) begin
          table_owner_r <= 1'b1;
        end else if (regs_read_valid) begin
          table_owner_r <= 1'b0;
        end
      end
    end
  end

  assign sb_read_valid[READER_REGS] = !table_outstanding_r &&
      (table_owner_r ? table_read_valid : regs_read_valid);
  assign sb_read_sb[READER_REGS] = table_owner_r ? table_read_sb : regs_read_sb;
  assign table_read_ready = table_owner_r && !table_outstanding_r && sb_read_ready[READER_REGS];
  assign regs_read_ready = !table_owner_r && !table_outstanding_r && sb_read_ready[READER_REGS];
  assign table_report_valid = table_owner_r && sb_report_valid[READER_REGS];
  assign regs_report_valid = !table_owner_r && sb_report_valid[READER_REGS];

  // state updates of the GC engine and the checkpoint unit, one whole update at a time
  assign update_pick = update_hold_r ? update_checkpoint_r :
      (checkpoint_update_valid && (!gc_update_valid || !update_checkpoint_r));
  assign sb_update_valid = update_pick ? checkpoint_update_valid : gc_update_valid;
  assign sb_update = update_pick ? checkpoint_update : gc_update;
  assign checkpoint_update_ready = update_pick && sb_update_ready;
  assign gc_update_ready = !update_pick && sb_update_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_hold_r <= 1'b0;
      update_checkpoint_r <= 1'b0;
    end else begin
      update_hold_r <= sb_update_valid && !sb_update_ready;
      if (sb_update_valid) begin
        update_checkpoint_r <= update_pick;
      end
    end
  end

  // The span is compared with no allowance for changes in flight, so the throttle is never set
  // without the span trigger of a checkpoint. The margin takes every change that can still commit.
  assign throttle_span = SEQ_W'({config_bits.sort_size, 8'h00}) - SEQ_W'(unsigned'(THROTTLE_MARGIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r <= '0;
      throttle_r <= 1'b0;
    end else begin
      span_r <= seq_next - committed.s0;
      throttle_r <= mounted && span_r >= throttle_span;
    end
  end

  dcf_checkpoint #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_checkpoint (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_map_page              (config_bits.map_base),
      .i_bitmap_page           (config_bits.bitmap_base),
      .i_bad_block_page        (config_bits.bad_block_base),
      .i_read_count_page       (config_bits.read_count_base),
      .i_scratch_page          (config_bits.scratch_base),
      .i_checkpoint_opens      (config_bits.checkpoint_opens),
      .i_enable                (mounted),
      .i_request               (checkpoint_start),
      .i_gc_request            (checkpoint_gc_request),
      .i_stream_open           (pool_grant_valid),
      .i_span_ok               (span_ok),
      .i_gc_active             (gc_active),
      .i_no_victim             (no_victim),
      .i_seq_next              (seq_next),
      .i_stream_sb             (stream_sb),
      .i_stream_members        (stream_members),
      .i_dwl_open_valid        (dwl_open_valid && dwl_open_ready),
      .i_dwl_open              (dwl_open),
      .i_dwl_done_valid        (journal_done_valid && journal_done_ready),
      .i_dwl_done              (journal_done),
      .o_clean_start           (clean_start),
      .i_clean_done            (clean_done),
      .i_writeback_fail        (writeback_fail),
      .i_tracker_idle          (tracker_idle),
      .o_table_read_valid      (table_read_valid),
      .i_table_read_ready      (table_read_ready),
      .o_table_read_sb         (table_read_sb),
      .i_table_report_valid    (table_report_valid),
      .i_table_report          (sb_report),
      .o_pool_req_valid        (checkpoint_pool_valid),
      .i_pool_req_ready        (checkpoint_pool_ready),
      .i_pool_grant_valid      (checkpoint_grant_valid),
      .i_pool_grant_sb         (pool_grant_sb),
      .i_no_superblock         (no_superblock),
      .o_sb_update_valid       (checkpoint_update_valid),
      .i_sb_update_ready       (checkpoint_update_ready),
      .o_sb_update             (checkpoint_update),
      .i_sb_event_valid        (sb_event_valid),
      .i_sb_event_op           (sb_event_op),
      .i_sb_event_previous     (sb_event_previous),
      .i_sb_event              (sb_event),
      .o_barrier_valid         (checkpoint_barrier_valid),
      .i_barrier_ready         (checkpoint_barrier_ready),
      .o_barrier_target        (checkpoint_barrier_target),
      .i_barrier_done          (checkpoint_barrier_done),
      .o_s0_load               (s0_load),
      .o_s0                    (s0),
      .i_cursor_load           (cursor_load),
      .i_cursor                (mount_cursor),
      .i_committed_load        (committed_load),
      .i_committed             (mount_committed),
      .i_mount_root_valid      (mount_root_valid),
      .i_mount_checkpoint_valid(mount_checkpoint_valid),
      .i_mount_positions       (mount_positions),
      .o_mount_root_ready      (mount_root_ready),
      .i_format_valid          (format_request_r && alloc_running),
      .o_format_ready          (format_root_ready),
      .o_root_done             (root_done),
      .o_root_fail             (root_fail),
      .o_cursor                (root_cursor),
      .o_committed             (committed),
      .o_checkpointing         (checkpointing),
      .o_done                  (checkpoint_done),
      .o_fail                  (checkpoint_fail),
      .o_media_fail_valid      (checkpoint_failure_valid),
      .o_media_fail_erase      (checkpoint_failure_erase),
      .o_media_fail            (checkpoint_failure),
      .i_dies_ready            (counted_dies_ready),
      .i_dies_open             (die_open),
      .o_die_valid             (die_cmd_valid[DIE_UNIT_CKPT]),
      .i_die_ready             (die_cmd_ready[DIE_UNIT_CKPT]),
      .o_die                   (die_cmd[DIE_UNIT_CKPT]),
      .i_status_valid          (die_status_valid[DIE_UNIT_CKPT]),
      .o_status_ready          (die_status_ready[DIE_UNIT_CKPT]),
      .i_status                (die_status),
      .o_dram_ar_valid         (dram_ar_valid[PORT_CKPT]),
      .i_dram_ar_ready         (dram_ar_ready[PORT_CKPT]),
      .o_dram_ar               (dram_ar[PORT_CKPT]),
      .i_dram_r_valid          (dram_r_valid[PORT_CKPT]),
      .o_dram_r_ready          (dram_r_ready[PORT_CKPT]),
      .i_dram_r                (dram_r),
      .o_dram_aw_valid         (dram_aw_valid[PORT_CKPT]),
      .i_dram_aw_ready         (dram_aw_ready[PORT_CKPT]),
      .o_dram_aw               (dram_aw[PORT_CKPT]),
      .o_dram_w_valid          (dram_w_valid[PORT_CKPT]),
      .i_dram_w_ready          (dram_w_ready[PORT_CKPT]),
      .o_dram_w                (dram_w[PORT_CKPT]),
      .i_dram_b_valid          (dram_b_valid[PORT_CKPT]),
      .o_dram_b_ready          (dram_b_ready[PORT_CKPT]),
      .i_dram_b                (dram_b)
  );

  dcf_mount #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_mount (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (mount_start),
      .i_config                (config_bits),
      .o_busy                  (),
      .o_mounted               (),
      .o_done                  (mount_done),
      .o_fail                  (mount_fail),
      .o_fail_cause            (mount_cause),
      .o_summary_lost          (summary_lost),
      .o_die_valid             (die_cmd_valid[DIE_UNIT_MOUNT]),
      .i_die_ready             (die_cmd_ready[DIE_UNIT_MOUNT]),
      .o_die                   (die_cmd[DIE_UNIT_MOUNT]),
      .i_die_ready_bits        (counted_dies_ready),
      .i_die_open              (die_open),
      .i_status_valid          (die_status_valid[DIE_UNIT_MOUNT]),
      .o_status_ready          (die_status_ready[DIE_UNIT_MOUNT]),
      .i_status                (die_status),
      .o_pad_fail_valid        (pad_fail_valid),
      .o_pad_fail              (pad_fail),
      .o_dram_ar_valid         (mount_ar_valid),
      .i_dram_ar_ready         (dram_ar_ready[PORT_MOUNT] && !format_busy),
      .o_dram_ar               (mount_ar),
      .i_dram_r_valid          (dram_r_valid[PORT_MOUNT] && !format_busy),
      .o_dram_r_ready          (mount_r_ready),
      .i_dram_r                (dram_r),
      .o_dram_aw_valid         (mount_aw_valid),
      .i_dram_aw_ready         (dram_aw_ready[PORT_MOUNT] && !format_busy),
      .o_dram_aw               (mount_aw),
      .o_dram_w_valid          (mount_w_valid),
      .i_dram_w_ready          (dram_w_ready[PORT_MOUNT] && !format_busy),
      .o_dram_w                (mount_w),
      .i_dram_b_valid          (dram_b_valid[PORT_MOUNT] && !format_busy),
      .o_dram_b_ready          (mount_b_ready),
      .i_dram_b                (dram_b),
      // the DRAM port reports every error response
      .o_dram_error_valid      (),
      .o_dram_error            (),
      .o_cursor_load           (cursor_load),
      .o_cursor                (mount_cursor),
      .o_committed_load        (committed_load),
      .o_committed             (mount_committed),
      .o_replay_valid          (replay_valid),
      .i_replay_ready          (replay_ready),
      .o_replay                (replay),
      .i_tracker_idle          (tracker_idle),
      .o_seq_load              (mount_seq_load),
      .o_seq_start             (mount_seq_start),
      .o_resume_load           (resume_load),
      .o_resume                (resume),
      .o_mount_root_valid      (mount_root_valid),
      .o_mount_checkpoint_valid(mount_checkpoint_valid),
      .o_mount_positions       (mount_positions),
      .i_mount_root_ready      (mount_root_ready),
      .i_root_done             (root_done && !format_root_r),
      .i_root_fail             (root_fail && !format_root_r),
      .i_no_superblock         (no_superblock),
      .o_rebuild_valid         (rebuild_valid),
      .i_rebuild_ready         (rebuild_ready),
      .o_rebuild               (rebuild)
  );

  dcf_health #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .CREDIT_W  (dcf_journal_pkg::NOSLOT_COUNT_W)
  ) u_health (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_bbt_page             (config_bits.bad_block_base),
      .i_count_page           (config_bits.read_count_base),
      .i_scratch_page         (config_bits.scratch_base),
      .i_read_disturb         (config_bits.read_disturb),
      .i_corrected_limit      (config_bits.corrected_limit),
      .i_seq_next             (seq_next),
      .i_poison_valid         (poison_valid),
      .o_poison_ready         (poison_ready),
      .i_poison               (poison),
      .i_poison_credit        (poison_credit),
      .o_poison_credit_take   (poison_credit_take),
      .o_poison_credit_return (poison_credit_return),
      .i_throttle             (throttle_r),
      .o_map_valid            (map_req_valid[MAP_CLIENT_HEALTH]),
      .i_map_ready            (map_req_ready[MAP_CLIENT_HEALTH]),
      .o_map                  (map_req[MAP_CLIENT_HEALTH]),
      .i_map_resp_valid       (map_resp_valid),
      .i_map_resp             (map_resp),
      .i_program_fail_valid   (program_fail_valid),
      .i_program_fail         (program_fail),
      .i_erase_fail_valid     (erase_fail_valid),
      .i_erase_fail           (erase_fail),
      .i_checkpoint_fail_valid(checkpoint_failure_valid),
      .i_checkpoint_fail_erase(checkpoint_failure_erase),
      .i_checkpoint_fail      (checkpoint_failure),
      .i_mount_fail_valid     (pad_fail_valid),
      .i_mount_fail           (pad_fail),
      .o_retire_valid         (retire_valid),
      .i_retire_ready         (retire_ready),
      .o_retire               (retire),
      .i_lost_valid           (lost_valid),
      .o_lost_ready           (lost_ready),
      .i_lost                 (lost),
      .o_refresh_valid        (refresh_valid),
      .i_refresh_ready        (refresh_ready),
      .o_refresh              (refresh),
      .o_sb_read_valid        (sb_read_valid[READER_HEALTH]),
      .i_sb_read_ready        (sb_read_ready[READER_HEALTH]),
      .o_sb_read_sb           (sb_read_sb[READER_HEALTH]),
      .i_sb_report_valid      (sb_report_valid[READER_HEALTH]),
      .i_sb_report            (sb_report),
      // every die command beat and every status taken from the channel controllers
      .i_snoop_cmd_valid      (o_die_valid),
      .i_snoop_cmd_first      (o_die_first),
      .i_snoop_cmd_beat       (o_die_beat),
      .i_snoop_status_valid   (i_status_valid && o_status_ready),
      .i_snoop_status         (i_status),
      .i_dies_ready           (i_die_ready),
      .i_dies_open            (die_open),
      .o_die_valid            (die_cmd_valid[DIE_UNIT_HEALTH]),
      .i_die_ready            (die_cmd_ready[DIE_UNIT_HEALTH]),
      .o_die                  (die_cmd[DIE_UNIT_HEALTH]),
      .i_status_valid         (die_status_valid[DIE_UNIT_HEALTH]),
      .o_status_ready         (die_status_ready[DIE_UNIT_HEALTH]),
      .i_status               (die_status),
      .o_dram_ar_valid        (dram_ar_valid[PORT_HEALTH]),
      .i_dram_ar_ready        (dram_ar_ready[PORT_HEALTH]),
      .o_dram_ar              (dram_ar[PORT_HEALTH]),
      .i_dram_r_valid         (dram_r_valid[PORT_HEALTH]),
      .o_dram_r_ready         (dram_r_ready[PORT_HEALTH]),
      .i_dram_r               (dram_r),
      .o_dram_aw_valid        (dram_aw_valid[PORT_HEALTH]),
      .i_dram_aw_ready        (dram_aw_ready[PORT_HEALTH]),
      .o_dram_aw              (dram_aw[PORT_HEALTH]),
      .o_dram_w_valid         (dram_w_valid[PORT_HEALTH]),
      .i_dram_w_ready         (dram_w_ready[PORT_HEALTH]),
      .o_dram_w               (dram_w[PORT_HEALTH]),
      .i_dram_b_valid         (dram_b_valid[PORT_HEALTH]),
      .o_dram_b_ready         (dram_b_ready[PORT_HEALTH]),
      .i_dram_b               (dram_b),
      // no statistics or interrupt block yet
      .o_lost_report_valid    (lost_done_valid),
      .o_lost_report          (),
      .o_lost_done_clear      (lost_done_clear),
      .o_media_error_valid    (media_error_valid),
      .o_media_error          (media_error),
      .o_count_hold           (count_hold),
      .o_dram_error           (),
      .o_idle                 ()
  );

  // journal die client, reserved

  dcf_die_port #(
      .NUM_DIES(NUM_DIES)
  ) u_die_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmd_valid       (die_cmd_valid),
      .o_cmd_ready       (die_cmd_ready),
      .i_cmd             (die_cmd),
      .o_die_valid       (o_die_valid),
      .o_die_id          (o_die_id),
      .o_die_first       (o_die_first),
      .o_die_last        (o_die_last),
      .o_die_beat        (o_die_beat),
      .i_die_ready       (i_die_ready),
      .i_die_idle        (i_die_idle),
      .o_die_open        (die_open),
      .i_status_valid    (i_status_valid),
      .o_status_ready    (o_status_ready),
      .i_status          (i_status),
      .o_status_valid    (die_status_valid),
      .i_status_ready    (die_status_ready),
      .o_status          (die_status),
      .i_epoch_flip      (epoch_flip),
      .o_epoch           (read_epoch),
      .i_read_begin_valid(read_begin_valid),
      .i_read_begin_epoch(read_begin_epoch),
      .i_read_end_valid  (read_end_valid),
      .i_read_end_epoch  (read_end_epoch),
      .o_epoch_drained   (epoch_drained),
      .o_dies_idle       (dies_idle),
      .o_slots_data      (port_slots_data),
      .o_slots_relocation(port_slots_relocation),
      .o_slots_padding   (port_slots_padding),
      .o_slots_summary   (port_slots_summary),
      .o_slots_checkpoint(port_slots_checkpoint),
      .o_nand_read       (port_nand_read),
      .o_nand_program    (port_nand_program),
      .o_nand_erase      (port_nand_erase),
      .o_program_fail    (port_program_fail),
      .o_erase_fail      (port_erase_fail),
      .o_uncorrectable   (port_uncorrectable)
  );

  dcf_dram_port u_dram_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ar_valid         (dram_ar_valid),
      .o_ar_ready         (dram_ar_ready),
      .i_ar               (dram_ar),
      .i_aw_valid         (dram_aw_valid),
      .o_aw_ready         (dram_aw_ready),
      .i_aw               (dram_aw),
      .i_w_valid          (dram_w_valid),
      .o_w_ready          (dram_w_ready),
      .i_w                (dram_w),
      .o_r_valid          (dram_r_valid),
      .i_r_ready          (dram_r_ready),
      .o_r                (dram_r),
      .o_b_valid          (dram_b_valid),
      .i_b_ready          (dram_b_ready),
      .o_b                (dram_b),
      .o_read_error_valid (dram_read_error_valid),
      .o_read_error       (dram_read_error),
      .o_write_error_valid(dram_write_error_valid),
      .o_write_error      (dram_write_error),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready)
  );

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic                   victim_mark;
  logic        [SB_W-1:0] marked_sb_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the header fields of a read are checked
  die_header_t            gc_read;
  /* verilator lint_on UNUSEDSIGNAL */

  assign victim_mark = sb_update_valid && sb_update_ready && sb_update.kind == SB_UPDATE_STATE &&
      sb_update.state == SB_COLLECTING;
  assign gc_read = die_header_t'(die_cmd[DIE_UNIT_GC].data);

  always_ff @(posedge i_clk) begin
    if (victim_mark) begin
      marked_sb_r <= sb_update.sb;
    end
  end

  // victims and their slots
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_open_victim
    assert property (victim_mark && alloc_running |-> sb_update.sb != stream_sb[stream])
    else $error("GC victim is the open superblock of a stream");

    assert property (victim_clear_valid && alloc_running |-> victim_clear.block != stream_sb[stream])
    else $error("GC clear in the open superblock of a stream");
  end

  assert property (victim_valid && victim_found |-> int'(victim_sb) >= ROOT_SBS &&
                   int'(victim_sb) < NUM_SBS)
  else $error("victim outside the data superblocks");

  assert property (victim_mark |-> mounted)
  else $error("GC victim taken while unmounted");

  assert property (reloc_valid |-> reloc.victim.block == marked_sb_r)
  else $error("relocation from a superblock that is not the victim");

  assert property (victim_clear_valid |-> victim_clear.block == marked_sb_r)
  else $error("GC clear outside the victim");

  // GC die reads and buffer messages
  assert property (die_cmd_valid[DIE_UNIT_GC] |-> die_cmd[DIE_UNIT_GC].first &&
                   die_cmd[DIE_UNIT_GC].last && gc_read.kind == DIE_READ &&
                   gc_read.ctx.unit == DIE_UNIT_GC && !gc_read.priority_read &&
                   gc_read.block == marked_sb_r)
  else $error("GC die command is not a one-beat read of the victim");

  assert property (buffer_valid[BUFFER_GC] |-> buffer[BUFFER_GC].op == BUFFER_RELEASE)
  else $error("GC engine sent a retain");

  // pacing
  assert property (grant_take_valid != '0 |-> pacing)
  else $error("host stream took a grant while GC is not pacing");

`endif

endmodule
