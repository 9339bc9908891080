module dcf_mount_scan
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_WLS    = MAX_WLS
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_start,
    input  logic           [      SEQ_W-1:0]                    i_s0,
    input  root_position_t [    STREAMS-1:0]                    i_streams,
    input  logic           [DRAM_PAGE_W-1:0]                    i_root_page,
    input  logic           [DRAM_PAGE_W-1:0]                    i_summary_page,
    input  logic           [DRAM_PAGE_W-1:0]                    i_tail_page,
    input  logic           [DRAM_PAGE_W-1:0]                    i_sort_page,
    input  logic           [DRAM_PAGE_W-1:0]                    i_sort_size,
    input  logic           [DRAM_PAGE_W-1:0]                    i_bad_block_page,
    input  logic           [DRAM_PAGE_W-1:0]                    i_retired_page,
    output logic           [RETIRED_COUNT_W-1:0]                o_retired_count,
    output logic                                                o_done,
    output logic                                                o_fail,
    output logic                                                o_summary_lost,
    output logic                                                o_repeated,
    output logic           [      SEQ_W-1:0]                    o_seq_resume,
    output logic           [      SEQ_W-1:0]                    o_replay_count,
    output logic           [    STREAMS-1:0][         SB_W-1:0] o_resume_sb,
    output logic           [    STREAMS-1:0][           WL_W:0] o_resume_written,
    output logic           [    STREAMS-1:0][MEMBER_MASK_W-1:0] o_resume_members,
    output logic           [    STREAMS-1:0][     MAX_DIES-1:0] o_resume_dropped,
    output logic           [    STREAMS-1:0][     MAX_DIES-1:0] o_resume_skipped,
    output logic           [    STREAMS-1:0]                    o_resume_torn,
    output logic                                                o_protect_valid,
    input  logic                                                i_protect_ready,
    output logic           [       SB_W-1:0]                    o_protect_sb,
    output logic                                                o_die_valid,
    input  logic                                                i_die_ready,
    output die_beat_t                                           o_die,
    input  logic           [   MAX_DIES-1:0]                    i_die_ready_bits,
    input  logic           [   MAX_DIES-1:0]                    i_die_open,
    input  logic                                                i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // reads run one at a time, so the result and last flag are enough
    input  die_status_t                                         i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                o_dram_ar_valid,
    input  logic                                                i_dram_ar_ready,
    output dram_cmd_t                                           o_dram_ar,
    input  logic                                                i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // reads come back in order on one id, so the tag carries nothing
    input  dram_rbeat_t                                         i_dram_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                o_dram_aw_valid,
    input  logic                                                i_dram_aw_ready,
    output dram_cmd_t                                           o_dram_aw,
    output logic                                                o_dram_w_valid,
    input  logic                                                i_dram_w_ready,
    output dram_wbeat_t                                         o_dram_w,
    input  logic                                                i_dram_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every write uses one id, so only the response matters
    input  dram_bresp_t                                         i_dram_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [MAX_DIES-1:0] PRESENT = MAX_DIES'((65'd1 << NUM_DIES) - 1);
  localparam logic [MAX_PLANES-1:0] PLANES = MAX_PLANES'((1 << NUM_PLANES) - 1);
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [LEVEL_W-1:0] UPPER = LEVEL_W'(2);
  localparam int CLEAR_BEATS = 16;
  localparam int ENTRY_BYTES_W = 4;
  localparam int SORT_INDEX_W = DRAM_PAGE_W + 8;
  localparam int PENDING_W = 8;
  localparam int BAD_INDEX_W = SB_W + DIE_W + PLANE_W;
  localparam int RECORD_DEPTH = 16;
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam logic [7:0] BURST_BEATS = 8'd8;
  localparam int POSITION_W = $clog2(RESUME_POSITIONS + 1);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(RESUME_POSITIONS - 1);

  // A sort entry with only the control bit set never matches its index, so cleared entries read as
  // holes whatever S0 is.
  localparam logic [RECORD_W-1:0] HOLE = RECORD_W'(1'b1) << 95;

  typedef enum logic [5:0] {
    SCAN_IDLE,
    SCAN_CLEAR_ADDRESS,
    SCAN_CLEAR_DATA,
    SCAN_STREAM,
    SCAN_SB_START,
    SCAN_WL_START,
    SCAN_DIE,
    SCAN_READ,
    SCAN_READ_WAIT,
    SCAN_SUMMARY,
    SCAN_HEADER,
    SCAN_RECORD,
    SCAN_RECORD_TAKE,
    SCAN_LIST_READ,
    SCAN_RETIRE_READ,
    SCAN_RETIRE_WRITE,
    SCAN_SORT_READ,
    SCAN_SCATTER,
    SCAN_SUMMARY_NEXT,
    SCAN_DECIDE,
    SCAN_DIE_NEXT,
    SCAN_TAIL_TABLE,
    SCAN_TAIL_DIE,
    SCAN_TAIL_CHECKED,
    SCAN_BELOW_CHECKED,
    SCAN_TAIL_RELEASE,
    SCAN_FULL_START,
    SCAN_FULL_PAGE,
    SCAN_TAIL_NEXT,
    SCAN_SB_END,
    SCAN_RESUME_READ,
    SCAN_RESUME_TAKE,
    SCAN_STREAM_END,
    SCAN_PAD_START,
    SCAN_PAD_FIRST,
    SCAN_PAD_CHECKED,
    SCAN_DRAIN,
    SCAN_DONE,
    SCAN_FAIL
  } scan_state_e;

  // what a summary read is for
  typedef enum logic [1:0] {
    PASS_FIRST,
    PASS_RELEASE
  } pass_e;

  scan_state_e                          state_r;
  scan_state_e                          after_read_r;
  scan_state_e                          after_full_r;
  pass_e                                pass_r;
  logic                                 control_pass_r;
  logic                                 error_r;
  logic                                 repeated_r;

  // sort area clear
  logic            [  SORT_INDEX_W-1:0] clear_left_r;
  logic            [    AXI_ADDR_W-1:0] clear_addr_r;
  logic            [               4:0] clear_beat_r;

  // chain position
  logic            [      STREAM_W-1:0] stream_r;
  logic            [          SB_W-1:0] sb_r;
  logic            [ MEMBER_MASK_W-1:0] members_r;
  logic            [      MAX_DIES-1:0] member_dies_r;
  logic            [          WL_W-1:0] start_wl_r;
  logic            [          WL_W-1:0] wl_r;
  logic            [         DIE_W-1:0] die_r;
  logic                                 nonerased_r;
  logic            [            WL_W:0] written_r;
  logic            [    MAX_PLANES-1:0] die_planes;
  logic            [           DIE_W:0] first_die;
  logic            [           DIE_W:0] next_die;

  // resume positions of the mounted root, and the superblocks scanned in this pass
  logic            [    POSITION_W-1:0] position_r;
  logic            [               1:0] position_beat_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the die and reserved bits of a resume position are not needed to scan
  position_entry_t                      position_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [               7:0] position_index;
  logic            [       MAX_SBS-1:0] visited_r;

  // successor from OPEN records
  logic            [          SB_W-1:0] successor_sb_r;
  logic            [ MEMBER_MASK_W-1:0] successor_members_r;
  logic            [               3:0] successor_chunks_r;

  // tail outcome of each die
  logic            [      MAX_DIES-1:0] dropped_r;
  logic            [      MAX_DIES-1:0] skipped_r;

  // held word line of each die
  logic            [      MAX_DIES-1:0] held_valid_r;
  logic            [          WL_W-1:0] held_wl_r            [MAX_DIES];

  // tail word line of each die and the programmed one below it
  logic            [      MAX_DIES-1:0] tail_valid_r;
  logic            [      MAX_DIES-1:0] tail_lost_r;
  logic            [          WL_W-1:0] tail_wl_r            [MAX_DIES];
  logic            [      MAX_DIES-1:0] below_valid_r;
  logic            [          WL_W-1:0] below_wl_r           [MAX_DIES];
  logic                                 tail_seen;
  logic                                 header_match;

  // die read in progress
  logic            [          WL_W-1:0] read_wl_r;
  logic            [       PLANE_W-1:0] plane_r;
  logic            [       LEVEL_W-1:0] level_r;
  logic            [        SLOT_W-1:0] slot_r;
  logic            [SLOTS_PER_PAGE-1:0] read_slots_r;
  logic            [    AXI_ADDR_W-1:0] read_addr_r;
  logic                                 read_ok_r;
  logic                                 read_erased_r;
  logic                                 read_some_ok_r;
  logic                                 read_some_erased_r;
  logic                                 die_issue;

  // full read of a word line
  logic                                 full_whole_r;
  logic                                 full_erased_r;

  // summary being read
  /* verilator lint_off UNUSEDSIGNAL */
  // stream and first sequence are not needed to scan
  summary_header_t                      header_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [               5:0] summary_index_r;
  logic            [               5:0] summaries_r;
  logic                                 pad_drop_r;
  logic            [               7:0] record_r;
  logic            [      RECORD_W-1:0] entry_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sequence and control flag decide, the record is copied whole
  map_record_t                          map_entry;
  map_record_t                          sort_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // the sequence of a control record is ignored
  control_record_t                      control_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 lost_r;

  // sequence bounds
  logic            [         SEQ_W-1:0] index;
  logic                                 seen_r;
  logic            [         SEQ_W-1:0] top_index_r;
  logic            [         SEQ_W-1:0] replay_count_r;
  logic            [  SORT_INDEX_W-1:0] sort_entries;

  // retire marks
  logic            [   BAD_INDEX_W-1:0] retire_index;
  logic            [   BAD_INDEX_W-1:0] retired_index;
  retired_pad_t                         retired_entry;
  logic                                 retired_match;
  logic            [RETIRED_COUNT_W-1:0] retired_count_r;
  logic            [    AXI_ADDR_W-1:0] retire_word_r;
  logic            [               6:0] retire_bit_r;
  logic            [    MAX_PLANES-1:0] retire_planes_r;
  logic                                 remark_r;
  logic                                 after_release_tail_r;

  // tail check
  logic            [ MEMBER_MASK_W-1:0] bad_r;
  logic                                 table_high_r;
  logic                                 die_bad;

  // pad check of the superblock where a stream resumes
  logic                                 resume_found_r;
  logic            [            WL_W:0] pad_next;
  logic                                 pad_room;

  // record bursts ahead of the record being taken
  logic            [               7:0] ahead_r;
  logic            [               7:0] burst_left;
  logic            [               7:0] burst_len;
  logic                                 burst_valid;
  logic                                 burst_hold_r;
  logic                                 burst_take;
  logic            [RECORD_COUNT_W-1:0] burst_beats_r;
  logic                                 record_beat;
  logic                                 record_ready;
  logic                                 record_valid;
  logic                                 record_pop;
  logic            [      RECORD_W-1:0] record_data;
  logic            [RECORD_COUNT_W-1:0] record_count;
  logic                                 response;
  logic                                 read_error;
  logic                                 write_clear;
  logic                                 sort_clear;
  logic            [         SEQ_W-1:0] scatter_index_r;

  // DRAM accesses
  logic                                 fetch_valid;
  logic            [    AXI_ADDR_W-1:0] fetch_addr;
  logic            [     AXI_LEN_W-1:0] fetch_len;
  logic                                 fetch_sent_r;
  logic                                 ar_take;
  logic                                 store_valid;
  logic            [    AXI_ADDR_W-1:0] store_addr;
  logic            [      RECORD_W-1:0] store_data;
  logic                                 aw_sent_r;
  logic                                 w_sent_r;
  logic            [     PENDING_W-1:0] pending_r;
  logic                                 aw_take;
  logic                                 w_take;
  logic            [     PENDING_W-1:0] issued;

  assign map_entry = map_record_t'(entry_r);
  assign sort_entry = map_record_t'(i_dram_r.data);
  assign control_entry = control_record_t'(entry_r);
  assign index = map_entry.seq - i_s0;
  assign retire_index = {control_entry.sb, control_entry.die, PLANE_W'(0)};
  assign retired_entry = retired_pad_t'(i_dram_r.data);
  assign retired_index = {retired_entry.fail.dwl.sb, retired_entry.fail.dwl.die, PLANE_W'(0)};
  assign retired_match = retired_entry.magic == RETIRED_MAGIC && retired_entry.s0 == i_s0 &&
      retired_entry.reserved == '0;
  assign sort_entries = {i_sort_size, 8'h00};
  assign position_index = 8'(unsigned'(ROOT_RESUME_ENTRY)) + 8'({stream_r, 4'h0}) + 8'({stream_r, 3'h0}) +
      8'({position_r, 1'b0}) + 8'(position_r);

  assign die_planes = members_r[{die_r, 2'b00}+:MAX_PLANES] & PLANES;
  assign die_bad = (bad_r[{die_r, 2'b00}+:MAX_PLANES] & die_planes) != '0;
  assign pad_next = o_resume_written[stream_r] + (WL_W + 1)'(2'd2);
  assign pad_room = pad_next <= (WL_W + 1)'(unsigned'(NUM_WLS - 2));

  // the primary summary of a word line that does not read erased
  assign header_match = header_r.magic == SUMMARY_MAGIC && header_r.sb == sb_r &&
      header_r.wl == read_wl_r && header_r.die == die_r && header_r.summary_index == summary_index_r;
  assign tail_seen = pass_r == PASS_FIRST && summary_index_r == '0 &&
      ((state_r == SCAN_SUMMARY && !read_ok_r && !read_erased_r) || state_r == SCAN_HEADER);
  assign first_die = die_from(member_dies_r, '0);
  assign next_die = die_from(member_dies_r, (DIE_W + 1)'(die_r) + 1'b1);

  // die reads, one at a time
  always_comb begin
    o_die = '0;
    o_die.die = die_r;
    o_die.first = 1'b1;
    o_die.last = 1'b1;
    o_die.data = read_header(
      die_r,
      '0,
      MAX_PLANES'(1'b1) << plane_r,
      sb_r,
      wl_page(
        read_wl_r, level_r
      ),
      read_slots_r,
      read_addr_r
    );
  end

  assign o_die_valid = state_r == SCAN_READ && i_die_ready_bits[die_r] && !i_die_open[die_r];
  assign die_issue   = o_die_valid && i_die_ready;

  // The DRAM port does not order a read behind a write of the same client, so a read that may
  // meet an outstanding write waits for its response. Only the newest write can still be
  // outstanding when one is counted, and a sort entry read passes it unless it wrote that entry.
  assign write_clear = pending_r == '0;
  assign sort_clear  = write_clear || (pending_r == PENDING_W'(1'b1) && index != scatter_index_r);

  // DRAM reads of headers, records and the bad-block table
  always_comb begin
    fetch_valid = 1'b0;
    fetch_addr  = page_address(i_summary_page);
    fetch_len   = '0;
    if (state_r == SCAN_SUMMARY) begin
      fetch_valid = read_ok_r;
    end else if (state_r == SCAN_LIST_READ) begin
      fetch_valid = write_clear && retired_count_r != RETIRED_COUNT_W'(unsigned'(RETIRED_ENTRIES));
      fetch_addr  = page_address(i_retired_page) + (AXI_ADDR_W'(retired_count_r) << ENTRY_BYTES_W);
    end else if (state_r == SCAN_RETIRE_READ) begin
      fetch_valid = write_clear;
      fetch_addr  = page_address(i_bad_block_page) + retire_word_r;
    end else if (state_r == SCAN_SORT_READ) begin
      fetch_valid = sort_clear;
      fetch_addr  = page_address(i_sort_page) + AXI_ADDR_W'({index, 4'h0});
    end else if (state_r == SCAN_TAIL_TABLE) begin
      fetch_valid = write_clear;
      fetch_addr  = page_address(i_bad_block_page) + AXI_ADDR_W'({sb_r, 5'b00000});
      fetch_len   = AXI_LEN_W'(1);
    end else if (state_r == SCAN_RESUME_READ) begin
      fetch_valid = 1'b1;
      fetch_addr  = page_address(i_root_page) + (AXI_ADDR_W'(position_index) << ENTRY_BYTES_W);
      fetch_len   = AXI_LEN_W'(2);
    end
  end

  // Record bursts are issued only while no other read can be, and their beats come back ahead of any
  // later read on the same id, so a beat belongs to a burst while burst beats are still due.
  assign burst_left = header_r.records - ahead_r;
  assign burst_len = (burst_left > BURST_BEATS) ? BURST_BEATS : burst_left;
  assign burst_valid = burst_hold_r ||
      ((state_r == SCAN_RECORD || state_r == SCAN_RECORD_TAKE) && burst_left != '0 &&
      8'(record_count) + 8'(burst_beats_r) + burst_len <= 8'(unsigned'(RECORD_DEPTH)));
  assign record_beat = i_dram_r_valid && burst_beats_r != '0;
  assign response = i_dram_r_valid && burst_beats_r == '0;
  assign read_error = i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY;

  always_comb begin
    o_dram_ar_valid = fetch_valid && !fetch_sent_r;
    o_dram_ar = '{tag: '0, addr: fetch_addr, len: fetch_len};
    if (burst_valid) begin
      o_dram_ar_valid = 1'b1;
      o_dram_ar.addr = page_address(i_summary_page);
      o_dram_ar.addr[ENTRY_BYTES_W+:8] = ahead_r + 1'b1;
      o_dram_ar.len = AXI_LEN_W'(burst_len - 1'b1);
    end
  end
  assign ar_take = o_dram_ar_valid && i_dram_ar_ready && !burst_valid;
  assign burst_take = burst_valid && i_dram_ar_ready;

  // records fetched ahead of an error are dropped
  assign record_pop = record_valid && ((state_r == SCAN_RECORD && !error_r &&
      record_r != header_r.records) || state_r == SCAN_DRAIN);

  dcf_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(record_beat),
      .o_ready(record_ready),
      .i_data (i_dram_r.data),
      .o_valid(record_valid),
      .i_ready(record_pop),
      .o_data (record_data),
      .o_count(record_count)
  );

  // DRAM writes of sort entries, retire marks and the clear
  always_comb begin
    store_valid = 1'b0;
    store_addr  = '0;
    store_data  = '0;
    if (state_r == SCAN_RETIRE_WRITE) begin
      store_valid = 1'b1;
      store_addr  = page_address(i_bad_block_page) + retire_word_r;
      store_data  = entry_r;
    end else if (state_r == SCAN_SCATTER) begin
      store_valid = 1'b1;
      store_addr  = page_address(i_sort_page) + AXI_ADDR_W'({index, 4'h0});
      store_data  = entry_r;
    end
  end

  assign o_dram_aw_valid = (store_valid && !aw_sent_r) ||
      (state_r == SCAN_CLEAR_ADDRESS && clear_left_r != '0);
  always_comb begin
    o_dram_aw = '{tag: '0, addr: store_addr, len: '0};
    if (state_r == SCAN_CLEAR_ADDRESS) begin
      o_dram_aw.addr = clear_addr_r;
      o_dram_aw.len  = AXI_LEN_W'(CLEAR_BEATS - 1);
    end
  end
  assign o_dram_w_valid = (store_valid && !w_sent_r) || state_r == SCAN_CLEAR_DATA;
  always_comb begin
    o_dram_w = '{data: store_data, strb: '1, last: 1'b1};
    if (state_r == SCAN_CLEAR_DATA) begin
      o_dram_w.data = HOLE;
      o_dram_w.last = clear_beat_r == 5'(unsigned'(CLEAR_BEATS - 1));
    end
  end
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign w_take  = o_dram_w_valid && i_dram_w_ready;
  assign issued  = PENDING_W'(aw_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SCAN_IDLE;
      after_read_r <= SCAN_IDLE;
      after_full_r <= SCAN_IDLE;
      pass_r <= PASS_FIRST;
      control_pass_r <= 1'b0;
      error_r <= 1'b0;
      repeated_r <= 1'b0;
      clear_left_r <= '0;
      clear_addr_r <= '0;
      clear_beat_r <= '0;
      stream_r <= '0;
      sb_r <= '0;
      start_wl_r <= '0;
      wl_r <= '0;
      die_r <= '0;
      nonerased_r <= 1'b0;
      written_r <= '0;
      successor_sb_r <= '0;
      successor_chunks_r <= '0;
      position_r <= '0;
      position_beat_r <= '0;
      visited_r <= '0;
      held_valid_r <= '0;
      tail_valid_r <= '0;
      tail_lost_r <= '0;
      below_valid_r <= '0;
      dropped_r <= '0;
      skipped_r <= '0;
      o_resume_dropped <= '0;
      o_resume_skipped <= '0;
      o_resume_torn <= '0;
      resume_found_r <= 1'b0;
      read_wl_r <= '0;
      plane_r <= '0;
      level_r <= '0;
      slot_r <= '0;
      read_slots_r <= '0;
      read_addr_r <= '0;
      read_ok_r <= 1'b0;
      read_erased_r <= 1'b0;
      read_some_ok_r <= 1'b0;
      read_some_erased_r <= 1'b0;
      full_whole_r <= 1'b0;
      full_erased_r <= 1'b0;
      summary_index_r <= '0;
      summaries_r <= '0;
      pad_drop_r <= 1'b0;
      record_r <= '0;
      lost_r <= 1'b0;
      seen_r <= 1'b0;
      top_index_r <= '0;
      table_high_r <= 1'b0;
      fetch_sent_r <= 1'b0;
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
      pending_r <= '0;
      ahead_r <= '0;
      burst_beats_r <= '0;
      burst_hold_r <= 1'b0;
      scatter_index_r <= '0;
      retire_word_r <= '0;
      retire_bit_r <= '0;
      retire_planes_r <= '0;
      remark_r <= 1'b0;
      retired_count_r <= '0;
      after_release_tail_r <= 1'b0;
      o_resume_sb <= '0;
      o_resume_written <= '0;
    end else begin
      lost_r <= 1'b0;
      pending_r <= pending_r + issued - PENDING_W'(i_dram_b_valid);
      burst_beats_r <= burst_beats_r + (burst_take ? RECORD_COUNT_W'(burst_len) : '0) -
          RECORD_COUNT_W'(record_beat);
      burst_hold_r <= burst_valid && !i_dram_ar_ready;
      if (burst_take) begin
        ahead_r <= ahead_r + burst_len;
      end
      if ((i_dram_b_valid && i_dram_b.resp != AXI_RESP_OKAY) || read_error) begin
        error_r <= 1'b1;
      end
      if (ar_take) begin
        fetch_sent_r <= 1'b1;
      end
      if (store_valid && aw_take) begin
        aw_sent_r <= 1'b1;
      end
      if (store_valid && w_take) begin
        w_sent_r <= 1'b1;
      end

      if (tail_seen) begin
        nonerased_r <= 1'b1;
        written_r <= (written_r == '1 || written_r < (WL_W + 1)'(wl_r)) ? (WL_W + 1)'(wl_r) : written_r;
        tail_valid_r[die_r] <= 1'b1;
        tail_lost_r[die_r] <= state_r == SCAN_SUMMARY || !header_match;
        tail_wl_r[die_r] <= wl_r;
        below_valid_r[die_r] <= tail_valid_r[die_r];
        below_wl_r[die_r] <= tail_wl_r[die_r];
      end

      case (state_r)
        SCAN_IDLE, SCAN_DONE, SCAN_FAIL: begin
          if (i_start) begin
            state_r <= SCAN_CLEAR_ADDRESS;
            control_pass_r <= 1'b1;
            error_r <= 1'b0;
            repeated_r <= 1'b0;
            clear_left_r <= sort_entries;
            clear_addr_r <= page_address(i_sort_page);
            stream_r <= '0;
            visited_r <= '0;
            seen_r <= 1'b0;
            top_index_r <= '0;
            o_resume_torn <= '0;
            resume_found_r <= 1'b0;
          end else if (state_r != SCAN_IDLE) begin
            state_r <= SCAN_IDLE;
          end
        end

        // every sort entry starts as a hole
        SCAN_CLEAR_ADDRESS: begin
          clear_beat_r <= '0;
          retired_count_r <= '0;
          if (clear_left_r == '0 && pending_r == '0) begin
            state_r <= SCAN_LIST_READ;
          end else if (aw_take) begin
            state_r <= SCAN_CLEAR_DATA;
          end
        end

        SCAN_CLEAR_DATA: begin
          if (w_take) begin
            clear_beat_r <= clear_beat_r + 1'b1;
            if (o_dram_w.last) begin
              state_r <= SCAN_CLEAR_ADDRESS;
              clear_left_r <= clear_left_r - SORT_INDEX_W'(unsigned'(CLEAR_BEATS));
              clear_addr_r <= clear_addr_r + AXI_ADDR_W'(unsigned'(CLEAR_BEATS * 16));
            end
          end
        end

        // Each stream's chains are scanned once for control records and once in full, first the one
        // from the root's position, then one from each resume position that no earlier chain reached.
        SCAN_STREAM: begin
          position_r <= '0;
          position_beat_r <= '0;
          if (int'(stream_r) == STREAMS && control_pass_r) begin
            control_pass_r <= 1'b0;
            stream_r <= '0;
            visited_r <= '0;
          end else if (int'(stream_r) == STREAMS) begin
            state_r <= SCAN_DRAIN;
          end else if (!i_streams[stream_r].valid) begin
            state_r <= SCAN_RESUME_READ;
          end else begin
            state_r <= SCAN_SB_START;
            sb_r <= i_streams[stream_r].sb;
            members_r <= i_streams[stream_r].members;
            start_wl_r <= i_streams[stream_r].wl;
          end
        end

        SCAN_SB_START: begin
          state_r <= SCAN_WL_START;
          wl_r <= start_wl_r;
          held_valid_r <= '0;
          tail_valid_r <= '0;
          below_valid_r <= '0;
          dropped_r <= '0;
          skipped_r <= '0;
          successor_chunks_r <= '0;
          written_r <= (WL_W + 1)'(start_wl_r) - 1'b1;
        end

        SCAN_WL_START: begin
          nonerased_r <= 1'b0;
          die_r <= first_die[DIE_W-1:0];
          if (!first_die[DIE_W]) begin
            state_r <= SCAN_DIE;
          end else begin
            state_r <= control_pass_r ? SCAN_SB_END : SCAN_TAIL_TABLE;
          end
        end

        // primary summary: highest member plane, upper page, slot 3
        SCAN_DIE: begin
          pass_r <= PASS_FIRST;
          read_wl_r <= wl_r;
          summary_index_r <= '0;
          summaries_r <= 6'd1;
          pad_drop_r <= 1'b0;
          plane_r <= highest_plane(die_planes);
          level_r <= UPPER;
          slot_r <= 2'd3;
          read_slots_r <= 4'b1000;
          read_addr_r <= page_address(i_summary_page);
          after_read_r <= SCAN_SUMMARY;
          state_r <= SCAN_READ;
        end

        SCAN_READ: begin
          read_ok_r <= 1'b1;
          read_erased_r <= 1'b1;
          read_some_ok_r <= 1'b0;
          read_some_erased_r <= 1'b0;
          if (die_issue) begin
            state_r <= SCAN_READ_WAIT;
          end
        end

        SCAN_READ_WAIT: begin
          if (i_status_valid) begin
            if (i_status.result != DIE_OK) begin
              read_ok_r <= 1'b0;
            end
            if (i_status.result != DIE_ERASED) begin
              read_erased_r <= 1'b0;
            end
            if (i_status.result == DIE_OK) begin
              read_some_ok_r <= 1'b1;
            end
            if (i_status.result == DIE_ERASED) begin
              read_some_erased_r <= 1'b1;
            end
            if (i_status.last) begin
              state_r <= after_read_r;
            end
          end
        end

        // a summary slot has been read into the working page
        SCAN_SUMMARY: begin
          if (!read_ok_r) begin
            if (read_erased_r && summary_index_r == '0) begin
              state_r <= (pass_r == PASS_FIRST) ? SCAN_DIE_NEXT : SCAN_SUMMARY_NEXT;
            end else begin
              lost_r <= pass_r == PASS_FIRST && !control_pass_r;
              state_r <= (summary_index_r == '0 && pass_r == PASS_FIRST) ? SCAN_DIE_NEXT :
                  SCAN_SUMMARY_NEXT;
            end
          end else if (response) begin
            fetch_sent_r <= 1'b0;
            state_r <= read_error ? SCAN_DRAIN : SCAN_HEADER;
          end
        end

        SCAN_HEADER: begin
          record_r <= '0;
          ahead_r  <= '0;
          if (!header_match) begin
            lost_r <= pass_r == PASS_FIRST && !control_pass_r;
            state_r <= (summary_index_r == '0 && pass_r == PASS_FIRST) ? SCAN_DIE_NEXT :
                SCAN_SUMMARY_NEXT;
          end else begin
            state_r <= SCAN_RECORD;
            if (summary_index_r == '0) begin
              summaries_r <= header_r.summaries;
              pad_drop_r  <= header_r.mount_pad && header_r.previous_dropped;
            end
          end
        end

        SCAN_RECORD: begin
          if (error_r) begin
            state_r <= SCAN_DRAIN;
          end else if (record_r == header_r.records) begin
            state_r <= SCAN_SUMMARY_NEXT;
          end else if (record_valid) begin
            state_r <= SCAN_RECORD_TAKE;
          end
        end

        // act on one record
        SCAN_RECORD_TAKE: begin
          record_r <= record_r + 1'b1;
          state_r  <= SCAN_RECORD;
          if (!map_entry.control) begin
            if (pass_r == PASS_FIRST && index[SEQ_W-1] == 1'b0 &&
                (!seen_r || index > top_index_r)) begin
              seen_r <= 1'b1;
              top_index_r <= index;
            end
            if (pass_r == PASS_RELEASE && index < SEQ_W'(sort_entries)) begin
              state_r <= SCAN_SORT_READ;
            end
          end else if (pass_r == PASS_FIRST) begin
            if (control_entry.kind == CONTROL_OPEN && control_entry.stream == stream_r) begin
              if (successor_chunks_r == '0 || control_entry.sb != successor_sb_r) begin
                successor_chunks_r <= 4'b0001 << control_entry.chunk;
              end else begin
                successor_chunks_r <= successor_chunks_r | (4'b0001 << control_entry.chunk);
              end
              successor_sb_r <= control_entry.sb;
              successor_members_r[{control_entry.chunk, 6'd0}+:64] <= control_entry.payload;
            end else if (control_entry.kind == CONTROL_RETIRE && control_pass_r) begin
              state_r <= SCAN_RETIRE_READ;
              retire_word_r <= AXI_ADDR_W'(retire_index[BAD_INDEX_W-1:7]) << ENTRY_BYTES_W;
              retire_bit_r <= retire_index[6:0];
              retire_planes_r <= MAX_PLANES'(1'b1) << control_entry.plane;
            end
          end
        end

        // The load has put back the checkpoint's bad-block table, so the blocks of mount pads that
        // failed under this checkpoint are marked bad again from the list before the first pass.
        SCAN_LIST_READ: begin
          if (retired_count_r == RETIRED_COUNT_W'(unsigned'(RETIRED_ENTRIES))) begin
            state_r <= SCAN_STREAM;
          end else if (fetch_sent_r && response) begin
            fetch_sent_r <= 1'b0;
            if (read_error) begin
              state_r <= SCAN_DRAIN;
            end else if (retired_match) begin
              state_r <= SCAN_RETIRE_READ;
              remark_r <= 1'b1;
              retired_count_r <= retired_count_r + 1'b1;
              retire_word_r <= AXI_ADDR_W'(retired_index[BAD_INDEX_W-1:7]) << ENTRY_BYTES_W;
              retire_bit_r <= retired_index[6:0];
              retire_planes_r <= retired_entry.fail.planes & PLANES;
            end else begin
              state_r <= SCAN_STREAM;
            end
          end
        end

        // RETIRE sets the block's bit in the bad-block table
        SCAN_RETIRE_READ: begin
          if (fetch_sent_r && response) begin
            fetch_sent_r <= 1'b0;
            aw_sent_r <= 1'b0;
            w_sent_r <= 1'b0;
            state_r <= read_error ? SCAN_DRAIN : SCAN_RETIRE_WRITE;
          end
        end

        // a released record must find its sort entry still a hole
        SCAN_SORT_READ: begin
          if (fetch_sent_r && response) begin
            fetch_sent_r <= 1'b0;
            aw_sent_r <= 1'b0;
            w_sent_r <= 1'b0;
            if (read_error) begin
              state_r <= SCAN_DRAIN;
            end else if (!sort_entry.control && sort_entry.seq == map_entry.seq) begin
              repeated_r <= 1'b1;
              error_r <= 1'b1;
              state_r <= SCAN_RECORD;
            end else begin
              state_r <= SCAN_SCATTER;
              scatter_index_r <= index;
            end
          end
        end

        SCAN_RETIRE_WRITE, SCAN_SCATTER: begin
          if ((aw_sent_r || aw_take) && (w_sent_r || w_take)) begin
            aw_sent_r <= 1'b0;
            w_sent_r  <= 1'b0;
            remark_r  <= 1'b0;
            state_r   <= remark_r ? SCAN_LIST_READ : SCAN_RECORD;
          end
        end

        // the next summary slot sits at the next lower member position
        SCAN_SUMMARY_NEXT: begin
          summary_index_r <= summary_index_r + 1'b1;
          if (summary_index_r + 1'b1 < summaries_r) begin
            state_r <= SCAN_READ;
            after_read_r <= SCAN_SUMMARY;
            if (slot_r != '0) begin
              slot_r <= slot_r - 1'b1;
              read_slots_r <= read_slots_r >> 1;
            end else if (level_r != '0) begin
              level_r <= level_r - 1'b1;
              slot_r <= 2'd3;
              read_slots_r <= 4'b1000;
            end else begin
              plane_r <= plane_below(die_planes, plane_r);
              level_r <= UPPER;
              slot_r <= 2'd3;
              read_slots_r <= 4'b1000;
            end
          end else if (pass_r == PASS_FIRST) begin
            state_r <= SCAN_DECIDE;
          end else if (pass_r == PASS_RELEASE && after_release_tail_r) begin
            state_r <= SCAN_TAIL_NEXT;
          end else begin
            held_wl_r[die_r] <= wl_r;
            state_r <= SCAN_DIE_NEXT;
          end
        end

        // this word line is held, and the one held before is released or dropped
        SCAN_DECIDE: begin
          held_valid_r[die_r] <= 1'b1;
          if (held_valid_r[die_r] && !pad_drop_r && !control_pass_r) begin
            pass_r <= PASS_RELEASE;
            after_release_tail_r <= 1'b0;
            read_wl_r <= held_wl_r[die_r];
            summary_index_r <= '0;
            summaries_r <= 6'd1;
            plane_r <= highest_plane(die_planes);
            level_r <= UPPER;
            slot_r <= 2'd3;
            read_slots_r <= 4'b1000;
            after_read_r <= SCAN_SUMMARY;
            state_r <= SCAN_READ;
          end else begin
            held_wl_r[die_r] <= wl_r;
            state_r <= SCAN_DIE_NEXT;
          end
        end

        SCAN_DIE_NEXT: begin
          if (!next_die[DIE_W]) begin
            die_r   <= next_die[DIE_W-1:0];
            state_r <= SCAN_DIE;
          end else if (!nonerased_r || wl_r == LAST_WL) begin
            state_r <= control_pass_r ? SCAN_SB_END : SCAN_TAIL_TABLE;
            table_high_r <= 1'b0;
          end else begin
            wl_r <= wl_r + 1'b1;
            state_r <= SCAN_WL_START;
          end
        end

        // tail check of every held word line
        SCAN_TAIL_TABLE: begin
          if (fetch_sent_r && response) begin
            table_high_r <= 1'b1;
            if (i_dram_r.last) begin
              fetch_sent_r <= 1'b0;
              die_r <= first_die[DIE_W-1:0];
              state_r <= (error_r || read_error) ? SCAN_DRAIN : SCAN_TAIL_DIE;
            end
          end
        end

        SCAN_TAIL_DIE: begin
          skipped_r[die_r] <= die_bad;
          if (!tail_valid_r[die_r]) begin
            state_r <= SCAN_TAIL_NEXT;
          end else begin
            read_wl_r <= tail_wl_r[die_r];
            after_full_r <= SCAN_TAIL_CHECKED;
            state_r <= SCAN_FULL_START;
          end
        end

        // A retired die's tail is dropped even when it reads whole, because its records were journaled
        // again elsewhere. A tail whose summary is lost checks the word line below it instead.
        SCAN_TAIL_CHECKED: begin
          if (tail_lost_r[die_r] && below_valid_r[die_r]) begin
            read_wl_r <= below_wl_r[die_r];
            after_full_r <= SCAN_BELOW_CHECKED;
            state_r <= SCAN_FULL_START;
          end else if (tail_lost_r[die_r]) begin
            state_r <= SCAN_TAIL_NEXT;
          end else if (!full_whole_r || die_bad) begin
            dropped_r[die_r] <= 1'b1;
            state_r <= SCAN_TAIL_NEXT;
          end else begin
            state_r <= SCAN_TAIL_RELEASE;
          end
        end

        SCAN_BELOW_CHECKED: begin
          if (!held_valid_r[die_r]) begin
            state_r <= SCAN_TAIL_NEXT;
          end else if (held_wl_r[die_r] == below_wl_r[die_r] && !full_whole_r) begin
            dropped_r[die_r] <= 1'b1;
            state_r <= SCAN_TAIL_NEXT;
          end else begin
            state_r <= SCAN_TAIL_RELEASE;
          end
        end

        SCAN_TAIL_RELEASE: begin
          pass_r <= PASS_RELEASE;
          after_release_tail_r <= 1'b1;
          read_wl_r <= held_wl_r[die_r];
          summary_index_r <= '0;
          summaries_r <= 6'd1;
          plane_r <= highest_plane(die_planes);
          level_r <= UPPER;
          slot_r <= 2'd3;
          read_slots_r <= 4'b1000;
          read_addr_r <= page_address(i_summary_page);
          after_read_r <= SCAN_SUMMARY;
          state_r <= SCAN_READ;
        end

        // full read of a word line, every member plane and level
        SCAN_FULL_START: begin
          plane_r <= lowest_plane(die_planes);
          level_r <= '0;
          read_slots_r <= '1;
          read_addr_r <= page_address(i_tail_page);
          full_whole_r <= 1'b1;
          full_erased_r <= 1'b1;
          after_read_r <= SCAN_FULL_PAGE;
          state_r <= SCAN_READ;
        end

        // A cut leaves each page of a torn program wholly uncorrectable or erased, so a page with an
        // uncorrectable slot beside good ones was programmed and its bad slot is a media error.
        SCAN_FULL_PAGE: begin
          full_whole_r  <= full_whole_r && read_some_ok_r && !read_some_erased_r;
          full_erased_r <= full_erased_r && read_erased_r;
          if (level_r != UPPER) begin
            level_r <= level_r + 1'b1;
            state_r <= SCAN_READ;
          end else if (plane_after(die_planes, plane_r) != plane_r) begin
            plane_r <= plane_after(die_planes, plane_r);
            level_r <= '0;
            state_r <= SCAN_READ;
          end else begin
            state_r <= after_full_r;
          end
        end

        SCAN_TAIL_NEXT: begin
          if (!next_die[DIE_W]) begin
            die_r   <= next_die[DIE_W-1:0];
            state_r <= SCAN_TAIL_DIE;
          end else begin
            state_r <= SCAN_SB_END;
          end
        end

        // protect the superblock, then follow the successor or end the chain
        SCAN_SB_END: begin
          if (i_protect_ready || control_pass_r) begin
            visited_r[sb_r] <= 1'b1;
            if (successor_chunks_r == 4'b1111) begin
              sb_r <= successor_sb_r;
              members_r <= successor_members_r;
              start_wl_r <= '0;
              state_r <= SCAN_SB_START;
            end else begin
              if (!control_pass_r) begin
                resume_found_r <= 1'b1;
                o_resume_sb[stream_r] <= sb_r;
                o_resume_written[stream_r] <= written_r;
                o_resume_members[stream_r] <= members_r;
                o_resume_dropped[stream_r] <= dropped_r;
                o_resume_skipped[stream_r] <= skipped_r;
              end
              if (int'(position_r) == RESUME_POSITIONS) begin
                state_r <= SCAN_STREAM_END;
              end else begin
                state_r <= SCAN_RESUME_READ;
              end
            end
          end
        end

        // position entry and member mask of the next resume position
        SCAN_RESUME_READ: begin
          if (fetch_sent_r && response) begin
            position_beat_r <= position_beat_r + 1'b1;
            if (position_beat_r == 2'd1) begin
              members_r[AXI_DATA_W-1:0] <= i_dram_r.data;
            end else if (position_beat_r == 2'd2) begin
              members_r[MEMBER_MASK_W-1:AXI_DATA_W] <= i_dram_r.data;
            end
            if (i_dram_r.last) begin
              fetch_sent_r <= 1'b0;
              position_beat_r <= '0;
              state_r <= (error_r || read_error) ? SCAN_DRAIN : SCAN_RESUME_TAKE;
            end
          end
        end

        // Positions are filled in mount order, so the first one not valid ends the list.
        SCAN_RESUME_TAKE: begin
          position_r <= position_r + 1'b1;
          if (!position_entry_r.valid) begin
            state_r <= SCAN_STREAM_END;
          end else if (!visited_r[position_entry_r.sb]) begin
            sb_r <= position_entry_r.sb;
            start_wl_r <= position_entry_r.wl;
            state_r <= SCAN_SB_START;
          end else if (position_r == LAST_POSITION) begin
            state_r <= SCAN_STREAM_END;
          end else begin
            state_r <= SCAN_RESUME_READ;
          end
        end

        // The word line of the mount pad must read erased on every member die, because a torn program
        // can leave its summary erased and other pages written.
        SCAN_STREAM_END: begin
          if (control_pass_r || !resume_found_r || !pad_room) begin
            resume_found_r <= 1'b0;
            stream_r <= stream_r + 1'b1;
            state_r <= SCAN_STREAM;
          end else begin
            sb_r <= o_resume_sb[stream_r];
            members_r <= o_resume_members[stream_r];
            read_wl_r <= o_resume_written[stream_r][WL_W-1:0] + 1'b1;
            state_r <= SCAN_PAD_START;
          end
        end

        SCAN_PAD_START: begin
          state_r <= SCAN_PAD_FIRST;
        end

        SCAN_PAD_FIRST: begin
          die_r <= first_die[DIE_W-1:0];
          after_full_r <= SCAN_PAD_CHECKED;
          if (!first_die[DIE_W]) begin
            state_r <= SCAN_FULL_START;
          end else begin
            resume_found_r <= 1'b0;
            state_r <= SCAN_STREAM_END;
          end
        end

        SCAN_PAD_CHECKED: begin
          if (!full_erased_r) begin
            o_resume_torn[stream_r] <= 1'b1;
          end
          if (!next_die[DIE_W]) begin
            die_r   <= next_die[DIE_W-1:0];
            state_r <= SCAN_FULL_START;
          end else begin
            resume_found_r <= 1'b0;
            state_r <= SCAN_STREAM_END;
          end
        end

        // after an error, record beats still due are taken and dropped
        SCAN_DRAIN: begin
          if (pending_r == '0 && !i_dram_b_valid && !burst_hold_r && burst_beats_r == '0 &&
              !record_valid) begin
            state_r <= error_r ? SCAN_FAIL : SCAN_DONE;
          end
        end

        default: state_r <= SCAN_IDLE;
      endcase
    end
  end

  // summary header, record and bad-block words
  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_SUMMARY && read_ok_r && response) begin
      header_r <= summary_header_t'(i_dram_r.data);
    end
    if (record_pop) begin
      entry_r <= record_data;
    end
    if (state_r == SCAN_RETIRE_READ && response) begin
      entry_r <= i_dram_r.data | (RECORD_W'(retire_planes_r) << retire_bit_r);
    end
    if (state_r == SCAN_TAIL_TABLE && response) begin
      if (!table_high_r) begin
        bad_r[AXI_DATA_W-1:0] <= i_dram_r.data;
      end else begin
        bad_r[MEMBER_MASK_W-1:AXI_DATA_W] <= i_dram_r.data;
      end
    end
    if (state_r == SCAN_RESUME_READ && fetch_sent_r && response && position_beat_r == '0) begin
      position_entry_r <= position_entry_t'(i_dram_r.data);
    end
    if (state_r == SCAN_SB_START || state_r == SCAN_PAD_START) begin
      for (int die = 0; die < MAX_DIES; die++) begin
        member_dies_r[die] <= PRESENT[die] && (members_r[die*MAX_PLANES+:MAX_PLANES] & PLANES) != '0;
      end
    end
  end

  // The replay count is registered to keep its compare off the replay's DRAM read request. The
  // top index settles in the first pass, long before the scan is done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_count_r <= '0;
    end else if (!seen_r) begin
      replay_count_r <= '0;
    end else if (top_index_r < SEQ_W'(sort_entries)) begin
      replay_count_r <= top_index_r + 1'b1;
    end else begin
      replay_count_r <= SEQ_W'(sort_entries);
    end
  end

  assign o_done = state_r == SCAN_DONE;
  assign o_fail = state_r == SCAN_FAIL;
  assign o_summary_lost = lost_r;
  assign o_seq_resume = seen_r ? i_s0 + top_index_r + 1'b1 : i_s0;
  assign o_replay_count = replay_count_r;
  assign o_repeated = repeated_r;
  assign o_retired_count = retired_count_r;
  assign o_protect_valid = state_r == SCAN_SB_END && !control_pass_r;
  assign o_protect_sb = sb_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_die_valid |-> die_planes[plane_r])
  else $error("scan read of a plane outside the member mask");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid |-> state_r == SCAN_READ_WAIT)
  else $error("die status while no scan read is outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dram_r_valid |-> fetch_sent_r || burst_beats_r != '0)
  else $error("DRAM read data while no scan read is outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_beat |-> record_ready)
  else $error("record beat with no room in the record buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SCAN_SUMMARY_NEXT |-> burst_beats_r == '0 && !record_valid)
  else $error("records left over at the end of a summary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SCAN_TAIL_CHECKED && !tail_lost_r[die_r] |->
      held_valid_r[die_r] && held_wl_r[die_r] == tail_wl_r[die_r])
  else $error("readable tail word line is not the held one");
`endif

endmodule
