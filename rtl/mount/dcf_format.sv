module dcf_format
  import dcf_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_SBS  = MAX_SBS,
    parameter int NUM_WLS  = MAX_WLS,
    parameter int NUM_LBAS = MAX_LBAS,
    parameter int BURSTS   = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_precleared,
    input  logic         [DRAM_PAGE_W-1:0] i_map_page,
    input  logic         [DRAM_PAGE_W-1:0] i_bitmap_page,
    input  logic         [DRAM_PAGE_W-1:0] i_read_count_page,
    output logic                           o_busy,
    output logic                           o_done,
    output logic                           o_fail,
    output fatal_cause_e                   o_fail_cause,
    output logic                           o_tracker_start,
    input  logic                           i_tracker_busy,
    output logic                           o_alloc_start,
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
  localparam logic [RUN_W-1:0] MAP_RUN = RUN_W'((NUM_LBAS + 3) / 4);
  localparam logic [RUN_W-1:0] BITMAP_RUN = WHOLE_PAGES ? RUN_W'(PAGES * 8) : RUN_W'(DIE_GROUPS);
  localparam logic [RUN_W-1:0] READ_COUNT_RUN = RUN_W'(NUM_SBS * 32);
  localparam logic [PAGE_W-1:0] LAST_PAGE = PAGE_W'(PAGES - 1);
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(NUM_SBS - 1);
  localparam logic [AXI_ADDR_W-1:0] PAGE_STEP = AXI_ADDR_W'(1) << PAGE_BYTES_W;
  localparam logic [AXI_ADDR_W-1:0] SB_STEP = AXI_ADDR_W'(1) << SB_BYTES_W;

  localparam logic [AXI_ID_W-1:0] FORMAT_ID = {~AXI_ID_MAP_CACHE, DRAM_CLIENT_MOUNT, 2'b00};

  typedef enum logic [2:0] {
    FORMAT_IDLE,
    FORMAT_CLEAR,
    FORMAT_DRAIN,
    FORMAT_TRACKER,
    FORMAT_TRACKER_WAIT,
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
  logic                              tracker_seen_r;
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
      FORMAT_TRACKER: state_nxt = FORMAT_TRACKER_WAIT;
      FORMAT_TRACKER_WAIT: begin
        if (tracker_seen_r && !i_tracker_busy) begin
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
      tracker_seen_r <= 1'b0;
      error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      if (state_r == FORMAT_TRACKER) begin
        tracker_seen_r <= 1'b0;
      end else if (i_tracker_busy) begin
        tracker_seen_r <= 1'b1;
      end

      if (state_r == FORMAT_IDLE) begin
        error_r <= 1'b0;
      end else if (b_error) begin
        error_r <= 1'b1;
      end
    end
  end

  // The valid tracker raises its busy flag some cycles after the start pulse, so the wait ends
  // only after busy has been seen high and then low.
  assign o_tracker_start = (state_r == FORMAT_TRACKER) && i_rst_n;
  assign o_alloc_start = (state_r == FORMAT_ALLOC) && i_rst_n;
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

  assign o_dram_error_valid = b_error;
  assign o_dram_error.write = 1'b1;
  assign o_dram_error.id = FORMAT_ID;
  assign o_dram_error.addr = pending_head;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_DIES >= 1 && NUM_DIES <= MAX_DIES && NUM_SBS >= 16 && NUM_SBS <= MAX_SBS &&
            NUM_WLS >= 4 && NUM_WLS <= MAX_WLS && NUM_LBAS >= 16 && NUM_LBAS <= MAX_LBAS &&
            BURSTS >= 1)
    else $fatal(1, "format engine geometry out of range");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // nothing on the DRAM port in reset
  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |-> !o_dram_aw_valid && !o_dram_w_valid && !o_dram_b_ready)
  else $error("format engine drives the DRAM port in reset");

  // channel handshakes
  assert property (o_dram_aw_valid && !i_dram_aw_ready |=> o_dram_aw_valid && $stable(o_dram_aw))
  else $error("write address dropped or changed before it was taken");

  assert property (o_dram_w_valid && !i_dram_w_ready |=> o_dram_w_valid && $stable(o_dram_w))
  else $error("write beat dropped or changed before it was taken");

  assert property (i_dram_b_valid |-> pending_valid)
  else $error("write response with no burst outstanding");

  // burst shape
  assert property (o_dram_aw_valid |-> o_dram_aw.len < AXI_LEN_W'(MAX_BEATS))
  else $error("clearing burst longer than 16 beats");

  assert property (o_dram_aw_valid |-> o_dram_aw.addr[BEAT_BYTES_W-1:0] == '0)
  else $error("clearing burst not on a 16-byte boundary");

  assert property (o_dram_aw_valid |-> {1'b0, o_dram_aw.addr[11:BEAT_BYTES_W]} + 9'(o_dram_aw.len) <
                   9'd256)
  else $error("clearing burst crosses a 4 KiB boundary");

  assert property (o_dram_w_valid |-> o_dram_w.strb == '1)
  else $error("clearing beat without full strobes");

  assert property (length_count <= pending_count)
  else $error("write data outstanding for a burst already answered");

  // sequence
  assert property (i_start |-> state_r == FORMAT_IDLE)
  else $error("format started while busy");

  assert property (state_r inside {FORMAT_IDLE, FORMAT_TRACKER, FORMAT_TRACKER_WAIT, FORMAT_ALLOC,
                                   FORMAT_DONE, FORMAT_FAIL} |-> !o_dram_aw_valid && !pending_valid)
  else $error("DRAM traffic outside the clearing steps");

  assert property (o_done |-> !error_r)
  else $error("format reported done after a DRAM error");
`endif

endmodule
