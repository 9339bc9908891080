module dcf_health_lost
  import dcf_pkg::*;
  import dcf_health_pkg::*;
#(
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [DRAM_PAGE_W-1:0] i_bbt_page,
    input  logic         [DRAM_PAGE_W-1:0] i_scratch_page,
    input  logic                           i_lost_valid,
    output logic                           o_lost_ready,
    input  ppa_t                           i_lost,
    output logic                           o_ar_valid,
    input  logic                           i_ar_ready,
    output logic         [ AXI_ADDR_W-1:0] o_ar_addr,
    output logic         [  AXI_LEN_W-1:0] o_ar_len,
    input  logic                           i_r_valid,
    input  logic         [ AXI_DATA_W-1:0] i_r_data,
    input  logic                           i_r_error,
    input  logic                           i_r_last,
    input  logic         [   MAX_DIES-1:0] i_dies_ready,
    input  logic         [   MAX_DIES-1:0] i_dies_open,
    output logic                           o_die_valid,
    input  logic                           i_die_ready,
    output die_beat_t                      o_die,
    input  logic                           i_status_valid,
    output logic                           o_status_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // a summary read is good or not
    input  die_status_t                    i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_cas_valid,
    input  logic                           i_cas_ready,
    output poison_req_t                    o_cas,
    input  logic                           i_cas_done_valid,
    input  logic                           i_cas_done_changed,
    output logic                           o_report_valid,
    output lost_report_t                   o_report,
    output logic                           o_done_clear,
    output logic                           o_media_error_valid,
    output media_error_t                   o_media_error,
    output logic                           o_dram_error,
    output logic                           o_idle
);

  typedef enum logic [3:0] {
    STEP_IDLE    = 4'd0,
    STEP_MEMBERS = 4'd1,
    STEP_MASK    = 4'd2,
    STEP_COMMAND = 4'd3,
    STEP_STATUS  = 4'd4,
    STEP_FETCH   = 4'd5,
    STEP_SCAN    = 4'd6,
    STEP_DECIDE  = 4'd7,
    STEP_CAS     = 4'd8,
    STEP_ANSWER  = 4'd9,
    STEP_REPORT  = 4'd10
  } step_e;

  localparam logic [MAX_PLANES-1:0] PLANES_USED = MAX_PLANES'((1 << NUM_PLANES) - 1);
  localparam logic [LEVEL_W-1:0] UPPER = LEVEL_W'(LEVELS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS_PER_PAGE - 1);

  step_e                                step_r;
  step_e                                step_nxt;
  logic                                 head_valid;
  ppa_t                                 head;
  logic                                 pop;
  logic                                 start;
  ppa_t                                 victim_r;
  logic            [          WL_W-1:0] wl_r;
  logic            [   DRAM_PAGE_W-1:0] summary_page_r;
  logic            [    MAX_PLANES-1:0] good_r;
  logic            [       PLANE_W-1:0] plane_r;
  logic            [       LEVEL_W-1:0] level_r;
  logic            [        SLOT_W-1:0] slot_r;
  logic            [    DWL_SLOT_W-1:0] index_r;
  logic            [SUMMARY_BEAT_W-1:0] beat_r;
  logic                                 header_ok_r;
  logic            [               7:0] records_r;
  logic            [    DWL_SLOT_W-1:0] summaries_r;
  logic                                 error_r;
  logic                                 found_r;
  logic            [   MAP_INDEX_W-1:0] lba_r;
  lost_outcome_e                        outcome_r;
  lost_outcome_e                        outcome_nxt;
  logic            [    MAX_PLANES-1:0] members;
  logic            [    MAX_PLANES-1:0] below;
  logic                                 more;
  /* verilator lint_off UNUSEDSIGNAL */
  // fields that place a record, not the ones that order it
  summary_header_t                      header;
  map_record_t                          record;
  /* verilator lint_on UNUSEDSIGNAL */
  die_header_t                          command;

  /* verilator lint_off PINCONNECTEMPTY */
  dcf_fifo #(
      .WIDTH(PPA_W),
      .DEPTH(LOST_DEPTH)
  ) u_lost (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_lost_valid),
      .o_ready(o_lost_ready),
      .i_data (i_lost),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head),
      .o_count()
  );

  // member planes of the victim's die, from its bad-block bits
  assign members = ~i_r_data[{victim_r.die[DIE_W-2:0], 2'b00}+:MAX_PLANES] & PLANES_USED;

  // summary slot positions run down from the highest good one
  always_comb begin
    below = '0;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      below[plane] = good_r[plane] && PLANE_W'(unsigned'(plane)) < plane_r;
    end
  end

  assign more   = index_r + 1'b1 < summaries_r && (slot_r != '0 || level_r != '0 || below != '0);

  assign header = summary_header_t'(i_r_data);
  assign record = map_record_t'(i_r_data);

  always_comb begin
    step_nxt = step_r;
    outcome_nxt = outcome_r;
    pop = 1'b0;
    start = 1'b0;
    case (step_r)
      STEP_IDLE: begin
        if (head_valid) begin
          start = 1'b1;
          step_nxt = STEP_MEMBERS;
        end
      end
      STEP_MEMBERS: begin
        if (i_ar_ready) begin
          step_nxt = STEP_MASK;
        end
      end
      STEP_MASK: begin
        if (i_r_valid) begin
          if (i_r_error || members == '0) begin
            outcome_nxt = LOST_UNREADABLE;
            step_nxt = STEP_REPORT;
          end else begin
            step_nxt = STEP_COMMAND;
          end
        end
      end
      STEP_COMMAND: begin
        if (o_die_valid && i_die_ready) begin
          step_nxt = STEP_STATUS;
        end
      end
      STEP_STATUS: begin
        if (i_status_valid) begin
          if (i_status.result == DIE_OK) begin
            step_nxt = STEP_FETCH;
          end else begin
            outcome_nxt = LOST_UNREADABLE;
            step_nxt = STEP_REPORT;
          end
        end
      end
      STEP_FETCH: begin
        if (i_ar_ready) begin
          step_nxt = STEP_SCAN;
        end
      end
      STEP_SCAN: begin
        if (i_r_valid && i_r_last) begin
          step_nxt = STEP_DECIDE;
        end
      end
      STEP_DECIDE: begin
        if (error_r || !header_ok_r) begin
          outcome_nxt = LOST_UNREADABLE;
          step_nxt = STEP_REPORT;
        end else if (found_r) begin
          step_nxt = STEP_CAS;
        end else if (more) begin
          step_nxt = STEP_COMMAND;
        end else begin
          outcome_nxt = LOST_NO_RECORD;
          step_nxt = STEP_REPORT;
        end
      end
      STEP_CAS: begin
        if (i_cas_ready) begin
          step_nxt = STEP_ANSWER;
        end
      end
      STEP_ANSWER: begin
        if (i_cas_done_valid) begin
          outcome_nxt = i_cas_done_changed ? LOST_POISONED : LOST_STALE;
          step_nxt = STEP_REPORT;
        end
      end
      STEP_REPORT: begin
        pop = 1'b1;
        step_nxt = STEP_IDLE;
      end
      default: begin
        step_nxt = STEP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else begin
      step_r <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    outcome_r <= outcome_nxt;
    if (start) begin
      victim_r <= head;
      wl_r <= page_wl(head.page);
      summary_page_r <= i_scratch_page + SUMMARY_PAGE_OFFSET;
    end
  end

  // position of summary slot index_r
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_MASK) begin
      good_r  <= members;
      plane_r <= highest_plane(members);
      level_r <= UPPER;
      slot_r  <= LAST_SLOT;
      index_r <= '0;
    end else if (step_r == STEP_DECIDE) begin
      index_r <= index_r + 1'b1;
      if (slot_r != '0) begin
        slot_r <= slot_r - 1'b1;
      end else if (level_r != '0) begin
        level_r <= level_r - 1'b1;
        slot_r  <= LAST_SLOT;
      end else begin
        plane_r <= highest_plane(below);
        level_r <= UPPER;
        slot_r  <= LAST_SLOT;
      end
    end
  end

  // header on beat 0, records on beats 1 to records
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_FETCH) begin
      beat_r  <= '0;
      error_r <= 1'b0;
      found_r <= 1'b0;
    end else if (step_r == STEP_SCAN && i_r_valid) begin
      beat_r <= beat_r + 1'b1;
      if (i_r_error) begin
        error_r <= 1'b1;
      end
      if (beat_r == '0) begin
        header_ok_r <= header.magic == SUMMARY_MAGIC && header.sb == victim_r.block &&
            header.wl == wl_r && header.die == victim_r.die &&
            header.summary_index == index_r;
        records_r <= header.records;
        if (index_r == '0) begin
          summaries_r <= header.summaries;
        end
      end else if (header_ok_r && !found_r && beat_r <= records_r && !record.control &&
                   !record.desired.poison && record.desired.ppa == victim_r) begin
        found_r <= 1'b1;
        lba_r   <= record.lba;
      end
    end
  end

  // summary read into scratch
  always_comb begin
    command = '0;
    command.kind = DIE_READ;
    command.die = victim_r.die;
    command.ctx.unit = DIE_UNIT_HEALTH;
    command.to_dram = 1'b1;
    command.planes = MAX_PLANES'(1'b1) << plane_r;
    command.block = victim_r.block;
    command.page = wl_page(wl_r, level_r);
    command.slots = SLOTS_PER_PAGE'(1'b1) << slot_r;
    command.dram_addr = {summary_page_r, 12'h000};
  end

  assign o_die_valid = i_rst_n && step_r == STEP_COMMAND && i_dies_ready[victim_r.die] &&
      !i_dies_open[victim_r.die];
  assign o_die = '{die: victim_r.die, first: 1'b1, last: 1'b1, data: command};
  assign o_status_ready = i_rst_n && step_r == STEP_STATUS;

  // DRAM reads
  assign o_ar_valid = i_rst_n && (step_r == STEP_MEMBERS || step_r == STEP_FETCH);
  assign o_ar_addr = step_r == STEP_MEMBERS ? word_address(
      i_bbt_page, 20'(bbt_word(victim_r.block, victim_r.die))
  ) : {summary_page_r, 12'h000};
  assign o_ar_len = step_r == STEP_MEMBERS ? '0 : AXI_LEN_W'(SUMMARY_BEATS - 1);

  // poison by compare-and-swap against the victim
  assign o_cas_valid = i_rst_n && step_r == STEP_CAS;
  assign o_cas = '{lba: lba_r, ppa: victim_r};

  assign o_report_valid = i_rst_n && step_r == STEP_REPORT;
  assign o_report = '{ppa: victim_r, outcome: outcome_r};
  assign o_done_clear = outcome_r == LOST_STALE;

  always_comb begin
    o_media_error = '0;
    o_media_error.unit = DIE_UNIT_GC;
    o_media_error.result = DIE_UNCORRECTABLE;
    o_media_error.ppa = head;
  end

  assign o_media_error_valid = i_rst_n && start;
  assign o_dram_error = i_rst_n && i_r_valid && i_r_error;
  assign o_idle = step_r == STEP_IDLE && !head_valid;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_r_valid |-> step_r == STEP_MASK || step_r == STEP_SCAN)
  else $error("lost-slot DRAM data with no read in flight");

  assert property (i_r_valid && step_r == STEP_MASK |-> i_r_last)
  else $error("bad-block read longer than one beat");

  assert property (step_r == STEP_SCAN && i_r_valid && i_r_last |-> beat_r == '1)
  else $error("summary burst ended early");

  assert property (i_status_valid |-> step_r == STEP_STATUS && i_status.ctx.unit == DIE_UNIT_HEALTH &&
                   i_status.last)
  else $error("health die status with no read in flight");

  assert property (i_cas_done_valid |-> step_r == STEP_ANSWER)
  else $error("poison answer with no lost slot waiting");

  assert property (o_die_valid |-> i_dies_ready[o_die.die] && !i_dies_open[o_die.die])
  else $error("summary read offered to a busy die");

  assert property (o_cas_valid && !i_cas_ready |=> o_cas_valid && $stable(o_cas))
  else $error("poison request changed while waiting");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_die_valid && !o_ar_valid && !o_cas_valid &&
                   !o_report_valid && !o_status_ready)
  else $error("lost-slot handshake open during reset");
`endif

endmodule
