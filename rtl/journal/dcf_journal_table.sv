module dcf_journal_table
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic         [   DRAM_PAGE_W-1:0]               i_journal_page,
    input  logic                                            i_open_valid,
    output logic                                            o_open_ready,
    input  dwl_t                                            i_open,
    input  logic                                            i_open_records,
    output logic         [      BUFFER_W-1:0]               o_open_buffer,
    output logic         [       STREAMS-1:0][NUM_DIES-1:0] o_open_full,
    input  logic                                            i_seal_valid,
    output logic                                            o_seal_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the data slot count is the allocator's own
    input  dwl_seal_t                                       i_seal,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            i_done_valid,
    output logic                                            o_done_ready,
    input  dwl_done_t                                       i_done,
    input  logic                                            i_release_valid,
    output logic                                            o_release_ready,
    input  dwl_t                                            i_release,
    /* verilator lint_off UNUSEDSIGNAL */
    // plane and slot do not change the die word line
    input  ppa_t                                            i_lookup_ppa,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            o_lookup_found,
    output logic         [      BUFFER_W-1:0]               o_lookup_buffer,
    output logic         [       STREAMS-1:0]               o_current_known,
    output logic         [       STREAMS-1:0][BUFFER_W-1:0] o_current_buffer,
    output logic         [       STREAMS-1:0]               o_current_filling,
    output logic         [       STREAMS-1:0]               o_current_pending,
    output logic         [       STREAMS-1:0][   SEQ_W-1:0] o_current_oldest,
    input  logic                                            i_reserve_valid,
    input  logic         [      BUFFER_W-1:0]               i_reserve_buffer,
    input  logic                                            i_place_valid,
    input  logic         [      BUFFER_W-1:0]               i_place_buffer,
    input  logic                                            i_place_seq_valid,
    input  logic         [         SEQ_W-1:0]               i_place_seq,
    input  logic                                            i_place_open,
    output logic         [     SUMMARY_W-1:0]               o_place_summary,
    output logic         [ ENTRY_INDEX_W-1:0]               o_place_entry,
    input  logic                                            i_ack_valid,
    input  stage_ack_t                                      i_ack,
    input  logic                                            i_pad_mark_valid,
    input  logic         [      BUFFER_W-1:0]               i_pad_mark_buffer,
    output logic         [         TABLE-1:0]               o_header_ready,
    input  logic                                            i_header_start_valid,
    input  logic         [      BUFFER_W-1:0]               i_header_start_buffer,
    input  logic         [      BUFFER_W-1:0]               i_view_buffer,
    output buffer_view_t                                    o_view,
    output logic                                            o_staged_valid,
    output dwl_staged_t                                     o_staged,
    output logic         [         TABLE-1:0]               o_leaf_valid,
    output logic         [         TABLE-1:0][   SEQ_W-1:0] o_leaf_seq,
    output logic                                            o_open_durable_valid,
    output stream_e                                         o_open_durable_stream,
    output logic                                            o_failed_valid,
    input  logic                                            i_failed_ready,
    output dwl_t                                            o_failed_dwl,
    output logic         [   DRAM_PAGE_W-1:0]               o_failed_page,
    output logic         [RECORD_COUNT_W-1:0]               o_failed_records,
    output logic                                            o_failed_pending,
    output logic                                            o_hold_valid,
    output logic                                            o_hold_has_seq,
    output logic         [         SEQ_W-1:0]               o_hold_seq,
    input  logic                                            i_reading,
    output logic                                            o_busy
);

  localparam int BUFFER_SLOTS = LEVELS * SLOTS_PER_PAGE * NUM_PLANES;
  localparam logic [BUFFER_W-1:0] LAST_USED = BUFFER_W'(NUM_DIES * STREAM_SLOTS * HALVES - 1);

  buffer_state_e [         TABLE-1:0]                    state_r;
  logic          [         TABLE-1:0][         SB_W-1:0] sb_r;
  logic          [         TABLE-1:0][         WL_W-1:0] wl_r;
  logic          [         TABLE-1:0][    SUMMARY_W-1:0] summary_r;
  logic          [         TABLE-1:0][ENTRY_INDEX_W-1:0] entry_r;
  logic          [         TABLE-1:0][    SUMMARY_W-1:0] summaries_r;
  logic signed   [        OWED_W-1:0]                    owed_r                [TABLE];
  logic          [         TABLE-1:0][   INFLIGHT_W-1:0] inflight_r;
  logic          [         TABLE-1:0]                    has_seq_r;
  logic          [         TABLE-1:0][        SEQ_W-1:0] oldest_r;
  logic          [         TABLE-1:0]                    padded_r;
  logic          [         TABLE-1:0]                    has_open_r;
  logic          [         TABLE-1:0]                    unread_r;

  logic          [       STREAMS-1:0][     NUM_DIES-1:0] open_full;
  logic          [       STREAMS-1:0][     NUM_DIES-1:0] open_full_r;
  logic          [       STREAMS-1:0]                    current_known_r;
  logic          [       STREAMS-1:0][     BUFFER_W-1:0] current_r;

  logic                                                  open_fire;
  logic          [      BUFFER_W-1:0]                    open_buffer;
  logic                                                  seal_fire;
  logic          [      BUFFER_W-1:0]                    seal_buffer;
  logic                                                  done_fire;
  logic                                                  done_match;
  logic          [      BUFFER_W-1:0]                    done_buffer;
  logic                                                  release_fire;
  logic          [      BUFFER_W-1:0]                    release_buffer;
  logic                                                  staged_valid_r;
  dwl_staged_t                                           staged_r;
  logic                                                  open_durable_r;
  stream_e                                               open_durable_stream_r;
  logic          [      BUFFER_W-1:0]                    scan_r;
  logic                                                  pick;
  logic                                                  failed_valid_r;
  dwl_t                                                  failed_dwl_r;
  logic          [   DRAM_PAGE_W-1:0]                    failed_page_r;
  logic          [RECORD_COUNT_W-1:0]                    failed_records_r;
  logic          [      BUFFER_W-1:0]                    failed_buffer_r;
  logic                                                  read_owed_r;
  logic          [      BUFFER_W-1:0]                    read_buffer_r;
  logic                                                  read_end;
  logic          [         TABLE-1:0]                    active;
  logic                                                  place_lowers;

  function automatic logic [BUFFER_W-1:0] index(
      input logic [DIE_W-1:0] die, input logic [STREAM_W-1:0] stream, input logic half);
    return {die, stream, half};
  endfunction

  // open takes a free half of the stream and die
  always_comb begin
    logic [BUFFER_W-1:0] low;
    low = index(i_open.die, i_open.stream, 1'b0);
    open_buffer = low;
    if (state_r[low] != BUFFER_FREE) begin
      open_buffer = index(i_open.die, i_open.stream, 1'b1);
    end
    o_open_ready = i_rst_n && state_r[open_buffer] == BUFFER_FREE;
    open_fire = i_open_valid && o_open_ready;
    o_open_buffer = open_buffer;
  end

  // A stream and die whose two halves are both in use take no open. The allocator sees this a cycle
  // late, which is safe because only an open of that stream and die takes a free half.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int die = 0; die < NUM_DIES; die++) begin
        open_full[stream][die] = 1'b1;
        for (int half = 0; half < HALVES; half++) begin
          logic [BUFFER_W-1:0] buffer;
          buffer = index(DIE_W'(unsigned'(die)), STREAM_W'(unsigned'(stream)), half[0]);
          if (state_r[buffer] == BUFFER_FREE) begin
            open_full[stream][die] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_full_r <= '0;
    end else begin
      open_full_r <= open_full;
    end
  end

  assign o_open_full = open_full_r;

  // seal finds the filling half
  always_comb begin
    logic [BUFFER_W-1:0] low;
    low = index(i_seal.die, i_seal.stream, 1'b0);
    seal_buffer = low;
    if (state_r[low] != BUFFER_FILLING) begin
      seal_buffer = index(i_seal.die, i_seal.stream, 1'b1);
    end
    o_seal_ready = i_rst_n && state_r[seal_buffer] == BUFFER_FILLING;
    seal_fire = i_seal_valid && o_seal_ready;
  end

  // program status finds the staged half of that word line
  always_comb begin
    logic [BUFFER_W-1:0] low;
    low = index(i_done.dwl.die, i_done.dwl.stream, 1'b0);
    done_buffer = low;
    if (!(state_r[low] == BUFFER_STAGED && sb_r[low] == i_done.dwl.sb &&
          wl_r[low] == i_done.dwl.wl)) begin
      done_buffer = index(i_done.dwl.die, i_done.dwl.stream, 1'b1);
    end
    done_match = state_r[done_buffer] == BUFFER_STAGED && sb_r[done_buffer] == i_done.dwl.sb &&
        wl_r[done_buffer] == i_done.dwl.wl;
    o_done_ready = i_rst_n && done_match;
    done_fire = i_done_valid && o_done_ready;
  end

  always_comb begin
    logic [BUFFER_W-1:0] low;
    low = index(i_release.die, i_release.stream, 1'b0);
    release_buffer = low;
    if (!(state_r[low] == BUFFER_FAILED && sb_r[low] == i_release.sb &&
          wl_r[low] == i_release.wl)) begin
      release_buffer = index(i_release.die, i_release.stream, 1'b1);
    end
    o_release_ready = i_rst_n && state_r[release_buffer] == BUFFER_FAILED &&
        sb_r[release_buffer] == i_release.sb && wl_r[release_buffer] == i_release.wl;
    release_fire = i_release_valid && o_release_ready;
  end

  // die word line of a slot record
  always_comb begin
    logic [WL_W-1:0] wl;
    wl = page_wl(i_lookup_ppa.page);
    o_lookup_found = 1'b0;
    o_lookup_buffer = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int half = 0; half < HALVES; half++) begin
        logic [BUFFER_W-1:0] candidate;
        candidate = index(i_lookup_ppa.die, STREAM_W'(unsigned'(stream)), half[0]);
        if ((state_r[candidate] == BUFFER_FILLING || state_r[candidate] == BUFFER_SEALED) &&
            sb_r[candidate] == i_lookup_ppa.block && wl_r[candidate] == wl) begin
          o_lookup_found  = 1'b1;
          o_lookup_buffer = candidate;
        end
      end
    end
  end

  // current die word line of each stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_known_r <= '0;
      current_r       <= '0;
    end else if (open_fire) begin
      current_known_r[i_open.stream] <= 1'b1;
      current_r[i_open.stream]       <= open_buffer;
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      o_current_known[stream] = current_known_r[stream];
      o_current_buffer[stream] = current_r[stream];
      o_current_filling[stream] = current_known_r[stream] &&
          state_r[current_r[stream]] == BUFFER_FILLING;
      o_current_pending[stream] = has_seq_r[current_r[stream]] && !padded_r[current_r[stream]];
      o_current_oldest[stream] = oldest_r[current_r[stream]];
    end
  end

  // position of the entry being placed
  assign o_place_summary = summary_r[i_place_buffer];
  assign o_place_entry = entry_r[i_place_buffer];

  // A record that waited for a place can be older than records that set slots placed before it.
  assign place_lowers = !has_seq_r[i_place_buffer] || seq_older(
      i_place_seq, oldest_r[i_place_buffer]
  );

  // per-buffer state
  for (genvar die = 0; die < MAX_DIES; die++) begin : g_die
    for (genvar stream = 0; stream < STREAM_SLOTS; stream++) begin : g_stream
      for (genvar half = 0; half < HALVES; half++) begin : g_half
        localparam logic [BUFFER_W-1:0] ID = {DIE_W'(die), STREAM_W'(stream), 1'(half)};

        if (die < NUM_DIES && stream < STREAMS) begin : g_used
          logic open_hit;
          logic seal_hit;
          logic reserve_hit;
          logic place_hit;
          logic ack_hit;
          logic signed [OWED_W-1:0] owed_delta;
          logic [INFLIGHT_W-1:0] acked;

          assign open_hit = open_fire && open_buffer == ID;
          assign seal_hit = seal_fire && seal_buffer == ID;
          assign reserve_hit = i_reserve_valid && i_reserve_buffer == ID;
          assign place_hit = i_place_valid && i_place_buffer == ID;
          assign ack_hit = i_ack_valid && i_ack.buffer == ID;

          always_comb begin
            owed_delta = '0;
            if (seal_hit) begin
              owed_delta = OWED_W'(signed'({1'b0, i_seal.records}));
            end
            if (reserve_hit) begin
              owed_delta = owed_delta + OWED_W'(1);
            end
            if (place_hit) begin
              owed_delta = owed_delta - OWED_W'(1);
            end
            acked = (ack_hit && !i_ack.header) ? INFLIGHT_W'(i_ack.beats) : '0;
          end

          always_ff @(posedge i_clk) begin
            if (!i_rst_n) begin
              state_r[ID]    <= BUFFER_FREE;
              has_seq_r[ID]  <= 1'b0;
              owed_r[ID]     <= '0;
              inflight_r[ID] <= '0;
              unread_r[ID]   <= 1'b0;
            end else begin
              // lifecycle
              if (open_hit) begin
                state_r[ID] <= BUFFER_FILLING;
              end else if (seal_hit) begin
                state_r[ID] <= BUFFER_SEALED;
              end else if (i_header_start_valid && i_header_start_buffer == ID) begin
                state_r[ID] <= BUFFER_HEADER;
              end else if (ack_hit && i_ack.last_header) begin
                state_r[ID] <= BUFFER_STAGED;
              end else if (done_fire && done_buffer == ID) begin
                state_r[ID] <= i_done.ok ? BUFFER_FREE : BUFFER_FAILED;
              end else if ((release_fire && release_buffer == ID) ||
                           (read_end && read_buffer_r == ID && state_r[ID] == BUFFER_FAILED &&
                            !unread_r[ID])) begin
                state_r[ID] <= BUFFER_FREE;
              end

              // read-back owed
              if (done_fire && done_buffer == ID && !i_done.ok) begin
                unread_r[ID] <= 1'b1;
              end else if ((pick && scan_r == ID) || (release_fire && release_buffer == ID)) begin
                unread_r[ID] <= 1'b0;
              end

              // record counts
              if (open_hit) begin
                owed_r[ID] <= i_open_records ? OWED_W'(OPEN_RECORDS) : OWED_W'(0);
                inflight_r[ID] <= '0;
                has_seq_r[ID] <= 1'b0;
              end else begin
                owed_r[ID] <= owed_r[ID] + owed_delta;
                inflight_r[ID] <= inflight_r[ID] + INFLIGHT_W'(place_hit) - acked;
                if (place_hit && i_place_seq_valid) begin
                  has_seq_r[ID] <= 1'b1;
                end
              end
            end
          end

          always_ff @(posedge i_clk) begin
            if (open_hit) begin
              sb_r[ID]       <= i_open.sb;
              wl_r[ID]       <= i_open.wl;
              summary_r[ID]  <= '0;
              entry_r[ID]    <= ENTRY_INDEX_W'(1);
              padded_r[ID]   <= 1'b0;
              has_open_r[ID] <= 1'b0;
            end else begin
              if (place_hit) begin
                if (entry_r[ID] == LAST_ENTRY) begin
                  summary_r[ID] <= summary_r[ID] + 1'b1;
                  entry_r[ID]   <= ENTRY_INDEX_W'(1);
                end else begin
                  entry_r[ID] <= entry_r[ID] + 1'b1;
                end
                if (i_place_open) begin
                  has_open_r[ID] <= 1'b1;
                end
              end
              if (i_pad_mark_valid && i_pad_mark_buffer == ID) begin
                padded_r[ID] <= 1'b1;
              end
            end
            if (seal_hit) begin
              summaries_r[ID] <= i_seal.summaries;
            end
            if (place_hit && i_place_seq_valid && place_lowers) begin
              oldest_r[ID] <= i_place_seq;
            end
          end

          assign o_header_ready[ID] = state_r[ID] == BUFFER_SEALED && owed_r[ID] == '0 &&
              inflight_r[ID] == '0;
          assign active[ID] = state_r[ID] != BUFFER_FREE;
          // a failed buffer is covered by the journal's hold instead
          assign o_leaf_valid[ID] = has_seq_r[ID] && state_r[ID] != BUFFER_FREE &&
              state_r[ID] != BUFFER_FAILED;
          assign o_leaf_seq[ID] = oldest_r[ID];

        end else begin : g_unused
          assign state_r[ID]        = BUFFER_FREE;
          assign sb_r[ID]           = '0;
          assign wl_r[ID]           = '0;
          assign summary_r[ID]      = '0;
          assign entry_r[ID]        = '0;
          assign summaries_r[ID]    = '0;
          assign owed_r[ID]         = '0;
          assign inflight_r[ID]     = '0;
          assign has_seq_r[ID]      = 1'b0;
          assign oldest_r[ID]       = '0;
          assign padded_r[ID]       = 1'b0;
          assign has_open_r[ID]     = 1'b0;
          assign unread_r[ID]       = 1'b0;
          assign o_header_ready[ID] = 1'b0;
          assign active[ID]         = 1'b0;
          assign o_leaf_valid[ID]   = 1'b0;
          assign o_leaf_seq[ID]     = '0;
        end
      end
    end
  end

  // fields for the header engine
  always_comb begin
    o_view.stream = buffer_stream(i_view_buffer);
    o_view.sb = sb_r[i_view_buffer];
    o_view.wl = wl_r[i_view_buffer];
    o_view.full_summaries = summary_r[i_view_buffer];
    o_view.next_entry = entry_r[i_view_buffer];
    o_view.summaries = summaries_r[i_view_buffer];
  end

  // staged answer once the last header is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_valid_r <= 1'b0;
    end else begin
      staged_valid_r <= i_ack_valid && i_ack.last_header;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ack_valid && i_ack.last_header) begin
      staged_r.stream <= stream_e'(buffer_stream(i_ack.buffer));
      staged_r.die <= buffer_die(i_ack.buffer);
      staged_r.page <= i_journal_page + buffer_page_offset(
          i_ack.buffer, DRAM_PAGE_W'(BUFFER_SLOTS)
      );
    end
  end

  assign o_staged_valid = staged_valid_r && i_rst_n;
  assign o_staged = staged_r;

  // OPEN records durable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_durable_r <= 1'b0;
      open_durable_stream_r <= STREAM_HOT;
    end else begin
      open_durable_r <= done_fire && i_done.ok && has_open_r[done_buffer];
      open_durable_stream_r <= i_done.dwl.stream;
    end
  end

  assign o_open_durable_valid = open_durable_r && i_rst_n;
  assign o_open_durable_stream = open_durable_stream_r;

  // Records of a failed die word line stay in their buffer until every burst of its read-back has
  // returned. A failed status only marks its buffer unread, and a scan reports the unread buffers
  // one at a time, because the records read back may need a die word line that opens only after
  // a later status, or only in a failed buffer that has been read.
  assign pick = !failed_valid_r && unread_r[scan_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
      failed_valid_r <= 1'b0;
    end else begin
      scan_r <= (scan_r == LAST_USED) ? '0 : scan_r + 1'b1;
      if (pick) begin
        failed_valid_r <= 1'b1;
      end else if (i_failed_ready) begin
        failed_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      failed_buffer_r <= scan_r;
      failed_dwl_r.stream <= stream_e'(buffer_stream(scan_r));
      failed_dwl_r.die <= buffer_die(scan_r);
      failed_dwl_r.sb <= sb_r[scan_r];
      failed_dwl_r.wl <= wl_r[scan_r];
      failed_page_r <= i_journal_page + buffer_page_offset(scan_r, DRAM_PAGE_W'(BUFFER_SLOTS));
      failed_records_r <= RECORD_COUNT_W'({summary_r[scan_r], 8'h00}) -
          RECORD_COUNT_W'(summary_r[scan_r]) + RECORD_COUNT_W'(entry_r[scan_r]) -
          RECORD_COUNT_W'(1'b1);
    end
  end

  // buffer under read-back, freed once its last burst has returned
  assign read_end = read_owed_r && !i_reading;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_owed_r <= 1'b0;
    end else if (failed_valid_r && i_failed_ready) begin
      read_owed_r <= 1'b1;
    end else if (read_end) begin
      read_owed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (failed_valid_r && i_failed_ready) begin
      read_buffer_r <= failed_buffer_r;
    end
  end

  assign o_hold_valid     = i_rst_n && done_fire && !i_done.ok;
  assign o_hold_has_seq   = has_seq_r[done_buffer];
  assign o_hold_seq       = oldest_r[done_buffer];
  assign o_failed_valid   = failed_valid_r && i_rst_n;
  assign o_failed_dwl     = failed_dwl_r;
  assign o_failed_page    = failed_page_r;
  assign o_failed_records = failed_records_r;
  assign o_failed_pending = failed_valid_r || unread_r != '0;
  assign o_busy           = active != '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [TABLE-1:0] lookup_hits;
  always_comb begin
    lookup_hits = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int half = 0; half < HALVES; half++) begin
        logic [BUFFER_W-1:0] candidate;
        candidate = index(i_lookup_ppa.die, STREAM_W'(unsigned'(stream)), half[0]);
        lookup_hits[candidate] = (state_r[candidate] == BUFFER_FILLING ||
            state_r[candidate] == BUFFER_SEALED) && sb_r[candidate] == i_lookup_ppa.block &&
            wl_r[candidate] == page_wl(i_lookup_ppa.page);
      end
    end
  end

  assert property ($onehot0(lookup_hits))
  else $error("two staging buffers hold one die word line");

  assert property (i_open_valid |-> {1'b0, i_open.die} < (DIE_W + 1)'(unsigned'(NUM_DIES)) &&
      i_open.stream inside {STREAM_HOT, STREAM_COLD, STREAM_GC})
  else $error("die word line open out of range");

  assert property (i_reserve_valid |-> state_r[i_reserve_buffer] == BUFFER_FILLING)
  else $error("record place reserved outside a filling die word line");

  assert property (i_place_valid |->
      state_r[i_place_buffer] == BUFFER_FILLING || state_r[i_place_buffer] == BUFFER_SEALED)
  else $error("record placed in a buffer that takes no records");

  assert property (i_place_valid && state_r[i_place_buffer] == BUFFER_SEALED |->
      owed_r[i_place_buffer] > 0)
  else $error("more records than the sealed die word line reserved");

  assert property (i_place_valid |->
      summary_r[i_place_buffer] < SUMMARY_W'(unsigned'(BUFFER_SLOTS)))
  else $error("staging buffer overflow");

  assert property (i_ack_valid && !i_ack.header |->
      inflight_r[i_ack.buffer] >= INFLIGHT_W'(i_ack.beats))
  else $error("write response for records never placed");

  assert property (i_ack_valid |-> state_r[i_ack.buffer] == (i_ack.header ? BUFFER_HEADER :
      state_r[i_ack.buffer]))
  else $error("header written outside the header state");

  assert property (i_header_start_valid |-> o_header_ready[i_header_start_buffer])
  else $error("header started before every record was written");

  // every record written once: nothing owed or in flight when the header starts, and the
  // records fit the summary slots the allocator sealed
  assert property (i_header_start_valid |->
      {summary_r[i_header_start_buffer], entry_r[i_header_start_buffer]} <=
      {summaries_r[i_header_start_buffer], ENTRY_INDEX_W'(1)})
  else $error("records beyond the sealed summary slots");

  assert property (seal_fire |-> i_seal.summaries != '0)
  else $error("die word line sealed with no summary slot");

  assert property (i_done_valid |-> done_match)
  else $error("program status for a die word line that is not staged");

  assert property (failed_valid_r && !i_failed_ready |=> failed_valid_r && $stable(failed_dwl_r))
  else $error("failure report changed while held");

  logic [TABLE-1:0] failed_state;
  always_comb begin
    for (int buffer = 0; buffer < TABLE; buffer++) begin
      failed_state[buffer] = state_r[buffer] == BUFFER_FAILED;
    end
  end

  assert property ((unread_r & ~failed_state) == '0)
  else $error("read-back owed for a buffer that has not failed");
`endif

endmodule
