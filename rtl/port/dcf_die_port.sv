module dcf_die_port
  import dcf_pkg::*;
#(
    parameter int NUM_DIES  = MAX_DIES,
    parameter int READ_ENDS = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [ DIE_CLIENTS-1:0] i_cmd_valid,
    output logic        [ DIE_CLIENTS-1:0] o_cmd_ready,
    input  die_beat_t   [ DIE_CLIENTS-1:0] i_cmd,
    output logic                           o_die_valid,
    output logic        [       DIE_W-1:0] o_die_id,
    output logic                           o_die_first,
    output logic                           o_die_last,
    output logic        [  DIE_BEAT_W-1:0] o_die_beat,
    input  logic        [    MAX_DIES-1:0] i_die_ready,
    input  logic        [    MAX_DIES-1:0] i_die_idle,
    output logic        [    MAX_DIES-1:0] o_die_open,
    input  logic                           i_status_valid,
    output logic                           o_status_ready,
    input  die_status_t                    i_status,
    output logic        [ DIE_CLIENTS-1:0] o_status_valid,
    input  logic        [ DIE_CLIENTS-1:0] i_status_ready,
    output die_status_t                    o_status,
    input  logic                           i_epoch_flip,
    output logic                           o_epoch,
    input  logic                           i_read_begin_valid,
    input  logic                           i_read_begin_epoch,
    input  logic        [   READ_ENDS-1:0] i_read_end_valid,
    input  logic        [   READ_ENDS-1:0] i_read_end_epoch,
    output logic                           o_epoch_drained,
    output logic                           o_dies_idle,
    output logic        [STAT_SLOTS_W-1:0] o_slots_data,
    output logic        [STAT_SLOTS_W-1:0] o_slots_relocation,
    output logic        [STAT_SLOTS_W-1:0] o_slots_padding,
    output logic        [STAT_SLOTS_W-1:0] o_slots_summary,
    output logic        [STAT_SLOTS_W-1:0] o_slots_checkpoint,
    output logic                           o_nand_read,
    output logic                           o_nand_program,
    output logic                           o_nand_erase,
    output logic                           o_program_fail,
    output logic                           o_erase_fail,
    output logic                           o_uncorrectable
);

  localparam int READ_COUNT_W = 16;
  localparam int END_COUNT_W = $clog2(READ_ENDS + 1);
  localparam int HOST = int'(DIE_UNIT_FRONTEND);
  localparam logic [DIE_CLIENTS-1:0] HOST_MASK = {{(DIE_CLIENTS - 1) {1'b0}}, 1'b1} << HOST;
  localparam logic [MAX_DIES-1:0] ABSENT_DIES = ~((MAX_DIES)'((65'd1 << NUM_DIES) - 1));

  // The allocator's context index is {erase, stream, die, 4'h0}.
  localparam int ALLOC_STREAM_LSB = DIE_CTX_W - DIE_UNIT_W - 1 - STREAM_W;

  typedef enum logic [1:0] {
    CLASS_HOST       = 2'd0,
    CLASS_GC         = 2'd1,
    CLASS_CHECKPOINT = 2'd2,
    CLASS_OTHER      = 2'd3
  } slot_class_e;

  // start after reset
  logic         [    MAX_DIES-1:0] idle_seen_r;
  logic                            started_r;

  // arbitration
  logic         [    MAX_DIES-1:0] die_open_r;
  logic         [DIE_CLIENT_W-1:0] die_owner_r    [MAX_DIES];
  logic         [ DIE_CLIENTS-1:0] continuing;
  logic         [ DIE_CLIENTS-1:0] locked;
  logic         [ DIE_CLIENTS-1:0] eligible;
  logic         [ DIE_CLIENTS-1:0] shared_grant;
  logic         [DIE_CLIENT_W-1:0] shared_index;
  logic         [ DIE_CLIENTS-1:0] grant;
  logic         [DIE_CLIENT_W-1:0] winner;
  die_beat_t                       beat;

  // status routing
  logic                            status_valid_r;
  die_status_t                     status_r;
  logic                            status_known;
  logic         [DIE_CLIENT_W-1:0] status_client;

  // statistics
  logic                            tally_valid_r;
  logic         [       DIE_W-1:0] tally_die_r;
  logic                            tally_first_r;
  logic                            tally_last_r;
  die_cmd_e                        tally_kind_r;
  slot_class_e                     tally_class_r;
  slot_source_e                    tally_source_r;
  die_cmd_e                        command_kind_r [MAX_DIES];
  slot_class_e                     command_class_r[MAX_DIES];
  logic         [STAT_SLOTS_W-1:0] handle_slots_r [MAX_DIES];
  logic         [STAT_SLOTS_W-1:0] pad_slots_r    [MAX_DIES];
  logic         [STAT_SLOTS_W-1:0] dram_slots_r   [MAX_DIES];
  logic         [STAT_SLOTS_W-1:0] handle_total;
  logic         [STAT_SLOTS_W-1:0] pad_total;
  logic         [STAT_SLOTS_W-1:0] dram_total;
  die_cmd_e                        last_kind;
  slot_class_e                     last_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the kind, unit, stream, block and slot source are counted
  die_header_t                     beat_header;
  die_slot_t                       beat_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_class_e                     beat_class;

  // read epoch
  logic                            epoch_r;
  logic         [READ_COUNT_W-1:0] reads_r        [       2];
  logic         [ END_COUNT_W-1:0] ends           [       2];

  // every die must have reported idle once before the first command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_seen_r <= '0;
      started_r   <= 1'b0;
    end else begin
      idle_seen_r <= idle_seen_r | i_die_idle;
      started_r   <= started_r || ((idle_seen_r | ABSENT_DIES) == '1);
    end
  end

  // A die is locked while another client is between the first and last beats of a command to it.
  // A client can have commands open on several dies at once.
  always_comb begin
    for (int client = 0; client < DIE_CLIENTS; client++) begin
      continuing[client] = die_open_r[i_cmd[client].die] &&
          die_owner_r[i_cmd[client].die] == DIE_CLIENT_W'(unsigned'(client));
      locked[client] = die_open_r[i_cmd[client].die] && !continuing[client];
      eligible[client] = i_rst_n && started_r && i_cmd_valid[client] &&
          i_die_ready[i_cmd[client].die] && !locked[client];
    end
  end

  // host reads first, then round robin
  dcf_rr_arb #(
      .N(DIE_CLIENTS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible & ~HOST_MASK),
      .i_advance(!eligible[HOST] && (shared_grant != '0)),
      .o_grant  (shared_grant),
      .o_index  (shared_index)
  );

  assign grant = eligible[HOST] ? HOST_MASK : shared_grant;
  assign winner = eligible[HOST] ? DIE_CLIENT_W'(HOST) : shared_index;
  assign o_cmd_ready = grant;
  assign beat = i_cmd[winner];

  assign o_die_valid = |grant;
  assign o_die_id = beat.die;
  assign o_die_first = beat.first;
  assign o_die_last = beat.last;
  assign o_die_beat = beat.data;

  // open commands per die
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      die_open_r <= '0;
    end else if (o_die_valid) begin
      die_open_r[beat.die] <= !beat.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_die_valid && beat.first) begin
      die_owner_r[beat.die] <= winner;
    end
  end

  assign o_die_open = die_open_r;

  // status routing by context unit
  // A status before the first command can only belong to a command from before reset, so it is
  // dropped as well as flagged.
  assign status_client = DIE_CLIENT_W'(status_r.ctx.unit);
  assign status_known = int'(status_r.ctx.unit) < DIE_CLIENTS && started_r;
  assign o_status_ready = i_rst_n &&
      (!status_valid_r || !status_known || i_status_ready[status_client]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_valid_r <= 1'b0;
    end else if (o_status_ready) begin
      status_valid_r <= i_status_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_status_ready) begin
      status_r <= i_status;
    end
  end

  always_comb begin
    o_status_valid = '0;
    o_status_valid[status_client] = status_valid_r && status_known;
  end

  assign o_status = status_r;

  assign o_dies_idle = started_r;

  // host reads outstanding per epoch
  // The front end reports a read from its lookup to its end, so a read that has looked up a
  // slot but not yet reached the die still holds its epoch.
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      ends[epoch] = '0;
      for (int port = 0; port < READ_ENDS; port++) begin
        ends[epoch] += END_COUNT_W'(i_read_end_valid[port] && i_read_end_epoch[port] == epoch[0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
      reads_r[0] <= '0;
      reads_r[1] <= '0;
    end else begin
      if (i_epoch_flip) begin
        epoch_r <= !epoch_r;
      end
      for (int epoch = 0; epoch < 2; epoch++) begin
        reads_r[epoch] <= reads_r[epoch] +
            READ_COUNT_W'(i_read_begin_valid && i_read_begin_epoch == epoch[0]) -
            READ_COUNT_W'(ends[epoch]);
      end
    end
  end

  assign o_epoch = epoch_r;
  assign o_epoch_drained = reads_r[!epoch_r] == '0;

  // statistics: beat kind and class, then a tally per die up to the last beat
  assign beat_header = die_header_t'(beat.data);
  assign beat_slot = die_slot_t'(beat.data);

  always_comb begin
    beat_class = CLASS_OTHER;
    if (beat_header.kind == DIE_PROGRAM) begin
      if (beat_header.ctx.unit == DIE_UNIT_ALLOC) begin
        beat_class = (stream_e'(beat_header.ctx.index[ALLOC_STREAM_LSB+:STREAM_W]) == STREAM_GC) ?
            CLASS_GC : CLASS_HOST;
      end else if (beat_header.ctx.unit == DIE_UNIT_CKPT &&
                   int'(beat_header.block) >= ROOT_SBS) begin
        beat_class = CLASS_CHECKPOINT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tally_valid_r <= 1'b0;
    end else begin
      tally_valid_r <= o_die_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tally_die_r    <= beat.die;
    tally_first_r  <= beat.first;
    tally_last_r   <= beat.last;
    tally_kind_r   <= beat_header.kind;
    tally_class_r  <= beat_class;
    tally_source_r <= beat_slot.source;
  end

  // A checkpoint program counts every slot in the DRAM tally, whatever its source.
  always_ff @(posedge i_clk) begin
    if (tally_valid_r) begin
      if (tally_first_r) begin
        command_kind_r[tally_die_r]  <= tally_kind_r;
        command_class_r[tally_die_r] <= tally_class_r;
        handle_slots_r[tally_die_r]  <= '0;
        pad_slots_r[tally_die_r]     <= '0;
        dram_slots_r[tally_die_r]    <= '0;
      end else begin
        handle_slots_r[tally_die_r] <= handle_total;
        pad_slots_r[tally_die_r]    <= pad_total;
        dram_slots_r[tally_die_r]   <= dram_total;
      end
    end
  end

  always_comb begin
    handle_total = handle_slots_r[tally_die_r];
    pad_total = pad_slots_r[tally_die_r];
    dram_total = dram_slots_r[tally_die_r];
    if (command_class_r[tally_die_r] == CLASS_CHECKPOINT) begin
      dram_total = dram_total + 1'b1;
    end else if (tally_source_r == SOURCE_HANDLE) begin
      handle_total = handle_total + 1'b1;
    end else if (tally_source_r == SOURCE_PAD) begin
      pad_total = pad_total + 1'b1;
    end else begin
      dram_total = dram_total + 1'b1;
    end
  end

  assign last_kind  = tally_first_r ? tally_kind_r : command_kind_r[tally_die_r];
  assign last_class = command_class_r[tally_die_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slots_data       <= '0;
      o_slots_relocation <= '0;
      o_slots_padding    <= '0;
      o_slots_summary    <= '0;
      o_slots_checkpoint <= '0;
      o_nand_read        <= 1'b0;
      o_nand_program     <= 1'b0;
      o_nand_erase       <= 1'b0;
    end else begin
      o_slots_data       <= '0;
      o_slots_relocation <= '0;
      o_slots_padding    <= '0;
      o_slots_summary    <= '0;
      o_slots_checkpoint <= '0;
      o_nand_read        <= tally_valid_r && tally_last_r && last_kind == DIE_READ;
      o_nand_program     <= tally_valid_r && tally_last_r && last_kind == DIE_PROGRAM;
      o_nand_erase       <= tally_valid_r && tally_last_r && last_kind == DIE_ERASE;
      if (tally_valid_r && tally_last_r && !tally_first_r) begin
        case (last_class)
          CLASS_HOST: begin
            o_slots_data    <= handle_total;
            o_slots_padding <= pad_total;
            o_slots_summary <= dram_total;
          end
          CLASS_GC: begin
            o_slots_relocation <= handle_total;
            o_slots_padding    <= pad_total;
            o_slots_summary    <= dram_total;
          end
          CLASS_CHECKPOINT: begin
            o_slots_checkpoint <= dram_total;
          end
          // roots and mount pads count as programs only
          CLASS_OTHER: begin
          end
          default: begin
          end
        endcase
      end
    end
  end

  // media errors at the status port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_program_fail  <= 1'b0;
      o_erase_fail    <= 1'b0;
      o_uncorrectable <= 1'b0;
    end else begin
      o_program_fail  <= i_status_valid && o_status_ready && i_status.result == DIE_PROGRAM_FAIL;
      o_erase_fail    <= i_status_valid && o_status_ready && i_status.result == DIE_ERASE_FAIL;
      o_uncorrectable <= i_status_valid && o_status_ready && i_status.result == DIE_UNCORRECTABLE;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
    end else if (o_die_valid) begin
      issued_r <= 1'b1;
    end
  end

  assert property (i_status_valid |-> issued_r)
  else $error("die status before any command since reset");

  assert property (o_die_valid |-> i_die_ready[o_die_id])
  else $error("beat sent to die %0d while it is not ready", o_die_id);

  assert property (o_die_valid |-> int'(o_die_id) < NUM_DIES)
  else $error("beat sent to die %0d beyond the geometry", o_die_id);

  assert property (o_die_valid && o_die_first |-> !die_open_r[o_die_id])
  else $error("command to die %0d interleaves another", o_die_id);

  assert property (o_die_valid && !o_die_first |-> die_open_r[o_die_id] && die_owner_r[o_die_id] == winner)
  else $error("beat to die %0d outside its command", o_die_id);

  assert property (o_die_valid |-> (idle_seen_r | ABSENT_DIES) == '1)
  else $error("command before every die was seen idle");

  assert property ($onehot0(o_status_valid))
  else $error("status routed to two clients");

  assert property (status_valid_r && started_r |-> $onehot(o_status_valid))
  else $error("status with context unit %0d has no client", status_r.ctx.unit);

  assert property (eligible[HOST] |-> grant == HOST_MASK)
  else $error("host read passed over");

  assert property (i_read_begin_valid |-> i_read_begin_epoch == epoch_r)
  else $error("host read begins in an epoch that is not current");

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
    assert property (int'(ends[epoch]) <= int'(reads_r[epoch]) +
                     int'(i_read_begin_valid && i_read_begin_epoch == epoch[0]))
    else $error("more host reads end than began in epoch %0d", epoch);

    assert property (reads_r[epoch] != '1)
    else $error("host read count of epoch %0d saturated", epoch);
  end

  assert property (i_epoch_flip |-> o_epoch_drained)
  else $error("read epoch flipped before the previous one drained");

  // A first beat that was not taken may be withdrawn or replaced, and later beats are held.
  for (genvar client = 0; client < DIE_CLIENTS; client++) begin : g_client
    assert property (i_cmd_valid[client] && !i_cmd[client].first && !o_cmd_ready[client] |=>
                     i_cmd_valid[client] && $stable(
        i_cmd[client]
    ))
    else $error("die client %0d changed a beat inside a command while stalled", client);

    assert property (i_cmd_valid[client] |-> i_cmd[client].first == !continuing[client])
    else $error("die client %0d broke its framing on die %0d", client, i_cmd[client].die);
  end

  assert property (o_status_valid != '0 && (o_status_valid & i_status_ready) == '0 |=> $stable(
      o_status
  ) && $stable(
      o_status_valid
  ))
  else $error("status changed while stalled");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_die_valid && o_cmd_ready == '0 && !o_status_ready)
  else $error("die port takes a transfer in reset");

  cover property (eligible[HOST] && shared_grant != '0);
  cover property (i_cmd_valid != '0 && !o_die_valid && started_r);
  cover property (o_die_valid && !o_die_first && |(i_cmd_valid & ~grant));
  cover property (i_epoch_flip && reads_r[epoch_r] != '0);
  cover property (i_read_end_valid == '1);

  assert property (tally_valid_r && !tally_first_r |-> command_kind_r[tally_die_r] == DIE_PROGRAM)
  else $error("slot beat on die %0d outside a program", tally_die_r);

  assert property (tally_valid_r && !tally_first_r && tally_last_r |->
                   int'(handle_total) + int'(pad_total) + int'(dram_total) <= DWL_SLOTS)
  else $error("program on die %0d with more slots than a die word line", tally_die_r);

  cover property (o_slots_data != '0 && o_slots_padding != '0);
`endif

endmodule
