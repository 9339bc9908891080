module dcf_cmd_frontend
  import dcf_pkg::*;
  import dcf_frontend_pkg::*;
#(
    parameter int NUM_LBAS = MAX_LBAS,
    parameter int CREDIT_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mounted,
    input logic i_throttle,

    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  host_cmd_t i_cmd,

    input  logic          i_handle_valid,
    output logic          o_handle_ready,
    input  write_handle_t i_handle,

    output logic         o_result_valid,
    input  logic         i_result_ready,
    output read_result_t o_result,

    output logic        o_cpl_valid,
    input  logic        i_cpl_ready,
    output completion_t o_cpl,

    output logic     o_map_req_valid,
    input  logic     i_map_req_ready,
    output map_req_t o_map_req,

    input logic                  i_map_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // lookups and trims never need the sequence number
    input map_resp_t             i_map_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [SEQ_W-1:0] i_seq_next,

    input  logic [   CREDIT_W-1:0] i_trim_credit,
    output logic [LINE_OFFSET_W:0] o_trim_credit_take,
    output logic                   o_trim_credit_return,

    output logic         o_write_block_valid,
    input  logic         i_write_block_ready,
    output write_block_t o_write_block,

    input logic             i_block_done_valid,
    input logic [TAG_W-1:0] i_block_done,

    output logic          o_query_valid,
    input  logic          i_query_ready,
    output ppa_t          o_query,
    input  logic          i_query_answer_valid,
    input  query_answer_t i_query_answer,
    input  logic          i_retain_sent,

    input  logic        [MAX_DIES-1:0] i_die_ready,
    output logic                       o_die_read_valid,
    input  logic                       i_die_read_ready,
    output die_beat_t                  o_die_read,
    input  logic                       i_die_status_valid,
    output logic                       o_die_status_ready,
    input  die_status_t                i_die_status,

    output logic             o_barrier_req_valid,
    input  logic             i_barrier_req_ready,
    output logic [SEQ_W-1:0] o_barrier_req,
    input  logic             i_barrier_done,

    input  logic       i_read_epoch,
    output logic       o_read_begin_valid,
    output logic       o_read_begin_epoch,
    output logic [1:0] o_read_end_valid,
    output logic [1:0] o_read_end_epoch,

    output logic        o_poison_req_valid,
    input  logic        i_poison_req_ready,
    output poison_req_t o_poison_req,

    output logic        o_buffer_valid,
    input  logic        i_buffer_ready,
    output buffer_msg_t o_buffer,

    output logic o_stat_read,
    output logic o_stat_write,
    output logic o_stat_trim,
    output logic o_stat_flush,
    output logic o_stat_read_block,
    output logic o_stat_write_block
);

  localparam int ERROR_DEPTH = 4;
  localparam int ERROR_COUNT_W = $clog2(ERROR_DEPTH + 1);
  localparam int CPL_DEPTH = 2;
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int RING_W = TAG_W + 1;
  localparam logic [LBA_W:0] LBA_LIMIT = (LBA_W + 1)'(unsigned'(NUM_LBAS));
  localparam logic [CPL_COUNT_W-1:0] CPL_LIMIT = CPL_COUNT_W'(unsigned'(CPL_DEPTH));
  localparam logic [ERROR_COUNT_W-1:0] ERROR_LIMIT = ERROR_COUNT_W'(unsigned'(ERROR_DEPTH));
  localparam logic [STAGE_COUNT_W-1:0] STAGE_LIMIT = STAGE_COUNT_W'(unsigned'(STAGE_DEPTH - 2));
  localparam logic [LINE_OFFSET_W:0] LINE_SIZE = (LINE_OFFSET_W + 1)'(unsigned'(LINE_ENTRIES));

  // table view
  cmd_state_e state[CMDS];
  host_op_e op[CMDS];
  logic [LBA_W-1:0] lba[CMDS];
  logic [RANGE_W-1:0] range_lba[CMDS];
  logic [RANGE_W-1:0] range_end[CMDS];
  logic [NLB_W-1:0] nlb[CMDS];
  logic [CMDS-1:0] cold;
  logic [NLB_W-1:0] issued[CMDS];
  host_status_e read_status[CMDS];
  logic [CMDS-1:0] blocking;
  logic [CMDS-1:0] modifies;
  logic [CMDS-1:0] waiting;
  logic [CMDS-1:0] finished;

  // intake
  logic cmd_fire;
  logic cmd_duplicate;
  logic insert_valid;
  logic [LBA_W-1:0] insert_lba;
  logic stage1_valid_r;
  logic [TAG_W-1:0] stage1_tag_r;
  host_op_e stage1_op_r;
  logic [LBA_W-1:0] stage1_lba_r;
  logic [NLB_W-1:0] stage1_nlb_r;
  logic stage1_duplicate_r;
  logic stage1_not_ready_r;
  logic [LBA_W:0] stage1_sum;
  logic stage2_valid_r;
  logic [TAG_W-1:0] stage2_tag_r;
  host_op_e stage2_op_r;
  logic [RANGE_W-1:0] stage2_lba_r;
  logic [LBA_W:0] stage2_sum_r;
  logic stage2_duplicate_r;
  logic stage2_not_ready_r;
  logic stage2_zero_r;
  host_status_e stage2_status;
  logic stage2_error;

  logic error_push_ready;
  logic error_valid;
  logic error_pop;
  cpl_entry_t error_push;
  cpl_entry_t error_head;
  logic [ERROR_COUNT_W-1:0] error_count;

  // conflicts
  logic admit_valid;
  logic [TAG_W-1:0] admit_tag;
  logic admit_ranged;
  logic [WAIT_COUNT_W-1:0] admit_count;
  logic [CMDS-1:0] release_vector;
  logic unblock_valid;
  logic [TAG_W-1:0] unblock_tag;

  // completions
  logic [CMDS-1:0] cpl_grant;
  logic [CMDS-1:0] issue_grant;

  logic [TAG_W-1:0] cpl_pick_tag;
  logic take_error;
  logic take_table;
  logic prefer_error_r;
  logic cpl_push_ready;
  logic cpl_room;
  logic [CPL_COUNT_W-1:0] cpl_count;
  cpl_entry_t cpl_push;
  cpl_entry_t cpl_head;
  logic cpl_fire;
  logic retire_valid;

  // statistics
  logic executed;
  host_op_e executed_op;

  // write handles
  logic reject_valid;
  logic handle_push;
  logic handle_wanted;
  handle_entry_t handle_in;
  handle_entry_t handle_queue_r[2];
  handle_entry_t handle_queue_nxt[2];
  logic [1:0] handle_queue_valid_r;
  logic [1:0] handle_queue_valid_nxt;
  logic handle_valid;
  logic handle_pop;
  handle_entry_t handle_head;
  logic handle_take;
  logic handle_drop;
  logic [1:0] handle_count;
  logic release_push_ready;
  buffer_msg_t release_push;
  logic release_valid_r;
  buffer_msg_t release_r;
  logic block_valid_r;
  logic [TAG_W-1:0] block_tag_r;
  logic [NLB_W-1:0] block_offset_r;
  logic [RANGE_W-1:0] block_base_r;
  logic [HANDLE_W-1:0] block_handle_r;
  logic block_cold_r;
  write_block_t block_push;
  logic block_push_ready;
  logic [STAGE_COUNT_W-1:0] block_count;

  // map issue
  logic [CMDS-1:0] want_lookup;
  logic [CMDS-1:0] want_trim;
  logic [CMDS-1:0] want_issue;
  logic [TAG_W-1:0] issue_tag;
  logic issue_room;
  logic issue_go;
  logic lookup_issue;
  logic alloc_ready;
  logic [TRACK_W-1:0] alloc_index;
  logic map_valid_r;
  logic map_trim_r;
  logic [TAG_W-1:0] map_tag_r;
  logic [TRACK_W-1:0] map_index_r;
  logic [RANGE_W-1:0] map_base_r;
  logic [NLB_W-1:0] map_issued_r;
  logic [NLB_W-1:0] map_nlb_r;
  logic [LINE_OFFSET_W-1:0] trim_start;
  logic [LINE_OFFSET_W:0] trim_room;
  logic [NLB_W-1:0] trim_left;
  logic trim_op;
  logic [LINE_OFFSET_W:0] credit_cap;
  logic [LINE_OFFSET_W:0] trim_limit;
  logic [LINE_OFFSET_W:0] trim_count;
  logic trim_spare;
  logic trim_last;
  logic return_r;
  logic [NLB_W-1:0] trim_issued;
  logic [LINE_OFFSET_W-1:0] trim_end;
  map_req_t map_push;
  logic map_push_ready;
  logic [STAGE_COUNT_W-1:0] map_count;

  // map responses
  logic resp_mine;
  logic trim_resp_valid;
  logic lookup_resp_valid;

  // flush ring
  logic [TAG_W-1:0] ring_r[CMDS];
  logic [RING_W-1:0] ring_write_r;
  logic [RING_W-1:0] ring_issue_r;
  logic [RING_W-1:0] ring_accept_r;
  logic [RING_W-1:0] ring_done_r;
  logic ring_push;
  logic barrier_load;
  logic barrier_valid_r;
  logic [SEQ_W-1:0] barrier_req_r;
  logic barrier_fire;

  // read tracker
  logic [TAG_W-1:0] poison_tag;
  logic result_fire;

  dcf_cmd_table u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_insert_valid      (insert_valid),
      .i_insert_tag        (i_cmd.tag),
      .i_insert_op         (i_cmd.op),
      .i_insert_lba        (insert_lba),
      .i_insert_nlb        (i_cmd.nlb),
      .i_insert_cold       (i_cmd.cold),
      .i_end_valid         (stage1_valid_r && !stage1_duplicate_r),
      .i_end_tag           (stage1_tag_r),
      .i_end               (stage1_sum[RANGE_W-1:0]),
      .i_drop_valid        (reject_valid),
      .i_drop_tag          (stage2_tag_r),
      .i_block_valid       (stage2_valid_r && !stage2_error && stage2_op_r != HOST_FLUSH),
      .i_block_tag         (stage2_tag_r),
      .i_admit_valid       (admit_valid),
      .i_admit_tag         (admit_tag),
      .i_admit_count       (admit_count),
      .i_release           (release_vector),
      .i_unblock_valid     (unblock_valid),
      .i_unblock_tag       (unblock_tag),
      .i_handle_count_valid(handle_push && !handle_in.unwanted),
      .i_handle_count_tag  (i_handle.tag),
      .i_lookup_issue      (lookup_issue ? issue_grant : '0),
      .i_trim_issue_valid  (trim_op),
      .i_trim_issue_tag    (map_tag_r),
      .i_trim_issued       (trim_issued),
      .i_block_done_valid  (i_block_done_valid),
      .i_block_done_tag    (i_block_done),
      .i_result_sent_valid (result_fire),
      .i_result_sent_tag   (o_result.tag),
      .i_result_sent_status(o_result.status),
      .i_trim_resp_valid   (trim_resp_valid),
      .i_trim_resp_tag     (i_map_resp.id[TAG_W-1:0]),
      .i_flush_done_valid  (i_barrier_done),
      .i_flush_done_tag    (ring_r[ring_done_r[TAG_W-1:0]]),
      .i_cpl_pick          (take_table ? cpl_grant : '0),
      .i_retire_valid      (retire_valid),
      .i_retire_tag        (cpl_head.tag),
      .o_state             (state),
      .o_op                (op),
      .o_lba               (lba),
      .o_end               (range_end),
      .o_nlb               (nlb),
      .o_cold              (cold),
      .o_issued            (issued),
      .o_status            (read_status),
      .o_blocking          (blocking),
      .o_modifies          (modifies)
  );

  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      range_lba[entry] = lba[entry][RANGE_W-1:0];
      waiting[entry] = state[entry] == CMD_WAIT;
      finished[entry] = state[entry] == CMD_DONE;
      want_lookup[entry] = state[entry] == CMD_RUN && op[entry] == HOST_READ &&
          issued[entry] != nlb[entry];
      want_trim[entry] = state[entry] == CMD_RUN && op[entry] == HOST_TRIM && !i_throttle &&
          issued[entry] != nlb[entry] && !(trim_op && map_tag_r == TAG_W'(unsigned'(entry))) &&
          trim_spare;
    end
  end

  // command intake
  assign o_cmd_ready = i_rst_n &&
      (error_count + ERROR_COUNT_W'(stage1_valid_r) + ERROR_COUNT_W'(stage2_valid_r)) < ERROR_LIMIT;
  assign cmd_fire = i_cmd_valid && o_cmd_ready;
  assign cmd_duplicate = state[i_cmd.tag] != CMD_FREE;
  assign insert_valid = cmd_fire && !cmd_duplicate;

  // A flush has no range, so its entry keeps the barrier target in the LBA field.
  assign insert_lba = (i_cmd.op == HOST_FLUSH) ? i_seq_next : i_cmd.lba;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= cmd_fire;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_tag_r       <= i_cmd.tag;
    stage1_op_r        <= i_cmd.op;
    stage1_lba_r       <= i_cmd.lba;
    stage1_nlb_r       <= i_cmd.nlb;
    stage1_duplicate_r <= cmd_duplicate;
    stage1_not_ready_r <= !i_mounted;
    stage2_tag_r       <= stage1_tag_r;
    stage2_op_r        <= stage1_op_r;
    stage2_lba_r       <= stage1_lba_r[RANGE_W-1:0];
    stage2_sum_r       <= stage1_sum;
    stage2_duplicate_r <= stage1_duplicate_r;
    stage2_not_ready_r <= stage1_not_ready_r;
    stage2_zero_r      <= stage1_nlb_r == '0;
  end

  // range end
  assign stage1_sum = (LBA_W + 1)'(stage1_lba_r) + (LBA_W + 1)'(stage1_nlb_r);

  // error checks
  always_comb begin
    stage2_status = STATUS_OK;
    if (stage2_not_ready_r) begin
      stage2_status = STATUS_NOT_READY;
    end else if (stage2_duplicate_r) begin
      stage2_status = STATUS_DUPLICATE_TAG;
    end else if (stage2_op_r != HOST_FLUSH && stage2_zero_r) begin
      stage2_status = STATUS_ZERO_LENGTH;
    end else if (stage2_op_r != HOST_FLUSH && stage2_sum_r > LBA_LIMIT) begin
      stage2_status = STATUS_LBA_RANGE;
    end
  end

  assign stage2_error = stage2_status != STATUS_OK;
  assign reject_valid = stage2_valid_r && stage2_error && !stage2_duplicate_r;

  // A rejected command keeps its entry until its completion transfers, so that the tag stays in
  // flight until then. A duplicate owns no entry and frees nothing.
  assign error_push   = '{tag: stage2_tag_r, status: stage2_status, retire: !stage2_duplicate_r};

  dcf_fifo #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(ERROR_DEPTH)
  ) u_error_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage2_valid_r && stage2_error),
      .o_ready(error_push_ready),
      .i_data (error_push),
      .o_valid(error_valid),
      .i_ready(error_pop),
      .o_data (error_head),
      .o_count(error_count)
  );

  // conflict check
  dcf_cmd_conflict u_conflict (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_check_valid   (stage2_valid_r && !stage2_error),
      .i_check_tag     (stage2_tag_r),
      .i_check_ranged  (stage2_op_r != HOST_FLUSH),
      .i_check_modifies(stage2_op_r == HOST_WRITE || stage2_op_r == HOST_TRIM),
      .i_check_lba     (stage2_lba_r),
      .i_check_end     (stage2_sum_r[RANGE_W-1:0]),
      .i_lba           (range_lba),
      .i_end           (range_end),
      .i_modifies      (modifies),
      .i_blocking      (blocking),
      .i_waiting       (waiting),
      .i_retire_valid  (retire_valid),
      .i_retire_tag    (cpl_head.tag),
      .o_admit_valid   (admit_valid),
      .o_admit_tag     (admit_tag),
      .o_admit_ranged  (admit_ranged),
      .o_admit_count   (admit_count),
      .o_release       (release_vector),
      .o_unblock_valid (unblock_valid),
      .o_unblock_tag   (unblock_tag)
  );

  // completion merge
  dcf_rr_arb #(
      .N(CMDS)
  ) u_cpl_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (finished),
      .i_advance(take_table),
      .o_grant  (cpl_grant),
      .o_index  (cpl_pick_tag)
  );

  assign cpl_room   = cpl_count < CPL_LIMIT;
  assign take_error = cpl_room && error_valid && (finished == '0 || prefer_error_r);
  assign take_table = cpl_room && finished != '0 && !take_error;
  assign error_pop  = take_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_error_r <= 1'b0;
    end else if (take_table) begin
      prefer_error_r <= 1'b1;
    end else if (take_error) begin
      prefer_error_r <= 1'b0;
    end
  end

  assign cpl_push = take_error ? error_head : '{
          tag: cpl_pick_tag,
          status: (op[cpl_pick_tag] == HOST_READ) ? read_status[cpl_pick_tag] : STATUS_OK,
          retire: 1'b1
      };

  dcf_fifo #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take_error || take_table),
      .o_ready(cpl_push_ready),
      .i_data (cpl_push),
      .o_valid(o_cpl_valid),
      .i_ready(i_cpl_ready),
      .o_data (cpl_head),
      .o_count(cpl_count)
  );

  assign o_cpl = '{tag: cpl_head.tag, status: cpl_head.status};
  assign cpl_fire = o_cpl_valid && i_cpl_ready;
  assign retire_valid = cpl_fire && cpl_head.retire;

  // The owner of a handle is the write its tag names when the handle transfers, and the queue
  // keeps that decision. A handle that no write expects then is marked for release, as is a held
  // handle whose write is rejected later, so a reuse of the tag never takes it.
  assign handle_push = i_handle_valid && o_handle_ready;
  assign handle_wanted = state[i_handle.tag] inside {CMD_CHECK, CMD_WAIT, CMD_RUN} &&
      op[i_handle.tag] == HOST_WRITE && issued[i_handle.tag] != nlb[i_handle.tag];

  assign handle_in = '{
          tag: i_handle.tag,
          handle: i_handle.handle,
          offset: issued[i_handle.tag],
          unwanted: !handle_wanted || (reject_valid && stage2_tag_r == i_handle.tag)
      };

  // handle queue, head in place 0
  always_comb begin
    handle_queue_nxt = handle_queue_r;
    handle_queue_valid_nxt = handle_queue_valid_r;
    for (int place = 0; place < 2; place++) begin
      if (reject_valid && stage2_tag_r == handle_queue_r[place].tag) begin
        handle_queue_nxt[place].unwanted = 1'b1;
      end
    end
    if (handle_pop) begin
      handle_queue_nxt[0] = handle_queue_nxt[1];
      handle_queue_valid_nxt = {1'b0, handle_queue_valid_r[1]};
    end
    if (handle_push) begin
      if (handle_queue_valid_nxt[0]) begin
        handle_queue_nxt[1] = handle_in;
        handle_queue_valid_nxt[1] = 1'b1;
      end else begin
        handle_queue_nxt[0] = handle_in;
        handle_queue_valid_nxt[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handle_queue_valid_r <= '0;
    end else begin
      handle_queue_valid_r <= handle_queue_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    handle_queue_r <= handle_queue_nxt;
  end

  assign o_handle_ready = !handle_queue_valid_r[1] && i_rst_n;
  assign handle_valid = handle_queue_valid_r[0];
  assign handle_head = handle_queue_r[0];
  assign handle_count = 2'(handle_queue_valid_r[0]) + 2'(handle_queue_valid_r[1]);

  // The head waits until its write runs, so a handle of a waiting write holds the queue.
  assign handle_take = handle_valid && !handle_head.unwanted && state[handle_head.tag] == CMD_RUN &&
      (block_count + STAGE_COUNT_W'(block_valid_r)) <= STAGE_LIMIT;
  assign handle_drop = handle_valid && handle_head.unwanted && release_push_ready;
  assign handle_pop = handle_take || handle_drop;
  assign release_push = '{op: BUFFER_RELEASE, handle: handle_head.handle};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else if (handle_drop) begin
      release_valid_r <= 1'b1;
    end else if (i_buffer_ready) begin
      release_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handle_drop) begin
      release_r <= release_push;
    end
  end

  assign release_push_ready = !release_valid_r || i_buffer_ready;
  assign o_buffer_valid = release_valid_r && i_rst_n;
  assign o_buffer = release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_valid_r <= 1'b0;
    end else begin
      block_valid_r <= handle_take;
    end
  end

  always_ff @(posedge i_clk) begin
    block_tag_r    <= handle_head.tag;
    block_offset_r <= handle_head.offset;
    block_base_r   <= range_lba[handle_head.tag];
    block_handle_r <= handle_head.handle;
    block_cold_r   <= cold[handle_head.tag];
  end

  assign block_push = '{
          tag: block_tag_r,
          offset: block_offset_r,
          lba: block_base_r + RANGE_W'(block_offset_r),
          handle: block_handle_r,
          stream: block_cold_r ? STREAM_COLD : STREAM_HOT
      };

  dcf_fifo #(
      .WIDTH($bits(write_block_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_block_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(block_valid_r),
      .o_ready(block_push_ready),
      .i_data (block_push),
      .o_valid(o_write_block_valid),
      .i_ready(i_write_block_ready),
      .o_data (o_write_block),
      .o_count(block_count)
  );

  // lookup and trim issue
  assign want_issue = (alloc_ready ? want_lookup : '0) | want_trim;
  assign issue_room = (map_count + STAGE_COUNT_W'(map_valid_r)) <= STAGE_LIMIT;
  assign issue_go = issue_room && want_issue != '0;
  assign lookup_issue = issue_go && op[issue_tag] == HOST_READ;

  dcf_rr_arb #(
      .N(CMDS)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want_issue),
      .i_advance(issue_go),
      .o_grant  (issue_grant),
      .o_index  (issue_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= 1'b0;
    end else begin
      map_valid_r <= issue_go;
    end
  end

  always_ff @(posedge i_clk) begin
    map_trim_r   <= op[issue_tag] == HOST_TRIM;
    map_tag_r    <= issue_tag;
    map_index_r  <= alloc_index;
    map_base_r   <= range_lba[issue_tag];
    map_issued_r <= issued[issue_tag];
    map_nlb_r    <= nlb[issue_tag];
  end

  // A trim op stops at the end of its cache line, of the command or of the journal's credits,
  // whichever comes first. Each entry it covers holds one credit until its response.
  assign trim_op = map_valid_r && map_trim_r;
  assign trim_start = map_base_r[LINE_OFFSET_W-1:0] + map_issued_r[LINE_OFFSET_W-1:0];
  assign trim_room = LINE_SIZE - (LINE_OFFSET_W + 1)'(trim_start);
  assign trim_left = map_nlb_r - map_issued_r;
  assign credit_cap = (i_trim_credit > CREDIT_W'(LINE_SIZE)) ? LINE_SIZE :
      (LINE_OFFSET_W + 1)'(i_trim_credit);
  assign trim_limit = (credit_cap < trim_room) ? credit_cap : trim_room;
  assign trim_last = trim_left <= NLB_W'(trim_limit);
  assign trim_count = trim_last ? (LINE_OFFSET_W + 1)'(trim_left) : trim_limit;
  assign trim_issued = map_issued_r + NLB_W'(trim_count);
  assign trim_end = trim_start + trim_count[LINE_OFFSET_W-1:0] - 1'b1;

  // A trim is picked only while a credit is left after the op being formed, so every op gets one.
  assign trim_spare = trim_op ? i_trim_credit > CREDIT_W'(trim_count) : i_trim_credit != '0;

  assign o_trim_credit_take = (trim_op && i_rst_n) ? trim_count : '0;

  // an entry the trim left unchanged makes no record, so its credit goes back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= 1'b0;
    end else begin
      return_r <= trim_resp_valid && !i_map_resp.changed;
    end
  end

  assign o_trim_credit_return = return_r && i_rst_n;

  always_comb begin
    map_push = '0;
    map_push.client = MAP_CLIENT_FRONTEND;
    map_push.lba = map_base_r + RANGE_W'(map_issued_r);
    if (map_trim_r) begin
      map_push.op   = MAP_TRIM;
      map_push.id   = MAP_REQ_ID_W'({1'b1, map_tag_r});
      map_push.last = trim_end;
    end else begin
      map_push.op = MAP_LOOKUP;
      map_push.id = MAP_REQ_ID_W'(map_index_r);
    end
  end

  dcf_fifo #(
      .WIDTH($bits(map_req_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_map_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(map_valid_r),
      .o_ready(map_push_ready),
      .i_data (map_push),
      .o_valid(o_map_req_valid),
      .i_ready(i_map_req_ready),
      .o_data (o_map_req),
      .o_count(map_count)
  );

  // map responses
  assign resp_mine = i_map_resp_valid && i_map_resp.client == MAP_CLIENT_FRONTEND;
  assign trim_resp_valid = resp_mine && i_map_resp.id[MAP_ID_TRIM_BIT];
  assign lookup_resp_valid = resp_mine && !i_map_resp.id[MAP_ID_TRIM_BIT];

  // read tracker
  dcf_read_tracker u_tracker (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (lookup_issue),
      .i_alloc_tag         (issue_tag),
      .i_alloc_offset      (issued[issue_tag]),
      .o_alloc_ready       (alloc_ready),
      .o_alloc_index       (alloc_index),
      .i_begin_valid       (o_read_begin_valid),
      .i_begin_index       (o_map_req.id[TRACK_W-1:0]),
      .i_epoch             (i_read_epoch),
      .o_read_end_valid    (o_read_end_valid),
      .o_read_end_epoch    (o_read_end_epoch),
      .i_lookup_valid      (lookup_resp_valid),
      .i_lookup_index      (i_map_resp.id[TRACK_W-1:0]),
      .i_lookup_entry      (i_map_resp.previous),
      .o_query_valid       (o_query_valid),
      .i_query_ready       (i_query_ready),
      .o_query             (o_query),
      .i_query_answer_valid(i_query_answer_valid),
      .i_query_answer      (i_query_answer),
      .i_retain_sent       (i_retain_sent),
      .i_die_ready         (i_die_ready),
      .o_die_read_valid    (o_die_read_valid),
      .i_die_read_ready    (i_die_read_ready),
      .o_die_read          (o_die_read),
      .i_die_status_valid  (i_die_status_valid),
      .o_die_status_ready  (o_die_status_ready),
      .i_die_status        (i_die_status),
      .o_poison_req_valid  (o_poison_req_valid),
      .i_poison_req_ready  (i_poison_req_ready),
      .o_poison_req        (o_poison_req),
      .o_poison_tag        (poison_tag),
      .i_poison_base       (range_lba[poison_tag]),
      .o_result_valid      (o_result_valid),
      .i_result_ready      (i_result_ready),
      .o_result            (o_result)
  );

  assign result_fire = o_result_valid && i_result_ready;

  // read epoch taken when the arbiter accepts the lookup
  assign o_read_begin_valid = o_map_req_valid && i_map_req_ready && o_map_req.op == MAP_LOOKUP;
  assign o_read_begin_epoch = i_read_epoch;

  // flush ring, barriers requested and answered in acceptance order
  assign ring_push = admit_valid && !admit_ranged;
  assign barrier_load = (!barrier_valid_r || i_barrier_req_ready) && ring_issue_r != ring_write_r;
  assign barrier_fire = o_barrier_req_valid && i_barrier_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_write_r <= '0;
      ring_issue_r <= '0;
      ring_accept_r <= '0;
      ring_done_r <= '0;
      barrier_valid_r <= 1'b0;
    end else begin
      if (ring_push) begin
        ring_write_r <= ring_write_r + 1'b1;
      end
      if (barrier_load) begin
        ring_issue_r <= ring_issue_r + 1'b1;
        barrier_valid_r <= 1'b1;
      end else if (barrier_fire) begin
        barrier_valid_r <= 1'b0;
      end
      if (barrier_fire) begin
        ring_accept_r <= ring_accept_r + 1'b1;
      end
      if (i_barrier_done) begin
        ring_done_r <= ring_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_push) begin
      ring_r[ring_write_r[TAG_W-1:0]] <= admit_tag;
    end
    if (barrier_load) begin
      barrier_req_r <= lba[ring_r[ring_issue_r[TAG_W-1:0]]];
    end
  end

  assign o_barrier_req_valid = barrier_valid_r && i_rst_n;
  assign o_barrier_req = barrier_req_r;

  // statistics
  assign executed = cpl_fire && !(cpl_head.status inside {STATUS_NOT_READY, STATUS_DUPLICATE_TAG,
      STATUS_ZERO_LENGTH, STATUS_LBA_RANGE});
  assign executed_op = op[cpl_head.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_read        <= 1'b0;
      o_stat_write       <= 1'b0;
      o_stat_trim        <= 1'b0;
      o_stat_flush       <= 1'b0;
      o_stat_read_block  <= 1'b0;
      o_stat_write_block <= 1'b0;
    end else begin
      o_stat_read        <= executed && executed_op == HOST_READ;
      o_stat_write       <= executed && executed_op == HOST_WRITE;
      o_stat_trim        <= executed && executed_op == HOST_TRIM;
      o_stat_flush       <= executed && executed_op == HOST_FLUSH;
      o_stat_read_block  <= result_fire;
      o_stat_write_block <= handle_take;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // every valid and ready low in reset
  assert property (disable iff (1'b0) !i_rst_n |-> !o_cmd_ready && !o_handle_ready &&
                   !o_result_valid && !o_cpl_valid && !o_map_req_valid && !o_write_block_valid &&
                   !o_query_valid && !o_die_read_valid && !o_die_status_ready &&
                   !o_barrier_req_valid && !o_poison_req_valid && !o_buffer_valid &&
                   !o_read_begin_valid && o_read_end_valid == '0 && o_trim_credit_take == '0 &&
                   !o_trim_credit_return)
  else $error("front end handshake open during reset");

  // pipeline queues never overflow
  assert property (stage2_valid_r && stage2_error |-> error_push_ready)
  else $error("error completion lost");

  assert property ((take_error || take_table) |-> cpl_push_ready)
  else $error("completion queue overrun");

  // handle accounting: every handle that transfers is taken or released, in port order
  int handles_in_r;
  int handles_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handles_in_r  <= 0;
      handles_out_r <= 0;
    end else begin
      handles_in_r  <= handles_in_r + int'(i_handle_valid && o_handle_ready);
      handles_out_r <= handles_out_r + int'(handle_take) + int'(handle_drop);
    end
  end

  assert property (handles_in_r - handles_out_r == int'(handle_count))
  else $error("write handle lost or duplicated");

  assert property (!(handle_take && handle_drop))
  else $error("handle both taken and released");

  assert property (o_buffer_valid && !i_buffer_ready |=> o_buffer_valid && $stable(o_buffer))
  else $error("buffer release dropped while stalled");

  assert property (block_valid_r |-> block_push_ready)
  else $error("write block lost");

  assert property (map_valid_r |-> map_push_ready)
  else $error("map request lost");

  // trim credits: never more taken than held, an op never empty
  assert property (trim_op |-> trim_count != '0 && CREDIT_W'(trim_count) <= i_trim_credit)
  else $error("trim op formed without its credits");

  assert property (trim_op |-> int'(trim_start) + int'(trim_count) <= LINE_ENTRIES)
  else $error("trim op crosses its cache line");

  // every trim response settles one credit taken earlier
  int credits_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_held_r <= 0;
    end else begin
      credits_held_r <= credits_held_r + int'(o_trim_credit_take) - int'(trim_resp_valid);
    end
  end

  assert property (trim_resp_valid |-> credits_held_r > 0)
  else $error("trim response without a credit held");

  assert property (o_barrier_req_valid && !i_barrier_req_ready |=> o_barrier_req_valid && $stable(
      o_barrier_req
  ))
  else $error("barrier request dropped while stalled");

  assert property (RING_W'(ring_write_r - ring_done_r) <= RING_W'(unsigned'(CMDS)))
  else $error("flush ring overrun");

  assert property (i_barrier_done |-> ring_accept_r != ring_done_r)
  else $error("barrier done without an outstanding barrier");

  assert property (ring_push |-> op[admit_tag] == HOST_FLUSH)
  else $error("non-flush command in the flush ring");

  assert property (resp_mine |-> i_map_resp.id[MAP_REQ_ID_W-1:MAP_ID_TRIM_BIT+1] == '0)
  else $error("map response id outside the front end's range");

  assert property (retire_valid |-> state[cpl_head.tag] inside {CMD_CPL, CMD_ERROR})
  else $error("completion of a command that is not finished");

  assert property (result_fire |-> state[o_result.tag] == CMD_RUN && op[o_result.tag] == HOST_READ)
  else $error("read result after completion");

  assert property (i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(i_cmd))
  else $error("host withdrew a command");

  assert property (i_handle_valid && !o_handle_ready |=> i_handle_valid && $stable(i_handle))
  else $error("host withdrew a write handle");

  // command accounting: every accepted command is in the table, a duplicate on its way or completed
  int accepted_r;
  int completed_r;
  int duplicates_queued_r;
  int stage_duplicates;
  int in_table;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= 0;
      completed_r <= 0;
      duplicates_queued_r <= 0;
    end else begin
      accepted_r <= accepted_r + int'(cmd_fire);
      completed_r <= completed_r + int'(cpl_fire);
      duplicates_queued_r <= duplicates_queued_r + int'(stage2_valid_r && stage2_duplicate_r) -
          int'(cpl_fire && !cpl_head.retire);
    end
  end

  always_comb begin
    in_table = 0;
    for (int entry = 0; entry < CMDS; entry++) begin
      in_table += int'(state[entry] != CMD_FREE);
    end
    stage_duplicates = int'(stage1_valid_r && stage1_duplicate_r) +
        int'(stage2_valid_r && stage2_duplicate_r);
  end

  assert property (accepted_r - completed_r == in_table + stage_duplicates + duplicates_queued_r)
  else $error("command lost or duplicated");

  // Older conflicting commands must all be gone when a command starts. A handle may wait at the
  // port only when every older write has all its handles, because the write it belongs to can
  // wait on a read that waits on any older write. Ages exist for these checks alone.
  int unsigned age_r[CMDS];
  int unsigned age_next_r;
  cmd_state_e state_last_r[CMDS];
  logic order_error_r;
  logic handle_order_error;

  function automatic logic conflicts(input logic [TAG_W-1:0] a, input logic [TAG_W-1:0] b);
    return (modifies[a] || modifies[b]) && range_lba[a] < range_end[b] &&
        range_lba[b] < range_end[a];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_next_r <= 0;
      order_error_r <= 1'b0;
    end else begin
      order_error_r <= 1'b0;
      if (insert_valid) begin
        age_r[i_cmd.tag] <= age_next_r;
      end
      age_next_r <= age_next_r + 1;
      for (int entry = 0; entry < CMDS; entry++) begin
        if (state[entry] == CMD_RUN && state_last_r[entry] != CMD_RUN && op[entry] != HOST_FLUSH) begin
          for (int other = 0; other < CMDS; other++) begin
            if (other != entry && blocking[other] && age_r[other] < age_r[entry] && conflicts(
                    TAG_W'(unsigned'(entry)), TAG_W'(unsigned'(other))
                )) begin
              order_error_r <= 1'b1;
            end
          end
        end
      end
    end
    state_last_r <= state;
  end

  always_comb begin
    handle_order_error = 1'b0;
    if (handle_valid && !handle_head.unwanted && state[handle_head.tag] == CMD_WAIT) begin
      for (int other = 0; other < CMDS; other++) begin
        if (other != int'(handle_head.tag) && state[other] inside {CMD_WAIT, CMD_RUN} &&
            op[other] == HOST_WRITE && issued[other] != nlb[other] &&
            age_r[other] < age_r[handle_head.tag]) begin
          handle_order_error = 1'b1;
        end
      end
    end
  end

  assert property (!order_error_r)
  else $error("command started while an older conflicting command was in flight");

  assert property (!handle_order_error)
  else $error("write handle sent ahead of an older overlapping write's handles");

  // a held handle's write keeps its tag until the handle leaves
  logic [1:0] owner_error;

  always_comb begin
    for (int place = 0; place < 2; place++) begin
      owner_error[place] = handle_queue_valid_r[place] && !handle_queue_r[place].unwanted &&
          !(state[handle_queue_r[place].tag] inside {CMD_CHECK, CMD_WAIT, CMD_RUN} &&
            op[handle_queue_r[place].tag] == HOST_WRITE &&
            handle_queue_r[place].offset < issued[handle_queue_r[place].tag]);
    end
  end

  assert property (owner_error == '0)
  else $error("held write handle outlived its write");

  assert property (handle_queue_valid_r[1] |-> handle_queue_valid_r[0])
  else $error("handle queue has a hole at its head");
`endif

endmodule
