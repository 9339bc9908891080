module dcf_journal_writer
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int NUM_PLANES  = MAX_PLANES,
    parameter int WRITE_DEPTH = 16,
    parameter int BURST_DEPTH = 4,
    parameter int ACK_DEPTH   = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [DRAM_PAGE_W-1:0] i_journal_page,
    output logic                          o_room,
    input  logic                          i_beat_valid,
    input  stage_beat_t                   i_beat,
    output logic                          o_ack_valid,
    output stage_ack_t                    o_ack,
    output logic                          o_dram_aw_valid,
    input  logic                          i_dram_aw_ready,
    output dram_cmd_t                     o_dram_aw,
    output logic                          o_dram_w_valid,
    input  logic                          i_dram_w_ready,
    output dram_wbeat_t                   o_dram_w,
    input  logic                          i_dram_b_valid,
    output logic                          o_dram_b_ready,
    input  dram_bresp_t                   i_dram_b,
    output logic                          o_error,
    output logic                          o_idle
);

  localparam int BUFFER_SLOTS = LEVELS * SLOTS_PER_PAGE * NUM_PLANES;
  localparam int WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam int ACK_COUNT_W = $clog2(ACK_DEPTH + 1);

  typedef struct packed {
    logic [RECORD_W-1:0] data;
    logic                last;
  } write_entry_t;

  typedef struct packed {
    logic [BUFFER_W-1:0]      buffer;
    logic [SUMMARY_W-1:0]     summary;
    logic [ENTRY_INDEX_W-1:0] entry;
    logic [BURST_W-1:0]       beats;
  } burst_t;

  // open burst
  logic                             held_valid_r;
  logic                             held_header_r;
  logic                             held_last_header_r;
  logic         [     BUFFER_W-1:0] held_buffer_r;
  logic         [    SUMMARY_W-1:0] held_summary_r;
  logic         [ENTRY_INDEX_W-1:0] held_entry_r;
  logic         [ENTRY_INDEX_W-1:0] held_last_entry_r;
  logic         [      BURST_W-1:0] held_beats_r;
  logic         [     RECORD_W-1:0] held_data_r;

  logic                             extend;
  logic                             close;
  logic                             write_push;
  write_entry_t                     write_in;
  logic                             write_room;
  logic                             write_valid;
  write_entry_t                     write_out;
  logic         [WRITE_COUNT_W-1:0] write_count;
  logic                             burst_room;
  logic                             burst_valid;
  logic                             burst_pop;
  burst_t                           burst_in;
  burst_t                           burst_out;
  logic         [BURST_COUNT_W-1:0] burst_count;
  logic                             ack_room;
  logic                             ack_valid;
  stage_ack_t                       ack_in;
  stage_ack_t                       ack_out;
  logic         [  ACK_COUNT_W-1:0] ack_count;

  // address pipeline
  logic                             offset_valid_r;
  logic         [  DRAM_PAGE_W-1:0] offset_page_r;
  logic         [ENTRY_INDEX_W-1:0] offset_entry_r;
  logic         [      BURST_W-1:0] offset_beats_r;
  logic                             address_valid_r;
  dram_cmd_t                        address_r;
  logic                             address_take;
  logic                             offset_take;
  logic                             error_r;

  // coalescing
  always_comb begin
    extend = held_valid_r && i_beat_valid && !held_header_r && !i_beat.header &&
        i_beat.buffer == held_buffer_r && i_beat.summary == held_summary_r &&
        i_beat.entry == held_last_entry_r + 1'b1 && held_beats_r != BURST_W'(unsigned'(MAX_BURST));
    close = held_valid_r && !extend && (i_beat_valid || (write_room && burst_room && ack_room));
    write_push = extend || close;
    write_in.data = held_data_r;
    write_in.last = close;

    burst_in.buffer = held_buffer_r;
    burst_in.summary = held_summary_r;
    burst_in.entry = held_entry_r;
    burst_in.beats = held_beats_r;

    ack_in.header = held_header_r;
    ack_in.last_header = held_last_header_r;
    ack_in.buffer = held_buffer_r;
    ack_in.beats = held_beats_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (i_beat_valid) begin
      held_valid_r <= 1'b1;
    end else if (close) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      held_data_r <= i_beat.data;
      held_last_entry_r <= i_beat.entry;
      if (extend) begin
        held_beats_r <= held_beats_r + 1'b1;
      end else begin
        held_header_r <= i_beat.header;
        held_last_header_r <= i_beat.last_header;
        held_buffer_r <= i_beat.buffer;
        held_summary_r <= i_beat.summary;
        held_entry_r <= i_beat.entry;
        held_beats_r <= BURST_W'(1);
      end
    end
  end

  // A burst's beats wait in the data queue until its address is pushed, so the queue holds at
  // least one burst and one beat more, and a beat is taken only with room for two pushes.
  assign o_room = write_count <= WRITE_COUNT_W'(unsigned'(WRITE_DEPTH - 2)) &&
      burst_count <= BURST_COUNT_W'(unsigned'(BURST_DEPTH - 2)) &&
      ack_count <= ACK_COUNT_W'(unsigned'(ACK_DEPTH - 2));

  dcf_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_push),
      .o_ready(write_room),
      .i_data (write_in),
      .o_valid(write_valid),
      .i_ready(i_dram_w_ready),
      .o_data (write_out),
      .o_count(write_count)
  );

  dcf_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(close),
      .o_ready(burst_room),
      .i_data (burst_in),
      .o_valid(burst_valid),
      .i_ready(burst_pop),
      .o_data (burst_out),
      .o_count(burst_count)
  );

  dcf_fifo #(
      .WIDTH($bits(stage_ack_t)),
      .DEPTH(ACK_DEPTH)
  ) u_ack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(close),
      .o_ready(ack_room),
      .i_data (ack_in),
      .o_valid(ack_valid),
      .i_ready(i_dram_b_valid),
      .o_data (ack_out),
      .o_count(ack_count)
  );

  // write data
  assign o_dram_w_valid = write_valid;
  assign o_dram_w.data = write_out.data;
  assign o_dram_w.strb = '1;
  assign o_dram_w.last = write_out.last;

  // addresses in two steps: buffer offset, then region base
  assign address_take = address_valid_r && i_dram_aw_ready;
  assign offset_take = offset_valid_r && (!address_valid_r || address_take);
  assign burst_pop = burst_valid && (!offset_valid_r || offset_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_valid_r  <= 1'b0;
      address_valid_r <= 1'b0;
    end else begin
      if (burst_pop) begin
        offset_valid_r <= 1'b1;
      end else if (offset_take) begin
        offset_valid_r <= 1'b0;
      end
      if (offset_take) begin
        address_valid_r <= 1'b1;
      end else if (address_take) begin
        address_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_pop) begin
      offset_page_r <= buffer_page_offset(
          burst_out.buffer, DRAM_PAGE_W'(BUFFER_SLOTS)
      ) + DRAM_PAGE_W'(burst_out.summary);
      offset_entry_r <= burst_out.entry;
      offset_beats_r <= burst_out.beats;
    end
    if (offset_take) begin
      address_r.tag  <= WRITE_TAG;
      address_r.addr <= {i_journal_page + offset_page_r, offset_entry_r, 4'b0000};
      address_r.len  <= AXI_LEN_W'(offset_beats_r) - 1'b1;
    end
  end

  assign o_dram_aw_valid = address_valid_r && i_rst_n;
  assign o_dram_aw = address_r;

  // write responses come back in address order on the one write id
  assign o_dram_b_ready = ack_valid;
  assign o_ack_valid = i_dram_b_valid && ack_valid;
  assign o_ack = ack_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else begin
      error_r <= i_dram_b_valid && ack_valid && i_dram_b.resp != AXI_RESP_OKAY;
    end
  end

  assign o_error = error_r;
  assign o_idle = !held_valid_r && !write_valid && !burst_valid && !offset_valid_r &&
      !address_valid_r && !ack_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_beat_valid |-> write_room && burst_room && ack_room)
  else $error("staging beat without room");

  assert property (i_dram_b_valid |-> ack_valid && i_dram_b.tag == WRITE_TAG)
  else $error("write response with no write outstanding");

  assert property (o_dram_aw_valid && !i_dram_aw_ready |=> o_dram_aw_valid && $stable(o_dram_aw))
  else $error("write address changed while stalled");

  assert property (o_dram_w_valid && !i_dram_w_ready |=> o_dram_w_valid && $stable(o_dram_w))
  else $error("write data changed while stalled");

  assert property (held_valid_r |-> held_beats_r != '0 && held_beats_r <= BURST_W'(unsigned'(MAX_BURST)))
  else $error("burst length out of range");

  assert property (i_beat_valid && !i_beat.header |-> i_beat.entry != '0)
  else $error("record written over a summary header");

  // every beat pushed belongs to exactly one burst
  logic [WRITE_COUNT_W+BURST_W:0] beats_owed;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + (WRITE_COUNT_W + BURST_W + 1)'(write_push) -
          ((burst_pop) ? (WRITE_COUNT_W + BURST_W + 1)'(burst_out.beats) : '0);
    end
  end

  assert property (!held_valid_r && !burst_valid && !offset_valid_r |-> beats_owed == '0)
  else $error("data beats and burst lengths disagree");
`endif

endmodule
