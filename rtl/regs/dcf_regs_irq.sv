module dcf_regs_irq
  import dcf_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  irq_events_t                           i_events,
    input  logic        [$bits(irq_events_t)-1:0] i_clear,
    input  logic        [$bits(irq_events_t)-1:0] i_set,
    input  logic                                  i_enable_write,
    input  logic        [$bits(irq_events_t)-1:0] i_enable_value,
    output logic        [$bits(irq_events_t)-1:0] o_status,
    output logic        [$bits(irq_events_t)-1:0] o_enable,
    output logic                                  o_irq
);

  localparam int INT_W = $bits(irq_events_t);

  logic [INT_W-1:0] events_r;
  logic [INT_W-1:0] status_nxt;
  logic [INT_W-1:0] status_r;
  logic [INT_W-1:0] enable_r;
  logic             irq_r;

  // an event wins over a clear in the same cycle
  assign status_nxt = (status_r & ~i_clear) | i_set | events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      status_r <= '0;
      enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      events_r <= i_events;
      status_r <= status_nxt;
      if (i_enable_write) begin
        enable_r <= i_enable_value;
      end
      irq_r <= |(status_nxt & (i_enable_write ? i_enable_value : enable_r));
    end
  end

  assign o_status = status_r;
  assign o_enable = enable_r;
  assign o_irq = irq_r && i_rst_n;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_irq == |(o_status & o_enable))
  else $error("o_irq does not follow the enabled status bits");

  assert property ($past(i_rst_n) |-> (o_status & $past(events_r)) == $past(events_r))
  else $error("an event did not set its status bit");

  assert property ($past(i_rst_n) |-> (o_status & $past(i_clear & ~i_set & ~events_r)) == '0)
  else $error("a cleared status bit stayed set");

  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |-> !o_irq)
  else $error("o_irq high in reset");
`endif

endmodule
