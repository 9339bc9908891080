package dcf_pkg;

  // physical address fields
  localparam int DIE_W = 6;
  localparam int PLANE_W = 2;
  localparam int BLOCK_W = 10;
  localparam int PAGE_W = 11;
  localparam int SLOT_W = 2;
  localparam int PPA_W = DIE_W + PLANE_W + BLOCK_W + PAGE_W + SLOT_W;
  localparam int ENTRY_W = PPA_W + 1;

  // full-size geometry
  localparam int MAX_DIES = 64;
  localparam int MAX_PLANES = 4;
  localparam int MAX_SBS = 1024;
  localparam int MAX_WLS = 682;
  localparam int MAX_LBAS = 1_875_000_000;
  localparam int CHANNELS = 16;
  localparam int LEVELS = 3;
  localparam int SLOTS_PER_PAGE = 4;
  localparam int DWL_SLOTS = MAX_PLANES * LEVELS * SLOTS_PER_PAGE;
  localparam int SB_W = BLOCK_W;
  localparam int WL_W = 10;
  localparam int LEVEL_W = 2;
  localparam int DWL_SLOT_W = 6;
  localparam int ROOT_SBS = 2;

  // host interface widths
  localparam int LBA_W = 32;
  localparam int MAP_INDEX_W = 31;
  localparam int NLB_W = 16;
  localparam int TAG_W = 8;
  localparam int HANDLE_W = 16;
  localparam int CMDS = 256;

  // bookkeeping widths
  localparam int SEQ_W = 32;
  localparam int COUNT_W = 22;
  localparam int STREAMS = 3;
  localparam int STREAM_W = 2;
  localparam int GENERATIONS = 8;
  localparam int BUCKETS = 64;

  // map cache geometry
  localparam int LINE_ENTRIES = 16;
  localparam int LINE_OFFSET_W = 4;
  localparam int SETS = 256;
  localparam int SET_W = 8;
  localparam int WAYS = 8;
  localparam int WAY_W = 3;
  localparam int MAP_TAG_W = MAP_INDEX_W - SET_W - LINE_OFFSET_W;
  localparam int MSHRS = 32;
  localparam int MSHR_W = 5;
  localparam int ECC_W = 7;
  localparam int CODEWORD_W = ENTRY_W + ECC_W;

  // dram port
  localparam int AXI_ADDR_W = 34;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int AXI_LEN_W = 8;
  localparam int DRAM_PAGE_W = AXI_ADDR_W - 12;

  // register port
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // die port
  localparam int DIE_CTX_W = 16;
  localparam int DIE_UNIT_W = 3;
  localparam int DIE_BEAT_W = 128;
  localparam int CORRECTED_W = 8;

  // records and summaries
  localparam int RECORD_W = 128;
  localparam int RECORDS_PER_SUMMARY = 255;
  localparam logic [15:0] SUMMARY_MAGIC = 16'hd5f1;

  // physical slot address
  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [PLANE_W-1:0] plane;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
    logic [SLOT_W-1:0]  slot;
  } ppa_t;

  // map entry, zero means unmapped
  typedef struct packed {
    logic poison;
    ppa_t ppa;
  } entry_t;

  localparam entry_t ENTRY_UNMAPPED = '0;

  // host command
  typedef enum logic [1:0] {
    HOST_READ  = 2'd0,
    HOST_WRITE = 2'd1,
    HOST_TRIM  = 2'd2,
    HOST_FLUSH = 2'd3
  } host_op_e;

  typedef struct packed {
    host_op_e         op;
    logic [TAG_W-1:0] tag;
    logic [LBA_W-1:0] lba;
    logic [NLB_W-1:0] nlb;
    logic             cold;
  } host_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [HANDLE_W-1:0] handle;
  } write_handle_t;

  // host status, shared by read results and completions
  typedef enum logic [3:0] {
    STATUS_OK            = 4'd0,
    STATUS_UNWRITTEN     = 4'd1,
    STATUS_POISONED      = 4'd2,
    STATUS_UNCORRECTABLE = 4'd3,
    STATUS_LBA_RANGE     = 4'd4,
    STATUS_ZERO_LENGTH   = 4'd5,
    STATUS_DUPLICATE_TAG = 4'd6,
    STATUS_NOT_READY     = 4'd7
  } host_status_e;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [NLB_W-1:0]    offset;
    logic [HANDLE_W-1:0] handle;
    host_status_e        status;
  } read_result_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    host_status_e     status;
  } completion_t;

  // buffer manager stream
  typedef enum logic {
    BUFFER_RETAIN  = 1'b0,
    BUFFER_RELEASE = 1'b1
  } buffer_op_e;

  typedef struct packed {
    buffer_op_e          op;
    logic [HANDLE_W-1:0] handle;
  } buffer_msg_t;

  // map operations
  typedef enum logic [1:0] {
    MAP_LOOKUP = 2'd0,
    MAP_UPDATE = 2'd1,
    MAP_CAS    = 2'd2,
    MAP_TRIM   = 2'd3
  } map_op_e;

  typedef enum logic [1:0] {
    MAP_CLIENT_FRONTEND = 2'd0,
    MAP_CLIENT_ALLOC    = 2'd1,
    MAP_CLIENT_HEALTH   = 2'd2
  } map_client_e;

  localparam int MAP_CLIENTS = 3;
  localparam int MAP_REQ_ID_W = 16;

  typedef struct packed {
    map_op_e                  op;
    map_client_e              client;
    logic [MAP_REQ_ID_W-1:0]  id;
    logic [MAP_INDEX_W-1:0]   lba;
    logic [LINE_OFFSET_W-1:0] last;
    entry_t                   expected;
    entry_t                   desired;
  } map_req_t;

  typedef struct packed {
    map_client_e             client;
    logic [MAP_REQ_ID_W-1:0] id;
    logic                    changed;
    logic [SEQ_W-1:0]        seq;
    entry_t                  previous;
  } map_resp_t;

  // journal records
  typedef enum logic [3:0] {
    CONTROL_OPEN      = 4'd1,
    CONTROL_RETIRE    = 4'd2,
    CONTROL_MOUNT_PAD = 4'd3
  } control_kind_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             control;
    logic [30:0]      lba;
    entry_t           previous;
    entry_t           desired;
  } map_record_t;

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                control;
    control_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    logic [SB_W-1:0]     sb;
    logic [1:0]          chunk;
    logic [DIE_W-1:0]    die;
    logic [PLANE_W-1:0]  plane;
    logic [4:0]          reserved;
    logic [63:0]         payload;
  } control_record_t;

  typedef struct packed {
    logic [15:0]         magic;
    logic [STREAM_W-1:0] stream;
    logic                mount_pad;
    logic                previous_dropped;
    logic [SB_W-1:0]     sb;
    logic [WL_W-1:0]     wl;
    logic [DIE_W-1:0]    die;
    logic [7:0]          records;
    logic [5:0]          summary_index;
    logic [5:0]          summaries;
    logic [SEQ_W-1:0]    first_seq;
    logic [29:0]         reserved;
  } summary_header_t;

  // die command port
  typedef enum logic [1:0] {
    DIE_READ    = 2'd0,
    DIE_PROGRAM = 2'd1,
    DIE_ERASE   = 2'd2
  } die_cmd_e;

  typedef enum logic [2:0] {
    DIE_UNIT_FRONTEND = 3'd0,
    DIE_UNIT_ALLOC    = 3'd1,
    DIE_UNIT_GC       = 3'd2,
    DIE_UNIT_HEALTH   = 3'd3,
    DIE_UNIT_CKPT     = 3'd4,
    DIE_UNIT_MOUNT    = 3'd5
  } die_unit_e;

  typedef struct packed {
    die_unit_e                       unit;
    logic [DIE_CTX_W-DIE_UNIT_W-1:0] index;
  } die_ctx_t;

  typedef enum logic [1:0] {
    SOURCE_HANDLE = 2'd0,
    SOURCE_DRAM   = 2'd1,
    SOURCE_PAD    = 2'd2
  } slot_source_e;

  // header beat of every die command
  typedef struct packed {
    die_cmd_e                  kind;
    logic [DIE_W-1:0]          die;
    die_ctx_t                  ctx;
    logic                      priority_read;
    logic                      to_dram;
    logic [MAX_PLANES-1:0]     planes;
    logic [BLOCK_W-1:0]        block;
    logic [PAGE_W-1:0]         page;
    logic [SLOTS_PER_PAGE-1:0] slots;
    logic [AXI_ADDR_W-1:0]     dram_addr;
    logic [38:0]               reserved;
  } die_header_t;

  // one beat per programmed slot after a program header
  typedef struct packed {
    slot_source_e          source;
    logic [AXI_ADDR_W-1:0] dram_addr;
    logic [HANDLE_W-1:0]   handle;
    logic [LBA_W-1:0]      oob_lba;
    logic [SEQ_W-1:0]      oob_seq;
    logic [11:0]           reserved;
  } die_slot_t;

  typedef enum logic [2:0] {
    DIE_OK            = 3'd0,
    DIE_PROGRAM_FAIL  = 3'd1,
    DIE_ERASE_FAIL    = 3'd2,
    DIE_UNCORRECTABLE = 3'd3,
    DIE_ERASED        = 3'd4
  } die_result_e;

  typedef struct packed {
    die_ctx_t               ctx;
    logic [DIE_W-1:0]       die;
    die_result_e            result;
    logic [SLOT_W-1:0]      slot;
    logic                   last;
    logic [MAX_PLANES-1:0]  failed_planes;
    logic [CORRECTED_W-1:0] corrected;
    logic [HANDLE_W-1:0]    handle;
    logic [LBA_W-1:0]       oob_lba;
    logic [SEQ_W-1:0]       oob_seq;
  } die_status_t;

  // per-superblock state
  typedef enum logic [2:0] {
    SB_FREE       = 3'd0,
    SB_OPEN       = 3'd1,
    SB_CLOSED     = 3'd2,
    SB_COLLECTING = 3'd3,
    SB_GATED      = 3'd4,
    SB_CHECKPOINT = 3'd5,
    SB_ROOT       = 3'd6,
    SB_QUARANTINE = 3'd7
  } sb_state_e;

  typedef enum logic [1:0] {
    STREAM_HOT  = 2'd0,
    STREAM_COLD = 2'd1,
    STREAM_GC   = 2'd2
  } stream_e;

  // axi id map
  localparam logic AXI_ID_MAP_CACHE = 1'b0;

  typedef enum logic [2:0] {
    DRAM_CLIENT_VALID   = 3'd0,
    DRAM_CLIENT_JOURNAL = 3'd1,
    DRAM_CLIENT_HEALTH  = 3'd2,
    DRAM_CLIENT_CKPT    = 3'd3,
    DRAM_CLIENT_MOUNT   = 3'd4,
    DRAM_CLIENT_GC      = 3'd5,
    DRAM_CLIENT_ALLOC   = 3'd6
  } dram_client_e;

  // unit interfaces
  localparam int QUERY_LATENCY = 2;

  typedef struct packed {
    logic clear;
    ppa_t clear_ppa;
    logic set;
    ppa_t set_ppa;
  } valid_op_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [NLB_W-1:0]       offset;
    logic [MAP_INDEX_W-1:0] lba;
    logic [HANDLE_W-1:0]    handle;
    stream_e                stream;
  } write_block_t;

  typedef struct packed {
    logic                hit;
    logic [HANDLE_W-1:0] handle;
  } query_answer_t;

  typedef struct packed {
    logic [MAP_INDEX_W-1:0] lba;
    ppa_t                   victim;
    logic [HANDLE_W-1:0]    handle;
  } relocation_t;

  typedef struct packed {
    ppa_t                   victim;
    logic [MAP_INDEX_W-1:0] lba;
    logic                   success;
  } relocation_done_t;

  typedef struct packed {
    logic [MAP_INDEX_W-1:0] lba;
    ppa_t                   ppa;
  } poison_req_t;

  typedef struct packed {
    stream_e          stream;
    logic [DIE_W-1:0] die;
    logic [SB_W-1:0]  sb;
    logic [WL_W-1:0]  wl;
  } dwl_t;

  // member plane helpers
  function automatic logic [DWL_SLOT_W-1:0] good_slots(input logic [MAX_PLANES-1:0] planes);
    logic [DWL_SLOT_W-1:0] total;
    total = '0;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (planes[plane]) begin
        total = total + DWL_SLOT_W'(unsigned'(LEVELS * SLOTS_PER_PAGE));
      end
    end
    return total;
  endfunction

  function automatic logic [PLANE_W-1:0] lowest_plane(input logic [MAX_PLANES-1:0] planes);
    logic [PLANE_W-1:0] found;
    found = '0;
    for (int plane = MAX_PLANES - 1; plane >= 0; plane--) begin
      if (planes[plane]) begin
        found = PLANE_W'(unsigned'(plane));
      end
    end
    return found;
  endfunction

  function automatic logic [PLANE_W-1:0] plane_after(input logic [MAX_PLANES-1:0] planes,
                                                     input logic [PLANE_W-1:0] current);
    logic [PLANE_W-1:0] found;
    found = current;
    for (int plane = MAX_PLANES - 1; plane >= 0; plane--) begin
      if (planes[plane] && plane > int'(current)) begin
        found = PLANE_W'(unsigned'(plane));
      end
    end
    return found;
  endfunction

  function automatic logic [PLANE_W-1:0] highest_plane(input logic [MAX_PLANES-1:0] planes);
    logic [PLANE_W-1:0] found;
    found = '0;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (planes[plane]) begin
        found = PLANE_W'(unsigned'(plane));
      end
    end
    return found;
  endfunction

  // address helpers
  function automatic logic [PAGE_W-1:0] wl_page(input logic [WL_W-1:0] wl,
                                                input logic [LEVEL_W-1:0] level);
    return PAGE_W'({wl, 1'b0}) + PAGE_W'(wl) + PAGE_W'(level);
  endfunction

  function automatic logic [DWL_SLOT_W-1:0] dwl_position(input logic [PLANE_W-1:0] plane,
                                                         input logic [LEVEL_W-1:0] level,
                                                         input logic [SLOT_W-1:0] slot);
    return DWL_SLOT_W'({plane, 3'b000}) + DWL_SLOT_W'({plane, 2'b00}) +
        DWL_SLOT_W'({level, 2'b00}) + DWL_SLOT_W'(slot);
  endfunction

  function automatic logic [PPA_W-1:0] bitmap_index(input ppa_t ppa);
    return {ppa.block, ppa.page, ppa.die, ppa.plane, ppa.slot};
  endfunction

  // additions for the die port, DRAM port and valid tracker

  // die port clients, one per context unit
  localparam int DIE_CLIENTS = 6;
  localparam int DIE_CLIENT_W = 3;

  typedef struct packed {
    logic [DIE_W-1:0]      die;
    logic                  first;
    logic                  last;
    logic [DIE_BEAT_W-1:0] data;
  } die_beat_t;

  // DRAM port client channels
  // Port 0 is the map cache, whose tag is its full five-bit id. Port 1 + c is DRAM client c, which
  // uses tag[1:0] as its sub id and leaves tag[4:2] at zero. The GC engine and the allocator only
  // read, so only ports 0 to 5 have write channels.
  localparam int DRAM_PORTS = 8;
  localparam int DRAM_WRITE_PORTS = 6;
  localparam int DRAM_PORT_W = 3;
  localparam int DRAM_TAG_W = 5;
  localparam int DRAM_SUB_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [DRAM_TAG_W-1:0] tag;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } dram_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } dram_wbeat_t;

  typedef struct packed {
    logic [DRAM_TAG_W-1:0] tag;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
  } dram_rbeat_t;

  typedef struct packed {
    logic [DRAM_TAG_W-1:0] tag;
    logic [AXI_RESP_W-1:0] resp;
  } dram_bresp_t;

  // valid bitmap words
  localparam int BITMAP_BIT_W = 7;
  localparam int BITMAP_WORD_W = PPA_W - BITMAP_BIT_W;
  localparam int COUNT_DELTA_W = BITMAP_BIT_W + 2;

  // per-superblock record beside the count
  localparam int SB_GENERATION_W = 8;
  localparam int CLOSE_EPOCH_W = 8;
  localparam int SB_READERS = 3;
  localparam int SB_READER_W = 2;

  typedef struct packed {
    logic [COUNT_W-1:0]         count;
    sb_state_e                  state;
    logic                       is_protected;
    logic [SB_GENERATION_W-1:0] generation;
    logic [CLOSE_EPOCH_W-1:0]   close_epoch;
  } sb_info_t;

  typedef struct packed {
    logic [SB_W-1:0] sb;
    sb_info_t        info;
  } sb_report_t;

  // state changes asked of the valid tracker; SB_UPDATE_STATE to SB_FREE puts the superblock
  // in the free pool
  typedef enum logic [1:0] {
    SB_UPDATE_STATE     = 2'd0,
    SB_UPDATE_PROTECT   = 2'd1,
    SB_UPDATE_UNPROTECT = 2'd2
  } sb_update_e;

  typedef struct packed {
    sb_update_e      kind;
    logic [SB_W-1:0] sb;
    sb_state_e       state;
  } sb_update_t;

  // host slot grants of the GC engine to the two host streams
  localparam int GRANT_W = 26;
  localparam int HOST_STREAMS = 2;

  // refresh request from the health manager to the GC engine
  typedef struct packed {
    logic [SB_W-1:0]            sb;
    logic [SB_GENERATION_W-1:0] generation;
  } refresh_req_t;

  // read-modify-write operations on the superblock record
  typedef enum logic [2:0] {
    SB_OP_READ      = 3'd0,
    SB_OP_COUNT     = 3'd1,
    SB_OP_STATE     = 3'd2,
    SB_OP_CLOSE     = 3'd3,
    SB_OP_PROTECT   = 3'd4,
    SB_OP_UNPROTECT = 3'd5,
    SB_OP_OPEN      = 3'd6,
    SB_OP_FORMAT    = 3'd7
  } sb_op_e;

  typedef struct packed {
    sb_op_e                          kind;
    logic [SB_W-1:0]                 sb;
    logic signed [COUNT_DELTA_W-1:0] delta;
    sb_state_e                       state;
    logic [COUNT_W-1:0]              count;
    logic [CLOSE_EPOCH_W-1:0]        epoch;
    logic [SB_READER_W-1:0]          reader;
  } sb_op_t;

  // write allocator channels to the journal, valid tracker and health manager

  typedef struct packed {
    dwl_t dwl;
    logic ok;
  } dwl_done_t;

  // records = data slots whose map operation changed the entry, so the journal holds that many
  typedef struct packed {
    stream_e               stream;
    logic [DIE_W-1:0]      die;
    logic [DWL_SLOT_W-1:0] data_slots;
    logic [DWL_SLOT_W-1:0] records;
    logic [DWL_SLOT_W-1:0] summaries;
  } dwl_seal_t;

  // summary slot j (0 = last good slot, counting down) is staged at page + j
  typedef struct packed {
    stream_e                stream;
    logic [DIE_W-1:0]       die;
    logic [DRAM_PAGE_W-1:0] page;
  } dwl_staged_t;

  // names the filling die word line of a stream, for pad requests and records that set no slot
  typedef struct packed {
    stream_e          stream;
    logic [DIE_W-1:0] die;
  } dwl_ref_t;

  // program failure (whole die word line) or erase failure (wl zero)
  typedef struct packed {
    dwl_t                  dwl;
    logic [MAX_PLANES-1:0] planes;
  } media_fail_t;

  // register block: configuration out, unit status in

  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int FATAL_CAUSE_W = 4;

  typedef enum logic [FATAL_CAUSE_W-1:0] {
    FATAL_NONE            = 4'd0,
    FATAL_NO_OPEN_PLACE   = 4'd1,
    FATAL_NO_SUPERBLOCK   = 4'd2,
    FATAL_NO_ROOT         = 4'd3,
    FATAL_ROOT_PARAMETERS = 4'd4,
    FATAL_CHECKPOINT_READ = 4'd5,
    FATAL_ROOT_WRITE      = 4'd6,
    FATAL_FORMAT_CLEAR    = 4'd7,
    FATAL_SEQ_REPEATED    = 4'd8
  } fatal_cause_e;

  typedef struct packed {
    logic [DRAM_PAGE_W-1:0] map_base;
    logic [DRAM_PAGE_W-1:0] bitmap_base;
    logic [DRAM_PAGE_W-1:0] bad_block_base;
    logic [DRAM_PAGE_W-1:0] read_count_base;
    logic [DRAM_PAGE_W-1:0] journal_base;
    logic [DRAM_PAGE_W-1:0] sort_base;
    logic [DRAM_PAGE_W-1:0] sort_size;
    logic [DRAM_PAGE_W-1:0] scratch_base;
    logic [SB_W:0]          gc_start;
    logic [SB_W:0]          gc_stop;
    logic [SB_W:0]          reserve;
    logic [31:0]            erase_gate_timeout;
    logic [15:0]            read_disturb;
    logic [CORRECTED_W-1:0] corrected_limit;
    logic [15:0]            epoch_closes;
    logic [15:0]            checkpoint_opens;
    logic [SEQ_W-1:0]       seq_span_mark;
  } regs_config_t;

  typedef struct packed {
    logic            open;
    logic [WL_W-1:0] wl;
    logic [SB_W-1:0] sb;
  } stream_position_t;

  // levels from the units, indexed streams[stream_e]
  typedef struct packed {
    logic                           root_sb;
    logic                           dies_idle;
    logic                           gc_active;
    logic                           throttled;
    logic                           checkpointing;
    logic [SB_W:0]                  free_pool;
    logic [SB_W:0]                  quarantined;
    stream_position_t [STREAMS-1:0] streams;
    logic [SEQ_W-1:0]               checkpoint_seq;
    logic [SEQ_W-1:0]               root_seq;
    logic [SEQ_W-1:0]               next_seq;
  } regs_status_t;

  // last error details, latched by the register block
  typedef struct packed {
    logic                  write;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
  } dram_error_t;

  typedef struct packed {
    die_unit_e   unit;
    die_result_e result;
    ppa_t        ppa;
  } media_error_t;

  // register block: statistics, error and interrupt events

  // counts of events in one cycle, at most one of each except where the width allows more
  localparam int STAT_SLOTS_W = DWL_SLOT_W;
  localparam int STAT_POISON_W = 3;

  typedef struct packed {
    logic                     host_reads;
    logic                     host_writes;
    logic                     host_trims;
    logic                     host_flushes;
    logic                     host_read_blocks;
    logic                     host_write_blocks;
    logic [STAT_SLOTS_W-1:0]  slots_data;
    logic [STAT_SLOTS_W-1:0]  slots_relocation;
    logic [STAT_SLOTS_W-1:0]  slots_padding;
    logic [STAT_SLOTS_W-1:0]  slots_summary;
    logic [STAT_SLOTS_W-1:0]  slots_checkpoint;
    logic                     nand_reads;
    logic                     nand_programs;
    logic                     nand_erases;
    logic                     relocations;
    logic                     cas_failed;
    logic [STAT_POISON_W-1:0] poisoned;
    logic                     map_hits;
    logic                     map_misses;
  } stat_events_t;

  typedef struct packed {
    logic ecc_corrected;
    logic ecc_double;
    logic program_fail;
    logic erase_fail;
    logic uncorrectable;
    logic summary_lost;
  } error_events_t;

  // INT_STATUS bits, bit 0 last
  typedef struct packed {
    logic command_error;
    logic fatal;
    logic free_low;
    logic summary_lost;
    logic quarantine;
    logic poisoned;
    logic uncorrectable;
    logic erase_fail;
    logic program_fail;
    logic ecc_double;
    logic ecc_corrected;
    logic dram_error;
    logic checkpoint_fail;
    logic checkpoint_done;
    logic mount_fail;
    logic mount_done;
  } irq_events_t;

  // checkpoint, roots and mount

  localparam logic [15:0] ROOT_MAGIC = 16'hd5f2;
  localparam int CHECKPOINT_SBS = 4;

  // Superblocks that a checkpoint image fills at nominal capacity. The streams leave this many in
  // the pool above the reserve, so that a checkpoint can always take its image.
  function automatic int checkpoint_allowance(input int dies, input int planes, input int sbs,
                                              input int wls, input int lbas);
    int     bitmap;
    int     tables;
    longint image;
    longint capacity;
    bitmap = (3 * wls + 31) / 32;
    tables = (sbs + 127) / 128 + (sbs + 7) / 8 + (sbs + 511) / 512;
    image = (longint'(lbas) + 1023) / 1024 + longint'(sbs) * longint'(bitmap) + longint'(tables);
    capacity = longint'(LEVELS * SLOTS_PER_PAGE * planes) * longint'(dies) * longint'(wls);
    return (image >= capacity * CHECKPOINT_SBS) ? CHECKPOINT_SBS :
        int'((image + capacity - 1) / capacity);
  endfunction

  localparam int RESUME_POSITIONS = 8;
  localparam int MEMBER_MASK_W = MAX_DIES * MAX_PLANES;
  typedef logic [MEMBER_MASK_W-1:0] member_mask_t;

  // where mount resumes a stream, with the member mask its superblock was opened with and the
  // member dies that the stream passes over
  typedef struct packed {
    logic                open;
    logic [WL_W-1:0]     wl;
    logic [SB_W-1:0]     sb;
    member_mask_t        members;
    logic [MAX_DIES-1:0] skipped;
  } resume_position_t;

  // scratch pages, offsets from SCRATCH_BASE in 4 KiB pages
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_MOUNT_ROOT = DRAM_PAGE_W'(12'h1fc);
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_MOUNT_SUMMARY = DRAM_PAGE_W'(12'h1fd);
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_ROOT_STAGING = DRAM_PAGE_W'(12'h1fe);
  localparam logic [DRAM_PAGE_W-1:0] SCRATCH_HEALTH_SUMMARY = DRAM_PAGE_W'(12'h1ff);

  // a position entry of a root, with its member mask
  typedef struct packed {
    logic [SB_W-1:0]          sb;
    logic [WL_W-1:0]          wl;
    logic [DIE_W-1:0]         die;
    logic                     valid;
    logic [MEMBER_MASK_W-1:0] members;
  } root_position_t;

  // where the next root goes, found by mount's root search
  typedef struct packed {
    logic                root_sb;
    logic [WL_W-1:0]     wl;
    logic [DIE_W-1:0]    die;
    logic                full;
    logic [MAX_DIES-1:0] excluded;
    logic [SEQ_W-1:0]    root_seq;
  } root_cursor_t;

  // the committed checkpoint, as the newest root names it
  typedef struct packed {
    logic [SEQ_W-1:0]                    s0;
    logic [2:0]                          sbs_used;
    logic [CHECKPOINT_SBS-1:0][SB_W-1:0] sbs;
    root_position_t [STREAMS-1:0]        streams;
  } checkpoint_info_t;

endpackage
