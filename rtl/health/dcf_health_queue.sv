module dcf_health_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 512
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [ ADDR_W-1:0] write_addr_r;
  logic [ ADDR_W-1:0] read_addr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] stored_r;
  logic               head_valid_r;
  logic [  WIDTH-1:0] head_r;
  logic               fetch_r;
  logic [  WIDTH-1:0] ram_data;
  logic               visible;
  logic               head_free;
  logic               push;
  logic               pop;
  logic               fetch;
  logic               bypass;
  logic               store;

  // head register in front of the RAM, so the oldest entry is always shown
  assign visible = fetch_r || head_valid_r;
  assign o_valid = visible && i_rst_n;
  assign o_data = fetch_r ? ram_data : head_r;
  assign o_ready = i_rst_n && int'(count_r) < DEPTH;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign head_free = !visible || pop;

  assign fetch = head_free && stored_r != '0;
  assign bypass = push && head_free && stored_r == '0;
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
      write_addr_r <= write_addr_r + ADDR_W'(store);
      read_addr_r <= read_addr_r + ADDR_W'(fetch);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      stored_r <= stored_r + COUNT_W'(store) - COUNT_W'(fetch);
      head_valid_r <= head_free ? bypass : 1'b1;
      fetch_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r && !pop) begin
      head_r <= ram_data;
    end else if (bypass) begin
      head_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $fatal(1, "queue depth must be a power of two");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (count_r != '0 |-> visible)
  else $error("queue hides its oldest entry");

  assert property (int'(count_r) == int'(stored_r) + int'(visible))
  else $error("queue count out of step");

  assert property (!(fetch_r && head_valid_r))
  else $error("queue read into a full head");

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("queue head changed while waiting");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ready && !o_valid)
  else $error("queue handshake open during reset");
`endif

endmodule
