package dcf_mount_pkg;

  import dcf_pkg::*;

  // full tail-check reads land in the four scratch pages below the working pages
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_MOUNT_TAIL = DRAM_PAGE_W'(12'h1f8);

  // failed mount pads under the committed checkpoint, one entry per 16 bytes
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_MOUNT_RETIRED = DRAM_PAGE_W'(12'h1f7);
  localparam int RETIRED_ENTRIES = 256;
  localparam int RETIRED_COUNT_W = $clog2(RETIRED_ENTRIES + 1);
  localparam logic [15:0] RETIRED_MAGIC = 16'hd5f3;

  // root slot entries
  localparam int ROOT_CHECKPOINT_ENTRY = 1;
  localparam int ROOT_STREAM_ENTRY = 13;
  localparam int ROOT_RESUME_ENTRY = 22;
  localparam int ROOT_EXCLUDED_ENTRY = 94;
  localparam int POSITION_ENTRIES = 3;

  typedef struct packed {
    logic [15:0]      magic;
    logic [SEQ_W-1:0] root_seq;
    logic [SEQ_W-1:0] s0;
    logic [6:0]       dies;
    logic [2:0]       planes;
    logic [10:0]      sbs;
    logic [9:0]       wls;
    logic [2:0]       checkpoint_sbs;
    logic             fresh;
    logic [12:0]      reserved;
  } root_header_t;

  typedef struct packed {
    logic [RECORD_W-16-SEQ_W-$bits(media_fail_t)-1:0] reserved;
    media_fail_t                                      fail;
    logic [SEQ_W-1:0]                                 s0;
    logic [15:0]                                      magic;
  } retired_pad_t;

  typedef struct packed {
    logic [SB_W-1:0]  sb;
    logic [WL_W-1:0]  wl;
    logic [DIE_W-1:0] die;
    logic             valid;
    logic [100:0]     reserved;
  } position_entry_t;

  // lowest set bit at or above a die
  function automatic logic [DIE_W:0] die_from(input logic [MAX_DIES-1:0] dies,
                                              input logic [DIE_W:0] start);
    logic [DIE_W:0] found;
    found = {1'b1, DIE_W'(0)};
    for (int die = MAX_DIES - 1; die >= 0; die--) begin
      if (dies[die] && die >= int'(start)) begin
        found = (DIE_W + 1)'(unsigned'(die));
      end
    end
    return found;
  endfunction

  // next lower plane of a mask, or the plane itself when there is none
  function automatic logic [PLANE_W-1:0] plane_below(input logic [MAX_PLANES-1:0] planes,
                                                     input logic [PLANE_W-1:0] current);
    logic [PLANE_W-1:0] found;
    found = current;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (planes[plane] && plane < int'(current)) begin
        found = PLANE_W'(unsigned'(plane));
      end
    end
    return found;
  endfunction

  // one 4 KiB page to a byte address
  function automatic logic [AXI_ADDR_W-1:0] page_address(input logic [DRAM_PAGE_W-1:0] page);
    return {page, 12'h000};
  endfunction

  function automatic die_header_t read_header(
      input logic [DIE_W-1:0] die, input logic [DIE_CTX_W-DIE_UNIT_W-1:0] index,
      input logic [MAX_PLANES-1:0] planes, input logic [BLOCK_W-1:0] block,
      input logic [PAGE_W-1:0] page, input logic [SLOTS_PER_PAGE-1:0] slots,
      input logic [AXI_ADDR_W-1:0] dram_addr);
    die_header_t header;
    header           = '0;
    header.kind      = DIE_READ;
    header.die       = die;
    header.ctx.unit  = DIE_UNIT_MOUNT;
    header.ctx.index = index;
    header.to_dram   = 1'b1;
    header.planes    = planes;
    header.block     = block;
    header.page      = page;
    header.slots     = slots;
    header.dram_addr = dram_addr;
    return header;
  endfunction

endpackage
