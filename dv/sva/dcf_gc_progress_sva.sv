module dcf_gc_progress_sva
  import dcf_pkg::*;
#(
    parameter int DELAY = 1,
    parameter int BOUND = 40
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [               3:0] i_state,
    input logic                      i_walk_start,
    input logic                      i_collecting,
    input logic [SLOTS_PER_PAGE-1:0] i_issue_slots,
    input logic                      i_ar_fire,
    input logic [     AXI_LEN_W-1:0] i_ar_len,
    input logic                      i_beat_fire,
    input logic                      i_status_fire,
    input logic                      i_reloc_fire,
    input logic                      i_reloc_done,
    input logic                      i_report_valid,
    input logic                      i_reloc_valid,
    input logic                      i_waiting_on_ready
);

  localparam logic [3:0] STATE_INFO_WAIT = 4'd4;
  localparam logic [3:0] STATE_COUNT_WAIT = 4'd10;
  localparam logic [3:0] STATE_FINISH = 4'd11;

  int   beats_r;
  int   statuses_r;
  int   relocations_r;
  int   beat_wait_r;
  int   status_wait_r;
  int   reloc_wait_r;
  int   report_wait_r;
  int   progress_wait_r;
  int   issued;
  logic report_due;
  logic late;
  logic progress;

  always_comb begin
    issued = 0;
    for (int slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
      issued += int'(i_issue_slots[slot]);
    end
  end

  assign report_due = i_state == STATE_INFO_WAIT || i_state == STATE_COUNT_WAIT;

  // answers owed to the engine and how long each has waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r       <= 0;
      statuses_r    <= 0;
      relocations_r <= 0;
      beat_wait_r   <= 0;
      status_wait_r <= 0;
      reloc_wait_r  <= 0;
      report_wait_r <= 0;
    end else begin
      beats_r       <= beats_r + (i_ar_fire ? int'(i_ar_len) + 1 : 0) - int'(i_beat_fire);
      statuses_r    <= statuses_r + issued - int'(i_status_fire);
      relocations_r <= relocations_r + int'(i_reloc_fire) - int'(i_reloc_done);
      beat_wait_r   <= (beats_r != 0 && !i_beat_fire) ? beat_wait_r + 1 : 0;
      status_wait_r <= (statuses_r != 0 && !i_status_fire) ? status_wait_r + 1 : 0;
      reloc_wait_r  <= (relocations_r != 0 && !i_reloc_done) ? reloc_wait_r + 1 : 0;
      report_wait_r <= (report_due && !i_report_valid) ? report_wait_r + 1 : 0;
    end
  end

  // A cycle in which a neighbour holds a ready low, every die with a read waiting is busy, or an
  // answer has been owed for DELAY cycles or more is not counted, because the bound holds only
  // with prompt neighbours.
  assign late = i_waiting_on_ready || beat_wait_r >= DELAY || status_wait_r >= DELAY ||
      reloc_wait_r >= DELAY || report_wait_r >= DELAY;

  assign progress = i_reloc_valid || i_state == STATE_FINISH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_walk_start || progress || !i_collecting) begin
      progress_wait_r <= 0;
    end else if (!late) begin
      progress_wait_r <= progress_wait_r + 1;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_collecting && !progress && !late && progress_wait_r == BOUND - 1 |=>
                   progress || !i_collecting || late)
  else $error("GC victim made no progress within %0d prompt cycles", BOUND);

endmodule

bind dcf_gc_engine dcf_gc_progress_sva u_gc_progress_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_state(state_r),
    .i_walk_start(walk_start),
    .i_collecting(collecting),
    .i_issue_slots(issue_slots),
    .i_ar_fire(o_dram_ar_valid && i_dram_ar_ready),
    .i_ar_len(o_dram_ar.len),
    .i_beat_fire(i_dram_r_valid && o_dram_r_ready),
    .i_status_fire(i_status_valid && o_status_ready),
    .i_reloc_fire(o_reloc_valid && i_reloc_ready),
    .i_reloc_done(i_reloc_done_valid),
    .i_report_valid(i_sb_report_valid),
    .i_reloc_valid(o_reloc_valid),
    .i_waiting_on_ready((o_victim_req_valid && !i_victim_req_ready) ||
                        (o_sb_read_valid && !i_sb_read_ready) ||
                        (o_sb_update_valid && !i_sb_update_ready) ||
                        (o_victim_clear_valid && !i_victim_clear_ready) ||
                        (o_reloc_valid && !i_reloc_ready) || (o_buffer_valid && !i_buffer_ready) ||
                        (o_die_valid && !i_die_ready) || (o_dram_ar_valid && !i_dram_ar_ready) ||
                        (o_lost_valid && !i_lost_ready) ||
                        (o_quarantine_valid && !i_quarantine_ready) ||
                        (u_walk.head_valid != '0 && u_walk.issue_request == '0 && credit_ok) ||
                        (u_walk.offer_valid_r && !o_die_valid && credit_ok) ||
                        (state_r == VICTIM_DRAIN && !i_tracker_idle) ||
                        state_r == VICTIM_CONFIRM || u_move.lost_open_valid)
);
