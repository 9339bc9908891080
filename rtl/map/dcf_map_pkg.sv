package dcf_map_pkg;

  import dcf_pkg::*;

  // line addresses and their parts
  localparam int LINE_W = MAP_INDEX_W - LINE_OFFSET_W;
  localparam int DATA_ADDR_W = WAY_W + SET_W;

  // waiting lists
  localparam int OPS = 64;
  localparam int OP_INDEX_W = $clog2(OPS);

  // write-back slots
  localparam int WRITE_BACKS = 8;
  localparam int WB_SLOT_W = $clog2(WRITE_BACKS);
  localparam int WB_RETRY_W = 10;

  // four-beat line transfers
  localparam int BEATS = 4;
  localparam int BEAT_W = 2;
  localparam int BEAT_ENTRIES = LINE_ENTRIES / BEATS;
  localparam int LINE_BITS = LINE_ENTRIES * ENTRY_W;
  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  typedef logic [BEATS-1:0][AXI_DATA_W-1:0] line_data_t;

  localparam int CLIENT_W = 2;

  // A DRAM or SECDED error loses the value, so the entry keeps only its poison bit.
  localparam entry_t ENTRY_POISON = '{poison: 1'b1, ppa: '0};

  typedef struct packed {
    logic [MAP_TAG_W-1:0] tag;
    logic                 valid;
    logic                 dirty;
  } way_tag_t;

  typedef way_tag_t [WAYS-1:0] tag_word_t;

  localparam int TAG_WORD_W = $bits(tag_word_t);

  // one operation on one entry, as it waits in a list or moves down the pipeline
  typedef struct packed {
    map_op_e                 kind;
    map_client_e             client;
    logic [MAP_REQ_ID_W-1:0] id;
    logic [MAP_INDEX_W-1:0]  lba;
    entry_t                  expected;
    entry_t                  desired;
    logic                    epoch;
  } map_op_t;

  localparam int OP_W = $bits(map_op_t);

  typedef enum logic [1:0] {
    SOURCE_CLIENT = 2'd0,
    SOURCE_REPLAY = 2'd1,
    SOURCE_CLEAN  = 2'd2
  } op_source_e;

  // T0 and T1
  typedef struct packed {
    logic                   valid;
    op_source_e             source;
    logic                   loaded;
    map_op_t                op;
    logic [MSHR_W-1:0]      mshr;
    logic [WAY_W-1:0]       way;
    logic                   dirty_fill;
    logic                   mshr_hit;
    logic [MSHR_W-1:0]      mshr_index;
    logic [WAYS-1:0]        reserved;
    logic [WRITE_BACKS-1:0] slot_hit;
    logic [WAY_W-1:0]       pointer;
  } front_t;

  typedef enum logic [1:0] {
    PATH_HIT     = 2'd0,
    PATH_REPLAY  = 2'd1,
    PATH_VICTIM  = 2'd2,
    PATH_REFETCH = 2'd3
  } path_e;

  // D, E, C and W
  typedef struct packed {
    logic                  valid;
    path_e                 path;
    map_op_t               op;
    logic [WAY_W-1:0]      way;
    logic [SET_W-1:0]      set;
    tag_word_t             tags;
    logic                  write_tag;
    logic                  was_dirty;
    logic                  victim_read;
    logic [WB_SLOT_W-1:0]  slot;
    entry_t                previous;
    entry_t                entry;
    logic [CODEWORD_W-1:0] code;
    logic                  changed;
    logic                  write_data;
    logic                  mark_dirty;
  } back_t;

  // Each helper returns one field of a map index and leaves the other bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(input logic [MAP_INDEX_W-1:0] lba);
    return lba[LINE_OFFSET_W+:SET_W];
  endfunction

  function automatic logic [MAP_TAG_W-1:0] tag_of(input logic [MAP_INDEX_W-1:0] lba);
    return lba[MAP_INDEX_W-1-:MAP_TAG_W];
  endfunction

  function automatic logic [LINE_W-1:0] line_of(input logic [MAP_INDEX_W-1:0] lba);
    return lba[MAP_INDEX_W-1:LINE_OFFSET_W];
  endfunction

  function automatic logic [LINE_OFFSET_W-1:0] offset_of(input logic [MAP_INDEX_W-1:0] lba);
    return lba[LINE_OFFSET_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic mapped(input entry_t entry);
    return !entry.poison && entry.ppa != '0;
  endfunction

  // DRAM address of a line; the map base is 4 KiB aligned, so only its page takes the carry
  function automatic logic [AXI_ADDR_W-1:0] line_address(input logic [DRAM_PAGE_W-1:0] page,
                                                         input logic [LINE_W-1:0] line);
    logic [DRAM_PAGE_W-1:0] upper;
    upper = page + DRAM_PAGE_W'(line[LINE_W-1:6]);
    return {upper, line[5:0], 6'b0};
  endfunction

endpackage
