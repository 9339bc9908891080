module dcf_mount
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // mount needs only the layout bases
    input  regs_config_t                    i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_busy,
    output logic                            o_mounted,
    output logic                            o_done,
    output logic                            o_fail,
    output fatal_cause_e                    o_fail_cause,
    output logic                            o_summary_lost,
    output logic                            o_die_valid,
    input  logic                            i_die_ready,
    output die_beat_t                       o_die,
    input  logic             [MAX_DIES-1:0] i_die_ready_bits,
    input  logic             [MAX_DIES-1:0] i_die_open,
    input  logic                            i_status_valid,
    output logic                            o_status_ready,
    input  die_status_t                     i_status,
    output logic                            o_pad_fail_valid,
    output media_fail_t                     o_pad_fail,
    output logic                            o_dram_ar_valid,
    input  logic                            i_dram_ar_ready,
    output dram_cmd_t                       o_dram_ar,
    input  logic                            i_dram_r_valid,
    output logic                            o_dram_r_ready,
    input  dram_rbeat_t                     i_dram_r,
    output logic                            o_dram_aw_valid,
    input  logic                            i_dram_aw_ready,
    output dram_cmd_t                       o_dram_aw,
    output logic                            o_dram_w_valid,
    input  logic                            i_dram_w_ready,
    output dram_wbeat_t                     o_dram_w,
    input  logic                            i_dram_b_valid,
    output logic                            o_dram_b_ready,
    input  dram_bresp_t                     i_dram_b,
    output logic                            o_dram_error_valid,
    output dram_error_t                     o_dram_error,
    output logic                            o_cursor_load,
    output root_cursor_t                    o_cursor,
    output logic                            o_committed_load,
    output checkpoint_info_t                o_committed,
    output logic                            o_replay_valid,
    input  logic                            i_replay_ready,
    output valid_op_t                       o_replay,
    input  logic                            i_tracker_idle,
    output logic                            o_seq_load,
    output logic             [   SEQ_W-1:0] o_seq_start,
    output logic                            o_resume_load,
    output resume_position_t [ STREAMS-1:0] o_resume,
    output logic                            o_mount_root_valid,
    output logic                            o_mount_checkpoint_valid,
    output root_position_t   [ STREAMS-1:0] o_mount_positions,
    input  logic                            i_mount_root_ready,
    input  logic                            i_root_done,
    input  logic                            i_root_fail,
    input  logic                            i_no_superblock,
    output logic                            o_rebuild_valid,
    input  logic                            i_rebuild_ready,
    output sb_report_t                      o_rebuild
);

  localparam logic [AXI_ID_W-1:0] MOUNT_ID = {~AXI_ID_MAP_CACHE, DRAM_CLIENT_MOUNT, 2'b00};
  localparam int INFO_BEATS = ROOT_RESUME_ENTRY - ROOT_CHECKPOINT_ENTRY;
  localparam int ENTRY_BYTES_W = 4;

  typedef enum logic [3:0] {
    MOUNT_IDLE,
    MOUNT_ROOT,
    MOUNT_INFO_ASK,
    MOUNT_INFO_TAKE,
    MOUNT_CLEAR,
    MOUNT_LOAD,
    MOUNT_SCAN,
    MOUNT_REPLAY,
    MOUNT_REBUILD,
    MOUNT_RESUME,
    MOUNT_NOTE,
    MOUNT_MOUNTED,
    MOUNT_FAIL
  } mount_state_e;

  mount_state_e                                          state_r;
  fatal_cause_e                                          cause_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // mount needs only the layout bases
  regs_config_t                                          config_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  fail_r;
  logic                                                  info_error_r;

  // list of failed mount pads in DRAM
  logic             [DRAM_PAGE_W-1:0]                    retired_page_r;
  logic             [RETIRED_COUNT_W-1:0]                retired_count;
  logic                                                  pad_failed_r;
  retired_pad_t                                          note_r;
  logic                                                  note_aw_sent_r;
  logic                                                  note_w_sent_r;
  logic                                                  note_full;

  // working pages
  logic             [DRAM_PAGE_W-1:0]                    root_page_r;

  // root search
  logic                                                  root_start;
  logic                                                  root_done;
  logic                                                  root_fail;
  fatal_cause_e                                          root_cause;
  root_cursor_t                                          cursor;
  /* verilator lint_off UNUSEDSIGNAL */
  // the body is read again from DRAM, so only S0, the size and fresh are taken here
  root_header_t                                          header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  root_die_valid;
  die_beat_t                                             root_die;
  logic                                                  root_ar_valid;
  dram_cmd_t                                             root_ar;

  // root body
  logic             [DRAM_PAGE_W-1:0]                    summary_page_r;
  logic             [DRAM_PAGE_W-1:0]                    tail_page_r;

  // scan
  logic                                                  scan_done;
  logic                                                  scan_fail;
  logic                                                  scan_repeated;
  logic                                                  scan_die_valid;
  die_beat_t                                             scan_die;
  logic                                                  scan_ar_valid;
  logic                                                  scan_aw_valid;
  logic                                                  scan_w_valid;
  dram_cmd_t                                             scan_ar;
  logic                                                  scan_protect_valid;
  logic             [       SB_W-1:0]                    scan_protect_sb;
  logic                                                  summary_lost;
  logic             [      SEQ_W-1:0]                    seq_resume;
  logic             [      SEQ_W-1:0]                    replay_count;

  // replay
  logic                                                  replay_done;
  logic                                                  replayed_r;
  logic                                                  rebuild_start;
  logic                                                  replay_fail;
  logic                                                  replay_ar_valid;
  dram_cmd_t                                             replay_ar;
  logic                                                  replay_aw_valid;
  dram_cmd_t                                             replay_aw;
  logic                                                  replay_w_valid;
  dram_wbeat_t                                           replay_w;
  logic                                                  replay_op_valid;

  // rebuild
  logic             [    MAX_SBS-1:0]                    scanned_r;
  logic             [    MAX_SBS-1:0]                    touched_r;
  logic             [    STREAMS-1:0][MEMBER_MASK_W-1:0] resume_members;
  logic             [    STREAMS-1:0][     MAX_DIES-1:0] resume_dropped;
  logic             [    STREAMS-1:0][     MAX_DIES-1:0] resume_skipped;

  // resume
  logic             [DRAM_PAGE_W-1:0]                    staging_page_r;
  logic                                                  resume_done;
  logic                                                  resume_fail;
  fatal_cause_e                                          resume_cause;
  logic                                                  resume_die_valid;
  die_beat_t                                             resume_die;
  logic                                                  resume_ar_valid;
  dram_cmd_t                                             resume_ar;
  logic                                                  resume_aw_valid;
  dram_cmd_t                                             resume_aw;
  logic                                                  resume_w_valid;
  dram_wbeat_t                                           resume_w;
  logic                                                  mount_checkpoint_valid;
  logic                                                  mount_root_valid;
  logic                                                  done_r;
  logic             [    STREAMS-1:0]                    in_place;
  logic             [    STREAMS-1:0][         SB_W-1:0] fresh_sb;
  logic                                                  rebuild_no_place;
  logic                                                  rebuild_done;
  logic                                                  rebuild_fail;
  logic                                                  rebuild_valid;
  logic                                                  rebuild_ar_valid;
  dram_cmd_t                                             rebuild_ar;
  dram_cmd_t                                             scan_aw;
  dram_wbeat_t                                           scan_w;
  logic             [    STREAMS-1:0][         SB_W-1:0] resume_sb;
  logic             [    STREAMS-1:0][           WL_W:0] resume_written;
  logic             [    STREAMS-1:0]                    resume_torn;

  logic             [            1:0]                    info_field_r;
  logic             [            2:0]                    info_position_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a position entry
  position_entry_t                                       info_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  checkpoint_info_t                                      committed_r;
  logic                                                  fresh_r;

  // clear of a fresh image's map and bitmap
  logic                                                  clear_start;
  logic                                                  clear_done;
  logic                                                  clear_fail;
  logic                                                  clear_aw_valid;
  dram_cmd_t                                             clear_aw;
  logic                                                  clear_w_valid;
  dram_wbeat_t                                           clear_w;

  // checkpoint load
  logic                                                  load_start;
  logic                                                  load_done;
  logic                                                  load_fail;
  logic                                                  load_die_valid;
  die_beat_t                                             load_die;
  logic                                                  load_ar_valid;
  dram_cmd_t                                             load_ar;

  logic                                                  dram_error;
  logic                                                  write_error;
  logic                                                  root_busy_r;
  logic                                                  seq_load_r;
  logic                                                  resume_load_r;
  logic             [         WL_W:0]                    continue_wl            [STREAMS];
  stream_position_t [    STREAMS-1:0]                    continue_at;
  logic                                                  load_start_r;
  logic                                                  cursor_load_r;
  logic                                                  committed_load_r;
  root_cursor_t                                          cursor_r;

  assign root_start = state_r == MOUNT_IDLE && i_start;
  assign load_start = (state_r == MOUNT_INFO_TAKE && i_dram_r_valid && i_dram_r.last &&
      i_dram_r.resp == AXI_RESP_OKAY && !info_error_r && !fresh_r) ||
      (state_r == MOUNT_CLEAR && clear_done);

  // The layout registers hold still during a mount. A register here starts the long compare
  // paths to the DRAM requests at a flop.
  always_ff @(posedge i_clk) begin
    config_r <= i_config;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_page_r <= '0;
      summary_page_r <= '0;
      tail_page_r <= '0;
      staging_page_r <= '0;
      retired_page_r <= '0;
    end else if (root_start) begin
      root_page_r <= config_r.scratch_base + SCRATCH_MOUNT_ROOT;
      summary_page_r <= config_r.scratch_base + SCRATCH_MOUNT_SUMMARY;
      tail_page_r <= config_r.scratch_base + SCRATCH_MOUNT_TAIL;
      staging_page_r <= config_r.scratch_base + SCRATCH_ROOT_STAGING;
      retired_page_r <= config_r.scratch_base + SCRATCH_MOUNT_RETIRED;
    end
  end

  dcf_mount_root #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS)
  ) u_root (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (state_r == MOUNT_ROOT && !root_busy_r),
      .i_root_page     (root_page_r),
      .o_done          (root_done),
      .o_fail          (root_fail),
      .o_fail_cause    (root_cause),
      .o_cursor        (cursor),
      .o_header        (header),
      .o_die_valid     (root_die_valid),
      .i_die_ready     (i_die_ready),
      .o_die           (root_die),
      .i_die_ready_bits(i_die_ready_bits),
      .i_die_open      (i_die_open),
      .i_status_valid  (i_status_valid && state_r == MOUNT_ROOT),
      .i_status        (i_status),
      .o_dram_ar_valid (root_ar_valid),
      .i_dram_ar_ready (i_dram_ar_ready),
      .o_dram_ar       (root_ar),
      .i_dram_r_valid  (i_dram_r_valid && state_r == MOUNT_ROOT),
      .i_dram_r        (i_dram_r)
  );

  // A fresh image has no map or bitmap part, and both read as zero.
  dcf_mount_clear #(
      .NUM_DIES(NUM_DIES),
      .NUM_SBS (NUM_SBS),
      .NUM_WLS (NUM_WLS),
      .NUM_LBAS(NUM_LBAS)
  ) u_clear (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (clear_start),
      .i_map_page     (config_r.map_base),
      .i_bitmap_page  (config_r.bitmap_base),
      .o_done         (clear_done),
      .o_fail         (clear_fail),
      .o_dram_aw_valid(clear_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (clear_aw),
      .o_dram_w_valid (clear_w_valid),
      .i_dram_w_ready (i_dram_w_ready),
      .o_dram_w       (clear_w),
      .i_dram_b_valid (i_dram_b_valid && state_r == MOUNT_CLEAR),
      .i_dram_b       (i_dram_b)
  );

  assign clear_start = state_r == MOUNT_INFO_TAKE && i_dram_r_valid && i_dram_r.last &&
      i_dram_r.resp == AXI_RESP_OKAY && !info_error_r && fresh_r;

  dcf_mount_load #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS),
      .NUM_LBAS  (NUM_LBAS)
  ) u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (load_start_r),
      .i_fresh          (fresh_r),
      .i_sbs_used       (committed_r.sbs_used),
      .i_sbs            (committed_r.sbs),
      .i_root_page      (root_page_r),
      .i_map_page       (config_r.map_base),
      .i_bitmap_page    (config_r.bitmap_base),
      .i_bad_block_page (config_r.bad_block_base),
      .i_read_count_page(config_r.read_count_base),
      .i_table_page     (config_r.scratch_base),
      .o_done           (load_done),
      .o_fail           (load_fail),
      .o_die_valid      (load_die_valid),
      .i_die_ready      (i_die_ready),
      .o_die            (load_die),
      .i_die_ready_bits (i_die_ready_bits),
      .i_die_open       (i_die_open),
      .i_status_valid   (i_status_valid && state_r == MOUNT_LOAD),
      .i_status         (i_status),
      .o_dram_ar_valid  (load_ar_valid),
      .i_dram_ar_ready  (i_dram_ar_ready),
      .o_dram_ar        (load_ar),
      .i_dram_r_valid   (i_dram_r_valid && state_r == MOUNT_LOAD),
      .i_dram_r         (i_dram_r)
  );

  dcf_mount_scan #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_WLS   (NUM_WLS)
  ) u_scan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (state_r == MOUNT_LOAD && load_done),
      .i_s0            (committed_r.s0),
      .i_streams       (committed_r.streams),
      .i_root_page     (root_page_r),
      .i_summary_page  (summary_page_r),
      .i_tail_page     (tail_page_r),
      .i_sort_page     (config_r.sort_base),
      .i_sort_size     (config_r.sort_size),
      .i_bad_block_page(config_r.bad_block_base),
      .i_retired_page  (retired_page_r),
      .o_retired_count (retired_count),
      .o_done          (scan_done),
      .o_fail          (scan_fail),
      .o_summary_lost  (summary_lost),
      .o_repeated      (scan_repeated),
      .o_seq_resume    (seq_resume),
      .o_replay_count  (replay_count),
      .o_resume_sb     (resume_sb),
      .o_resume_written(resume_written),
      .o_resume_members(resume_members),
      .o_resume_dropped(resume_dropped),
      .o_resume_skipped(resume_skipped),
      .o_resume_torn   (resume_torn),
      .o_protect_valid (scan_protect_valid),
      .i_protect_ready (1'b1),
      .o_protect_sb    (scan_protect_sb),
      .o_die_valid     (scan_die_valid),
      .i_die_ready     (i_die_ready),
      .o_die           (scan_die),
      .i_die_ready_bits(i_die_ready_bits),
      .i_die_open      (i_die_open),
      .i_status_valid  (i_status_valid && state_r == MOUNT_SCAN),
      .i_status        (i_status),
      .o_dram_ar_valid (scan_ar_valid),
      .i_dram_ar_ready (i_dram_ar_ready),
      .o_dram_ar       (scan_ar),
      .i_dram_r_valid  (i_dram_r_valid && state_r == MOUNT_SCAN),
      .i_dram_r        (i_dram_r),
      .o_dram_aw_valid (scan_aw_valid),
      .i_dram_aw_ready (i_dram_aw_ready),
      .o_dram_aw       (scan_aw),
      .o_dram_w_valid  (scan_w_valid),
      .i_dram_w_ready  (i_dram_w_ready),
      .o_dram_w        (scan_w),
      .i_dram_b_valid  (i_dram_b_valid && state_r == MOUNT_SCAN),
      .i_dram_b        (i_dram_b)
  );

  dcf_mount_replay u_replay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (state_r == MOUNT_SCAN && scan_done),
      .i_s0           (committed_r.s0),
      .i_count        (replay_count),
      .i_sort_page    (config_r.sort_base),
      .i_map_page     (config_r.map_base),
      .o_done         (replay_done),
      .o_fail         (replay_fail),
      .o_replay_valid (replay_op_valid),
      .i_replay_ready (i_replay_ready),
      .o_replay       (o_replay),
      .o_dram_ar_valid(replay_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (replay_ar),
      .i_dram_r_valid (i_dram_r_valid && state_r == MOUNT_REPLAY),
      .i_dram_r       (i_dram_r),
      .o_dram_aw_valid(replay_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (replay_aw),
      .o_dram_w_valid (replay_w_valid),
      .i_dram_w_ready (i_dram_w_ready),
      .o_dram_w       (replay_w),
      .i_dram_b_valid (i_dram_b_valid && state_r == MOUNT_REPLAY),
      .i_dram_b       (i_dram_b)
  );

  // DRAM writes of the running step, none while in reset
  always_comb begin
    o_dram_aw_valid = scan_aw_valid;
    o_dram_aw = scan_aw;
    o_dram_w_valid = scan_w_valid;
    o_dram_w = scan_w;
    if (state_r == MOUNT_CLEAR) begin
      o_dram_aw_valid = clear_aw_valid;
      o_dram_aw = clear_aw;
      o_dram_w_valid = clear_w_valid;
      o_dram_w = clear_w;
    end else if (state_r == MOUNT_REPLAY) begin
      o_dram_aw_valid = replay_aw_valid;
      o_dram_aw = replay_aw;
      o_dram_w_valid = replay_w_valid;
      o_dram_w = replay_w;
    end else if (state_r == MOUNT_RESUME) begin
      o_dram_aw_valid = resume_aw_valid;
      o_dram_aw = resume_aw;
      o_dram_w_valid = resume_w_valid;
      o_dram_w = resume_w;
    end else if (state_r == MOUNT_NOTE) begin
      o_dram_aw_valid = !note_aw_sent_r && !note_full;
      o_dram_aw = '{tag: '0, addr: page_address(retired_page_r) +
          (AXI_ADDR_W'(retired_count) << ENTRY_BYTES_W), len: '0};
      o_dram_w_valid = !note_w_sent_r && !note_full;
      o_dram_w = '{data: note_r, strb: '1, last: 1'b1};
    end
    o_dram_aw_valid = o_dram_aw_valid && i_rst_n;
    o_dram_w_valid  = o_dram_w_valid && i_rst_n;
  end
  assign o_replay_valid = replay_op_valid && i_rst_n;
  assign o_dram_b_ready = i_rst_n;

  // scanned superblocks, protected by the rebuild
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scanned_r <= '0;
    end else if (root_start) begin
      scanned_r <= '0;
    end else if (scan_protect_valid) begin
      scanned_r[scan_protect_sb] <= 1'b1;
    end
  end

  // superblocks whose bitmap replay changes, counted again by the rebuild
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touched_r <= '0;
    end else if (root_start) begin
      touched_r <= '0;
    end else if (o_replay_valid && i_replay_ready) begin
      if (o_replay.clear) begin
        touched_r[o_replay.clear_ppa.block] <= 1'b1;
      end
      if (o_replay.set) begin
        touched_r[o_replay.set_ppa.block] <= 1'b1;
      end
    end
  end

  dcf_mount_rebuild #(
      .NUM_DIES(NUM_DIES),
      .NUM_SBS (NUM_SBS),
      .NUM_WLS (NUM_WLS)
  ) u_rebuild (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (rebuild_start),
      .i_bitmap_page   (config_r.bitmap_base),
      .i_table_page    (config_r.scratch_base),
      .i_sbs_used      (committed_r.sbs_used),
      .i_checkpoint_sbs(committed_r.sbs),
      .i_scanned       (scanned_r),
      .i_touched       (touched_r),
      .i_resume_open   (in_place),
      .i_resume_sb     (resume_sb),
      .i_fresh_need    (~in_place),
      .o_fresh_sb      (fresh_sb),
      .o_done          (rebuild_done),
      .o_fail          (rebuild_fail),
      .o_no_place      (rebuild_no_place),
      .o_rebuild_valid (rebuild_valid),
      .i_rebuild_ready (i_rebuild_ready),
      .o_rebuild       (o_rebuild),
      .o_dram_ar_valid (rebuild_ar_valid),
      .i_dram_ar_ready (i_dram_ar_ready),
      .o_dram_ar       (rebuild_ar),
      .i_dram_r_valid  (i_dram_r_valid && state_r == MOUNT_REBUILD),
      .i_dram_r        (i_dram_r)
  );

  assign o_rebuild_valid = rebuild_valid && i_rst_n;

  // The popcount reads the bitmap from DRAM, so it waits until the tracker has written back every
  // replay operation.
  assign rebuild_start   = state_r == MOUNT_REPLAY && (replay_done || replayed_r) && i_tracker_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != MOUNT_REPLAY) begin
      replayed_r <= 1'b0;
    end else if (replay_done) begin
      replayed_r <= 1'b1;
    end
  end

  dcf_mount_resume #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES)
  ) u_resume (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (state_r == MOUNT_REBUILD && rebuild_done),
      .i_resume                (continue_at),
      .i_members               (resume_members),
      .i_dropped               (resume_dropped),
      .i_skipped               (resume_skipped),
      .i_fresh                 (~in_place),
      .i_bad_block_page        (config_r.bad_block_base),
      .i_pad_page              (summary_page_r),
      .i_root_page             (root_page_r),
      .i_staging_page          (staging_page_r),
      .o_done                  (resume_done),
      .o_fail                  (resume_fail),
      .o_fail_cause            (resume_cause),
      .o_mount_root_valid      (mount_root_valid),
      .o_mount_checkpoint_valid(mount_checkpoint_valid),
      .o_positions             (o_mount_positions),
      .i_mount_root_ready      (i_mount_root_ready),
      .i_root_done             (i_root_done),
      .i_root_fail             (i_root_fail),
      .i_no_superblock         (i_no_superblock),
      .o_die_valid             (resume_die_valid),
      .i_die_ready             (i_die_ready),
      .o_die                   (resume_die),
      .i_die_ready_bits        (i_die_ready_bits),
      .i_die_open              (i_die_open),
      .i_status_valid          (i_status_valid && state_r == MOUNT_RESUME),
      .i_status                (i_status),
      .o_pad_fail_valid        (o_pad_fail_valid),
      .o_pad_fail              (o_pad_fail),
      .o_dram_ar_valid         (resume_ar_valid),
      .i_dram_ar_ready         (i_dram_ar_ready),
      .o_dram_ar               (resume_ar),
      .i_dram_r_valid          (i_dram_r_valid && state_r == MOUNT_RESUME),
      .i_dram_r                (i_dram_r),
      .o_dram_aw_valid         (resume_aw_valid),
      .i_dram_aw_ready         (i_dram_aw_ready),
      .o_dram_aw               (resume_aw),
      .o_dram_w_valid          (resume_w_valid),
      .i_dram_w_ready          (i_dram_w_ready),
      .o_dram_w                (resume_w),
      .i_dram_b_valid          (i_dram_b_valid && state_r == MOUNT_RESUME),
      .i_dram_b                (i_dram_b)
  );

  assign o_mount_root_valid = mount_root_valid && i_rst_n;
  assign o_mount_checkpoint_valid = mount_checkpoint_valid && i_rst_n;

  // die and DRAM clients of the running step
  always_comb begin
    o_die_valid = 1'b0;
    o_die = '0;
    o_dram_ar_valid = 1'b0;
    o_dram_ar = '0;
    case (state_r)
      MOUNT_ROOT: begin
        o_die_valid = root_die_valid;
        o_die = root_die;
        o_dram_ar_valid = root_ar_valid;
        o_dram_ar = root_ar;
      end
      MOUNT_INFO_ASK: begin
        o_dram_ar_valid = 1'b1;
        o_dram_ar.addr = page_address(root_page_r);
        o_dram_ar.addr[ENTRY_BYTES_W+:7] = 7'(ROOT_CHECKPOINT_ENTRY);
        o_dram_ar.len = AXI_LEN_W'(INFO_BEATS - 1);
      end
      MOUNT_LOAD: begin
        o_die_valid = load_die_valid;
        o_die = load_die;
        o_dram_ar_valid = load_ar_valid;
        o_dram_ar = load_ar;
      end
      MOUNT_SCAN: begin
        o_die_valid = scan_die_valid;
        o_die = scan_die;
        o_dram_ar_valid = scan_ar_valid;
        o_dram_ar = scan_ar;
      end
      MOUNT_REPLAY: begin
        o_dram_ar_valid = replay_ar_valid;
        o_dram_ar = replay_ar;
      end
      MOUNT_REBUILD: begin
        o_dram_ar_valid = rebuild_ar_valid;
        o_dram_ar = rebuild_ar;
      end
      MOUNT_RESUME: begin
        o_die_valid = resume_die_valid;
        o_die = resume_die;
        o_dram_ar_valid = resume_ar_valid;
        o_dram_ar = resume_ar;
      end
      MOUNT_IDLE, MOUNT_INFO_TAKE, MOUNT_CLEAR, MOUNT_NOTE, MOUNT_MOUNTED, MOUNT_FAIL: ;
      default: ;
    endcase
    o_dram_ar.tag = DRAM_TAG_W'(0);
    o_die_valid = o_die_valid && i_rst_n;
    o_dram_ar_valid = o_dram_ar_valid && i_rst_n;
  end

  assign o_status_ready = i_rst_n;
  assign o_dram_r_ready = i_rst_n;
  assign info_entry = position_entry_t'(i_dram_r.data);
  assign dram_error = i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MOUNT_IDLE;
      cause_r <= FATAL_NONE;
      fail_r <= 1'b0;
      done_r <= 1'b0;
      seq_load_r <= 1'b0;
      resume_load_r <= 1'b0;
      root_busy_r <= 1'b0;
      info_field_r <= '0;
      info_position_r <= '0;
      info_error_r <= 1'b0;
      load_start_r <= 1'b0;
      cursor_load_r <= 1'b0;
      committed_load_r <= 1'b0;
      fresh_r <= 1'b0;
      cursor_r <= '0;
    end else begin
      fail_r <= 1'b0;
      done_r <= 1'b0;
      seq_load_r <= 1'b0;
      resume_load_r <= 1'b0;
      load_start_r <= load_start;
      cursor_load_r <= 1'b0;
      committed_load_r <= 1'b0;
      case (state_r)
        MOUNT_IDLE: begin
          if (i_start) begin
            state_r <= MOUNT_ROOT;
            root_busy_r <= 1'b0;
          end
        end

        MOUNT_ROOT: begin
          root_busy_r <= 1'b1;
          if (root_done) begin
            state_r <= MOUNT_INFO_ASK;
            cursor_r <= cursor;
            cursor_load_r <= 1'b1;
            fresh_r <= header.fresh;
          end else if (root_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= root_cause;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_INFO_ASK: begin
          info_field_r <= '0;
          info_position_r <= '0;
          info_error_r <= 1'b0;
          if (i_dram_ar_ready) begin
            state_r <= MOUNT_INFO_TAKE;
          end
        end

        // checkpoint superblocks and stream positions, three entries each
        MOUNT_INFO_TAKE: begin
          if (i_dram_r_valid) begin
            info_field_r <= (info_field_r == 2'd2) ? 2'd0 : info_field_r + 1'b1;
            if (info_field_r == 2'd2) begin
              info_position_r <= info_position_r + 1'b1;
            end
            if (dram_error) begin
              info_error_r <= 1'b1;
            end
            if (i_dram_r.last) begin
              if (dram_error || info_error_r) begin
                state_r <= MOUNT_FAIL;
                cause_r <= FATAL_CHECKPOINT_READ;
                fail_r  <= 1'b1;
              end else begin
                state_r <= fresh_r ? MOUNT_CLEAR : MOUNT_LOAD;
                committed_load_r <= 1'b1;
              end
            end
          end
        end

        MOUNT_CLEAR: begin
          if (clear_done) begin
            state_r <= MOUNT_LOAD;
          end else if (clear_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= FATAL_CHECKPOINT_READ;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_LOAD: begin
          if (load_done) begin
            state_r <= MOUNT_SCAN;
          end else if (load_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= FATAL_CHECKPOINT_READ;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_FAIL: begin
          if (i_start) begin
            state_r <= MOUNT_ROOT;
            root_busy_r <= 1'b0;
          end
        end

        MOUNT_SCAN: begin
          if (scan_done) begin
            state_r <= MOUNT_REPLAY;
          end else if (scan_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= scan_repeated ? FATAL_SEQ_REPEATED : FATAL_CHECKPOINT_READ;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_REPLAY: begin
          if (rebuild_start) begin
            state_r <= MOUNT_REBUILD;
          end else if (replay_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= FATAL_CHECKPOINT_READ;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_REBUILD: begin
          if (rebuild_done) begin
            state_r <= MOUNT_RESUME;
            seq_load_r <= 1'b1;
          end else if (rebuild_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= rebuild_no_place ? FATAL_NO_OPEN_PLACE : FATAL_CHECKPOINT_READ;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_RESUME: begin
          if (resume_done) begin
            state_r <= MOUNT_MOUNTED;
            resume_load_r <= 1'b1;
            done_r <= 1'b1;
          end else if (resume_fail && pad_failed_r) begin
            state_r <= MOUNT_NOTE;
            cause_r <= resume_cause;
          end else if (resume_fail) begin
            state_r <= MOUNT_FAIL;
            cause_r <= resume_cause;
            fail_r  <= 1'b1;
          end
        end

        // the failed pad joins the list before mount reports the failure
        MOUNT_NOTE: begin
          if (note_full || (i_dram_b_valid && note_aw_sent_r && note_w_sent_r)) begin
            state_r <= MOUNT_FAIL;
            fail_r  <= 1'b1;
          end
        end

        MOUNT_MOUNTED: ;
        default: ;
      endcase
    end
  end

  // A reset keeps DRAM but the next load puts back the checkpoint's bad-block table, and the
  // RETIRE records of the pad reach NAND only after a mount succeeds. The list keeps the pad for
  // every mount under the same checkpoint, whose S0 marks its entries.
  assign note_full = retired_count == RETIRED_COUNT_W'(unsigned'(RETIRED_ENTRIES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_failed_r <= 1'b0;
      note_r <= '0;
      note_aw_sent_r <= 1'b0;
      note_w_sent_r <= 1'b0;
    end else begin
      if (root_start) begin
        pad_failed_r <= 1'b0;
      end else if (o_pad_fail_valid) begin
        pad_failed_r <= 1'b1;
        note_r <= '{reserved: '0, fail: o_pad_fail, s0: committed_r.s0, magic: RETIRED_MAGIC};
      end
      if (state_r != MOUNT_NOTE) begin
        note_aw_sent_r <= 1'b0;
        note_w_sent_r  <= 1'b0;
      end else begin
        if (o_dram_aw_valid && i_dram_aw_ready) begin
          note_aw_sent_r <= 1'b1;
        end
        if (o_dram_w_valid && i_dram_w_ready) begin
          note_w_sent_r <= 1'b1;
        end
      end
    end
  end

  // positions of the root body
  always_ff @(posedge i_clk) begin
    if (state_r == MOUNT_ROOT && root_done) begin
      committed_r.s0 <= header.s0;
      committed_r.sbs_used <= header.checkpoint_sbs;
    end
    if (state_r == MOUNT_INFO_TAKE && i_dram_r_valid) begin
      if (info_position_r < 3'(unsigned'(CHECKPOINT_SBS))) begin
        if (info_field_r == 2'd0) begin
          committed_r.sbs[info_position_r[1:0]] <= info_entry.sb;
        end
      end else begin
        case (info_field_r)
          2'd0: begin
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))].sb <= info_entry.sb;
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))].wl <= info_entry.wl;
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))].die <= info_entry.die;
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))].valid <= info_entry.valid;
          end
          2'd1: begin
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))].members[AXI_DATA_W-1:0] <=
                i_dram_r.data;
          end
          default: begin
            committed_r.streams[info_position_r-3'(unsigned'(CHECKPOINT_SBS))]
                .members[MEMBER_MASK_W-1:AXI_DATA_W] <= i_dram_r.data;
          end
        endcase
      end
    end
  end

  // A stream continues in place two word lines above its highest written one, after a mount pad,
  // while that leaves room and the pad's word line reads erased, and otherwise at word line 0 of the
  // fresh superblock that the rebuild chose for it.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      continue_wl[stream] = resume_written[stream] + (WL_W + 1)'(2'd2);
      in_place[stream] = continue_wl[stream] <= (WL_W + 1)'(unsigned'(NUM_WLS - 2)) && !resume_torn[stream];
      continue_at[stream].open = 1'b1;
      continue_at[stream].sb = in_place[stream] ? resume_sb[stream] : fresh_sb[stream];
      continue_at[stream].wl = in_place[stream] ? continue_wl[stream][WL_W-1:0] : '0;
    end
  end

  // The allocator resumes with the mask and the skipped dies that the mount pads used, so the next
  // mount scans what the stream writes.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      o_resume[stream].open = continue_at[stream].open;
      o_resume[stream].sb = continue_at[stream].sb;
      o_resume[stream].wl = continue_at[stream].wl;
      o_resume[stream].members = o_mount_positions[stream].members;
      o_resume[stream].skipped = in_place[stream] ? resume_skipped[stream] : '0;
    end
  end

  assign o_seq_load = seq_load_r;
  assign o_seq_start = seq_resume;
  assign o_resume_load = resume_load_r;

  assign o_busy = state_r != MOUNT_IDLE && state_r != MOUNT_FAIL && state_r != MOUNT_MOUNTED;
  assign o_mounted = state_r == MOUNT_MOUNTED;
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_fail_cause = cause_r;
  assign o_summary_lost = summary_lost;
  // the steps keep no addresses, so errors are reported without one
  assign write_error = i_dram_b_valid && i_dram_b.resp != AXI_RESP_OKAY;
  assign o_dram_error_valid = dram_error || write_error;
  assign o_dram_error = '{write: !dram_error, id: MOUNT_ID, addr: '0};
  assign o_cursor_load = cursor_load_r;
  assign o_cursor = cursor_r;
  assign o_committed_load = committed_load_r;
  assign o_committed = committed_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dram_ar_valid |-> o_dram_ar.len == '0 ||
      state_r != MOUNT_ROOT)
  else $error("root entry read longer than one beat");
`endif

endmodule
