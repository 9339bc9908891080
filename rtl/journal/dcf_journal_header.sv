module dcf_journal_header
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int JOB_DEPTH  = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [DRAM_PAGE_W-1:0] i_journal_page,
    input  logic         [      TABLE-1:0] i_ready,
    output logic                           o_start_valid,
    output logic         [   BUFFER_W-1:0] o_start_buffer,
    output logic         [   BUFFER_W-1:0] o_view_buffer,
    input  buffer_view_t                   i_view,
    output logic                           o_beat_valid,
    input  logic                           i_beat_take,
    output stage_beat_t                    o_beat,
    output logic                           o_dram_ar_valid,
    input  logic                           i_dram_ar_ready,
    output dram_cmd_t                      o_dram_ar,
    input  logic                           i_dram_r_valid,
    output logic                           o_dram_r_ready,
    input  dram_rbeat_t                    i_dram_r,
    output logic                           o_error,
    output logic                           o_idle
);

  localparam int BUFFER_SLOTS = LEVELS * SLOTS_PER_PAGE * NUM_PLANES;
  localparam logic [ENTRY_INDEX_W-1:0] FIRST_RECORD = ENTRY_INDEX_W'(1);

  typedef enum logic [1:0] {
    HEADER_IDLE   = 2'd0,
    HEADER_OFFSET = 2'd1,
    HEADER_BASE   = 2'd2,
    HEADER_SLOTS  = 2'd3
  } header_state_e;

  typedef struct packed {
    logic [BUFFER_W-1:0]      buffer;
    logic [STREAM_W-1:0]      stream;
    logic [SB_W-1:0]          sb;
    logic [WL_W-1:0]          wl;
    logic [SUMMARY_W-1:0]     summary;
    logic [SUMMARY_W-1:0]     summaries;
    logic [ENTRY_INDEX_W-1:0] records;
    logic                     read;
    logic                     last;
  } job_t;

  header_state_e                             state_r;
  logic            [           BUFFER_W-1:0] buffer_r;
  logic            [          SUMMARY_W-1:0] slot_r;
  logic            [        DRAM_PAGE_W-1:0] page_r;
  logic                                      any_ready;
  logic            [           BUFFER_W-1:0] first_ready;
  logic                                      slot_last;
  logic            [      ENTRY_INDEX_W-1:0] slot_records;
  logic                                      job_push;
  logic                                      job_room;
  logic                                      job_valid;
  job_t                                      job_in;
  job_t                                      job_out;
  logic                                      read_room;
  logic                                      read_valid;
  dram_cmd_t                                 read_in;
  logic                                      error_r;
  logic            [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic            [                    1:0] read_count;
  summary_header_t                           header;

  // lowest buffer whose records are all written
  always_comb begin
    any_ready   = i_ready != '0;
    first_ready = '0;
    for (int buffer = TABLE - 1; buffer >= 0; buffer--) begin
      if (i_ready[buffer]) begin
        first_ready = BUFFER_W'(unsigned'(buffer));
      end
    end
  end

  assign o_start_valid  = state_r == HEADER_IDLE && any_ready;
  assign o_start_buffer = first_ready;
  assign o_view_buffer  = buffer_r;

  // records of summary slot slot_r
  always_comb begin
    slot_last = slot_r == i_view.summaries - 1'b1;
    if (slot_r < i_view.full_summaries) begin
      slot_records = LAST_ENTRY;
    end else if (slot_r == i_view.full_summaries) begin
      slot_records = i_view.next_entry - 1'b1;
    end else begin
      slot_records = '0;
    end

    job_in.buffer = buffer_r;
    job_in.stream = i_view.stream;
    job_in.sb = i_view.sb;
    job_in.wl = i_view.wl;
    job_in.summary = slot_r;
    job_in.summaries = i_view.summaries;
    job_in.records = slot_records;
    job_in.read = slot_records != '0;
    job_in.last = slot_last;

    job_push = state_r == HEADER_SLOTS && job_room && (!job_in.read || read_room);

    read_in.tag = READ_TAG;
    read_in.addr = {page_r + DRAM_PAGE_W'(slot_r), FIRST_RECORD, 4'b0000};
    read_in.len = '0;
  end

  // one buffer at a time, one summary slot per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HEADER_IDLE;
    end else begin
      case (state_r)
        HEADER_IDLE: begin
          if (any_ready) begin
            state_r <= HEADER_OFFSET;
          end
        end
        HEADER_OFFSET: state_r <= HEADER_BASE;
        HEADER_BASE: state_r <= HEADER_SLOTS;
        HEADER_SLOTS: begin
          if (job_push && slot_last) begin
            state_r <= HEADER_IDLE;
          end
        end
        default: state_r <= HEADER_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      HEADER_IDLE: begin
        buffer_r <= first_ready;
        slot_r   <= '0;
      end
      HEADER_OFFSET: page_r <= buffer_page_offset(buffer_r, DRAM_PAGE_W'(BUFFER_SLOTS));
      HEADER_BASE: page_r <= i_journal_page + page_r;
      HEADER_SLOTS: begin
        if (job_push) begin
          slot_r <= slot_r + 1'b1;
        end
      end
      default: ;
    endcase
  end

  dcf_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_room),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(o_beat_valid && i_beat_take),
      .o_data (job_out),
      .o_count(job_count)
  );

  // entry 1 of each slot is read back for the header's first sequence number
  dcf_fifo #(
      .WIDTH($bits(dram_cmd_t)),
      .DEPTH(2)
  ) u_read (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push && job_in.read),
      .o_ready(read_room),
      .i_data (read_in),
      .o_valid(read_valid),
      .i_ready(i_dram_ar_ready),
      .o_data (o_dram_ar),
      .o_count(read_count)
  );

  assign o_dram_ar_valid = read_valid;

  // header entry
  always_comb begin
    header = '0;
    header.magic = SUMMARY_MAGIC;
    header.stream = job_out.stream;
    header.sb = job_out.sb;
    header.wl = job_out.wl;
    header.die = buffer_die(job_out.buffer);
    header.records = job_out.records;
    header.summary_index = job_out.summary;
    header.summaries = job_out.summaries;
    if (job_out.read && i_dram_r.resp == AXI_RESP_OKAY) begin
      header.first_seq = i_dram_r.data[RECORD_W-1-:SEQ_W];
    end

    o_beat.header = 1'b1;
    o_beat.last_header = job_out.last;
    o_beat.buffer = job_out.buffer;
    o_beat.summary = job_out.summary;
    o_beat.entry = '0;
    o_beat.data = header;
  end

  assign o_beat_valid   = job_valid && (!job_out.read || i_dram_r_valid);
  assign o_dram_r_ready = job_valid && job_out.read && i_beat_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else begin
      error_r <= i_dram_r_valid && o_dram_r_ready && i_dram_r.resp != AXI_RESP_OKAY;
    end
  end

  assign o_error = error_r;
  assign o_idle  = state_r == HEADER_IDLE && job_count == '0 && read_count == '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_dram_r_valid |-> job_valid && i_dram_r.last && i_dram_r.tag == READ_TAG)
  else $error("read data with no header waiting for it");

  assert property (state_r == HEADER_SLOTS |-> i_view.summaries != '0)
  else $error("header for a die word line with no summary slot");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("read address changed while stalled");

  assert property (o_beat_valid && !i_beat_take && !job_out.read |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("header changed while waiting");
`endif

endmodule
