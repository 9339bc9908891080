module dcf_gc_move
  import dcf_pkg::*;
  import dcf_gc_pkg::*;
#(
    parameter int NUM_LBAS = MAX_LBAS,
    parameter int STATUS_DEPTH = 32,
    parameter int CLEAR_DEPTH = 16,
    parameter int LOST_DEPTH = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic             [          SB_W-1:0] i_sb,
    input  logic             [SLOTS_PER_PAGE-1:0] i_issue_slots,
    output logic                                  o_credit_ok,
    output logic                                  o_busy,
    input  logic                                  i_status_valid,
    output logic                                  o_status_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // corrected bits and the sequence number are the health manager's
    input  die_status_t                           i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  o_reloc_valid,
    input  logic                                  i_reloc_ready,
    output relocation_t                           o_reloc,
    input  logic                                  i_reloc_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the victim slot and the outcome are all a failed move needs
    input  relocation_done_t                      i_reloc_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  o_victim_clear_valid,
    input  logic                                  i_victim_clear_ready,
    output ppa_t                                  o_victim_clear,
    output logic                                  o_buffer_valid,
    input  logic                                  i_buffer_ready,
    output buffer_msg_t                           o_buffer,
    output logic                                  o_lost_valid,
    input  logic                                  i_lost_ready,
    output ppa_t                                  o_lost,
    input  logic                                  i_lost_done_valid,
    input  logic                                  i_lost_done_clear
);

  localparam int STATUS_COUNT_W = $clog2(STATUS_DEPTH + 1);
  localparam int CLEAR_COUNT_W = $clog2(CLEAR_DEPTH + 1);
  localparam int LOST_COUNT_W = $clog2(LOST_DEPTH + 1);
  localparam logic [LOST_COUNT_W:0] LOST_LIMIT = (LOST_COUNT_W + 1)'(LOST_DEPTH);
  localparam int MOVE_W = $bits(move_t);
  localparam logic [STATUS_COUNT_W-1:0] CREDIT_LIMIT =
      STATUS_COUNT_W'(STATUS_DEPTH - SLOTS_PER_PAGE);
  localparam logic [CLEAR_COUNT_W-1:0] CLEAR_LIMIT = CLEAR_COUNT_W'(CLEAR_DEPTH);
  localparam logic [LBA_W-1:0] LBA_LIMIT = LBA_W'(NUM_LBAS);

  // status credits
  logic        [STATUS_COUNT_W-1:0] reserved_r;
  logic        [STATUS_COUNT_W-1:0] reserved_nxt;
  logic        [STATUS_COUNT_W-1:0] issued;
  logic                             credit_ok_r;

  // slot statuses
  move_t                            arriving;
  read_index_t                      arriving_index;
  logic                             status_room;
  logic                             head_valid;
  logic        [        MOVE_W-1:0] head_bits;
  move_t                            head;
  logic        [STATUS_COUNT_W-1:0] status_count;
  logic                             pop;

  // outputs
  logic                             reloc_valid_r;
  relocation_t                      reloc_r;
  logic                             release_valid_r;
  logic        [      HANDLE_W-1:0] release_handle_r;
  logic                             lost_valid_r;
  ppa_t                             lost_r;
  logic                             reloc_load;
  logic                             release_load;
  logic                             lost_load;

  // relocations in flight and victim clears
  logic        [ CLEAR_COUNT_W-1:0] in_flight_r;
  logic        [ CLEAR_COUNT_W-1:0] clear_count;
  logic                             clear_room_r;
  logic                             done_clear;
  logic                             clear_push;
  ppa_t                             clear_ppa;
  logic                             clear_valid;
  ppa_t                             clear_head;
  logic                             clear_ready;

  // lost slots awaiting their poison, and the clears of failed poisons
  logic                             lost_room_r;
  logic                             lost_open_valid;
  ppa_t                             lost_open_head;
  logic        [  LOST_COUNT_W-1:0] lost_open_count;
  logic                             lost_clear_push;
  logic                             lost_clear_valid;
  ppa_t                             lost_clear_head;
  logic        [  LOST_COUNT_W-1:0] lost_clear_count;
  logic                             lost_clear_take;
  logic                             main_clear_take;

  // Every slot of a read is reserved in the status buffer at issue, because statuses come back
  // on a channel that other units share and must never wait.
  always_comb begin
    issued = '0;
    for (int slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
      issued = issued + STATUS_COUNT_W'(i_issue_slots[slot]);
    end
  end

  assign reserved_nxt = reserved_r + issued - STATUS_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r  <= '0;
      credit_ok_r <= 1'b0;
    end else begin
      reserved_r  <= reserved_nxt;
      credit_ok_r <= reserved_nxt <= CREDIT_LIMIT;
    end
  end

  assign o_credit_ok = credit_ok_r;

  // classify each slot as it arrives
  assign arriving_index = read_index_t'(i_status.ctx.index);

  always_comb begin
    arriving = '0;
    arriving.victim.die = i_status.die;
    arriving.victim.plane = arriving_index.plane;
    arriving.victim.block = i_sb;
    arriving.victim.page = arriving_index.page;
    arriving.victim.slot = i_status.slot;
    arriving.lba = i_status.oob_lba[MAP_INDEX_W-1:0];
    arriving.handle = i_status.handle;
    if (i_status.result != DIE_OK) begin
      arriving.kind = MOVE_LOST;
    end else if (i_status.oob_lba < LBA_LIMIT) begin
      arriving.kind = MOVE_RELOCATE;
    end else begin
      arriving.kind = MOVE_ORPHAN;
    end
  end

  assign o_status_ready = i_rst_n;

  dcf_fifo #(
      .WIDTH(MOVE_W),
      .DEPTH(STATUS_DEPTH)
  ) u_statuses (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_status_valid),
      .o_ready(status_room),
      .i_data (arriving),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head_bits),
      .o_count(status_count)
  );

  assign head = move_t'(head_bits);

  // one slot a cycle to the allocator, the buffer stream or the health manager
  assign done_clear = i_reloc_done_valid && !i_reloc_done.success;

  always_comb begin
    reloc_load = 1'b0;
    release_load = 1'b0;
    lost_load = 1'b0;
    if (head_valid) begin
      case (head.kind)
        MOVE_RELOCATE: reloc_load = (!reloc_valid_r || i_reloc_ready) && clear_room_r;
        MOVE_ORPHAN:
        release_load = (!release_valid_r || i_buffer_ready) && clear_room_r && !done_clear;
        MOVE_LOST: lost_load = (!lost_valid_r || i_lost_ready) && lost_room_r;
        default: lost_load = 1'b0;
      endcase
    end
  end

  assign pop = reloc_load || release_load || lost_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reloc_valid_r   <= 1'b0;
      release_valid_r <= 1'b0;
      lost_valid_r    <= 1'b0;
    end else begin
      if (reloc_load) begin
        reloc_valid_r <= 1'b1;
      end else if (i_reloc_ready) begin
        reloc_valid_r <= 1'b0;
      end
      if (release_load) begin
        release_valid_r <= 1'b1;
      end else if (i_buffer_ready) begin
        release_valid_r <= 1'b0;
      end
      if (lost_load) begin
        lost_valid_r <= 1'b1;
      end else if (i_lost_ready) begin
        lost_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reloc_load) begin
      reloc_r <= '{lba: head.lba, victim: head.victim, handle: head.handle};
    end
    if (release_load) begin
      release_handle_r <= head.handle;
    end
    if (lost_load) begin
      lost_r <= head.victim;
    end
  end

  assign o_reloc_valid = reloc_valid_r && i_rst_n;
  assign o_reloc = reloc_r;
  assign o_buffer_valid = release_valid_r && i_rst_n;
  assign o_buffer = '{op: BUFFER_RELEASE, handle: release_handle_r};
  assign o_lost_valid = lost_valid_r && i_rst_n;
  assign o_lost = lost_r;

  // A relocation holds a place in the clear queue until it returns, because its answer has no
  // backpressure and a failed one needs a clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r  <= '0;
      clear_room_r <= 1'b0;
    end else begin
      in_flight_r  <= in_flight_r + CLEAR_COUNT_W'(reloc_load) - CLEAR_COUNT_W'(i_reloc_done_valid);
      clear_room_r <= in_flight_r + clear_count + CLEAR_COUNT_W'(2'd2) <= CLEAR_LIMIT;
    end
  end

  assign clear_push = done_clear || release_load;
  assign clear_ppa  = done_clear ? i_reloc_done.victim : head.victim;

  dcf_fifo #(
      .WIDTH($bits(ppa_t)),
      .DEPTH(CLEAR_DEPTH)
  ) u_clears (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(clear_push),
      .o_ready(clear_ready),
      .i_data (clear_ppa),
      .o_valid(clear_valid),
      .i_ready(main_clear_take),
      .o_data (clear_head),
      .o_count(clear_count)
  );

  // Lost slots are answered by the health manager in the order they were handed over, with no
  // backpressure. A place in both queues below is held for each from its hand-over on.
  /* verilator lint_off PINCONNECTEMPTY */
  dcf_fifo #(
      .WIDTH($bits(ppa_t)),
      .DEPTH(LOST_DEPTH)
  ) u_lost_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lost_load),
      .o_ready(),
      .i_data (head.victim),
      .o_valid(lost_open_valid),
      .i_ready(i_lost_done_valid),
      .o_data (lost_open_head),
      .o_count(lost_open_count)
  );

  assign lost_clear_push = i_lost_done_valid && i_lost_done_clear;

  dcf_fifo #(
      .WIDTH($bits(ppa_t)),
      .DEPTH(LOST_DEPTH)
  ) u_lost_clears (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lost_clear_push),
      .o_ready(),
      .i_data (lost_open_head),
      .o_valid(lost_clear_valid),
      .i_ready(lost_clear_take),
      .o_data (lost_clear_head),
      .o_count(lost_clear_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_room_r <= 1'b0;
    end else begin
      lost_room_r <= (LOST_COUNT_W + 1)'(lost_open_count) + (LOST_COUNT_W + 1)'(lost_clear_count) +
          (LOST_COUNT_W + 1)'(lost_load) < LOST_LIMIT;
    end
  end

  // failed poisons first, as they are few
  assign o_victim_clear_valid = clear_valid || lost_clear_valid;
  assign o_victim_clear = lost_clear_valid ? lost_clear_head : clear_head;
  assign lost_clear_take = lost_clear_valid && i_victim_clear_ready;
  assign main_clear_take = clear_valid && !lost_clear_valid && i_victim_clear_ready;

  assign o_busy = reserved_r != '0 || reloc_valid_r || release_valid_r || lost_valid_r ||
      in_flight_r != '0 || clear_valid || lost_open_valid || lost_clear_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_status_valid |-> status_room)
  else $error("victim read status with no room reserved");

  assert property (i_status_valid |-> i_status.ctx.unit == DIE_UNIT_GC && i_status.result inside {
      DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED})
  else $error("status that no victim read can give");

  assert property (int'(status_count) <= int'(reserved_r))
  else $error("more statuses held than were reserved");

  assert property (i_reloc_done_valid |-> in_flight_r != '0 || reloc_load)
  else $error("relocation answer with none in flight");

  assert property (clear_push |-> clear_ready)
  else $error("victim clear with no room held");

  assert property (!(done_clear && release_load))
  else $error("two victim clears in one cycle");

  assert property (i_lost_done_valid |-> lost_open_valid)
  else $error("poison answer with no lost slot handed over");

  assert property (int'(lost_open_count) + int'(lost_clear_count) <= LOST_DEPTH)
  else $error("more lost slots held than the queues have places");

  assert property (o_reloc_valid && !i_reloc_ready |=> o_reloc_valid && $stable(o_reloc))
  else $error("relocation changed while stalled");

  assert property (o_buffer_valid && !i_buffer_ready |=> o_buffer_valid && $stable(o_buffer))
  else $error("release changed while stalled");

  assert property (o_lost_valid && !i_lost_ready |=> o_lost_valid && $stable(o_lost))
  else $error("lost slot report changed while stalled");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_status_ready && !o_reloc_valid &&
                   !o_buffer_valid && !o_lost_valid && !o_victim_clear_valid)
  else $error("move handshake open in reset");

  cover property (done_clear && head_valid && head.kind == MOVE_ORPHAN);
  cover property (head_valid && head.kind == MOVE_RELOCATE && !clear_room_r);
  cover property (o_reloc_valid && !i_reloc_ready);
  cover property (lost_clear_valid && clear_valid);
  cover property (head_valid && head.kind == MOVE_LOST && !lost_room_r);
`endif

endmodule
