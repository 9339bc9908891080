module dcf_mount_clear
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_SBS  = MAX_SBS,
    parameter int NUM_WLS  = MAX_WLS,
    parameter int NUM_LBAS = MAX_LBAS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [DRAM_PAGE_W-1:0] i_map_page,
    input  logic        [DRAM_PAGE_W-1:0] i_bitmap_page,
    output logic                          o_done,
    output logic                          o_fail,
    output logic                          o_dram_aw_valid,
    input  logic                          i_dram_aw_ready,
    output dram_cmd_t                     o_dram_aw,
    output logic                          o_dram_w_valid,
    input  logic                          i_dram_w_ready,
    output dram_wbeat_t                   o_dram_w,
    input  logic                          i_dram_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every burst uses one id, so only the response matters
    input  dram_bresp_t                   i_dram_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The map is cleared in bursts of 16 beats from its 4 KiB-aligned base, so no burst crosses a
  // page. A bitmap page of a superblock is one burst of a word per group of eight dies.
  localparam int RUN_W = 30;
  localparam int BURST_BEATS = 16;
  localparam logic [RUN_W-1:0] MAP_BEATS = RUN_W'((NUM_LBAS + 3) / 4);
  localparam int DIE_GROUPS = (NUM_DIES + 7) / 8;
  localparam logic [PAGE_W-1:0] LAST_PAGE = PAGE_W'(3 * NUM_WLS - 1);
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(NUM_SBS - 1);
  localparam int PAGE_BYTES_W = 7;
  localparam int SB_BYTES_W = PAGE_W + PAGE_BYTES_W;
  localparam int PENDING_W = 8;
  localparam int BEAT_W = 5;

  typedef enum logic [2:0] {
    CLEAR_IDLE,
    CLEAR_MAP,
    CLEAR_BITMAP,
    CLEAR_DATA,
    CLEAR_DRAIN,
    CLEAR_DONE,
    CLEAR_FAIL
  } clear_state_e;

  clear_state_e                  state_r;
  logic                          bitmap_r;
  logic                          error_r;
  logic         [     RUN_W-1:0] left_r;
  logic         [AXI_ADDR_W-1:0] addr_r;
  logic         [      SB_W-1:0] sb_r;
  logic         [    PAGE_W-1:0] page_r;
  logic         [    BEAT_W-1:0] beats_r;
  logic         [    BEAT_W-1:0] beat_r;
  logic         [    BEAT_W-1:0] map_beats;
  logic         [ PENDING_W-1:0] pending_r;
  logic                          aw_take;
  logic                          w_take;

  assign map_beats = (left_r < RUN_W'(unsigned'(BURST_BEATS))) ? BEAT_W'(left_r) :
      BEAT_W'(unsigned'(BURST_BEATS));

  always_comb begin
    o_dram_aw = '0;
    o_dram_aw_valid = 1'b0;
    if (state_r == CLEAR_MAP) begin
      o_dram_aw_valid = left_r != '0;
      o_dram_aw.addr  = addr_r;
      o_dram_aw.len   = AXI_LEN_W'(map_beats - 1'b1);
    end else if (state_r == CLEAR_BITMAP) begin
      o_dram_aw_valid = 1'b1;
      o_dram_aw.addr = page_address(i_bitmap_page) + (AXI_ADDR_W'(sb_r) << SB_BYTES_W) +
          (AXI_ADDR_W'(page_r) << PAGE_BYTES_W);
      o_dram_aw.len = AXI_LEN_W'(DIE_GROUPS - 1);
    end
  end

  assign o_dram_w_valid = state_r == CLEAR_DATA;
  assign o_dram_w = '{data: '0, strb: '1, last: beat_r + 1'b1 == beats_r};
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign w_take = o_dram_w_valid && i_dram_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CLEAR_IDLE;
      bitmap_r <= 1'b0;
      error_r <= 1'b0;
      left_r <= '0;
      addr_r <= '0;
      sb_r <= '0;
      page_r <= '0;
      beats_r <= '0;
      beat_r <= '0;
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(aw_take) - PENDING_W'(i_dram_b_valid);
      if (i_dram_b_valid && i_dram_b.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end

      case (state_r)
        CLEAR_IDLE, CLEAR_DONE, CLEAR_FAIL: begin
          if (i_start) begin
            state_r <= CLEAR_MAP;
            error_r <= 1'b0;
            left_r <= MAP_BEATS;
            addr_r <= page_address(i_map_page);
            sb_r <= '0;
            page_r <= '0;
          end else if (state_r != CLEAR_IDLE) begin
            state_r <= CLEAR_IDLE;
          end
        end

        CLEAR_MAP: begin
          bitmap_r <= 1'b0;
          beat_r   <= '0;
          beats_r  <= map_beats;
          if (left_r == '0) begin
            state_r <= CLEAR_BITMAP;
          end else if (aw_take) begin
            state_r <= CLEAR_DATA;
            left_r  <= left_r - RUN_W'(map_beats);
            addr_r  <= addr_r + (AXI_ADDR_W'(map_beats) << 4);
          end
        end

        CLEAR_BITMAP: begin
          bitmap_r <= 1'b1;
          beat_r   <= '0;
          beats_r  <= BEAT_W'(DIE_GROUPS);
          if (aw_take) begin
            state_r <= CLEAR_DATA;
          end
        end

        CLEAR_DATA: begin
          if (w_take) begin
            beat_r <= beat_r + 1'b1;
            if (o_dram_w.last) begin
              state_r <= bitmap_r ? CLEAR_BITMAP : CLEAR_MAP;
              if (bitmap_r) begin
                page_r <= page_r + 1'b1;
                if (page_r == LAST_PAGE) begin
                  page_r <= '0;
                  sb_r   <= sb_r + 1'b1;
                  if (sb_r == LAST_SB) begin
                    state_r <= CLEAR_DRAIN;
                  end
                end
              end
            end
          end
        end

        CLEAR_DRAIN: begin
          if (pending_r == '0 && !i_dram_b_valid) begin
            state_r <= error_r ? CLEAR_FAIL : CLEAR_DONE;
          end
        end

        default: state_r <= CLEAR_IDLE;
      endcase
    end
  end

  assign o_done = state_r == CLEAR_DONE;
  assign o_fail = state_r == CLEAR_FAIL;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dram_aw_valid |-> 13'(o_dram_aw.addr[11:0]) + ((13'(o_dram_aw.len) + 13'd1) << 4) <= 13'h1000)
  else $error("clear burst crosses 4 KiB");
`endif

endmodule
