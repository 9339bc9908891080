module dcf_alloc_merge #(
    parameter int  N           = 3,
    parameter type T           = logic                   [7:0],
    parameter int  INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_valid,
    output logic [N-1:0] o_ready,
    input  T     [N-1:0] i_data,
    input  logic [N-1:0] i_last,
    output logic         o_valid,
    input  logic         i_ready,
    output T             o_data
);

  logic [          N-1:0] request;
  logic [          N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic                   hold_r;
  logic [INDEX_WIDTH-1:0] hold_index_r;
  logic [INDEX_WIDTH-1:0] select;
  logic                   accept;
  logic                   finish;

  // a held input is the only request, so the pointer moves past it when it finishes
  always_comb begin
    request = i_valid;
    if (hold_r) begin
      request = '0;
      request[hold_index_r] = i_valid[hold_index_r];
    end
  end

  dcf_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(finish),
      .o_grant  (grant),
      .o_index  (grant_index)
  );

  // the winner keeps the output until its last beat is taken
  assign select  = hold_r ? hold_index_r : grant_index;
  assign o_valid = i_rst_n && i_valid[select];
  assign o_data  = i_data[select];
  assign accept  = o_valid && i_ready;
  assign finish  = accept && i_last[select];

  assign o_ready = (i_ready && i_rst_n) ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else if (finish) begin
      hold_r <= 1'b0;
    end else if (o_valid) begin
      hold_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_valid && !hold_r) begin
      hold_index_r <= grant_index;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("merged output changed while stalled");

  assert property (hold_r |-> int'(hold_index_r) < N)
  else $error("merge holds an unknown input");

  assert property ($onehot0(o_ready))
  else $error("more than one input taken");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_valid && o_ready == '0)
  else $error("merge open during reset");
`endif

endmodule
