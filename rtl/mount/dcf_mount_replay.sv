module dcf_mount_replay
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [      SEQ_W-1:0] i_s0,
    input  logic        [      SEQ_W-1:0] i_count,
    input  logic        [DRAM_PAGE_W-1:0] i_sort_page,
    input  logic        [DRAM_PAGE_W-1:0] i_map_page,
    output logic                          o_done,
    output logic                          o_fail,
    output logic                          o_replay_valid,
    input  logic                          i_replay_ready,
    output valid_op_t                     o_replay,
    output logic                          o_dram_ar_valid,
    input  logic                          i_dram_ar_ready,
    output dram_cmd_t                     o_dram_ar,
    input  logic                          i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // reads come back in order on one id, so neither tag nor last is needed
    input  dram_rbeat_t                   i_dram_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_dram_aw_valid,
    input  logic                          i_dram_aw_ready,
    output dram_cmd_t                     o_dram_aw,
    output logic                          o_dram_w_valid,
    input  logic                          i_dram_w_ready,
    output dram_wbeat_t                   o_dram_w,
    input  logic                          i_dram_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every write uses one id, so only the response matters
    input  dram_bresp_t                   i_dram_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int PENDING_W = 8;
  localparam int MAP_WORD_ENTRIES_W = 2;
  localparam int ENTRY_DEPTH = 16;
  localparam int ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam logic [SEQ_W-1:0] BURST_BEATS = SEQ_W'(8);

  typedef enum logic [3:0] {
    REPLAY_IDLE,
    REPLAY_NEXT,
    REPLAY_ENTRY,
    REPLAY_CHECK,
    REPLAY_MAP,
    REPLAY_CLEAR_OLD,
    REPLAY_APPLY,
    REPLAY_WRITE,
    REPLAY_DRAIN,
    REPLAY_DONE,
    REPLAY_FAIL
  } replay_state_e;

  replay_state_e                     state_r;
  logic                              error_r;
  logic          [        SEQ_W-1:0] index_r;
  logic          [        SEQ_W-1:0] expected_seq_r;
  logic                              sent_r;
  logic                              aw_sent_r;
  logic                              w_sent_r;
  logic          [    PENDING_W-1:0] pending_r;

  map_record_t                       record_r;
  logic          [   AXI_DATA_W-1:0] word_r;
  entry_t                            current;
  logic          [   AXI_ADDR_W-1:0] map_word;
  logic          [   AXI_DATA_W-1:0] written;
  logic                              old_mapped;
  logic                              current_mapped;
  logic                              new_mapped;
  logic                              aw_take;
  logic                              w_take;

  // sort entry bursts ahead of the walk
  logic          [        SEQ_W-1:0] ahead_r;
  logic          [        SEQ_W-1:0] burst_left;
  logic          [              3:0] burst_len;
  logic                              burst_valid;
  logic                              burst_hold_r;
  logic                              burst_take;
  logic          [ENTRY_COUNT_W-1:0] burst_beats_r;
  logic                              entry_beat;
  logic                              entry_ready;
  logic                              entry_valid;
  logic                              entry_pop;
  logic          [     RECORD_W-1:0] entry_data;
  logic          [ENTRY_COUNT_W-1:0] entry_count;
  logic                              map_response;

  // newest map word written
  logic                              last_valid_r;
  logic          [   AXI_ADDR_W-1:0] last_word_r;
  logic          [   AXI_DATA_W-1:0] last_data_r;
  logic                              forward;
  logic                              map_clear;


  function automatic logic mapped(input entry_t entry);
    return entry != ENTRY_UNMAPPED && !entry.poison;
  endfunction

  assign current = word_r[{record_r.lba[MAP_WORD_ENTRIES_W-1:0], 5'd0}+:ENTRY_W];
  assign map_word = page_address(
      i_map_page
  ) + AXI_ADDR_W'({record_r.lba[30:MAP_WORD_ENTRIES_W], 4'h0});
  assign old_mapped = mapped(record_r.previous);
  assign current_mapped = mapped(current);
  assign new_mapped = mapped(record_r.desired);

  always_comb begin
    written = word_r;
    written[{record_r.lba[MAP_WORD_ENTRIES_W-1:0], 5'd0}+:ENTRY_W] = record_r.desired;
  end

  // Sort entries are read in aligned bursts of eight while the walk is away from its map read, so
  // a burst never crosses 4 KiB and every beat due to a burst comes back ahead of the map word.
  assign burst_left = i_count - ahead_r;
  assign burst_len = (burst_left > BURST_BEATS) ? 4'd8 : 4'(burst_left);
  assign burst_valid = burst_hold_r ||
      (state_r inside {REPLAY_NEXT, REPLAY_ENTRY, REPLAY_CHECK, REPLAY_CLEAR_OLD, REPLAY_APPLY,
      REPLAY_WRITE} && !error_r && burst_left != '0 &&
      5'(entry_count) + 5'(burst_beats_r) + 5'(burst_len) <= 5'(unsigned'(ENTRY_DEPTH)));
  assign burst_take = burst_valid && i_dram_ar_ready;
  assign entry_beat = i_dram_r_valid && burst_beats_r != '0;
  assign map_response = i_dram_r_valid && burst_beats_r == '0;
  assign entry_pop = entry_valid && ((state_r == REPLAY_ENTRY && !error_r) || state_r == REPLAY_DRAIN);

  dcf_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(entry_beat),
      .o_ready(entry_ready),
      .i_data (i_dram_r.data),
      .o_valid(entry_valid),
      .i_ready(entry_pop),
      .o_data (entry_data),
      .o_count(entry_count)
  );

  // The DRAM port does not order a read behind a write of the same client. A record whose map word
  // was written last takes it from the register, and any other map read waits until at most that
  // newest write is outstanding.
  assign forward   = last_valid_r && map_word == last_word_r;
  assign map_clear = pending_r <= PENDING_W'(1'b1);

  // sort entry bursts, then the map word that holds a record's LBA
  always_comb begin
    o_dram_ar = '0;
    o_dram_ar_valid = 1'b0;
    if (burst_valid) begin
      o_dram_ar_valid = 1'b1;
      o_dram_ar.addr  = page_address(i_sort_page) + AXI_ADDR_W'({ahead_r, 4'h0});
      o_dram_ar.len   = AXI_LEN_W'(burst_len - 1'b1);
    end else if (state_r == REPLAY_MAP) begin
      o_dram_ar_valid = !sent_r && !forward && map_clear;
      o_dram_ar.addr  = map_word;
    end
  end

  // old PPA first, then the PPA the map holds and the new one
  always_comb begin
    o_replay = '0;
    o_replay_valid = 1'b0;
    if (state_r == REPLAY_CLEAR_OLD) begin
      o_replay_valid = old_mapped;
      o_replay.clear = 1'b1;
      o_replay.clear_ppa = record_r.previous.ppa;
    end else if (state_r == REPLAY_APPLY) begin
      o_replay_valid = current_mapped || new_mapped;
      o_replay.clear = current_mapped;
      o_replay.clear_ppa = current.ppa;
      o_replay.set = new_mapped;
      o_replay.set_ppa = record_r.desired.ppa;
    end
  end

  assign o_dram_aw_valid = state_r == REPLAY_WRITE && !aw_sent_r;
  assign o_dram_aw = '{tag: '0, addr: map_word, len: '0};
  assign o_dram_w_valid = state_r == REPLAY_WRITE && !w_sent_r;
  assign o_dram_w = '{data: written, strb: '1, last: 1'b1};
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign w_take = o_dram_w_valid && i_dram_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REPLAY_IDLE;
      error_r <= 1'b0;
      index_r <= '0;
      expected_seq_r <= '0;
      sent_r <= 1'b0;
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
      pending_r <= '0;
      ahead_r <= '0;
      burst_beats_r <= '0;
      burst_hold_r <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      pending_r <= pending_r + PENDING_W'(aw_take) - PENDING_W'(i_dram_b_valid);
      burst_beats_r <= burst_beats_r + (burst_take ? ENTRY_COUNT_W'(burst_len) : '0) -
          ENTRY_COUNT_W'(entry_beat);
      burst_hold_r <= burst_valid && !i_dram_ar_ready;
      if (burst_take) begin
        ahead_r <= ahead_r + SEQ_W'(burst_len);
      end
      if (i_dram_b_valid && i_dram_b.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (o_dram_ar_valid && i_dram_ar_ready && !burst_valid) begin
        sent_r <= 1'b1;
      end
      if (i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end

      case (state_r)
        REPLAY_IDLE, REPLAY_DONE, REPLAY_FAIL: begin
          if (i_start) begin
            state_r <= REPLAY_NEXT;
            error_r <= 1'b0;
            index_r <= '0;
            ahead_r <= '0;
            last_valid_r <= 1'b0;
            expected_seq_r <= i_s0;
          end else if (state_r != REPLAY_IDLE) begin
            state_r <= REPLAY_IDLE;
          end
        end

        REPLAY_NEXT: begin
          sent_r  <= 1'b0;
          state_r <= (index_r == i_count || error_r) ? REPLAY_DRAIN : REPLAY_ENTRY;
        end

        REPLAY_ENTRY: begin
          if (error_r) begin
            state_r <= REPLAY_DRAIN;
          end else if (entry_valid) begin
            state_r <= REPLAY_CHECK;
          end
        end

        // a hole has the control bit set or the wrong sequence number
        REPLAY_CHECK: begin
          if (!record_r.control && record_r.seq == expected_seq_r) begin
            state_r <= REPLAY_MAP;
          end else begin
            state_r <= REPLAY_NEXT;
            index_r <= index_r + 1'b1;
            expected_seq_r <= expected_seq_r + 1'b1;
          end
        end

        REPLAY_MAP: begin
          if (forward || (sent_r && map_response)) begin
            sent_r <= 1'b0;
            state_r <= (map_response && i_dram_r.resp != AXI_RESP_OKAY) ? REPLAY_DRAIN :
                REPLAY_CLEAR_OLD;
          end
        end

        REPLAY_CLEAR_OLD: begin
          if (!o_replay_valid || i_replay_ready) begin
            state_r <= REPLAY_APPLY;
          end
        end

        REPLAY_APPLY: begin
          if (!o_replay_valid || i_replay_ready) begin
            last_valid_r <= 1'b1;
            state_r <= REPLAY_WRITE;
            aw_sent_r <= 1'b0;
            w_sent_r <= 1'b0;
          end
        end

        REPLAY_WRITE: begin
          if (aw_take) begin
            aw_sent_r <= 1'b1;
          end
          if (w_take) begin
            w_sent_r <= 1'b1;
          end
          if ((aw_sent_r || aw_take) && (w_sent_r || w_take)) begin
            state_r <= REPLAY_NEXT;
            index_r <= index_r + 1'b1;
            expected_seq_r <= expected_seq_r + 1'b1;
          end
        end

        // entries fetched ahead of an error are read out and dropped
        REPLAY_DRAIN: begin
          if (pending_r == '0 && !i_dram_b_valid && !burst_hold_r && burst_beats_r == '0 &&
              !entry_valid) begin
            state_r <= error_r ? REPLAY_FAIL : REPLAY_DONE;
          end
        end

        default: state_r <= REPLAY_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == REPLAY_ENTRY && entry_valid) begin
      record_r <= map_record_t'(entry_data);
    end
    if (state_r == REPLAY_MAP && forward) begin
      word_r <= last_data_r;
    end else if (state_r == REPLAY_MAP && map_response) begin
      word_r <= i_dram_r.data;
    end
    if (state_r == REPLAY_APPLY) begin
      last_word_r <= map_word;
      last_data_r <= written;
    end
  end

  assign o_done = state_r == REPLAY_DONE;
  assign o_fail = state_r == REPLAY_FAIL;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid && !i_replay_ready |=> o_replay_valid && $stable(
      o_replay
  ))
  else $error("replay operation withdrawn before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dram_r_valid |-> sent_r || burst_beats_r != '0)
  else $error("DRAM read data while no replay read is outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_beat |-> entry_ready)
  else $error("sort entry beat with no room in the entry buffer");
`endif

endmodule
