module dcf_checkpoint_die
  import dcf_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_SBS  = MAX_SBS,
    parameter int NUM_WLS  = MAX_WLS,
    parameter int NUM_LBAS = MAX_LBAS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [  DRAM_PAGE_W-1:0] i_map_page,
    input  logic        [  DRAM_PAGE_W-1:0] i_bitmap_page,
    input  logic        [  DRAM_PAGE_W-1:0] i_bad_block_page,
    input  logic        [  DRAM_PAGE_W-1:0] i_read_count_page,
    input  logic        [  DRAM_PAGE_W-1:0] i_scratch_page,
    input  logic                            i_image_start,
    input  logic                            i_fresh,
    output logic                            o_image_end,
    input  logic                            i_erase_valid,
    input  logic        [         SB_W-1:0] i_erase_block,
    input  logic        [MEMBER_MASK_W-1:0] i_erase_planes,
    input  logic                            i_program_valid,
    input  logic        [         SB_W-1:0] i_program_block,
    input  logic        [MEMBER_MASK_W-1:0] i_program_members,
    input  logic                            i_root_valid,
    input  logic        [         SB_W-1:0] i_root_block,
    input  logic        [         WL_W-1:0] i_root_wl,
    input  logic        [        DIE_W-1:0] i_root_die,
    input  logic                            i_place_root,
    input  logic        [              1:0] i_place,
    output logic                            o_busy,
    output logic        [             15:0] o_outstanding,
    input  logic                            i_clear_failures,
    output logic                            o_failed,
    output logic        [     MAX_DIES-1:0] o_failed_dies,
    output logic                            o_root_status_valid,
    output logic                            o_root_status_ok,
    output logic                            o_fail_valid,
    output logic                            o_fail_erase,
    output logic                            o_fail_root,
    output logic        [              1:0] o_fail_place,
    output logic        [         WL_W-1:0] o_fail_wl,
    input  logic        [     MAX_DIES-1:0] i_dies_ready,
    input  logic        [     MAX_DIES-1:0] i_dies_open,
    output logic                            o_die_valid,
    input  logic                            i_die_ready,
    output die_beat_t                       o_die,
    input  logic                            i_status_valid,
    output logic                            o_status_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the context, die, result and last flag of a status matter here
    input  die_status_t                     i_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  // image parts in slots, as laid out by the interface specification
  localparam int MAP_SLOTS = (NUM_LBAS + 1023) / 1024;
  localparam int BITMAP_SLOTS = (3 * NUM_WLS + 31) / 32;
  localparam int TABLE_SLOTS = (NUM_SBS + 127) / 128;
  localparam int COUNT_SLOTS = (NUM_SBS + 7) / 8;
  localparam int SB_TABLE_SLOTS = (NUM_SBS + 511) / 512;
  localparam logic [DRAM_PAGE_W-1:0] BITMAP_SB_PAGES = DRAM_PAGE_W'(64);
  localparam int LEFT_W = 32;
  localparam logic [LEFT_W-1:0] LEFT_ONE = LEFT_W'(1);

  localparam logic [DIE_W-1:0] LAST_DIE = DIE_W'(NUM_DIES - 1);
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [SB_W-1:0] LAST_SB = SB_W'(NUM_SBS - 1);
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(LEVELS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS_PER_PAGE - 1);
  localparam logic [DWL_SLOT_W-1:0] ROOT_LAST_POSITION = DWL_SLOT_W'(LEVELS * SLOTS_PER_PAGE - 1);
  localparam logic [MAX_PLANES-1:0] ROOT_PLANES = MAX_PLANES'(1);
  localparam logic [LBA_W-1:0] NO_LBA = '1;

  // context index {kind, place, word line}, with the die taken from the status
  localparam int KIND_W = 1;
  localparam int PLACE_W = 2;
  localparam int INDEX_W = DIE_CTX_W - DIE_UNIT_W;
  localparam logic [KIND_W-1:0] KIND_IMAGE = 1'b0;
  localparam logic [KIND_W-1:0] KIND_ROOT = 1'b1;

  typedef enum logic [2:0] {
    PART_MAP,
    PART_BITMAP,
    PART_TABLE,
    PART_COUNTS,
    PART_SB_TABLE,
    PART_END
  } part_e;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_ERASE,
    MODE_PROGRAM,
    MODE_ROOT
  } mode_e;

  mode_e                           mode_r;
  logic        [         SB_W-1:0] block_r;
  logic        [       KIND_W-1:0] kind_r;
  logic        [      PLACE_W-1:0] place_r;
  logic        [MEMBER_MASK_W-1:0] planes_r;
  logic        [        DIE_W-1:0] die_r;
  logic        [         WL_W-1:0] wl_r;
  logic                            header_sent_r;
  logic        [      PLANE_W-1:0] plane_r;
  logic        [      LEVEL_W-1:0] level_r;
  logic        [       SLOT_W-1:0] slot_r;
  logic        [   DWL_SLOT_W-1:0] root_position_r;
  logic        [   MAX_PLANES-1:0] die_planes;
  logic                            die_member;
  logic                            die_last;
  logic                            transfer;
  logic                            slot_last;
  logic                            command_last;

  // image walker
  part_e                           part_r;
  logic        [       LEFT_W-1:0] left_r;
  logic        [  DRAM_PAGE_W-1:0] page_r;
  logic        [         SB_W-1:0] bitmap_sb_r;
  logic        [  DRAM_PAGE_W-1:0] bitmap_next_r;
  logic                            image_slot;
  logic                            walker_step;

  // statuses
  logic        [             15:0] outstanding_r;
  logic                            status_last;
  logic                            status_failed;
  logic        [       KIND_W-1:0] status_kind;

  die_header_t                     header;
  die_slot_t                       slot;

  assign die_planes = (mode_r == MODE_ROOT) ? ROOT_PLANES : planes_r[{die_r, 2'b00}+:MAX_PLANES];
  assign die_member = die_planes != '0;
  assign die_last   = die_r == LAST_DIE;

  // walker over the image parts
  assign image_slot = part_r != PART_END;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= PART_END;
      left_r <= '0;
      page_r <= '0;
      bitmap_sb_r <= '0;
      bitmap_next_r <= '0;
    end else if (i_image_start) begin
      bitmap_sb_r   <= '0;
      bitmap_next_r <= i_bitmap_page + BITMAP_SB_PAGES;
      if (i_fresh) begin
        part_r <= PART_TABLE;
        left_r <= LEFT_W'(TABLE_SLOTS);
        page_r <= i_bad_block_page;
      end else begin
        part_r <= PART_MAP;
        left_r <= LEFT_W'(MAP_SLOTS);
        page_r <= i_map_page;
      end
    end else if (walker_step) begin
      page_r <= page_r + 1'b1;
      left_r <= left_r - 1'b1;
      if (left_r == LEFT_ONE) begin
        case (part_r)
          PART_MAP: begin
            part_r <= PART_BITMAP;
            left_r <= LEFT_W'(BITMAP_SLOTS);
            page_r <= i_bitmap_page;
          end
          PART_BITMAP: begin
            if (bitmap_sb_r != LAST_SB) begin
              bitmap_sb_r <= bitmap_sb_r + 1'b1;
              bitmap_next_r <= bitmap_next_r + BITMAP_SB_PAGES;
              left_r <= LEFT_W'(BITMAP_SLOTS);
              page_r <= bitmap_next_r;
            end else begin
              part_r <= PART_TABLE;
              left_r <= LEFT_W'(TABLE_SLOTS);
              page_r <= i_bad_block_page;
            end
          end
          PART_TABLE: begin
            part_r <= PART_COUNTS;
            left_r <= LEFT_W'(COUNT_SLOTS);
            page_r <= i_read_count_page;
          end
          PART_COUNTS: begin
            part_r <= PART_SB_TABLE;
            left_r <= LEFT_W'(SB_TABLE_SLOTS);
            page_r <= i_scratch_page;
          end
          PART_SB_TABLE, PART_END: part_r <= PART_END;
          default: part_r <= PART_END;
        endcase
      end
    end
  end

  assign o_image_end = !image_slot;

  // command sequencing
  assign transfer = o_die_valid && i_die_ready;
  assign slot_last = (mode_r == MODE_ROOT) ? root_position_r == ROOT_LAST_POSITION :
      (plane_r == highest_plane(
      die_planes
  ) && level_r == LAST_LEVEL && slot_r == LAST_SLOT);
  assign command_last = (mode_r == MODE_ERASE) || (header_sent_r && slot_last);
  assign walker_step = transfer && mode_r == MODE_PROGRAM && header_sent_r && image_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      header_sent_r <= 1'b0;
    end else begin
      case (mode_r)
        MODE_IDLE: begin
          header_sent_r <= 1'b0;
          if (i_erase_valid) begin
            mode_r <= MODE_ERASE;
          end else if (i_program_valid) begin
            mode_r <= MODE_PROGRAM;
          end else if (i_root_valid) begin
            mode_r <= MODE_ROOT;
          end
        end
        MODE_ERASE: begin
          if ((!die_member || transfer) && die_last) begin
            mode_r <= MODE_IDLE;
          end
        end
        MODE_PROGRAM: begin
          // die word lines past the end of the image are not programmed
          if (!header_sent_r && !image_slot) begin
            mode_r <= MODE_IDLE;
          end else if (transfer && !header_sent_r) begin
            header_sent_r <= 1'b1;
          end else if ((transfer && command_last) || (!header_sent_r && !die_member)) begin
            header_sent_r <= 1'b0;
            if (die_last && wl_r == LAST_WL) begin
              mode_r <= MODE_IDLE;
            end
          end
        end
        MODE_ROOT: begin
          if (transfer && !header_sent_r) begin
            header_sent_r <= 1'b1;
          end else if (transfer && command_last) begin
            header_sent_r <= 1'b0;
            mode_r <= MODE_IDLE;
          end
        end
        default: mode_r <= MODE_IDLE;
      endcase
    end
  end

  // die, word line and position counters
  always_ff @(posedge i_clk) begin
    if (mode_r == MODE_IDLE) begin
      die_r <= '0;
      wl_r <= '0;
      plane_r <= '0;
      level_r <= '0;
      slot_r <= '0;
      root_position_r <= '0;
      kind_r <= i_place_root ? KIND_ROOT : KIND_IMAGE;
      place_r <= i_place;
      if (i_erase_valid) begin
        block_r  <= i_erase_block;
        planes_r <= i_erase_planes;
      end else if (i_program_valid) begin
        block_r  <= i_program_block;
        planes_r <= i_program_members;
      end else if (i_root_valid) begin
        block_r <= i_root_block;
        wl_r    <= i_root_wl;
        die_r   <= i_root_die;
      end
    end else if (mode_r == MODE_ERASE) begin
      if (!die_member || transfer) begin
        die_r <= die_r + 1'b1;
      end
    end else if (mode_r == MODE_PROGRAM) begin
      if (transfer && !header_sent_r) begin
        plane_r <= lowest_plane(die_planes);
        level_r <= '0;
        slot_r  <= '0;
      end else if ((transfer && command_last) || (!header_sent_r && !die_member)) begin
        die_r <= die_last ? '0 : die_r + 1'b1;
        if (die_last) begin
          wl_r <= wl_r + 1'b1;
        end
      end else if (transfer) begin
        slot_r <= slot_r + 1'b1;
        if (slot_r == LAST_SLOT) begin
          level_r <= level_r + 1'b1;
          if (level_r == LAST_LEVEL) begin
            level_r <= '0;
            plane_r <= plane_after(die_planes, plane_r);
          end
        end
      end
    end else if (mode_r == MODE_ROOT) begin
      if (transfer && header_sent_r) begin
        root_position_r <= root_position_r + 1'b1;
      end
    end
  end

  assign o_busy = mode_r != MODE_IDLE;

  // beats
  always_comb begin
    header = '0;
    header.die = die_r;
    header.ctx.unit = DIE_UNIT_CKPT;
    header.ctx.index = {kind_r, place_r, wl_r};
    header.planes = die_planes;
    header.block = block_r;
    if (mode_r == MODE_ERASE) begin
      header.kind = DIE_ERASE;
    end else begin
      header.kind = DIE_PROGRAM;
      header.page = wl_page(wl_r, '0);
    end

    slot = '0;
    slot.source = SOURCE_PAD;
    slot.oob_lba = NO_LBA;
    if (mode_r == MODE_ROOT) begin
      if (root_position_r == '0) begin
        slot.source = SOURCE_DRAM;
        slot.dram_addr = {i_scratch_page + SCRATCH_ROOT_STAGING, 12'h000};
      end
    end else if (image_slot) begin
      slot.source = SOURCE_DRAM;
      slot.dram_addr = {page_r, 12'h000};
    end
  end

  // A first beat waits for its die to be ready and not open, and later beats are held until taken.
  always_comb begin
    o_die_valid = 1'b0;
    case (mode_r)
      MODE_ERASE: o_die_valid = die_member && i_dies_ready[die_r] && !i_dies_open[die_r];
      MODE_PROGRAM, MODE_ROOT: begin
        if (header_sent_r) begin
          o_die_valid = 1'b1;
        end else begin
          o_die_valid = die_member && i_dies_ready[die_r] && !i_dies_open[die_r] &&
              (mode_r == MODE_ROOT || image_slot);
        end
      end
      MODE_IDLE: o_die_valid = 1'b0;
      default: o_die_valid = 1'b0;
    endcase
    o_die_valid = o_die_valid && i_rst_n;
  end

  assign o_die.die = die_r;
  assign o_die.first = !header_sent_r;
  assign o_die.last = command_last;
  assign o_die.data = header_sent_r ? DIE_BEAT_W'(slot) : DIE_BEAT_W'(header);

  // statuses and failures
  assign o_status_ready = i_rst_n;
  assign status_last = i_status_valid && i_status.last;
  assign status_failed = status_last && i_status.result != DIE_OK;
  assign status_kind = i_status.ctx.index[INDEX_W-1-:KIND_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      o_failed <= 1'b0;
      o_failed_dies <= '0;
    end else begin
      outstanding_r <= outstanding_r + 16'(transfer && command_last) - 16'(status_last);
      if (i_clear_failures) begin
        o_failed <= 1'b0;
        o_failed_dies <= '0;
      end else if (status_failed) begin
        o_failed <= 1'b1;
        o_failed_dies[i_status.die] <= 1'b1;
      end
    end
  end

  assign o_outstanding = outstanding_r;
  // Root superblock erases carry the root kind as well, and all their statuses are in before the
  // first root program of that superblock is sent.
  assign o_root_status_valid = status_last && status_kind == KIND_ROOT && i_rst_n;
  assign o_root_status_ok = i_status.result == DIE_OK;

  // failed commands, for retirement
  assign o_fail_valid = status_failed && i_rst_n;
  assign o_fail_erase = i_status.result == DIE_ERASE_FAIL;
  assign o_fail_root = status_kind == KIND_ROOT;
  assign o_fail_place = i_status.ctx.index[WL_W+:PLACE_W];
  assign o_fail_wl = i_status.ctx.index[WL_W-1:0];

`ifndef SYNTHESIS
  if (KIND_W + PLACE_W + WL_W != INDEX_W) begin : g_index_check
    $error("checkpoint context index does not fill the unit's index field");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_die_valid && !i_die_ready && !o_die.first |=> o_die_valid && $stable(o_die))
  else $error("checkpoint beat changed while stalled");

  assert property (o_die_valid |-> int'(o_die.die) < NUM_DIES)
  else $error("checkpoint command for an absent die");

  assert property (status_last |-> outstanding_r != '0 || (transfer && command_last))
  else $error("checkpoint status with no command outstanding");

  assert property ((i_erase_valid || i_program_valid || i_root_valid) |-> mode_r == MODE_IDLE)
  else $error("checkpoint die request while busy");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_die_valid && !o_root_status_valid &&
                   !o_fail_valid)
  else $error("checkpoint die client active during reset");
`endif

endmodule
