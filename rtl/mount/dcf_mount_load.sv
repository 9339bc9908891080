module dcf_mount_load
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  logic                                       i_fresh,
    input  logic        [               2:0]           i_sbs_used,
    input  logic        [CHECKPOINT_SBS-1:0][SB_W-1:0] i_sbs,
    input  logic        [   DRAM_PAGE_W-1:0]           i_root_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_map_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_bitmap_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_bad_block_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_read_count_page,
    input  logic        [   DRAM_PAGE_W-1:0]           i_table_page,
    output logic                                       o_done,
    output logic                                       o_fail,
    output logic                                       o_die_valid,
    input  logic                                       i_die_ready,
    output die_beat_t                                  o_die,
    input  logic        [      MAX_DIES-1:0]           i_die_ready_bits,
    input  logic        [      MAX_DIES-1:0]           i_die_open,
    input  logic                                       i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every slot lands at the address its read named, so only the result is needed
    input  die_status_t                                i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       o_dram_ar_valid,
    input  logic                                       i_dram_ar_ready,
    output dram_cmd_t                                  o_dram_ar,
    input  logic                                       i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // one read outstanding on one id, so the tag carries nothing
    input  dram_rbeat_t                                i_dram_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // part sizes in slots
  localparam int PART_W = 24;
  localparam logic [PART_W-1:0] MAP_SLOTS = PART_W'((NUM_LBAS + 1023) / 1024);
  localparam logic [PART_W-1:0] BITMAP_SLOTS = PART_W'((3 * NUM_WLS + 31) / 32);
  localparam logic [PART_W-1:0] BAD_BLOCK_SLOTS = PART_W'((NUM_SBS + 127) / 128);
  localparam logic [PART_W-1:0] READ_COUNT_SLOTS = PART_W'((NUM_SBS + 7) / 8);
  localparam logic [PART_W-1:0] TABLE_SLOTS = PART_W'((NUM_SBS + 511) / 512);
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(NUM_SBS - 1);
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [DRAM_PAGE_W-1:0] BITMAP_SB_PAGES = DRAM_PAGE_W'(64);
  localparam logic [MAX_DIES-1:0] PRESENT = MAX_DIES'((65'd1 << NUM_DIES) - 1);
  localparam logic [MAX_PLANES-1:0] PLANES = MAX_PLANES'((1 << NUM_PLANES) - 1);
  localparam int OUTSTANDING_W = 16;
  localparam int ENTRY_BYTES_W = 4;
  localparam int SLOT_COUNT_W = 3;

  typedef enum logic [3:0] {
    LOAD_IDLE,
    LOAD_MEMBERS_ASK,
    LOAD_MEMBERS_TAKE,
    LOAD_DIES,
    LOAD_PLACE,
    LOAD_ISSUE,
    LOAD_DRAIN,
    LOAD_DONE,
    LOAD_FAIL
  } load_state_e;

  typedef enum logic [2:0] {
    PART_MAP,
    PART_BITMAP,
    PART_BAD_BLOCK,
    PART_READ_COUNT,
    PART_TABLE,
    PART_END
  } part_e;

  load_state_e                      state_r;
  logic                             error_r;

  // image part being read
  part_e                            part_r;
  logic        [        PART_W-1:0] part_left_r;
  logic        [   DRAM_PAGE_W-1:0] part_page_r;
  logic        [          SB_W-1:0] bitmap_sb_r;
  logic        [   DRAM_PAGE_W-1:0] bitmap_page_r;
  part_e                            part_next;
  logic        [        PART_W-1:0] left_next;
  logic        [   DRAM_PAGE_W-1:0] page_next;

  // page being read
  logic        [               1:0] checkpoint_r;
  logic        [ MEMBER_MASK_W-1:0] members_r;
  logic        [      MAX_DIES-1:0] member_dies_r;
  logic                             members_high_r;
  logic        [          WL_W-1:0] wl_r;
  logic        [         DIE_W-1:0] die_r;
  logic        [       PLANE_W-1:0] plane_r;
  logic        [       LEVEL_W-1:0] level_r;
  logic        [        SLOT_W-1:0] first_r;
  logic        [    MAX_PLANES-1:0] die_planes;
  logic        [    MAX_PLANES-1:0] next_planes;
  logic        [           DIE_W:0] next_die;
  /* verilator lint_off UNUSEDSIGNAL */
  // a checkpoint superblock always has a member die
  logic        [           DIE_W:0] first_die;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    MAX_PLANES-1:0] first_planes;
  logic        [  SLOT_COUNT_W-1:0] room;
  logic        [  SLOT_COUNT_W-1:0] count;
  logic        [SLOTS_PER_PAGE-1:0] slots;
  logic                             page_end;
  logic                             part_end;

  logic        [ OUTSTANDING_W-1:0] outstanding_r;
  logic                             issue;
  logic                             ar_take;

  assign die_planes = members_r[{die_r, 2'b00}+:MAX_PLANES] & PLANES;
  assign next_die = die_from(member_dies_r, (DIE_W + 1)'(die_r) + 1'b1);
  assign first_die = die_from(member_dies_r, '0);
  assign first_planes = members_r[{first_die[DIE_W-1:0], 2'b00}+:MAX_PLANES] & PLANES;
  assign next_planes = members_r[{next_die[DIE_W-1:0], 2'b00}+:MAX_PLANES] & PLANES;

  // slots of this page that belong to the current part
  assign room = SLOT_COUNT_W'(unsigned'(SLOTS_PER_PAGE)) - SLOT_COUNT_W'(first_r);
  assign count = (part_left_r < PART_W'(room)) ? SLOT_COUNT_W'(part_left_r) : room;
  assign slots = SLOTS_PER_PAGE'(((5'd1 << count) - 1'b1) << first_r);
  assign page_end = count == room;
  assign part_end = part_left_r == PART_W'(count);

  assign issue = o_die_valid && i_die_ready;
  assign ar_take = o_dram_ar_valid && i_dram_ar_ready;

  always_comb begin
    o_die = '0;
    o_die.die = die_r;
    o_die.first = 1'b1;
    o_die.last = 1'b1;
    o_die.data = read_header(
      die_r,
      '0,
      MAX_PLANES'(1'b1) << plane_r,
      i_sbs[checkpoint_r],
      wl_page(
        wl_r, level_r
      ),
      slots,
      page_address(
        part_page_r)
    );
  end

  assign o_die_valid = state_r == LOAD_ISSUE && i_die_ready_bits[die_r] && !i_die_open[die_r];

  // member mask of the checkpoint superblock, two entries after its position entry
  always_comb begin
    o_dram_ar = '0;
    o_dram_ar.addr = page_address(i_root_page);
    o_dram_ar.addr[ENTRY_BYTES_W+:7] = 7'(unsigned'(ROOT_CHECKPOINT_ENTRY + 1)) +
        7'({checkpoint_r, 1'b0}) + 7'(checkpoint_r);
    o_dram_ar.len = AXI_LEN_W'(1);
  end

  assign o_dram_ar_valid = state_r == LOAD_MEMBERS_ASK;

  // the part after the current one
  always_comb begin
    part_next = PART_END;
    left_next = '0;
    page_next = '0;
    case (part_r)
      PART_MAP, PART_BITMAP: begin
        if (part_r == PART_BITMAP && bitmap_sb_r != LAST_SB) begin
          part_next = PART_BITMAP;
          left_next = BITMAP_SLOTS;
          page_next = bitmap_page_r + BITMAP_SB_PAGES;
        end else if (part_r == PART_MAP) begin
          part_next = PART_BITMAP;
          left_next = BITMAP_SLOTS;
          page_next = i_bitmap_page;
        end else begin
          part_next = PART_BAD_BLOCK;
          left_next = BAD_BLOCK_SLOTS;
          page_next = i_bad_block_page;
        end
      end
      PART_BAD_BLOCK: begin
        part_next = PART_READ_COUNT;
        left_next = READ_COUNT_SLOTS;
        page_next = i_read_count_page;
      end
      PART_READ_COUNT: begin
        part_next = PART_TABLE;
        left_next = TABLE_SLOTS;
        page_next = i_table_page;
      end
      PART_TABLE, PART_END: ;
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LOAD_IDLE;
      error_r <= 1'b0;
      part_r <= PART_END;
      part_left_r <= '0;
      part_page_r <= '0;
      bitmap_sb_r <= '0;
      bitmap_page_r <= '0;
      checkpoint_r <= '0;
      members_high_r <= 1'b0;
      wl_r <= '0;
      die_r <= '0;
      plane_r <= '0;
      level_r <= '0;
      first_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (i_status_valid && i_status.result != DIE_OK) begin
        error_r <= 1'b1;
      end
      outstanding_r <= outstanding_r + (issue ? OUTSTANDING_W'(count) : '0) -
          OUTSTANDING_W'(i_status_valid);

      case (state_r)
        LOAD_IDLE, LOAD_DONE, LOAD_FAIL: begin
          if (i_start) begin
            state_r <= LOAD_MEMBERS_ASK;
            error_r <= 1'b0;
            checkpoint_r <= '0;
            bitmap_sb_r <= '0;
            bitmap_page_r <= i_bitmap_page;
            if (i_fresh) begin
              part_r <= PART_BAD_BLOCK;
              part_left_r <= BAD_BLOCK_SLOTS;
              part_page_r <= i_bad_block_page;
            end else begin
              part_r <= PART_MAP;
              part_left_r <= MAP_SLOTS;
              part_page_r <= i_map_page;
            end
          end else if (state_r != LOAD_IDLE) begin
            state_r <= LOAD_IDLE;
          end
        end

        LOAD_MEMBERS_ASK: begin
          members_high_r <= 1'b0;
          if (ar_take) begin
            state_r <= LOAD_MEMBERS_TAKE;
          end
        end

        LOAD_MEMBERS_TAKE: begin
          if (i_dram_r_valid) begin
            members_high_r <= 1'b1;
            if (i_dram_r.resp != AXI_RESP_OKAY) begin
              error_r <= 1'b1;
            end
            if (i_dram_r.last) begin
              state_r <= LOAD_DIES;
            end
          end
        end

        LOAD_DIES: begin
          state_r <= LOAD_PLACE;
        end

        LOAD_PLACE: begin
          state_r <= LOAD_ISSUE;
          wl_r <= '0;
          level_r <= '0;
          first_r <= '0;
          die_r <= first_die[DIE_W-1:0];
          plane_r <= lowest_plane(first_planes);
        end

        LOAD_ISSUE: begin
          if (error_r) begin
            state_r <= LOAD_DRAIN;
          end else if (issue) begin
            part_left_r <= part_left_r - PART_W'(count);
            part_page_r <= part_page_r + DRAM_PAGE_W'(count);
            if (part_end) begin
              part_r <= part_next;
              part_left_r <= left_next;
              part_page_r <= page_next;
              if (part_r == PART_BITMAP) begin
                bitmap_sb_r   <= bitmap_sb_r + 1'b1;
                bitmap_page_r <= page_next;
              end
              if (part_r == PART_TABLE) begin
                state_r <= LOAD_DRAIN;
              end
            end

            // next page over the member planes in stream order
            first_r <= page_end ? '0 : first_r + SLOT_W'(count);
            if (page_end) begin
              level_r <= level_r + 1'b1;
              if (level_r == LEVEL_W'(unsigned'(LEVELS - 1))) begin
                level_r <= '0;
                if (plane_after(die_planes, plane_r) != plane_r) begin
                  plane_r <= plane_after(die_planes, plane_r);
                end else if (!next_die[DIE_W]) begin
                  die_r   <= next_die[DIE_W-1:0];
                  plane_r <= lowest_plane(next_planes);
                end else if (wl_r != LAST_WL) begin
                  wl_r <= wl_r + 1'b1;
                  die_r <= first_die[DIE_W-1:0];
                  plane_r <= lowest_plane(first_planes);
                end else if (!part_end || part_r != PART_TABLE) begin
                  checkpoint_r <= checkpoint_r + 1'b1;
                  if (3'(checkpoint_r) + 1'b1 == i_sbs_used) begin
                    error_r <= 1'b1;
                    state_r <= LOAD_DRAIN;
                  end else begin
                    state_r <= LOAD_MEMBERS_ASK;
                  end
                end
              end
            end
          end
        end

        LOAD_DRAIN: begin
          if (outstanding_r == '0 && !i_status_valid) begin
            state_r <= error_r ? LOAD_FAIL : LOAD_DONE;
          end
        end

        default: state_r <= LOAD_IDLE;
      endcase
    end
  end

  // member mask and the dies it covers
  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_MEMBERS_TAKE && i_dram_r_valid) begin
      if (!members_high_r) begin
        members_r[AXI_DATA_W-1:0] <= i_dram_r.data;
      end else begin
        members_r[MEMBER_MASK_W-1:AXI_DATA_W] <= i_dram_r.data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_DIES) begin
      for (int die = 0; die < MAX_DIES; die++) begin
        member_dies_r[die] <= PRESENT[die] && (members_r[die*MAX_PLANES+:MAX_PLANES] & PLANES) != '0;
      end
    end
  end

  assign o_done = state_r == LOAD_DONE;
  assign o_fail = state_r == LOAD_FAIL;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_die_valid |-> slots != '0)
  else $error("checkpoint read with no slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_die_valid |-> die_planes[plane_r])
  else $error("checkpoint read of a plane outside the member mask");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_status_valid |-> outstanding_r != '0)
  else $error("checkpoint read status with nothing outstanding");
`endif

endmodule
