module dcf_rr_arb #(
    parameter int N = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [          N-1:0] i_req,
    input  logic                   i_advance,
    output logic [          N-1:0] o_grant,
    output logic [INDEX_WIDTH-1:0] o_index
);

  localparam int LEVELS = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;
  logic [N-1:0] below;
  logic [N-1:0] at_or_above;

  // The lowest request and the bits above the grant come from log-depth prefix ORs, not from
  // the carry chains of x & -x and x - 1. At 256 requesters the flow maps each of those to a
  // 256-bit adder, and the index to a chain of 256 multiplexers.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] bits);
    logic [N-1:0] spread;
    spread = bits;
    for (int level = 0; level < LEVELS; level++) begin
      spread = spread | (spread << (1 << level));
    end
    return spread;
  endfunction

  // lowest request at or above the pointer, else the lowest overall
  assign masked_req = i_req & mask_r;
  assign pick_from = (masked_req != '0) ? masked_req : i_req;
  assign below = prefix_or(pick_from) << 1;
  assign o_grant = pick_from & ~below;

  // the grant is one-hot, so its index is the OR of the indexes that are set
  always_comb begin
    o_index = '0;
    for (int requester = 0; requester < N; requester++) begin
      o_index = o_index | (o_grant[requester] ? INDEX_WIDTH'(unsigned'(requester)) : '0);
    end
  end

  // pointer moves past the winner once the grant is taken
  assign at_or_above = prefix_or(o_grant);
  assign mask_nxt = at_or_above & ~o_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_grant != '0) begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (N >= 1 && INDEX_WIDTH == ((N > 1) ? $clog2(N) : 1))
    else $fatal(1, "bad arbiter width");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property ($onehot0(o_grant))
  else $error("grant not one-hot");

  assert property ((o_grant & ~i_req) == '0)
  else $error("grant without request");

  assert property ((i_req != '0) == (o_grant != '0))
  else $error("requests present but nothing granted");

  assert property (i_advance |-> o_grant != '0)
  else $error("advance without a grant");

  // A requester that keeps asking waits for at most N - 1 grants to others. One loop over all
  // requesters keeps the simulation model small for the 256-wide arbiters.
  int waited_r[N];
  logic [N-1:0] starved;

  always_ff @(posedge i_clk) begin
    for (int requester = 0; requester < N; requester++) begin
      if (!i_rst_n || !i_req[requester] || (i_advance && o_grant[requester])) begin
        waited_r[requester] <= 0;
      end else if (i_advance) begin
        waited_r[requester] <= waited_r[requester] + 1;
      end
    end
  end

  always_comb begin
    for (int requester = 0; requester < N; requester++) begin
      starved[requester] = waited_r[requester] >= N;
    end
  end

  assert property (starved == '0)
  else $error("requester %0d starved", $clog2(starved & -starved));
`endif

endmodule
