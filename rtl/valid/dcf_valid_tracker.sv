module dcf_valid_tracker
  import dcf_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS = MAX_SBS,
    parameter int WORDS = 8,
    parameter int CHECKPOINT_ALLOWANCE = checkpoint_allowance(
        MAX_DIES, MAX_PLANES, MAX_SBS, MAX_WLS, MAX_LBAS
    )
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic        [DRAM_PAGE_W-1:0]           i_bitmap_page,
    input  logic        [         SB_W:0]           i_reserve,
    input  logic                                    i_mounted,
    input  logic        [           15:0]           i_epoch_closes,
    input  logic                                    i_valid_op_valid,
    output logic                                    o_valid_op_ready,
    input  valid_op_t                               i_valid_op,
    input  logic                                    i_replay_valid,
    output logic                                    o_replay_ready,
    input  valid_op_t                               i_replay,
    input  logic                                    i_rebuild_valid,
    output logic                                    o_rebuild_ready,
    input  sb_report_t                              i_rebuild,
    input  logic                                    i_victim_clear_valid,
    output logic                                    o_victim_clear_ready,
    input  ppa_t                                    i_victim_clear,
    input  logic                                    i_pool_req_valid,
    output logic                                    o_pool_req_ready,
    input  stream_e                                 i_pool_req_stream,
    input  logic                                    i_pool_req_redrive,
    output logic        [       SB_W-1:0]           o_gate_sb,
    input  logic                                    i_gate_held,
    output logic                                    o_pool_grant_valid,
    output logic        [       SB_W-1:0]           o_pool_grant_sb,
    output logic        [         SB_W:0]           o_pool_count,
    output logic                                    o_pool_low,
    input  logic                                    i_checkpoint_pool_valid,
    output logic                                    o_checkpoint_pool_ready,
    output logic                                    o_checkpoint_grant_valid,
    output logic                                    o_no_superblock,
    input  logic                                    i_sb_closed_valid,
    output logic                                    o_sb_closed_ready,
    input  logic        [       SB_W-1:0]           i_sb_closed_sb,
    input  logic                                    i_sb_update_valid,
    output logic                                    o_sb_update_ready,
    input  sb_update_t                              i_sb_update,
    input  logic        [ SB_READERS-1:0]           i_sb_read_valid,
    output logic        [ SB_READERS-1:0]           o_sb_read_ready,
    input  logic        [ SB_READERS-1:0][SB_W-1:0] i_sb_read_sb,
    output logic        [ SB_READERS-1:0]           o_sb_report_valid,
    output sb_report_t                              o_sb_report,
    output logic                                    o_sb_event_valid,
    output sb_op_t                                  o_sb_event_op,
    output sb_info_t                                o_sb_event_previous,
    output sb_report_t                              o_sb_event,
    output logic                                    o_sb_event_epoch_end,
    input  logic                                    i_sb_event_room,
    input  logic                                    i_format_clear,
    input  logic                                    i_format_valid,
    output logic                                    o_format_ready,
    input  logic        [       SB_W-1:0]           i_format_sb,
    input  logic                                    i_format_usable,
    input  logic        [      SEQ_W-1:0]           i_seq_next,
    input  logic        [      SEQ_W-1:0]           i_durable_seq,
    input  logic        [           31:0]           i_gate_timeout,
    output logic                                    o_gate_barrier_valid,
    input  logic                                    i_gate_barrier_ready,
    output logic        [      SEQ_W-1:0]           o_gate_barrier_target,
    input  logic                                    i_gate_barrier_done,
    output logic                                    o_epoch_flip,
    input  logic                                    i_epoch_drained,
    output logic        [         SB_W:0]           o_gated_count,
    output logic                                    o_dram_ar_valid,
    input  logic                                    i_dram_ar_ready,
    output dram_cmd_t                               o_dram_ar,
    input  logic                                    i_dram_r_valid,
    output logic                                    o_dram_r_ready,
    input  dram_rbeat_t                             i_dram_r,
    output logic                                    o_dram_aw_valid,
    input  logic                                    i_dram_aw_ready,
    output dram_cmd_t                               o_dram_aw,
    output logic                                    o_dram_w_valid,
    input  logic                                    i_dram_w_ready,
    output dram_wbeat_t                             o_dram_w,
    input  logic                                    i_dram_b_valid,
    output logic                                    o_dram_b_ready,
    input  dram_bresp_t                             i_dram_b,
    input  logic        [       SB_W-1:0]           i_drain_sb,
    output logic                                    o_drain_busy,
    output logic                                    o_idle,
    output logic                                    o_dram_error
);

  localparam logic [SB_W-1:0] FIRST_DATA_SB = SB_W'(ROOT_SBS);

  typedef enum logic [2:0] {
    SOURCE_COUNT   = 3'd0,
    SOURCE_CLOSED  = 3'd1,
    SOURCE_UPDATE  = 3'd2,
    SOURCE_READ    = 3'd3,
    SOURCE_FORMAT  = 3'd4,
    SOURCE_GATE    = 3'd5,
    SOURCE_REBUILD = 3'd6
  } sb_source_e;

  localparam int SOURCES = 7;

  // map operation in progress
  logic                              op_valid;
  logic                              op_ready;
  valid_op_t                         op;
  logic                              clear_pending_r;
  logic                              set_pending_r;
  ppa_t                              clear_ppa_r;
  ppa_t                              set_ppa_r;
  logic                              victim_pending_r;
  ppa_t                              victim_ppa_r;
  logic                              map_bit_valid;
  logic                              map_bit_issue;
  logic                              victim_bit_issue;
  logic                              prefer_victim_r;
  logic                              bit_valid;
  logic                              bit_ready;
  ppa_t                              bit_ppa;
  logic                              bit_value;

  // bitmap words
  logic                              count_valid;
  logic                              count_ready;
  logic        [           SB_W-1:0] count_sb;
  logic signed [  COUNT_DELTA_W-1:0] count_delta;
  logic                              buffer_idle;
  logic                              buffer_drain_busy;

  // format and rebuild
  sb_state_e                         format_state;
  sb_state_e                         rebuild_state;
  logic                              rebuild_written_r;
  logic                              rebuild_issue;
  logic                              table_clear;
  logic                              counting_r;
  logic                              count_drop;

  // free pool
  logic                              pool_push;
  logic        [           SB_W-1:0] pool_push_sb;
  logic                              pool_grant_valid;
  logic        [           SB_W-1:0] pool_grant_sb;
  logic                              pool_hold;
  logic                              pool_req_valid;
  logic                              pool_req_ready;
  logic                              checkpoint_pick;
  logic                              checkpoint_grant_r;

  // erase gate
  logic                              leave_valid;
  logic                              leave_ready;
  logic        [           SB_W-1:0] leave_sb;
  logic        [SB_GENERATION_W-1:0] leave_generation;
  logic                              gate_busy;
  logic                              gate_queued;
  logic                              leave_freed;

  // close epochs
  logic        [               15:0] closes_r;
  logic        [  CLOSE_EPOCH_W-1:0] epoch_r;
  logic                              close_issue;
  logic                              epoch_end;
  logic                              epoch_end_lookup_r;
  logic                              epoch_end_write_r;

  // superblock operations
  logic        [        SOURCES-1:0] source_request;
  logic        [        SOURCES-1:0] source_grant;
  logic        [$clog2(SOURCES)-1:0] source_index;
  logic                              source_issue;
  logic        [     SB_READERS-1:0] read_grant;
  logic        [    SB_READER_W-1:0] read_index;
  logic                              sb_op_valid;
  sb_op_t                            sb_op;
  logic                              state_ready;
  logic                              event_room;
  logic                              result_valid;
  sb_op_t                            result_op;
  sb_info_t                          result_previous;
  sb_report_t                        result;
  logic                              result_leave;

  // Replay operations come from mount before the block is mounted and map operations only after,
  // so both share one input.
  assign op_valid = i_valid_op_valid || i_replay_valid;
  assign op = i_replay_valid ? i_replay : i_valid_op;
  assign o_replay_ready = op_ready;
  assign o_valid_op_ready = op_ready && !i_replay_valid;

  // map operation split into a clear and a set
  assign map_bit_valid = clear_pending_r || set_pending_r;
  assign op_ready = i_rst_n &&
      (!map_bit_valid || (map_bit_issue && !(clear_pending_r && set_pending_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
      set_pending_r   <= 1'b0;
    end else if (op_valid && op_ready) begin
      clear_pending_r <= op.clear;
      set_pending_r   <= op.set;
    end else if (map_bit_issue) begin
      if (clear_pending_r) begin
        clear_pending_r <= 1'b0;
      end else begin
        set_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid && op_ready) begin
      clear_ppa_r <= op.clear_ppa;
      set_ppa_r   <= op.set_ppa;
    end
  end

  // victim clears
  assign o_victim_clear_ready = i_rst_n && (!victim_pending_r || victim_bit_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_pending_r <= 1'b0;
    end else if (o_victim_clear_ready) begin
      victim_pending_r <= i_victim_clear_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_victim_clear_ready) begin
      victim_ppa_r <= i_victim_clear;
    end
  end

  // take turns when both sources have a bit
  always_comb begin
    victim_bit_issue = 1'b0;
    map_bit_issue = 1'b0;
    if (bit_ready) begin
      if (victim_pending_r && (prefer_victim_r || !map_bit_valid)) begin
        victim_bit_issue = 1'b1;
      end else if (map_bit_valid) begin
        map_bit_issue = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_victim_r <= 1'b0;
    end else if (victim_bit_issue || map_bit_issue) begin
      prefer_victim_r <= map_bit_issue;
    end
  end

  assign bit_valid = victim_bit_issue || map_bit_issue;
  assign bit_ppa   = victim_bit_issue ? victim_ppa_r : (clear_pending_r ? clear_ppa_r : set_ppa_r);
  assign bit_value = map_bit_issue && !clear_pending_r;

  dcf_bitmap_buffer #(
      .WORDS(WORDS)
  ) u_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bitmap_page(i_bitmap_page),
      .i_bit_valid  (bit_valid),
      .o_bit_ready  (bit_ready),
      .i_bit_index  (bitmap_index(bit_ppa)),
      .i_bit_value  (bit_value),
      .o_ar_valid   (o_dram_ar_valid),
      .i_ar_ready   (i_dram_ar_ready),
      .o_ar         (o_dram_ar),
      .i_r_valid    (i_dram_r_valid),
      .o_r_ready    (o_dram_r_ready),
      .i_r          (i_dram_r),
      .o_aw_valid   (o_dram_aw_valid),
      .i_aw_ready   (i_dram_aw_ready),
      .o_aw         (o_dram_aw),
      .o_w_valid    (o_dram_w_valid),
      .i_w_ready    (i_dram_w_ready),
      .o_w          (o_dram_w),
      .i_b_valid    (i_dram_b_valid),
      .o_b_ready    (o_dram_b_ready),
      .i_b          (i_dram_b),
      .o_count_valid(count_valid),
      .i_count_ready(count_ready),
      .o_count_sb   (count_sb),
      .o_count_delta(count_delta),
      .i_drain_sb   (i_drain_sb),
      .o_drain_busy (buffer_drain_busy),
      .o_idle       (buffer_idle),
      .o_error      (o_dram_error)
  );

  // format: superblocks 0 and 1 hold roots, and one whose every block is retired never
  // reaches the pool
  always_comb begin
    format_state = i_format_usable ? SB_FREE : SB_QUARANTINE;
    if (i_format_sb < FIRST_DATA_SB) begin
      format_state = SB_ROOT;
    end
  end

  // A rebuilt superblock that is closed and empty goes to the gate, as a close would send it.
  always_comb begin
    rebuild_state = i_rebuild.info.state;
    if (rebuild_state == SB_CLOSED && i_rebuild.info.count == '0) begin
      rebuild_state = SB_GATED;
    end
  end

  // A protected record is written unprotected and then protected by a second operation, so the
  // checkpoint unit sees the protect of a scanned superblock as it would any other.
  assign rebuild_issue   = source_issue && source_grant[SOURCE_REBUILD];
  assign o_rebuild_ready = rebuild_issue && (rebuild_written_r || !i_rebuild.info.is_protected);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_written_r <= 1'b0;
    end else if (rebuild_issue) begin
      rebuild_written_r <= !rebuild_written_r && i_rebuild.info.is_protected;
    end
  end

  // the rebuild of superblock 0 starts a new table, as format does
  assign table_clear = i_format_clear ||
      (rebuild_issue && !rebuild_written_r && i_rebuild.sb == '0);

  // Count changes of replay operations are dropped, because mount rebuilds the counts from the
  // bitmap once replay has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
    end else if (i_replay_valid && o_replay_ready) begin
      counting_r <= 1'b0;
    end else if (i_format_clear || rebuild_issue) begin
      counting_r <= 1'b1;
    end
  end

  assign count_drop = count_valid && !counting_r;

  // Superblocks enter the pool from the record results, so only a record that was written FREE
  // is pushed. The only state change to FREE is a leave from the gate.
  assign leave_freed = result_leave && result_previous.state == SB_GATED &&
      result.info.state == SB_FREE;
  assign pool_push = leave_freed ||
      (result_valid && result_op.kind == SB_OP_FORMAT && result.info.state == SB_FREE);

  assign pool_push_sb = result.sb;

  dcf_free_pool #(
      .NUM_SBS  (NUM_SBS),
      .ALLOWANCE(CHECKPOINT_ALLOWANCE)
  ) u_pool (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (table_clear),
      .i_push_valid    (pool_push),
      .i_push_sb       (pool_push_sb),
      .i_reserve       (i_reserve),
      .i_mounted       (i_mounted),
      .i_hold          (pool_hold),
      .i_req_valid     (pool_req_valid),
      .o_req_ready     (pool_req_ready),
      .i_req_stream    (i_pool_req_stream),
      .i_req_redrive   (!checkpoint_pick && i_pool_req_redrive),
      .i_req_checkpoint(checkpoint_pick),
      .o_grant_valid   (pool_grant_valid),
      .o_grant_sb      (pool_grant_sb),
      .o_count         (o_pool_count),
      .o_low           (o_pool_low)
  );

  // The checkpoint takes the allowance above the reserve and goes ahead of a stream's request.
  // At the reserve it waits for the gate and lets a re-drive through.
  assign checkpoint_pick = i_checkpoint_pool_valid && (!i_mounted || o_pool_count > i_reserve);
  assign pool_req_valid = i_pool_req_valid || checkpoint_pick;
  assign o_checkpoint_pool_ready = pool_req_ready && checkpoint_pick;
  assign o_pool_req_ready = pool_req_ready && !checkpoint_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checkpoint_grant_r <= 1'b0;
    end else begin
      checkpoint_grant_r <= o_checkpoint_pool_ready;
    end
  end

  assign o_pool_grant_valid = pool_grant_valid && !checkpoint_grant_r && i_rst_n;
  assign o_checkpoint_grant_valid = pool_grant_valid && checkpoint_grant_r && i_rst_n;
  assign o_pool_grant_sb = pool_grant_sb;

  // Before MOUNTED only the gate can still free a superblock, so a request that finds the pool
  // and the gate's queue empty is never granted and format or mount gives up.
  assign o_no_superblock = i_rst_n && !i_mounted && pool_req_valid && o_pool_count == '0 &&
      !gate_queued;

  // Every operation but a read makes an event for the victim selector, which has no room for
  // it while i_sb_event_room is low. Those sources and the pool wait at issue, so an event is
  // never held inside the state pipeline. Nothing issues until the state table is cleared.
  assign event_room = i_sb_event_room && state_ready;
  assign pool_hold = !event_room;

  // a grant opens its superblock in the same cycle, so the other sources wait
  assign source_request = (pool_grant_valid || !i_rst_n || !state_ready) ? '0 : {
    i_rebuild_valid && event_room,
    leave_valid && event_room,
    i_format_valid && event_room,
    |i_sb_read_valid,
    i_sb_update_valid && event_room,
    i_sb_closed_valid && event_room,
    count_valid && counting_r && event_room
  };
  assign source_issue = source_request != '0;

  dcf_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (source_request),
      .i_advance(source_issue),
      .o_grant  (source_grant),
      .o_index  (source_index)
  );

  dcf_rr_arb #(
      .N(SB_READERS)
  ) u_read_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_sb_read_valid),
      .i_advance(source_issue && source_grant[SOURCE_READ]),
      .o_grant  (read_grant),
      .o_index  (read_index)
  );

  assign count_ready = count_drop || (source_issue && source_grant[SOURCE_COUNT]);
  assign o_sb_closed_ready = source_issue && source_grant[SOURCE_CLOSED];
  assign o_sb_update_ready = source_issue && source_grant[SOURCE_UPDATE];
  assign o_sb_read_ready = (source_issue && source_grant[SOURCE_READ]) ? read_grant : '0;
  assign o_format_ready = source_issue && source_grant[SOURCE_FORMAT];
  assign leave_ready = source_issue && source_grant[SOURCE_GATE];

  // epoch counter
  // a register value of zero is outside the firmware limits and acts as one
  assign close_issue = source_issue && source_grant[SOURCE_CLOSED];
  assign epoch_end = close_issue && ({1'b0, closes_r} + 17'd1 >= {1'b0, i_epoch_closes});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closes_r <= '0;
      epoch_r  <= '0;
    end else if (close_issue) begin
      closes_r <= epoch_end ? '0 : closes_r + 1'b1;
      epoch_r  <= epoch_r + CLOSE_EPOCH_W'(epoch_end);
    end
  end

  // epoch end beside the state pipeline's two stages
  always_ff @(posedge i_clk) begin
    epoch_end_lookup_r <= epoch_end;
    epoch_end_write_r  <= epoch_end_lookup_r;
  end

  // superblock operation
  always_comb begin
    sb_op = '0;
    sb_op.kind = SB_OP_READ;
    sb_op.reader = read_index;
    sb_op.delta = count_delta;
    sb_op.epoch = epoch_r;
    sb_op.state = i_sb_update.state;
    sb_op.sb = i_sb_read_sb[read_index];
    if (pool_grant_valid) begin
      sb_op.kind  = SB_OP_OPEN;
      sb_op.sb    = pool_grant_sb;
      sb_op.state = checkpoint_grant_r ? SB_CHECKPOINT : SB_OPEN;
    end else begin
      if (source_grant[SOURCE_COUNT]) begin
        sb_op.kind = SB_OP_COUNT;
        sb_op.sb   = count_sb;
      end else if (source_grant[SOURCE_CLOSED]) begin
        sb_op.kind = SB_OP_CLOSE;
        sb_op.sb   = i_sb_closed_sb;
      end else if (source_grant[SOURCE_UPDATE]) begin
        sb_op.sb = i_sb_update.sb;
        case (i_sb_update.kind)
          SB_UPDATE_STATE: sb_op.kind = SB_OP_STATE;
          SB_UPDATE_PROTECT: sb_op.kind = SB_OP_PROTECT;
          SB_UPDATE_UNPROTECT: sb_op.kind = SB_OP_UNPROTECT;
          default: sb_op.kind = SB_OP_READ;
        endcase
      end else if (source_grant[SOURCE_FORMAT]) begin
        sb_op.kind  = SB_OP_FORMAT;
        sb_op.sb    = i_format_sb;
        sb_op.state = format_state;
      end else if (source_grant[SOURCE_GATE]) begin
        sb_op.kind  = SB_OP_STATE;
        sb_op.sb    = leave_sb;
        sb_op.state = SB_FREE;
      end else if (source_grant[SOURCE_REBUILD]) begin
        sb_op.kind  = rebuild_written_r ? SB_OP_PROTECT : SB_OP_FORMAT;
        sb_op.sb    = i_rebuild.sb;
        sb_op.state = rebuild_state;
        sb_op.count = i_rebuild.info.count;
      end
    end
  end

  assign sb_op_valid = i_rst_n && (pool_grant_valid || source_issue);

  dcf_sb_state #(
      .NUM_SBS(NUM_SBS)
  ) u_sb_state (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_ready          (state_ready),
      .i_op_valid       (sb_op_valid),
      .i_op             (sb_op),
      .i_op_leave       (source_grant[SOURCE_GATE]),
      .i_op_generation  (leave_generation),
      .o_result_valid   (result_valid),
      .o_result_op      (result_op),
      .o_result_previous(result_previous),
      .o_result         (result),
      .o_result_leave   (result_leave)
  );

  dcf_erase_gate #(
      .NUM_SBS(NUM_SBS)
  ) u_gate (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (table_clear),
      .i_change_valid      (o_sb_event_valid),
      .i_previous_state    (result_previous.state),
      .i_previous_protected(result_previous.is_protected),
      .i_change_sb         (result.sb),
      .i_change_state      (result.info.state),
      .i_change_protected  (result.info.is_protected),
      .i_change_generation (result.info.generation),
      .i_leave_result      (result_leave),
      .i_leave_freed       (leave_freed),
      .i_seq_next          (i_seq_next),
      .i_durable_seq       (i_durable_seq),
      .i_timeout           (i_gate_timeout),
      .o_head_sb           (o_gate_sb),
      .i_head_held         (i_gate_held),
      .o_leave_valid       (leave_valid),
      .i_leave_ready       (leave_ready),
      .o_leave_sb          (leave_sb),
      .o_leave_generation  (leave_generation),
      .o_barrier_valid     (o_gate_barrier_valid),
      .i_barrier_ready     (i_gate_barrier_ready),
      .o_barrier_target    (o_gate_barrier_target),
      .i_barrier_done      (i_gate_barrier_done),
      .o_epoch_flip        (o_epoch_flip),
      .i_epoch_drained     (i_epoch_drained),
      .o_gated_count       (o_gated_count),
      .o_queued            (gate_queued),
      .o_busy              (gate_busy)
  );

  // results
  always_comb begin
    o_sb_report_valid = '0;
    if (i_rst_n && result_valid && result_op.kind == SB_OP_READ) begin
      o_sb_report_valid[result_op.reader] = 1'b1;
    end
  end

  assign o_sb_report = result;
  assign o_sb_event_valid = i_rst_n && result_valid && result_op.kind != SB_OP_READ;
  assign o_sb_event_op = result_op;
  assign o_sb_event_previous = result_previous;
  assign o_sb_event = result;
  assign o_sb_event_epoch_end = epoch_end_write_r;

  assign o_idle = buffer_idle && !map_bit_valid && !victim_pending_r;
  assign o_drain_busy = buffer_drain_busy || (set_pending_r && set_ppa_r.block == i_drain_sb);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  function automatic logic ppa_in_range(input ppa_t ppa);
    return int'(ppa.die) < NUM_DIES && int'(ppa.plane) < NUM_PLANES && int'(ppa.block) < NUM_SBS &&
        int'(ppa.page) < LEVELS * MAX_WLS && int'(ppa.slot) < SLOTS_PER_PAGE;
  endfunction

  assert property (i_valid_op_valid |-> i_valid_op.clear || i_valid_op.set)
  else $error("valid operation with neither a clear nor a set");

  assert property (i_valid_op_valid && i_valid_op.clear |-> ppa_in_range(i_valid_op.clear_ppa))
  else $error("valid operation clears a slot outside the geometry");

  assert property (i_valid_op_valid && i_valid_op.set |-> ppa_in_range(i_valid_op.set_ppa))
  else $error("valid operation sets a slot outside the geometry");

  assert property (i_replay_valid |-> !i_valid_op_valid)
  else $error("replay operation while the map cache sends operations");

  assert property (i_replay_valid |-> i_replay.clear || i_replay.set)
  else $error("replay operation with neither a clear nor a set");

  assert property (i_replay_valid && !o_replay_ready |=> i_replay_valid && $stable(i_replay))
  else $error("replay operation changed while stalled");

  assert property (i_rebuild_valid && !o_rebuild_ready |=> i_rebuild_valid && $stable(i_rebuild))
  else $error("rebuild record changed while stalled");

  assert property (i_rebuild_valid |-> int'(i_rebuild.sb) < NUM_SBS && !i_format_valid)
  else $error("rebuild of an unknown superblock or during format");

  assert property (i_checkpoint_pool_valid && !o_checkpoint_pool_ready && !o_no_superblock |=>
                   i_checkpoint_pool_valid)
  else $error("checkpoint pool request withdrawn while stalled");

  assert property (i_victim_clear_valid |-> ppa_in_range(i_victim_clear))
  else $error("victim clear outside the geometry");

  assert property (i_valid_op_valid && !o_valid_op_ready |=> i_valid_op_valid && $stable(
      i_valid_op
  ))
  else $error("valid operation changed while stalled");

  assert property (i_victim_clear_valid && !o_victim_clear_ready
                   |=> i_victim_clear_valid && $stable(
      i_victim_clear
  ))
  else $error("victim clear changed while stalled");

  // A host request waiting at the reserve gives way to the GC stream's, so only a GC request
  // must hold its stream while stalled.
  assert property (i_pool_req_valid && !o_pool_req_ready |=> i_pool_req_valid)
  else $error("pool request withdrawn while stalled");

  assert property (i_pool_req_valid && !o_pool_req_ready && i_pool_req_stream == STREAM_GC |=>
                   i_pool_req_stream == STREAM_GC)
  else $error("GC pool request changed while stalled");

  assert property (i_sb_update_valid && !o_sb_update_ready |=> i_sb_update_valid && $stable(
      i_sb_update
  ))
  else $error("state update changed while stalled");

  assert property (i_sb_closed_valid && !o_sb_closed_ready |=> i_sb_closed_valid && $stable(
      i_sb_closed_sb
  ))
  else $error("close changed while stalled");

  assert property (i_format_clear |-> buffer_idle && !map_bit_valid && !victim_pending_r &&
                   !i_format_valid && !gate_busy)
  else $error("format started with bitmap work outstanding");

  assert property (source_issue |-> source_grant[source_index])
  else $error("source index out of step with its grant");

  assert property (i_format_valid |-> int'(i_format_sb) < NUM_SBS)
  else $error("format of an unknown superblock");

  assert property (i_format_valid && !o_format_ready |=> i_format_valid && $stable(i_format_sb))
  else $error("format request changed while stalled");

  assert property (i_sb_update_valid |-> i_sb_update.kind inside {SB_UPDATE_STATE, SB_UPDATE_PROTECT,
                                                                 SB_UPDATE_UNPROTECT})
  else $error("unknown state update");

  assert property (i_sb_closed_valid |-> int'(i_sb_closed_sb) < NUM_SBS)
  else $error("close of an unknown superblock");

  assert property (i_sb_update_valid && i_sb_update.kind == SB_UPDATE_STATE |-> i_sb_update.state != SB_FREE)
  else $error("state update to FREE would pass the erase gate by");

  assert property (pool_push && result_op.kind != SB_OP_FORMAT
                   |-> result_op.kind == SB_OP_STATE && result_previous.state == SB_GATED &&
                       !result_previous.is_protected)
  else $error("superblock %0d reached the pool without leaving the gate", result.sb);

  for (genvar reader = 0; reader < SB_READERS; reader++) begin : g_reader
    assert property (i_sb_read_valid[reader] |-> int'(i_sb_read_sb[reader]) < NUM_SBS)
    else $error("read of an unknown superblock");
  end

  assert property (source_issue && !source_grant[SOURCE_READ] |-> event_room)
  else $error("event issued without room at the victim selector");

  assert property (pool_grant_valid |-> $past(event_room))
  else $error("pool grant without room at the victim selector");

  assert property (o_sb_event_valid && o_sb_event_epoch_end |-> result_op.kind == SB_OP_CLOSE)
  else $error("epoch end on an event that is not a close");

  assert property (close_issue |=> epoch_r == $past(epoch_r) + CLOSE_EPOCH_W'($past(epoch_end)))
  else $error("epoch counter skipped");

  // Once a request has found no superblock, only the gate fills the pool until reset or the next
  // format, with the superblocks of a checkpoint that gave up.
  logic no_superblock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || table_clear) begin
      no_superblock_r <= 1'b0;
    end else if (o_no_superblock) begin
      no_superblock_r <= 1'b1;
    end
  end

  assert property (no_superblock_r |-> !pool_push || leave_freed)
  else $error("superblock %0d reached the pool after a request found none", pool_push_sb);

  assert property (disable iff (1'b0) !i_rst_n |-> !o_valid_op_ready && !o_victim_clear_ready &&
                   !o_pool_req_ready && !o_sb_closed_ready && !o_sb_update_ready &&
                   o_sb_read_ready == '0 && !o_format_ready && !o_sb_event_valid &&
                   o_sb_report_valid == '0 && !o_pool_grant_valid && !o_gate_barrier_valid &&
                   !o_epoch_flip && !o_replay_ready && !o_rebuild_ready &&
                   !o_checkpoint_pool_ready && !o_checkpoint_grant_valid && !o_no_superblock)
  else $error("tracker port open during reset");

  cover property (map_bit_issue && victim_pending_r);
  cover property (pool_grant_valid && source_request == '0 && count_valid);
  cover property (i_sb_closed_valid && !event_room && state_ready);
  cover property (close_issue && epoch_end && $past(close_issue));
  cover property (o_no_superblock && i_checkpoint_pool_valid);
`endif

endmodule
