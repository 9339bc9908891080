module dcf_mount_resume
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_start,
    input  stream_position_t [    STREAMS-1:0]                    i_resume,
    input  logic             [    STREAMS-1:0][MEMBER_MASK_W-1:0] i_members,
    input  logic             [    STREAMS-1:0][     MAX_DIES-1:0] i_dropped,
    input  logic             [    STREAMS-1:0][     MAX_DIES-1:0] i_skipped,
    input  logic             [    STREAMS-1:0]                    i_fresh,
    input  logic             [DRAM_PAGE_W-1:0]                    i_bad_block_page,
    input  logic             [DRAM_PAGE_W-1:0]                    i_pad_page,
    input  logic             [DRAM_PAGE_W-1:0]                    i_root_page,
    input  logic             [DRAM_PAGE_W-1:0]                    i_staging_page,
    output logic                                                  o_done,
    output logic                                                  o_fail,
    output fatal_cause_e                                          o_fail_cause,
    output logic                                                  o_mount_root_valid,
    output logic                                                  o_mount_checkpoint_valid,
    output root_position_t   [    STREAMS-1:0]                    o_positions,
    input  logic                                                  i_mount_root_ready,
    input  logic                                                  i_root_done,
    input  logic                                                  i_root_fail,
    input  logic                                                  i_no_superblock,
    output logic                                                  o_die_valid,
    input  logic                                                  i_die_ready,
    output die_beat_t                                             o_die,
    input  logic             [   MAX_DIES-1:0]                    i_die_ready_bits,
    input  logic             [   MAX_DIES-1:0]                    i_die_open,
    input  logic                                                  i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // programs run one at a time, so the result and failing planes are enough
    input  die_status_t                                           i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                  o_pad_fail_valid,
    output media_fail_t                                           o_pad_fail,
    output logic                                                  o_dram_ar_valid,
    input  logic                                                  i_dram_ar_ready,
    output dram_cmd_t                                             o_dram_ar,
    input  logic                                                  i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // one read outstanding on one id, so the tag carries nothing
    input  dram_rbeat_t                                           i_dram_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                  o_dram_aw_valid,
    input  logic                                                  i_dram_aw_ready,
    output dram_cmd_t                                             o_dram_aw,
    output logic                                                  o_dram_w_valid,
    input  logic                                                  i_dram_w_ready,
    output dram_wbeat_t                                           o_dram_w,
    input  logic                                                  i_dram_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every write uses one id, so only the response matters
    input  dram_bresp_t                                           i_dram_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [MAX_DIES-1:0] PRESENT = MAX_DIES'((65'd1 << NUM_DIES) - 1);
  localparam logic [MAX_PLANES-1:0] PLANES = MAX_PLANES'((1 << NUM_PLANES) - 1);
  localparam int ENTRY_BYTES_W = 4;
  localparam int ENTRY_INDEX_W = 8;
  localparam logic [ENTRY_INDEX_W-1:0] LAST_ENTRY = 8'hff;
  localparam logic [31:0] NO_LBA = 32'hffff_ffff;
  localparam int PENDING_W = 4;
  localparam logic [ENTRY_INDEX_W-1:0] RESUME_FIRST = ENTRY_INDEX_W'(unsigned'(ROOT_RESUME_ENTRY));
  localparam logic [ENTRY_INDEX_W-1:0] EXCLUDED = ENTRY_INDEX_W'(unsigned'(ROOT_EXCLUDED_ENTRY));
  localparam logic [2:0] LAST_POSITION = 3'(unsigned'(RESUME_POSITIONS - 1));

  // member planes of the configured dies
  function automatic logic [MEMBER_MASK_W-1:0] configured();
    logic [MEMBER_MASK_W-1:0] mask;
    mask = '0;
    for (int die = 0; die < NUM_DIES; die++) begin
      mask[die*MAX_PLANES+:MAX_PLANES] = PLANES;
    end
    return mask;
  endfunction

  localparam logic [MEMBER_MASK_W-1:0] CONFIGURED = configured();

  typedef enum logic [4:0] {
    RESUME_IDLE,
    RESUME_STREAM,
    RESUME_BAD_READ,
    RESUME_ERASE_START,
    RESUME_ERASE,
    RESUME_ERASE_STATUS,
    RESUME_DIE,
    RESUME_STAGE,
    RESUME_SETTLE,
    RESUME_PROGRAM,
    RESUME_STATUS,
    RESUME_COPY_READ,
    RESUME_COPY_WRITE,
    RESUME_CHECK,
    RESUME_REQUEST,
    RESUME_WAIT,
    RESUME_DONE,
    RESUME_FAIL
  } resume_state_e;

  resume_state_e                       state_r;
  fatal_cause_e                        cause_r;
  logic                                checkpoint_r;

  // mount pads
  logic            [     STREAM_W-1:0] stream_r;
  logic            [        DIE_W-1:0] die_r;
  logic            [     MAX_DIES-1:0] pad_dies;
  logic            [          DIE_W:0] first_die;
  logic            [          DIE_W:0] next_die;
  logic            [   MAX_PLANES-1:0] die_planes;
  logic            [      PLANE_W-1:0] plane_r;
  logic            [              3:0] within_r;
  logic                                last_beat;
  logic                                header_sent_r;
  logic            [         WL_W-1:0] pad_wl;
  summary_header_t                     pad_header;
  die_header_t                         program_header;
  die_slot_t                           slot_beat;
  die_header_t                         erase_header;

  // fresh superblocks
  logic            [MEMBER_MASK_W-1:0] fresh_members_r [STREAMS];
  logic            [MEMBER_MASK_W-1:0] stream_members;
  logic            [MEMBER_MASK_W-1:0] copy_members;
  logic                                bad_high_r;

  // root body copy
  logic            [ENTRY_INDEX_W-1:0] entry_r;
  logic            [     STREAM_W-1:0] copy_stream_r;
  logic            [              1:0] copy_field_r;
  logic            [              2:0] copy_position_r;
  logic            [      STREAMS-1:0] placed_r;
  logic            [      STREAMS-1:0] placing_r;
  logic            [     RECORD_W-1:0] word_r;
  logic            [     RECORD_W-1:0] written;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the valid flag of a read position is needed
  position_entry_t                     entry_position;
  /* verilator lint_on UNUSEDSIGNAL */
  position_entry_t                     new_position;

  logic                                sent_r;
  logic                                aw_sent_r;
  logic                                w_sent_r;
  logic            [    PENDING_W-1:0] pending_r;
  logic                                error_r;
  logic                                read_error;
  logic                                store_valid;
  logic            [   AXI_ADDR_W-1:0] store_addr;
  logic            [     RECORD_W-1:0] store_data;
  logic                                aw_take;
  logic                                w_take;
  logic                                die_take;

  // A stream without room continues in a fresh superblock, whose member dies are erased instead of
  // padded.
  assign stream_members = i_fresh[stream_r] ? fresh_members_r[stream_r] : i_members[stream_r];
  assign copy_members = i_fresh[copy_stream_r] ? fresh_members_r[copy_stream_r] :
      i_members[copy_stream_r];
  assign pad_dies = PRESENT & ~(i_fresh[stream_r] ? '0 : i_skipped[stream_r]) & member_dies(
      stream_members
  );
  assign first_die = die_from(pad_dies, '0);
  assign next_die = die_from(pad_dies, (DIE_W + 1)'(die_r) + 1'b1);
  assign die_planes = stream_members[{die_r, 2'b00}+:MAX_PLANES] & PLANES;
  assign last_beat = plane_r == highest_plane(die_planes) && within_r == 4'd11;
  assign pad_wl = i_resume[stream_r].wl - 1'b1;

  function automatic logic [MAX_DIES-1:0] member_dies(input logic [MEMBER_MASK_W-1:0] members);
    logic [MAX_DIES-1:0] dies;
    for (int die = 0; die < MAX_DIES; die++) begin
      dies[die] = (members[die*MAX_PLANES+:MAX_PLANES] & PLANES) != '0;
    end
    return dies;
  endfunction

  // summary of a mount pad, with no records
  always_comb begin
    pad_header = '0;
    pad_header.magic = SUMMARY_MAGIC;
    pad_header.stream = stream_r;
    pad_header.mount_pad = 1'b1;
    pad_header.previous_dropped = i_dropped[stream_r][die_r];
    pad_header.sb = i_resume[stream_r].sb;
    pad_header.wl = pad_wl;
    pad_header.die = die_r;
    pad_header.summaries = 6'd1;
  end

  // program header and slot beats
  always_comb begin
    program_header = '0;
    program_header.kind = DIE_PROGRAM;
    program_header.die = die_r;
    program_header.ctx.unit = DIE_UNIT_MOUNT;
    program_header.planes = die_planes;
    program_header.block = i_resume[stream_r].sb;
    program_header.page = wl_page(pad_wl, '0);

    slot_beat = '0;
    slot_beat.source = SOURCE_PAD;
    slot_beat.oob_lba = NO_LBA;
    if (last_beat) begin
      slot_beat.source = SOURCE_DRAM;
      slot_beat.dram_addr = page_address(i_pad_page);
    end

    erase_header = '0;
    erase_header.kind = DIE_ERASE;
    erase_header.die = die_r;
    erase_header.ctx.unit = DIE_UNIT_MOUNT;
    erase_header.planes = die_planes;
    erase_header.block = i_resume[stream_r].sb;

    o_die = '0;
    o_die.die = die_r;
    o_die.first = !header_sent_r;
    o_die.last = header_sent_r && last_beat;
    o_die.data = header_sent_r ? DIE_BEAT_W'(slot_beat) : DIE_BEAT_W'(program_header);
    if (state_r == RESUME_ERASE) begin
      o_die.first = 1'b1;
      o_die.last  = 1'b1;
      o_die.data  = DIE_BEAT_W'(erase_header);
    end
  end

  // a header only on a ready die that is not open, later beats held until taken
  assign o_die_valid = (state_r == RESUME_PROGRAM &&
      (header_sent_r || (i_die_ready_bits[die_r] && !i_die_open[die_r]))) ||
      (state_r == RESUME_ERASE && i_die_ready_bits[die_r] && !i_die_open[die_r]);
  assign die_take = o_die_valid && i_die_ready;

  // root body: a copy of the mounted root with one more resume position per fresh superblock
  assign entry_position = position_entry_t'(i_dram_r.data);

  always_comb begin
    new_position = '0;
    new_position.sb = i_resume[copy_stream_r].sb;
    new_position.wl = i_resume[copy_stream_r].wl;
    new_position.valid = 1'b1;
    written = word_r;
    if (entry_r == '0) begin
      written[111:80] = '0;
    end else if (placing_r[copy_stream_r] && entry_r >= RESUME_FIRST && entry_r < EXCLUDED) begin
      case (copy_field_r)
        2'd0: written = RECORD_W'(new_position);
        2'd1: written = copy_members[AXI_DATA_W-1:0];
        default: written = copy_members[MEMBER_MASK_W-1:AXI_DATA_W];
      endcase
    end
  end

  // root entries one at a time, and the two bad-block words of a fresh superblock
  always_comb begin
    o_dram_ar = '0;
    o_dram_ar.addr = page_address(i_root_page);
    o_dram_ar.addr[ENTRY_BYTES_W+:ENTRY_INDEX_W] = entry_r;
    if (state_r == RESUME_BAD_READ) begin
      o_dram_ar.addr = page_address(i_bad_block_page) +
          AXI_ADDR_W'({i_resume[stream_r].sb, 5'b00000});
      o_dram_ar.len = AXI_LEN_W'(1);
    end
  end

  assign o_dram_ar_valid = (state_r == RESUME_COPY_READ || state_r == RESUME_BAD_READ) && !sent_r;
  assign read_error = i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY;

  always_comb begin
    store_valid = 1'b0;
    store_addr  = '0;
    store_data  = '0;
    if (state_r == RESUME_STAGE) begin
      store_valid = 1'b1;
      store_addr  = page_address(i_pad_page);
      store_data  = RECORD_W'(pad_header);
    end else if (state_r == RESUME_COPY_WRITE) begin
      store_valid = 1'b1;
      store_addr = page_address(i_staging_page);
      store_addr[ENTRY_BYTES_W+:ENTRY_INDEX_W] = entry_r;
      store_data = written;
    end
  end

  assign o_dram_aw_valid = store_valid && !aw_sent_r;
  assign o_dram_aw = '{tag: '0, addr: store_addr, len: '0};
  assign o_dram_w_valid = store_valid && !w_sent_r;
  assign o_dram_w = '{data: store_data, strb: '1, last: 1'b1};
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign w_take = o_dram_w_valid && i_dram_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RESUME_IDLE;
      cause_r <= FATAL_NONE;
      stream_r <= '0;
      die_r <= '0;
      plane_r <= '0;
      within_r <= '0;
      header_sent_r <= 1'b0;
      entry_r <= '0;
      copy_stream_r <= '0;
      copy_field_r <= '0;
      copy_position_r <= '0;
      placed_r <= '0;
      placing_r <= '0;
      sent_r <= 1'b0;
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
      pending_r <= '0;
      error_r <= 1'b0;
      bad_high_r <= 1'b0;
      checkpoint_r <= 1'b0;
    end else begin
      pending_r <= pending_r + PENDING_W'(aw_take) - PENDING_W'(i_dram_b_valid);
      if (i_dram_b_valid && i_dram_b.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (aw_take) begin
        aw_sent_r <= 1'b1;
      end
      if (w_take) begin
        w_sent_r <= 1'b1;
      end
      if (o_dram_ar_valid && i_dram_ar_ready) begin
        sent_r <= 1'b1;
      end
      if (read_error) begin
        error_r <= 1'b1;
      end

      case (state_r)
        RESUME_IDLE, RESUME_DONE, RESUME_FAIL: begin
          if (i_start) begin
            state_r <= RESUME_STREAM;
            stream_r <= '0;
            error_r <= 1'b0;
            checkpoint_r <= 1'b0;
          end else if (state_r != RESUME_IDLE) begin
            state_r <= RESUME_IDLE;
          end
        end

        // one mount pad per member die of each stream that continues in place
        RESUME_STREAM: begin
          if (int'(stream_r) == STREAMS) begin
            state_r <= RESUME_COPY_READ;
            entry_r <= '0;
            sent_r <= 1'b0;
            copy_stream_r <= '0;
            copy_field_r <= '0;
            copy_position_r <= '0;
            placed_r <= '0;
            placing_r <= '0;
          end else if (i_fresh[stream_r]) begin
            state_r <= RESUME_BAD_READ;
            sent_r <= 1'b0;
            bad_high_r <= 1'b0;
          end else if (first_die[DIE_W]) begin
            stream_r <= stream_r + 1'b1;
          end else begin
            die_r   <= first_die[DIE_W-1:0];
            state_r <= RESUME_DIE;
          end
        end

        // the good blocks of a fresh superblock are its members
        RESUME_BAD_READ: begin
          if (sent_r && i_dram_r_valid) begin
            bad_high_r <= 1'b1;
            if (i_dram_r.last && (error_r || read_error)) begin
              sent_r  <= 1'b0;
              state_r <= RESUME_FAIL;
              cause_r <= FATAL_ROOT_WRITE;
            end else if (i_dram_r.last) begin
              sent_r  <= 1'b0;
              state_r <= RESUME_ERASE_START;
            end
          end
        end

        RESUME_ERASE_START: begin
          die_r <= first_die[DIE_W-1:0];
          if (first_die[DIE_W]) begin
            state_r <= RESUME_FAIL;
            cause_r <= FATAL_NO_OPEN_PLACE;
          end else begin
            state_r <= RESUME_ERASE;
          end
        end

        RESUME_ERASE: begin
          if (die_take) begin
            state_r <= RESUME_ERASE_STATUS;
          end
        end

        RESUME_ERASE_STATUS: begin
          if (i_status_valid) begin
            if (i_status.result != DIE_OK) begin
              state_r <= RESUME_FAIL;
              cause_r <= FATAL_NO_OPEN_PLACE;
            end else if (!next_die[DIE_W]) begin
              die_r   <= next_die[DIE_W-1:0];
              state_r <= RESUME_ERASE;
            end else begin
              stream_r <= stream_r + 1'b1;
              state_r  <= RESUME_STREAM;
            end
          end
        end

        RESUME_DIE: begin
          aw_sent_r <= 1'b0;
          w_sent_r  <= 1'b0;
          state_r   <= RESUME_STAGE;
        end

        // the summary must be in DRAM before the program is sent
        RESUME_STAGE: begin
          if ((aw_sent_r || aw_take) && (w_sent_r || w_take)) begin
            state_r <= RESUME_SETTLE;
          end
        end

        RESUME_SETTLE: begin
          header_sent_r <= 1'b0;
          plane_r <= lowest_plane(die_planes);
          within_r <= '0;
          if (pending_r == '0 && !i_dram_b_valid) begin
            state_r <= RESUME_PROGRAM;
          end
        end

        RESUME_PROGRAM: begin
          if (die_take) begin
            header_sent_r <= 1'b1;
            if (header_sent_r) begin
              if (o_die.last) begin
                state_r <= RESUME_STATUS;
              end else if (within_r == 4'd11) begin
                plane_r  <= plane_after(die_planes, plane_r);
                within_r <= '0;
              end else begin
                within_r <= within_r + 1'b1;
              end
            end
          end
        end

        RESUME_STATUS: begin
          if (i_status_valid) begin
            if (i_status.result != DIE_OK) begin
              state_r <= RESUME_FAIL;
              cause_r <= FATAL_NO_OPEN_PLACE;
            end else if (!next_die[DIE_W]) begin
              die_r   <= next_die[DIE_W-1:0];
              state_r <= RESUME_DIE;
            end else begin
              stream_r <= stream_r + 1'b1;
              state_r  <= RESUME_STREAM;
            end
          end
        end

        RESUME_COPY_READ: begin
          if (sent_r && i_dram_r_valid) begin
            sent_r <= 1'b0;
            aw_sent_r <= 1'b0;
            w_sent_r <= 1'b0;
            state_r <= read_error ? RESUME_CHECK : RESUME_COPY_WRITE;
            // the first free resume position of a stream with a fresh superblock takes it
            if (entry_r >= RESUME_FIRST &&
                entry_r < EXCLUDED && copy_field_r == '0 &&
                !placed_r[copy_stream_r] && !entry_position.valid && i_fresh[copy_stream_r]) begin
              placing_r[copy_stream_r] <= 1'b1;
            end
          end
        end

        RESUME_COPY_WRITE: begin
          if ((aw_sent_r || aw_take) && (w_sent_r || w_take)) begin
            entry_r <= entry_r + 1'b1;
            state_r <= RESUME_COPY_READ;
            if (entry_r + 1'b1 == EXCLUDED) begin
              entry_r <= entry_r + ENTRY_INDEX_W'(2'd2);
            end
            if (entry_r == LAST_ENTRY) begin
              state_r <= RESUME_CHECK;
            end
            if (entry_r >= RESUME_FIRST && entry_r < EXCLUDED) begin
              copy_field_r <= (copy_field_r == 2'd2) ? 2'd0 : copy_field_r + 1'b1;
              if (copy_field_r == 2'd2) begin
                if (placing_r[copy_stream_r]) begin
                  placed_r[copy_stream_r]  <= 1'b1;
                  placing_r[copy_stream_r] <= 1'b0;
                end
                copy_position_r <= copy_position_r + 1'b1;
                if (copy_position_r == LAST_POSITION && int'(copy_stream_r) < STREAMS - 1) begin
                  copy_stream_r <= copy_stream_r + 1'b1;
                end
              end
            end
          end
        end

        // a stream with every resume position in use takes a checkpoint instead of the mount root
        RESUME_CHECK: begin
          if (pending_r == '0 && !i_dram_b_valid && error_r) begin
            state_r <= RESUME_FAIL;
            cause_r <= FATAL_ROOT_WRITE;
          end else if (pending_r == '0 && !i_dram_b_valid) begin
            checkpoint_r <= placed_r != i_fresh;
            state_r <= RESUME_REQUEST;
          end
        end

        RESUME_REQUEST: begin
          if (i_mount_root_ready) begin
            state_r <= RESUME_WAIT;
          end
        end

        RESUME_WAIT: begin
          if (i_root_fail) begin
            state_r <= RESUME_FAIL;
            cause_r <= FATAL_ROOT_WRITE;
          end else if (i_no_superblock) begin
            state_r <= RESUME_FAIL;
            cause_r <= FATAL_NO_SUPERBLOCK;
          end else if (i_root_done) begin
            state_r <= RESUME_DONE;
          end
        end

        default: state_r <= RESUME_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RESUME_COPY_READ && i_dram_r_valid) begin
      word_r <= i_dram_r.data;
    end
    if (state_r == RESUME_BAD_READ && sent_r && i_dram_r_valid) begin
      if (!bad_high_r) begin
        fresh_members_r[stream_r][AXI_DATA_W-1:0] <= ~i_dram_r.data & CONFIGURED[AXI_DATA_W-1:0];
      end else begin
        fresh_members_r[stream_r][MEMBER_MASK_W-1:AXI_DATA_W] <=
            ~i_dram_r.data & CONFIGURED[MEMBER_MASK_W-1:AXI_DATA_W];
      end
    end
  end

  // a failed mount pad goes to the health manager for retirement
  assign o_pad_fail_valid = state_r == RESUME_STATUS && i_status_valid &&
      i_status.result == DIE_PROGRAM_FAIL && i_rst_n;

  always_comb begin
    o_pad_fail = '0;
    o_pad_fail.dwl.die = die_r;
    o_pad_fail.dwl.sb = i_resume[stream_r].sb;
    o_pad_fail.dwl.wl = pad_wl;
    o_pad_fail.planes = i_status.failed_planes & die_planes;
  end

  assign o_mount_root_valid = state_r == RESUME_REQUEST && !checkpoint_r;
  assign o_mount_checkpoint_valid = state_r == RESUME_REQUEST && checkpoint_r;

  // where each stream continues, for a checkpoint taken in place of the mount root
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      o_positions[stream] = '0;
      o_positions[stream].sb = i_resume[stream].sb;
      o_positions[stream].wl = i_resume[stream].wl;
      o_positions[stream].valid = 1'b1;
      o_positions[stream].members = i_fresh[stream] ? fresh_members_r[stream] : i_members[stream];
    end
  end
  assign o_done = state_r == RESUME_DONE;
  assign o_fail = state_r == RESUME_FAIL;
  assign o_fail_cause = cause_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_die_valid && !o_die.first && !i_die_ready |=> o_die_valid && $stable(
      o_die
  ))
  else $error("program beat changed before it was taken");

  // Only slot beats of the running program are checked, because plane_r and header_sent_r keep
  // the last pad's values while an erase is offered.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_die_valid && state_r == RESUME_PROGRAM && !o_die.first |-> die_planes[plane_r])
  else $error("mount pad slot beat outside the member planes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RESUME_WAIT && i_no_superblock |-> checkpoint_r)
  else $error("mount root waits for a superblock");
`endif

endmodule
