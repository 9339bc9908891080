module dcf_format
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS,
    parameter int BURSTS     = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_precleared,
    input  logic         [DRAM_PAGE_W-1:0] i_map_page,
    input  logic         [DRAM_PAGE_W-1:0] i_bitmap_page,
    input  logic         [DRAM_PAGE_W-1:0] i_read_count_page,
    input  logic         [DRAM_PAGE_W-1:0] i_bad_block_page,
    output logic                           o_busy,
    output logic                           o_done,
    output logic                           o_fail,
    output fatal_cause_e                   o_fail_cause,
    input  logic                           i_tracker_idle,
    output logic                           o_tracker_clear,
    output logic                           o_tracker_valid,
    input  logic                           i_tracker_ready,
    output logic         [       SB_W-1:0] o_tracker_sb,
    output logic                           o_tracker_usable,
    output logic                           o_alloc_start,
    output logic                           o_seq_load,
    output logic         [      SEQ_W-1:0] o_seq_start,
    output logic                           o_dram_ar_valid,
    input  logic                           i_dram_ar_ready,
    output dram_cmd_t                      o_dram_ar,
    input  logic                           i_dram_r_valid,
    output logic                           o_dram_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // every burst uses one id, so the tag carries nothing
    input  dram_rbeat_t                    i_dram_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_dram_aw_valid,
    input  logic                           i_dram_aw_ready,
    output dram_cmd_t                      o_dram_aw,
    output logic                           o_dram_w_valid,
    input  logic                           i_dram_w_ready,
    output dram_wbeat_t                    o_dram_w,
    input  logic                           i_dram_b_valid,
    output logic                           o_dram_b_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // every burst uses one id, so responses come back in burst order
    input  dram_bresp_t                    i_dram_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_dram_error_valid,
    output dram_error_t                    o_dram_error
);

  // burst shape
  localparam int BEAT_BYTES_W = 4;
  localparam int BEATS_W = 5;
  localparam logic [BEATS_W-1:0] MAX_BEATS = 5'd16;
  localparam int LEN_W = 4;
  localparam int BURST_COUNT_W = $clog2(BURSTS + 1);

  // A bitmap word holds one page of eight dies, so a superblock has 8 words per page and
  // 2^14 words in all.
  localparam int DIE_GROUPS = (NUM_DIES + 7) / 8;
  localparam int PAGES = 3 * NUM_WLS;
  localparam int PAGE_BYTES_W = 7;
  localparam int SB_BYTES_W = PAGE_W + PAGE_BYTES_W;
  localparam bit WHOLE_PAGES = DIE_GROUPS == 8;

  // run lengths in beats
  localparam int RUN_W = 30;
  localparam logic [RUN_W-1:0] MAP_RUN = RUN_W'(unsigned'((NUM_LBAS + 3) / 4));
  localparam logic [RUN_W-1:0] BITMAP_RUN = WHOLE_PAGES ? RUN_W'(unsigned'(PAGES * 8)) : RUN_W'(unsigned'(DIE_GROUPS));
  localparam logic [RUN_W-1:0] READ_COUNT_RUN = RUN_W'(unsigned'(NUM_SBS * 32));
  localparam logic [PAGE_W-1:0] LAST_PAGE = PAGE_W'(unsigned'(PAGES - 1));
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(unsigned'(NUM_SBS - 1));
  localparam logic [AXI_ADDR_W-1:0] PAGE_STEP = AXI_ADDR_W'(1) << PAGE_BYTES_W;
  localparam logic [AXI_ADDR_W-1:0] SB_STEP = AXI_ADDR_W'(1) << SB_BYTES_W;

  // The bad-block table gives a superblock two words, dies 0 to 31 and then 32 to 63. A read
  // burst covers eight superblocks, 256 bytes, so it never crosses 4 KiB.
  localparam int MEMBER_W = MAX_DIES * MAX_PLANES;
  localparam int TABLE_SB_BYTES_W = 5;
  localparam int SWEEP_SBS_W = 3;
  localparam logic [SB_W-1:0] SWEEP_SBS = SB_W'(8);
  localparam logic [SB_W-1:0] SWEEP_LAST = SB_W'(7);
  localparam logic [BURST_COUNT_W-1:0] MAX_READS = BURST_COUNT_W'(BURSTS);

  // A new drive's checkpoint has S0 = 1, so the first map change takes sequence number 1.
  localparam logic [SEQ_W-1:0] FIRST_SEQ = SEQ_W'(1);

  localparam logic [AXI_ID_W-1:0] FORMAT_ID = {~AXI_ID_MAP_CACHE, DRAM_CLIENT_MOUNT, 2'b00};

  function automatic logic [MEMBER_W-1:0] configured_members();
    logic [MEMBER_W-1:0] members;
    members = '0;
    for (int die = 0; die < NUM_DIES; die++) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        members[die*MAX_PLANES+plane] = 1'b1;
      end
    end
    return members;
  endfunction

  localparam logic [MEMBER_W-1:0] MEMBERS = configured_members();

  typedef enum logic [2:0] {
    FORMAT_IDLE,
    FORMAT_CLEAR,
    FORMAT_DRAIN,
    FORMAT_TRACKER,
    FORMAT_SWEEP,
    FORMAT_ALLOC,
    FORMAT_DONE,
    FORMAT_FAIL
  } format_state_e;

  typedef enum logic [1:0] {
    REGION_MAP,
    REGION_BITMAP,
    REGION_READ_COUNT
  } region_e;

  format_state_e                     state_r;
  format_state_e                     state_nxt;
  logic                              error_r;

  region_e                           region_r;
  logic                              issued_all_r;
  logic          [   AXI_ADDR_W-1:0] addr_r;
  logic          [   AXI_ADDR_W-1:0] sb_addr_r;
  logic          [        RUN_W-1:0] left_r;
  logic          [         SB_W-1:0] sb_r;
  logic          [       PAGE_W-1:0] page_r;
  logic                              run_last;
  logic          [      BEATS_W-1:0] beats;
  logic                              issue;

  logic                              aw_valid_r;
  dram_cmd_t                         aw_r;

  logic                              length_ready;
  logic                              length_valid;
  logic          [        LEN_W-1:0] length_head;
  logic          [        LEN_W-1:0] beat_r;
  logic                              w_last;
  logic                              w_fire;

  logic                              pending_ready;
  logic                              pending_valid;
  logic          [   AXI_ADDR_W-1:0] pending_head;
  logic                              b_fire;
  logic                              b_error;
  logic          [BURST_COUNT_W-1:0] length_count;
  logic          [BURST_COUNT_W-1:0] pending_count;

  logic                              sweep_issued_all_r;
  logic          [         SB_W-1:0] sweep_sb_r;
  logic          [         SB_W-1:0] sweep_left;
  logic          [  SWEEP_SBS_W-1:0] sweep_last;
  logic                              sweep_issue;
  logic                              ar_valid_r;
  dram_cmd_t                         ar_r;
  logic          [BURST_COUNT_W-1:0] reads_r;
  logic                              r_fire;
  logic                              r_error;
  logic                              upper_r;
  logic          [         SB_W-1:0] member_sb_r;
  logic                              lower_good_r;
  logic                              beat_good;
  logic                              stream_valid_r;
  logic          [         SB_W-1:0] stream_sb_r;
  logic                              stream_usable_r;
  logic                              stream_fire;
  logic                              swept_r;
  logic                              sweep_quiet;

  // sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      FORMAT_IDLE: begin
        if (i_start) begin
          state_nxt = i_precleared ? FORMAT_TRACKER : FORMAT_CLEAR;
        end
      end
      FORMAT_CLEAR: begin
        if (issued_all_r || error_r) begin
          state_nxt = FORMAT_DRAIN;
        end
      end
      FORMAT_DRAIN: begin
        if (!aw_valid_r && !pending_valid) begin
          state_nxt = (error_r || b_error) ? FORMAT_FAIL : FORMAT_TRACKER;
        end
      end
      FORMAT_TRACKER: begin
        if (i_tracker_idle) begin
          state_nxt = FORMAT_SWEEP;
        end
      end
      FORMAT_SWEEP: begin
        if (error_r && sweep_quiet) begin
          state_nxt = FORMAT_FAIL;
        end else if (swept_r) begin
          state_nxt = FORMAT_ALLOC;
        end
      end
      FORMAT_ALLOC: state_nxt = FORMAT_DONE;
      FORMAT_DONE: state_nxt = FORMAT_IDLE;
      FORMAT_FAIL: state_nxt = FORMAT_IDLE;
      default: state_nxt = FORMAT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FORMAT_IDLE;
      error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      if (state_r == FORMAT_IDLE) begin
        error_r <= 1'b0;
      end else if (b_error || r_error) begin
        error_r <= 1'b1;
      end
    end
  end

  // The tracker empties its pool on the clear pulse, and it must have no bitmap work in hand then.
  assign o_tracker_clear = (state_r == FORMAT_TRACKER) && i_tracker_idle && i_rst_n;
  assign o_alloc_start = (state_r == FORMAT_ALLOC) && i_rst_n;
  assign o_seq_load = (state_r == FORMAT_ALLOC) && i_rst_n;
  assign o_seq_start = FIRST_SEQ;
  assign o_done = (state_r == FORMAT_DONE) && i_rst_n;
  assign o_fail = (state_r == FORMAT_FAIL) && i_rst_n;
  assign o_fail_cause = FATAL_FORMAT_CLEAR;
  assign o_busy = state_r != FORMAT_IDLE;

  // burst walk
  assign run_last = left_r <= RUN_W'(MAX_BEATS);
  assign beats = run_last ? left_r[BEATS_W-1:0] : BEATS_W'(MAX_BEATS);
  assign issue = (state_r == FORMAT_CLEAR) && !issued_all_r && !error_r && (!aw_valid_r ||
      i_dram_aw_ready) && length_ready && pending_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_all_r <= 1'b0;
    end else if (state_r == FORMAT_IDLE) begin
      issued_all_r <= 1'b0;
    end else if (issue && run_last && (region_r == REGION_READ_COUNT)) begin
      issued_all_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_r <= REGION_MAP;
      addr_r <= '0;
      sb_addr_r <= '0;
      left_r <= '0;
      sb_r <= '0;
      page_r <= '0;
    end else if (state_r == FORMAT_IDLE) begin
      region_r <= REGION_MAP;
      addr_r   <= {i_map_page, 12'h000};
      left_r   <= MAP_RUN;
    end else if (issue) begin
      addr_r <= addr_r + (AXI_ADDR_W'(beats) << BEAT_BYTES_W);
      left_r <= left_r - RUN_W'(beats);

      if (run_last) begin
        case (region_r)
          REGION_MAP: begin
            region_r <= REGION_BITMAP;
            addr_r <= {i_bitmap_page, 12'h000};
            sb_addr_r <= {i_bitmap_page, 12'h000};
            sb_r <= '0;
            page_r <= '0;
            left_r <= BITMAP_RUN;
          end
          REGION_BITMAP: begin
            left_r <= BITMAP_RUN;
            if (!WHOLE_PAGES && (page_r != LAST_PAGE)) begin
              page_r <= page_r + 1'b1;
              addr_r <= addr_r + PAGE_STEP;
            end else if (sb_r != LAST_SB) begin
              sb_r <= sb_r + 1'b1;
              page_r <= '0;
              sb_addr_r <= sb_addr_r + SB_STEP;
              addr_r <= sb_addr_r + SB_STEP;
            end else begin
              region_r <= REGION_READ_COUNT;
              addr_r   <= {i_read_count_page, 12'h000};
              left_r   <= READ_COUNT_RUN;
            end
          end
          REGION_READ_COUNT: ;
          default: ;
        endcase
      end
    end
  end

  // write address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (issue) begin
      aw_valid_r <= 1'b1;
    end else if (i_dram_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_r.tag  <= '0;
      aw_r.addr <= addr_r;
      aw_r.len  <= AXI_LEN_W'(beats - 1'b1);
    end
  end

  assign o_dram_aw_valid = aw_valid_r && i_rst_n;
  assign o_dram_aw = aw_r;

  // write data, one entry per burst
  dcf_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(BURSTS)
  ) u_lengths (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(length_ready),
      .i_data (LEN_W'(beats - 1'b1)),
      .o_valid(length_valid),
      .i_ready(w_fire && w_last),
      .o_data (length_head),
      .o_count(length_count)
  );

  assign w_last = beat_r == length_head;
  assign w_fire = length_valid && i_dram_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (w_fire) begin
      beat_r <= w_last ? '0 : beat_r + 1'b1;
    end
  end

  assign o_dram_w_valid = length_valid;
  assign o_dram_w.data  = '0;
  assign o_dram_w.strb  = '1;
  assign o_dram_w.last  = w_last;

  // responses in burst order, the start address kept for the error report
  dcf_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(BURSTS)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(pending_ready),
      .i_data (addr_r),
      .o_valid(pending_valid),
      .i_ready(b_fire),
      .o_data (pending_head),
      .o_count(pending_count)
  );

  assign o_dram_b_ready = i_rst_n;
  assign b_fire = i_dram_b_valid && o_dram_b_ready;
  assign b_error = b_fire && (i_dram_b.resp != AXI_RESP_OKAY);

  // bad-block sweep reads
  assign sweep_left = LAST_SB - sweep_sb_r;
  assign sweep_last = (sweep_left < SWEEP_LAST) ? sweep_left[SWEEP_SBS_W-1:0] :
      SWEEP_LAST[SWEEP_SBS_W-1:0];
  assign sweep_issue = (state_r == FORMAT_SWEEP) && !sweep_issued_all_r && !error_r &&
      (!ar_valid_r || i_dram_ar_ready) && (reads_r < MAX_READS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_issued_all_r <= 1'b0;
      sweep_sb_r <= '0;
    end else if (state_r != FORMAT_SWEEP) begin
      sweep_issued_all_r <= 1'b0;
      sweep_sb_r <= '0;
    end else if (sweep_issue) begin
      sweep_sb_r <= sweep_sb_r + SWEEP_SBS;
      if (sweep_left < SWEEP_SBS) begin
        sweep_issued_all_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (sweep_issue) begin
      ar_valid_r <= 1'b1;
    end else if (i_dram_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_issue) begin
      ar_r.tag  <= '0;
      ar_r.addr <= {i_bad_block_page, 12'h000} + (AXI_ADDR_W'(sweep_sb_r) << TABLE_SB_BYTES_W);
      ar_r.len  <= AXI_LEN_W'({sweep_last, 1'b1});
    end
  end

  assign o_dram_ar_valid = ar_valid_r && i_rst_n;
  assign o_dram_ar = ar_r;

  // bursts whose last beat has not arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else if (sweep_issue && !(r_fire && i_dram_r.last)) begin
      reads_r <= reads_r + 1'b1;
    end else if (!sweep_issue && r_fire && i_dram_r.last) begin
      reads_r <= reads_r - 1'b1;
    end
  end

  // An upper beat completes its superblock, so it waits for room in the stream register. After
  // an error the remaining beats are taken and dropped.
  assign o_dram_r_ready = i_rst_n && (error_r || !upper_r || !stream_valid_r || i_tracker_ready);
  assign r_fire = i_dram_r_valid && o_dram_r_ready;
  assign r_error = r_fire && (i_dram_r.resp != AXI_RESP_OKAY);
  assign beat_good = upper_r ? |(~i_dram_r.data & MEMBERS[MEMBER_W-1:AXI_DATA_W]) :
      |(~i_dram_r.data & MEMBERS[AXI_DATA_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= 1'b0;
      member_sb_r <= '0;
      lower_good_r <= 1'b0;
    end else if (state_r != FORMAT_SWEEP) begin
      upper_r <= 1'b0;
      member_sb_r <= '0;
    end else if (r_fire) begin
      upper_r <= !upper_r;
      if (upper_r) begin
        member_sb_r <= member_sb_r + 1'b1;
      end else begin
        lower_good_r <= beat_good;
      end
    end
  end

  // superblock stream to the valid tracker
  assign stream_fire = stream_valid_r && i_tracker_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
      swept_r <= 1'b0;
    end else begin
      if (r_fire && upper_r && !error_r && !r_error) begin
        stream_valid_r <= 1'b1;
      end else if (stream_fire) begin
        stream_valid_r <= 1'b0;
      end

      if (state_r != FORMAT_SWEEP) begin
        swept_r <= 1'b0;
      end else if (stream_fire && stream_sb_r == LAST_SB) begin
        swept_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire && upper_r) begin
      stream_sb_r <= member_sb_r;
      stream_usable_r <= lower_good_r || beat_good;
    end
  end

  assign sweep_quiet = !ar_valid_r && (reads_r == '0) && !stream_valid_r;

  assign o_tracker_valid = stream_valid_r && i_rst_n;
  assign o_tracker_sb = stream_sb_r;
  assign o_tracker_usable = stream_usable_r;

  // error report, writes while clearing and reads while sweeping
  assign o_dram_error_valid = b_error || r_error;
  assign o_dram_error.write = b_error;
  assign o_dram_error.id = FORMAT_ID;
  assign o_dram_error.addr = b_error ? pending_head : {i_bad_block_page, 12'h000} +
      (AXI_ADDR_W'({member_sb_r, upper_r}) << BEAT_BYTES_W);

`ifndef SYNTHESIS
  initial begin
    assert (NUM_DIES >= 1 && NUM_DIES <= MAX_DIES && NUM_PLANES >= 1 && NUM_PLANES <= MAX_PLANES &&
            NUM_SBS >= 16 && NUM_SBS <= MAX_SBS && NUM_WLS >= 4 && NUM_WLS <= MAX_WLS &&
            NUM_LBAS >= 16 && NUM_LBAS <= MAX_LBAS && BURSTS >= 1)
    else $fatal(1, "format engine geometry out of range");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // no handshake or pulse in reset
  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |-> !o_dram_aw_valid && !o_dram_w_valid && !o_dram_b_ready && !o_dram_ar_valid &&
      !o_dram_r_ready && !o_tracker_valid && !o_tracker_clear && !o_alloc_start && !o_seq_load &&
      !o_done && !o_fail && !o_dram_error_valid)
  else $error("format engine active in reset");

  // channel handshakes
  assert property (o_dram_aw_valid && !i_dram_aw_ready |=> o_dram_aw_valid && $stable(o_dram_aw))
  else $error("write address dropped or changed before it was taken");

  assert property (o_dram_w_valid && !i_dram_w_ready |=> o_dram_w_valid && $stable(o_dram_w))
  else $error("write beat dropped or changed before it was taken");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("read address dropped or changed before it was taken");

  assert property (o_tracker_valid && !i_tracker_ready |=> o_tracker_valid && $stable(
      {o_tracker_sb, o_tracker_usable}
  ))
  else $error("superblock dropped or changed before the tracker took it");

  assert property (i_dram_b_valid |-> pending_valid)
  else $error("write response with no burst outstanding");

  assert property (i_dram_r_valid |-> reads_r != '0)
  else $error("read data with no burst outstanding");

  assert property (r_fire && i_dram_r.last |-> upper_r)
  else $error("read burst ended inside a superblock");

  // burst shape
  assert property (o_dram_aw_valid |-> o_dram_aw.len < AXI_LEN_W'(MAX_BEATS))
  else $error("clearing burst longer than 16 beats");

  assert property (o_dram_aw_valid |-> o_dram_aw.addr[BEAT_BYTES_W-1:0] == '0)
  else $error("clearing burst not on a 16-byte boundary");

  assert property (o_dram_aw_valid |-> {1'b0, o_dram_aw.addr[11:BEAT_BYTES_W]} + 9'(o_dram_aw.len) <
                   9'd256)
  else $error("clearing burst crosses a 4 KiB boundary");

  assert property (o_dram_ar_valid |-> {1'b0, o_dram_ar.addr[11:BEAT_BYTES_W]} + 9'(o_dram_ar.len) <
                   9'd256)
  else $error("bad-block burst crosses a 4 KiB boundary");

  assert property (o_dram_w_valid |-> o_dram_w.strb == '1)
  else $error("clearing beat without full strobes");

  assert property (length_count <= pending_count)
  else $error("write data outstanding for a burst already answered");

  // sequence
  assert property (i_start |-> state_r == FORMAT_IDLE)
  else $error("format started while busy");

  assert property (state_r != FORMAT_CLEAR && state_r != FORMAT_DRAIN |-> !o_dram_aw_valid &&
                   !pending_valid)
  else $error("DRAM writes outside the clearing steps");

  assert property (state_r != FORMAT_SWEEP |-> !o_dram_ar_valid && reads_r == '0 && !o_tracker_valid)
  else $error("bad-block reads outside the sweep");

  assert property (stream_fire && !swept_r |-> stream_sb_r == member_sb_r - 1'b1)
  else $error("superblocks streamed out of order");

  assert property (o_done |-> !error_r)
  else $error("format reported done after a DRAM error");
`endif

endmodule
