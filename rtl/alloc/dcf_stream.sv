module dcf_stream
  import dcf_pkg::*;
#(
    parameter int      NUM_DIES  = MAX_DIES,
    parameter int      NUM_WLS   = MAX_WLS,
    parameter stream_e STREAM    = STREAM_HOT,
    parameter int      CONTEXT_W = TAG_W
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic            [      SEQ_W-1:0]                 i_seq_next,
    input  logic                                              i_held_valid,
    input  logic            [       SB_W-1:0]                 i_held_sb,
    input  logic            [   NUM_DIES-1:0][MAX_PLANES-1:0] i_held_mask,
    input  logic            [       WL_W-1:0]                 i_held_wl,
    input  logic            [   NUM_DIES-1:0]                 i_held_skipped,
    output logic                                              o_take,
    output logic                                              o_successor_request,
    output logic                                              o_running,
    output logic            [       SB_W-1:0]                 o_current_sb,
    output logic            [   NUM_DIES-1:0][MAX_PLANES-1:0] o_current_members,
    output logic                                              o_successor_wait,
    output logic                                              o_stop,
    input  logic                                              i_assign_valid,
    output logic                                              o_assign_ready,
    input  logic            [MAP_INDEX_W-1:0]                 i_assign_lba,
    input  logic            [   HANDLE_W-1:0]                 i_assign_handle,
    input  logic            [  CONTEXT_W-1:0]                 i_assign_context,
    output logic                                              o_map_valid,
    input  logic                                              i_map_ready,
    output map_req_t                                          o_map,
    input  logic                                              i_resp_valid,
    output logic                                              o_resp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the top routes by client, and a changed entry is all a response needs to report
    input  map_resp_t                                         i_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              o_done_valid,
    output logic                                              o_done_success,
    output logic            [MAP_INDEX_W-1:0]                 o_done_lba,
    output logic            [  CONTEXT_W-1:0]                 o_done_context,
    input  logic                                              i_query_valid,
    input  ppa_t                                              i_query_ppa,
    output logic                                              o_query_hit,
    output logic            [   HANDLE_W-1:0]                 o_query_handle,
    output logic                                              o_buffer_valid,
    input  logic                                              i_buffer_ready,
    output logic            [   HANDLE_W-1:0]                 o_buffer_handle,
    input  logic            [   NUM_DIES-1:0]                 i_die_startable,
    output logic                                              o_beat_valid,
    input  logic                                              i_beat_ready,
    output die_beat_t                                         o_beat,
    input  logic                                              i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // read fields of a status have no meaning for a program
    input  die_status_t                                       i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              o_failed_valid,
    input  logic                                              i_failed_ready,
    output ppa_t                                              o_failed_ppa,
    output logic            [   HANDLE_W-1:0]                 o_failed_handle,
    output logic            [MAP_INDEX_W-1:0]                 o_failed_lba,
    output logic                                              o_failed_record,
    output logic                                              o_failing,
    output ppa_t                                              o_assign_ppa,
    output logic            [       WL_W-1:0]                 o_assign_wl,
    input  logic                                              i_pad_now,
    input  logic                                              i_hold_room,
    input  logic                                              i_close_valid,
    input  logic            [       SB_W-1:0]                 i_close_sb,
    output logic                                              o_open_records,
    output logic                                              o_dwl_done_valid,
    output dwl_done_t                                         o_dwl_done,
    output logic                                              o_fail_valid,
    output media_fail_t                                       o_fail,
    output logic                                              o_open_valid,
    input  logic                                              i_open_ready,
    output dwl_t                                              o_open,
    output logic                                              o_open_request,
    output logic            [ DWL_SLOT_W-1:0]                 o_open_slots,
    input  logic                                              i_open_allowed,
    input  logic            [   NUM_DIES-1:0]                 i_open_full,
    output logic                                              o_seal_valid,
    input  logic                                              i_seal_ready,
    output dwl_seal_t                                         o_seal,
    input  logic                                              i_staged_valid,
    input  logic            [      DIE_W-1:0]                 i_staged_die,
    input  logic            [DRAM_PAGE_W-1:0]                 i_staged_page,
    output logic                                              o_control_valid,
    input  logic                                              i_control_ready,
    output control_record_t                                   o_control,
    input  logic                                              i_extra_valid,
    output logic                                              o_extra_ready,
    input  logic            [      DIE_W-1:0]                 i_extra_die,
    input  logic                                              i_pad_valid,
    output logic                                              o_pad_ready,
    input  logic            [      DIE_W-1:0]                 i_pad_die,
    input  logic                                              i_durable,
    output logic                                              o_closed_valid,
    input  logic                                              i_closed_ready,
    output logic            [       SB_W-1:0]                 o_closed_sb
);

  localparam int DIE_INDEX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int INFLIGHT_W = $clog2(NUM_DIES + 1);
  localparam int FILL_W = 9;
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [WL_W-1:0] OPEN_RECORD_WL = WL_W'(NUM_WLS - 2);
  localparam logic [1:0] OPEN_SETS = 2'd2;
  localparam logic [WL_W-1:0] REQUEST_WL = WL_W'((NUM_WLS > 2) ? NUM_WLS - 3 : 0);
  localparam logic [FILL_W-1:0] SUMMARY_RECORDS = FILL_W'(RECORDS_PER_SUMMARY);
  localparam logic [FILL_W-1:0] OPEN_RECORDS = FILL_W'(4);
  localparam int MASK_BITS = MAX_DIES * MAX_PLANES;
  localparam int CHUNK_BITS = 64;
  localparam logic [DIE_W:0] NO_DIE = (DIE_W + 1)'(NUM_DIES);
  localparam bit PACED = STREAM != STREAM_GC;

  typedef enum logic [3:0] {
    WL_IDLE      = 4'd0,
    WL_OPEN      = 4'd1,
    WL_SEALED    = 4'd2,
    WL_STAGING   = 4'd3,
    WL_STAGED    = 4'd4,
    WL_PROGRAM   = 4'd5,
    WL_RELEASE   = 4'd6,
    WL_RELEASING = 4'd7,
    WL_FAILED    = 4'd8
  } wl_state_e;

  // lowest die at or above the given one with a good plane
  function automatic logic [DIE_W:0] good_die_from(input logic [NUM_DIES-1:0] good,
                                                   input logic [DIE_W:0] start);
    logic [DIE_W:0] found;
    found = NO_DIE;
    for (int die = NUM_DIES - 1; die >= 0; die--) begin
      if (good[die] && die >= int'(start)) begin
        found = (DIE_W + 1)'(unsigned'(die));
      end
    end
    return found;
  endfunction

  function automatic logic [NUM_DIES-1:0] good_dies(
      input logic [NUM_DIES-1:0][MAX_PLANES-1:0] mask);
    logic [NUM_DIES-1:0] good;
    for (int die = 0; die < NUM_DIES; die++) begin
      good[die] = mask[die] != '0;
    end
    return good;
  endfunction

  // per-die word line state
  wl_state_e [   NUM_DIES-1:0]                  die_state_r;
  logic      [   NUM_DIES-1:0][       WL_W-1:0] die_wl_r;
  logic      [   NUM_DIES-1:0]                  die_index_r;
  // A failed die word line can still be walking after its superblock's index is reused.
  logic      [   NUM_DIES-1:0][       SB_W-1:0] die_sb_r;
  logic      [   NUM_DIES-1:0][ MAX_PLANES-1:0] die_planes_r;
  logic      [   NUM_DIES-1:0][ DWL_SLOT_W-1:0] die_data_r;
  logic      [   NUM_DIES-1:0][ DWL_SLOT_W-1:0] die_end_r;
  logic      [   NUM_DIES-1:0][ DWL_SLOT_W-1:0] die_summaries_r;
  logic      [   NUM_DIES-1:0][ DWL_SLOT_W-1:0] die_records_r;
  logic      [   NUM_DIES-1:0][ DWL_SLOT_W-1:0] die_outstanding_r;
  logic      [   NUM_DIES-1:0][DRAM_PAGE_W-1:0] die_page_r;
  logic      [   NUM_DIES-1:0]                  die_good;
  logic      [   NUM_DIES-1:0]                  seal_candidates;
  logic      [   NUM_DIES-1:0]                  program_candidates;
  logic      [   NUM_DIES-1:0]                  program_allowed;
  logic      [   NUM_DIES-1:0]                  release_candidates;

  // superblocks and cursor
  logic                                         running_r;
  logic                                         current_index_r;
  logic      [       SB_W-1:0]                  sb_r               [2];
  logic      [   NUM_DIES-1:0][ MAX_PLANES-1:0] mask_r;
  logic      [   NUM_DIES-1:0]                  skipped_r;
  logic      [      DIE_W-1:0]                  cursor_die_r;
  logic      [DIE_INDEX_W-1:0]                  cursor_index;
  logic      [       WL_W-1:0]                  cursor_wl_r;
  logic                                         cursor_open_r;
  logic                                         sb_end_r;
  logic      [     PAGE_W-1:0]                  cursor_page_r;
  logic      [ MAX_PLANES-1:0]                  cursor_planes_r;
  logic      [    PLANE_W-1:0]                  cursor_plane_r;
  logic      [    LEVEL_W-1:0]                  cursor_level_r;
  logic      [     SLOT_W-1:0]                  cursor_slot_r;
  logic      [ DWL_SLOT_W-1:0]                  cursor_good_r;
  logic      [ DWL_SLOT_W-1:0]                  cursor_data_r;
  logic      [ DWL_SLOT_W-1:0]                  cursor_summaries_r;
  logic      [     FILL_W-1:0]                  fill_r;
  logic                                         pad_pending_r;
  logic                                         sending_open_r;
  logic      [            1:0]                  chunk_r;
  logic      [      SEQ_W-1:0]                  open_seq_r;
  logic                                         open_sent_r;
  logic      [            1:0]                  open_sets_r;
  logic      [            1:0]                  offer_sets_r;
  logic      [            1:0]                  sets_seen;
  logic      [   NUM_DIES-1:0]                  die_open_set_r;
  logic                                         open_set_failed;
  logic                                         set_durable_r;
  logic                                         durable_done;
  logic                                         durable_pending_r;
  logic                                         closing_r;
  logic                                         close_early_r;
  logic                                         close_hit;
  logic                                         close_done;
  logic                                         failed_busy;
  logic      [   NUM_DIES-1:0]                  die_failed_r;
  logic                                         release_failed;
  logic      [ DWL_SLOT_W-1:0]                  release_boundary;
  logic      [ DWL_SLOT_W-1:0]                  failed_taken_r;
  logic      [ DWL_SLOT_W-1:0]                  failed_position;
  logic      [ INFLIGHT_W-1:0]                  inflight_r         [2];
  logic      [ DWL_SLOT_W-1:0]                  summary_boost;
  logic                                         room_data;
  logic                                         open_due;
  logic                                         open_startable;
  logic                                         open_possible;
  logic                                         journal_wait;
  logic                                         open_hold;
  logic                                         set_stranded;
  logic                                         stopped_r;
  logic                                         offered_r;
  logic      [ DWL_SLOT_W-1:0]                  open_slots_r;
  logic                                         slots_current_r;
  logic                                         mask_change;
  logic                                         grant_wait_r;
  logic                                         near_end;
  logic                                         open_fire;
  logic                                         seal_now;
  logic                                         skip_now;
  logic                                         advance;
  logic                                         switch_now;
  logic      [        DIE_W:0]                  next_die;
  logic      [        DIE_W:0]                  first_die;
  /* verilator lint_off UNUSEDSIGNAL */
  // a superblock taken with no die left ends at its first skip, so the not-found bit is not needed
  logic      [        DIE_W:0]                  held_first_die;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         assign_fire;
  logic                                         extra_fire;
  logic                                         extra_offered;
  logic      [     FILL_W-1:0]                  fill_sum;
  logic                                         summary_added;
  logic      [ DWL_SLOT_W-1:0]                  assign_position;
  ppa_t                                         assign_ppa;
  logic                                         assign_free;

  // outbound registers
  logic                                         map_valid_r;
  map_req_t                                     map_r;
  logic                                         seal_valid_r;
  dwl_seal_t                                    seal_r;

  // selections
  logic      [   NUM_DIES-1:0]                  seal_grant;
  logic      [DIE_INDEX_W-1:0]                  seal_index;
  logic                                         seal_load;
  logic      [DIE_INDEX_W-1:0]                  program_index;
  logic                                         program_valid;
  logic                                         program_load;
  logic                                         program_fire;
  logic      [      DIE_W-1:0]                  program_die;
  logic      [DIE_INDEX_W-1:0]                  program_die_index;
  logic      [   NUM_DIES-1:0]                  release_grant;
  logic      [DIE_INDEX_W-1:0]                  release_index;
  logic                                         release_valid;
  logic                                         release_ready;
  logic                                         release_fire;
  logic                                         release_done;
  logic      [      DIE_W-1:0]                  release_done_die;
  logic                                         release_active;
  logic      [      DIE_W-1:0]                  release_die;
  logic      [ DWL_SLOT_W-1:0]                  release_position;

  // responses and statuses
  logic                                         resp_fire;
  logic      [      DIE_W-1:0]                  resp_die;
  logic      [ DWL_SLOT_W-1:0]                  resp_position;
  logic                                         status_ok;
  logic                                         status_fail;
  logic      [DIE_INDEX_W-1:0]                  status_die;

  // query pipeline
  logic      [DIE_INDEX_W-1:0]                  query_die;
  logic      [     PAGE_W-1:0]                  query_base;
  logic                                         query_level_ok;
  logic      [    LEVEL_W-1:0]                  query_level;
  logic      [ DWL_SLOT_W-1:0]                  query_position;
  logic                                         query_candidate;
  logic                                         query_candidate_r;
  logic      [DIE_INDEX_W-1:0]                  query_die_r;
  logic      [ DWL_SLOT_W-1:0]                  query_position_r;
  logic                                         query_read;

  // open records
  logic      [  MASK_BITS-1:0]                  held_bits;

  // The mask stays as opened, because checkpoints record it. A failed die is skipped instead.
  assign die_good = good_dies(mask_r) & ~skipped_r;
  assign cursor_index = DIE_INDEX_W'(cursor_die_r);

  // records of the filling die word line and the summary slots they need
  // A record that sets no slot is taken only while a data slot would still fit, so a seal never
  // meets one in the same cycle. With 254 records in the last summary a data slot and such a
  // record together would open a summary the check did not count, so the data slot waits then.
  assign summary_boost = DWL_SLOT_W'(fill_r == SUMMARY_RECORDS);
  assign room_data = cursor_data_r + 1'b1 + cursor_summaries_r + summary_boost <= cursor_good_r;

  // cursor movement; the last two word lines need an erased successor
  assign near_end = (WL_W + 1)'(cursor_wl_r) + (WL_W + 1)'(2'd2) >= (WL_W + 1)'(unsigned'(NUM_WLS));
  // The OPEN records go out twice, in the next two die word lines from word line W-2 or from an
  // early close on, and a set whose die word line fails is sent again in the next one.
  // A held offer keeps the set count of its first cycle, so a set failing meanwhile goes to the
  // next die word line and the offer does not change while it is stalled.
  assign sets_seen = offered_r ? offer_sets_r : open_sets_r;
  assign open_due = (cursor_wl_r >= OPEN_RECORD_WL || close_early_r) && sets_seen != OPEN_SETS;
  // Word line W-1 takes only die word lines that carry a set until both sets are durable, so a
  // failed set finds a die word line of S unless failures have taken every member die but one.
  assign open_hold = cursor_wl_r == LAST_WL && durable_pending_r && !open_due;
  assign open_startable = running_r && !cursor_open_r && !sb_end_r && die_good[cursor_index] &&
      die_state_r[cursor_index] == WL_IDLE && (!(near_end || close_early_r) || i_held_valid) &&
      !(close_early_r && open_sets_r == OPEN_SETS) && !open_hold;
  // An open that the journal cannot take is not offered, so it never holds up the opens of the other
  // streams on the shared port. Both staging buffers of the die are then in use, and one of them
  // holds a failed die word line, because the previous one of this die has already completed.
  assign journal_wait = open_startable && i_open_full[cursor_index];
  assign open_possible = open_startable && !i_open_full[cursor_index];

  // A host stream assigns its die word line in the cycle it first offers the open, which is when
  // the pacing grant is checked and taken. The offer is then held until the journal takes it.
  assign o_open_request = i_rst_n && open_possible && !offered_r && (!PACED || slots_current_r);
  assign o_open_slots = open_slots_r;
  assign o_open_valid = i_rst_n && open_possible && (offered_r || (o_open_request && i_open_allowed));
  assign o_open.stream = STREAM;
  assign o_open.die = cursor_die_r;
  assign o_open.sb = sb_r[current_index_r];
  assign o_open.wl = cursor_wl_r;
  assign o_open_records = open_due;
  assign open_fire = o_open_valid && i_open_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 1'b0;
      grant_wait_r <= 1'b0;
    end else begin
      offered_r <= o_open_valid && !i_open_ready;
      grant_wait_r <= PACED && o_open_request && !i_open_allowed;
    end
  end

  // good-plane slots at the cursor, valid a cycle after the cursor or the mask last moved
  assign mask_change = status_fail && die_index_r[status_die] == current_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_current_r <= 1'b0;
    end else begin
      slots_current_r <= !(switch_now || advance || mask_change);
    end
  end

  always_ff @(posedge i_clk) begin
    open_slots_r <= good_slots(mask_r[cursor_index]);
  end

  assign seal_now = cursor_open_r && !sending_open_r &&
      (pad_pending_r || !room_data || (close_early_r && open_sent_r));

  // an early close ends the superblock once both sets of OPEN records are durable
  assign close_done = close_early_r && open_sets_r == OPEN_SETS && !durable_pending_r &&
      running_r && !cursor_open_r && !sb_end_r;
  // A die whose failed slots cannot move to a full holding table is passed over, because the
  // re-drives that would free the table may need this stream.
  assign skip_now = running_r && !cursor_open_r && !sb_end_r &&
      (!die_good[cursor_index] || (die_state_r[cursor_index] != WL_IDLE && die_failed_r[cursor_index] &&
                                   !i_hold_room));
  assign advance = seal_now || skip_now;
  assign next_die = good_die_from(die_good, (DIE_W + 1)'(cursor_die_r) + 1'b1);
  assign first_die = good_die_from(die_good, '0);
  assign held_first_die = good_die_from(good_dies(i_held_mask) & ~i_held_skipped, '0);

  // the successor starts only once both sets of its OPEN records are durable
  assign switch_now = i_held_valid && (!running_r || (sb_end_r && !closing_r &&
                                                      open_sets_r == OPEN_SETS &&
                                                      !durable_pending_r));
  assign o_take = switch_now;

  // A superblock that ends short of two sets has no die word line left for the rest, also when
  // it lost every die before its first set, so the stream stops there.
  assign set_stranded = running_r && sb_end_r && open_sets_r != OPEN_SETS;
  assign o_stop = set_stranded && !stopped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
    end else if (set_stranded) begin
      stopped_r <= 1'b1;
    end
  end

  // successor request
  // The successor is asked for one die word line ahead of word line W-2, so an idle stream holds
  // only its own superblock. A superblock ended by failures on every die needs one too.
  assign o_successor_request = running_r && (near_end || close_early_r || sb_end_r ||
                                             (cursor_wl_r == REQUEST_WL && next_die == NO_DIE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      current_index_r <= 1'b0;
      cursor_open_r <= 1'b0;
      sb_end_r <= 1'b0;
      pad_pending_r <= 1'b0;
      sending_open_r <= 1'b0;
      chunk_r <= '0;
      open_sent_r <= 1'b0;
      durable_pending_r <= 1'b0;
      closing_r <= 1'b0;
      close_early_r <= 1'b0;
      inflight_r[0] <= '0;
      inflight_r[1] <= '0;
    end else begin
      if (switch_now) begin
        running_r <= 1'b1;
        current_index_r <= !current_index_r;
        sb_end_r <= 1'b0;
        open_sent_r <= 1'b0;
        closing_r <= running_r;
      end else if (advance && next_die == NO_DIE && (cursor_wl_r == LAST_WL || first_die == NO_DIE)) begin
        sb_end_r <= 1'b1;
      end else if (close_done) begin
        sb_end_r <= 1'b1;
      end

      // refresh of the open superblock
      if (switch_now) begin
        close_early_r <= 1'b0;
      end else if (close_hit) begin
        close_early_r <= 1'b1;
      end

      if (o_closed_valid && i_closed_ready) begin
        closing_r <= 1'b0;
      end

      if (durable_done) begin
        durable_pending_r <= 1'b0;
      end else if (open_fire && open_due) begin
        durable_pending_r <= 1'b1;
      end

      if (open_fire) begin
        cursor_open_r <= 1'b1;
      end else if (seal_now) begin
        cursor_open_r <= 1'b0;
      end

      if (seal_now) begin
        pad_pending_r <= 1'b0;
      end else if (cursor_open_r && ((i_pad_valid && i_pad_die == cursor_die_r) || i_pad_now ||
                                     close_hit)) begin
        pad_pending_r <= 1'b1;
      end

      if (open_fire && open_due) begin
        sending_open_r <= 1'b1;
        open_sent_r <= 1'b1;
        chunk_r <= '0;
      end else if (o_control_valid && i_control_ready) begin
        chunk_r <= chunk_r + 1'b1;
        if (chunk_r == 2'd3) begin
          sending_open_r <= 1'b0;
        end
      end

      for (int index = 0; index < 2; index++) begin
        inflight_r[index] <= inflight_r[index] +
            INFLIGHT_W'(open_fire && current_index_r == 1'(unsigned'(index))) -
            INFLIGHT_W'(i_status_valid && die_index_r[status_die] == 1'(unsigned'(index)));
      end
    end
  end

  // cursor position and superblock registers
  always_ff @(posedge i_clk) begin
    if (switch_now) begin
      sb_r[!current_index_r] <= i_held_sb;
      mask_r <= i_held_mask;
      cursor_die_r <= DIE_W'(held_first_die);
      cursor_wl_r <= i_held_wl;
    end else begin
      if (advance) begin
        if (next_die != NO_DIE) begin
          cursor_die_r <= DIE_W'(next_die);
        end else if (cursor_wl_r != LAST_WL && first_die != NO_DIE) begin
          cursor_die_r <= DIE_W'(first_die);
          cursor_wl_r  <= cursor_wl_r + 1'b1;
        end
      end
    end
  end

  // OPEN record sets of the successor, sent in S and durable
  assign open_set_failed = status_fail && die_index_r[status_die] == current_index_r &&
      die_open_set_r[status_die];
  assign durable_done = i_durable && set_durable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || switch_now) begin
      open_sets_r <= '0;
    end else begin
      open_sets_r <= open_sets_r + 2'(open_fire && open_due) - 2'(open_set_failed);
    end
    if (!i_rst_n) begin
      offer_sets_r <= '0;
    end else if (!offered_r) begin
      offer_sets_r <= open_sets_r;
    end
    if (!i_rst_n) begin
      set_durable_r <= 1'b0;
    end else if (i_durable) begin
      set_durable_r <= !set_durable_r;
    end
  end

  // a resumed superblock starts with the dies that mount found retired in it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skipped_r <= '0;
    end else if (switch_now) begin
      skipped_r <= i_held_skipped;
    end else if (status_fail && die_index_r[status_die] == current_index_r) begin
      skipped_r[status_die] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_fire) begin
      cursor_page_r <= wl_page(cursor_wl_r, '0);
      cursor_planes_r <= mask_r[cursor_index];
      cursor_plane_r <= lowest_plane(mask_r[cursor_index]);
      cursor_level_r <= '0;
      cursor_slot_r <= '0;
      cursor_good_r <= good_slots(mask_r[cursor_index]);
      cursor_data_r <= '0;
      cursor_summaries_r <= DWL_SLOT_W'(1);
      fill_r <= open_due ? OPEN_RECORDS : '0;
      open_seq_r <= i_seq_next;
    end else begin
      if (assign_fire) begin
        cursor_data_r <= cursor_data_r + 1'b1;
        cursor_slot_r <= cursor_slot_r + 1'b1;
        if (cursor_slot_r == '1) begin
          if (cursor_level_r == LEVEL_W'(unsigned'(LEVELS - 1))) begin
            cursor_level_r <= '0;
            cursor_plane_r <= plane_after(cursor_planes_r, cursor_plane_r);
          end else begin
            cursor_level_r <= cursor_level_r + 1'b1;
          end
        end
      end
      if (assign_fire || extra_fire) begin
        fill_r <= summary_added ? fill_sum - SUMMARY_RECORDS : fill_sum;
        cursor_summaries_r <= cursor_summaries_r + DWL_SLOT_W'(summary_added);
      end
    end
  end

  assign fill_sum = fill_r + FILL_W'(assign_fire) + FILL_W'(extra_fire);
  assign summary_added = fill_sum > SUMMARY_RECORDS;

  // slot assignment
  assign assign_position = dwl_position(cursor_plane_r, cursor_level_r, cursor_slot_r);
  assign assign_ppa.die = cursor_die_r;
  assign assign_ppa.plane = cursor_plane_r;
  assign assign_ppa.block = sb_r[current_index_r];
  assign assign_ppa.page = cursor_page_r + PAGE_W'(cursor_level_r);
  assign assign_ppa.slot = cursor_slot_r;

  assign close_hit = i_close_valid && running_r && !sb_end_r && i_close_sb == sb_r[current_index_r];

  assign o_assign_ppa = assign_ppa;
  assign o_assign_wl = cursor_wl_r;

  assign extra_offered = i_extra_valid && i_extra_die == cursor_die_r;
  assign o_assign_ready = i_rst_n && cursor_open_r && room_data && !pad_pending_r && assign_free &&
      (!map_valid_r || i_map_ready) && !(extra_offered && fill_r == SUMMARY_RECORDS - 1'b1);
  assign assign_fire = i_assign_valid && o_assign_ready;

  assign o_extra_ready = i_rst_n && cursor_open_r && room_data &&
      !pad_pending_r && i_extra_die == cursor_die_r;
  assign extra_fire = i_extra_valid && o_extra_ready;
  assign o_pad_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= 1'b0;
    end else if (assign_fire) begin
      map_valid_r <= 1'b1;
    end else if (i_map_ready) begin
      map_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (assign_fire) begin
      map_r.op <= (STREAM == STREAM_GC) ? MAP_CAS : MAP_UPDATE;
      map_r.client <= MAP_CLIENT_ALLOC;
      map_r.id <= {STREAM, cursor_die_r, assign_position, 2'b00};
      map_r.lba <= i_assign_lba;
      map_r.last <= '0;
      map_r.expected <= (STREAM == STREAM_GC) ? ENTRY_W'(PPA_W'(i_assign_context)) : ENTRY_UNMAPPED;
      map_r.desired <= {1'b0, assign_ppa};
    end
  end

  assign o_map_valid = map_valid_r;
  assign o_map = map_r;

  // map responses
  assign resp_die = i_resp.id[DWL_SLOT_W+2+:DIE_W];
  assign resp_position = i_resp.id[2+:DWL_SLOT_W];
  assign resp_fire = i_resp_valid && o_resp_ready;

  // program statuses
  assign status_die = DIE_INDEX_W'(i_status.die);
  assign status_ok = i_status_valid && i_status.result == DIE_OK;
  assign status_fail = i_status_valid && i_status.result != DIE_OK;

  assign o_dwl_done_valid = i_status_valid;
  assign o_dwl_done.dwl.stream = STREAM;
  assign o_dwl_done.dwl.die = i_status.die;
  assign o_dwl_done.dwl.sb = die_sb_r[status_die];
  assign o_dwl_done.dwl.wl = die_wl_r[status_die];
  assign o_dwl_done.ok = status_ok;
  assign o_fail_valid = status_fail;
  assign o_fail.dwl = o_dwl_done.dwl;
  assign o_fail.planes = i_status.failed_planes;

  // per-die state
  for (genvar die = 0; die < NUM_DIES; die++) begin : g_die
    logic here_open;
    logic here_assign;
    logic here_resp;

    assign here_open   = open_fire && cursor_die_r == DIE_W'(unsigned'(die));
    assign here_assign = assign_fire && cursor_die_r == DIE_W'(unsigned'(die));
    assign here_resp   = resp_fire && resp_die == DIE_W'(unsigned'(die));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        die_failed_r[die] <= 1'b0;
      end else if (i_status_valid && status_fail && status_die == DIE_INDEX_W'(unsigned'(die))) begin
        die_failed_r[die] <= 1'b1;
      end else if (release_done && release_done_die == DIE_W'(unsigned'(die))) begin
        die_failed_r[die] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        die_state_r[die] <= WL_IDLE;
      end else if (here_open) begin
        die_state_r[die] <= WL_OPEN;
      end else if (seal_now && cursor_die_r == DIE_W'(unsigned'(die))) begin
        die_state_r[die] <= WL_SEALED;
      end else if (seal_load && seal_grant[die]) begin
        die_state_r[die] <= WL_STAGING;
      end else if (i_staged_valid && i_staged_die == DIE_W'(unsigned'(die))) begin
        die_state_r[die] <= WL_STAGED;
      end else if (program_fire && program_die_index == DIE_INDEX_W'(unsigned'(die))) begin
        die_state_r[die] <= WL_PROGRAM;
      end else if (i_status_valid && status_die == DIE_INDEX_W'(unsigned'(die))) begin
        die_state_r[die] <= status_ok ? WL_RELEASE : WL_FAILED;
      end else if (release_done && release_done_die == DIE_W'(unsigned'(die))) begin
        // A word line with no data slots finishes its release in the cycle the release is
        // taken, so the done is tested first to keep it from being lost.
        die_state_r[die] <= WL_IDLE;
      end else if (release_fire && release_grant[die]) begin
        die_state_r[die] <= WL_RELEASING;
      end
    end

    always_ff @(posedge i_clk) begin
      if (here_open) begin
        die_wl_r[die] <= cursor_wl_r;
        die_open_set_r[die] <= open_due;
        die_index_r[die] <= current_index_r;
        die_sb_r[die] <= sb_r[current_index_r];
        die_planes_r[die] <= mask_r[die];
        die_end_r[die] <= '0;
        die_summaries_r[die] <= DWL_SLOT_W'(1);
      end else begin
        if (here_assign) begin
          die_end_r[die] <= assign_position + 1'b1;
        end
        if (cursor_open_r && cursor_die_r == DIE_W'(unsigned'(die))) begin
          die_summaries_r[die] <= cursor_summaries_r;
        end
      end

      if (here_open) begin
        die_data_r[die] <= '0;
      end else if (here_assign) begin
        die_data_r[die] <= die_data_r[die] + 1'b1;
      end

      if (here_open) begin
        die_outstanding_r[die] <= '0;
      end else begin
        die_outstanding_r[die] <= die_outstanding_r[die] + DWL_SLOT_W'(here_assign) -
            DWL_SLOT_W'(here_resp);
      end

      if (here_open) begin
        die_records_r[die] <= '0;
      end else if (here_resp && i_resp.changed) begin
        die_records_r[die] <= die_records_r[die] + 1'b1;
      end

      if (i_staged_valid && i_staged_die == DIE_W'(unsigned'(die))) begin
        die_page_r[die] <= i_staged_page;
      end
    end

    assign seal_candidates[die] = die_state_r[die] == WL_SEALED && die_outstanding_r[die] == '0;
    assign program_candidates[die] = die_state_r[die] == WL_STAGED;
    assign program_allowed[die] = program_candidates[die] && i_die_startable[die];
    assign release_candidates[die] = die_state_r[die] inside {WL_RELEASE, WL_FAILED};
  end

  // seal notices to the journal
  dcf_rr_arb #(
      .N(NUM_DIES)
  ) u_seal_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (seal_candidates),
      .i_advance(seal_load),
      .o_grant  (seal_grant),
      .o_index  (seal_index)
  );

  assign seal_load = seal_candidates != '0 && (!seal_valid_r || i_seal_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seal_valid_r <= 1'b0;
    end else if (seal_load) begin
      seal_valid_r <= 1'b1;
    end else if (i_seal_ready) begin
      seal_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seal_load) begin
      seal_r.stream <= STREAM;
      seal_r.die <= DIE_W'(seal_index);
      seal_r.data_slots <= die_data_r[seal_index];
      seal_r.records <= die_records_r[seal_index];
      seal_r.summaries <= die_summaries_r[seal_index];
    end
  end

  assign o_seal_valid = seal_valid_r;
  assign o_seal = seal_r;

  // programs
  // A pick among dies that can start a command now is offered in the next cycle, and the pointer
  // moves on at every pick, so a die that stays busy holds up no other. The job is selected by
  // index, so the grant is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  dcf_rr_arb #(
      .N(NUM_DIES)
  ) u_program_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (program_allowed),
      .i_advance(program_load),
      .o_grant  (),
      .o_index  (program_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign program_valid = program_allowed != '0;
  assign program_die_index = DIE_INDEX_W'(program_die);

  // releases after program success
  dcf_rr_arb #(
      .N(NUM_DIES)
  ) u_release_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (release_candidates),
      .i_advance(release_fire),
      .o_grant  (release_grant),
      .o_index  (release_index)
  );

  assign release_valid = release_candidates != '0;
  assign release_fire = release_valid && release_ready;

  // in-flight query: die state now, array read next cycle
  assign query_die = DIE_INDEX_W'(i_query_ppa.die);
  assign query_base = wl_page(die_wl_r[query_die], '0);

  always_comb begin
    query_level_ok = 1'b1;
    query_level = '0;
    if (i_query_ppa.page == query_base + 1'b1) begin
      query_level = LEVEL_W'(1);
    end else if (i_query_ppa.page == query_base + PAGE_W'(2'd2)) begin
      query_level = LEVEL_W'(2);
    end else if (i_query_ppa.page != query_base) begin
      query_level_ok = 1'b0;
    end
  end

  assign query_position = dwl_position(i_query_ppa.plane, query_level, i_query_ppa.slot);
  assign query_candidate = i_query_valid && int'(i_query_ppa.die) < NUM_DIES &&
      die_state_r[query_die] != WL_IDLE && i_query_ppa.block == die_sb_r[query_die] &&
      query_level_ok && die_planes_r[query_die][i_query_ppa.plane] &&
      query_position < die_end_r[query_die];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_candidate_r <= 1'b0;
    end else begin
      query_candidate_r <= query_candidate;
    end
  end

  always_ff @(posedge i_clk) begin
    query_die_r <= query_die;
    query_position_r <= query_position;
  end

  // a slot whose release has been read is no longer a hit
  // A failed walk leaves a slot in the table until the holding table has taken it.
  assign release_boundary = release_failed ? failed_taken_r : release_position;
  assign query_read = query_candidate_r && die_state_r[query_die_r] != WL_IDLE &&
      !(release_active && release_die == DIE_W'(query_die_r) && query_position_r < release_boundary);

  always_ff @(posedge i_clk) begin
    if (release_fire) begin
      failed_taken_r <= '0;
    end else if (o_failed_valid && i_failed_ready) begin
      failed_taken_r <= failed_position + 1'b1;
    end
  end

  dcf_slot_table #(
      .NUM_DIES (NUM_DIES),
      .STREAM   (STREAM),
      .CONTEXT_W(CONTEXT_W)
  ) u_table (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_query_read       (query_read),
      .i_query_die        (DIE_W'(query_die_r)),
      .i_query_position   (query_position_r),
      .o_query_hit        (o_query_hit),
      .o_query_handle     (o_query_handle),
      .o_assign_free      (assign_free),
      .i_assign_write     (assign_fire),
      .i_assign_die       (cursor_die_r),
      .i_assign_position  (assign_position),
      .i_assign_handle    (i_assign_handle),
      .i_assign_lba       (i_assign_lba),
      .i_assign_context   (i_assign_context),
      .i_resp_valid       (i_resp_valid),
      .o_resp_ready       (o_resp_ready),
      .i_resp_die         (resp_die),
      .i_resp_position    (resp_position),
      .i_resp_changed     (i_resp.changed),
      .i_resp_seq         (i_resp.seq),
      .o_done_valid       (o_done_valid),
      .o_done_success     (o_done_success),
      .o_done_lba         (o_done_lba),
      .o_done_context     (o_done_context),
      .i_program_valid    (program_valid),
      .i_program_allowed  (program_allowed),
      .o_program_load     (program_load),
      .o_program_start    (program_fire),
      .o_program_die      (program_die),
      .i_program_die      (DIE_W'(program_index)),
      .i_program_planes   (die_planes_r[program_index]),
      .i_program_sb       (die_sb_r[program_index]),
      .i_program_wl       (die_wl_r[program_index]),
      .i_program_data     (die_data_r[program_index]),
      .i_program_summaries(die_summaries_r[program_index]),
      .i_program_page     (die_page_r[program_index]),
      .o_beat_valid       (o_beat_valid),
      .i_beat_ready       (i_beat_ready),
      .o_beat             (o_beat),
      .i_release_valid    (release_valid),
      .o_release_ready    (release_ready),
      .i_release_die      (DIE_W'(release_index)),
      .i_release_planes   (die_planes_r[release_index]),
      .i_release_data     (die_data_r[release_index]),
      .i_release_failed   (die_state_r[release_index] == WL_FAILED),
      .i_release_sb       (die_sb_r[release_index]),
      .i_release_wl       (die_wl_r[release_index]),
      .o_release_done     (release_done),
      .o_release_done_die (release_done_die),
      .o_release_active   (release_active),
      .o_release_failed   (release_failed),
      .o_release_die      (release_die),
      .o_release_position (release_position),
      .o_buffer_valid     (o_buffer_valid),
      .i_buffer_ready     (i_buffer_ready),
      .o_buffer_handle    (o_buffer_handle),
      .o_failed_valid     (o_failed_valid),
      .i_failed_ready     (i_failed_ready),
      .o_failed_ppa       (o_failed_ppa),
      .o_failed_handle    (o_failed_handle),
      .o_failed_lba       (o_failed_lba),
      .o_failed_record    (o_failed_record),
      .o_failed_position  (failed_position),
      .o_failed_busy      (failed_busy)
  );

  always_comb begin
    o_failing = failed_busy;
    for (int die = 0; die < NUM_DIES; die++) begin
      if (die_state_r[die] == WL_FAILED) begin
        o_failing = 1'b1;
      end
    end
  end

  // open records carry the successor's member mask in four chunks
  for (genvar bit_index = 0; bit_index < MASK_BITS; bit_index++) begin : g_held_bits
    if (bit_index / MAX_PLANES < NUM_DIES) begin : g_member
      assign held_bits[bit_index] = i_held_mask[bit_index/MAX_PLANES][bit_index%MAX_PLANES];
    end else begin : g_absent
      assign held_bits[bit_index] = 1'b0;
    end
  end

  always_comb begin
    o_control = '0;
    o_control.seq = open_seq_r;
    o_control.control = 1'b1;
    o_control.kind = CONTROL_OPEN;
    o_control.stream = STREAM;
    o_control.sb = i_held_sb;
    o_control.chunk = chunk_r;
    o_control.payload = held_bits[{chunk_r, 6'd0}+:CHUNK_BITS];
  end

  assign o_control_valid = i_rst_n && sending_open_r;

  // superblock closes once its last program is confirmed
  assign o_closed_valid = i_rst_n && closing_r && inflight_r[!current_index_r] == '0;
  assign o_closed_sb = sb_r[!current_index_r];

  assign o_running = running_r;
  // A stream held at word line W-1 or at the end of its superblock for its OPEN records, a host
  // stream short of a pacing grant, or a stream waiting for a staging buffer of the journal is
  // reported as waiting too, so records that set no slot go to another stream instead of waiting.
  // The grant part is a cycle late, which keeps the grant compare off the journal's paths.
  assign o_successor_wait = (running_r && !cursor_open_r &&
                             (sb_end_r ? durable_pending_r : ((near_end && !i_held_valid) || open_hold))) ||
      (grant_wait_r && !cursor_open_r) || journal_wait;
  assign o_current_sb = sb_r[current_index_r];
  assign o_current_members = mask_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_open_valid && !i_open_ready |=> o_open_valid && $stable(o_open))
  else $error("die word line open changed while stalled");

  assert property (o_seal_valid && !i_seal_ready |=> o_seal_valid && $stable(o_seal))
  else $error("seal notice changed while stalled");

  assert property (o_control_valid && !i_control_ready |=> o_control_valid && $stable(o_control))
  else $error("open record changed while stalled");

  assert property (o_closed_valid && !i_closed_ready |=> o_closed_valid && $stable(o_closed_sb))
  else $error("superblock close changed while stalled");

  assert property (o_map_valid && !i_map_ready |=> o_map_valid && $stable(o_map))
  else $error("map request changed while stalled");

  assert property (offered_r |-> o_open_valid)
  else $error("die word line open withdrawn");

  if (PACED) begin : g_paced
    assert property (o_open_request |-> o_open_slots == good_slots(
        mask_r[cursor_index]
    ) && o_open_slots != '0)
    else $error("grant check with a stale slot count");
  end else begin : g_unpaced
    assert property (o_open_request |-> i_open_allowed)
    else $error("GC stream held by the pacing grant");
  end

  // one die word line per die: a die opens only from idle
  assert property (open_fire |-> die_state_r[cursor_index] == WL_IDLE)
  else $error("second die word line opened on die %0d", cursor_die_r);

  assert property (i_staged_valid |-> int'(i_staged_die) < NUM_DIES &&
                   die_state_r[DIE_INDEX_W'(i_staged_die)] == WL_STAGING)
  else $error("staging notice for a die word line that was not sealed");

  // nothing programs before its records are staged
  assert property (program_fire |-> int'(program_die) < NUM_DIES &&
                   die_state_r[program_die_index] == WL_STAGED &&
                   die_outstanding_r[program_die_index] == '0 && i_die_startable[program_die_index])
  else $error("program without staging");

  assert property (i_status_valid |-> int'(i_status.die) < NUM_DIES &&
                   die_state_r[status_die] == WL_PROGRAM &&
                   i_status.result inside {DIE_OK, DIE_PROGRAM_FAIL})
  else $error("program status for a die word line not programming");

  // handles go back once, after success only
  assert property (release_fire |-> die_state_r[release_index] inside {WL_RELEASE, WL_FAILED})
  else $error("release of a die word line still programming");

  assert property (release_done |-> die_state_r[DIE_INDEX_W'(release_done_die)] inside
                   {WL_RELEASE, WL_RELEASING, WL_FAILED})
  else $error("release finished twice");

  assert property (resp_fire |-> int'(resp_die) < NUM_DIES &&
                   die_outstanding_r[DIE_INDEX_W'(resp_die)] != '0 &&
                   stream_e'(i_resp.id[MAP_REQ_ID_W-1-:STREAM_W]) == STREAM)
  else $error("map response without a request");

  assert property (assign_fire |-> die_state_r[cursor_index] == WL_OPEN &&
                   cursor_planes_r[cursor_plane_r])
  else $error("slot assigned outside the open die word line");

  assert property (cursor_open_r |-> cursor_data_r + cursor_summaries_r <= cursor_good_r)
  else $error("data and summary slots exceed the good slots");

  assert property (cursor_open_r && cursor_wl_r == LAST_WL |-> i_held_valid)
  else $error("last word line assigned without an erased successor");

  if ((1 << INFLIGHT_W) - 1 > NUM_DIES) begin : g_inflight_range
    assert property (inflight_r[0] <= INFLIGHT_W'(unsigned'(NUM_DIES)) &&
                     inflight_r[1] <= INFLIGHT_W'(unsigned'(NUM_DIES)))
    else $error("more die word lines in flight than dies");
  end

  assert property (open_set_failed |-> open_sets_r != '0)
  else $error("failed OPEN record set that was never sent");

  assert property (i_durable |-> durable_pending_r)
  else $error("durable notice without open records");

  // durable sets of the superblock before the switch
  logic [1:0] durable_count_r;
  logic       predecessor_durable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      durable_count_r <= '0;
      predecessor_durable_r <= 1'b1;
    end else if (switch_now) begin
      durable_count_r <= '0;
      predecessor_durable_r <= !running_r || durable_count_r == OPEN_SETS;
    end else if (i_durable) begin
      durable_count_r <= durable_count_r + 1'b1;
    end
  end

  assert property (open_fire |-> predecessor_durable_r)
  else $error("successor opened before both sets of its OPEN records programmed");

  assert property (o_stop |=> !o_stop)
  else $error("stream stop longer than a pulse");
`endif

endmodule
