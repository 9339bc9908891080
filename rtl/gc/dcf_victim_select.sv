module dcf_victim_select
  import dcf_pkg::*;
  import dcf_victim_pkg::*;
  import dcf_victim_tables_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS = MAX_SBS,
    parameter int NUM_WLS = MAX_WLS,
    parameter int EVENT_DEPTH = 64,
    parameter int EVENT_LATENCY = 3,
    parameter int REQUEST_WAIT = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sb_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only state, protection, counts and the close epoch bear on the lists
    input  sb_op_t                i_sb_event_op,
    input  sb_info_t              i_sb_event_previous,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sb_report_t            i_sb_event,
    input  logic                  i_sb_event_epoch_end,
    output logic                  o_sb_event_room,
    input  logic                  i_victim_req_valid,
    output logic                  o_victim_req_ready,
    output logic                  o_victim_valid,
    output logic                  o_victim_found,
    output logic       [SB_W-1:0] o_victim_sb,
    output logic                  o_no_victim
);

  // nominal capacity with every plane good, also used for superblocks with bad blocks
  localparam longint CAPACITY =
      longint'(LEVELS * SLOTS_PER_PAGE * NUM_PLANES) * longint'(NUM_DIES) * longint'(NUM_WLS);
  localparam int SCORE_W = WEIGHT_W + AGE_W;
  localparam int KEY_W = SCORE_W + AGE_W;
  localparam int LATENCY = 4;
  localparam int FIFO_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int QUEUE_W = $bits(victim_entry_t);
  localparam logic [SB_W-1:0] FIRST_SB = SB_W'(unsigned'(ROOT_SBS));
  localparam logic [FIFO_COUNT_W-1:0] HALF_DEPTH = FIFO_COUNT_W'(unsigned'(EVENT_DEPTH / 2));
  localparam logic [FIFO_COUNT_W-1:0] FULL_BUT_ONE = FIFO_COUNT_W'(unsigned'(EVENT_DEPTH - 1));
  localparam int WAIT_W = $clog2(REQUEST_WAIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(unsigned'(REQUEST_WAIT));

  // Room is a registered compare of the queue count, one cycle behind the queue, and an event
  // reaches this port up to EVENT_LATENCY cycles after the tracker decided to issue it. The limit
  // keeps a place for every event that can be under way.
  localparam logic [FIFO_COUNT_W-1:0] ROOM_LIMIT =
      FIFO_COUNT_W'(unsigned'(EVENT_DEPTH - EVENT_LATENCY - 3));

  function automatic logic eligible(input sb_state_e state, input logic is_protected,
                                    input logic [COUNT_W-1:0] count, input logic [SB_W-1:0] sb);
    return sb >= FIRST_SB && state == SB_CLOSED && !is_protected && count != '0;
  endfunction

  function automatic logic [BUCKET_W-1:0] ones(input logic [BUCKETS-2:0] compare);
    logic [BUCKET_W-1:0] total = '0;
    for (int index = 0; index < BUCKETS - 1; index++) begin
      total += BUCKET_W'(compare[index]);
    end
    return total;
  endfunction

  // event intake
  logic event_valid_r;
  logic event_epoch_end_r;
  logic [SB_W-1:0] event_sb_r;
  logic previous_eligible_r;
  logic eligible_r;
  logic [COUNT_W-1:0] previous_count_r;
  logic [COUNT_W-1:0] count_r;
  logic [CLOSE_EPOCH_W-1:0] close_epoch_r;

  logic [BUCKETS-2:0] previous_above;
  logic [BUCKETS-2:0] above;
  logic [BUCKET_W-1:0] previous_bucket;
  logic [BUCKET_W-1:0] bucket;
  logic list_change;
  logic epoch_end;

  // queue to the list engine
  victim_entry_t entry;
  logic push;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [QUEUE_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic room_r;

  // list engine
  logic engine_idle;
  logic [GENERATIONS-1:0][BUCKETS-1:0] nonempty;
  logic [GENERATION_W-1:0] newest_generation;
  logic [SB_W-1:0] head_sb;

  // request wait
  logic [WAIT_W-1:0] wait_r;
  logic request_first;

  // selection pipeline
  logic request;
  logic selecting_r;
  logic [LATENCY-1:0] stage_valid_r;
  logic [GENERATIONS-1:0] s1_any_r;
  logic [BUCKET_W-1:0] s1_bucket_r[GENERATIONS];
  logic [WEIGHT_W-1:0] s1_weight_r[GENERATIONS];
  logic [AGE_W-1:0] s1_age_r[GENERATIONS];
  logic [GENERATIONS-1:0] s2_any_r;
  logic [BUCKET_W-1:0] s2_bucket_r[GENERATIONS];
  logic [KEY_W-1:0] s2_key_r[GENERATIONS];
  logic [BUCKET_W-1:0] lowest_bucket[GENERATIONS];
  logic [GENERATION_W-1:0] age_less_one[GENERATIONS];
  logic [KEY_W-1:0] tree_key[2*GENERATIONS];
  logic [GENERATION_W-1:0] tree_generation[2*GENERATIONS];
  logic s3_found_r;
  logic [GENERATION_W-1:0] s3_generation_r;
  logic [BUCKET_W-1:0] s3_bucket_r;
  logic s4_found_r;
  logic [SB_W-1:0] s4_sb_r;
  logic no_victim_r;

  // intake register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_sb_event_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_epoch_end_r <= i_sb_event_epoch_end;
    event_sb_r <= i_sb_event.sb;
    previous_eligible_r <= eligible(
        i_sb_event_previous.state,
        i_sb_event_previous.is_protected,
        i_sb_event_previous.count,
        i_sb_event.sb
    );
    eligible_r <= eligible(
        i_sb_event.info.state, i_sb_event.info.is_protected, i_sb_event.info.count, i_sb_event.sb
    );
    previous_count_r <= i_sb_event_previous.count;
    count_r <= i_sb_event.info.count;
    close_epoch_r <= i_sb_event.info.close_epoch;
  end

  // buckets by threshold compare
  for (genvar index = 1; index < BUCKETS; index++) begin : g_threshold
    localparam logic [COUNT_W-1:0] THRESHOLD = COUNT_W'(bucket_threshold(CAPACITY, index));

    assign previous_above[index-1] = previous_count_r >= THRESHOLD;
    assign above[index-1] = count_r >= THRESHOLD;
  end

  assign previous_bucket = ones(previous_above);
  assign bucket = ones(above);
  assign list_change = previous_eligible_r != eligible_r ||
      (eligible_r && previous_bucket != bucket);
  assign epoch_end = event_valid_r && event_epoch_end_r;

  // queue
  always_comb begin
    entry.list_change = list_change;
    entry.sb = event_sb_r;
    entry.eligible = eligible_r;
    entry.bucket = bucket;
    entry.close_epoch = close_epoch_r;
    entry.epoch_end = epoch_end;
  end

  assign push = event_valid_r && (list_change || epoch_end);

  dcf_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(EVENT_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (entry),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  // room for the tracker, withdrawn from a request that has waited so that the queue drains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= fifo_count <= ROOM_LIMIT && !request_first;
    end
  end

  assign o_sb_event_room = room_r && i_rst_n;

  dcf_victim_lists #(
      .NUM_SBS(NUM_SBS)
  ) u_lists (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_entry_valid      (fifo_valid),
      .o_entry_ready      (fifo_pop),
      .i_entry            (victim_entry_t'(fifo_data)),
      .i_hold             (selecting_r),
      .i_victim_valid     (o_victim_valid && s4_found_r),
      .i_victim_sb        (s4_sb_r),
      .o_idle             (engine_idle),
      .o_nonempty         (nonempty),
      .o_newest_generation(newest_generation),
      .i_head_generation  (s3_generation_r),
      .i_head_bucket      (s3_bucket_r),
      .o_head_sb          (head_sb)
  );

  // request port
  // A request is taken only while no list work is queued, and the engine holds further work
  // until the answer, so the lists stay still through the pipeline below. A request that has
  // waited REQUEST_WAIT cycles takes the room away from the tracker until it is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || request || !i_victim_req_valid) begin
      wait_r <= '0;
    end else if (wait_r != WAIT_LIMIT) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign request_first = i_victim_req_valid && wait_r == WAIT_LIMIT;
  assign o_victim_req_ready = i_rst_n && !selecting_r && !fifo_valid && engine_idle;
  assign request = i_victim_req_valid && o_victim_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      selecting_r   <= 1'b0;
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LATENCY-2:0], request};
      if (request) begin
        selecting_r <= 1'b1;
      end else if (stage_valid_r[LATENCY-1]) begin
        selecting_r <= 1'b0;
      end
    end
  end

  // lowest non-empty bucket and weight per generation
  always_comb begin
    for (int generation = 0; generation < GENERATIONS; generation++) begin
      age_less_one[generation]  = newest_generation - GENERATION_W'(unsigned'(generation));
      lowest_bucket[generation] = '0;
      for (int index = BUCKETS - 1; index >= 0; index--) begin
        if (nonempty[generation][index]) begin
          lowest_bucket[generation] = BUCKET_W'(unsigned'(index));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int generation = 0; generation < GENERATIONS; generation++) begin
      s1_any_r[generation] <= |nonempty[generation];
      s1_bucket_r[generation] <= lowest_bucket[generation];
      s1_weight_r[generation] <= BUCKET_WEIGHT[lowest_bucket[generation]];
      s1_age_r[generation] <= {1'b0, age_less_one[generation]} + 1'b1;
    end
  end

  // score, with the age below it so that equal scores go to the older generation
  always_ff @(posedge i_clk) begin
    for (int generation = 0; generation < GENERATIONS; generation++) begin
      s2_any_r[generation] <= s1_any_r[generation];
      s2_bucket_r[generation] <= s1_bucket_r[generation];
      s2_key_r[generation] <= {
        SCORE_W'(s1_weight_r[generation]) * SCORE_W'(s1_age_r[generation]), s1_age_r[generation]
      };
    end
  end

  // best list, a tree of pairwise maxima
  always_comb begin
    for (int generation = 0; generation < GENERATIONS; generation++) begin
      tree_key[GENERATIONS+generation] = s2_any_r[generation] ? s2_key_r[generation] : '0;
      tree_generation[GENERATIONS+generation] = GENERATION_W'(unsigned'(generation));
    end
    for (int node = GENERATIONS - 1; node >= 1; node--) begin
      if (tree_key[2*node+1] > tree_key[2*node]) begin
        tree_key[node] = tree_key[2*node+1];
        tree_generation[node] = tree_generation[2*node+1];
      end else begin
        tree_key[node] = tree_key[2*node];
        tree_generation[node] = tree_generation[2*node];
      end
    end
    tree_key[0] = '0;
    tree_generation[0] = '0;
  end

  always_ff @(posedge i_clk) begin
    s3_found_r <= |s2_any_r;
    s3_generation_r <= tree_generation[1];
    s3_bucket_r <= s2_bucket_r[tree_generation[1]];
    s4_found_r <= s3_found_r;
    s4_sb_r <= s3_found_r ? head_sb : '0;
  end

  assign o_victim_valid = i_rst_n && stage_valid_r[LATENCY-1];
  assign o_victim_found = o_victim_valid && s4_found_r;
  assign o_victim_sb = s4_sb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_victim_r <= 1'b1;
    end else begin
      no_victim_r <= nonempty == '0;
    end
  end

  assign o_no_victim = no_victim_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  initial begin
    assert (CAPACITY >= 1 && CAPACITY < (longint'(1) << COUNT_W) && GENERATIONS == 8 &&
            EVENT_DEPTH > EVENT_LATENCY + 3)
    else $fatal(1, "bad victim selector geometry");
  end

  // answer latency
  assert property (request |-> ##LATENCY o_victim_valid)
  else $error("victim answer not at the fixed latency");

  assert property (o_victim_valid |-> $past(request, LATENCY))
  else $error("victim answer without a request");

  assert property (request |=> !o_victim_req_ready [* LATENCY])
  else $error("request taken during a selection");

  assert property (o_victim_found |-> o_victim_sb >= FIRST_SB)
  else $error("root superblock chosen");

  assert property (selecting_r |-> !fifo_pop)
  else $error("list engine moved during a selection");

  assert property (request_first |=> !o_sb_event_room)
  else $error("tracker given room ahead of a request that has waited");

  // the tracker holds back while room is low, so the queue never refuses an entry
  assert property (push |-> fifo_ready)
  else $error("victim event queue overflow");

  assert property (i_sb_event_valid && i_sb_event_epoch_end |-> i_sb_event_op.kind == SB_OP_CLOSE)
  else $error("epoch end on an event that is not a close");

  assert property (disable iff (1'b0) !i_rst_n |->
      !o_victim_req_ready && !o_victim_valid && !o_sb_event_room)
  else $error("victim port open during reset");

  cover property (o_victim_valid && !s4_found_r);
  cover property (push && fifo_count > HALF_DEPTH);
  cover property (push && fifo_count == FULL_BUT_ONE);
  cover property (epoch_end && list_change);
  cover property (request && $past(request_first));
`endif

endmodule
