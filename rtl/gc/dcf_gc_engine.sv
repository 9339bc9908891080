module dcf_gc_engine
  import dcf_pkg::*;
  import dcf_gc_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS = MAX_SBS,
    parameter int NUM_WLS = MAX_WLS,
    parameter int NUM_LBAS = MAX_LBAS,
    parameter int STATUS_DEPTH = 32,
    parameter int CLEAR_DEPTH = 16,
    parameter int WORD_DEPTH = 16,
    parameter int DIE_QUEUE_DEPTH = 2,
    parameter int REFRESH_DEPTH = 4,
    parameter int RETRY_CYCLES = 64,
    parameter int PAD_CYCLES = 8192
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_enable,
    input  logic             [          SB_W:0]                 i_gc_start,
    input  logic             [          SB_W:0]                 i_gc_stop,
    input  logic             [          SB_W:0]                 i_pool_count,
    input  logic                                                i_pool_low,
    input  logic             [ DRAM_PAGE_W-1:0]                 i_bitmap_page,
    input  logic             [ DRAM_PAGE_W-1:0]                 i_bbt_page,
    output logic                                                o_victim_req_valid,
    input  logic                                                i_victim_req_ready,
    input  logic                                                i_victim_valid,
    input  logic                                                i_victim_found,
    input  logic             [        SB_W-1:0]                 i_victim_sb,
    input  logic                                                i_no_victim,
    input  logic                                                i_refresh_valid,
    output logic                                                o_refresh_ready,
    input  refresh_req_t                                        i_refresh,
    output logic                                                o_sb_read_valid,
    input  logic                                                i_sb_read_ready,
    output logic             [        SB_W-1:0]                 o_sb_read_sb,
    input  logic                                                i_sb_report_valid,
    input  sb_report_t                                          i_sb_report,
    input  logic                                                i_sb_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the kind and state of an update tell its own event
    input  sb_op_t                                              i_sb_event_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sb_report_t                                          i_sb_event,
    output logic                                                o_sb_update_valid,
    input  logic                                                i_sb_update_ready,
    output sb_update_t                                          o_sb_update,
    output logic                                                o_victim_clear_valid,
    input  logic                                                i_victim_clear_ready,
    output ppa_t                                                o_victim_clear,
    input  logic                                                i_tracker_idle,
    output logic             [        SB_W-1:0]                 o_drain_sb,
    input  logic                                                i_drain_busy,
    output logic                                                o_reloc_valid,
    input  logic                                                i_reloc_ready,
    output relocation_t                                         o_reloc,
    input  logic                                                i_reloc_done_valid,
    input  relocation_done_t                                    i_reloc_done,
    output logic                                                o_gc_pad,
    output logic                                                o_pacing,
    output logic             [     GRANT_W-1:0]                 o_host_grant,
    input  logic             [HOST_STREAMS-1:0]                 i_grant_take_valid,
    input  logic             [HOST_STREAMS-1:0][DWL_SLOT_W-1:0] i_grant_take_slots,
    output logic                                                o_buffer_valid,
    input  logic                                                i_buffer_ready,
    output buffer_msg_t                                         o_buffer,
    input  logic             [    MAX_DIES-1:0]                 i_dies_ready,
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
    output logic                                                o_lost_valid,
    input  logic                                                i_lost_ready,
    output ppa_t                                                o_lost,
    input  logic                                                i_lost_done_valid,
    input  logic                                                i_lost_done_clear,
    output logic                                                o_quarantine_valid,
    input  logic                                                i_quarantine_ready,
    output logic             [        SB_W-1:0]                 o_quarantine_sb,
    output logic                                                o_checkpoint_request,
    output logic                                                o_collecting,
    output logic                                                o_active,
    output logic                                                o_dram_error
);

  localparam int PLANE_SLOTS = LEVELS * SLOTS_PER_PAGE * NUM_WLS;
  localparam int CAPACITY_W = COUNT_W;
  localparam int MARGIN_W = CAPACITY_W + SB_W + 1;
  localparam int SUM_W = GRANT_W + 2;
  localparam int RETRY_W = $clog2(RETRY_CYCLES + 1);
  localparam int AGE_W = $clog2(PAD_CYCLES + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(PAD_CYCLES);
  localparam int REFRESH_INDEX_W = (REFRESH_DEPTH > 1) ? $clog2(REFRESH_DEPTH) : 1;
  localparam int REFRESH_COUNT_W = $clog2(REFRESH_DEPTH + 1);
  localparam logic [RETRY_W-1:0] RETRY = RETRY_W'(RETRY_CYCLES);
  localparam logic [REFRESH_INDEX_W-1:0] LAST_REFRESH = REFRESH_INDEX_W'(REFRESH_DEPTH - 1);
  localparam logic [SUM_W-1:0] GRANT_MAX = SUM_W'({GRANT_W{1'b1}});

  typedef enum logic [3:0] {
    VICTIM_IDLE       = 4'd0,
    VICTIM_SELECT     = 4'd1,
    VICTIM_CHOICE     = 4'd2,
    VICTIM_INFO       = 4'd3,
    VICTIM_INFO_WAIT  = 4'd4,
    VICTIM_MARK       = 4'd5,
    VICTIM_WALK       = 4'd6,
    VICTIM_SETTLE     = 4'd7,
    VICTIM_DRAIN      = 4'd8,
    VICTIM_COUNT      = 4'd9,
    VICTIM_COUNT_WAIT = 4'd10,
    VICTIM_FINISH     = 4'd11,
    VICTIM_CONFIRM    = 4'd12
  } victim_state_e;

  // victim sequence
  victim_state_e                       state_r;
  victim_state_e                       state_nxt;
  logic          [           SB_W-1:0] victim_sb_r;
  logic                                refresh_victim_r;
  logic          [        COUNT_W-1:0] count_r;
  logic          [        COUNT_W-1:0] selected_count_r;
  logic          [             SB_W:0] selected_free_r;
  logic                                quarantine_r;
  logic                                update_sent_r;
  logic                                report_sent_r;
  logic                                walk_start;
  logic                                walk_busy;
  logic                                move_busy;
  logic                                active_r;
  logic                                active_nxt;
  logic                                hold_r;
  logic          [        RETRY_W-1:0] select_wait_r;
  logic          [        RETRY_W-1:0] refresh_wait_r;
  logic                                checkpoint_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the close epoch is the selector's
  sb_info_t                            report;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                candidate_ok;
  logic                                refresh_defer;
  logic                                no_victim_answer;
  logic                                collecting;
  logic                                mark_event;
  logic                                mark_refused;
  logic                                marked_r;

  // refresh queue
  refresh_req_t                        refresh_r        [REFRESH_DEPTH];
  logic          [  REFRESH_DEPTH-1:0] refresh_valid_r;
  logic          [REFRESH_INDEX_W-1:0] refresh_head_r;
  logic          [REFRESH_INDEX_W-1:0] refresh_tail_r;
  logic          [REFRESH_COUNT_W-1:0] refresh_count_r;
  logic          [  REFRESH_DEPTH-1:0] refresh_match;
  logic                                refresh_take;
  logic                                refresh_merge;
  logic                                refresh_push;
  logic                                refresh_pop;
  logic                                refresh_rotate;
  refresh_req_t                        refresh_head;

  // pacing
  logic          [       MEMBER_W-1:0] members;
  logic          [            DIE_W:0] member_dies;
  logic                                members_valid;
  logic          [     CAPACITY_W-1:0] summaries_r;
  logic          [     CAPACITY_W-1:0] data_room_r;
  logic                                full_victim_r;
  logic                                grant_valid_r    [            3];
  logic          [     CAPACITY_W-1:0] capacity_r;
  logic          [       CAPACITY_W:0] overhead_r;
  logic          [             SB_W:0] deficit_r;
  logic          [       MARGIN_W-1:0] margin_r;
  logic signed   [     CAPACITY_W+1:0] left_r;
  logic          [        GRANT_W-1:0] grant_r;
  logic signed   [       MARGIN_W+1:0] grant_wide;
  logic          [        GRANT_W-1:0] host_grant_r;
  logic          [          SUM_W-1:0] taken;
  logic signed   [            SUM_W:0] grant_sum;

  // GC stream pad
  logic                                relocated_r;
  logic          [          AGE_W-1:0] age_r;
  logic                                pad_request;
  logic                                pad_r;

  // walk and moves
  logic          [ SLOTS_PER_PAGE-1:0] issue_slots;
  logic                                credit_ok;
  logic                                walk_dram_error;

  // start and stop
  always_comb begin
    active_nxt = active_r;
    if (!i_enable) begin
      active_nxt = 1'b0;
    end else if (!active_r) begin
      // host streams stop at the low-water mark, which can lie above GC_START when the
      // checkpoint allowance is more than one superblock
      active_nxt = i_pool_count <= i_gc_start || i_pool_low;
    end else if (state_r == VICTIM_IDLE && (i_pool_count >= i_gc_stop ||
                                             (full_victim_r && i_pool_count > i_gc_start))) begin
      // A walk of a victim with no stale slot frees no room, so GC above GC_START stops after
      // one instead of walking full victims for as long as the pool stays below GC_STOP.
      active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
    end
  end

  // victim sequence
  assign report = i_sb_report.info;
  assign refresh_head = refresh_r[refresh_head_r];
  assign collecting = state_r inside {VICTIM_MARK, VICTIM_CONFIRM, VICTIM_WALK, VICTIM_SETTLE,
                                      VICTIM_DRAIN, VICTIM_COUNT, VICTIM_COUNT_WAIT, VICTIM_FINISH};
  assign no_victim_answer = state_r == VICTIM_CHOICE && i_victim_valid && !i_victim_found;

  // The tracker refuses COLLECTING for a superblock that reached the gate after the candidate
  // read, and its own event for the update is the only one that says so.
  assign mark_event = state_r == VICTIM_CONFIRM && i_sb_event_valid &&
      i_sb_event.sb == victim_sb_r && i_sb_event_op.kind == SB_OP_STATE &&
      i_sb_event_op.state == SB_COLLECTING;
  assign mark_refused = mark_event && i_sb_event.info.state != SB_COLLECTING;

  // A refresh waits for an open superblock to close, and any other state or a newer erase
  // generation makes it stale.
  always_comb begin
    candidate_ok  = 1'b0;
    refresh_defer = 1'b0;
    if (refresh_victim_r) begin
      if (report.generation == refresh_head.generation) begin
        candidate_ok  = report.state == SB_CLOSED;
        refresh_defer = report.state == SB_OPEN;
      end
    end else begin
      candidate_ok = report.state == SB_CLOSED && !report.is_protected && report.count != '0;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      VICTIM_IDLE: begin
        if (i_enable && refresh_count_r != '0 && refresh_wait_r == '0) begin
          state_nxt = VICTIM_INFO;
        end else if (i_enable && active_r && active_nxt && select_wait_r == '0 &&
                     !(hold_r && i_no_victim)) begin
          // GC stops in the idle cycle after a walk, so that cycle must not choose a victim
          state_nxt = VICTIM_SELECT;
        end
      end
      VICTIM_SELECT: begin
        if (i_victim_req_ready) begin
          state_nxt = VICTIM_CHOICE;
        end
      end
      VICTIM_CHOICE: begin
        if (i_victim_valid) begin
          state_nxt = i_victim_found ? VICTIM_INFO : VICTIM_IDLE;
        end
      end
      VICTIM_INFO: begin
        if (i_sb_read_ready) begin
          state_nxt = VICTIM_INFO_WAIT;
        end
      end
      VICTIM_INFO_WAIT: begin
        if (i_sb_report_valid) begin
          state_nxt = candidate_ok ? VICTIM_MARK : VICTIM_IDLE;
        end
      end
      VICTIM_MARK: begin
        if (i_sb_update_ready) begin
          state_nxt = VICTIM_CONFIRM;
        end
      end
      VICTIM_CONFIRM: begin
        if (mark_refused) begin
          state_nxt = VICTIM_IDLE;
        end else if ((marked_r || mark_event) && !i_drain_busy) begin
          state_nxt = VICTIM_WALK;
        end
      end
      VICTIM_WALK: begin
        if (!walk_busy && !move_busy) begin
          state_nxt = VICTIM_SETTLE;
        end
      end
      VICTIM_SETTLE: begin
        state_nxt = VICTIM_DRAIN;
      end
      VICTIM_DRAIN: begin
        if (count_r == '0) begin
          state_nxt = VICTIM_FINISH;
        end else if (i_tracker_idle) begin
          state_nxt = VICTIM_COUNT;
        end
      end
      VICTIM_COUNT: begin
        if (i_sb_read_ready) begin
          state_nxt = VICTIM_COUNT_WAIT;
        end
      end
      VICTIM_COUNT_WAIT: begin
        if (i_sb_report_valid) begin
          state_nxt = VICTIM_FINISH;
        end
      end
      VICTIM_FINISH: begin
        if ((update_sent_r || i_sb_update_ready) &&
            (!quarantine_r || report_sent_r || i_quarantine_ready)) begin
          state_nxt = VICTIM_IDLE;
        end
      end
      default: state_nxt = VICTIM_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= VICTIM_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == VICTIM_IDLE && state_nxt == VICTIM_INFO) begin
      victim_sb_r      <= refresh_head.sb;
      refresh_victim_r <= 1'b1;
    end else if (state_r == VICTIM_CHOICE && i_victim_valid) begin
      victim_sb_r      <= i_victim_sb;
      refresh_victim_r <= 1'b0;
    end
  end

  // The count follows the tracker's results for the victim, its own reads and every change,
  // which leave the tracker in one stream and so in order.
  always_ff @(posedge i_clk) begin
    if (i_sb_report_valid && state_r inside {VICTIM_INFO_WAIT, VICTIM_COUNT_WAIT}) begin
      count_r <= report.count;
    end else if (i_sb_event_valid && i_sb_event.sb == victim_sb_r) begin
      count_r <= i_sb_event.info.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == VICTIM_INFO_WAIT && i_sb_report_valid) begin
      selected_count_r <= report.count;
      selected_free_r  <= i_pool_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == VICTIM_MARK) begin
      quarantine_r <= 1'b0;
    end else if (state_r == VICTIM_COUNT_WAIT && i_sb_report_valid) begin
      quarantine_r <= report.count != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != VICTIM_FINISH) begin
      update_sent_r <= 1'b0;
      report_sent_r <= 1'b0;
    end else begin
      update_sent_r <= update_sent_r || i_sb_update_ready;
      report_sent_r <= report_sent_r || i_quarantine_ready;
    end
  end

  assign walk_start = state_r == VICTIM_CONFIRM && state_nxt == VICTIM_WALK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != VICTIM_CONFIRM) begin
      marked_r <= 1'b0;
    end else if (mark_event) begin
      marked_r <= 1'b1;
    end
  end

  // sets still buffered for the victim reach DRAM before its bitmap is read
  assign o_drain_sb = victim_sb_r;

  // retries after an empty choice, a stale candidate or a refresh of an open superblock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r         <= 1'b0;
      select_wait_r  <= '0;
      refresh_wait_r <= '0;
      checkpoint_r   <= 1'b0;
    end else begin
      checkpoint_r <= no_victim_answer;
      if (no_victim_answer) begin
        hold_r <= 1'b1;
      end else if (!i_no_victim) begin
        hold_r <= 1'b0;
      end
      if (no_victim_answer || mark_refused ||
          (state_r == VICTIM_INFO_WAIT && i_sb_report_valid && !refresh_victim_r && !candidate_ok)) begin
        select_wait_r <= RETRY;
      end else if (select_wait_r != '0) begin
        select_wait_r <= select_wait_r - 1'b1;
      end
      if (refresh_rotate) begin
        refresh_wait_r <= RETRY;
      end else if (refresh_wait_r != '0) begin
        refresh_wait_r <= refresh_wait_r - 1'b1;
      end
    end
  end

  // tracker and selector requests
  assign o_victim_req_valid = i_rst_n && state_r == VICTIM_SELECT;
  assign o_sb_read_valid = i_rst_n && state_r inside {VICTIM_INFO, VICTIM_COUNT};
  assign o_sb_read_sb = victim_sb_r;
  assign o_sb_update_valid = i_rst_n &&
      (state_r == VICTIM_MARK || (state_r == VICTIM_FINISH && !update_sent_r));

  always_comb begin
    o_sb_update = '0;
    o_sb_update.kind = SB_UPDATE_STATE;
    o_sb_update.sb = victim_sb_r;
    if (state_r == VICTIM_MARK) begin
      o_sb_update.state = SB_COLLECTING;
    end else begin
      o_sb_update.state = quarantine_r ? SB_QUARANTINE : SB_GATED;
    end
  end

  assign o_quarantine_valid = i_rst_n && state_r == VICTIM_FINISH && quarantine_r && !report_sent_r;
  assign o_quarantine_sb = victim_sb_r;
  assign o_checkpoint_request = checkpoint_r;
  assign o_collecting = collecting;
  assign o_active = active_r;

  // Ask for a pad of the GC stream once the engine idles after relocating, or PAD_CYCLES after
  // the first relocation since the last pad. The slots of failed compare-and-swaps have no record,
  // so no barrier would pad their die word line, and the erase of their victim waits for it. A
  // relocation handed over with the request is already assigned when the pad reaches the stream.
  assign pad_request = relocated_r &&
      ((state_r == VICTIM_IDLE && state_nxt == VICTIM_IDLE) || age_r == AGE_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      relocated_r <= 1'b0;
      age_r       <= '0;
      pad_r       <= 1'b0;
    end else begin
      if (pad_request) begin
        relocated_r <= 1'b0;
      end else if (o_reloc_valid && i_reloc_ready) begin
        relocated_r <= 1'b1;
      end
      if (!relocated_r || pad_request) begin
        age_r <= '0;
      end else begin
        age_r <= age_r + 1'b1;
      end
      pad_r <= pad_request;
    end
  end

  assign o_gc_pad = i_rst_n && pad_r;

  // refresh requests, merged per superblock
  for (genvar entry = 0; entry < REFRESH_DEPTH; entry++) begin : g_refresh_match
    assign refresh_match[entry] = refresh_valid_r[entry] && refresh_r[entry].sb == i_refresh.sb;
  end

  assign o_refresh_ready = i_rst_n && state_r != VICTIM_INFO_WAIT &&
      int'(refresh_count_r) < REFRESH_DEPTH;
  assign refresh_take = i_refresh_valid && o_refresh_ready;
  assign refresh_merge = refresh_match != '0 || (collecting && i_refresh.sb == victim_sb_r);
  assign refresh_push = refresh_take && !refresh_merge;
  assign refresh_pop = state_r == VICTIM_INFO_WAIT && i_sb_report_valid && refresh_victim_r;
  assign refresh_rotate = refresh_pop && refresh_defer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_valid_r <= '0;
      refresh_head_r  <= '0;
      refresh_tail_r  <= '0;
      refresh_count_r <= '0;
    end else begin
      if (refresh_pop) begin
        refresh_valid_r[refresh_head_r] <= 1'b0;
      end
      if (refresh_push || refresh_rotate) begin
        refresh_valid_r[refresh_tail_r] <= 1'b1;
      end
      if (refresh_push || refresh_rotate) begin
        refresh_tail_r <= (refresh_tail_r == LAST_REFRESH) ? '0 : refresh_tail_r + 1'b1;
      end
      if (refresh_pop) begin
        refresh_head_r <= (refresh_head_r == LAST_REFRESH) ? '0 : refresh_head_r + 1'b1;
      end
      refresh_count_r <= refresh_count_r + REFRESH_COUNT_W'(refresh_push) -
          REFRESH_COUNT_W'(refresh_pop && !refresh_rotate);
    end
  end

  // A rotated head is rewritten at the tail, which is its own place when the queue is full.
  // Requests are not taken in that cycle, so the tail has one writer.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < REFRESH_DEPTH; entry++) begin
      if (refresh_push && refresh_tail_r == REFRESH_INDEX_W'(unsigned'(entry))) begin
        refresh_r[entry] <= i_refresh;
      end else if (refresh_take && refresh_match[entry]) begin
        refresh_r[entry].generation <= i_refresh.generation;
      end else if (refresh_rotate && refresh_tail_r == REFRESH_INDEX_W'(unsigned'(entry))) begin
        refresh_r[entry] <= refresh_head;
      end
    end
  end

  // pacing grants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r[0] <= 1'b0;
      grant_valid_r[1] <= 1'b0;
      grant_valid_r[2] <= 1'b0;
    end else begin
      grant_valid_r[0] <= members_valid;
      grant_valid_r[1] <= grant_valid_r[0];
      grant_valid_r[2] <= grant_valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (members_valid) begin
      capacity_r <= CAPACITY_W'(members) * CAPACITY_W'(unsigned'(PLANE_SLOTS));
      summaries_r <= CAPACITY_W'(member_dies) * CAPACITY_W'(unsigned'(NUM_WLS));
      overhead_r <= (CAPACITY_W + 1)'(selected_count_r) + (CAPACITY_W + 1)'(selected_count_r >> 3);
      deficit_r  <= (selected_free_r < i_gc_start) ? i_gc_start - selected_free_r : '0;
    end
    if (grant_valid_r[0]) begin
      data_room_r <= capacity_r - summaries_r;
      margin_r <= MARGIN_W'(deficit_r) * MARGIN_W'(capacity_r >> 6);
      left_r   <= signed'((CAPACITY_W + 2)'(capacity_r)) - signed'((CAPACITY_W + 2)'(overhead_r));
    end
    if (grant_valid_r[1]) begin
      grant_r <= (grant_wide > 0) ? GRANT_W'(unsigned'(grant_wide)) : '0;
    end
  end

  assign grant_wide = (MARGIN_W + 2)'(left_r) - signed'((MARGIN_W + 2)'(margin_r));

  // Both host streams may take in one cycle, and each checks only the registered count, so the
  // sum is clamped and flagged instead of wrapping.
  always_comb begin
    taken = '0;
    for (int stream = 0; stream < HOST_STREAMS; stream++) begin
      if (i_grant_take_valid[stream]) begin
        taken = taken + SUM_W'(i_grant_take_slots[stream]);
      end
    end
  end

  assign grant_sum = signed'((SUM_W + 1)'(host_grant_r)) +
      signed'((SUM_W + 1)'(grant_valid_r[2] ? grant_r : '0)) - signed'((SUM_W + 1)'(taken));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active_nxt) begin
      host_grant_r <= '0;
    end else if (grant_sum < 0) begin
      host_grant_r <= '0;
    end else if (grant_sum > signed'((SUM_W + 1)'(GRANT_MAX))) begin
      host_grant_r <= '1;
    end else begin
      host_grant_r <= GRANT_W'(unsigned'(grant_sum));
    end
  end

  // A victim whose count fills every data slot it can hold at one summary slot per die word line
  // has no stale slot. Its walk frees no room, so it holds pacing off until the next selection.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active_nxt) begin
      full_victim_r <= 1'b0;
    end else if (grant_valid_r[1]) begin
      full_victim_r <= data_room_r != '0 && selected_count_r >= data_room_r;
    end
  end

  // No pacing while the selector has no eligible superblock or the victim has no stale slot,
  // because host writes would wait for grants that no walk could earn.
  assign o_pacing = active_r && !hold_r && !full_victim_r;
  assign o_host_grant = host_grant_r;

  dcf_gc_walk #(
      .NUM_DIES       (NUM_DIES),
      .NUM_PLANES     (NUM_PLANES),
      .NUM_WLS        (NUM_WLS),
      .WORD_DEPTH     (WORD_DEPTH),
      .DIE_QUEUE_DEPTH(DIE_QUEUE_DEPTH)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bitmap_page  (i_bitmap_page),
      .i_bbt_page     (i_bbt_page),
      .i_start        (walk_start),
      .i_sb           (victim_sb_r),
      .o_busy         (walk_busy),
      .o_members_valid(members_valid),
      .o_members      (members),
      .o_member_dies  (member_dies),
      .i_dies_ready   (i_dies_ready),
      .i_credit_ok    (credit_ok),
      .o_die_valid    (o_die_valid),
      .i_die_ready    (i_die_ready),
      .o_die          (o_die),
      .o_issue_slots  (issue_slots),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (o_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .o_dram_r_ready (o_dram_r_ready),
      .i_dram_r       (i_dram_r),
      .o_dram_error   (walk_dram_error)
  );

  dcf_gc_move #(
      .NUM_LBAS    (NUM_LBAS),
      .STATUS_DEPTH(STATUS_DEPTH),
      .CLEAR_DEPTH (CLEAR_DEPTH)
  ) u_move (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sb                (victim_sb_r),
      .i_issue_slots       (issue_slots),
      .o_credit_ok         (credit_ok),
      .o_busy              (move_busy),
      .i_status_valid      (i_status_valid),
      .o_status_ready      (o_status_ready),
      .i_status            (i_status),
      .o_reloc_valid       (o_reloc_valid),
      .i_reloc_ready       (i_reloc_ready),
      .o_reloc             (o_reloc),
      .i_reloc_done_valid  (i_reloc_done_valid),
      .i_reloc_done        (i_reloc_done),
      .o_victim_clear_valid(o_victim_clear_valid),
      .i_victim_clear_ready(i_victim_clear_ready),
      .o_victim_clear      (o_victim_clear),
      .o_buffer_valid      (o_buffer_valid),
      .i_buffer_ready      (i_buffer_ready),
      .o_buffer            (o_buffer),
      .o_lost_valid        (o_lost_valid),
      .i_lost_ready        (i_lost_ready),
      .o_lost              (o_lost),
      .i_lost_done_valid   (i_lost_done_valid),
      .i_lost_done_clear   (i_lost_done_clear)
  );

  assign o_dram_error = walk_dram_error;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_victim_valid |-> state_r == VICTIM_CHOICE)
  else $error("victim answer without a request");

  assert property (i_victim_valid && i_victim_found |-> int'(i_victim_sb) < NUM_SBS)
  else $error("victim beyond the geometry");

  assert property (i_sb_report_valid && state_r inside {VICTIM_INFO_WAIT, VICTIM_COUNT_WAIT}
                   |-> i_sb_report.sb == victim_sb_r)
  else $error("superblock report for another superblock");

  assert property (i_reloc_done_valid |-> collecting)
  else $error("relocation answer outside a walk");

  assert property (i_status_valid |-> collecting)
  else $error("victim read status outside a walk");

  assert property (i_reloc_done_valid |-> i_reloc_done.victim.block == victim_sb_r)
  else $error("relocation answer for another superblock");

  assert property (o_reloc_valid |-> state_r == VICTIM_WALK)
  else $error("relocation outside a walk");

  assert property (state_r == VICTIM_CONFIRM |-> !walk_busy && !move_busy)
  else $error("walk running before its victim was confirmed");

  assert property (o_gc_pad |-> !relocated_r)
  else $error("GC stream pad with a relocation since the request");

  assert property (!active_r |-> host_grant_r == '0)
  else $error("grants held while GC is stopped");

  assert property (grant_sum >= 0)
  else $error("host streams took more slots than were granted");

  assert property (int'(refresh_count_r) == $countones(refresh_valid_r))
  else $error("refresh queue count out of step");

  assert property (o_sb_read_valid && !i_sb_read_ready |=> o_sb_read_valid && $stable(o_sb_read_sb))
  else $error("superblock read changed while stalled");

  assert property (o_sb_update_valid && !i_sb_update_ready |=> o_sb_update_valid && $stable(
      o_sb_update
  ))
  else $error("state update changed while stalled");

  assert property (o_quarantine_valid && !i_quarantine_ready |=> o_quarantine_valid && $stable(
      o_quarantine_sb
  ))
  else $error("quarantine report changed while stalled");

  assert property (o_victim_req_valid && !i_victim_req_ready |=> o_victim_req_valid)
  else $error("victim request withdrawn");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_refresh_ready && !o_victim_req_valid &&
                   !o_sb_read_valid && !o_sb_update_valid && !o_quarantine_valid && !o_gc_pad)
  else $error("GC handshake open in reset");

  cover property (pad_request);
  cover property (pad_request && state_r != VICTIM_IDLE);
  cover property (mark_refused);
  cover property (state_r == VICTIM_CONFIRM && marked_r && i_drain_busy);
  cover property (refresh_rotate);
  cover property (refresh_take && refresh_merge);
  cover property (state_r == VICTIM_DRAIN && count_r == '0);
  cover property (state_r == VICTIM_COUNT_WAIT && i_sb_report_valid && report.count != '0);
  cover property (grant_valid_r[2] && grant_r == '0);
  cover property (grant_valid_r[2] && |i_grant_take_valid);
`endif

endmodule
