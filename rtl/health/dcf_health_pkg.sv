package dcf_health_pkg;
  import dcf_pkg::*;

  // DRAM sub-IDs of the health manager's client
  localparam logic [DRAM_SUB_W-1:0] SUB_RETIRE = 2'd0;
  localparam logic [DRAM_SUB_W-1:0] SUB_COUNTS = 2'd1;
  localparam logic [DRAM_SUB_W-1:0] SUB_LOST = 2'd2;

  // bad-block table and read count indexing, j = {block, die, plane}
  localparam int BLOCK_INDEX_W = BLOCK_W + DIE_W + PLANE_W;
  localparam int BBT_WORD_W = BLOCK_INDEX_W - 7;
  localparam int COUNT_LANES = AXI_DATA_W / 16;
  localparam int COUNT_LANE_W = 3;
  localparam int COUNT_WORD_W = BLOCK_INDEX_W - COUNT_LANE_W;
  localparam int READ_COUNT_W = 16;
  localparam int DELTA_W = 8;

  // sizes
  localparam int FAIL_DEPTH = 512;
  localparam int EVENT_DEPTH = 16;
  localparam int COUNT_ENTRIES = 32;
  localparam int COUNT_READS = 8;
  localparam int CANDIDATE_DEPTH = 8;
  localparam int RECENT_REQUESTS = 8;
  localparam int POISON_DEPTH = 4;
  localparam int LOST_DEPTH = 4;
  localparam int CANDIDATE_ROOM_W = $clog2(CANDIDATE_DEPTH + 1);

  // summary reads land in the last 4 KiB page of the scratch region
  localparam logic [DRAM_PAGE_W-1:0] SUMMARY_PAGE_OFFSET = DRAM_PAGE_W'(511);
  localparam int SUMMARY_BEATS = 256;
  localparam int SUMMARY_BEAT_W = 8;

  // map request IDs of the health client
  localparam logic [MAP_REQ_ID_W-1:0] MAP_ID_HOST = 16'd0;
  localparam logic [MAP_REQ_ID_W-1:0] MAP_ID_LOST = 16'd1;

  // outcome of a lost GC slot
  typedef enum logic [1:0] {
    LOST_POISONED   = 2'd0,
    LOST_STALE      = 2'd1,
    LOST_NO_RECORD  = 2'd2,
    LOST_UNREADABLE = 2'd3
  } lost_outcome_e;

  typedef struct packed {
    ppa_t          ppa;
    lost_outcome_e outcome;
  } lost_report_t;

  // one read or erase seen on the die command stream
  typedef struct packed {
    logic [COUNT_WORD_W-1:0] word;
    logic [COUNT_LANES-1:0]  lanes;
    logic                    clear;
  } count_event_t;

  typedef struct packed {
    die_unit_e   unit;
    logic        erase;
    media_fail_t fail;
  } retire_job_t;

  // word of the bad-block table that holds block {block, die}
  function automatic logic [BBT_WORD_W-1:0] bbt_word(input logic [BLOCK_W-1:0] block,
                                                     input logic [DIE_W-1:0] die);
    return {block, die[DIE_W-1]};
  endfunction

  // 4 KiB page plus a word offset, as a byte address
  function automatic logic [AXI_ADDR_W-1:0] word_address(input logic [DRAM_PAGE_W-1:0] page,
                                                         input logic [19:0] word);
    return {page + DRAM_PAGE_W'(word[19:8]), word[7:0], 4'b0000};
  endfunction

  // word line of a page, floor(page / 3) by a reciprocal that is exact below page 2,048
  function automatic logic [WL_W-1:0] page_wl(input logic [PAGE_W-1:0] page);
    logic [PAGE_W+10:0] product;
    product = {11'b0, page} * 22'd683;
    return WL_W'(product >> 11);
  endfunction

endpackage
