module dcf_erase_gate
  import dcf_pkg::*;
#(
    parameter int NUM_SBS = MAX_SBS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_change_valid,
    input  sb_state_e                       i_previous_state,
    input  logic                            i_previous_protected,
    input  logic      [           SB_W-1:0] i_change_sb,
    input  sb_state_e                       i_change_state,
    input  logic                            i_change_protected,
    input  logic      [SB_GENERATION_W-1:0] i_change_generation,
    input  logic                            i_leave_result,
    input  logic                            i_leave_freed,
    input  logic      [          SEQ_W-1:0] i_seq_next,
    input  logic      [          SEQ_W-1:0] i_durable_seq,
    input  logic      [               31:0] i_timeout,
    output logic      [           SB_W-1:0] o_head_sb,
    input  logic                            i_head_held,
    output logic                            o_leave_valid,
    input  logic                            i_leave_ready,
    output logic      [           SB_W-1:0] o_leave_sb,
    output logic      [SB_GENERATION_W-1:0] o_leave_generation,
    output logic                            o_barrier_valid,
    input  logic                            i_barrier_ready,
    output logic      [          SEQ_W-1:0] o_barrier_target,
    input  logic                            i_barrier_done,
    output logic                            o_epoch_flip,
    input  logic                            i_epoch_drained,
    output logic      [             SB_W:0] o_gated_count,
    output logic                            o_queued,
    output logic                            o_busy
);

  localparam int ADDR_W = (NUM_SBS > 1) ? $clog2(NUM_SBS) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(NUM_SBS - 1);
  localparam logic [SB_W:0] CAPACITY = (SB_W + 1)'(NUM_SBS);
  localparam int TIME_W = 32;

  typedef struct packed {
    logic [SB_W-1:0]            sb;
    logic [SB_GENERATION_W-1:0] generation;
    logic [SEQ_W-1:0]           bound;
    logic [TIME_W-1:0]          stamp;
  } gate_entry_t;

  localparam int QUEUE_W = $bits(gate_entry_t);

  // queue
  logic                      queued_before;
  logic                      queued_after;
  logic                      push;
  logic                      pop;
  gate_entry_t               push_entry;
  logic        [ ADDR_W-1:0] head_addr_r;
  logic        [ ADDR_W-1:0] tail_addr_r;
  logic        [     SB_W:0] count_r;
  logic        [QUEUE_W-1:0] ram_rdata;
  logic        [ TIME_W-1:0] now_r;

  // head of the queue
  logic                      load;
  logic                      loading_r;
  logic                      head_valid_r;
  gate_entry_t               head_entry_r;
  logic                      durable_r;
  logic        [        1:0] held_age_r;
  logic                      unheld;
  logic        [ TIME_W-1:0] waited_r;
  logic        [ TIME_W-1:0] timeout;
  logic                      timed_out_r;
  logic                      leave_pending_r;
  logic        [  SEQ_W-1:0] durable_distance;

  // read epochs
  logic        [     SB_W:0] served_r;
  logic        [     SB_W:0] flipping_r;
  logic        [     SB_W:0] unflipped_r;
  logic                      flip_request;
  logic                      flip_r;
  logic                      flip_busy_r;
  logic                      flip_settled_r;
  logic                      drain;

  // barrier
  logic                      barrier_raise;
  logic                      barrier_valid_r;
  logic                      barrier_busy_r;
  logic        [  SEQ_W-1:0] barrier_target_r;

  // gated superblocks
  logic                      enter;
  logic                      leave;
  logic        [     SB_W:0] gated_r;

  // A superblock is queued when it becomes gated and unprotected, either at its entry or at the
  // unprotect of a gated one. A protected one is not queued, so it never holds up the others.
  assign queued_before = i_previous_state == SB_GATED && !i_previous_protected;
  assign queued_after = i_change_state == SB_GATED && !i_change_protected;
  assign push = i_change_valid && queued_after && !queued_before && !i_clear;
  assign pop = i_leave_result && leave_pending_r;

  assign push_entry.sb = i_change_sb;
  assign push_entry.generation = i_change_generation;
  assign push_entry.bound = i_seq_next;
  assign push_entry.stamp = now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_addr_r <= '0;
      tail_addr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        tail_addr_r <= (tail_addr_r == LAST_ADDR) ? '0 : tail_addr_r + 1'b1;
      end
      if (pop) begin
        head_addr_r <= (head_addr_r == LAST_ADDR) ? '0 : head_addr_r + 1'b1;
      end
      count_r <= count_r + (SB_W + 1)'(push) - (SB_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  dcf_ram_1r1w #(
      .DEPTH(NUM_SBS),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (load),
      .i_raddr(head_addr_r),
      .o_rdata(ram_rdata),
      .i_we   (push),
      .i_waddr(tail_addr_r),
      .i_wdata(push_entry)
  );

  // head load
  assign load = i_rst_n && !i_clear && !head_valid_r && !loading_r && !leave_pending_r &&
      count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loading_r    <= 1'b0;
      head_valid_r <= 1'b0;
    end else begin
      loading_r <= load;
      if (loading_r) begin
        head_valid_r <= 1'b1;
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (loading_r) begin
      head_entry_r <= gate_entry_t'(ram_rdata);
    end
  end

  // a register value of zero is outside the firmware limits and acts as one
  assign timeout = (i_timeout == '0) ? TIME_W'(1) : i_timeout;

  // durability and wait time of the head, one subtraction per stage
  assign durable_distance = i_durable_seq - head_entry_r.bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || loading_r) begin
      durable_r   <= 1'b0;
      waited_r    <= '0;
      timed_out_r <= 1'b0;
    end else if (head_valid_r) begin
      durable_r   <= !durable_distance[SEQ_W-1];
      waited_r    <= now_r - head_entry_r.stamp;
      timed_out_r <= timed_out_r || waited_r > timeout;
    end
  end

  // holding-table check of the head
  // The answer comes from a register of the holding table, so the first two answers after a
  // load may name the previous head and are not used.
  assign o_head_sb = head_entry_r.sb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || loading_r) begin
      held_age_r <= '0;
    end else if (head_valid_r && held_age_r != 2'd2) begin
      held_age_r <= held_age_r + 1'b1;
    end
  end

  assign unheld = held_age_r == 2'd2 && !i_head_held;

  // leave through the tracker's operation issue
  assign o_leave_valid = i_rst_n && head_valid_r && !leave_pending_r && durable_r && unheld &&
      served_r != '0;
  assign o_leave_sb = head_entry_r.sb;
  assign o_leave_generation = head_entry_r.generation;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      leave_pending_r <= 1'b0;
    end else if (o_leave_valid && i_leave_ready) begin
      leave_pending_r <= 1'b1;
    end else if (pop) begin
      leave_pending_r <= 1'b0;
    end
  end

  // The queue splits into three runs from the head: served by a drained flip, waiting for the
  // flip in progress, and queued since the last flip. Only the first run can leave, so every
  // pop comes out of it.
  assign flip_request = unflipped_r != '0 && !flip_r && !flip_busy_r && i_epoch_drained;

  // i_epoch_drained is taken from the second cycle after a flip, so one register stage on the
  // way from the die port is tolerated
  assign drain = flip_busy_r && flip_settled_r && i_epoch_drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      served_r    <= '0;
      flipping_r  <= '0;
      unflipped_r <= '0;
    end else begin
      served_r <= served_r - (SB_W + 1)'(pop) + (drain ? flipping_r : '0);
      if (flip_r) begin
        flipping_r <= unflipped_r;
      end else if (drain) begin
        flipping_r <= '0;
      end
      unflipped_r <= (flip_r ? '0 : unflipped_r) + (SB_W + 1)'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_r         <= 1'b0;
      flip_busy_r    <= 1'b0;
      flip_settled_r <= 1'b0;
    end else begin
      flip_r <= flip_request && !i_clear;
      flip_settled_r <= flip_busy_r && !drain;
      if (flip_r) begin
        flip_busy_r <= 1'b1;
      end else if (drain) begin
        flip_busy_r <= 1'b0;
      end
    end
  end

  assign o_epoch_flip = flip_r && i_rst_n;

  // durability barrier, one at a time
  assign barrier_raise = head_valid_r && timed_out_r && !durable_r && !barrier_valid_r &&
      !barrier_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      barrier_valid_r <= 1'b0;
      barrier_busy_r  <= 1'b0;
    end else begin
      if (barrier_raise) begin
        barrier_valid_r <= 1'b1;
      end else if (i_barrier_ready) begin
        barrier_valid_r <= 1'b0;
      end
      if (barrier_valid_r && i_barrier_ready) begin
        barrier_busy_r <= 1'b1;
      end else if (i_barrier_done) begin
        barrier_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (barrier_raise) begin
      barrier_target_r <= head_entry_r.bound;
    end
  end

  assign o_barrier_valid = barrier_valid_r && i_rst_n;
  assign o_barrier_target = barrier_target_r;

  // superblocks in state GATED
  assign enter = i_change_valid && i_change_state == SB_GATED && i_previous_state != SB_GATED;
  assign leave = i_change_valid && i_change_state != SB_GATED && i_previous_state == SB_GATED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gated_r <= '0;
    end else begin
      gated_r <= gated_r + (SB_W + 1)'(enter) - (SB_W + 1)'(leave);
    end
  end

  assign o_gated_count = gated_r;
  assign o_queued = count_r != '0;
  assign o_busy = leave_pending_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  function automatic logic reached(input logic [SEQ_W-1:0] durable, input logic [SEQ_W-1:0] bound);
    logic [SEQ_W-1:0] distance;
    distance = durable - bound;
    return !distance[SEQ_W-1];
  endfunction

  assert property (push |-> count_r != CAPACITY || pop)
  else $error("erase gate queue overflow");

  assert property (pop |-> count_r != '0 && served_r != '0)
  else $error("erase gate pop outside the served run");

  assert property (served_r + flipping_r + unflipped_r == count_r)
  else $error("erase gate runs out of step with the queue");

  assert property (i_leave_result |-> leave_pending_r && i_change_valid)
  else $error("leave result with no leave in flight");

  assert property (i_leave_result |-> i_change_sb == head_entry_r.sb)
  else $error("leave result for a superblock that is not the head");

  assert property (o_leave_valid |-> reached(i_durable_seq, head_entry_r.bound))
  else $error("leave asked before the bound of superblock %0d is durable", o_leave_sb);

  assert property (i_leave_freed |-> i_leave_result && i_previous_state == SB_GATED &&
                   !i_previous_protected && i_change_state == SB_FREE &&
                   reached(
      i_durable_seq, head_entry_r.bound
  ))
  else $error("superblock %0d freed outside the gate rules", i_change_sb);

  assert property (o_epoch_flip |-> !flip_busy_r && unflipped_r != '0)
  else $error("read epoch flipped with a flip outstanding or nothing queued since the last");

  assert property (o_barrier_valid && !i_barrier_ready |=> o_barrier_valid && $stable(
      o_barrier_target
  ))
  else $error("gate barrier changed while waiting");

  assert property (i_barrier_done |-> barrier_busy_r)
  else $error("gate barrier done with none outstanding");

  assert property (leave |-> gated_r != '0)
  else $error("gated count underflow");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_leave_valid && !o_barrier_valid && !o_epoch_flip)
  else $error("erase gate request during reset");

  cover property (flip_r && unflipped_r[SB_W:1] != '0);
  cover property (barrier_raise && head_valid_r);
  cover property (i_leave_result && !i_leave_freed);
  cover property (push && i_previous_state == SB_GATED);
`endif

endmodule
