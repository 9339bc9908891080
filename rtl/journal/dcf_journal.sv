module dcf_journal
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic            [   DRAM_PAGE_W-1:0]               i_journal_page,
    input  logic            [         SEQ_W-1:0]               i_seq_next,
    input  logic                                               i_seq_load,
    input  logic            [         SEQ_W-1:0]               i_seq_start,
    input  logic                                               i_s0_load,
    input  logic            [         SEQ_W-1:0]               i_s0,
    input  logic            [         SEQ_W-1:0]               i_span_mark,
    output logic                                               o_span_ok,
    output logic            [         SEQ_W-1:0]               o_durable_seq,
    input  logic                                               i_record_valid,
    output logic                                               o_record_ready,
    input  map_record_t                                        i_record,
    input  logic                                               i_control_valid,
    output logic                                               o_control_ready,
    input  control_record_t                                    i_control,
    input  logic                                               i_retire_valid,
    output logic                                               o_retire_ready,
    input  control_record_t                                    i_retire,
    input  logic                                               i_dwl_open_valid,
    output logic                                               o_dwl_open_ready,
    output logic            [       STREAMS-1:0][NUM_DIES-1:0] o_dwl_open_full,
    input  dwl_t                                               i_dwl_open,
    input  logic                                               i_dwl_open_records,
    input  logic                                               i_redrive_busy,
    input  logic                                               i_dwl_seal_valid,
    output logic                                               o_dwl_seal_ready,
    input  dwl_seal_t                                          i_dwl_seal,
    output logic                                               o_dwl_staged_valid,
    output dwl_staged_t                                        o_dwl_staged,
    input  logic                                               i_dwl_done_valid,
    output logic                                               o_dwl_done_ready,
    input  dwl_done_t                                          i_dwl_done,
    input  logic            [       STREAMS-1:0]               i_successor_wait,
    output logic                                               o_extra_valid,
    input  logic                                               i_extra_ready,
    output dwl_ref_t                                           o_extra,
    output logic            [NOSLOT_COUNT_W-1:0]               o_trim_credit,
    input  logic            [ NOSLOT_TAKE_W-1:0]               i_trim_credit_take,
    input  logic                                               i_trim_credit_return,
    output logic            [NOSLOT_COUNT_W-1:0]               o_poison_credit,
    input  logic                                               i_poison_credit_take,
    input  logic                                               i_poison_credit_return,
    output logic                                               o_pad_valid,
    input  logic                                               i_pad_ready,
    output dwl_ref_t                                           o_pad,
    output logic                                               o_open_durable_valid,
    output stream_e                                            o_open_durable_stream,
    input  logic                                               i_flush_valid,
    output logic                                               o_flush_ready,
    input  logic            [         SEQ_W-1:0]               i_flush_target,
    output logic                                               o_flush_done,
    input  logic                                               i_gate_valid,
    output logic                                               o_gate_ready,
    input  logic            [         SEQ_W-1:0]               i_gate_target,
    output logic                                               o_gate_done,
    input  logic                                               i_ckpt_valid,
    output logic                                               o_ckpt_ready,
    input  logic            [         SEQ_W-1:0]               i_ckpt_target,
    output logic                                               o_ckpt_done,
    output logic                                               o_failed_valid,
    input  logic                                               i_failed_ready,
    output dwl_t                                               o_failed_dwl,
    output logic            [   DRAM_PAGE_W-1:0]               o_failed_page,
    output logic            [RECORD_COUNT_W-1:0]               o_failed_records,
    input  logic                                               i_release_valid,
    output logic                                               o_release_ready,
    input  dwl_t                                               i_release,
    output logic                                               o_dram_ar_valid,
    input  logic                                               i_dram_ar_ready,
    output dram_cmd_t                                          o_dram_ar,
    input  logic                                               i_dram_r_valid,
    output logic                                               o_dram_r_ready,
    input  dram_rbeat_t                                        i_dram_r,
    output logic                                               o_dram_aw_valid,
    input  logic                                               i_dram_aw_ready,
    output dram_cmd_t                                          o_dram_aw,
    output logic                                               o_dram_w_valid,
    input  logic                                               i_dram_w_ready,
    output dram_wbeat_t                                        o_dram_w,
    input  logic                                               i_dram_b_valid,
    output logic                                               o_dram_b_ready,
    input  dram_bresp_t                                        i_dram_b,
    output logic                                               o_dram_error,
    output logic                                               o_idle
);

  localparam int TREE_STAGES = BUFFER_W;
  localparam int SETTLE_W = $clog2(TREE_STAGES + 4);

  typedef enum logic [1:0] {
    EXTRA_SIDE   = 2'd0,
    EXTRA_RETIRE = 2'd1,
    EXTRA_AGAIN  = 2'd2
  } extra_source_e;

  typedef struct packed {
    control_record_t     record;
    logic [BUFFER_W-1:0] buffer;
  } placed_control_t;

  // input queues
  logic                                              record_valid;
  map_record_t                                       record_head;
  logic                                              record_pop;
  logic                                              record_free_slot;
  logic                                              control_valid;
  placed_control_t                                   control_in;
  placed_control_t                                   control_head;
  logic                                              control_pop;
  logic                                              retire_valid;
  control_record_t                                   retire_head;
  logic                                              retire_pop;
  logic            [              1:0]               record_count;
  logic            [              1:0]               control_count;
  logic            [              1:0]               retire_count;

  // table
  logic                                              lookup_found;
  logic            [     BUFFER_W-1:0]               lookup_buffer;
  logic            [      STREAMS-1:0]               current_known;
  logic            [      STREAMS-1:0][BUFFER_W-1:0] current_buffer;
  logic            [      STREAMS-1:0]               current_filling;
  logic            [      STREAMS-1:0]               current_pending;
  logic            [      STREAMS-1:0][   SEQ_W-1:0] current_oldest;
  logic            [    SUMMARY_W-1:0]               place_summary;
  logic            [ENTRY_INDEX_W-1:0]               place_entry;
  logic            [        TABLE-1:0]               header_ready;
  logic                                              header_start_valid;
  logic            [     BUFFER_W-1:0]               header_start_buffer;
  logic            [     BUFFER_W-1:0]               view_buffer;
  buffer_view_t                                      view;
  logic            [        TABLE-1:0]               leaf_valid;
  logic            [        TABLE-1:0][   SEQ_W-1:0] leaf_seq;
  logic                                              table_busy;
  logic                                              open_fire;
  logic            [     BUFFER_W-1:0]               open_buffer;
  logic                                              ack_valid;
  stage_ack_t                                        ack;
  logic                                              pad_mark_valid;
  logic            [     BUFFER_W-1:0]               pad_mark_buffer;

  // records that set no slot
  logic                                              divert;
  extra_source_e                                     extra_source;
  extra_source_e                                     extra_owner_r;
  logic                                              reserved_side_r;
  logic                                              reserved_again_r;
  logic                                              place_again_r;
  logic                                              divert_valid_r;
  map_record_t                                       divert_record_r;
  logic                                              noslot_valid;
  map_record_t                                       noslot_head;
  logic                                              noslot_pop;
  logic                                              noslot_empty;
  stream_e                                           extra_stream;
  logic                                              extra_lock_r;
  logic                                              retire_turn_r;
  logic                                              extra_fire;
  logic                                              reserved_valid_r;
  logic                                              reserved_map_r;
  logic            [     BUFFER_W-1:0]               reserved_buffer_r;
  logic            [     RECORD_W-1:0]               reserved_data_r;

  // placement
  logic                                              room;
  logic                                              header_beat_valid;
  stage_beat_t                                       header_beat;
  logic                                              take_reserved;
  logic                                              take_header;
  logic                                              take_control;
  logic                                              take_slot;
  logic                                              slot_record;
  logic                                              place_valid_r;
  logic                                              place_header_r;
  logic                                              place_map_r;
  logic                                              place_open_r;
  logic                                              place_direct_r;
  logic                                              place_side_r;
  logic            [     BUFFER_W-1:0]               place_buffer_r;
  logic            [     RECORD_W-1:0]               place_data_r;
  stage_beat_t                                       place_beat_r;
  logic                                              beat_valid;
  stage_beat_t                                       beat;

  // sequence numbers
  logic                                              seq_known_r;
  logic            [        SEQ_W-1:0]               expected_r;
  logic            [        SEQ_W-1:0]               front_seq;
  logic            [        SEQ_W-1:0]               front_delay_r       [TREE_STAGES];
  logic            [  TREE_STAGES+1:0]               settle_r;
  logic                                              oldest_valid;
  logic            [        SEQ_W-1:0]               oldest_seq;
  logic            [        SEQ_W-1:0]               durable_r;
  logic            [        SEQ_W-1:0]               candidate_r;
  logic                                              candidate_valid_r;
  logic            [        SEQ_W-1:0]               s0_r;
  logic            [        SEQ_W-1:0]               span_r;
  logic                                              span_ok_r;

  logic                                              writer_error;

  // records of failed die word lines journaled again
  logic                                              table_failed_valid;
  logic                                              failed_pending;
  logic                                              again_failed_ready;
  logic                                              again_ar_valid;
  dram_cmd_t                                         again_ar;
  logic                                              again_r_ready;
  logic                                              again_valid;
  logic            [     RECORD_W-1:0]               again_head;
  logic                                              again_map;
  logic                                              again_pop;
  logic                                              again_error;
  logic                                              again_reading;
  logic                                              again_busy;
  logic            [     SETTLE_W-1:0]               again_settle_r;
  logic                                              header_ar_valid;
  logic                                              ar_again;
  logic                                              ar_lock_r;
  logic                                              ar_lock_again_r;
  dram_cmd_t                                         header_ar;
  logic                                              header_r_valid;
  logic                                              header_r_ready;

  // hold over failed die word lines
  logic                                              hold_set;
  logic                                              hold_set_has_seq;
  logic            [        SEQ_W-1:0]               hold_set_seq;
  logic                                              hold_r;
  logic                                              hold_seq_valid_r;
  logic            [        SEQ_W-1:0]               hold_seq_r;
  logic            [        SEQ_W-1:0]               hold_bound_r;
  logic                                              redrive_busy_r;
  logic                                              hold_resolved;
  logic            [        SEQ_W-1:0]               held_candidate;
  logic                                              writer_idle;
  logic                                              header_error;
  logic                                              header_idle;
  logic                                              barrier_busy;
  logic            [     BARRIERS-1:0]               barrier_valid;
  logic            [     BARRIERS-1:0]               barrier_ready;
  logic            [     BARRIERS-1:0][   SEQ_W-1:0] barrier_target;
  logic            [     BARRIERS-1:0]               barrier_done;

  // map records from the commit stage
  dcf_fifo #(
      .WIDTH($bits(map_record_t)),
      .DEPTH(2)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_record_valid),
      .o_ready(record_free_slot),
      .i_data (i_record),
      .o_valid(record_valid),
      .i_ready(record_pop),
      .o_data (record_head),
      .o_count(record_count)
  );

  assign o_record_ready = record_free_slot;

  // An OPEN record taken in the cycle its die word line opens belongs to that die word line,
  // so its place is fixed here and not when it leaves the queue.
  assign open_fire = i_dwl_open_valid && o_dwl_open_ready;

  always_comb begin
    control_in.record = i_control;
    control_in.buffer = current_buffer[i_control.stream];
    if (open_fire && i_dwl_open.stream == stream_e'(i_control.stream)) begin
      control_in.buffer = open_buffer;
    end
  end

  dcf_fifo #(
      .WIDTH($bits(placed_control_t)),
      .DEPTH(2)
  ) u_controls (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_control_valid),
      .o_ready(o_control_ready),
      .i_data (control_in),
      .o_valid(control_valid),
      .i_ready(control_pop),
      .o_data (control_head),
      .o_count(control_count)
  );

  dcf_fifo #(
      .WIDTH($bits(control_record_t)),
      .DEPTH(2)
  ) u_retires (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_retire_valid),
      .o_ready(o_retire_ready),
      .i_data (i_retire),
      .o_valid(retire_valid),
      .i_ready(retire_pop),
      .o_data (retire_head),
      .o_count(retire_count)
  );

  dcf_journal_table #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES)
  ) u_table (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_journal_page       (i_journal_page),
      .i_open_valid         (i_dwl_open_valid),
      .o_open_ready         (o_dwl_open_ready),
      .i_open               (i_dwl_open),
      .i_open_records       (i_dwl_open_records),
      .o_open_buffer        (open_buffer),
      .o_open_full          (o_dwl_open_full),
      .i_seal_valid         (i_dwl_seal_valid),
      .o_seal_ready         (o_dwl_seal_ready),
      .i_seal               (i_dwl_seal),
      .i_done_valid         (i_dwl_done_valid),
      .o_done_ready         (o_dwl_done_ready),
      .i_done               (i_dwl_done),
      .i_release_valid      (i_release_valid),
      .o_release_ready      (o_release_ready),
      .i_release            (i_release),
      .i_lookup_ppa         (record_head.desired.ppa),
      .o_lookup_found       (lookup_found),
      .o_lookup_buffer      (lookup_buffer),
      .o_current_known      (current_known),
      .o_current_buffer     (current_buffer),
      .o_current_filling    (current_filling),
      .o_current_pending    (current_pending),
      .o_current_oldest     (current_oldest),
      .i_reserve_valid      (extra_fire),
      .i_reserve_buffer     (current_buffer[extra_stream]),
      .i_place_valid        (place_valid_r && !place_header_r),
      .i_place_buffer       (place_buffer_r),
      .i_place_seq_valid    (place_map_r),
      .i_place_seq          (place_data_r[RECORD_W-1-:SEQ_W]),
      .i_place_open         (place_open_r),
      .o_place_summary      (place_summary),
      .o_place_entry        (place_entry),
      .i_ack_valid          (ack_valid),
      .i_ack                (ack),
      .i_pad_mark_valid     (pad_mark_valid),
      .i_pad_mark_buffer    (pad_mark_buffer),
      .o_header_ready       (header_ready),
      .i_header_start_valid (header_start_valid),
      .i_header_start_buffer(header_start_buffer),
      .i_view_buffer        (view_buffer),
      .o_view               (view),
      .o_staged_valid       (o_dwl_staged_valid),
      .o_staged             (o_dwl_staged),
      .o_leaf_valid         (leaf_valid),
      .o_leaf_seq           (leaf_seq),
      .o_open_durable_valid (o_open_durable_valid),
      .o_open_durable_stream(o_open_durable_stream),
      .o_failed_valid       (table_failed_valid),
      .i_failed_ready       (i_failed_ready && again_failed_ready),
      .o_failed_dwl         (o_failed_dwl),
      .o_failed_page        (o_failed_page),
      .o_failed_records     (o_failed_records),
      .o_failed_pending     (failed_pending),
      .o_hold_valid         (hold_set),
      .o_hold_has_seq       (hold_set_has_seq),
      .o_hold_seq           (hold_set_seq),
      .i_reading            (again_reading),
      .o_busy               (table_busy)
  );

  // Records that set no slot leave the input queue for the side queue at once, so a record that
  // sets a slot is never held behind one that waits for a place. The credits of the front end
  // and the health manager keep the side queue from filling, so the commit stage never waits.
  assign slot_record = record_head.desired != ENTRY_UNMAPPED && !record_head.desired.poison;
  assign divert = record_valid && !slot_record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divert_valid_r <= 1'b0;
    end else begin
      divert_valid_r <= divert;
    end
  end

  always_ff @(posedge i_clk) begin
    if (divert) begin
      divert_record_r <= record_head;
    end
  end

  dcf_journal_noslot u_noslot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push_valid   (divert_valid_r),
      .i_push         (divert_record_r),
      .o_head_valid   (noslot_valid),
      .o_head         (noslot_head),
      .i_pop          (noslot_pop),
      .o_empty        (noslot_empty),
      .o_trim_credit  (o_trim_credit),
      .i_trim_take    (i_trim_credit_take),
      .i_trim_return  (i_trim_credit_return),
      .o_poison_credit(o_poison_credit),
      .i_poison_take  (i_poison_credit_take),
      .i_poison_return(i_poison_credit_return)
  );

  // Side queue records and RETIREs take turns, and records journaled again go first, because the
  // hold over their failed die word line waits for them. They go to the hot stream's filling die
  // word line, or the GC stream's while the hot stream waits, or the cold stream's while both wait.
  // The target is followed while the request waits, because a request for a die word line that has
  // been sealed can never be taken. A stream that has never opened has no place.
  always_comb begin
    extra_stream = STREAM_HOT;
    if (i_successor_wait[STREAM_HOT] && current_known[STREAM_GC]) begin
      extra_stream = STREAM_GC;
      if (i_successor_wait[STREAM_GC] && current_known[STREAM_COLD] &&
          !i_successor_wait[STREAM_COLD]) begin
        extra_stream = STREAM_COLD;
      end
    end
  end

  always_comb begin
    logic candidate;
    if (extra_lock_r) begin
      extra_source = extra_owner_r;
    end else if (again_valid) begin
      extra_source = EXTRA_AGAIN;
    end else if (noslot_valid && !(retire_valid && retire_turn_r)) begin
      extra_source = EXTRA_SIDE;
    end else begin
      extra_source = EXTRA_RETIRE;
    end
    case (extra_source)
      EXTRA_SIDE: candidate = noslot_valid;
      EXTRA_AGAIN: candidate = again_valid;
      EXTRA_RETIRE: candidate = retire_valid;
      default: candidate = retire_valid;
    endcase
    o_extra_valid = candidate && current_known[extra_stream] &&
        (!reserved_valid_r || take_reserved) && (extra_lock_r || !control_valid);
    o_extra.stream = extra_stream;
    o_extra.die = buffer_die(current_buffer[extra_stream]);
  end

  assign extra_fire = o_extra_valid && i_extra_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_lock_r <= 1'b0;
      extra_owner_r <= EXTRA_SIDE;
      retire_turn_r <= 1'b0;
      reserved_valid_r <= 1'b0;
    end else begin
      extra_lock_r  <= o_extra_valid && !i_extra_ready;
      extra_owner_r <= extra_source;
      if (extra_fire) begin
        if (extra_source != EXTRA_AGAIN) begin
          retire_turn_r <= extra_source == EXTRA_SIDE;
        end
        reserved_valid_r <= 1'b1;
      end else if (take_reserved) begin
        reserved_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (extra_fire) begin
      reserved_side_r <= extra_source == EXTRA_SIDE;
      reserved_again_r <= extra_source == EXTRA_AGAIN;
      reserved_map_r <= extra_source == EXTRA_SIDE || (extra_source == EXTRA_AGAIN && again_map);
      reserved_buffer_r <= current_buffer[extra_stream];
      case (extra_source)
        EXTRA_SIDE: reserved_data_r <= RECORD_W'(noslot_head);
        EXTRA_AGAIN: reserved_data_r <= again_head;
        EXTRA_RETIRE: reserved_data_r <= RECORD_W'(retire_head);
        default: reserved_data_r <= RECORD_W'(retire_head);
      endcase
    end
  end

  // one entry a cycle: reserved record, header, OPEN record, slot record
  always_comb begin
    take_reserved = room && reserved_valid_r;
    take_header = room && !take_reserved && header_beat_valid;
    take_control = room && !take_reserved && !header_beat_valid && control_valid;
    take_slot = room && !take_reserved && !header_beat_valid && !control_valid && record_valid &&
        slot_record && lookup_found;
  end

  assign record_pop  = take_slot || divert;
  assign noslot_pop  = extra_fire && extra_source == EXTRA_SIDE;
  assign retire_pop  = extra_fire && extra_source == EXTRA_RETIRE;
  assign again_pop   = extra_fire && extra_source == EXTRA_AGAIN;
  assign control_pop = take_control;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= take_reserved || take_header || take_control || take_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    place_header_r <= take_header;
    place_open_r   <= take_control;
    place_direct_r <= take_slot;
    place_side_r   <= take_reserved && reserved_side_r;
    place_again_r  <= take_reserved && reserved_again_r;
    place_beat_r   <= header_beat;
    if (take_reserved) begin
      place_map_r <= reserved_map_r;
      place_buffer_r <= reserved_buffer_r;
      place_data_r <= reserved_data_r;
    end else if (take_control) begin
      place_map_r <= 1'b0;
      place_buffer_r <= control_head.buffer;
      place_data_r <= control_head.record;
    end else begin
      place_map_r <= 1'b1;
      place_buffer_r <= lookup_buffer;
      place_data_r <= record_head;
    end
  end

  // the table gives the entry position in the cycle the record is placed
  always_comb begin
    beat = place_beat_r;
    if (!place_header_r) begin
      beat.header = 1'b0;
      beat.last_header = 1'b0;
      beat.buffer = place_buffer_r;
      beat.summary = place_summary;
      beat.entry = place_entry;
      beat.data = place_data_r;
    end
    beat_valid = place_valid_r;
  end

  dcf_journal_header #(
      .NUM_PLANES(NUM_PLANES)
  ) u_header (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_journal_page (i_journal_page),
      .i_ready        (header_ready),
      .o_start_valid  (header_start_valid),
      .o_start_buffer (header_start_buffer),
      .o_view_buffer  (view_buffer),
      .i_view         (view),
      .o_beat_valid   (header_beat_valid),
      .i_beat_take    (take_header),
      .o_beat         (header_beat),
      .o_dram_ar_valid(header_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready && !ar_again),
      .o_dram_ar      (header_ar),
      .i_dram_r_valid (header_r_valid),
      .o_dram_r_ready (header_r_ready),
      .i_dram_r       (i_dram_r),
      .o_error        (header_error),
      .o_idle         (header_idle)
  );

  dcf_journal_writer #(
      .NUM_PLANES(NUM_PLANES)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_journal_page (i_journal_page),
      .o_room         (room),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat),
      .o_ack_valid    (ack_valid),
      .o_ack          (ack),
      .o_dram_aw_valid(o_dram_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (o_dram_aw),
      .o_dram_w_valid (o_dram_w_valid),
      .i_dram_w_ready (i_dram_w_ready),
      .o_dram_w       (o_dram_w),
      .i_dram_b_valid (i_dram_b_valid),
      .o_dram_b_ready (o_dram_b_ready),
      .i_dram_b       (i_dram_b),
      .o_error        (writer_error),
      .o_idle         (writer_idle)
  );

  // The failed report is taken only while the read-back is free, so the failed buffer stays put
  // until its records are read.
  assign o_failed_valid = table_failed_valid && again_failed_ready;

  dcf_journal_again u_again (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_failed_valid  (table_failed_valid && i_failed_ready),
      .o_failed_ready  (again_failed_ready),
      .i_failed_page   (o_failed_page),
      .i_failed_records(o_failed_records),
      .o_dram_ar_valid (again_ar_valid),
      .i_dram_ar_ready (i_dram_ar_ready && ar_again),
      .o_dram_ar       (again_ar),
      .i_dram_r_valid  (i_dram_r_valid && i_dram_r.tag == AGAIN_TAG),
      .o_dram_r_ready  (again_r_ready),
      .i_dram_r        (i_dram_r),
      .o_head_valid    (again_valid),
      .o_head          (again_head),
      .o_head_map      (again_map),
      .i_pop           (again_pop),
      .o_error         (again_error),
      .o_reading       (again_reading),
      .o_busy          (again_busy)
  );

  // Header reads go first, but a read already offered stays offered until it is taken.
  assign ar_again = ar_lock_r ? ar_lock_again_r : !header_ar_valid;
  assign o_dram_ar_valid = ar_again ? again_ar_valid : header_ar_valid;
  assign o_dram_ar = ar_again ? again_ar : header_ar;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_lock_r <= 1'b0;
      ar_lock_again_r <= 1'b0;
    end else begin
      ar_lock_r <= o_dram_ar_valid && !i_dram_ar_ready;
      ar_lock_again_r <= ar_again;
    end
  end

  assign header_r_valid = i_dram_r_valid && i_dram_r.tag == READ_TAG;
  assign o_dram_r_ready = (i_dram_r.tag == AGAIN_TAG) ? again_r_ready : header_r_ready;

  // A record journaled again is in the oldest-record tree only some cycles after it is placed,
  // so the hold stays until the tree has seen it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      again_settle_r <= '0;
    end else if (again_busy || failed_pending || (reserved_valid_r && reserved_again_r) ||
                 (place_valid_r && place_again_r)) begin
      again_settle_r <= SETTLE_W'(TREE_STAGES + 3);
    end else if (again_settle_r != '0) begin
      again_settle_r <= again_settle_r - 1'b1;
    end
  end

  assign o_dram_error = (writer_error || header_error || again_error) && i_rst_n;

  // next record expected from the commit stage, counted when it is placed or queued aside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_known_r <= 1'b0;
      expected_r  <= '0;
    end else if (i_seq_load) begin
      seq_known_r <= 1'b1;
      expected_r  <= i_seq_start;
    end else if ((place_valid_r && place_direct_r) || divert_valid_r) begin
      expected_r <= expected_r + 1'b1;
    end
  end

  // oldest record not yet in a staging buffer
  always_comb begin
    front_seq = expected_r;
    if (noslot_valid) begin
      front_seq = noslot_head.seq;
    end
    if (reserved_valid_r && reserved_side_r) begin
      front_seq = reserved_data_r[RECORD_W-1-:SEQ_W];
    end
    if (place_valid_r && place_side_r) begin
      front_seq = place_data_r[RECORD_W-1-:SEQ_W];
    end
  end

  // Every record older than front_seq sits in a staging buffer, so the oldest buffer and
  // front_seq are compared as they stood in the same cycle.
  dcf_journal_oldest #(
      .N(TABLE)
  ) u_oldest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(leaf_valid),
      .i_seq  (leaf_seq),
      .o_valid(oldest_valid),
      .o_seq  (oldest_seq)
  );

  always_ff @(posedge i_clk) begin
    front_delay_r[0] <= front_seq;
    for (int stage = 1; stage < TREE_STAGES; stage++) begin
      front_delay_r[stage] <= front_delay_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
      candidate_valid_r <= 1'b0;
      durable_r <= '0;
    end else if (i_seq_load) begin
      settle_r <= '0;
      candidate_valid_r <= 1'b0;
      durable_r <= i_seq_start;
    end else begin
      settle_r <= {settle_r[TREE_STAGES:0], seq_known_r};
      candidate_valid_r <= settle_r[TREE_STAGES];
      if (candidate_valid_r) begin
        durable_r <= held_candidate;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (oldest_valid && seq_older(oldest_seq, front_delay_r[TREE_STAGES-1])) begin
      candidate_r <= oldest_seq;
    end else begin
      candidate_r <= front_delay_r[TREE_STAGES-1];
    end
  end

  // Records of a failed die word line stay below the durable sequence until the allocator has
  // settled every failed slot and every record numbered before that moment is durable. The
  // re-driven copies' records are among those, so the hold lasts until the copies have programmed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      redrive_busy_r <= 1'b0;
    end else begin
      redrive_busy_r <= i_redrive_busy;
    end
    if (i_redrive_busy || hold_set) begin
      hold_bound_r <= i_seq_next;
    end
  end

  assign hold_resolved = hold_r && !hold_set && !i_redrive_busy && !redrive_busy_r &&
      again_settle_r == '0 && !again_busy && !failed_pending && candidate_valid_r && !seq_older(
      candidate_r, hold_bound_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_seq_load) begin
      hold_r <= 1'b0;
      hold_seq_valid_r <= 1'b0;
    end else if (hold_set) begin
      hold_r <= 1'b1;
      if (hold_set_has_seq && (!hold_seq_valid_r || seq_older(hold_set_seq, hold_seq_r))) begin
        hold_seq_valid_r <= 1'b1;
        hold_seq_r <= hold_set_seq;
      end
    end else if (hold_resolved) begin
      hold_r <= 1'b0;
      hold_seq_valid_r <= 1'b0;
    end
  end

  assign held_candidate = (hold_seq_valid_r && seq_older(
      hold_seq_r, candidate_r
  )) ? hold_seq_r : candidate_r;

  assign o_durable_seq = durable_r;

  // span trigger of a checkpoint
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_r <= '0;
      span_ok_r <= 1'b0;
    end else begin
      if (i_s0_load) begin
        s0_r <= i_s0;
      end
      span_ok_r <= span_r < i_span_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    span_r <= i_seq_next - s0_r;
  end

  assign o_span_ok = span_ok_r;

  // barriers and pads
  assign barrier_valid[BARRIER_FLUSH] = i_flush_valid;
  assign barrier_valid[BARRIER_GATE] = i_gate_valid;
  assign barrier_valid[BARRIER_CKPT] = i_ckpt_valid;
  assign barrier_target[BARRIER_FLUSH] = i_flush_target;
  assign barrier_target[BARRIER_GATE] = i_gate_target;
  assign barrier_target[BARRIER_CKPT] = i_ckpt_target;
  assign o_flush_ready = barrier_ready[BARRIER_FLUSH];
  assign o_gate_ready = barrier_ready[BARRIER_GATE];
  assign o_ckpt_ready = barrier_ready[BARRIER_CKPT];
  assign o_flush_done = barrier_done[BARRIER_FLUSH];
  assign o_gate_done = barrier_done[BARRIER_GATE];
  assign o_ckpt_done = barrier_done[BARRIER_CKPT];

  dcf_journal_barrier u_barrier (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (barrier_valid),
      .o_ready          (barrier_ready),
      .i_target         (barrier_target),
      .o_done           (barrier_done),
      .i_durable_seq    (durable_r),
      .i_current_filling(current_filling),
      .i_current_pending(current_pending),
      .i_current_buffer (current_buffer),
      .i_current_oldest (current_oldest),
      .i_hold_valid     (hold_r && !i_redrive_busy),
      .i_hold_target    (hold_bound_r),
      .i_again_valid    (hold_seq_valid_r && (again_busy || failed_pending)),
      .i_again_seq      (hold_seq_r),
      .o_pad_valid      (o_pad_valid),
      .i_pad_ready      (i_pad_ready),
      .o_pad            (o_pad),
      .o_pad_mark_valid (pad_mark_valid),
      .o_pad_mark_buffer(pad_mark_buffer),
      .o_busy           (barrier_busy)
  );

  assign o_idle = !table_busy && record_count == '0 && control_count == '0 && retire_count == '0 &&
      !divert_valid_r && noslot_empty && !reserved_valid_r && !place_valid_r && writer_idle &&
      header_idle && !barrier_busy && !again_busy;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // handshakes on the inputs
  assert property (i_record_valid && !o_record_ready |=> i_record_valid && $stable(i_record))
  else $error("record changed while waiting");

  assert property (i_control_valid && !o_control_ready |=> i_control_valid && $stable(i_control))
  else $error("control record changed while waiting");

  assert property (i_retire_valid && !o_retire_ready |=> i_retire_valid && $stable(i_retire))
  else $error("retire record changed while waiting");

  assert property (i_dwl_open_valid && !o_dwl_open_ready |=> i_dwl_open_valid && $stable(
      i_dwl_open
  ))
  else $error("die word line open changed while waiting");

  assert property (i_dwl_seal_valid && !o_dwl_seal_ready |=> i_dwl_seal_valid && $stable(
      i_dwl_seal
  ))
  else $error("seal changed while waiting");

  assert property (i_dwl_done_valid && !o_dwl_done_ready |=> i_dwl_done_valid && $stable(
      i_dwl_done
  ))
  else $error("program status changed while waiting");

  // the request stays up, and its target moves only when the allocator opens a new die word line
  assert property (o_extra_valid && !i_extra_ready |=> o_extra_valid)
  else $error("extra record request dropped");

  assert property (o_dram_r_ready |-> i_dram_r.tag inside {READ_TAG, AGAIN_TAG} || !i_dram_r_valid)
  else $error("journal read data with an unknown tag");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("journal read address changed while stalled");

  // records arrive in sequence order and leave the input queue in that order
  assert property (place_valid_r && place_direct_r && seq_known_r |->
      place_data_r[RECORD_W-1-:SEQ_W] == expected_r)
  else $error("slot record out of sequence order");

  assert property (divert_valid_r && seq_known_r |-> divert_record_r.seq == expected_r)
  else $error("record that sets no slot out of sequence order");

  assert property (place_valid_r && place_direct_r |-> !place_header_r && place_map_r)
  else $error("direct placement of a record that is not a map record");

  assert property (noslot_valid && seq_known_r |-> !seq_older(noslot_head.seq, durable_r))
  else $error("durable sequence passed a record waiting for a place");

  assert property (again_valid && again_map |-> !seq_older(
      again_head[RECORD_W-1-:SEQ_W], durable_r
  ))
  else $error("durable sequence passed a record waiting to be journaled again");

  assert property (i_record_valid |-> !i_record.control)
  else $error("control record on the map record channel");

  assert property (i_control_valid |-> i_control.control && i_control.kind == CONTROL_OPEN)
  else $error("allocator control record is not an OPEN record");

  assert property (i_retire_valid |-> i_retire.control && i_retire.kind == CONTROL_RETIRE)
  else $error("health control record is not a RETIRE record");

  assert property (!seq_known_r |-> !place_valid_r || place_header_r || !place_map_r)
  else $error("map record before the sequence start was loaded");

  assert property (!seq_known_r |-> !divert_valid_r)
  else $error("record queued aside before the sequence start was loaded");

  // durable sequence never moves back and never passes a record not yet placed
  assert property (!i_seq_load && $past(!i_seq_load) |-> !seq_older(durable_r, $past(durable_r)))
  else $error("durable sequence moved back");

  assert property (seq_known_r |-> !seq_older(expected_r, durable_r))
  else $error("durable sequence passed a record not yet staged");

  assert property (i_seq_load |-> !table_busy && noslot_empty && !divert_valid_r)
  else $error("sequence start loaded with records staged");

  // nothing offered or taken in reset
  assert property (disable iff (1'b0) !i_rst_n |-> !o_record_ready && !o_control_ready &&
                   !o_retire_ready && !o_dwl_open_ready && !o_dwl_seal_ready &&
                   !o_dwl_staged_valid && !o_dwl_done_ready && !o_extra_valid && !o_pad_valid &&
                   !o_open_durable_valid && !o_flush_ready && !o_flush_done && !o_gate_ready &&
                   !o_gate_done && !o_ckpt_ready && !o_ckpt_done && !o_failed_valid &&
                   !o_release_ready && !o_dram_ar_valid && !o_dram_r_ready && !o_dram_aw_valid &&
                   !o_dram_w_valid && !o_dram_b_ready && !o_dram_error)
  else $error("journal handshake or event in reset");
`endif

endmodule
