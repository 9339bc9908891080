package dcf_journal_pkg;

  import dcf_pkg::*;

  // staging buffers by {die, stream, half}, stream 3 unused
  localparam int HALVES = 2;
  localparam int STREAM_SLOTS = 4;
  localparam int BUFFER_W = DIE_W + STREAM_W + 1;
  localparam int TABLE = 1 << BUFFER_W;
  localparam int SUMMARY_W = 6;
  localparam int ENTRY_INDEX_W = 8;
  localparam int RECORD_COUNT_W = 14;
  localparam int OWED_W = RECORD_COUNT_W + 2;
  localparam int INFLIGHT_W = 9;
  localparam int OPEN_RECORDS = 4;
  localparam logic [ENTRY_INDEX_W-1:0] LAST_ENTRY = ENTRY_INDEX_W'(RECORDS_PER_SUMMARY);

  // side queue of records that set no slot, its entries split between two credit users
  localparam int NOSLOT_ENTRIES = 64;
  localparam int NOSLOT_POISON_CREDITS = 8;
  localparam int NOSLOT_TRIM_CREDITS = NOSLOT_ENTRIES - NOSLOT_POISON_CREDITS;
  localparam int NOSLOT_COUNT_W = $clog2(NOSLOT_ENTRIES + 1);
  localparam int NOSLOT_TAKE_W = LINE_OFFSET_W + 1;

  // write bursts towards staging
  localparam int MAX_BURST = 8;
  localparam int BURST_W = 4;

  // barrier requesters
  localparam int BARRIERS = 3;
  localparam int BARRIER_FLUSH = 0;
  localparam int BARRIER_GATE = 1;
  localparam int BARRIER_CKPT = 2;

  // dram sub ids
  localparam logic [DRAM_TAG_W-1:0] WRITE_TAG = DRAM_TAG_W'(0);
  localparam logic [DRAM_TAG_W-1:0] READ_TAG = DRAM_TAG_W'(1);
  localparam logic [DRAM_TAG_W-1:0] AGAIN_TAG = DRAM_TAG_W'(2);

  typedef enum logic [2:0] {
    BUFFER_FREE    = 3'd0,
    BUFFER_FILLING = 3'd1,
    BUFFER_SEALED  = 3'd2,
    BUFFER_HEADER  = 3'd3,
    BUFFER_STAGED  = 3'd4,
    BUFFER_FAILED  = 3'd5
  } buffer_state_e;

  // one 16-byte entry on its way to staging
  typedef struct packed {
    logic                     header;
    logic                     last_header;
    logic [BUFFER_W-1:0]      buffer;
    logic [SUMMARY_W-1:0]     summary;
    logic [ENTRY_INDEX_W-1:0] entry;
    logic [RECORD_W-1:0]      data;
  } stage_beat_t;

  // write response of one burst
  typedef struct packed {
    logic                header;
    logic                last_header;
    logic [BUFFER_W-1:0] buffer;
    logic [BURST_W-1:0]  beats;
  } stage_ack_t;

  // fields the header engine needs of a sealed buffer
  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [SB_W-1:0]          sb;
    logic [WL_W-1:0]          wl;
    logic [SUMMARY_W-1:0]     full_summaries;
    logic [ENTRY_INDEX_W-1:0] next_entry;
    logic [SUMMARY_W-1:0]     summaries;
  } buffer_view_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // each helper takes a whole buffer id and uses only its own field
  function automatic logic [DIE_W-1:0] buffer_die(input logic [BUFFER_W-1:0] buffer);
    return buffer[BUFFER_W-1-:DIE_W];
  endfunction

  function automatic logic [STREAM_W-1:0] buffer_stream(input logic [BUFFER_W-1:0] buffer);
    return buffer[STREAM_W:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word line of a page without a divider, exact below page 2048
  function automatic logic [WL_W-1:0] page_wl(input logic [PAGE_W-1:0] page);
    return WL_W'(((PAGE_W + WL_W)'(page) * (PAGE_W + WL_W)'(unsigned'(683))) >> PAGE_W);
  endfunction

  // first staging page of a buffer, relative to the journal region
  function automatic logic [DRAM_PAGE_W-1:0] buffer_page_offset(
      input logic [BUFFER_W-1:0] buffer, input logic [DRAM_PAGE_W-1:0] buffer_slots);
    logic [DRAM_PAGE_W-1:0] dense;
    dense = DRAM_PAGE_W'(buffer_die(buffer)) * DRAM_PAGE_W'(unsigned'(STREAMS * HALVES)) +
        DRAM_PAGE_W'({buffer_stream(buffer), 1'b0}) + DRAM_PAGE_W'(buffer[0]);
    return dense * buffer_slots;
  endfunction

  // a is older than b, modulo 2^32
  function automatic logic seq_older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

endpackage
