module dcf_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_r;
  logic [PTR_WIDTH-1:0] write_ptr_nxt;
  logic [PTR_WIDTH-1:0] read_ptr_r;
  logic [PTR_WIDTH-1:0] read_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic not_full_r;
  logic not_empty_r;
  logic push;
  logic pop;

  // handshakes
  assign o_ready = not_full_r && i_rst_n;
  assign o_valid = not_empty_r && i_rst_n;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // pointers and count
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    count_nxt = count_r;

    if (push) begin
      write_ptr_nxt = (write_ptr_r == LAST_PTR) ? '0 : write_ptr_r + 1'b1;
    end

    if (pop) begin
      read_ptr_nxt = (read_ptr_r == LAST_PTR) ? '0 : read_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
      not_full_r  <= 1'b1;
      not_empty_r <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      count_r     <= count_nxt;
      not_full_r  <= count_nxt != FULL_COUNT;
      not_empty_r <= count_nxt != '0;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[write_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem[read_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1 && COUNT_WIDTH == $clog2(DEPTH + 1))
    else $fatal(1, "bad FIFO shape");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (DEPTH != (1 << COUNT_WIDTH) - 1) begin : g_count_range
    assert property (count_r <= FULL_COUNT)
    else $error("FIFO count above depth");
  end

  assert property (not_full_r == (count_r != FULL_COUNT))
  else $error("FIFO full flag out of step with count");

  assert property (not_empty_r == (count_r != '0))
  else $error("FIFO empty flag out of step with count");

  assert property (count_r == FULL_COUNT |-> write_ptr_r == read_ptr_r)
  else $error("FIFO full with pointers apart");

  assert property (count_r == '0 |-> write_ptr_r == read_ptr_r)
  else $error("FIFO empty with pointers apart");

  if (DEPTH != (1 << PTR_WIDTH)) begin : g_ptr_range
    assert property (write_ptr_r <= LAST_PTR && read_ptr_r <= LAST_PTR)
    else $error("FIFO pointer out of range");
  end

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("FIFO output changed while stalled");

  assert property (push |=> o_valid)
  else $error("FIFO empty after a push");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ready && !o_valid)
  else $error("FIFO handshake open during reset");

  cover property (count_r == FULL_COUNT && i_valid);
  cover property (push && pop);
`endif

endmodule
