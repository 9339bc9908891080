module dcf_sb_state
  import dcf_pkg::*;
#(
    parameter int NUM_SBS = MAX_SBS
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    output logic                             o_ready,
    input  logic                             i_op_valid,
    input  sb_op_t                           i_op,
    input  logic                             i_op_leave,
    input  logic       [SB_GENERATION_W-1:0] i_op_generation,
    output logic                             o_result_valid,
    output sb_op_t                           o_result_op,
    output sb_info_t                         o_result_previous,
    output sb_report_t                       o_result,
    output logic                             o_result_leave
);

  localparam int ADDR_W = (NUM_SBS > 1) ? $clog2(NUM_SBS) : 1;
  localparam int INFO_W = $bits(sb_info_t);
  localparam logic [ADDR_W-1:0] LAST_SB = ADDR_W'(NUM_SBS - 1);

  logic                           lookup_valid_r;
  sb_op_t                         lookup_op_r;
  logic                           lookup_leave_r;
  logic     [SB_GENERATION_W-1:0] lookup_generation_r;
  logic                           write_valid_r;
  sb_op_t                         write_op_r;
  logic                           write_leave_r;
  sb_info_t                       write_info_r;
  sb_info_t                       write_previous_r;
  logic                           written_valid_r;
  logic     [           SB_W-1:0] written_sb_r;
  sb_info_t                       written_info_r;
  logic     [         INFO_W-1:0] ram_rdata;
  sb_info_t                       current;
  sb_info_t                       updated;
  logic     [        COUNT_W-1:0] delta_wide;
  logic                           clearing_r;
  logic     [         ADDR_W-1:0] clear_sb_r;
  logic                           leave_allowed;
  logic                           state_allowed;
  logic                           ram_we;
  logic     [         ADDR_W-1:0] ram_waddr;
  sb_info_t                       ram_wdata;

  // Every record is written with zeros after reset, one a cycle, and no operation is taken until
  // then, so no record read after a reset is left over from before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b1;
      clear_sb_r <= '0;
    end else if (clearing_r) begin
      clearing_r <= clear_sb_r != LAST_SB;
      clear_sb_r <= clear_sb_r + 1'b1;
    end
  end

  assign o_ready = !clearing_r && i_rst_n;
  assign ram_we = clearing_r || write_valid_r;
  assign ram_waddr = clearing_r ? clear_sb_r : ADDR_W'(write_op_r.sb);
  assign ram_wdata = clearing_r ? '0 : write_info_r;

  dcf_ram_1r1w #(
      .DEPTH(NUM_SBS),
      .WIDTH(INFO_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_op_valid),
      .i_raddr(ADDR_W'(i_op.sb)),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // The RAM read misses the write of the op one stage ahead and the write of the cycle the
  // read was issued in, so both are forwarded, the newer first.
  always_comb begin
    current = sb_info_t'(ram_rdata);
    if (written_valid_r && written_sb_r == lookup_op_r.sb) begin
      current = written_info_r;
    end
    if (write_valid_r && write_op_r.sb == lookup_op_r.sb) begin
      current = write_info_r;
    end
  end

  // apply the operation
  assign delta_wide = unsigned'(COUNT_W'(lookup_op_r.delta));

  // A gated superblock leaves only by the gate's own operation, and no state update puts a
  // superblock in the free pool. GATED is taken only by a superblock that holds data.
  assign leave_allowed = current.state == SB_GATED && !current.is_protected &&
      current.generation == lookup_generation_r;
  assign state_allowed = current.state != SB_GATED && lookup_op_r.state != SB_FREE &&
      (lookup_op_r.state != SB_GATED ||
       current.state inside {SB_CLOSED, SB_COLLECTING, SB_CHECKPOINT});

  always_comb begin
    updated = current;
    unique case (lookup_op_r.kind)
      SB_OP_READ: begin
      end
      SB_OP_COUNT: begin
        updated.count = current.count + delta_wide;
        // A victim that GC empties stays COLLECTING until the engine's own GATED at the end of
        // its walk, because the walk's reads and clears may still be in flight.
        if (updated.count == '0 && current.state == SB_CLOSED) begin
          updated.state = SB_GATED;
        end
      end
      SB_OP_STATE: begin
        if (lookup_leave_r) begin
          if (leave_allowed) begin
            updated.state = SB_FREE;
          end
        end else if (state_allowed) begin
          updated.state = lookup_op_r.state;
        end
      end
      SB_OP_CLOSE: begin
        updated.state = (current.count == '0) ? SB_GATED : SB_CLOSED;
        updated.close_epoch = lookup_op_r.epoch;
      end
      SB_OP_PROTECT: begin
        updated.is_protected = 1'b1;
      end
      SB_OP_UNPROTECT: begin
        updated.is_protected = 1'b0;
      end
      // a checkpoint superblock opens unprotected
      SB_OP_OPEN: begin
        updated.state = lookup_op_r.state;
        updated.is_protected = lookup_op_r.state == SB_OPEN;
        updated.generation = current.generation + 1'b1;
      end
      SB_OP_FORMAT: begin
        updated = '0;
        updated.state = lookup_op_r.state;
        updated.count = lookup_op_r.count;
      end
    endcase
  end

  // pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r  <= 1'b0;
      write_valid_r   <= 1'b0;
      written_valid_r <= 1'b0;
    end else begin
      lookup_valid_r  <= i_op_valid;
      write_valid_r   <= lookup_valid_r;
      written_valid_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_op_r         <= i_op;
    lookup_leave_r      <= i_op_leave;
    lookup_generation_r <= i_op_generation;
    write_op_r          <= lookup_op_r;
    write_leave_r       <= lookup_leave_r;
    write_info_r        <= updated;
    write_previous_r    <= current;
    written_sb_r        <= write_op_r.sb;
    written_info_r      <= write_info_r;
  end

  assign o_result_valid = write_valid_r;
  assign o_result_op = write_op_r;
  assign o_result_previous = write_previous_r;
  assign o_result.sb = write_op_r.sb;
  assign o_result.info = write_info_r;
  assign o_result_leave = write_valid_r && write_leave_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_op_valid |-> !$isunknown(i_op.kind) && int'(i_op.sb) < NUM_SBS)
  else $error("superblock operation with a bad superblock number");

  assert property (i_op_valid |-> o_ready)
  else $error("superblock operation during the clear");

  assert property (clearing_r |-> !write_valid_r)
  else $error("state write during the clear");

  assert property (lookup_valid_r && lookup_op_r.kind == SB_OP_COUNT && !$isunknown(
      current.count
  ) |-> (lookup_op_r.delta < 0) ? current.count >= unsigned'(COUNT_W'(-lookup_op_r.delta)) :
      updated.count >= current.count)
  else $error("valid count of superblock %0d would wrap", lookup_op_r.sb);

  assert property (i_op_valid && i_op.kind == SB_OP_OPEN |-> i_op.state inside {SB_OPEN, SB_CHECKPOINT})
  else $error("open into a state other than OPEN or CHECKPOINT");

  assert property (i_op_valid && i_op_leave |-> i_op.kind == SB_OP_STATE && i_op.state == SB_FREE)
  else $error("gate leave that is not a state change to FREE");

  cover property (lookup_valid_r && write_valid_r && write_op_r.sb == lookup_op_r.sb);
  cover property (lookup_valid_r && lookup_op_r.kind == SB_OP_COUNT && updated.count == '0 &&
                  current.state == SB_COLLECTING);
  cover property (lookup_valid_r && lookup_leave_r && !leave_allowed);
  cover property (lookup_valid_r && written_valid_r && written_sb_r == lookup_op_r.sb);
  cover property (i_op_valid && $past(clearing_r));
`endif

endmodule
