module dcf_mount_rebuild
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_SBS  = MAX_SBS,
    parameter int NUM_WLS  = MAX_WLS
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  logic        [   DRAM_PAGE_W-1:0]           i_bitmap_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_table_page,
    input  logic        [               2:0]           i_sbs_used,
    input  logic        [CHECKPOINT_SBS-1:0][SB_W-1:0] i_checkpoint_sbs,
    input  logic        [       MAX_SBS-1:0]           i_scanned,
    input  logic        [       MAX_SBS-1:0]           i_touched,
    input  logic        [       STREAMS-1:0]           i_resume_open,
    input  logic        [       STREAMS-1:0][SB_W-1:0] i_resume_sb,
    input  logic        [       STREAMS-1:0]           i_fresh_need,
    output logic        [       STREAMS-1:0][SB_W-1:0] o_fresh_sb,
    output logic                                       o_done,
    output logic                                       o_fail,
    output logic                                       o_no_place,
    output logic                                       o_rebuild_valid,
    input  logic                                       i_rebuild_ready,
    output sb_report_t                                 o_rebuild,
    output logic                                       o_dram_ar_valid,
    input  logic                                       i_dram_ar_ready,
    output dram_cmd_t                                  o_dram_ar,
    input  logic                                       i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // one read outstanding on one id, so the tag carries nothing
    input  dram_rbeat_t                                i_dram_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A bitmap word holds one page of eight dies, so a page of a superblock is one burst of a word per
  // group of eight dies.
  localparam int DIE_GROUPS = (NUM_DIES + 7) / 8;
  localparam logic [PAGE_W-1:0] LAST_PAGE = PAGE_W'(3 * NUM_WLS - 1);
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(NUM_SBS - 1);
  localparam int HALF_W = AXI_DATA_W / 2;
  localparam int HALF_COUNT_W = $clog2(HALF_W + 1);
  localparam int PAGE_BYTES_W = 7;
  localparam int SB_BYTES_W = PAGE_W + PAGE_BYTES_W;
  localparam int RECORD_BITS = 64;
  localparam int TABLE_STATE_LSB = 17;
  localparam int TABLE_USED_W = COUNT_W + 3;

  typedef enum logic [2:0] {
    REBUILD_IDLE,
    REBUILD_TABLE,
    REBUILD_PAGE,
    REBUILD_SETTLE,
    REBUILD_EMIT,
    REBUILD_DONE,
    REBUILD_FAIL
  } rebuild_state_e;

  rebuild_state_e                    state_r;
  logic                              error_r;
  logic           [        SB_W-1:0] sb_r;
  logic           [      PAGE_W-1:0] page_r;
  logic           [      PAGE_W-1:0] returned_r;
  logic                              issued_r;
  logic                              sent_r;
  logic           [     COUNT_W-1:0] count_r;
  logic                              quarantine_r;
  logic           [TABLE_USED_W-1:0] odd_record_r;
  logic           [             1:0] settle_r;
  logic           [     STREAMS-1:0] fresh_left_r;
  logic           [     STREAMS-1:0] fresh_taken;
  logic                              fresh_pick;
  logic                              fresh_short;
  logic                              no_place_r;

  // popcount pipeline
  logic                              half_valid_r;
  logic           [HALF_COUNT_W-1:0] low_count_r;
  logic           [HALF_COUNT_W-1:0] high_count_r;

  logic                              checkpoint_sb;
  logic                              resume_sb;
  sb_info_t                          info;
  logic           [TABLE_USED_W-1:0] table_record;
  sb_state_e                         table_state;
  logic                              recount;

  // adder tree over nibbles, four levels deep
  function automatic logic [HALF_COUNT_W-1:0] ones(input logic [HALF_W-1:0] bits);
    logic [2:0] nibbles[16];
    logic [3:0] pairs  [ 8];
    logic [4:0] quads  [ 4];
    logic [5:0] octets [ 2];
    for (int index = 0; index < 16; index++) begin
      nibbles[index] = 3'(bits[4*index]) + 3'(bits[4*index+1]) + 3'(bits[4*index+2]) +
          3'(bits[4*index+3]);
    end
    for (int index = 0; index < 8; index++) begin
      pairs[index] = 4'(nibbles[2*index]) + 4'(nibbles[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      quads[index] = 5'(pairs[2*index]) + 5'(pairs[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      octets[index] = 6'(quads[2*index]) + 6'(quads[2*index+1]);
    end
    return HALF_COUNT_W'(octets[0]) + HALF_COUNT_W'(octets[1]);
  endfunction

  always_comb begin
    checkpoint_sb = 1'b0;
    for (int index = 0; index < CHECKPOINT_SBS; index++) begin
      if (index < int'(i_sbs_used) && i_checkpoint_sbs[index] == sb_r) begin
        checkpoint_sb = 1'b1;
      end
    end
    resume_sb = 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (i_resume_open[stream] && i_resume_sb[stream] == sb_r) begin
        resume_sb = 1'b1;
      end
    end
  end

  // the lowest stream still waiting for a fresh superblock
  always_comb begin
    fresh_taken = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (fresh_left_r[stream]) begin
        fresh_taken = STREAMS'(1'b1) << stream;
      end
    end
  end

  assign fresh_short = (fresh_left_r & ~(fresh_pick ? fresh_taken : '0)) != '0;

  // state of one superblock
  always_comb begin
    info = '0;
    info.count = count_r;
    fresh_pick = 1'b0;
    if (sb_r < SB_W'(unsigned'(ROOT_SBS))) begin
      info.state = SB_ROOT;
    end else if (checkpoint_sb) begin
      info.state = SB_CHECKPOINT;
    end else if (i_scanned[sb_r]) begin
      info.state = resume_sb ? SB_OPEN : SB_CLOSED;
      info.is_protected = 1'b1;
    end else if (quarantine_r) begin
      info.state = SB_QUARANTINE;
    end else if (count_r != '0) begin
      info.state = SB_CLOSED;
    end else if (fresh_left_r != '0) begin
      info.state = SB_OPEN;
      info.is_protected = 1'b1;
      fresh_pick = 1'b1;
    end else begin
      info.state = SB_FREE;
    end
  end

  assign o_rebuild_valid = state_r == REBUILD_EMIT;
  assign o_rebuild = '{sb: sb_r, info: info};

  // superblock table word, then the bitmap page by page
  always_comb begin
    o_dram_ar = '0;
    o_dram_ar_valid = 1'b0;
    if (state_r == REBUILD_TABLE) begin
      o_dram_ar_valid = !sent_r && !sb_r[0];
      o_dram_ar.addr  = page_address(i_table_page) + AXI_ADDR_W'({sb_r[SB_W-1:1], 4'h0});
    end else if (state_r == REBUILD_PAGE) begin
      o_dram_ar_valid = !issued_r;
      o_dram_ar.addr = page_address(i_bitmap_page) + (AXI_ADDR_W'(sb_r) << SB_BYTES_W) +
          (AXI_ADDR_W'(page_r) << PAGE_BYTES_W);
      o_dram_ar.len = AXI_LEN_W'(DIE_GROUPS - 1);
    end
  end

  // Two records share a table word, so an odd superblock takes the half kept from its even one.
  assign table_record = sb_r[0] ? odd_record_r : i_dram_r.data[TABLE_STATE_LSB+:TABLE_USED_W];
  assign table_state = sb_state_e'(table_record[2:0]);

  // Replay repeats every bitmap change made after the image's table was written, except the orphan
  // clears of a walk, so every other superblock keeps the count that the table holds for it.
  assign recount = i_touched[sb_r] || table_state == SB_COLLECTING;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REBUILD_IDLE;
      error_r <= 1'b0;
      sb_r <= '0;
      page_r <= '0;
      returned_r <= '0;
      issued_r <= 1'b0;
      sent_r <= 1'b0;
      count_r <= '0;
      quarantine_r <= 1'b0;
      fresh_left_r <= '0;
      no_place_r <= 1'b0;
      o_fresh_sb <= '0;
      odd_record_r <= '0;
      settle_r <= '0;
      half_valid_r <= 1'b0;
      low_count_r <= '0;
      high_count_r <= '0;
    end else begin
      half_valid_r <= state_r == REBUILD_PAGE && i_dram_r_valid;
      if (state_r == REBUILD_PAGE && i_dram_r_valid) begin
        low_count_r  <= ones(i_dram_r.data[HALF_W-1:0]);
        high_count_r <= ones(i_dram_r.data[AXI_DATA_W-1:HALF_W]);
      end
      if (half_valid_r) begin
        count_r <= count_r + COUNT_W'(low_count_r) + COUNT_W'(high_count_r);
      end
      if (state_r == REBUILD_TABLE && o_dram_ar_valid && i_dram_ar_ready) begin
        sent_r <= 1'b1;
      end
      if (i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end

      case (state_r)
        REBUILD_IDLE, REBUILD_DONE, REBUILD_FAIL: begin
          if (i_start) begin
            state_r <= REBUILD_TABLE;
            error_r <= 1'b0;
            sb_r <= '0;
            sent_r <= 1'b0;
            fresh_left_r <= i_fresh_need;
            no_place_r <= 1'b0;
          end else if (state_r != REBUILD_IDLE) begin
            state_r <= REBUILD_IDLE;
          end
        end

        REBUILD_TABLE: begin
          page_r <= '0;
          returned_r <= '0;
          issued_r <= 1'b0;
          if (sent_r && i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY) begin
            sent_r  <= 1'b0;
            state_r <= REBUILD_FAIL;
          end else if ((sent_r && i_dram_r_valid) || sb_r[0]) begin
            sent_r <= 1'b0;
            quarantine_r <= table_state == SB_QUARANTINE;
            if (!sb_r[0]) begin
              odd_record_r <= i_dram_r.data[RECORD_BITS+TABLE_STATE_LSB+:TABLE_USED_W];
            end
            if (recount) begin
              count_r <= '0;
              state_r <= REBUILD_PAGE;
            end else begin
              count_r <= table_record[TABLE_USED_W-1:3];
              state_r <= REBUILD_EMIT;
            end
          end
        end

        // Page reads follow one another without waiting for data, which returns in order on one ID.
        REBUILD_PAGE: begin
          if (o_dram_ar_valid && i_dram_ar_ready) begin
            page_r   <= page_r + 1'b1;
            issued_r <= page_r == LAST_PAGE;
          end
          if (i_dram_r_valid && i_dram_r.last) begin
            returned_r <= returned_r + 1'b1;
            if (returned_r == LAST_PAGE) begin
              state_r  <= REBUILD_SETTLE;
              settle_r <= '0;
            end
          end
        end

        // let the last beat pass the popcount stages
        REBUILD_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (settle_r == 2'd2) begin
            state_r <= error_r ? REBUILD_FAIL : REBUILD_EMIT;
          end
        end

        // a free superblock goes to the next stream that has no room left in its own
        REBUILD_EMIT: begin
          if (i_rebuild_ready) begin
            sb_r <= sb_r + 1'b1;
            if (fresh_pick) begin
              fresh_left_r <= fresh_left_r & ~fresh_taken;
              for (int stream = 0; stream < STREAMS; stream++) begin
                if (fresh_taken[stream]) begin
                  o_fresh_sb[stream] <= sb_r;
                end
              end
            end
            if (sb_r == LAST_SB) begin
              no_place_r <= fresh_short;
              state_r <= (error_r || fresh_short) ? REBUILD_FAIL : REBUILD_DONE;
            end else begin
              state_r <= REBUILD_TABLE;
            end
          end
        end

        default: state_r <= REBUILD_IDLE;
      endcase
    end
  end

  assign o_done = state_r == REBUILD_DONE;
  assign o_fail = state_r == REBUILD_FAIL;
  assign o_no_place = no_place_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rebuild_valid && !i_rebuild_ready |=> o_rebuild_valid && $stable(
      o_rebuild
  ))
  else $error("rebuilt superblock withdrawn before it was taken");
`endif

endmodule
