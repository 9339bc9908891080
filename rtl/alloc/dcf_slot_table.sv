module dcf_slot_table
  import dcf_pkg::*;
#(
    parameter int      NUM_DIES  = MAX_DIES,
    parameter stream_e STREAM    = STREAM_HOT,
    parameter int      CONTEXT_W = TAG_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_query_read,
    input  logic      [      DIE_W-1:0] i_query_die,
    input  logic      [ DWL_SLOT_W-1:0] i_query_position,
    output logic                        o_query_hit,
    output logic      [   HANDLE_W-1:0] o_query_handle,
    output logic                        o_assign_free,
    input  logic                        i_assign_write,
    input  logic      [      DIE_W-1:0] i_assign_die,
    input  logic      [ DWL_SLOT_W-1:0] i_assign_position,
    input  logic      [   HANDLE_W-1:0] i_assign_handle,
    input  logic      [MAP_INDEX_W-1:0] i_assign_lba,
    input  logic      [  CONTEXT_W-1:0] i_assign_context,
    input  logic                        i_resp_valid,
    output logic                        o_resp_ready,
    input  logic      [      DIE_W-1:0] i_resp_die,
    input  logic      [ DWL_SLOT_W-1:0] i_resp_position,
    input  logic                        i_resp_changed,
    input  logic      [      SEQ_W-1:0] i_resp_seq,
    output logic                        o_done_valid,
    output logic                        o_done_success,
    output logic      [MAP_INDEX_W-1:0] o_done_lba,
    output logic      [  CONTEXT_W-1:0] o_done_context,
    input  logic                        i_program_valid,
    input  logic      [   NUM_DIES-1:0] i_program_allowed,
    output logic                        o_program_load,
    output logic                        o_program_start,
    output logic      [      DIE_W-1:0] o_program_die,
    input  logic      [      DIE_W-1:0] i_program_die,
    input  logic      [ MAX_PLANES-1:0] i_program_planes,
    input  logic      [       SB_W-1:0] i_program_sb,
    input  logic      [       WL_W-1:0] i_program_wl,
    input  logic      [ DWL_SLOT_W-1:0] i_program_data,
    input  logic      [ DWL_SLOT_W-1:0] i_program_summaries,
    input  logic      [DRAM_PAGE_W-1:0] i_program_page,
    output logic                        o_beat_valid,
    input  logic                        i_beat_ready,
    output die_beat_t                   o_beat,
    input  logic                        i_release_valid,
    output logic                        o_release_ready,
    input  logic      [      DIE_W-1:0] i_release_die,
    input  logic      [ MAX_PLANES-1:0] i_release_planes,
    input  logic      [ DWL_SLOT_W-1:0] i_release_data,
    input  logic                        i_release_failed,
    input  logic      [       SB_W-1:0] i_release_sb,
    input  logic      [       WL_W-1:0] i_release_wl,
    output logic                        o_release_done,
    output logic      [      DIE_W-1:0] o_release_done_die,
    output logic                        o_release_active,
    output logic                        o_release_failed,
    output logic      [      DIE_W-1:0] o_release_die,
    output logic      [ DWL_SLOT_W-1:0] o_release_position,
    output logic                        o_buffer_valid,
    input  logic                        i_buffer_ready,
    output logic      [   HANDLE_W-1:0] o_buffer_handle,
    output logic                        o_failed_valid,
    input  logic                        i_failed_ready,
    output ppa_t                        o_failed_ppa,
    output logic      [   HANDLE_W-1:0] o_failed_handle,
    output logic      [MAP_INDEX_W-1:0] o_failed_lba,
    output logic                        o_failed_record,
    output logic      [ DWL_SLOT_W-1:0] o_failed_position,
    output logic                        o_failed_busy
);

  localparam int DEPTH = NUM_DIES * DWL_SLOTS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = HANDLE_W + MAP_INDEX_W + CONTEXT_W;
  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int RELEASE_DEPTH = 4;
  localparam int RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int BEAT_W = $bits(die_beat_t);

  typedef enum logic [1:0] {
    BEAT_DATA    = 2'd0,
    BEAT_SUMMARY = 2'd1,
    BEAT_PAD     = 2'd2
  } beat_kind_e;

  typedef struct packed {
    logic [HANDLE_W-1:0]    handle;
    logic [MAP_INDEX_W-1:0] lba;
    logic [CONTEXT_W-1:0]   context_value;
  } slot_word_t;
  typedef struct packed {
    ppa_t                   ppa;
    logic [DWL_SLOT_W-1:0]  position;
    logic [HANDLE_W-1:0]    handle;
    logic [MAP_INDEX_W-1:0] lba;
    logic                   record;
  } failed_slot_t;

  // slot address is die * 48 + position
  function automatic logic [ADDR_W-1:0] slot_address(input logic [DIE_W-1:0] die,
                                                     input logic [DWL_SLOT_W-1:0] position);
    return ADDR_W'({die, 5'b00000}) + ADDR_W'({die, 4'b0000}) + ADDR_W'(position);
  endfunction

  // single-port arrays
  logic                               word_en;
  logic                               word_we;
  logic         [         ADDR_W-1:0] word_addr;
  slot_word_t                         word_wdata;
  slot_word_t                         word_rdata;
  logic                               seq_en;
  logic                               seq_we;
  logic         [         ADDR_W-1:0] seq_addr;
  logic         [            SEQ_W:0] seq_wdata;
  logic         [            SEQ_W:0] seq_rdata;

  // port users in priority order
  logic                               query_read;
  logic                               resp_go;
  logic                               program_want;
  logic                               program_read;
  logic                               release_want;
  logic                               release_read;
  logic                               query_read_r;
  logic                               resp_read_r;
  logic                               resp_changed_r;

  // program offer and sequencer
  logic                               offer_valid_r;
  logic                               offer_load;
  logic                               header_valid;
  logic                               header_take;
  logic         [       MAX_DIES-1:0] allowed;
  die_beat_t                          header_beat;
  logic                               program_active_r;
  logic         [          DIE_W-1:0] program_die_r;
  logic         [     MAX_PLANES-1:0] program_planes_r;
  logic         [           SB_W-1:0] program_sb_r;
  logic         [           WL_W-1:0] program_wl_r;
  logic         [     DWL_SLOT_W-1:0] program_data_r;
  logic         [     DWL_SLOT_W-1:0] program_summary_start_r;
  logic         [     DWL_SLOT_W-1:0] program_summary_left_r;
  logic         [    DRAM_PAGE_W-1:0] program_page_r;
  logic         [        PLANE_W-1:0] program_plane_r;
  logic         [        LEVEL_W-1:0] program_level_r;
  logic         [         SLOT_W-1:0] program_slot_r;
  logic         [     DWL_SLOT_W-1:0] program_index_r;
  logic                               program_room;
  logic                               program_issue;
  logic                               program_last;
  logic                               program_is_data;
  beat_kind_e                         program_kind;
  die_header_t                        header;
  die_slot_t                          fixed_slot;
  logic         [     DWL_SLOT_W-1:0] program_position;

  // beat stage between the array read and the beat queue
  logic                               stage_valid_r;
  beat_kind_e                         stage_kind_r;
  logic                               stage_last_r;
  logic         [          DIE_W-1:0] stage_die_r;
  logic         [     DIE_BEAT_W-1:0] stage_data_r;
  die_slot_t                          data_slot;
  die_beat_t                          stage_beat;
  logic                               beat_push_ready;
  logic         [   BEAT_COUNT_W-1:0] beat_count;
  logic                               slot_beat_valid;
  die_beat_t                          slot_beat;

  // release sequencer
  logic                               release_active_r;
  logic         [          DIE_W-1:0] release_die_r;
  logic         [     MAX_PLANES-1:0] release_planes_r;
  logic         [     DWL_SLOT_W-1:0] release_data_r;
  logic         [        PLANE_W-1:0] release_plane_r;
  logic         [        LEVEL_W-1:0] release_level_r;
  logic         [         SLOT_W-1:0] release_slot_r;
  logic         [     DWL_SLOT_W-1:0] release_index_r;
  logic         [     DWL_SLOT_W-1:0] release_position;
  logic                               release_fire;
  logic                               release_last;
  logic                               release_stage_r;
  logic                               handle_push_ready;
  logic         [RELEASE_COUNT_W-1:0] release_count;
  logic                               release_failed_r;
  logic         [           SB_W-1:0] release_sb_r;
  logic         [           WL_W-1:0] release_wl_r;
  logic                               failed_stage_r;
  ppa_t                               failed_stage_ppa_r;
  logic         [     DWL_SLOT_W-1:0] failed_stage_position_r;
  logic                               failed_drain;
  logic                               failed_done_pending_r;
  failed_slot_t                       failed_in;
  failed_slot_t                       failed_out;
  logic                               failed_push_ready;
  logic         [RELEASE_COUNT_W-1:0] failed_count;
  logic         [RELEASE_COUNT_W-1:0] walk_count;

  // port arbitration
  assign query_read = i_query_read;
  assign resp_go = i_resp_valid && !query_read;
  assign program_read = program_want && !query_read && !i_resp_valid;
  assign release_read = release_want && !query_read && !i_resp_valid && !program_want;
  assign o_resp_ready = i_rst_n && !query_read;
  assign o_assign_free = i_rst_n && !query_read && !i_resp_valid && !program_want && !release_want;

  always_comb begin
    word_addr = slot_address(i_assign_die, i_assign_position);
    if (query_read) begin
      word_addr = slot_address(i_query_die, i_query_position);
    end else if (i_resp_valid) begin
      word_addr = slot_address(i_resp_die, i_resp_position);
    end else if (program_want) begin
      word_addr = slot_address(program_die_r, program_position);
    end else if (release_want) begin
      word_addr = slot_address(release_die_r, release_position);
    end
  end

  assign word_en = query_read || resp_go || program_read || release_read || i_assign_write;
  assign word_we = i_assign_write;
  assign word_wdata.handle = i_assign_handle;
  assign word_wdata.lba = i_assign_lba;
  assign word_wdata.context_value = i_assign_context;

  // a failed walk reads the record flag beside the handle
  assign seq_en = resp_go || program_read || release_read;
  assign seq_we = resp_go;

  always_comb begin
    seq_addr = slot_address(release_die_r, release_position);
    if (resp_go) begin
      seq_addr = slot_address(i_resp_die, i_resp_position);
    end else if (program_read) begin
      seq_addr = slot_address(program_die_r, program_position);
    end
  end
  assign seq_wdata = {i_resp_changed, i_resp_seq};

  dcf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (word_en),
      .i_we   (word_we),
      .i_addr (word_addr),
      .i_wdata(word_wdata),
      .o_rdata(word_rdata)
  );

  dcf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(SEQ_W + 1)
  ) u_seqs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (seq_en),
      .i_we   (seq_we),
      .i_addr (seq_addr),
      .i_wdata(seq_wdata),
      .o_rdata(seq_rdata)
  );

  // query and response results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_read_r <= 1'b0;
      resp_read_r  <= 1'b0;
    end else begin
      query_read_r <= query_read;
      resp_read_r  <= resp_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resp_go) begin
      resp_changed_r <= i_resp_changed;
    end
  end

  assign o_query_hit = query_read_r;
  assign o_query_handle = query_read_r ? word_rdata.handle : '0;
  assign o_done_valid = resp_read_r;
  assign o_done_success = resp_changed_r;
  assign o_done_lba = word_rdata.lba;
  assign o_done_context = word_rdata.context_value;

  // program offer
  // While the sequencer is idle its registers hold an offer, reloaded every cycle from the stream's
  // pick. The header goes out only while its die may start a command, and the sequencer starts at
  // the first slot beat once the header is taken.
  assign allowed = MAX_DIES'(i_program_allowed);
  assign offer_load = !program_active_r && !header_take;
  assign header_valid = offer_valid_r && !program_active_r && !stage_valid_r && beat_count == '0 &&
      allowed[program_die_r];
  assign header_take = header_valid && i_beat_ready;
  assign o_program_load = i_rst_n && offer_load && i_program_valid;
  assign o_program_start = header_take;
  assign o_program_die = program_die_r;

  always_comb begin
    header = '0;
    header.kind = DIE_PROGRAM;
    header.die = program_die_r;
    header.ctx.unit = DIE_UNIT_ALLOC;
    header.ctx.index = {1'b0, STREAM, program_die_r, 4'h0};
    header.planes = program_planes_r;
    header.block = program_sb_r;
    header.page = wl_page(program_wl_r, '0);
  end

  assign header_beat.die = program_die_r;
  assign header_beat.first = 1'b1;
  assign header_beat.last = 1'b0;
  assign header_beat.data = DIE_BEAT_W'(header);

  // slot beats
  assign program_position = dwl_position(program_plane_r, program_level_r, program_slot_r);
  assign program_room = int'(beat_count) + int'(stage_valid_r) < BEAT_DEPTH;
  assign program_is_data = program_index_r < program_data_r;
  assign program_want = program_active_r && program_is_data && program_room;
  assign program_issue = program_active_r && program_room && (!program_is_data || program_read);
  assign program_last = program_plane_r == highest_plane(
      program_planes_r
  ) && program_level_r == LEVEL_W'(unsigned'(LEVELS - 1)) && program_slot_r == '1;

  always_comb begin
    if (program_is_data) begin
      program_kind = BEAT_DATA;
    end else if (program_index_r >= program_summary_start_r) begin
      program_kind = BEAT_SUMMARY;
    end else begin
      program_kind = BEAT_PAD;
    end
  end

  always_comb begin
    fixed_slot = '0;
    fixed_slot.oob_lba = '1;
    if (program_kind == BEAT_SUMMARY) begin
      fixed_slot.source = SOURCE_DRAM;
      fixed_slot.dram_addr = {
        program_page_r + DRAM_PAGE_W'(program_summary_left_r - 1'b1), 12'h000
      };
    end else begin
      fixed_slot.source = SOURCE_PAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      program_active_r <= 1'b0;
      stage_valid_r <= 1'b0;
    end else begin
      if (header_take) begin
        offer_valid_r <= 1'b0;
      end else if (offer_load) begin
        offer_valid_r <= i_program_valid;
      end
      if (header_take) begin
        program_active_r <= 1'b1;
      end else if (program_issue && program_last) begin
        program_active_r <= 1'b0;
      end
      stage_valid_r <= program_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      program_die_r <= i_program_die;
      program_planes_r <= i_program_planes;
      program_sb_r <= i_program_sb;
      program_wl_r <= i_program_wl;
      program_data_r <= i_program_data;
      program_summary_start_r <= good_slots(i_program_planes) - i_program_summaries;
      program_summary_left_r <= i_program_summaries;
      program_page_r <= i_program_page;
      program_plane_r <= lowest_plane(i_program_planes);
      program_level_r <= '0;
      program_slot_r <= '0;
      program_index_r <= '0;
    end else if (program_issue) begin
      program_index_r <= program_index_r + 1'b1;
      program_slot_r  <= program_slot_r + 1'b1;
      if (program_slot_r == '1) begin
        if (program_level_r == LEVEL_W'(unsigned'(LEVELS - 1))) begin
          program_level_r <= '0;
          program_plane_r <= plane_after(program_planes_r, program_plane_r);
        end else begin
          program_level_r <= program_level_r + 1'b1;
        end
      end
      if (program_kind == BEAT_SUMMARY) begin
        program_summary_left_r <= program_summary_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (program_issue) begin
      stage_kind_r <= program_kind;
      stage_last_r <= program_last;
      stage_die_r  <= program_die_r;
      stage_data_r <= DIE_BEAT_W'(fixed_slot);
    end
  end

  always_comb begin
    data_slot = '0;
    data_slot.source = SOURCE_HANDLE;
    data_slot.handle = word_rdata.handle;
    // a failed compare-and-swap leaves its slot without a record
    data_slot.oob_lba = seq_rdata[SEQ_W] ? LBA_W'(word_rdata.lba) : '1;
    data_slot.oob_seq = seq_rdata[SEQ_W] ? seq_rdata[SEQ_W-1:0] : '0;
  end

  assign stage_beat.die   = stage_die_r;
  assign stage_beat.first = 1'b0;
  assign stage_beat.last  = stage_last_r;
  assign stage_beat.data  = (stage_kind_r == BEAT_DATA) ? DIE_BEAT_W'(data_slot) : stage_data_r;

  dcf_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage_valid_r),
      .o_ready(beat_push_ready),
      .i_data (stage_beat),
      .o_valid(slot_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (slot_beat),
      .o_count(beat_count)
  );

  // slot beats of a started program go ahead of the next header
  assign o_beat_valid = slot_beat_valid || header_valid;
  assign o_beat = slot_beat_valid ? slot_beat : header_beat;

  // handle releases
  assign release_position = dwl_position(release_plane_r, release_level_r, release_slot_r);
  // A failed die word line walks its data slots out to the holding table instead of releasing
  // them, with the same pacing against its own queue.
  assign walk_count = release_failed_r ? failed_count : release_count;
  assign release_want = release_active_r &&
      int'(walk_count) + int'(release_stage_r) + int'(failed_stage_r) < RELEASE_DEPTH;
  assign release_last = release_index_r + 1'b1 == release_data_r;  // A failed walk ends only once the holding table has taken every slot, so that a query finds
  // each slot in the stream table or in the holding table, never in neither.
  assign failed_drain = release_failed_r && (release_active_r || failed_stage_r || failed_count != '0);
  assign o_release_ready = i_rst_n && !release_active_r && !failed_drain && !failed_done_pending_r;
  assign release_fire = i_release_valid && o_release_ready;
  assign o_release_done = (release_read && release_last && !release_failed_r) ||
      (release_fire && i_release_data == '0) ||
      (failed_done_pending_r && !failed_drain);
  assign o_release_done_die = (release_active_r || failed_done_pending_r) ? release_die_r :
      i_release_die;
  assign o_release_active = release_active_r || failed_drain;
  assign o_release_failed = release_failed_r;
  assign o_release_die = release_die_r;
  assign o_release_position = release_position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_active_r <= 1'b0;
      release_stage_r <= 1'b0;
      failed_stage_r <= 1'b0;
      failed_done_pending_r <= 1'b0;
    end else begin
      if (release_fire) begin
        release_active_r <= i_release_data != '0;
      end else if (release_read && release_last) begin
        release_active_r <= 1'b0;
      end
      release_stage_r <= release_read && !release_failed_r;
      failed_stage_r  <= release_read && release_failed_r;
      if (release_fire) begin
        failed_done_pending_r <= i_release_failed && i_release_data != '0;
      end else if (o_release_done) begin
        failed_done_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_fire) begin
      release_failed_r <= i_release_failed;
      release_sb_r <= i_release_sb;
      release_wl_r <= i_release_wl;
      release_die_r <= i_release_die;
      release_planes_r <= i_release_planes;
      release_data_r <= i_release_data;
      release_plane_r <= lowest_plane(i_release_planes);
      release_level_r <= '0;
      release_slot_r <= '0;
      release_index_r <= '0;
    end else if (release_read) begin
      release_index_r <= release_index_r + 1'b1;
      release_slot_r  <= release_slot_r + 1'b1;
      if (release_slot_r == '1) begin
        if (release_level_r == LEVEL_W'(unsigned'(LEVELS - 1))) begin
          release_level_r <= '0;
          release_plane_r <= plane_after(release_planes_r, release_plane_r);
        end else begin
          release_level_r <= release_level_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_read) begin
      failed_stage_ppa_r.die   <= release_die_r;
      failed_stage_ppa_r.plane <= release_plane_r;
      failed_stage_ppa_r.block <= release_sb_r;
      failed_stage_ppa_r.page  <= wl_page(release_wl_r, release_level_r);
      failed_stage_ppa_r.slot  <= release_slot_r;
      failed_stage_position_r  <= release_position;
    end
  end
  assign failed_in.ppa = failed_stage_ppa_r;
  assign failed_in.position = failed_stage_position_r;
  assign failed_in.handle = word_rdata.handle;
  assign failed_in.lba = word_rdata.lba;
  assign failed_in.record = seq_rdata[SEQ_W];

  dcf_fifo #(
      .WIDTH($bits(failed_slot_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_failed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(failed_stage_r),
      .o_ready(failed_push_ready),
      .i_data (failed_in),
      .o_valid(o_failed_valid),
      .i_ready(i_failed_ready),
      .o_data (failed_out),
      .o_count(failed_count)
  );
  assign o_failed_ppa = failed_out.ppa;
  assign o_failed_position = failed_out.position;
  assign o_failed_handle = failed_out.handle;
  assign o_failed_lba = failed_out.lba;
  assign o_failed_record = failed_out.record;
  assign o_failed_busy = (release_active_r && release_failed_r) || failed_stage_r ||
      failed_count != '0;

  dcf_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_releases (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(release_stage_r),
      .o_ready(handle_push_ready),
      .i_data (word_rdata.handle),
      .o_valid(o_buffer_valid),
      .i_ready(i_buffer_ready),
      .o_data (o_buffer_handle),
      .o_count(release_count)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (stage_valid_r |-> beat_push_ready)
  else $error("program beat queue overflow");

  assert property (release_stage_r |-> handle_push_ready)
  else $error("release queue overflow");

  assert property (failed_stage_r |-> failed_push_ready)
  else $error("failed slot queue overflow");

  assert property (i_assign_write |-> o_assign_free)
  else $error("slot written while the array was taken");

  assert property ($onehot0({query_read, resp_go, program_read, release_read, i_assign_write}))
  else $error("two users of the slot array in one cycle");

  assert property (o_program_load |-> i_program_data + i_program_summaries <= good_slots(
      i_program_planes
  ) && i_program_summaries != '0 && i_program_planes != '0)
  else $error("program job with more slots than good planes hold");

  assert property (header_valid |-> offer_valid_r && !slot_beat_valid)
  else $error("program header offered inside another program");

  assert property (slot_beat_valid && !i_beat_ready |=> slot_beat_valid && $stable(slot_beat))
  else $error("slot beat changed while stalled");

  assert property (i_release_valid && o_release_ready |-> i_release_data <= good_slots(
      i_release_planes
  ))
  else $error("release job beyond the good slots");

  assert property (program_active_r |-> program_planes_r[program_plane_r])
  else $error("program sequencer on a retired plane");

  assert property (release_active_r |-> release_planes_r[release_plane_r])
  else $error("release sequencer on a retired plane");

  assert property (i_query_read |-> int'(i_query_die) < NUM_DIES)
  else $error("query read past the last die");
`endif

endmodule
