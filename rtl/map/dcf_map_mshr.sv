module dcf_map_mshr
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic        [ DRAM_PAGE_W-1:0]                 i_map_page,
    input  logic        [      LINE_W-1:0]                 i_cam_line,
    output logic                                           o_cam_hit,
    output logic        [      MSHR_W-1:0]                 o_cam_index,
    output logic        [        WAYS-1:0]                 o_cam_reserved,
    output logic        [        MSHR_W:0]                 o_free_count,
    input  logic                                           i_alloc_valid,
    input  logic        [      LINE_W-1:0]                 i_alloc_line,
    input  logic        [       WAY_W-1:0]                 i_alloc_way,
    input  logic                                           i_alloc_wait,
    input  logic        [   WB_SLOT_W-1:0]                 i_alloc_slot,
    output logic        [      MSHR_W-1:0]                 o_alloc_index,
    input  logic                                           i_release_valid,
    input  logic        [      MSHR_W-1:0]                 i_release_index,
    output logic                                           o_replay_valid,
    output logic        [      MSHR_W-1:0]                 o_replay_index,
    output logic        [       WAY_W-1:0]                 o_replay_way,
    output logic        [      LINE_W-1:0]                 o_replay_line,
    output logic                                           o_replay_dirty,
    input  logic        [ WRITE_BACKS-1:0]                 i_slot_free,
    input  logic        [ WRITE_BACKS-1:0]                 i_slot_failed,
    output logic        [   WB_SLOT_W-1:0]                 o_local_slot,
    output logic        [      BEAT_W-1:0]                 o_local_beat,
    input  logic        [  AXI_DATA_W-1:0]                 i_local_data,
    output logic                                           o_local_done,
    input  logic                                           i_local_hold,
    output logic        [ WRITE_BACKS-1:0]                 o_local_slots,
    output logic                                           o_local_pending,
    output logic                                           o_fill_valid,
    output logic        [       WAY_W-1:0]                 o_fill_way,
    output logic        [       SET_W-1:0]                 o_fill_set,
    output logic        [      BEAT_W-1:0]                 o_fill_beat,
    output logic        [BEAT_ENTRIES-1:0][CODEWORD_W-1:0] o_fill_code,
    input  logic                                           i_fill_write,
    output logic                                           o_dram_ar_valid,
    input  logic                                           i_dram_ar_ready,
    output dram_cmd_t                                      o_dram_ar,
    output logic        [      LINE_W-1:0]                 o_dram_ar_line,
    input  logic                                           i_dram_r_valid,
    output logic                                           o_dram_r_ready,
    input  dram_rbeat_t                                    i_dram_r,
    output logic                                           o_read_error,
    output logic                                           o_idle,
    input  logic                                           i_hit_valid,
    input  logic        [      LINE_W-1:0]                 i_hit_line
);

  typedef enum logic [2:0] {
    MSHR_FREE  = 3'd0,
    MSHR_WAIT  = 3'd1,
    MSHR_ISSUE = 3'd2,
    MSHR_FILL  = 3'd3,
    MSHR_LOCAL = 3'd4,
    MSHR_READY = 3'd5
  } mshr_state_e;

  localparam int FILL_BUFFER_DEPTH = MSHRS * BEATS;
  localparam int FILL_BUFFER_W = $clog2(FILL_BUFFER_DEPTH);
  localparam int HEAD_DEPTH = 2;

  typedef struct packed {
    logic [MSHR_W-1:0]     mshr;
    logic [BEAT_W-1:0]     beat;
    logic                  error;
    logic [AXI_DATA_W-1:0] data;
  } fill_beat_t;

  localparam int FILL_BEAT_W = $bits(fill_beat_t);

  mshr_state_e [        MSHRS-1:0]                state_r;
  logic        [        MSHRS-1:0][   LINE_W-1:0] line_r;
  logic        [        MSHRS-1:0][    WAY_W-1:0] way_r;
  logic        [        MSHRS-1:0][WB_SLOT_W-1:0] slot_r;
  logic        [        MSHRS-1:0][   BEAT_W-1:0] beats_r;
  logic        [        MSHRS-1:0]                dirty_fill_r;
  logic        [        MSHRS-1:0]                free;
  logic        [        MSHRS-1:0]                issue;
  logic        [        MSHRS-1:0]                wake;
  logic        [        MSHRS-1:0]                local_ready;
  logic        [       MSHR_W-1:0]                free_index;
  logic        [       MSHR_W-1:0]                issue_index;
  logic        [       MSHR_W-1:0]                local_index;
  logic        [         MSHR_W:0]                free_count_r;
  logic                                           ar_valid_r;
  logic        [       MSHR_W-1:0]                ar_index_r;
  logic                                           ar_load;
  logic                                           fill_valid_r;
  logic        [       MSHR_W-1:0]                fill_mshr_r;
  logic        [       BEAT_W-1:0]                fill_beat_r;
  logic        [   AXI_DATA_W-1:0]                fill_data_r;
  logic                                           fill_error_r;
  logic                                           fill_local_r;
  logic                                           fill_take;
  logic                                           r_take;
  logic                                           local_take;
  logic                                           local_active_r;
  logic        [       MSHR_W-1:0]                local_mshr_r;
  logic        [       BEAT_W-1:0]                local_beat_r;
  logic                                           fill_last;
  logic                                           replay_push;
  logic                                           queue_ready;
  logic        [       MSHR_W-1:0]                queue_head;
  logic        [         MSHR_W:0]                queue_count;
  logic        [       MSHR_W-1:0]                r_mshr;
  fill_beat_t                                     r_beat;
  logic                                           bypass;
  logic                                           buffer_push;
  logic                                           buffer_read;
  logic        [FILL_BUFFER_W-1:0]                buffer_write_ptr_r;
  logic        [FILL_BUFFER_W-1:0]                buffer_read_ptr_r;
  logic        [  FILL_BUFFER_W:0]                buffer_count_r;
  logic                                           buffer_read_r;
  fill_beat_t                                     buffer_word;
  logic                                           head_ready;
  logic                                           head_valid;
  fill_beat_t                                     head_beat;
  logic                                           head_take;
  logic        [              1:0]                head_count;

  // cam and reservations
  always_comb begin
    o_cam_hit = 1'b0;
    o_cam_index = '0;
    o_cam_reserved = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (state_r[mshr] != MSHR_FREE && line_r[mshr] == i_cam_line) begin
        o_cam_hit   = 1'b1;
        o_cam_index = MSHR_W'(unsigned'(mshr));
      end
      if (state_r[mshr] != MSHR_FREE && line_r[mshr][SET_W-1:0] == i_cam_line[SET_W-1:0]) begin
        o_cam_reserved[way_r[mshr]] = 1'b1;
      end
    end
  end

  // request lists
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      free[mshr] = state_r[mshr] == MSHR_FREE;
      issue[mshr] = state_r[mshr] == MSHR_ISSUE;
      wake[mshr] = state_r[mshr] == MSHR_WAIT && i_slot_free[slot_r[mshr]];
      local_ready[mshr] = state_r[mshr] == MSHR_WAIT && i_slot_failed[slot_r[mshr]] && !i_local_hold;
    end
  end

  // lines taken from a failed slot that are not yet back in the cache as dirty
  always_comb begin
    o_local_slots   = '0;
    o_local_pending = 1'b0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (state_r[mshr] == MSHR_LOCAL) begin
        o_local_slots[slot_r[mshr]] = 1'b1;
        o_local_pending = 1'b1;
      end
      if (state_r[mshr] == MSHR_READY && dirty_fill_r[mshr]) begin
        o_local_pending = 1'b1;
      end
    end
  end

  always_comb begin
    free_index  = '0;
    issue_index = '0;
    local_index = '0;
    for (int mshr = MSHRS - 1; mshr >= 0; mshr--) begin
      if (free[mshr]) begin
        free_index = MSHR_W'(unsigned'(mshr));
      end
      if (issue[mshr]) begin
        issue_index = MSHR_W'(unsigned'(mshr));
      end
      if (local_ready[mshr]) begin
        local_index = MSHR_W'(unsigned'(mshr));
      end
    end
  end

  assign o_alloc_index = free_index;
  assign o_free_count = free_count_r;

  // read requests
  assign ar_load = (issue != '0) && (!ar_valid_r || i_dram_ar_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_index_r <= '0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
      ar_index_r <= issue_index;
    end else if (i_dram_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_dram_ar_valid = ar_valid_r && i_rst_n;
  assign o_dram_ar.tag = DRAM_TAG_W'(ar_index_r);
  assign o_dram_ar.addr = line_address(i_map_page, line_r[ar_index_r]);
  assign o_dram_ar.len = LINE_LEN;
  assign o_dram_ar_line = line_r[ar_index_r];

  // Read data is always taken, because the R channel is shared with every other DRAM client and a
  // beat held here can block the read that would end a commit stall. A beat waits in the fill
  // buffer while the fill register is busy. The buffer has room for four beats per MSHR, so it
  // cannot overflow.
  assign o_dram_r_ready = i_rst_n;
  assign r_take = i_dram_r_valid && i_rst_n;
  assign r_mshr = MSHR_W'(i_dram_r.tag);
  assign fill_take = !fill_valid_r || i_fill_write;
  assign fill_last = i_fill_write && fill_beat_r == LAST_BEAT;

  assign r_beat.mshr = r_mshr;
  assign r_beat.beat = beats_r[r_mshr];
  assign r_beat.error = i_dram_r.resp != AXI_RESP_OKAY;
  assign r_beat.data = i_dram_r.data;

  // an empty buffer passes the beat straight to the fill register
  assign bypass = r_take && fill_take && buffer_count_r == '0 && !buffer_read_r && !head_valid;
  assign buffer_push = r_take && !bypass;

  // A read is started only when the head queue has room for its word in the next cycle, because
  // the RAM does not hold its output.
  assign head_take = head_valid && fill_take;
  assign buffer_read = i_rst_n && buffer_count_r != '0 &&
      (int'(head_count) + int'(buffer_read_r) - int'(head_take)) < HEAD_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_write_ptr_r <= '0;
      buffer_read_ptr_r  <= '0;
      buffer_count_r     <= '0;
      buffer_read_r      <= 1'b0;
    end else begin
      buffer_read_r <= buffer_read;
      buffer_count_r <= buffer_count_r + (FILL_BUFFER_W + 1)'(buffer_push) -
          (FILL_BUFFER_W + 1)'(buffer_read);
      if (buffer_push) begin
        buffer_write_ptr_r <= buffer_write_ptr_r + 1'b1;
      end
      if (buffer_read) begin
        buffer_read_ptr_r <= buffer_read_ptr_r + 1'b1;
      end
    end
  end

  dcf_ram_1r1w #(
      .DEPTH(FILL_BUFFER_DEPTH),
      .WIDTH(FILL_BEAT_W)
  ) u_fill_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (buffer_read),
      .i_raddr(buffer_read_ptr_r),
      .o_rdata(buffer_word),
      .i_we   (buffer_push),
      .i_waddr(buffer_write_ptr_r),
      .i_wdata(r_beat)
  );

  // head queue between the RAM and the fill register
  dcf_fifo #(
      .WIDTH(FILL_BEAT_W),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(buffer_read_r),
      .o_ready(head_ready),
      .i_data (buffer_word),
      .o_valid(head_valid),
      .i_ready(fill_take),
      .o_data (head_beat),
      .o_count(head_count)
  );

  // fill register
  assign local_take = local_active_r && fill_take && !head_valid && !bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_local_r <= 1'b0;
      fill_error_r <= 1'b0;
      fill_mshr_r  <= '0;
      fill_beat_r  <= '0;
    end else if (head_take) begin
      fill_valid_r <= 1'b1;
      fill_local_r <= 1'b0;
      fill_mshr_r  <= head_beat.mshr;
      fill_beat_r  <= head_beat.beat;
      fill_error_r <= head_beat.error;
    end else if (bypass) begin
      fill_valid_r <= 1'b1;
      fill_local_r <= 1'b0;
      fill_mshr_r  <= r_beat.mshr;
      fill_beat_r  <= r_beat.beat;
      fill_error_r <= r_beat.error;
    end else if (local_take) begin
      fill_valid_r <= 1'b1;
      fill_local_r <= 1'b1;
      fill_mshr_r  <= local_mshr_r;
      fill_beat_r  <= local_beat_r;
      fill_error_r <= 1'b0;
    end else if (i_fill_write) begin
      fill_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      fill_data_r <= head_beat.data;
    end else if (bypass) begin
      fill_data_r <= r_beat.data;
    end else if (local_take) begin
      fill_data_r <= i_local_data;
    end
  end

  // local fill from a slot whose write-back failed twice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_active_r <= 1'b0;
      local_mshr_r   <= '0;
      local_beat_r   <= '0;
    end else if (!local_active_r && local_ready != '0) begin
      local_active_r <= 1'b1;
      local_mshr_r   <= local_index;
      local_beat_r   <= '0;
    end else if (local_take) begin
      local_beat_r <= local_beat_r + 1'b1;
      if (local_beat_r == LAST_BEAT) begin
        local_active_r <= 1'b0;
      end
    end
  end

  assign o_local_slot = slot_r[local_mshr_r];
  assign o_local_beat = local_beat_r;
  assign o_local_done = fill_last && fill_local_r;

  // beat to the macros
  assign o_fill_valid = fill_valid_r;
  assign o_fill_way   = way_r[fill_mshr_r];
  assign o_fill_set   = line_r[fill_mshr_r][SET_W-1:0];
  assign o_fill_beat  = fill_beat_r;

  for (genvar lane = 0; lane < BEAT_ENTRIES; lane++) begin : g_fill_code
    entry_t entry;

    assign entry = fill_error_r ? ENTRY_POISON : entry_t'(fill_data_r[lane*ENTRY_W+:ENTRY_W]);

    dcf_secded_enc u_enc (
        .i_data(entry),
        .o_code(o_fill_code[lane])
    );
  end

  assign o_read_error = r_take && i_dram_r.resp != AXI_RESP_OKAY;

  // replay queue, in fill completion order
  assign replay_push  = fill_last;

  dcf_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(MSHRS)
  ) u_replay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(replay_push),
      .o_ready(queue_ready),
      .i_data (fill_mshr_r),
      .o_valid(o_replay_valid),
      .i_ready(i_release_valid),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign o_replay_index = queue_head;
  assign o_replay_way   = way_r[queue_head];
  assign o_replay_line  = line_r[queue_head];
  assign o_replay_dirty = dirty_fill_r[queue_head];

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: MSHR_FREE};
      free_count_r <= (MSHR_W + 1)'(MSHRS);
    end else begin
      free_count_r <= free_count_r - (MSHR_W + 1)'(i_alloc_valid) + (MSHR_W + 1)'(i_release_valid);

      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (wake[mshr]) begin
          state_r[mshr] <= MSHR_ISSUE;
        end
      end

      if (!local_active_r && local_ready != '0) begin
        state_r[local_index] <= MSHR_LOCAL;
      end

      if (ar_load) begin
        state_r[issue_index] <= MSHR_FILL;
      end

      if (fill_last) begin
        state_r[fill_mshr_r] <= MSHR_READY;
      end

      if (i_release_valid) begin
        state_r[i_release_index] <= MSHR_FREE;
      end

      if (i_alloc_valid) begin
        state_r[free_index] <= i_alloc_wait ? MSHR_WAIT : MSHR_ISSUE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      line_r[free_index] <= i_alloc_line;
      way_r[free_index] <= i_alloc_way;
      slot_r[free_index] <= i_alloc_slot;
      beats_r[free_index] <= '0;
      dirty_fill_r[free_index] <= 1'b0;
    end
    if (r_take) begin
      beats_r[r_mshr] <= beats_r[r_mshr] + 1'b1;
      if (i_dram_r.resp != AXI_RESP_OKAY) begin
        dirty_fill_r[r_mshr] <= 1'b1;
      end
    end
    if (o_local_done) begin
      dirty_fill_r[fill_mshr_r] <= 1'b1;
    end
  end

  assign o_idle = free == '1 && !fill_valid_r && !ar_valid_r && buffer_count_r == '0 &&
      !buffer_read_r && !head_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_alloc_valid |-> free_count_r != '0 && free[free_index])
  else $error("MSHR allocated with none free");

  assert property (i_alloc_valid |-> !line_busy(i_alloc_line))
  else $error("second MSHR for one line");

  assert property (i_release_valid |-> state_r[i_release_index] == MSHR_READY &&
                   o_replay_valid && queue_head == i_release_index)
  else $error("MSHR released out of replay order");

  assert property (free_count_r == (MSHR_W + 1)'(unsigned'($countones(free))))
  else $error("MSHR free count out of step");

  assert property (r_take |-> state_r[r_mshr] == MSHR_FILL)
  else $error("read beat for an MSHR with no read outstanding");

  assert property (int'(queue_count) == count_state(MSHR_READY))
  else $error("replay queue out of step with the filled MSHRs");

  assert property (r_take |-> i_dram_r.last == (beats_r[r_mshr] == LAST_BEAT))
  else $error("read burst length differs from a line");

  // per-LBA order: no operation passes one that waits for its line
  assert property (i_hit_valid |-> !line_busy(i_hit_line))
  else $error("hit on a line that has an MSHR");

  assert property (disable iff (1'b0) i_rst_n |-> o_dram_r_ready)
  else $error("read data refused outside reset");

  assert property (buffer_push |-> int'(buffer_count_r) < FILL_BUFFER_DEPTH)
  else $error("fill buffer overflow");

  assert property (buffer_read_r |-> head_ready)
  else $error("fill head queue overflow");

  assert property (buffer_read |-> buffer_count_r != '0)
  else $error("fill buffer underflow");

  // beats of one line reach the macros in order, so the last one completes the line
  logic [MSHRS-1:0][BEAT_W-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      written_r[free_index] <= '0;
    end
    if (i_fill_write) begin
      written_r[fill_mshr_r] <= written_r[fill_mshr_r] + 1'b1;
    end
  end

  assert property (i_fill_write |-> fill_beat_r == written_r[fill_mshr_r])
  else $error("fill beat %0d of MSHR %0d written out of order", fill_beat_r, fill_mshr_r);

  assert property (replay_push |-> queue_ready)
  else $error("replay queue overflow");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("read request changed before it was taken");

  // one line and one way per live MSHR
  for (genvar first = 0; first < MSHRS; first++) begin : g_unique
    for (genvar second = first + 1; second < MSHRS; second++) begin : g_pair
      assert property (state_r[first] != MSHR_FREE && state_r[second] != MSHR_FREE |->
                       line_r[first] != line_r[second] &&
                       !(line_r[first][SET_W-1:0] == line_r[second][SET_W-1:0] &&
                         way_r[first] == way_r[second]))
      else $error("MSHRs %0d and %0d share a line or a way", first, second);
    end
  end

  function automatic int count_state(input mshr_state_e state);
    int count = 0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      count += int'(state_r[mshr] == state);
    end
    return count;
  endfunction

  function automatic logic line_busy(input logic [LINE_W-1:0] line);
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (state_r[mshr] != MSHR_FREE && line_r[mshr] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
`endif

endmodule
