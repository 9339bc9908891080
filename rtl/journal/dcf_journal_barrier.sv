module dcf_journal_barrier
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic     [BARRIERS-1:0]               i_valid,
    output logic     [BARRIERS-1:0]               o_ready,
    input  logic     [BARRIERS-1:0][   SEQ_W-1:0] i_target,
    output logic     [BARRIERS-1:0]               o_done,
    input  logic     [   SEQ_W-1:0]               i_durable_seq,
    input  logic     [ STREAMS-1:0]               i_current_filling,
    input  logic     [ STREAMS-1:0]               i_current_pending,
    input  logic     [ STREAMS-1:0][BUFFER_W-1:0] i_current_buffer,
    input  logic     [ STREAMS-1:0][   SEQ_W-1:0] i_current_oldest,
    input  logic                                  i_hold_valid,
    input  logic     [   SEQ_W-1:0]               i_hold_target,
    input  logic                                  i_again_valid,
    input  logic     [   SEQ_W-1:0]               i_again_seq,
    output logic                                  o_pad_valid,
    input  logic                                  i_pad_ready,
    output dwl_ref_t                              o_pad,
    output logic                                  o_pad_mark_valid,
    output logic     [BUFFER_W-1:0]               o_pad_mark_buffer,
    output logic                                  o_busy
);

  logic     [BARRIERS-1:0]                      waiting;
  logic     [BARRIERS-1:0][$clog2(DEPTH+1)-1:0] target_count;
  logic     [BARRIERS-1:0]                      holding;
  logic     [BARRIERS-1:0][          SEQ_W-1:0] head;
  logic     [BARRIERS-1:0]                      reached;
  logic     [BARRIERS-1:0][          SEQ_W-1:0] newest_r;
  logic     [BARRIERS-1:0]                      done_r;
  logic     [ STREAMS-1:0]                      need;
  logic     [ STREAMS-1:0]                      need_r;
  logic     [ STREAMS-1:0][       BUFFER_W-1:0] need_buffer_r;
  logic     [ STREAMS-1:0]                      raise;
  logic                                         pad_valid_r;
  logic     [BUFFER_W-1:0]                      pad_buffer_r;
  dwl_ref_t                                     pad_r;

  // targets in order per requester
  for (genvar requester = 0; requester < BARRIERS; requester++) begin : g_requester
    dcf_fifo #(
        .WIDTH(SEQ_W),
        .DEPTH(DEPTH)
    ) u_targets (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid[requester]),
        .o_ready(o_ready[requester]),
        .i_data (i_target[requester]),
        .o_valid(waiting[requester]),
        .i_ready(reached[requester]),
        .o_data (head[requester]),
        .o_count(target_count[requester])
    );

    assign holding[requester] = target_count[requester] != '0;
    assign reached[requester] = waiting[requester] && !seq_older(i_durable_seq, head[requester]);

    // newest waiting target, as gate barriers need not arrive in sequence order
    always_ff @(posedge i_clk) begin
      if (i_valid[requester] && o_ready[requester] && (!waiting[requester] || seq_older(
              newest_r[requester], i_target[requester]
          ))) begin
        newest_r[requester] <= i_target[requester];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= reached;
    end
  end

  assign o_done = i_rst_n ? done_r : '0;

  // A filling die word line is padded when it holds a record older than a waiting target. While a
  // read-back runs, the durable sequence stays at or below its hold, so a die word line whose records
  // are all at or after the hold's sequence is left to fill instead of being padded for each burst.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      need[stream] = i_hold_valid && seq_older(i_current_oldest[stream], i_hold_target);
      for (int requester = 0; requester < BARRIERS; requester++) begin
        if (waiting[requester] && seq_older(i_current_oldest[stream], newest_r[requester])) begin
          need[stream] = 1'b1;
        end
      end
      need[stream] = need[stream] && i_current_filling[stream] && i_current_pending[stream] &&
          !(i_again_valid && !seq_older(i_current_oldest[stream], i_again_seq));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_r <= '0;
    end else begin
      need_r <= need;
    end
    need_buffer_r <= i_current_buffer;
  end

  // the request is raised only while that buffer is still the filling one
  always_comb begin
    raise = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (need_r[stream] && i_current_filling[stream] && i_current_pending[stream] &&
          i_current_buffer[stream] == need_buffer_r[stream]) begin
        raise = '0;
        raise[stream] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_valid_r <= 1'b0;
    end else if (pad_valid_r) begin
      pad_valid_r <= !i_pad_ready;
    end else begin
      pad_valid_r <= raise != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!pad_valid_r) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (raise[stream]) begin
          pad_r.stream <= stream_e'(stream);
          pad_r.die <= buffer_die(i_current_buffer[stream]);
          pad_buffer_r <= i_current_buffer[stream];
        end
      end
    end
  end

  assign o_pad_valid = pad_valid_r && i_rst_n;
  assign o_pad = pad_r;
  assign o_pad_mark_valid = o_pad_valid && i_pad_ready;
  assign o_pad_mark_buffer = pad_buffer_r;
  assign o_busy = holding != '0 || pad_valid_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_pad_valid && !i_pad_ready |=> o_pad_valid && $stable(o_pad))
  else $error("pad request changed while waiting");

  assert property ($onehot0(raise))
  else $error("two pad requests at once");

  for (genvar requester = 0; requester < BARRIERS; requester++) begin : g_check
    assert property (i_valid[requester] && !o_ready[requester] |=> i_valid[requester] && $stable(
        i_target[requester]
    ))
    else $error("barrier request changed while waiting");
  end
`endif

endmodule
