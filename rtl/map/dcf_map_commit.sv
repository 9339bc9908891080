module dcf_map_commit
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // commit needs the result fields only
    input  back_t                   i_c,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_stall,
    output logic                    o_return,
    output logic                    o_resp_valid,
    output map_resp_t               o_resp,
    output logic                    o_record_valid,
    input  logic                    i_record_ready,
    output map_record_t             o_record,
    output logic                    o_valid_op_valid,
    input  logic                    i_valid_op_ready,
    output valid_op_t               o_valid_op,
    output logic        [SEQ_W-1:0] o_seq_next,
    input  logic                    i_seq_load,
    input  logic        [SEQ_W-1:0] i_seq_start
);

  logic                  returns;
  logic                  change;
  logic                  record_sent_r;
  logic                  valid_op_sent_r;
  logic                  record_done;
  logic                  valid_op_needed;
  logic                  valid_op_done;
  logic      [SEQ_W-1:0] seq_r;
  logic                  resp_valid_r;
  map_resp_t             resp_r;

  // the result, record and valid-tracker operation of one entry
  assign returns = i_c.valid && (i_c.path == PATH_HIT || i_c.path == PATH_REPLAY) && i_rst_n;
  assign change = returns && i_c.changed;

  assign o_record_valid = change && !record_sent_r;
  assign o_record.seq = seq_r;
  assign o_record.control = 1'b0;
  assign o_record.lba = i_c.op.lba;
  assign o_record.previous = i_c.previous;
  assign o_record.desired = i_c.entry;

  // a change between two unmapped entries (a trim of a poisoned entry) has no bit to move
  assign o_valid_op_valid = change && valid_op_needed && !valid_op_sent_r;
  assign o_valid_op.clear = mapped(i_c.previous);
  assign o_valid_op.clear_ppa = i_c.previous.ppa;
  assign o_valid_op.set = mapped(i_c.entry);
  assign o_valid_op.set_ppa = i_c.entry.ppa;

  assign record_done = record_sent_r || i_record_ready;
  assign valid_op_needed = mapped(i_c.previous) || mapped(i_c.entry);
  assign valid_op_done = valid_op_sent_r || i_valid_op_ready || !valid_op_needed;
  assign o_stall = change && !(record_done && valid_op_done);
  assign o_return = returns && !o_stall;

  // a channel that has taken its beat waits for the other
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_sent_r   <= 1'b0;
      valid_op_sent_r <= 1'b0;
    end else if (o_stall) begin
      record_sent_r   <= record_done;
      valid_op_sent_r <= valid_op_done;
    end else begin
      record_sent_r   <= 1'b0;
      valid_op_sent_r <= 1'b0;
    end
  end

  // sequence numbers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (i_seq_load) begin
      seq_r <= i_seq_start;
    end else if (change && !o_stall) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  assign o_seq_next = seq_r;

  // results leave one cycle after commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= o_return;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_return) begin
      resp_r.client <= i_c.op.client;
      resp_r.id <= i_c.op.id;
      resp_r.changed <= i_c.changed;
      resp_r.seq <= seq_r;
      resp_r.previous <= i_c.previous;
    end
  end

  assign o_resp_valid = resp_valid_r && i_rst_n;
  assign o_resp = resp_r;

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] last_seq_r;
  logic             any_record_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_record_r <= 1'b0;
      last_seq_r   <= '0;
    end else if (i_seq_load) begin
      any_record_r <= 1'b0;
    end else if (change && !o_stall) begin
      any_record_r <= 1'b1;
      last_seq_r   <= seq_r;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (change && !o_stall && any_record_r && !i_seq_load |-> seq_r == last_seq_r + 1'b1)
  else $error("sequence numbers not dense");

  assert property (change && !o_stall |=> i_seq_load || $past(
      i_seq_load
  ) || o_seq_next == $past(
      seq_r
  ) + 1'b1)
  else $error("sequence number not taken by exactly one change");

  assert property (o_record_valid && !i_record_ready |=> o_record_valid && $stable(o_record))
  else $error("journal record changed before it was taken");

  assert property (o_valid_op_valid && !i_valid_op_ready |=> o_valid_op_valid && $stable(
      o_valid_op
  ))
  else $error("valid-tracker operation changed before it was taken");

  assert property (o_stall |-> change)
  else $error("commit stalled with nothing to send");

  assert property (i_seq_load |-> !i_c.valid)
  else $error("sequence start loaded with an operation at commit");

  // compare-and-swap commit
  assert property (returns && i_c.op.kind == MAP_CAS |->
                   i_c.changed == (i_c.previous == i_c.op.expected))
  else $error("compare-and-swap result differs from its compare");

  assert property (returns && i_c.op.kind == MAP_CAS && i_c.write_data && !i_c.changed |->
                   i_c.entry == i_c.previous)
  else $error("failed compare-and-swap wrote a new value");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_record_valid && !o_valid_op_valid)
  else $error("record offered during reset");
`endif

endmodule
