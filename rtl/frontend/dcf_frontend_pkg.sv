package dcf_frontend_pkg;

  import dcf_pkg::*;

  // command table entry
  typedef enum logic [2:0] {
    CMD_FREE  = 3'd0,
    CMD_CHECK = 3'd1,
    CMD_WAIT  = 3'd2,
    CMD_RUN   = 3'd3,
    CMD_DONE  = 3'd4,
    CMD_CPL   = 3'd5,
    CMD_ERROR = 3'd6
  } cmd_state_e;

  // read tracker entry
  typedef enum logic [3:0] {
    TRACK_FREE      = 4'd0,
    TRACK_LOOKUP    = 4'd1,
    TRACK_QUERY     = 4'd2,
    TRACK_ANSWER    = 4'd3,
    TRACK_DIE       = 4'd4,
    TRACK_DIE_WAIT  = 4'd5,
    TRACK_POISON    = 4'd6,
    TRACK_POISONING = 4'd7,
    TRACK_RESULT    = 4'd8,
    TRACK_SENDING   = 4'd9,
    TRACK_RETAIN    = 4'd10
  } track_state_e;

  localparam int TRACKS = 256;
  localparam int TRACK_W = 8;

  // The allocator holds at most eight retains awaiting their pulse, because its buffer queue has
  // eight places and a query is taken only with room for its retain. The ninth place lets a hit
  // answer and a pulse meet while eight are held.
  localparam int RETAIN_DEPTH = 9;
  localparam int RETAIN_COUNT_W = $clog2(RETAIN_DEPTH + 1);

  // older conflicting commands still in flight, at most every other entry
  localparam int WAIT_COUNT_W = TAG_W;

  // map request id of client 0: bit 8 set for a trim (tag below), clear for a lookup (tracker index)
  localparam int MAP_ID_TRIM_BIT = 8;

  // conflicts are checked on map indices, since a valid range never passes 2^31
  localparam int RANGE_W = MAP_INDEX_W;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    host_status_e     status;
    logic             retire;
  } cpl_entry_t;

  // queued write handle, its block offset and fate fixed at transfer
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [HANDLE_W-1:0] handle;
    logic [NLB_W-1:0]    offset;
    logic                unwanted;
  } handle_entry_t;

endpackage
