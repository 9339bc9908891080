module dcf_write_alloc
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_start,
    input  logic                                                i_resume_load,
    /* verilator lint_off UNUSEDSIGNAL */
    // mask and skipped bits of dies beyond the configured ones are not used
    input  resume_position_t [     STREAMS-1:0]                 i_resume,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [ DRAM_PAGE_W-1:0]                 i_bbt_page,
    input  logic             [       SEQ_W-1:0]                 i_seq_next,
    output logic                                                o_running,
    output logic             [     STREAMS-1:0][      SB_W-1:0] o_stream_sb,
    output logic             [     STREAMS-1:0][      WL_W-1:0] o_stream_wl,
    output member_mask_t     [     STREAMS-1:0]                 o_stream_members,
    output logic             [     STREAMS-1:0]                 o_successor_wait,
    input  logic                                                i_throttle,
    output logic                                                o_stop,
    input  logic                                                i_write_valid,
    output logic                                                o_write_ready,
    input  write_block_t                                        i_write,
    output logic                                                o_block_done_valid,
    output logic             [       TAG_W-1:0]                 o_block_done_tag,
    input  logic                                                i_query_valid,
    output logic                                                o_query_ready,
    input  ppa_t                                                i_query_ppa,
    output logic                                                o_answer_valid,
    output query_answer_t                                       o_answer,
    output logic                                                o_retain_sent,
    input  logic                                                i_reloc_valid,
    output logic                                                o_reloc_ready,
    input  relocation_t                                         i_reloc,
    output logic                                                o_reloc_done_valid,
    output relocation_done_t                                    o_reloc_done,
    output logic                                                o_map_valid,
    input  logic                                                i_map_ready,
    output map_req_t                                            o_map,
    input  logic                                                i_map_resp_valid,
    input  map_resp_t                                           i_map_resp,
    output logic                                                o_buffer_valid,
    input  logic                                                i_buffer_ready,
    output buffer_msg_t                                         o_buffer,
    input  logic             [    MAX_DIES-1:0]                 i_dies_ready,
    input  logic             [    MAX_DIES-1:0]                 i_dies_open,
    output logic                                                o_die_valid,
    input  logic                                                i_die_ready,
    output die_beat_t                                           o_die,
    input  logic                                                i_status_valid,
    output logic                                                o_status_ready,
    input  die_status_t                                         i_status,
    output logic                                                o_dram_ar_valid,
    input  logic                                                i_dram_ar_ready,
    output dram_cmd_t                                           o_dram_ar,
    input  logic                                                i_dram_r_valid,
    output logic                                                o_dram_r_ready,
    input  dram_rbeat_t                                         i_dram_r,
    output logic                                                o_pool_req_valid,
    input  logic                                                i_pool_req_ready,
    output stream_e                                             o_pool_req_stream,
    output logic                                                o_pool_req_redrive,
    input  logic                                                i_pool_grant_valid,
    input  logic             [        SB_W-1:0]                 i_pool_grant_sb,
    input  logic                                                i_pacing,
    input  logic             [     GRANT_W-1:0]                 i_host_grant,
    output logic             [HOST_STREAMS-1:0]                 o_grant_take_valid,
    output logic             [HOST_STREAMS-1:0][DWL_SLOT_W-1:0] o_grant_take_slots,
    output logic                                                o_sb_closed_valid,
    input  logic                                                i_sb_closed_ready,
    output logic             [        SB_W-1:0]                 o_sb_closed_sb,
    output logic                                                o_tracker_done_valid,
    input  logic                                                i_tracker_done_ready,
    output dwl_done_t                                           o_tracker_done,
    output logic                                                o_dwl_open_valid,
    input  logic                                                i_dwl_open_ready,
    input  logic             [     STREAMS-1:0][  NUM_DIES-1:0] i_dwl_open_full,
    output dwl_t                                                o_dwl_open,
    output logic                                                o_dwl_open_records,
    output logic                                                o_dwl_seal_valid,
    input  logic                                                i_dwl_seal_ready,
    output dwl_seal_t                                           o_dwl_seal,
    input  logic                                                i_dwl_staged_valid,
    input  dwl_staged_t                                         i_dwl_staged,
    output logic                                                o_journal_done_valid,
    input  logic                                                i_journal_done_ready,
    output dwl_done_t                                           o_journal_done,
    output logic                                                o_control_valid,
    input  logic                                                i_control_ready,
    output control_record_t                                     o_control,
    input  logic                                                i_extra_valid,
    output logic                                                o_extra_ready,
    input  dwl_ref_t                                            i_extra,
    input  logic                                                i_pad_valid,
    output logic                                                o_pad_ready,
    input  dwl_ref_t                                            i_pad,
    input  logic                                                i_close_valid,
    input  logic             [        SB_W-1:0]                 i_close_sb,
    output logic                                                o_redrive_busy,
    input  logic             [        SB_W-1:0]                 i_gate_sb,
    output logic                                                o_gate_held,
    input  logic                                                i_gc_pad,
    input  logic                                                i_open_durable_valid,
    input  stream_e                                             i_open_durable_stream,
    output logic                                                o_program_fail_valid,
    output media_fail_t                                         o_program_fail,
    output logic                                                o_erase_fail_valid,
    output media_fail_t                                         o_erase_fail,
    output logic                                                o_dram_error,
    output logic                                                o_fatal
);

  localparam int RESP_DEPTH = 16;
  localparam int RESP_COUNT_W = $clog2(RESP_DEPTH + 1);
  localparam int BUFFER_DEPTH = 8;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int DONE_DEPTH = 4;
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int GRANT_DEPTH = 4;
  localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int BEAT_SOURCES = 2 * STREAMS;
  localparam int BEAT_INDEX_W = $clog2(BEAT_SOURCES);
  localparam int RELEASE_INDEX_W = $clog2(STREAMS + 1);
  localparam int TAKE_HOT = 0;
  localparam int TAKE_COLD = 1;
  localparam int HOLD_ENTRIES = 96;
  localparam int HOLD_INDEX_W = $clog2(HOLD_ENTRIES);
  localparam int GC_CONTEXT_W = PPA_W + HOLD_INDEX_W + 1;
  localparam int HOLDING = STREAMS;

  typedef logic [NUM_DIES-1:0][MAX_PLANES-1:0] die_planes_t;

  typedef struct packed {
    ppa_t                   ppa;
    logic [HANDLE_W-1:0]    handle;
    logic [MAP_INDEX_W-1:0] lba;
    logic                   record;
  } failed_slot_t;

  typedef struct packed {
    dwl_t dwl;
    logic records;
  } open_notice_t;

  // per-stream wiring
  logic            [        STREAMS-1:0]                                  held_valid;
  logic            [        STREAMS-1:0][       SB_W-1:0]                 held_sb;
  logic            [        STREAMS-1:0][   NUM_DIES-1:0][MAX_PLANES-1:0] held_mask;
  logic            [        STREAMS-1:0][   NUM_DIES-1:0][MAX_PLANES-1:0] stream_members;
  logic            [        STREAMS-1:0][       WL_W-1:0]                 held_wl;
  logic            [        STREAMS-1:0][   NUM_DIES-1:0]                 held_skipped;
  logic            [        STREAMS-1:0]                                  take;
  logic            [        STREAMS-1:0]                                  successor_request;
  logic            [        STREAMS-1:0]                                  running;
  logic            [        STREAMS-1:0]                                  stop;
  logic            [        STREAMS-1:0]                                  assign_valid;
  logic            [        STREAMS-1:0]                                  assign_ready;
  logic            [          STREAMS:0]                                  map_valid;
  logic            [          STREAMS:0]                                  map_ready;
  map_req_t        [          STREAMS:0]                                  map_request;
  logic            [        STREAMS-1:0]                                  resp_valid;
  logic            [        STREAMS-1:0]                                  resp_ready;
  logic            [        STREAMS-1:0]                                  done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // host blocks complete by tag alone, so only the GC stream's success and LBA are used
  logic            [        STREAMS-1:0]                                  done_success;
  logic            [        STREAMS-1:0][MAP_INDEX_W-1:0]                 done_lba;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [          TAG_W-1:0]                                  hot_tag;
  logic            [   GC_CONTEXT_W-1:0]                                  gc_context;
  logic            [        STREAMS-1:0]                                  failed_valid;
  logic            [        STREAMS-1:0]                                  failed_ready;
  failed_slot_t    [        STREAMS-1:0]                                  failed_slot;
  logic            [        STREAMS-1:0]                                  failing;
  logic                                                                   failed_merge_valid;
  logic                                                                   failed_merge_ready;
  failed_slot_t                                                           failed_merged;
  logic                                                                   redrive_valid;
  logic                                                                   redrive_ready;
  relocation_t                                                            redrive;
  logic            [   HOLD_INDEX_W-1:0]                                  redrive_index;
  logic            [          DIE_W-1:0]                                  gc_assign_die;
  logic            [           SB_W-1:0]                                  gc_assign_sb;
  logic            [           WL_W-1:0]                                  gc_assign_wl;
  logic                                                                   cas_done_valid;
  logic                                                                   hold_pad;
  logic                                                                   hold_busy;
  logic                                                                   hold_hit;
  logic            [       HANDLE_W-1:0]                                  hold_handle;
  logic            [          TAG_W-1:0]                                  cold_tag;
  logic            [        STREAMS-1:0]                                  query_hit;
  logic            [        STREAMS-1:0][   HANDLE_W-1:0]                 query_handle;
  logic            [          STREAMS:0]                                  release_valid;
  logic            [          STREAMS:0]                                  release_ready;
  logic            [          STREAMS:0][   HANDLE_W-1:0]                 release_handle;
  logic            [        STREAMS-1:0]                                  status_valid;
  logic            [        STREAMS-1:0]                                  erase_status_valid;
  logic            [        STREAMS-1:0]                                  dwl_done_valid;
  dwl_done_t       [        STREAMS-1:0]                                  dwl_done;
  logic            [        STREAMS-1:0]                                  fail_valid;
  media_fail_t     [        STREAMS-1:0]                                  fail;
  logic            [        STREAMS-1:0]                                  open_valid;
  logic            [        STREAMS-1:0]                                  open_ready;
  open_notice_t    [        STREAMS-1:0]                                  open_notice;
  open_notice_t                                                           open_merged;
  /* verilator lint_off UNUSEDSIGNAL */
  // the GC stream takes no grant
  logic            [        STREAMS-1:0]                                  open_request;
  logic            [        STREAMS-1:0][ DWL_SLOT_W-1:0]                 open_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [        STREAMS-1:0]                                  open_allowed;
  logic            [        STREAMS-1:0]                                  seal_valid;
  logic            [        STREAMS-1:0]                                  seal_ready;
  dwl_seal_t       [        STREAMS-1:0]                                  seal_notice;
  logic            [        STREAMS-1:0]                                  staged_valid;
  logic            [        STREAMS-1:0]                                  control_valid;
  logic            [        STREAMS-1:0]                                  control_ready;
  control_record_t [        STREAMS-1:0]                                  control_record;
  logic            [        STREAMS-1:0]                                  extra_ready;
  logic            [        STREAMS-1:0]                                  extra_valid;
  logic            [        STREAMS-1:0]                                  pad_valid;
  logic            [        STREAMS-1:0]                                  pad_ready;
  logic            [        STREAMS-1:0]                                  durable;
  logic            [        STREAMS-1:0]                                  closed_valid;
  logic            [        STREAMS-1:0]                                  closed_ready;
  logic            [        STREAMS-1:0][       SB_W-1:0]                 closed_sb;
  logic            [   BEAT_SOURCES-1:0]                                  beat_valid;
  logic            [   BEAT_SOURCES-1:0]                                  beat_ready;
  die_beat_t       [   BEAT_SOURCES-1:0]                                  beat;
  logic            [        STREAMS-1:0]                                  pool_valid;
  logic            [        STREAMS-1:0]                                  pool_taken;
  logic            [        STREAMS-1:0]                                  grant_valid;
  logic            [        STREAMS-1:0]                                  ar_valid;
  logic            [        STREAMS-1:0]                                  ar_ready;
  dram_cmd_t       [        STREAMS-1:0]                                  ar_command;
  logic            [        STREAMS-1:0]                                  r_valid;
  logic            [        STREAMS-1:0]                                  erase_fail_valid;
  media_fail_t     [        STREAMS-1:0]                                  erase_fail;
  logic            [        STREAMS-1:0]                                  dram_error;
  logic            [        STREAMS-1:0]                                  fatal;

  // map responses
  logic                                                                   resp_push;
  logic                                                                   resp_push_ready;
  logic                                                                   resp_head_valid;
  logic                                                                   resp_head_ready;
  map_resp_t                                                              resp_head;
  logic            [   RESP_COUNT_W-1:0]                                  resp_count;
  logic            [   RESP_COUNT_W-1:0]                                  outstanding_r;
  logic                                                                   credit;
  logic                                                                   map_merge_valid;
  logic                                                                   map_merge_ready;
  stream_e                                                                resp_stream;
  logic            [       STREAM_W-1:0]                                  resp_stream_raw;

  // query and buffer stream
  logic                                                                   query_accept;
  logic                                                                   query_stage1_r;
  logic                                                                   query_stage2_r;
  logic                                                                   retain_push;
  logic                                                                   release_room;
  logic            [          STREAMS:0]                                  release_grant;
  logic            [RELEASE_INDEX_W-1:0]                                  release_index;
  logic                                                                   release_push;
  logic                                                                   buffer_push;
  logic                                                                   buffer_push_ready;
  buffer_msg_t                                                            buffer_in;
  logic            [ BUFFER_COUNT_W-1:0]                                  buffer_count;
  logic            [       HANDLE_W-1:0]                                  answer_handle;
  logic                                                                   retain_sent_r;

  // die commands
  logic            [       NUM_DIES-1:0]                                  startable;
  logic            [   BEAT_SOURCES-1:0]                                  beat_eligible;
  logic            [   BEAT_SOURCES-1:0]                                  die_request;
  logic            [   BEAT_SOURCES-1:0]                                  die_grant;
  logic            [   BEAT_INDEX_W-1:0]                                  die_index;
  logic                                                                   die_accept;
  logic                                                                   die_hold_r;
  logic            [   BEAT_INDEX_W-1:0]                                  die_hold_index_r;

  // program and erase statuses
  logic                                                                   status_erase;
  stream_e                                                                status_stream;
  logic                                                                   status_fire;
  logic                                                                   done_push;
  logic                                                                   done_push_ready;
  dwl_done_t                                                              done_in;
  logic                                                                   done_head_valid;
  logic                                                                   done_pop;
  dwl_done_t                                                              done_head;
  logic            [   DONE_COUNT_W-1:0]                                  done_count;
  logic                                                                   journal_sent_r;
  logic                                                                   tracker_sent_r;
  logic                                                                   journal_take;
  logic                                                                   tracker_take;

  // pacing grants
  logic            [       DWL_SLOT_W:0]                                  both_slots;
  logic                                                                   hot_covered;
  logic                                                                   cold_covered;
  logic                                                                   both_covered;
  logic                                                                   hot_take;
  logic                                                                   cold_fits;
  logic                                                                   cold_take;

  // pool grants return in request order
  stream_e                                                                pool_pick;
  logic                                                                   pool_fire;
  logic                                                                   grant_fifo_ready;
  logic                                                                   grant_fifo_valid;
  logic            [       STREAM_W-1:0]                                  grant_stream;
  logic            [  GRANT_COUNT_W-1:0]                                  grant_count;

  localparam stream_e STREAM_OF[STREAMS] = '{STREAM_HOT, STREAM_COLD, STREAM_GC};

  // GC engine pad
  // The pad reaches the GC stream only while its filling die word line holds a relocated slot, so
  // an engine that idles right after a seal does not program an empty one.
  logic gc_filled_r;
  logic gc_pad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gc_filled_r <= 1'b0;
    end else if (open_valid[STREAM_GC] && open_ready[STREAM_GC]) begin
      gc_filled_r <= 1'b0;
    end else if (assign_valid[STREAM_GC] && assign_ready[STREAM_GC]) begin
      gc_filled_r <= 1'b1;
    end
  end

  assign gc_pad = i_gc_pad && gc_filled_r;

  // write blocks and relocations
  // The throttle holds write blocks and relocations before they take a slot. The map operation of
  // a slot already assigned is never held, because a barrier that pads its die word line waits for it.
  assign assign_valid[STREAM_HOT] = i_write_valid && !i_throttle && i_write.stream != STREAM_COLD;
  assign assign_valid[STREAM_COLD] = i_write_valid && !i_throttle && i_write.stream == STREAM_COLD;
  // re-drives go ahead of relocations on the GC stream and are never throttled
  assign assign_valid[STREAM_GC] = redrive_valid || (i_reloc_valid && !i_throttle);
  assign o_write_ready = !i_throttle && ((i_write.stream == STREAM_COLD) ?
      assign_ready[STREAM_COLD] : assign_ready[STREAM_HOT]);
  assign o_reloc_ready = assign_ready[STREAM_GC] && !redrive_valid && !i_throttle;
  assign redrive_ready = assign_ready[STREAM_GC];

  // streams and their superblock openers
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    localparam stream_e STREAM = STREAM_OF[stream];
    localparam int CONTEXT_W = (STREAM == STREAM_GC) ? GC_CONTEXT_W : TAG_W;

    logic      [CONTEXT_W-1:0] assign_context;
    logic      [CONTEXT_W-1:0] done_context;
    logic                      beat_out_valid;
    die_beat_t                 beat_out;
    /* verilator lint_off UNUSEDSIGNAL */
    // only the GC stream's assignments are re-drive destinations
    ppa_t                      assign_ppa;
    /* verilator lint_on UNUSEDSIGNAL */

    if (STREAM == STREAM_GC) begin : g_gc
      assign assign_context = redrive_valid ? {1'b1, redrive_index, redrive.victim} :
          {1'b0, HOLD_INDEX_W'(0), i_reloc.victim};
      assign gc_context = done_context;
    end else if (STREAM == STREAM_COLD) begin : g_cold
      assign assign_context = i_write.tag;
      assign cold_tag = done_context;
    end else begin : g_hot
      assign assign_context = i_write.tag;
      assign hot_tag = done_context;
    end

    dcf_sb_opener #(
        .NUM_DIES  (NUM_DIES),
        .NUM_PLANES(NUM_PLANES),
        .STREAM    (STREAM)
    ) u_opener (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_bbt_page        (i_bbt_page),
        // a stream that cannot resume in place starts as at format
        .i_start           (i_start || (i_resume_load && !i_resume[stream].open)),
        .i_request         (successor_request[stream]),
        .i_resume_valid    (i_resume_load && i_resume[stream].open),
        .i_resume_sb       (i_resume[stream].sb),
        .i_resume_wl       (i_resume[stream].wl),
        .i_resume_mask     (die_planes_t'(i_resume[stream].members[NUM_DIES*MAX_PLANES-1:0])),
        .i_resume_skipped  (i_resume[stream].skipped[NUM_DIES-1:0]),
        .i_take            (take[stream]),
        .o_held_valid      (held_valid[stream]),
        .o_held_sb         (held_sb[stream]),
        .o_held_mask       (held_mask[stream]),
        .o_held_wl         (held_wl[stream]),
        .o_held_skipped    (held_skipped[stream]),
        .o_pool_valid      (pool_valid[stream]),
        .i_pool_taken      (pool_taken[stream]),
        .i_grant_valid     (grant_valid[stream]),
        .i_grant_sb        (i_pool_grant_sb),
        .o_ar_valid        (ar_valid[stream]),
        .i_ar_ready        (ar_ready[stream]),
        .o_ar              (ar_command[stream]),
        .i_r_valid         (r_valid[stream]),
        .i_r               (i_dram_r),
        .i_die_startable   (startable),
        .o_erase_valid     (beat_valid[STREAMS+stream]),
        .i_erase_ready     (beat_ready[STREAMS+stream]),
        .o_erase           (beat[STREAMS+stream]),
        .i_status_valid    (erase_status_valid[stream]),
        .i_status          (i_status),
        .o_erase_fail_valid(erase_fail_valid[stream]),
        .o_erase_fail      (erase_fail[stream]),
        .o_dram_error      (dram_error[stream]),
        .o_fatal           (fatal[stream])
    );

    dcf_stream #(
        .NUM_DIES (NUM_DIES),
        .NUM_WLS  (NUM_WLS),
        .STREAM   (STREAM),
        .CONTEXT_W(CONTEXT_W)
    ) u_stream (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_seq_next(i_seq_next),
        .i_held_valid(held_valid[stream]),
        .i_held_sb(held_sb[stream]),
        .i_held_mask(held_mask[stream]),
        .i_held_wl(held_wl[stream]),
        .i_held_skipped(held_skipped[stream]),
        .o_take(take[stream]),
        .o_successor_request(successor_request[stream]),
        .o_running(running[stream]),
        .o_current_sb(o_stream_sb[stream]),
        .o_current_members(stream_members[stream]),
        .o_successor_wait(o_successor_wait[stream]),
        .o_stop(stop[stream]),
        .i_assign_valid(assign_valid[stream]),
        .o_assign_ready(assign_ready[stream]),
        .i_assign_lba    ((STREAM == STREAM_GC) ? (redrive_valid ? redrive.lba : i_reloc.lba) :
                                                  i_write.lba),
        .i_assign_handle ((STREAM == STREAM_GC) ? (redrive_valid ? redrive.handle : i_reloc.handle) :
                                                  i_write.handle),
        .i_assign_context(assign_context),
        .o_map_valid(map_valid[stream]),
        .i_map_ready(map_ready[stream]),
        .o_map(map_request[stream]),
        .i_resp_valid(resp_valid[stream]),
        .o_resp_ready(resp_ready[stream]),
        .i_resp(resp_head),
        .o_done_valid(done_valid[stream]),
        .o_done_success(done_success[stream]),
        .o_done_lba(done_lba[stream]),
        .o_done_context(done_context),
        .i_query_valid(query_accept),
        .i_query_ppa(i_query_ppa),
        .o_query_hit(query_hit[stream]),
        .o_query_handle(query_handle[stream]),
        .o_buffer_valid(release_valid[stream]),
        .i_buffer_ready(release_ready[stream]),
        .o_buffer_handle(release_handle[stream]),
        .i_die_startable(startable),
        .o_beat_valid(beat_out_valid),
        .i_beat_ready(beat_ready[stream]),
        .o_beat(beat_out),
        .i_status_valid(status_valid[stream]),
        .i_status(i_status),
        .o_failed_valid(failed_valid[stream]),
        .i_failed_ready(failed_ready[stream]),
        .o_failed_ppa(failed_slot[stream].ppa),
        .o_failed_handle(failed_slot[stream].handle),
        .o_failed_lba(failed_slot[stream].lba),
        .o_failed_record(failed_slot[stream].record),
        .o_failing(failing[stream]),
        .o_assign_ppa(assign_ppa),
        .o_assign_wl(o_stream_wl[stream]),
        .i_pad_now((STREAM == STREAM_GC) && (hold_pad || gc_pad)),
        .i_hold_room(failed_merge_ready),
        .i_close_valid(i_close_valid),
        .i_close_sb(i_close_sb),
        .o_open_records(open_notice[stream].records),
        .o_dwl_done_valid(dwl_done_valid[stream]),
        .o_dwl_done(dwl_done[stream]),
        .o_fail_valid(fail_valid[stream]),
        .o_fail(fail[stream]),
        .o_open_valid(open_valid[stream]),
        .i_open_ready(open_ready[stream]),
        .o_open(open_notice[stream].dwl),
        .o_open_request(open_request[stream]),
        .o_open_slots(open_slots[stream]),
        .i_open_allowed(open_allowed[stream]),
        .i_open_full(i_dwl_open_full[stream]),
        .o_seal_valid(seal_valid[stream]),
        .i_seal_ready(seal_ready[stream]),
        .o_seal(seal_notice[stream]),
        .i_staged_valid(staged_valid[stream]),
        .i_staged_die(i_dwl_staged.die),
        .i_staged_page(i_dwl_staged.page),
        .o_control_valid(control_valid[stream]),
        .i_control_ready(control_ready[stream]),
        .o_control(control_record[stream]),
        .i_extra_valid(extra_valid[stream]),
        .o_extra_ready(extra_ready[stream]),
        .i_extra_die(i_extra.die),
        .i_pad_valid(pad_valid[stream]),
        .o_pad_ready(pad_ready[stream]),
        .i_pad_die(i_pad.die),
        .i_durable(durable[stream]),
        .o_closed_valid(closed_valid[stream]),
        .i_closed_ready(closed_ready[stream]),
        .o_closed_sb(closed_sb[stream])
    );

    if (STREAM == STREAM_GC) begin : g_gc_assign
      assign gc_assign_die = assign_ppa.die;
      assign gc_assign_sb  = assign_ppa.block;
      assign gc_assign_wl  = o_stream_wl[stream];
    end

    assign beat_valid[stream] = beat_out_valid;
    assign beat[stream] = beat_out;

    assign status_valid[stream] = status_fire && !status_erase && status_stream == STREAM;
    assign erase_status_valid[stream] = status_fire && status_erase && status_stream == STREAM;
    assign staged_valid[stream] = i_dwl_staged_valid && i_dwl_staged.stream == STREAM;
    assign pad_valid[stream] = i_pad_valid && i_pad.stream == STREAM;
    assign extra_valid[stream] = i_extra_valid && i_extra.stream == STREAM;
    assign durable[stream] = i_open_durable_valid && i_open_durable_stream == STREAM;
    assign grant_valid[stream] = i_pool_grant_valid && stream_e'(grant_stream) == STREAM;
    assign r_valid[stream] = i_dram_r_valid && stream_e'(i_dram_r.tag[STREAM_W-1:0]) == STREAM;
    assign pool_taken[stream] = pool_fire && pool_pick == STREAM;
    assign o_stream_members[stream] = member_mask_t'(stream_members[stream]);
  end

  assign o_running = &running;
  assign o_stop = |stop;
  assign o_extra_ready = extra_ready[i_extra.stream];
  assign o_pad_ready = (i_pad.stream == STREAM_COLD) ? pad_ready[STREAM_COLD] :
      (i_pad.stream == STREAM_GC) ? pad_ready[STREAM_GC] : pad_ready[STREAM_HOT];

  // completions to the front end and the GC engine
  assign o_block_done_valid = i_rst_n && (done_valid[STREAM_HOT] || done_valid[STREAM_COLD]);
  assign o_block_done_tag = done_valid[STREAM_COLD] ? cold_tag : hot_tag;
  // a re-drive's compare-and-swap answers the holding table, not the GC engine
  assign o_reloc_done_valid = i_rst_n && done_valid[STREAM_GC] && !gc_context[GC_CONTEXT_W-1];
  assign cas_done_valid = done_valid[STREAM_GC] && gc_context[GC_CONTEXT_W-1];
  assign o_reloc_done.victim = gc_context[PPA_W-1:0];
  assign o_reloc_done.lba = done_lba[STREAM_GC];
  assign o_reloc_done.success = done_success[STREAM_GC];

  // Pacing grants. The counter is a register that already holds every earlier take, so only the
  // takes of this cycle are combined, with the hot stream checked first.
  assign both_slots = (DWL_SLOT_W + 1)'(open_slots[STREAM_HOT]) +
      (DWL_SLOT_W + 1)'(open_slots[STREAM_COLD]);
  assign hot_covered = i_host_grant >= GRANT_W'(open_slots[STREAM_HOT]);
  assign cold_covered = i_host_grant >= GRANT_W'(open_slots[STREAM_COLD]);
  assign both_covered = i_host_grant >= GRANT_W'(both_slots);

  assign hot_take = i_pacing && open_request[STREAM_HOT] && hot_covered;
  assign cold_fits = hot_take ? both_covered : cold_covered;
  assign cold_take = i_pacing && open_request[STREAM_COLD] && cold_fits;

  assign open_allowed[STREAM_HOT] = !i_pacing || hot_covered;
  assign open_allowed[STREAM_COLD] = !i_pacing || cold_fits;
  assign open_allowed[STREAM_GC] = 1'b1;

  assign o_grant_take_valid[TAKE_HOT] = i_rst_n && hot_take;
  assign o_grant_take_valid[TAKE_COLD] = i_rst_n && cold_take;
  assign o_grant_take_slots[TAKE_HOT] = open_slots[STREAM_HOT];
  assign o_grant_take_slots[TAKE_COLD] = open_slots[STREAM_COLD];

  // map requests, limited to the room in the response queue
  assign credit = outstanding_r < RESP_COUNT_W'(unsigned'(RESP_DEPTH));

  dcf_alloc_merge #(
      .N(STREAMS + 1),
      .T(map_req_t)
  ) u_map_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(map_valid),
      .o_ready(map_ready),
      .i_data (map_request),
      .i_last ('1),
      .o_valid(map_merge_valid),
      .i_ready(map_merge_ready),
      .o_data (o_map)
  );

  assign o_map_valid = map_merge_valid && credit;
  assign map_merge_ready = i_map_ready && credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + RESP_COUNT_W'(o_map_valid && i_map_ready) -
          RESP_COUNT_W'(resp_head_valid && resp_head_ready);
    end
  end

  assign resp_push = i_map_resp_valid && i_map_resp.client == MAP_CLIENT_ALLOC;

  dcf_fifo #(
      .WIDTH($bits(map_resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_responses (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(resp_push),
      .o_ready(resp_push_ready),
      .i_data (i_map_resp),
      .o_valid(resp_head_valid),
      .i_ready(resp_head_ready),
      .o_data (resp_head),
      .o_count(resp_count)
  );

  assign resp_stream_raw = resp_head.id[MAP_REQ_ID_W-1-:STREAM_W];
  assign resp_stream = stream_e'(resp_stream_raw);
  // stream field 3 names the holding table's lookups, which are always taken
  assign resp_head_ready = (resp_stream == STREAM_COLD) ? resp_ready[STREAM_COLD] :
      (resp_stream == STREAM_GC) ? resp_ready[STREAM_GC] :
      (resp_stream == STREAM_HOT) ? resp_ready[STREAM_HOT] : 1'b1;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      resp_valid[stream] = resp_head_valid && resp_stream == STREAM_OF[stream];
    end
  end

  // in-flight query answers two cycles after acceptance
  assign o_query_ready = i_rst_n && int'(buffer_count) + int'(query_stage1_r) +
      int'(query_stage2_r) + 2 <= BUFFER_DEPTH;
  assign query_accept = i_query_valid && o_query_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_stage1_r <= 1'b0;
      query_stage2_r <= 1'b0;
    end else begin
      query_stage1_r <= query_accept;
      query_stage2_r <= query_stage1_r;
    end
  end

  always_comb begin
    answer_handle = hold_handle;
    for (int stream = 0; stream < STREAMS; stream++) begin
      answer_handle = answer_handle | query_handle[stream];
    end
  end

  assign o_answer_valid = i_rst_n && query_stage2_r;
  assign o_answer.hit = query_hit != '0 || hold_hit;
  assign o_answer.handle = answer_handle;

  // The front end may pass a retained handle on in a read result only once its retain has
  // transferred, and the buffer port can hold the retain back for any time after the answer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retain_sent_r <= 1'b0;
    end else begin
      retain_sent_r <= o_buffer_valid && i_buffer_ready && o_buffer.op == BUFFER_RETAIN;
    end
  end

  assign o_retain_sent = i_rst_n && retain_sent_r;

  // buffer stream: a retain goes in the cycle of its answer, ahead of any later release
  assign retain_push = query_stage2_r && o_answer.hit;
  assign release_room = int'(buffer_count) + int'(query_stage1_r) + int'(query_stage2_r) <
      BUFFER_DEPTH;

  dcf_rr_arb #(
      .N(STREAMS + 1)
  ) u_release_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (release_valid),
      .i_advance(release_push),
      .o_grant  (release_grant),
      .o_index  (release_index)
  );

  assign release_push = release_valid != '0 && release_room && !retain_push;
  assign release_ready = release_push ? release_grant : '0;
  assign buffer_push = retain_push || release_push;
  assign buffer_in.op = retain_push ? BUFFER_RETAIN : BUFFER_RELEASE;
  assign buffer_in.handle = retain_push ? answer_handle : release_handle[release_index];

  dcf_fifo #(
      .WIDTH($bits(buffer_msg_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(buffer_push),
      .o_ready(buffer_push_ready),
      .i_data (buffer_in),
      .o_valid(o_buffer_valid),
      .i_ready(i_buffer_ready),
      .o_data (o_buffer),
      .o_count(buffer_count)
  );

  // die commands
  // A die can start a command while it is ready and no client has one open on it. A first beat is
  // offered only then and may be withdrawn if it is not taken. A later beat is offered while its
  // die is ready and held once offered, so a busy die holds up only its own open command.
  assign startable = i_dies_ready[NUM_DIES-1:0] & ~i_dies_open[NUM_DIES-1:0];

  always_comb begin
    for (int source = 0; source < BEAT_SOURCES; source++) begin
      beat_eligible[source] = beat_valid[source] && i_dies_ready[beat[source].die];
    end
    die_request = beat_eligible;
    if (die_hold_r) begin
      die_request = '0;
      die_request[die_hold_index_r] = beat_valid[die_hold_index_r];
    end
  end

  dcf_rr_arb #(
      .N(BEAT_SOURCES)
  ) u_die_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (die_request),
      .i_advance(die_accept),
      .o_grant  (die_grant),
      .o_index  (die_index)
  );

  assign o_die_valid = i_rst_n && die_request != '0;
  assign o_die = beat[die_index];
  assign die_accept = o_die_valid && i_die_ready;
  assign beat_ready = die_accept ? die_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      die_hold_r <= 1'b0;
    end else begin
      die_hold_r <= o_die_valid && !i_die_ready && !o_die.first;
    end
  end

  always_ff @(posedge i_clk) begin
    die_hold_index_r <= die_index;
  end

  // statuses; a program status needs room for its done notice
  assign status_erase = i_status.ctx.index[DIE_CTX_W-DIE_UNIT_W-1];
  assign status_stream = stream_e'(i_status.ctx.index[DIE_CTX_W-DIE_UNIT_W-2-:STREAM_W]);
  assign o_status_ready = i_rst_n && int'(done_count) < DONE_DEPTH;
  assign status_fire = i_status_valid && o_status_ready;

  always_comb begin
    done_push = 1'b0;
    done_in = dwl_done[0];
    o_program_fail_valid = 1'b0;
    o_program_fail = fail[0];
    o_erase_fail_valid = 1'b0;
    o_erase_fail = erase_fail[0];
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (dwl_done_valid[stream]) begin
        done_push = 1'b1;
        done_in   = dwl_done[stream];
      end
      if (fail_valid[stream]) begin
        o_program_fail_valid = 1'b1;
        o_program_fail = fail[stream];
      end
      if (erase_fail_valid[stream]) begin
        o_erase_fail_valid = 1'b1;
        o_erase_fail = erase_fail[stream];
      end
    end
  end

  dcf_fifo #(
      .WIDTH($bits(dwl_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push),
      .o_ready(done_push_ready),
      .i_data (done_in),
      .o_valid(done_head_valid),
      .i_ready(done_pop),
      .o_data (done_head),
      .o_count(done_count)
  );

  // done notices go to the journal and the valid tracker independently
  assign o_journal_done_valid = done_head_valid && !journal_sent_r;
  assign o_journal_done = done_head;
  assign o_tracker_done_valid = done_head_valid && !tracker_sent_r;
  assign o_tracker_done = done_head;
  assign journal_take = o_journal_done_valid && i_journal_done_ready;
  assign tracker_take = o_tracker_done_valid && i_tracker_done_ready;
  assign done_pop = done_head_valid && (journal_sent_r || journal_take) &&
      (tracker_sent_r || tracker_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      journal_sent_r <= 1'b0;
      tracker_sent_r <= 1'b0;
    end else if (done_pop) begin
      journal_sent_r <= 1'b0;
      tracker_sent_r <= 1'b0;
    end else begin
      journal_sent_r <= journal_sent_r || journal_take;
      tracker_sent_r <= tracker_sent_r || tracker_take;
    end
  end

  // Pool requests go GC first. The tracker's ready depends on the stream under the reserve
  // rule, so a waiting host request gives way when the GC stream asks and never blocks it.
  always_comb begin
    pool_pick = STREAM_COLD;
    if (pool_valid[STREAM_GC]) begin
      pool_pick = STREAM_GC;
    end else if (pool_valid[STREAM_HOT]) begin
      pool_pick = STREAM_HOT;
    end
  end

  assign o_pool_req_valid = i_rst_n && pool_valid != '0 && grant_fifo_ready;
  assign o_pool_req_stream = pool_pick;
  // The GC stream may take from the reserve while a re-drive waits for one of its slots.
  assign o_pool_req_redrive = pool_pick == STREAM_GC && redrive_valid;
  assign pool_fire = o_pool_req_valid && i_pool_req_ready;

  dcf_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(GRANT_DEPTH)
  ) u_grants (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pool_fire),
      .o_ready(grant_fifo_ready),
      .i_data (pool_pick),
      .o_valid(grant_fifo_valid),
      .i_ready(i_pool_grant_valid),
      .o_data (grant_stream),
      .o_count(grant_count)
  );

  // bad-block reads
  dcf_alloc_merge #(
      .N(STREAMS),
      .T(dram_cmd_t)
  ) u_ar_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_valid),
      .o_ready(ar_ready),
      .i_data (ar_command),
      .i_last ('1),
      .o_valid(o_dram_ar_valid),
      .i_ready(i_dram_ar_ready),
      .o_data (o_dram_ar)
  );

  assign o_dram_r_ready = i_rst_n;
  assign o_dram_error = i_rst_n && dram_error != '0;
  assign o_fatal = i_rst_n && fatal != '0;

  // journal notices
  dcf_alloc_merge #(
      .N(STREAMS),
      .T(open_notice_t)
  ) u_open_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(open_valid),
      .o_ready(open_ready),
      .i_data (open_notice),
      .i_last ('1),
      .o_valid(o_dwl_open_valid),
      .i_ready(i_dwl_open_ready),
      .o_data (open_merged)
  );

  assign o_dwl_open = open_merged.dwl;
  assign o_dwl_open_records = open_merged.records;

  // failed walks into the holding table
  dcf_alloc_merge #(
      .N(STREAMS),
      .T(failed_slot_t)
  ) u_failed_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(failed_valid),
      .o_ready(failed_ready),
      .i_data (failed_slot),
      .i_last ('1),
      .o_valid(failed_merge_valid),
      .i_ready(failed_merge_ready),
      .o_data (failed_merged)
  );

  dcf_holding #(
      .ENTRIES(HOLD_ENTRIES)
  ) u_holding (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_failed_valid   (failed_merge_valid),
      .o_failed_ready   (failed_merge_ready),
      .i_failed_ppa     (failed_merged.ppa),
      .i_failed_handle  (failed_merged.handle),
      .i_failed_lba     (failed_merged.lba),
      .i_failed_record  (failed_merged.record),
      .o_map_valid      (map_valid[HOLDING]),
      .i_map_ready      (map_ready[HOLDING]),
      .o_map            (map_request[HOLDING]),
      .i_resp_valid     (resp_head_valid && resp_stream_raw == '1),
      .i_resp           (resp_head),
      .o_redrive_valid  (redrive_valid),
      .i_redrive_ready  (redrive_ready),
      .o_redrive        (redrive),
      .o_redrive_index  (redrive_index),
      .i_assign_die     (gc_assign_die),
      .i_assign_sb      (gc_assign_sb),
      .i_assign_wl      (gc_assign_wl),
      .i_cas_done_valid (cas_done_valid),
      .i_cas_done_index (gc_context[PPA_W+:HOLD_INDEX_W]),
      .i_copy_done_valid(dwl_done_valid[STREAM_GC]),
      .i_copy_done      (dwl_done[STREAM_GC].dwl),
      .o_release_valid  (release_valid[HOLDING]),
      .i_release_ready  (release_ready[HOLDING]),
      .o_release_handle (release_handle[HOLDING]),
      .i_query_valid    (query_accept),
      .i_query_ppa      (i_query_ppa),
      .o_query_hit      (hold_hit),
      .o_query_handle   (hold_handle),
      .i_named_sb       (i_gate_sb),
      .o_named          (o_gate_held),
      .o_pad            (hold_pad),
      .o_busy           (hold_busy)
  );

  assign o_redrive_busy = i_rst_n && (hold_busy || failing != '0 || failed_merge_valid);

  dcf_alloc_merge #(
      .N(STREAMS),
      .T(dwl_seal_t)
  ) u_seal_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seal_valid),
      .o_ready(seal_ready),
      .i_data (seal_notice),
      .i_last ('1),
      .o_valid(o_dwl_seal_valid),
      .i_ready(i_dwl_seal_ready),
      .o_data (o_dwl_seal)
  );

  dcf_alloc_merge #(
      .N(STREAMS),
      .T(control_record_t)
  ) u_control_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(control_valid),
      .o_ready(control_ready),
      .i_data (control_record),
      .i_last ('1),
      .o_valid(o_control_valid),
      .i_ready(i_control_ready),
      .o_data (o_control)
  );

  dcf_alloc_merge #(
      .N(STREAMS),
      .T(logic [SB_W-1:0])
  ) u_closed_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(closed_valid),
      .o_ready(closed_ready),
      .i_data (closed_sb),
      .i_last ('1),
      .o_valid(o_sb_closed_valid),
      .i_ready(i_sb_closed_ready),
      .o_data (o_sb_closed_sb)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_buffer_valid && !i_buffer_ready |=> o_buffer_valid && $stable(o_buffer))
  else $error("buffer message changed while stalled");

  assert property (o_die_valid && !o_die.first && !i_die_ready |=> o_die_valid && $stable(o_die))
  else $error("die beat inside a command changed while stalled");

  assert property (o_die_valid && o_die.first |-> int'(o_die.die) < NUM_DIES &&
                   i_dies_ready[o_die.die] && !i_dies_open[o_die.die])
  else $error("command started on die %0d, which cannot start one", o_die.die);

  assert property (o_die_valid && !die_hold_r |-> i_dies_ready[o_die.die])
  else $error("die beat offered to die %0d while it is not ready", o_die.die);

  assert property (o_map_valid && !i_map_ready |=> o_map_valid && $stable(o_map))
  else $error("map request changed while stalled");

  assert property (o_journal_done_valid && !i_journal_done_ready |=>
                   o_journal_done_valid && $stable(
      o_journal_done
  ))
  else $error("journal done notice changed while stalled");

  assert property (o_tracker_done_valid && !i_tracker_done_ready |=>
                   o_tracker_done_valid && $stable(
      o_tracker_done
  ))
  else $error("tracker done notice changed while stalled");

  assert property (i_write_valid && !o_write_ready |=> i_write_valid && $stable(i_write))
  else $error("write block changed while stalled");

  assert property (i_reloc_valid && !o_reloc_ready |=> i_reloc_valid && $stable(i_reloc))
  else $error("relocation changed while stalled");

  assert property (!i_pacing |-> o_grant_take_valid == '0)
  else $error("pacing grant taken while GC is not pacing");

  assert property (GRANT_W'(o_grant_take_valid[TAKE_HOT] ? o_grant_take_slots[TAKE_HOT] : '0) +
                   GRANT_W'(o_grant_take_valid[TAKE_COLD] ? o_grant_take_slots[TAKE_COLD] : '0)
                   <= i_host_grant)
  else $error("host streams took more than the pacing grant");

  assert property (o_grant_take_valid[TAKE_HOT] |-> open_valid[STREAM_HOT])
  else $error("hot grant taken without an open");

  assert property (o_grant_take_valid[TAKE_COLD] |-> open_valid[STREAM_COLD])
  else $error("cold grant taken without an open");

  assert property (i_write_valid |-> i_write.stream inside {STREAM_HOT, STREAM_COLD})
  else $error("write block for the GC stream");

  assert property (i_extra_valid |-> i_extra.stream inside {STREAM_HOT, STREAM_COLD, STREAM_GC})
  else $error("record without a slot offered to an unknown stream");

  assert property (i_pad_valid |-> i_pad.stream inside {STREAM_HOT, STREAM_COLD, STREAM_GC})
  else $error("pad request for an unknown stream");

  assert property (resp_push |-> resp_push_ready)
  else $error("map response beyond the credit");

  assert property (resp_count <= outstanding_r && outstanding_r <= RESP_COUNT_W'(unsigned'(RESP_DEPTH)))
  else $error("map response credit out of step");

  assert property (done_push |-> done_push_ready)
  else $error("done queue overflow");

  assert property (buffer_push |-> buffer_push_ready)
  else $error("buffer queue overflow");

  assert property (done_push |-> $onehot(dwl_done_valid))
  else $error("two done notices in one cycle");

  assert property ($onehot0(done_valid[STREAM_COLD:STREAM_HOT]))
  else $error("two block completions in one cycle");

  // the answer comes exactly QUERY_LATENCY cycles after the query
  assert property (query_accept |-> ##QUERY_LATENCY o_answer_valid)
  else $error("query answer late");

  assert property ($onehot0(query_hit))
  else $error("query hit in two streams");

  assert property (query_hit != '0 |-> query_stage2_r)
  else $error("query hit without a query");

  assert property (i_status_valid |-> i_status.ctx.unit == DIE_UNIT_ALLOC)
  else $error("die status for another unit");

  assert property (i_pool_grant_valid |-> grant_fifo_valid)
  else $error("pool grant without a request");

  assert property (int'(grant_count) <= STREAMS)
  else $error("more pool requests than streams");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_write_ready && !o_reloc_ready &&
                   !o_query_ready && !o_map_valid && !o_buffer_valid && !o_die_valid &&
                   !o_status_ready && !o_dram_ar_valid && !o_pool_req_valid &&
                   !o_sb_closed_valid && !o_dwl_open_valid && !o_dwl_seal_valid &&
                   !o_control_valid && !o_extra_ready && !o_pad_ready && !o_answer_valid &&
                   !o_block_done_valid && !o_reloc_done_valid && !o_journal_done_valid &&
                   !o_tracker_done_valid && !o_dram_r_ready && !o_retain_sent &&
                   o_grant_take_valid == '0)
  else $error("allocator handshake open during reset");

  initial begin
    assert (NUM_DIES >= 1 && NUM_DIES <= MAX_DIES && NUM_PLANES >= 1 && NUM_PLANES <= MAX_PLANES &&
            NUM_WLS >= 2 && NUM_WLS <= MAX_WLS && NUM_SBS > ROOT_SBS && NUM_SBS <= MAX_SBS)
    else $fatal(1, "unsupported allocator geometry");
  end
`endif

endmodule
