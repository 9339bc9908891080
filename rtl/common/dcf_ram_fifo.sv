module dcf_ram_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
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

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [ ADDR_WIDTH-1:0] write_addr_r;
  logic [ ADDR_WIDTH-1:0] read_addr_r;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] stored_r;
  logic                   head_valid_r;
  logic [      WIDTH-1:0] head_r;
  logic                   fetch_r;
  logic [      WIDTH-1:0] ram_data;
  logic                   visible;
  logic                   head_free;
  logic                   push;
  logic                   pop;
  logic                   fetch;
  logic                   bypass;
  logic                   store;

  // The oldest entry always sits at the output, either in the head register or as the RAM word
  // read in the previous cycle, so the RAM read latency never shows at the port.
  assign visible = fetch_r || head_valid_r;
  assign o_valid = visible && i_rst_n;
  assign o_data = fetch_r ? ram_data : head_r;
  assign o_ready = i_rst_n && (count_r != FULL_COUNT);
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign head_free = !visible || pop;

  // a push skips the RAM when nothing waits in it
  assign fetch = head_free && (stored_r != '0);
  assign bypass = push && head_free && (stored_r == '0);
  assign store = push && !bypass;

  dcf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (fetch),
      .i_raddr(read_addr_r),
      .o_rdata(ram_data),
      .i_we   (store),
      .i_waddr(write_addr_r),
      .i_wdata(i_data)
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
      if (store) begin
        write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
      end
      if (fetch) begin
        read_addr_r <= (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
      end
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
      stored_r <= stored_r + COUNT_WIDTH'(store) - COUNT_WIDTH'(fetch);
      head_valid_r <= head_free ? bypass : 1'b1;
      fetch_r <= fetch;
    end
  end

  // The RAM drives no data on the cycles after an idle read, so a fetched word that is not taken
  // at once is caught in the head register.
  always_ff @(posedge i_clk) begin
    if (fetch_r && !pop) begin
      head_r <= ram_data;
    end else if (bypass) begin
      head_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1 && COUNT_WIDTH == $clog2(DEPTH + 1))
    else $fatal(1, "bad RAM FIFO shape");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (count_r <= FULL_COUNT)
  else $error("RAM FIFO count above depth");

  assert property (count_r != '0 |-> visible)
  else $error("RAM FIFO hides its oldest entry");

  assert property (int'(count_r) == int'(stored_r) + int'(visible))
  else $error("RAM FIFO count out of step");

  assert property (!(fetch_r && head_valid_r))
  else $error("RAM FIFO read into a full head");

  if (DEPTH != (1 << ADDR_WIDTH)) begin : g_addr_range
    assert property (write_addr_r <= LAST_ADDR && read_addr_r <= LAST_ADDR)
    else $error("RAM FIFO address out of range");
  end

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("RAM FIFO output changed while stalled");

  assert property (push |=> o_valid)
  else $error("RAM FIFO empty after a push");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ready && !o_valid)
  else $error("RAM FIFO handshake open during reset");

  cover property (count_r == FULL_COUNT && i_valid);
  cover property (fetch && store);
  cover property (fetch_r && !pop);
`endif

endmodule
