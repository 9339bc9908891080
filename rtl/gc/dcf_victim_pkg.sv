package dcf_victim_pkg;
  import dcf_pkg::*;

  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int GENERATION_W = $clog2(GENERATIONS);
  localparam int LIST_W = GENERATION_W + BUCKET_W;
  localparam int AGE_W = GENERATION_W + 1;

  // lists remember the epoch of their members with more bits than the tracker's close epoch, so a
  // superblock that stays on a list for hundreds of epochs is still found in the oldest generation.
  localparam int EPOCH_TAG_W = 16;

  // list work queued between the event intake and the list engine
  typedef struct packed {
    logic                     list_change;
    logic [SB_W-1:0]          sb;
    logic                     eligible;
    logic [BUCKET_W-1:0]      bucket;
    logic [CLOSE_EPOCH_W-1:0] close_epoch;
    logic                     epoch_end;
  } victim_entry_t;

  typedef struct packed {
    logic [BUCKET_W-1:0]    bucket;
    logic [EPOCH_TAG_W-1:0] tag;
  } victim_place_t;

  // lowest count of bucket b, ceil(b x capacity / 64)
  function automatic longint bucket_threshold(input longint capacity, input int bucket);
    return (longint'(bucket) * capacity + longint'(BUCKETS) - 1) >>> BUCKET_W;
  endfunction

endpackage
