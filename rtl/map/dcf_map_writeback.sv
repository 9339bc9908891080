module dcf_map_writeback
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [ DRAM_PAGE_W-1:0] i_map_page,
    input  logic        [      LINE_W-1:0] i_cam_line,
    output logic        [ WRITE_BACKS-1:0] o_cam_hit,
    output logic        [ WRITE_BACKS-1:0] o_slot_free,
    output logic        [ WRITE_BACKS-1:0] o_slot_failed,
    output logic        [   WB_SLOT_W-1:0] o_free_index,
    input  logic                           i_alloc_valid,
    input  logic        [      LINE_W-1:0] i_alloc_line,
    input  logic                           i_load_valid,
    input  logic        [   WB_SLOT_W-1:0] i_load_slot,
    input  entry_t      [LINE_ENTRIES-1:0] i_load_entries,
    input  logic        [   WB_SLOT_W-1:0] i_local_slot,
    input  logic        [      BEAT_W-1:0] i_local_beat,
    output logic        [  AXI_DATA_W-1:0] o_local_data,
    input  logic                           i_local_done,
    input  logic                           i_resend,
    input  logic        [ WRITE_BACKS-1:0] i_resend_skip,
    output logic                           o_retry,
    output logic                           o_dram_aw_valid,
    input  logic                           i_dram_aw_ready,
    output dram_cmd_t                      o_dram_aw,
    output logic                           o_dram_w_valid,
    input  logic                           i_dram_w_ready,
    output dram_wbeat_t                    o_dram_w,
    input  logic                           i_dram_b_valid,
    output logic                           o_dram_b_ready,
    input  dram_bresp_t                    i_dram_b,
    output logic                           o_write_failed,
    input  logic                           i_read_valid,
    input  logic        [      LINE_W-1:0] i_read_line,
    output logic                           o_idle
);

  localparam logic [WB_RETRY_W-1:0] RETRY_FIRE = WB_RETRY_W'((1 << WB_RETRY_W) - 3);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_READ   = 3'd1,
    SLOT_SEND   = 3'd2,
    SLOT_WAIT   = 3'd3,
    SLOT_FAILED = 3'd4
  } slot_state_e;

  slot_state_e [WRITE_BACKS-1:0]             state_r;
  logic        [WRITE_BACKS-1:0][LINE_W-1:0] line_r;
  logic        [WRITE_BACKS-1:0]             retried_r;
  line_data_t  [WRITE_BACKS-1:0]             data_r;
  logic        [WRITE_BACKS-1:0]             send;
  logic        [  WB_SLOT_W-1:0]             send_index;
  logic                                      sending_r;
  logic        [  WB_SLOT_W-1:0]             send_slot_r;
  logic                                      aw_done_r;
  logic        [     BEAT_W-1:0]             w_beat_r;
  logic                                      w_done_r;
  logic                                      aw_take;
  logic                                      w_take;
  logic                                      burst_end;
  logic                                      start;
  logic        [  WB_SLOT_W-1:0]             b_slot;
  logic                                      b_error;
  logic                                      free_any;
  logic        [ WB_RETRY_W-1:0]             retry_count_r;
  logic                                      retry;
  logic                                      resend;

  // slot lists
  always_comb begin
    o_cam_hit = '0;
    free_any = 1'b0;
    o_free_index = '0;
    send_index = '0;
    for (int slot = WRITE_BACKS - 1; slot >= 0; slot--) begin
      o_cam_hit[slot] = state_r[slot] != SLOT_FREE && line_r[slot] == i_cam_line;
      o_slot_free[slot] = state_r[slot] == SLOT_FREE;
      o_slot_failed[slot] = state_r[slot] == SLOT_FAILED;
      send[slot] = state_r[slot] == SLOT_SEND;
      if (o_slot_free[slot]) begin
        free_any = 1'b1;
        o_free_index = WB_SLOT_W'(unsigned'(slot));
      end
      if (send[slot]) begin
        send_index = WB_SLOT_W'(unsigned'(slot));
      end
    end
  end

  // burst engine, address and data presented together
  assign start = !sending_r && send != '0;
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign w_take = o_dram_w_valid && i_dram_w_ready;
  assign burst_end = sending_r && (aw_done_r || aw_take) &&
      (w_done_r || (w_take && w_beat_r == LAST_BEAT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sending_r <= 1'b0;
      send_slot_r <= '0;
      aw_done_r <= 1'b0;
      w_done_r <= 1'b0;
      w_beat_r <= '0;
    end else if (start) begin
      sending_r <= 1'b1;
      send_slot_r <= send_index;
      aw_done_r <= 1'b0;
      w_done_r <= 1'b0;
      w_beat_r <= '0;
    end else if (burst_end) begin
      sending_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_done_r <= 1'b1;
      end
      if (w_take) begin
        w_beat_r <= w_beat_r + 1'b1;
        if (w_beat_r == LAST_BEAT) begin
          w_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_dram_aw_valid = sending_r && !aw_done_r && i_rst_n;
  assign o_dram_aw.tag   = DRAM_TAG_W'(send_slot_r);
  assign o_dram_aw.addr  = line_address(i_map_page, line_r[send_slot_r]);
  assign o_dram_aw.len   = LINE_LEN;
  assign o_dram_w_valid  = sending_r && !w_done_r && i_rst_n;
  assign o_dram_w.data   = data_r[send_slot_r][w_beat_r];
  assign o_dram_w.strb   = '1;
  assign o_dram_w.last   = w_beat_r == LAST_BEAT;

  // retry timer
  // The timer fires three counts before it wraps, because the slot state and the burst start take
  // three cycles from a refusal to the next write address. A refused line is then offered again
  // at most 2^WB_RETRY_W cycles after its error response, and then once in every 2^WB_RETRY_W.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
    end else if (o_slot_failed == '0) begin
      retry_count_r <= '0;
    end else begin
      retry_count_r <= retry_count_r + 1'b1;
    end
  end

  assign retry = o_slot_failed != '0 && retry_count_r == RETRY_FIRE;
  assign resend = i_resend || retry;
  assign o_retry = retry && i_rst_n;

  // responses
  assign o_dram_b_ready = i_rst_n;
  assign b_slot = WB_SLOT_W'(i_dram_b.tag);
  assign b_error = i_dram_b.resp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= '{default: SLOT_FREE};
      retried_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        state_r[o_free_index]   <= SLOT_READ;
        retried_r[o_free_index] <= 1'b0;
      end
      if (i_load_valid) begin
        state_r[i_load_slot] <= SLOT_SEND;
      end

      // A failed slot is written once more for a checkpoint drain or a retry. An error there
      // leaves the slot failed again, and during a drain it fails the checkpoint.
      if (resend) begin
        for (int slot = 0; slot < WRITE_BACKS; slot++) begin
          if (state_r[slot] == SLOT_FAILED && !i_resend_skip[slot]) begin
            state_r[slot]   <= SLOT_SEND;
            retried_r[slot] <= 1'b1;
          end
        end
      end

      if (burst_end) begin
        state_r[send_slot_r] <= SLOT_WAIT;
      end
      if (i_dram_b_valid) begin
        if (!b_error) begin
          state_r[b_slot] <= SLOT_FREE;
        end else if (!retried_r[b_slot]) begin
          state_r[b_slot]   <= SLOT_SEND;
          retried_r[b_slot] <= 1'b1;
        end else begin
          state_r[b_slot] <= SLOT_FAILED;
        end
      end
      if (i_local_done) begin
        state_r[i_local_slot] <= SLOT_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      line_r[o_free_index] <= i_alloc_line;
    end
    if (i_load_valid) begin
      data_r[i_load_slot] <= line_data_t'(i_load_entries);
    end
  end

  assign o_local_data   = data_r[i_local_slot][i_local_beat];

  assign o_write_failed = i_dram_b_valid && b_error && retried_r[b_slot];

  always_comb begin
    o_idle = !sending_r;
    for (int slot = 0; slot < WRITE_BACKS; slot++) begin
      if (state_r[slot] != SLOT_FREE && state_r[slot] != SLOT_FAILED) begin
        o_idle = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_alloc_valid |-> free_any)
  else $error("write-back slot taken with none free");

  assert property (i_load_valid |-> state_r[i_load_slot] == SLOT_READ)
  else $error("victim data for a slot that is not waiting for it");

  assert property (i_dram_b_valid |-> state_r[b_slot] == SLOT_WAIT &&
                   i_dram_b.tag[DRAM_TAG_W-1:WB_SLOT_W] == '0)
  else $error("write response for a slot with no write outstanding");

  assert property (i_local_done |-> state_r[i_local_slot] == SLOT_FAILED)
  else $error("local fill from a slot that has not failed");

  assert property (resend |-> !i_local_done || i_resend_skip[i_local_slot])
  else $error("failed slot written again while a local fill reads it");

  assert property (o_dram_aw_valid && !i_dram_aw_ready |=> o_dram_aw_valid && $stable(o_dram_aw))
  else $error("write address changed before it was taken");

  assert property (o_dram_w_valid && !i_dram_w_ready |=> o_dram_w_valid && $stable(o_dram_w))
  else $error("write beat changed before it was taken");

  assert property (sending_r |-> state_r[send_slot_r] == SLOT_SEND)
  else $error("burst from a slot that is not sending");

  // A fill must not overtake the write-back of its own line.
  for (genvar slot = 0; slot < WRITE_BACKS; slot++) begin : g_fill_order
    assert property (i_read_valid |-> state_r[slot] == SLOT_FREE || line_r[slot] != i_read_line)
    else $error("fill of a line whose write-back in slot %0d has no response yet", slot);
  end

  for (genvar first = 0; first < WRITE_BACKS; first++) begin : g_unique
    for (genvar second = first + 1; second < WRITE_BACKS; second++) begin : g_pair
      assert property (state_r[first] != SLOT_FREE && state_r[second] != SLOT_FREE |->
                       line_r[first] != line_r[second])
      else $error("write-back slots %0d and %0d hold one line", first, second);
    end
  end
`endif

endmodule
