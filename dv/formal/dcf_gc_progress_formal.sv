module dcf_gc_progress_formal
  import dcf_pkg::*;
  import dcf_gc_pkg::*;
#(
    parameter int NUM_DIES = 1,
    parameter int NUM_PLANES = 1,
    parameter int NUM_SBS = 4,
    parameter int NUM_WLS = 1,
    parameter int NUM_LBAS = 64,
    parameter int DELAY = 1,
    parameter int BOUND = 40
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic             [  SB_W:0] i_gc_start,
    input logic             [  SB_W:0] i_gc_stop,
    input logic             [  SB_W:0] i_pool_count,
    input logic                        i_pool_low,
    input logic                        i_victim_valid,
    input logic                        i_victim_found,
    input logic             [SB_W-1:0] i_victim_sb,
    input logic                        i_no_victim,
    input logic                        i_sb_report_valid,
    input sb_report_t                  i_sb_report,
    input logic                        i_status_valid,
    input die_status_t                 i_status,
    input logic                        i_dram_r_valid,
    input dram_rbeat_t                 i_dram_r,
    input logic                        i_reloc_done_valid,
    input relocation_done_t            i_reloc_done
);

`ifdef FORMAL
  localparam int WAIT_W = $clog2(BOUND + 2);
  localparam int OUTSTANDING_W = 8;

  typedef enum logic [3:0] {
    VICTIM_IDLE       = 4'd0,
    VICTIM_SELECT     = 4'd1,
    VICTIM_CHOICE     = 4'd2,
    VICTIM_INFO       = 4'd3,
    VICTIM_INFO_WAIT  = 4'd4,
    VICTIM_MARK       = 4'd5,
    VICTIM_WALK       = 4'd6,
    VICTIM_SETTLE     = 4'd7,
    VICTIM_DRAIN      = 4'd8,
    VICTIM_COUNT      = 4'd9,
    VICTIM_COUNT_WAIT = 4'd10,
    VICTIM_FINISH     = 4'd11,
    VICTIM_CONFIRM    = 4'd12
  } victim_state_e;

  logic                               init_r = 1'b1;
  logic                               victim_req_valid;
  logic                               sb_read_valid;
  logic          [          SB_W-1:0] sb_read_sb;
  logic                               dram_ar_valid;
  dram_cmd_t                          dram_ar;
  logic                               dram_r_ready;
  logic                               die_valid;
  logic                               status_ready;
  logic                               reloc_valid;
  logic                               sb_update_valid;
  sb_update_t                         sb_update;
  logic                               mark_event_r;
  sb_op_t                             mark_op;
  sb_report_t                         mark_report;
  logic                               lost_valid;
  logic                               lost_done_r;
  logic                               collecting;
  victim_state_e                      state;
  logic                               walk_start;
  logic          [SLOTS_PER_PAGE-1:0] issue_slots;

  // responses owed by the environment
  logic          [ OUTSTANDING_W-1:0] beats_r;
  logic          [ OUTSTANDING_W-1:0] statuses_r;
  logic          [ OUTSTANDING_W-1:0] relocations_r;
  logic          [ OUTSTANDING_W-1:0] issued;
  logic          [        WAIT_W-1:0] beat_wait_r;
  logic          [        WAIT_W-1:0] status_wait_r;
  logic          [        WAIT_W-1:0] reloc_wait_r;
  logic          [        WAIT_W-1:0] report_wait_r;
  logic                               report_due;

  // cycles since the victim was marked or last gave a relocation
  logic          [        WAIT_W-1:0] progress_wait_r;
  logic                               progress;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  dcf_gc_engine #(
      .NUM_DIES       (NUM_DIES),
      .NUM_PLANES     (NUM_PLANES),
      .NUM_SBS        (NUM_SBS),
      .NUM_WLS        (NUM_WLS),
      .NUM_LBAS       (NUM_LBAS),
      .STATUS_DEPTH   (4),
      .CLEAR_DEPTH    (2),
      .WORD_DEPTH     (2),
      .DIE_QUEUE_DEPTH(2),
      .REFRESH_DEPTH  (1),
      .RETRY_CYCLES   (2)
  ) u_engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (1'b1),
      .i_gc_start          (i_gc_start),
      .i_gc_stop           (i_gc_stop),
      .i_pool_count        (i_pool_count),
      .i_pool_low          (i_pool_low),
      .i_bitmap_page       (DRAM_PAGE_W'(16)),
      .i_bbt_page          (DRAM_PAGE_W'(32)),
      .o_victim_req_valid  (victim_req_valid),
      .i_victim_req_ready  (1'b1),
      .i_victim_valid      (i_victim_valid),
      .i_victim_found      (i_victim_found),
      .i_victim_sb         (i_victim_sb),
      .i_no_victim         (i_no_victim),
      .i_refresh_valid     (1'b0),
      .o_refresh_ready     (),
      .i_refresh           ('0),
      .o_sb_read_valid     (sb_read_valid),
      .i_sb_read_ready     (1'b1),
      .o_sb_read_sb        (sb_read_sb),
      .i_sb_report_valid   (i_sb_report_valid),
      .i_sb_report         (i_sb_report),
      .i_sb_event_valid    (mark_event_r),
      .i_sb_event_op       (mark_op),
      .i_sb_event          (mark_report),
      .o_sb_update_valid   (sb_update_valid),
      .i_sb_update_ready   (1'b1),
      .o_sb_update         (sb_update),
      .o_victim_clear_valid(),
      .i_victim_clear_ready(1'b1),
      .o_victim_clear      (),
      .i_tracker_idle      (1'b1),
      .o_drain_sb          (),
      .i_drain_busy        (1'b0),
      .o_reloc_valid       (reloc_valid),
      .i_reloc_ready       (1'b1),
      .o_reloc             (),
      .i_reloc_done_valid  (i_reloc_done_valid),
      .i_reloc_done        (i_reloc_done),
      .o_pacing            (),
      .o_host_grant        (),
      .i_grant_take_valid  ('0),
      .i_grant_take_slots  ('0),
      .o_buffer_valid      (),
      .i_buffer_ready      (1'b1),
      .o_buffer            (),
      .i_dies_ready        ('1),
      .o_die_valid         (die_valid),
      .i_die_ready         (1'b1),
      .o_die               (),
      .i_status_valid      (i_status_valid),
      .o_status_ready      (status_ready),
      .i_status            (i_status),
      .o_dram_ar_valid     (dram_ar_valid),
      .i_dram_ar_ready     (1'b1),
      .o_dram_ar           (dram_ar),
      .i_dram_r_valid      (i_dram_r_valid),
      .o_dram_r_ready      (dram_r_ready),
      .i_dram_r            (i_dram_r),
      .o_lost_valid        (lost_valid),
      .i_lost_ready        (1'b1),
      .o_lost              (),
      .i_lost_done_valid   (lost_done_r),
      .i_lost_done_clear   (1'b0),
      .o_quarantine_valid  (),
      .i_quarantine_ready  (1'b1),
      .o_quarantine_sb     (),
      .o_checkpoint_request(),
      .o_collecting        (collecting),
      .o_dram_error        (),
      .o_gc_pad            ()
  );

  assign state = victim_state_e'(u_engine.state_r);

  // the tracker's event for the COLLECTING update a cycle later, and each lost slot answered a
  // cycle after its hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_event_r <= 1'b0;
      lost_done_r  <= 1'b0;
    end else begin
      mark_event_r <= sb_update_valid && sb_update.state == SB_COLLECTING;
      lost_done_r  <= lost_valid;
    end
  end

  always_comb begin
    mark_op = '0;
    mark_op.kind = SB_OP_STATE;
    mark_op.state = SB_COLLECTING;
    mark_op.sb = u_engine.victim_sb_r;
    mark_report = '0;
    mark_report.sb = u_engine.victim_sb_r;
    mark_report.info.state = SB_COLLECTING;
  end
  assign walk_start = u_engine.walk_start;
  assign issue_slots = u_engine.issue_slots;

  // DRAM beats, victim read statuses and relocation answers owed
  always_comb begin
    issued = '0;
    for (int slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
      issued = issued + OUTSTANDING_W'(issue_slots[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r       <= '0;
      statuses_r    <= '0;
      relocations_r <= '0;
    end else begin
      beats_r <= beats_r + (dram_ar_valid ? OUTSTANDING_W'(dram_ar.len) + 1'b1 : '0) -
          OUTSTANDING_W'(i_dram_r_valid);
      statuses_r <= statuses_r + issued - OUTSTANDING_W'(i_status_valid);
      relocations_r <= relocations_r + OUTSTANDING_W'(reloc_valid) -
          OUTSTANDING_W'(i_reloc_done_valid);
    end
  end

  assign report_due = state == VICTIM_INFO_WAIT || state == VICTIM_COUNT_WAIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wait_r   <= '0;
      status_wait_r <= '0;
      reloc_wait_r  <= '0;
      report_wait_r <= '0;
    end else begin
      beat_wait_r   <= (beats_r != '0 && !i_dram_r_valid) ? beat_wait_r + 1'b1 : '0;
      status_wait_r <= (statuses_r != '0 && !i_status_valid) ? status_wait_r + 1'b1 : '0;
      reloc_wait_r  <= (relocations_r != '0 && !i_reloc_done_valid) ? reloc_wait_r + 1'b1 : '0;
      report_wait_r <= (report_due && !i_sb_report_valid) ? report_wait_r + 1'b1 : '0;
    end
  end

  // environment
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_victim_valid || state == VICTIM_CHOICE);
    assume (!i_victim_valid || !i_victim_found || int'(i_victim_sb) < NUM_SBS);
    assume (!i_sb_report_valid || (report_due && i_sb_report.sb == sb_read_sb));
    assume (!i_dram_r_valid || beats_r != '0);
    assume (!i_dram_r_valid || i_dram_r.resp == AXI_RESP_OKAY);
    assume (!i_status_valid || statuses_r != '0);
    assume (!i_status_valid || (i_status.ctx.unit == DIE_UNIT_GC &&
                                i_status.result inside {DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED}));
    assume (!i_reloc_done_valid || relocations_r != '0);
    assume (!i_reloc_done_valid || i_reloc_done.victim.block == u_engine.victim_sb_r);
    assume (beat_wait_r < WAIT_W'(DELAY));
    assume (status_wait_r < WAIT_W'(DELAY));
    assume (reloc_wait_r < WAIT_W'(DELAY));
    assume (report_wait_r < WAIT_W'(DELAY));
  end

  // relocation offered or victim finished
  assign progress = reloc_valid || state == VICTIM_FINISH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || walk_start || progress || !collecting) begin
      progress_wait_r <= '0;
    end else if (progress_wait_r != '1) begin
      progress_wait_r <= progress_wait_r + 1'b1;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (progress_wait_r < WAIT_W'(BOUND));
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (reloc_valid);
      cover (state == VICTIM_FINISH);
      cover (progress_wait_r == WAIT_W'(BOUND - 10));
    end
  end
`endif

endmodule
