module dcf_journal_noslot
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_push_valid,
    input  map_record_t                      i_push,
    output logic                             o_head_valid,
    output map_record_t                      o_head,
    input  logic                             i_pop,
    output logic                             o_empty,
    output logic        [NOSLOT_COUNT_W-1:0] o_trim_credit,
    input  logic        [ NOSLOT_TAKE_W-1:0] i_trim_take,
    input  logic                             i_trim_return,
    output logic        [NOSLOT_COUNT_W-1:0] o_poison_credit,
    input  logic                             i_poison_take,
    input  logic                             i_poison_return
);

  logic                      push_ready;
  logic [NOSLOT_COUNT_W-1:0] count;
  logic [      RECORD_W-1:0] head_bits;
  logic                      pop;
  logic                      pop_poison;
  logic [NOSLOT_COUNT_W-1:0] trim_credit_r;
  logic [NOSLOT_COUNT_W-1:0] poison_credit_r;

  // Pushes take no ready, because the credits keep the queue from overflowing.
  dcf_ram_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(NOSLOT_ENTRIES)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push_valid),
      .o_ready(push_ready),
      .i_data (i_push),
      .o_valid(o_head_valid),
      .i_ready(i_pop),
      .o_data (head_bits),
      .o_count(count)
  );

  assign o_head = map_record_t'(head_bits);
  assign pop = o_head_valid && i_pop;

  assign o_empty = count == '0;

  // credits by pool, a poison record gives its entry back to the poison pool
  assign pop_poison = o_head.desired.poison;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_credit_r   <= NOSLOT_COUNT_W'(NOSLOT_TRIM_CREDITS);
      poison_credit_r <= NOSLOT_COUNT_W'(NOSLOT_POISON_CREDITS);
    end else begin
      trim_credit_r <= trim_credit_r - NOSLOT_COUNT_W'(i_trim_take) +
          NOSLOT_COUNT_W'(i_trim_return) + NOSLOT_COUNT_W'(pop && !pop_poison);
      poison_credit_r <= poison_credit_r - NOSLOT_COUNT_W'(i_poison_take) +
          NOSLOT_COUNT_W'(i_poison_return) + NOSLOT_COUNT_W'(pop && pop_poison);
    end
  end

  assign o_trim_credit   = i_rst_n ? trim_credit_r : '0;
  assign o_poison_credit = i_rst_n ? poison_credit_r : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // queued records by pool, for the overflow checks
  int trims_r;
  int poisons_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trims_r   <= 0;
      poisons_r <= 0;
    end else begin
      trims_r <= trims_r + int'(i_push_valid && !i_push.desired.poison) - int'(pop && !pop_poison);
      poisons_r <= poisons_r + int'(i_push_valid && i_push.desired.poison) -
          int'(pop && pop_poison);
    end
  end

  assert property (int'(i_trim_take) <= int'(trim_credit_r))
  else $error("trim credits overdrawn");

  assert property (i_poison_take |-> poison_credit_r != '0)
  else $error("poison credits overdrawn");

  assert property (trims_r + int'(trim_credit_r) <= NOSLOT_TRIM_CREDITS)
  else $error("trim pool holds more than its share");

  assert property (poisons_r + int'(poison_credit_r) <= NOSLOT_POISON_CREDITS)
  else $error("poison pool holds more than its share");

  assert property (i_push_valid |-> push_ready)
  else $error("side queue overflow");

  assert property (i_push_valid |-> !i_push.control && (i_push.desired == ENTRY_UNMAPPED ||
                                                         i_push.desired.poison))
  else $error("record that sets a slot in the side queue");

  assert property (i_pop |-> o_head_valid)
  else $error("side queue popped while empty");

  // oldest first, by sequence
  assert property (pop && int'(count) > 1 |=> o_head_valid && seq_older(
      $past(o_head.seq), o_head.seq
  ))
  else $error("side queue out of sequence order");
`endif

endmodule
