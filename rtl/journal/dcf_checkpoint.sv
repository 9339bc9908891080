module dcf_checkpoint
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic             [DRAM_PAGE_W-1:0]           i_map_page,
    input  logic             [DRAM_PAGE_W-1:0]           i_bitmap_page,
    input  logic             [DRAM_PAGE_W-1:0]           i_bad_block_page,
    input  logic             [DRAM_PAGE_W-1:0]           i_read_count_page,
    input  logic             [DRAM_PAGE_W-1:0]           i_scratch_page,
    input  logic             [           15:0]           i_checkpoint_opens,
    input  logic                                         i_enable,
    input  logic                                         i_request,
    input  logic                                         i_gc_request,
    input  logic                                         i_stream_open,
    input  logic                                         i_span_ok,
    input  logic                                         i_gc_active,
    input  logic                                         i_no_victim,
    input  logic             [      SEQ_W-1:0]           i_seq_next,
    input  logic             [    STREAMS-1:0][SB_W-1:0] i_stream_sb,
    input  member_mask_t     [    STREAMS-1:0]           i_stream_members,
    input  logic                                         i_dwl_open_valid,
    input  dwl_t                                         i_dwl_open,
    input  logic                                         i_dwl_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a failed die word line is finished as well
    input  dwl_done_t                                    i_dwl_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_clean_start,
    input  logic                                         i_clean_done,
    input  logic                                         i_writeback_fail,
    input  logic                                         i_tracker_idle,
    output logic                                         o_table_read_valid,
    input  logic                                         i_table_read_ready,
    output logic             [       SB_W-1:0]           o_table_read_sb,
    input  logic                                         i_table_report_valid,
    input  sb_report_t                                   i_table_report,
    output logic                                         o_pool_req_valid,
    input  logic                                         i_pool_req_ready,
    input  logic                                         i_pool_grant_valid,
    input  logic             [       SB_W-1:0]           i_pool_grant_sb,
    input  logic                                         i_no_superblock,
    output logic                                         o_sb_update_valid,
    input  logic                                         i_sb_update_ready,
    output sb_update_t                                   o_sb_update,
    input  logic                                         i_sb_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the kind of an event and the protection before it are used
    input  sb_op_t                                       i_sb_event_op,
    input  sb_info_t                                     i_sb_event_previous,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sb_report_t                                   i_sb_event,
    output logic                                         o_barrier_valid,
    input  logic                                         i_barrier_ready,
    output logic             [      SEQ_W-1:0]           o_barrier_target,
    input  logic                                         i_barrier_done,
    output logic                                         o_s0_load,
    output logic             [      SEQ_W-1:0]           o_s0,
    input  logic                                         i_cursor_load,
    input  root_cursor_t                                 i_cursor,
    input  logic                                         i_committed_load,
    input  checkpoint_info_t                             i_committed,
    input  logic                                         i_mount_root_valid,
    input  logic                                         i_mount_checkpoint_valid,
    input  root_position_t   [    STREAMS-1:0]           i_mount_positions,
    output logic                                         o_mount_root_ready,
    input  logic                                         i_format_valid,
    output logic                                         o_format_ready,
    output logic                                         o_root_done,
    output logic                                         o_root_fail,
    output root_cursor_t                                 o_cursor,
    output checkpoint_info_t                             o_committed,
    output logic                                         o_checkpointing,
    output logic                                         o_done,
    output logic                                         o_fail,
    output logic                                         o_media_fail_valid,
    output logic                                         o_media_fail_erase,
    output media_fail_t                                  o_media_fail,
    input  logic             [   MAX_DIES-1:0]           i_dies_ready,
    input  logic             [   MAX_DIES-1:0]           i_dies_open,
    output logic                                         o_die_valid,
    input  logic                                         i_die_ready,
    output die_beat_t                                    o_die,
    input  logic                                         i_status_valid,
    output logic                                         o_status_ready,
    input  die_status_t                                  i_status,
    output logic                                         o_dram_ar_valid,
    input  logic                                         i_dram_ar_ready,
    output dram_cmd_t                                    o_dram_ar,
    input  logic                                         i_dram_r_valid,
    output logic                                         o_dram_r_ready,
    input  dram_rbeat_t                                  i_dram_r,
    output logic                                         o_dram_aw_valid,
    input  logic                                         i_dram_aw_ready,
    output dram_cmd_t                                    o_dram_aw,
    output logic                                         o_dram_w_valid,
    input  logic                                         i_dram_w_ready,
    output dram_wbeat_t                                  o_dram_w,
    input  logic                                         i_dram_b_valid,
    output logic                                         o_dram_b_ready,
    input  dram_bresp_t                                  i_dram_b
);

  localparam int QUEUE_ADDR_W = (NUM_SBS > 1) ? $clog2(NUM_SBS) : 1;
  localparam logic [QUEUE_ADDR_W-1:0] QUEUE_LAST = QUEUE_ADDR_W'(NUM_SBS - 1);
  localparam int OUT_W = 8;
  localparam logic [SB_W:0] QUEUE_FULL = (SB_W + 1)'(NUM_SBS);
  localparam int SB_INDEX_W = 3;
  localparam logic [SB_INDEX_W-1:0] MAX_TAKEN = SB_INDEX_W'(CHECKPOINT_SBS);
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [SEQ_W-1:0] FRESH_S0 = SEQ_W'(1);
  localparam int POSITIONS = CHECKPOINT_SBS + STREAMS;
  localparam int FIRST_POSITION_ENTRY = 1;
  localparam int EXCLUDE_ENTRY = 94;

  // DRAM operations of dcf_checkpoint_dram
  localparam logic [2:0] DRAM_MASK = 3'd0;
  localparam logic [2:0] DRAM_PAGE = 3'd1;
  localparam logic [2:0] DRAM_EXCLUDE = 3'd2;
  localparam logic [2:0] DRAM_SEQ = 3'd3;
  localparam logic [2:0] DRAM_TABLE = 3'd4;
  localparam logic [SB_W:0] TABLE_END = (SB_W + 1)'(NUM_SBS);

  function automatic logic [MEMBER_MASK_W-1:0] configured_members();
    logic [MEMBER_MASK_W-1:0] members;
    members = '0;
    for (int die = 0; die < NUM_DIES; die++) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        members[die*MAX_PLANES+plane] = 1'b1;
      end
    end
    return members;
  endfunction

  function automatic logic [MAX_DIES-1:0] configured_dies();
    logic [MAX_DIES-1:0] dies;
    dies = '0;
    for (int die = 0; die < NUM_DIES; die++) begin
      dies[die] = 1'b1;
    end
    return dies;
  endfunction

  localparam logic [MEMBER_MASK_W-1:0] MEMBERS = configured_members();
  localparam logic [MAX_DIES-1:0] DIES = configured_dies();
  localparam logic [MAX_DIES-1:0] DIE_ONE = MAX_DIES'(1);
  localparam logic [MAX_DIES-1:0] DIE_TWO = MAX_DIES'(2);

  // lowest set bit of a die mask
  function automatic logic [DIE_W:0] lowest_die(input logic [MAX_DIES-1:0] dies);
    logic [DIE_W:0] found;
    found = '0;
    for (int die = MAX_DIES - 1; die >= 0; die--) begin
      if (dies[die]) begin
        found = {1'b1, DIE_W'(unsigned'(die))};
      end
    end
    return found;
  endfunction

  typedef enum logic [1:0] {
    MODE_CHECKPOINT,
    MODE_FORMAT,
    MODE_MOUNT
  } mode_e;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_RSB_MASK,
    ST_RSB_ERASE,
    ST_RSB_WAIT,
    ST_CAPTURE,
    ST_CLEAN,
    ST_DRAIN,
    ST_TABLE,
    ST_POOL,
    ST_GRANT,
    ST_SB_MASK,
    ST_SB_ERASE,
    ST_SB_PROGRAM,
    ST_IMAGE_WAIT,
    ST_BARRIER,
    ST_BARRIER_WAIT,
    ST_ROOT_PAGE,
    ST_ROOT_SEQ,
    ST_ROOT_EXCLUDE,
    ST_ROOT_PROGRAM,
    ST_ROOT_WAIT,
    ST_COMMIT,
    ST_RETIRE,
    ST_UNPROTECT,
    ST_ABANDON,
    ST_FINISH
  } state_e;

  state_e                                                   state_r;
  mode_e                                                    mode_r;
  logic                                                     fresh_r;
  logic                                                     for_mount_r;
  logic                                                     failed_r;
  logic                                                     issued_r;
  logic                                                     format_second_r;

  // triggers
  logic             [              15:0]                    opens_r;
  logic                                                     opens_restart;
  logic                                                     request_r;
  logic                                                     gc_request_r;
  logic                                                     reclaim_blocked;
  logic                                                     trigger;
  logic                                                     start;

  // the checkpoint being taken
  logic             [         SEQ_W-1:0]                    s0_r;
  root_position_t   [       STREAMS-1:0]                    positions_r;
  logic             [    SB_INDEX_W-1:0]                    taken_r;
  logic             [CHECKPOINT_SBS-1:0][         SB_W-1:0] sbs_r;
  logic             [CHECKPOINT_SBS-1:0][MEMBER_MASK_W-1:0] sb_members_r;
  logic             [         SEQ_W-1:0]                    barrier_target_r;
  logic                                                     writeback_failed_r;

  // superblock table
  logic                                                     table_write_r;
  logic                                                     table_wait_r;
  logic                                                     table_half_r;
  logic             [          SB_W-1:0]                    table_pair_r;
  sb_info_t                                                 table_low_r;
  sb_info_t                                                 table_high_r;
  logic             [            SB_W:0]                    table_sb;

  // roots
  root_cursor_t                                             cursor_r;
  checkpoint_info_t                                         committed_r;
  logic                                                     target_sb_r;
  logic             [      MAX_DIES-1:0]                    bad_dies_r;
  logic             [         SEQ_W-1:0]                    root_seq;
  logic             [           DIE_W:0]                    next_in_wl;
  logic             [           DIE_W:0]                    first_in_wl;
  logic             [           DIE_W:0]                    switch_first;
  logic             [           DIE_W:0]                    retry_first;

  // superblocks sent to the gate
  logic             [CHECKPOINT_SBS-1:0][         SB_W-1:0] retire_sbs_r;
  logic             [    SB_INDEX_W-1:0]                    retire_count_r;
  logic             [    SB_INDEX_W-1:0]                    retire_index_r;

  // superblocks whose protection ends at the next commit
  logic             [  QUEUE_ADDR_W-1:0]                    queue_head_r;
  logic             [  QUEUE_ADDR_W-1:0]                    queue_tail_r;
  logic             [            SB_W:0]                    queue_count_r;
  logic             [            SB_W:0]                    mark_r;
  logic                                                     queue_push;
  logic                                                     queue_pop;
  logic                                                     queue_read_r;
  logic                                                     queue_fetch;
  logic                                                     queue_fetch_r;
  logic             [          SB_W-1:0]                    unprotect_sb_r;
  logic             [          SB_W-1:0]                    queue_rdata;

  // stream position tracking
  logic             [       STREAMS-1:0]                    seen_r;
  logic             [       STREAMS-1:0][         SB_W-1:0] current_sb_r;
  logic             [       STREAMS-1:0][         WL_W-1:0] current_wl_r;
  logic             [       STREAMS-1:0][        DIE_W-1:0] current_die_r;
  logic             [       STREAMS-1:0][        OUT_W-1:0] current_out_r;
  logic             [       STREAMS-1:0][         SB_W-1:0] previous_sb_r;
  logic             [       STREAMS-1:0][MEMBER_MASK_W-1:0] current_members_r;
  logic             [       STREAMS-1:0][MEMBER_MASK_W-1:0] previous_members_r;
  logic             [       STREAMS-1:0][         WL_W-1:0] previous_wl_r;
  logic             [       STREAMS-1:0][        OUT_W-1:0] previous_out_r;
  root_position_t   [       STREAMS-1:0]                    position_now;

  // die and DRAM engines
  logic                                                     image_start;
  logic                                                     image_end;
  logic                                                     erase_valid;
  logic             [ MEMBER_MASK_W-1:0]                    erase_planes;
  logic             [          SB_W-1:0]                    erase_block;
  logic                                                     program_valid;
  logic                                                     root_valid;
  logic                                                     die_busy;
  logic             [              15:0]                    outstanding;
  logic                                                     clear_failures;
  logic                                                     die_failed;
  logic             [      MAX_DIES-1:0]                    failed_dies;
  logic                                                     root_status_valid;
  logic                                                     root_status_ok;
  logic                                                     place_root;
  logic             [               1:0]                    place;
  logic                                                     fail_root;
  logic             [               1:0]                    fail_place;
  logic             [          WL_W-1:0]                    fail_wl;
  logic                                                     dram_valid;
  logic             [               2:0]                    dram_op;
  logic             [          SB_W-1:0]                    dram_sb;
  logic                                                     dram_done;
  logic                                                     dram_error;
  logic             [ MEMBER_MASK_W-1:0]                    dram_bad;
  logic             [               7:0]                    entry_index;
  logic             [    AXI_DATA_W-1:0]                    entry;
  logic             [ MEMBER_MASK_W-1:0]                    bad_members;
  logic             [      MAX_DIES-1:0]                    bad_plane0;

  // triggers
  // Protected superblocks that leave an active GC without a victim start a checkpoint whenever
  // the unit is idle, because GC asks only once each time its lists run empty.
  assign reclaim_blocked = i_gc_active && i_no_victim && queue_count_r != '0;
  assign trigger = request_r || gc_request_r || !i_span_ok || reclaim_blocked ||
      (i_checkpoint_opens != '0 && opens_r >= i_checkpoint_opens);
  assign start = state_r == ST_IDLE && i_enable && trigger && !i_format_valid &&
      !i_mount_root_valid && !i_mount_checkpoint_valid;

  // The count starts again with every checkpoint, the fresh one of format included, because the
  // streams open their first superblocks before format asks for it.
  assign opens_restart = start || (state_r == ST_CAPTURE && (mode_r == MODE_FORMAT || for_mount_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opens_r <= '0;
    end else if (opens_restart) begin
      opens_r <= 16'(i_stream_open);
    end else if (i_stream_open && opens_r != '1) begin
      opens_r <= opens_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
      gc_request_r <= 1'b0;
    end else if (start) begin
      request_r <= i_request;
      gc_request_r <= i_gc_request;
    end else begin
      request_r <= request_r || i_request;
      gc_request_r <= gc_request_r || i_gc_request;
    end
  end

  // stream positions from the die word lines the allocator starts and finishes
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic opened;
    logic opened_new;
    logic done_current;
    logic done_previous;

    assign opened = i_dwl_open_valid && i_dwl_open.stream == stream_e'(stream);
    assign opened_new = opened && (!seen_r[stream] || i_dwl_open.sb != current_sb_r[stream]);
    assign done_current = i_dwl_done_valid && i_dwl_done.dwl.stream == stream_e'(stream) &&
        seen_r[stream] && i_dwl_done.dwl.sb == current_sb_r[stream];
    assign done_previous = i_dwl_done_valid && i_dwl_done.dwl.stream == stream_e'(stream) &&
        !done_current && i_dwl_done.dwl.sb == previous_sb_r[stream];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen_r[stream] <= 1'b0;
        current_out_r[stream] <= '0;
        previous_out_r[stream] <= '0;
      end else if (opened_new) begin
        seen_r[stream] <= 1'b1;
        previous_out_r[stream] <= current_out_r[stream] - OUT_W'(done_current);
        current_out_r[stream] <= OUT_W'(1);
      end else begin
        current_out_r[stream]  <= current_out_r[stream] + OUT_W'(opened) - OUT_W'(done_current);
        previous_out_r[stream] <= previous_out_r[stream] - OUT_W'(done_previous);
      end
    end

    always_ff @(posedge i_clk) begin
      if (opened_new) begin
        previous_sb_r[stream] <= current_sb_r[stream];
        previous_wl_r[stream] <= current_wl_r[stream];
        previous_members_r[stream] <= current_members_r[stream];
        current_members_r[stream] <= i_stream_members[stream];
      end
      if (opened) begin
        current_sb_r[stream]  <= i_dwl_open.sb;
        current_wl_r[stream]  <= i_dwl_open.wl;
        current_die_r[stream] <= i_dwl_open.die;
      end
    end

    // A stream has at most one die word line per die awaiting status, and it starts word line w
    // on a die only after word line w - 1 there is confirmed, so nothing older than one word
    // line before the newest start is unconfirmed.
    always_comb begin
      position_now[stream] = '0;
      position_now[stream].valid = 1'b1;
      if (!seen_r[stream]) begin
        position_now[stream].sb = i_stream_sb[stream];
        position_now[stream].members = i_stream_members[stream];
      end else if (previous_out_r[stream] != '0) begin
        position_now[stream].sb = previous_sb_r[stream];
        position_now[stream].wl = (previous_wl_r[stream] == '0) ? '0 : previous_wl_r[stream] - 1'b1;
        position_now[stream].members = previous_members_r[stream];
      end else if (current_sb_r[stream] != i_stream_sb[stream] && current_out_r[stream] == '0) begin
        position_now[stream].sb = i_stream_sb[stream];
        position_now[stream].members = i_stream_members[stream];
      end else begin
        position_now[stream].sb = current_sb_r[stream];
        position_now[stream].wl = (current_wl_r[stream] == '0) ? '0 : current_wl_r[stream] - 1'b1;
        position_now[stream].die = current_die_r[stream];
        position_now[stream].members = current_members_r[stream];
      end
    end
  end

  // members and bad dies from a bad-block row
  assign bad_members = dram_bad & MEMBERS;
  always_comb begin
    for (int die = 0; die < MAX_DIES; die++) begin
      bad_plane0[die] = dram_bad[die*MAX_PLANES];
    end
  end

  // root cursor helpers
  assign root_seq = cursor_r.root_seq + 1'b1;
  assign next_in_wl = lowest_die(
      ~cursor_r.excluded & DIES & ~((DIE_TWO << cursor_r.die) - DIE_ONE)
  );
  assign first_in_wl = lowest_die(~cursor_r.excluded & DIES);
  assign switch_first = lowest_die(~(bad_dies_r | failed_dies) & DIES);
  assign retry_first = lowest_die(~cursor_r.excluded & DIES & ~(DIE_ONE << cursor_r.die));

  // sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      mode_r <= MODE_CHECKPOINT;
      fresh_r <= 1'b0;
      for_mount_r <= 1'b0;
      failed_r <= 1'b0;
      issued_r <= 1'b0;
      format_second_r <= 1'b0;
      taken_r <= '0;
      writeback_failed_r <= 1'b0;
      retire_count_r <= '0;
      retire_index_r <= '0;
      cursor_r <= '0;
      committed_r <= '0;
    end else begin
      if (i_cursor_load) begin
        cursor_r <= i_cursor;
      end
      if (i_committed_load) begin
        committed_r <= i_committed;
      end

      case (state_r)
        ST_IDLE: begin
          issued_r <= 1'b0;
          failed_r <= 1'b0;
          taken_r <= '0;
          writeback_failed_r <= 1'b0;
          for_mount_r <= 1'b0;
          if (i_format_valid) begin
            mode_r <= MODE_FORMAT;
            fresh_r <= 1'b1;
            target_sb_r <= 1'b1;
            format_second_r <= 1'b0;
            state_r <= ST_RSB_MASK;
          end else if (i_mount_root_valid) begin
            mode_r  <= MODE_MOUNT;
            fresh_r <= 1'b0;
            state_r <= ST_ROOT_SEQ;
          end else if (i_mount_checkpoint_valid) begin
            mode_r <= MODE_CHECKPOINT;
            fresh_r <= 1'b0;
            for_mount_r <= 1'b1;
            state_r <= ST_CAPTURE;
          end else if (start) begin
            mode_r  <= MODE_CHECKPOINT;
            fresh_r <= 1'b0;
            state_r <= ST_CAPTURE;
          end
        end

        // erase a root superblock on plane 0 of every die that is not bad there
        ST_RSB_MASK: begin
          issued_r <= 1'b1;
          if (dram_done) begin
            issued_r <= 1'b0;
            bad_dies_r <= bad_plane0;
            state_r <= dram_error ? ST_ABANDON : ST_RSB_ERASE;
          end
        end
        ST_RSB_ERASE: begin
          issued_r <= 1'b1;
          if (issued_r && !die_busy) begin
            issued_r <= 1'b0;
            state_r  <= ST_RSB_WAIT;
          end
        end
        ST_RSB_WAIT: begin
          if (outstanding == '0) begin
            if (mode_r == MODE_FORMAT && !format_second_r) begin
              format_second_r <= 1'b1;
              target_sb_r <= 1'b0;
              state_r <= ST_RSB_MASK;
            end else begin
              cursor_r.root_sb <= target_sb_r;
              cursor_r.wl <= '0;
              cursor_r.full <= 1'b0;
              cursor_r.excluded <= bad_dies_r | failed_dies;
              cursor_r.die <= switch_first[DIE_W-1:0];
              if (!switch_first[DIE_W]) begin
                state_r <= ST_ABANDON;
              end else if (mode_r == MODE_FORMAT && taken_r == '0 && !failed_r) begin
                cursor_r.root_seq <= '0;
                state_r <= ST_CAPTURE;
              end else begin
                state_r <= ST_ROOT_EXCLUDE;
              end
            end
          end
        end

        // S0 and the stream positions
        ST_CAPTURE: begin
          s0_r <= fresh_r ? FRESH_S0 : i_seq_next;
          positions_r <= for_mount_r ? i_mount_positions : position_now;
          state_r <= ST_CLEAN;
        end

        // dirty map lines and bitmap writes reach DRAM
        ST_CLEAN: begin
          issued_r <= 1'b1;
          if (i_writeback_fail) begin
            writeback_failed_r <= 1'b1;
          end
          if (issued_r && i_clean_done) begin
            issued_r <= 1'b0;
            state_r  <= (writeback_failed_r || i_writeback_fail) ? ST_ABANDON : ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (i_tracker_idle) begin
            state_r <= ST_TABLE;
          end
        end

        // superblock table, two records per DRAM word
        ST_TABLE: begin
          if (table_write_r) begin
            issued_r <= 1'b1;
            if (dram_done) begin
              issued_r <= 1'b0;
              if (dram_error) begin
                state_r <= ST_ABANDON;
              end else if ({table_pair_r, 1'b1} >= TABLE_END - 1'b1) begin
                state_r <= ST_POOL;
              end
            end
          end
        end

        // image superblocks
        // Before MOUNTED a request that finds no superblock is never granted, so the format or
        // mount that asked for this checkpoint has given up.
        ST_POOL: begin
          if (taken_r == MAX_TAKEN || i_no_superblock) begin
            state_r  <= ST_IMAGE_WAIT;
            failed_r <= 1'b1;
          end else if (i_pool_req_ready) begin
            state_r <= ST_GRANT;
          end
        end
        ST_GRANT: begin
          if (i_pool_grant_valid) begin
            sbs_r[taken_r[1:0]] <= i_pool_grant_sb;
            taken_r <= taken_r + 1'b1;
            state_r <= ST_SB_MASK;
          end
        end
        ST_SB_MASK: begin
          issued_r <= 1'b1;
          if (dram_done) begin
            issued_r <= 1'b0;
            sb_members_r[taken_r[1:0]-1'b1] <= MEMBERS & ~bad_members;
            if (dram_error) begin
              failed_r <= 1'b1;
              state_r  <= ST_IMAGE_WAIT;
            end else begin
              state_r <= ST_SB_ERASE;
            end
          end
        end
        ST_SB_ERASE: begin
          issued_r <= 1'b1;
          if (issued_r && !die_busy) begin
            issued_r <= 1'b0;
            state_r  <= ST_SB_PROGRAM;
          end
        end
        ST_SB_PROGRAM: begin
          issued_r <= 1'b1;
          if (issued_r && !die_busy) begin
            issued_r <= 1'b0;
            state_r  <= (image_end || die_failed) ? ST_IMAGE_WAIT : ST_POOL;
          end
        end
        ST_IMAGE_WAIT: begin
          if (outstanding == '0) begin
            state_r <= (failed_r || die_failed) ? ST_ABANDON : ST_BARRIER;
          end
        end

        // records up to the barrier target are durable before the root
        ST_BARRIER: begin
          if (i_barrier_ready) begin
            state_r <= ST_BARRIER_WAIT;
          end
        end
        ST_BARRIER_WAIT: begin
          if (i_barrier_done) begin
            state_r <= ST_ROOT_PAGE;
          end
        end

        // root assembly and program
        ST_ROOT_PAGE, ST_ROOT_SEQ, ST_ROOT_EXCLUDE: begin
          issued_r <= 1'b1;
          if (dram_done) begin
            issued_r <= 1'b0;
            if (dram_error) begin
              state_r <= ST_ABANDON;
            end else begin
              state_r <= (state_r == ST_ROOT_SEQ) ? ST_ROOT_EXCLUDE : ST_ROOT_PROGRAM;
            end
          end
        end
        ST_ROOT_PROGRAM: begin
          if (cursor_r.full) begin
            target_sb_r <= !cursor_r.root_sb;
            state_r <= ST_RSB_MASK;
          end else begin
            state_r <= ST_ROOT_WAIT;
          end
        end
        ST_ROOT_WAIT: begin
          if (root_status_valid) begin
            if (root_status_ok) begin
              state_r <= ST_COMMIT;
            end else begin
              cursor_r.excluded[cursor_r.die] <= 1'b1;
              state_r <= ST_ROOT_EXCLUDE;
              if (next_in_wl[DIE_W]) begin
                cursor_r.die <= next_in_wl[DIE_W-1:0];
              end else if (cursor_r.wl != LAST_WL) begin
                cursor_r.wl   <= cursor_r.wl + 1'b1;
                cursor_r.die  <= retry_first[DIE_W-1:0];
                cursor_r.full <= !retry_first[DIE_W];
              end else begin
                cursor_r.full <= 1'b1;
              end
            end
          end
        end

        // commit, then the previous checkpoint to the gate and protections ended
        ST_COMMIT: begin
          cursor_r.root_seq <= root_seq;
          if (next_in_wl[DIE_W]) begin
            cursor_r.die <= next_in_wl[DIE_W-1:0];
          end else if (cursor_r.wl != LAST_WL && first_in_wl[DIE_W]) begin
            cursor_r.wl  <= cursor_r.wl + 1'b1;
            cursor_r.die <= first_in_wl[DIE_W-1:0];
          end else begin
            cursor_r.full <= 1'b1;
          end
          retire_index_r <= '0;
          if (mode_r == MODE_MOUNT) begin
            retire_count_r <= '0;
            state_r <= ST_FINISH;
          end else begin
            retire_sbs_r <= committed_r.sbs;
            retire_count_r <= committed_r.sbs_used;
            committed_r.s0 <= s0_r;
            committed_r.sbs_used <= taken_r;
            committed_r.sbs <= sbs_r;
            committed_r.streams <= positions_r;
            state_r <= ST_RETIRE;
          end
        end
        ST_RETIRE: begin
          if (retire_index_r == retire_count_r) begin
            state_r <= failed_r ? ST_FINISH : ST_UNPROTECT;
          end else if (i_sb_update_ready) begin
            retire_index_r <= retire_index_r + 1'b1;
          end
        end
        ST_UNPROTECT: begin
          if (mark_r == '0 && !queue_read_r && !queue_fetch_r) begin
            state_r <= ST_FINISH;
          end
        end
        ST_ABANDON: begin
          failed_r <= 1'b1;
          if (outstanding == '0 && !die_busy) begin
            retire_sbs_r <= sbs_r;
            retire_count_r <= taken_r;
            retire_index_r <= '0;
            state_r <= ST_RETIRE;
          end
        end
        ST_FINISH: state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IMAGE_WAIT) begin
      barrier_target_r <= i_seq_next;
    end
  end

  // Records are read one at a time through a shared reader, so a read is issued only when the
  // previous report is back.
  assign table_sb = {table_pair_r, table_half_r};
  assign o_table_read_valid = state_r == ST_TABLE && !table_write_r && !table_wait_r &&
      table_sb < TABLE_END && i_rst_n;
  assign o_table_read_sb = table_sb[SB_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_write_r <= 1'b0;
      table_wait_r  <= 1'b0;
      table_half_r  <= 1'b0;
      table_pair_r  <= '0;
    end else if (state_r != ST_TABLE) begin
      table_write_r <= 1'b0;
      table_wait_r  <= 1'b0;
      table_half_r  <= 1'b0;
      table_pair_r  <= '0;
    end else if (table_write_r) begin
      if (dram_done) begin
        table_write_r <= 1'b0;
        table_pair_r  <= table_pair_r + 1'b1;
      end
    end else if (table_wait_r) begin
      if (i_table_report_valid) begin
        table_wait_r  <= 1'b0;
        table_half_r  <= !table_half_r;
        table_write_r <= table_half_r;
      end
    end else if (table_sb >= TABLE_END) begin
      table_half_r  <= 1'b0;
      table_write_r <= 1'b1;
    end else if (i_table_read_ready) begin
      table_wait_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_TABLE && !table_write_r && !table_wait_r && table_sb >= TABLE_END) begin
      table_high_r <= '0;
    end else if (table_wait_r && i_table_report_valid) begin
      if (table_half_r) begin
        table_high_r <= i_table_report.info;
      end else begin
        table_low_r <= i_table_report.info;
      end
    end
  end

  // engine requests
  assign image_start = state_r == ST_DRAIN && i_tracker_idle;
  assign erase_valid = (state_r == ST_RSB_ERASE || state_r == ST_SB_ERASE) && !issued_r;
  assign program_valid = state_r == ST_SB_PROGRAM && !issued_r;
  assign root_valid = state_r == ST_ROOT_PROGRAM && !cursor_r.full;
  assign clear_failures = state_r == ST_IDLE || (state_r == ST_RSB_MASK && !issued_r);

  // image superblock in taken order, or the root superblock
  assign place_root = state_r inside {ST_RSB_ERASE, ST_ROOT_PROGRAM};
  assign place = (state_r == ST_RSB_ERASE) ? 2'(target_sb_r) :
      (state_r == ST_ROOT_PROGRAM) ? 2'(cursor_r.root_sb) : taken_r[1:0] - 1'b1;

  always_comb begin
    erase_block  = sbs_r[taken_r[1:0]-1'b1];
    erase_planes = sb_members_r[taken_r[1:0]-1'b1];
    if (state_r == ST_RSB_ERASE) begin
      erase_block  = SB_W'(target_sb_r);
      erase_planes = '0;
      for (int die = 0; die < NUM_DIES; die++) begin
        erase_planes[die*MAX_PLANES] = !bad_dies_r[die];
      end
    end
  end

  always_comb begin
    dram_valid = !issued_r && ((state_r inside {ST_RSB_MASK, ST_SB_MASK, ST_ROOT_PAGE,
        ST_ROOT_SEQ, ST_ROOT_EXCLUDE}) || (state_r == ST_TABLE && table_write_r));
    dram_op = DRAM_MASK;
    dram_sb = SB_W'(target_sb_r);
    if (state_r == ST_SB_MASK) begin
      dram_sb = sbs_r[taken_r[1:0]-1'b1];
    end else if (state_r == ST_ROOT_PAGE) begin
      dram_op = DRAM_PAGE;
    end else if (state_r == ST_ROOT_SEQ) begin
      dram_op = DRAM_SEQ;
    end else if (state_r == ST_ROOT_EXCLUDE) begin
      dram_op = DRAM_EXCLUDE;
    end else if (state_r == ST_TABLE) begin
      dram_op = DRAM_TABLE;
      dram_sb = table_pair_r;
    end
  end

  // root entries
  always_comb begin
    root_position_t position;
    entry = '0;
    if (entry_index == '0) begin
      entry[127:112] = ROOT_MAGIC;
      entry[111:80] = root_seq;
      entry[79:48] = s0_r;
      entry[47:41] = 7'(NUM_DIES);
      entry[40:38] = 3'(NUM_PLANES);
      entry[37:27] = 11'(NUM_SBS);
      entry[26:17] = 10'(NUM_WLS);
      entry[16:14] = taken_r;
      entry[13] = fresh_r;
    end else if (entry_index == 8'(unsigned'(EXCLUDE_ENTRY))) begin
      entry[MAX_DIES-1:0] = cursor_r.excluded;
    end
    for (int index = 0; index < POSITIONS; index++) begin
      if (index < CHECKPOINT_SBS) begin
        position = '0;
        position.sb = sbs_r[index];
        position.valid = SB_INDEX_W'(unsigned'(index)) < taken_r;
        position.members = position.valid ? sb_members_r[index] : '0;
      end else begin
        position = positions_r[index-CHECKPOINT_SBS];
      end
      if (position.valid) begin
        if (entry_index == 8'(unsigned'(FIRST_POSITION_ENTRY + 3 * index))) begin
          entry[127:118] = position.sb;
          entry[117:108] = position.wl;
          entry[107:102] = position.die;
          entry[101] = 1'b1;
        end else if (entry_index == 8'(unsigned'(FIRST_POSITION_ENTRY + 3 * index + 1))) begin
          entry = position.members[AXI_DATA_W-1:0];
        end else if (entry_index == 8'(unsigned'(FIRST_POSITION_ENTRY + 3 * index + 2))) begin
          entry = position.members[MEMBER_MASK_W-1:AXI_DATA_W];
        end
      end
    end

    // the superblock table reuses the write data path
    if (state_r == ST_TABLE) begin
      entry[63:0]   = 64'(table_low_r);
      entry[127:64] = 64'(table_high_r);
    end
  end

  // protection queue
  assign queue_push = i_sb_event_valid && i_rst_n &&
      ((i_sb_event_op.kind == SB_OP_CLOSE && i_sb_event.info.is_protected) ||
       (i_sb_event_op.kind == SB_OP_PROTECT && !i_sb_event_previous.is_protected &&
        i_sb_event.info.state inside {SB_CLOSED, SB_GATED}));
  assign queue_pop = state_r == ST_UNPROTECT && queue_read_r && i_sb_update_ready;
  assign queue_fetch = state_r == ST_UNPROTECT && !queue_read_r && !queue_fetch_r && mark_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_count_r <= '0;
      queue_read_r <= 1'b0;
      queue_fetch_r <= 1'b0;
      mark_r <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_r <= (queue_tail_r == QUEUE_LAST) ? '0 : queue_tail_r + 1'b1;
      end
      if (queue_pop) begin
        queue_head_r <= (queue_head_r == QUEUE_LAST) ? '0 : queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (SB_W + 1)'(queue_push) - (SB_W + 1)'(queue_pop);

      if (state_r == ST_CAPTURE) begin
        mark_r <= queue_count_r;
      end else if (queue_fetch) begin
        mark_r <= mark_r - 1'b1;
      end

      queue_fetch_r <= queue_fetch;
      if (queue_fetch_r) begin
        queue_read_r <= 1'b1;
      end else if (queue_pop) begin
        queue_read_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_fetch_r) begin
      unprotect_sb_r <= queue_rdata;
    end
  end

  dcf_ram_1r1w #(
      .DEPTH(NUM_SBS),
      .WIDTH(SB_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (queue_fetch),
      .i_raddr(queue_head_r),
      .o_rdata(queue_rdata),
      .i_we   (queue_push),
      .i_waddr(queue_tail_r),
      .i_wdata(i_sb_event.sb)
  );

  // gate and unprotect updates
  always_comb begin
    o_sb_update = '0;
    o_sb_update_valid = 1'b0;
    if (state_r == ST_RETIRE && retire_index_r != retire_count_r) begin
      o_sb_update_valid = 1'b1;
      o_sb_update.kind = SB_UPDATE_STATE;
      o_sb_update.sb = retire_sbs_r[retire_index_r[1:0]];
      o_sb_update.state = SB_GATED;
    end else if (state_r == ST_UNPROTECT && queue_read_r) begin
      o_sb_update_valid = 1'b1;
      o_sb_update.kind = SB_UPDATE_UNPROTECT;
      o_sb_update.sb = unprotect_sb_r;
      o_sb_update.state = SB_CLOSED;
    end
    o_sb_update_valid = o_sb_update_valid && i_rst_n;
  end

  // ports
  assign o_clean_start = state_r == ST_CLEAN && !issued_r && i_rst_n;
  assign o_pool_req_valid = state_r == ST_POOL && taken_r != MAX_TAKEN && i_rst_n;
  assign o_barrier_valid = state_r == ST_BARRIER && i_rst_n;
  assign o_barrier_target = barrier_target_r;
  assign o_s0_load = state_r == ST_COMMIT && i_rst_n;
  assign o_s0 = (mode_r == MODE_MOUNT) ? committed_r.s0 : s0_r;
  assign o_format_ready = state_r == ST_IDLE && i_rst_n;
  assign o_mount_root_ready = state_r == ST_IDLE && !i_format_valid && i_rst_n;
  assign o_root_done = state_r == ST_FINISH && (mode_r != MODE_CHECKPOINT || for_mount_r) &&
      !failed_r && i_rst_n;
  assign o_root_fail = state_r == ST_FINISH && (mode_r != MODE_CHECKPOINT || for_mount_r) &&
      failed_r && i_rst_n;
  assign o_done = state_r == ST_FINISH && mode_r == MODE_CHECKPOINT && !for_mount_r && !failed_r &&
      i_rst_n;
  assign o_fail = state_r == ST_FINISH && mode_r == MODE_CHECKPOINT && !for_mount_r && failed_r &&
      i_rst_n;
  assign o_cursor = cursor_r;
  assign o_committed = committed_r;
  assign o_checkpointing = state_r != ST_IDLE;

  // failed image and root commands go to the health manager for retirement
  always_comb begin
    o_media_fail = '0;
    o_media_fail.dwl.die = i_status.die;
    o_media_fail.dwl.sb = fail_root ? SB_W'(fail_place[0]) : sbs_r[fail_place];
    o_media_fail.dwl.wl = fail_wl;
    o_media_fail.planes = i_status.failed_planes;
  end

  dcf_checkpoint_die #(
      .NUM_DIES(NUM_DIES),
      .NUM_SBS (NUM_SBS),
      .NUM_WLS (NUM_WLS),
      .NUM_LBAS(NUM_LBAS)
  ) u_die (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_map_page         (i_map_page),
      .i_bitmap_page      (i_bitmap_page),
      .i_bad_block_page   (i_bad_block_page),
      .i_read_count_page  (i_read_count_page),
      .i_scratch_page     (i_scratch_page),
      .i_image_start      (image_start),
      .i_fresh            (fresh_r),
      .o_image_end        (image_end),
      .i_erase_valid      (erase_valid),
      .i_erase_block      (erase_block),
      .i_erase_planes     (erase_planes),
      .i_program_valid    (program_valid),
      .i_program_block    (sbs_r[taken_r[1:0]-1'b1]),
      .i_program_members  (sb_members_r[taken_r[1:0]-1'b1]),
      .i_root_valid       (root_valid),
      .i_root_block       (SB_W'(cursor_r.root_sb)),
      .i_root_wl          (cursor_r.wl),
      .i_root_die         (cursor_r.die),
      .i_place_root       (place_root),
      .i_place            (place),
      .o_busy             (die_busy),
      .o_outstanding      (outstanding),
      .i_clear_failures   (clear_failures),
      .o_failed           (die_failed),
      .o_failed_dies      (failed_dies),
      .o_root_status_valid(root_status_valid),
      .o_root_status_ok   (root_status_ok),
      .o_fail_valid       (o_media_fail_valid),
      .o_fail_erase       (o_media_fail_erase),
      .o_fail_root        (fail_root),
      .o_fail_place       (fail_place),
      .o_fail_wl          (fail_wl),
      .i_dies_ready       (i_dies_ready),
      .i_dies_open        (i_dies_open),
      .o_die_valid        (o_die_valid),
      .i_die_ready        (i_die_ready),
      .o_die              (o_die),
      .i_status_valid     (i_status_valid),
      .o_status_ready     (o_status_ready),
      .i_status           (i_status)
  );

  dcf_checkpoint_dram u_dram (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bad_block_page(i_bad_block_page),
      .i_scratch_page  (i_scratch_page),
      .i_valid         (dram_valid),
      .i_op            (dram_op),
      .i_sb            (dram_sb),
      .o_done          (dram_done),
      .o_error         (dram_error),
      .o_bad           (dram_bad),
      .o_entry_index   (entry_index),
      .i_entry         (entry),
      .i_excluded      (cursor_r.excluded),
      .i_root_seq      (root_seq),
      .o_ar_valid      (o_dram_ar_valid),
      .i_ar_ready      (i_dram_ar_ready),
      .o_ar            (o_dram_ar),
      .i_r_valid       (i_dram_r_valid),
      .o_r_ready       (o_dram_r_ready),
      .i_r             (i_dram_r),
      .o_aw_valid      (o_dram_aw_valid),
      .i_aw_ready      (i_dram_aw_ready),
      .o_aw            (o_dram_aw),
      .o_w_valid       (o_dram_w_valid),
      .i_w_ready       (i_dram_w_ready),
      .o_w             (o_dram_w),
      .i_b_valid       (i_dram_b_valid),
      .o_b_ready       (o_dram_b_ready),
      .i_b             (i_dram_b)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_pool_req_valid && !i_pool_req_ready && !i_no_superblock |=> o_pool_req_valid)
  else $error("checkpoint pool request withdrawn");

  assert property (o_sb_update_valid && !i_sb_update_ready |=> o_sb_update_valid && $stable(
      o_sb_update
  ))
  else $error("checkpoint state update changed while stalled");

  assert property (o_barrier_valid && !i_barrier_ready |=> o_barrier_valid && $stable(
      o_barrier_target
  ))
  else $error("checkpoint barrier changed while stalled");

  assert property (table_wait_r && i_table_report_valid |-> i_table_report.sb == table_sb[SB_W-1:0])
  else $error("superblock table report for another superblock");

  assert property (i_pool_grant_valid |-> state_r == ST_GRANT)
  else $error("pool grant that the checkpoint did not ask for");

  // the member mask at open belongs to the superblock whose first die word line starts
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_members_check
    assert property (i_dwl_open_valid && i_dwl_open.stream == stream_e'(stream) &&
                     (!seen_r[stream] || i_dwl_open.sb != current_sb_r[stream]) |->
                     i_dwl_open.sb == i_stream_sb[stream])
    else $error("first die word line of a superblock that is not the stream's current one");
  end

  assert property (queue_push |-> queue_count_r != QUEUE_FULL || queue_pop)
  else $error("protection queue overflow");

  assert property (mark_r <= queue_count_r)
  else $error("protection mark beyond the queue");

  assert property (o_committed.sbs_used <= MAX_TAKEN)
  else $error("committed checkpoint with more than four superblocks");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_pool_req_valid && !o_sb_update_valid &&
                   !o_barrier_valid && !o_clean_start && !o_s0_load && !o_root_done &&
                   !o_root_fail && !o_done && !o_fail && !o_format_ready && !o_mount_root_ready)
  else $error("checkpoint port active during reset");
`endif

endmodule
