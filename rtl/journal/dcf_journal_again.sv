module dcf_journal_again
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_failed_valid,
    output logic                             o_failed_ready,
    input  logic        [   DRAM_PAGE_W-1:0] i_failed_page,
    input  logic        [RECORD_COUNT_W-1:0] i_failed_records,
    output logic                             o_dram_ar_valid,
    input  logic                             i_dram_ar_ready,
    output dram_cmd_t                        o_dram_ar,
    input  logic                             i_dram_r_valid,
    output logic                             o_dram_r_ready,
    input  dram_rbeat_t                      i_dram_r,
    output logic                             o_head_valid,
    output logic        [      RECORD_W-1:0] o_head,
    output logic                             o_head_map,
    input  logic                             i_pop,
    output logic                             o_error,
    output logic                             o_reading,
    output logic                             o_busy
);

  localparam int BURST = 8;
  localparam int DEPTH = 2 * BURST;
  localparam int KEPT_COUNT_W = $clog2(DEPTH + 1);
  localparam logic [ENTRY_INDEX_W:0] PAGE_ENTRIES = (ENTRY_INDEX_W + 1)'(RECORDS_PER_SUMMARY + 1);
  localparam logic [RECORD_COUNT_W-1:0] BURST_RECORDS = RECORD_COUNT_W'(unsigned'(BURST));
  localparam logic [ENTRY_INDEX_W-1:0] BURST_ENTRIES = ENTRY_INDEX_W'(unsigned'(BURST));
  localparam logic [AXI_LEN_W-1:0] BURST_LEN = AXI_LEN_W'(unsigned'(BURST - 1));
  localparam logic [KEPT_COUNT_W-1:0] ISSUE_LIMIT = KEPT_COUNT_W'(unsigned'(DEPTH - BURST));

  typedef struct packed {
    logic                map;
    logic [RECORD_W-1:0] data;
  } kept_t;

  logic                               reading_r;
  logic                               inflight_r;
  logic          [   DRAM_PAGE_W-1:0] page_r;
  logic          [ ENTRY_INDEX_W-1:0] entry_r;
  logic          [RECORD_COUNT_W-1:0] left_r;
  logic          [     AXI_LEN_W-1:0] len;
  logic          [ ENTRY_INDEX_W-1:0] to_page_end;
  logic                               issue;
  logic                               ar_valid_r;
  dram_cmd_t                          ar_r;
  logic          [  KEPT_COUNT_W-1:0] kept_count;
  logic                               beat_take;
  logic                               beat_control;
  control_kind_e                      beat_kind;
  entry_t                             beat_desired;
  logic                               keep;
  kept_t                              kept_in;
  kept_t                              kept_head;
  logic                               kept_room;
  logic                               error_r;

  // one staged record per beat, bursts up to the end of a summary slot
  always_comb begin
    to_page_end = ENTRY_INDEX_W'(PAGE_ENTRIES - (ENTRY_INDEX_W + 1)'(entry_r));
    len = BURST_LEN;
    if (left_r < BURST_RECORDS && left_r <= RECORD_COUNT_W'(to_page_end)) begin
      len = AXI_LEN_W'(left_r - 1'b1);
    end else if (to_page_end < BURST_ENTRIES) begin
      len = AXI_LEN_W'(to_page_end - 1'b1);
    end
  end

  // A burst is issued only while the queue has room for all its beats, so read data is never held.
  assign issue = reading_r && !inflight_r && !ar_valid_r && left_r != '0 &&
      kept_count <= ISSUE_LIMIT;
  assign o_failed_ready = i_rst_n && !reading_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r  <= 1'b0;
      inflight_r <= 1'b0;
      ar_valid_r <= 1'b0;
    end else begin
      if (i_failed_valid && o_failed_ready) begin
        reading_r <= i_failed_records != '0;
      end else if (reading_r && left_r == '0 && !inflight_r) begin
        reading_r <= 1'b0;
      end

      if (issue) begin
        ar_valid_r <= 1'b1;
        inflight_r <= 1'b1;
      end else if (i_dram_ar_ready) begin
        ar_valid_r <= 1'b0;
      end

      if (beat_take && i_dram_r.last) begin
        inflight_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_failed_valid && o_failed_ready) begin
      page_r  <= i_failed_page;
      entry_r <= ENTRY_INDEX_W'(1);
      left_r  <= i_failed_records;
    end else if (issue) begin
      left_r <= left_r - RECORD_COUNT_W'(len) - 1'b1;
      if (ENTRY_INDEX_W'(len) + 1'b1 == to_page_end) begin
        page_r  <= page_r + 1'b1;
        entry_r <= ENTRY_INDEX_W'(1);
      end else begin
        entry_r <= entry_r + ENTRY_INDEX_W'(len) + 1'b1;
      end
    end
    if (issue) begin
      ar_r.tag  <= AGAIN_TAG;
      ar_r.addr <= {page_r, entry_r, 4'b0000};
      ar_r.len  <= len;
    end
  end

  assign o_dram_ar_valid = ar_valid_r && i_rst_n;
  assign o_dram_ar = ar_r;

  // records that set no slot of the failed die word line go on, OPEN records are sent again by
  // their stream
  assign o_dram_r_ready = i_rst_n && inflight_r;
  assign beat_take = i_dram_r_valid && o_dram_r_ready;
  assign beat_control = i_dram_r.data[RECORD_W-SEQ_W-1];
  assign beat_kind = control_kind_e'(i_dram_r.data[RECORD_W-SEQ_W-2-:4]);
  assign beat_desired = entry_t'(i_dram_r.data[$bits(entry_t)-1:0]);

  always_comb begin
    if (beat_control) begin
      keep = beat_kind == CONTROL_RETIRE;
    end else begin
      keep = beat_desired == ENTRY_UNMAPPED || beat_desired.poison;
    end
    kept_in.map  = !beat_control;
    kept_in.data = i_dram_r.data;
  end

  dcf_fifo #(
      .WIDTH($bits(kept_t)),
      .DEPTH(DEPTH)
  ) u_kept (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_take && keep && i_dram_r.resp == AXI_RESP_OKAY),
      .o_ready(kept_room),
      .i_data (kept_in),
      .o_valid(o_head_valid),
      .i_ready(i_pop),
      .o_data (kept_head),
      .o_count(kept_count)
  );

  assign o_head = kept_head.data;
  assign o_head_map = kept_head.map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else begin
      error_r <= beat_take && i_dram_r.resp != AXI_RESP_OKAY;
    end
  end

  assign o_error   = error_r;
  assign o_reading = reading_r;
  assign o_busy    = reading_r || o_head_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (beat_take && keep |-> kept_room)
  else $error("journal-again queue overflow");

  assert property (i_dram_r_valid |-> inflight_r && i_dram_r.tag == AGAIN_TAG)
  else $error("read data with no read-back burst waiting for it");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("read-back address changed while stalled");

  assert property (issue |-> len <= BURST_LEN &&
                   (ENTRY_INDEX_W + 1)'(entry_r) + (ENTRY_INDEX_W + 1)'(len) < PAGE_ENTRIES)
  else $error("read-back burst beyond its summary slot");
`endif

endmodule
