module dcf_sb_opener
  import dcf_pkg::*;
#(
    parameter int      NUM_DIES   = MAX_DIES,
    parameter int      NUM_PLANES = MAX_PLANES,
    parameter stream_e STREAM     = STREAM_HOT
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic        [DRAM_PAGE_W-1:0]                 i_bbt_page,
    input  logic                                          i_start,
    input  logic                                          i_request,
    input  logic                                          i_resume_valid,
    input  logic        [       SB_W-1:0]                 i_resume_sb,
    input  logic        [       WL_W-1:0]                 i_resume_wl,
    input  logic        [   NUM_DIES-1:0][MAX_PLANES-1:0] i_resume_mask,
    input  logic        [   NUM_DIES-1:0]                 i_resume_skipped,
    input  logic                                          i_take,
    output logic                                          o_held_valid,
    output logic        [       SB_W-1:0]                 o_held_sb,
    output logic        [   NUM_DIES-1:0][MAX_PLANES-1:0] o_held_mask,
    output logic        [       WL_W-1:0]                 o_held_wl,
    output logic        [   NUM_DIES-1:0]                 o_held_skipped,
    output logic                                          o_pool_valid,
    input  logic                                          i_pool_taken,
    input  logic                                          i_grant_valid,
    input  logic        [       SB_W-1:0]                 i_grant_sb,
    output logic                                          o_ar_valid,
    input  logic                                          i_ar_ready,
    output dram_cmd_t                                     o_ar,
    input  logic                                          i_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tag was decoded by the top to pick this opener
    input  dram_rbeat_t                                   i_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   NUM_DIES-1:0]                 i_die_startable,
    output logic                                          o_erase_valid,
    input  logic                                          i_erase_ready,
    output die_beat_t                                     o_erase,
    input  logic                                          i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // read fields of a status have no meaning for an erase
    input  die_status_t                                   i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          o_erase_fail_valid,
    output media_fail_t                                   o_erase_fail,
    output logic                                          o_dram_error,
    output logic                                          o_fatal
);

  localparam int DIE_COUNT_W = $clog2(NUM_DIES + 1);
  localparam int DIE_INDEX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int BBT_BITS = MAX_DIES * MAX_PLANES;

  typedef enum logic [3:0] {
    OPEN_IDLE  = 4'd0,
    OPEN_POOL  = 4'd1,
    OPEN_GRANT = 4'd2,
    OPEN_ADDR  = 4'd3,
    OPEN_DATA  = 4'd4,
    OPEN_ERASE = 4'd5,
    OPEN_WAIT  = 4'd6,
    OPEN_HELD  = 4'd7,
    OPEN_STOP  = 4'd8
  } open_state_e;

  open_state_e                                   state_r;
  open_state_e                                   state_nxt;
  logic        [       SB_W-1:0]                 sb_r;
  logic        [   NUM_DIES-1:0][MAX_PLANES-1:0] mask_r;
  logic        [   NUM_DIES-1:0][MAX_PLANES-1:0] mask_nxt;
  logic        [ AXI_DATA_W-1:0]                 low_word_r;
  logic        [   BBT_BITS-1:0]                 bbt_bits;
  logic                                          error_r;
  logic                                          retried_r;
  logic                                          resume_r;
  logic        [       WL_W-1:0]                 resume_wl_r;
  logic        [   NUM_DIES-1:0]                 resume_skipped_r;
  logic        [   NUM_DIES-1:0]                 pending_r;
  logic        [   NUM_DIES-1:0]                 pending_nxt;
  logic        [   NUM_DIES-1:0]                 choice;
  logic        [   NUM_DIES-1:0]                 choice_pick;
  logic                                          offer_valid_r;
  logic        [DIE_INDEX_W-1:0]                 die_r;
  logic        [DIE_INDEX_W-1:0]                 die_pick;
  logic        [DIE_COUNT_W-1:0]                 issued_r;
  logic        [DIE_COUNT_W-1:0]                 returned_r;
  logic                                          erase_fire;
  logic                                          read_end;
  logic                                          read_error;
  logic                                          status_fail;
  die_header_t                                   header;

  // bad-block bits of one superblock are two words at {block, die, plane}
  assign o_ar.tag   = DRAM_TAG_W'(STREAM);
  assign o_ar.addr  = {i_bbt_page, 12'h000} + AXI_ADDR_W'({sb_r, 5'b00000});
  assign o_ar.len   = AXI_LEN_W'(1);
  assign o_ar_valid = state_r == OPEN_ADDR;

  assign read_end   = state_r == OPEN_DATA && i_r_valid && i_r.last;
  assign read_error = error_r || i_r.resp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (state_r == OPEN_ADDR) begin
      error_r <= 1'b0;
    end else if (state_r == OPEN_DATA && i_r_valid) begin
      error_r <= error_r || i_r.resp != AXI_RESP_OKAY;
      low_word_r <= i_r.data;
    end
  end

  // erase commands, one per die with good planes, in any die order
  // The die is picked a cycle ahead among those that could start a command, and its erase goes
  // out only while that die can still start one. An erase not taken is picked again.
  assign choice = pending_r & i_die_startable & ~(erase_fire ? NUM_DIES'(1) << die_r : '0);
  assign choice_pick = choice & (~choice + 1'b1);

  always_comb begin
    die_pick = '0;
    for (int die = 0; die < NUM_DIES; die++) begin
      if (choice_pick[die]) begin
        die_pick = DIE_INDEX_W'(unsigned'(die));
      end
    end
  end

  always_comb begin
    header = '0;
    header.kind = DIE_ERASE;
    header.die = DIE_W'(die_r);
    header.ctx.unit = DIE_UNIT_ALLOC;
    header.ctx.index = {1'b1, STREAM, DIE_W'(die_r), 4'h0};
    header.planes = mask_r[die_r];
    header.block = sb_r;
  end

  assign o_erase_valid = i_rst_n && state_r == OPEN_ERASE && offer_valid_r && pending_r[die_r] &&
      i_die_startable[die_r];
  assign o_erase.die = DIE_W'(die_r);
  assign o_erase.first = 1'b1;
  assign o_erase.last = 1'b1;
  assign o_erase.data = header;
  assign erase_fire = o_erase_valid && i_erase_ready;

  always_comb begin
    pending_nxt = pending_r;
    if (read_end && !read_error) begin
      for (int die = 0; die < NUM_DIES; die++) begin
        pending_nxt[die] = mask_nxt[die] != '0;
      end
    end else if (erase_fire) begin
      pending_nxt[die_r] = 1'b0;
    end
  end

  // a failed block leaves the member mask
  assign status_fail = i_status_valid && i_status.result == DIE_ERASE_FAIL;

  assign bbt_bits = {i_r.data, low_word_r};

  // A resumed superblock keeps the mask it was opened with, because mount scans it with that mask.
  always_comb begin
    mask_nxt = mask_r;
    if (state_r == OPEN_IDLE && i_resume_valid) begin
      mask_nxt = i_resume_mask;
    end else if (read_end) begin
      for (int die = 0; die < NUM_DIES; die++) begin
        for (int plane = 0; plane < MAX_PLANES; plane++) begin
          mask_nxt[die][plane] = plane < NUM_PLANES && !bbt_bits[die*MAX_PLANES+plane];
        end
      end
    end else if (status_fail) begin
      mask_nxt[i_status.die] = mask_r[i_status.die] & ~i_status.failed_planes;
    end
  end

  // acquisition steps
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      OPEN_IDLE: begin
        // a resumed superblock already holds data and is neither read nor erased
        if (i_resume_valid) begin
          state_nxt = OPEN_HELD;
        end else if (i_start || i_request) begin
          state_nxt = OPEN_POOL;
        end
      end
      OPEN_POOL: begin
        if (i_pool_taken) begin
          state_nxt = OPEN_GRANT;
        end
      end
      OPEN_GRANT: begin
        if (i_grant_valid) begin
          state_nxt = OPEN_ADDR;
        end
      end
      OPEN_ADDR: begin
        if (i_ar_ready) begin
          state_nxt = OPEN_DATA;
        end
      end
      OPEN_DATA: begin
        if (read_end) begin
          if (read_error) begin
            state_nxt = retried_r ? OPEN_STOP : OPEN_ADDR;
          end else begin
            state_nxt = OPEN_ERASE;
          end
        end
      end
      OPEN_ERASE: begin
        if (pending_nxt == '0) begin
          state_nxt = OPEN_WAIT;
        end
      end
      OPEN_WAIT: begin
        if (issued_r == returned_r) begin
          // every block of it failed, so it cannot hold a die word line
          state_nxt = (mask_r == '0) ? OPEN_POOL : OPEN_HELD;
        end
      end
      OPEN_HELD: begin
        if (i_take) begin
          state_nxt = OPEN_IDLE;
        end
      end
      OPEN_STOP: begin
        state_nxt = OPEN_STOP;
      end
      default: begin
        state_nxt = OPEN_STOP;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OPEN_IDLE;
      retried_r <= 1'b0;
      resume_r <= 1'b0;
      pending_r <= '0;
      offer_valid_r <= 1'b0;
      issued_r <= '0;
      returned_r <= '0;
    end else begin
      state_r <= state_nxt;

      if (state_r == OPEN_IDLE && i_resume_valid) begin
        resume_r <= 1'b1;
      end else if (i_take) begin
        resume_r <= 1'b0;
      end

      if (state_r == OPEN_GRANT || state_r == OPEN_IDLE) begin
        retried_r <= 1'b0;
      end else if (read_end && read_error) begin
        retried_r <= 1'b1;
      end

      pending_r <= pending_nxt;
      offer_valid_r <= choice != '0;

      if (state_r == OPEN_DATA) begin
        issued_r   <= '0;
        returned_r <= '0;
      end else begin
        issued_r   <= issued_r + DIE_COUNT_W'(erase_fire);
        returned_r <= returned_r + DIE_COUNT_W'(i_status_valid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == OPEN_GRANT && i_grant_valid) begin
      sb_r <= i_grant_sb;
    end else if (state_r == OPEN_IDLE && i_resume_valid) begin
      sb_r <= i_resume_sb;
      resume_wl_r <= i_resume_wl;
      resume_skipped_r <= i_resume_skipped;
    end
    mask_r <= mask_nxt;
    die_r  <= die_pick;
  end

  assign o_pool_valid = state_r == OPEN_POOL;
  assign o_held_valid = state_r == OPEN_HELD;
  assign o_held_sb = sb_r;
  assign o_held_mask = mask_r;
  assign o_held_wl = resume_r ? resume_wl_r : '0;
  assign o_held_skipped = resume_r ? resume_skipped_r : '0;

  // reports
  assign o_erase_fail_valid = status_fail;
  assign o_erase_fail.dwl.stream = STREAM;
  assign o_erase_fail.dwl.die = i_status.die;
  assign o_erase_fail.dwl.sb = sb_r;
  assign o_erase_fail.dwl.wl = '0;
  assign o_erase_fail.planes = i_status.failed_planes;
  assign o_dram_error = read_end && read_error;
  assign o_fatal = state_r == OPEN_STOP;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar))
  else $error("bad-block read changed while stalled");

  assert property (i_grant_valid |-> state_r == OPEN_GRANT)
  else $error("pool grant without a request");

  assert property (i_r_valid |-> state_r == OPEN_DATA)
  else $error("bad-block data without a read");

  assert property (i_status_valid |-> (state_r == OPEN_ERASE || state_r == OPEN_WAIT) &&
                   returned_r != issued_r && i_status.result inside {DIE_OK, DIE_ERASE_FAIL})
  else $error("erase status without an erase");

  assert property (i_take |-> state_r == OPEN_HELD)
  else $error("superblock taken before it was erased");

  assert property (o_held_valid |-> int'(sb_r) >= ROOT_SBS)
  else $error("root superblock opened for a stream");

  assert property (pending_r != '0 |-> state_r == OPEN_ERASE)
  else $error("erase pending outside the erase step");

  assert property (erase_fire |-> mask_r[die_r] != '0)
  else $error("erase of a die with no member plane");
`endif

endmodule
