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

  localparam int ADDR_W = $clog2(NOSLOT_ENTRIES);

  logic        [        ADDR_W-1:0] write_addr_r;
  logic        [        ADDR_W-1:0] read_addr_r;
  logic        [NOSLOT_COUNT_W-1:0] count_r;
  logic        [NOSLOT_COUNT_W-1:0] stored_r;
  logic                             head_valid_r;
  map_record_t                      head_r;
  logic                             fetch_r;
  logic        [      RECORD_W-1:0] ram_data;
  logic                             visible;
  logic                             head_free;
  logic                             fetch;
  logic                             bypass;
  logic                             store;
  logic                             pop;
  logic                             pop_poison;
  logic        [NOSLOT_COUNT_W-1:0] trim_credit_r;
  logic        [NOSLOT_COUNT_W-1:0] poison_credit_r;

  // head register in front of the RAM
  assign visible = fetch_r || head_valid_r;
  assign o_head_valid = visible && i_rst_n;
  assign o_head = fetch_r ? map_record_t'(ram_data) : head_r;
  assign pop = o_head_valid && i_pop;
  assign head_free = !visible || pop;

  // A push goes straight to the head when nothing waits in the RAM, so a nonempty queue always
  // shows its oldest record at the head.
  assign fetch = head_free && stored_r != '0;
  assign bypass = i_push_valid && head_free && stored_r == '0;
  assign store = i_push_valid && !bypass;

  dcf_ram_1r1w #(
      .DEPTH(NOSLOT_ENTRIES),
      .WIDTH(RECORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (fetch),
      .i_raddr(read_addr_r),
      .o_rdata(ram_data),
      .i_we   (store),
      .i_waddr(write_addr_r),
      .i_wdata(i_push)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r <= '0;
      read_addr_r <= '0;
      count_r <= '0;
      stored_r <= '0;
      head_valid_r <= 1'b0;
      fetch_r <= 1'b0;
    end else begin
      write_addr_r <= write_addr_r + ADDR_W'(store);
      read_addr_r <= read_addr_r + ADDR_W'(fetch);
      count_r <= count_r + NOSLOT_COUNT_W'(i_push_valid) - NOSLOT_COUNT_W'(pop);
      stored_r <= stored_r + NOSLOT_COUNT_W'(store) - NOSLOT_COUNT_W'(fetch);
      head_valid_r <= head_free ? bypass : 1'b1;
      fetch_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r && !pop) begin
      head_r <= map_record_t'(ram_data);
    end else if (bypass) begin
      head_r <= i_push;
    end
  end

  assign o_empty = count_r == '0;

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

  assert property (i_push_valid |-> int'(count_r) < NOSLOT_ENTRIES)
  else $error("side queue overflow");

  assert property (i_push_valid |-> !i_push.control && (i_push.desired == ENTRY_UNMAPPED ||
                                                         i_push.desired.poison))
  else $error("record that sets a slot in the side queue");

  assert property (count_r != '0 |-> visible)
  else $error("side queue hides its oldest record");

  assert property (int'(count_r) == int'(stored_r) + int'(visible))
  else $error("side queue count out of step");

  assert property (!(fetch_r && head_valid_r))
  else $error("side queue read into a full head");

  assert property (i_pop |-> o_head_valid)
  else $error("side queue popped while empty");

  // oldest first, by sequence
  assert property (visible && $past(visible) && !$past(pop) |-> $stable(o_head))
  else $error("side queue head changed while waiting");

  assert property (pop && int'(count_r) > 1 |=> visible && seq_older($past(o_head.seq), o_head.seq))
  else $error("side queue out of sequence order");
`endif

endmodule
