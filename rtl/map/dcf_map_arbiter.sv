module dcf_map_arbiter
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_throttle,
    input  logic     [MAP_CLIENTS-1:0] i_req_valid,
    output logic     [MAP_CLIENTS-1:0] o_req_ready,
    input  map_req_t [MAP_CLIENTS-1:0] i_req,
    output logic                       o_op_valid,
    input  logic                       i_op_ready,
    output map_req_t                   o_op,
    input  logic     [MAP_CLIENTS-1:0] i_busy,
    input  logic                       i_accept_valid,
    input  logic     [   CLIENT_W-1:0] i_accept_client
);

  logic     [MAP_CLIENTS-1:0]                    eligible;
  logic     [MAP_CLIENTS-1:0]                    grant;
  logic     [   CLIENT_W-1:0]                    grant_index;
  logic     [MAP_CLIENTS-1:0]                    trim_active_r;
  logic     [MAP_CLIENTS-1:0][LINE_OFFSET_W-1:0] trim_offset_r;
  logic     [MAP_CLIENTS-1:0][LINE_OFFSET_W-1:0] offset;
  logic     [MAP_CLIENTS-1:0]                    last_entry;
  map_req_t                                      granted;

  // current entry of each request
  always_comb begin
    for (int client = 0; client < MAP_CLIENTS; client++) begin
      offset[client] = trim_active_r[client] ? trim_offset_r[client] :
          i_req[client].lba[LINE_OFFSET_W-1:0];
      last_entry[client] = i_req[client].op != MAP_TRIM || offset[client] >= i_req[client].last;
      eligible[client] = i_req_valid[client] && !i_busy[client] &&
          !(i_throttle && i_req[client].op != MAP_LOOKUP);
    end
  end

  dcf_rr_arb #(
      .N(MAP_CLIENTS)
  ) u_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible),
      .i_advance(o_op_valid && i_op_ready),
      .o_grant  (grant),
      .o_index  (grant_index)
  );

  always_comb begin
    granted = i_req[grant_index];
    granted.client = map_client_e'(grant_index);
    granted.lba[LINE_OFFSET_W-1:0] = offset[grant_index];
  end

  assign o_op_valid = (eligible != '0) && i_rst_n;
  assign o_op = granted;

  // a trim moves to its next entry until its last one is accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_active_r <= '0;
      trim_offset_r <= '0;
    end else if (i_accept_valid) begin
      if (last_entry[i_accept_client]) begin
        trim_active_r[i_accept_client] <= 1'b0;
      end else begin
        trim_active_r[i_accept_client] <= 1'b1;
        trim_offset_r[i_accept_client] <= offset[i_accept_client] + 1'b1;
      end
    end
  end

  always_comb begin
    o_req_ready = '0;
    if (i_accept_valid && i_rst_n && last_entry[i_accept_client]) begin
      o_req_ready[i_accept_client] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  for (genvar client = 0; client < MAP_CLIENTS; client++) begin : g_client_checks
    assert property (i_req_valid[client] && !o_req_ready[client] |=> i_req_valid[client] && $stable(
        i_req[client]
    ))
    else $error("map request of client %0d dropped or changed before ready", client);

    assert property (i_req_valid[client] && i_req[client].op == MAP_TRIM |->
                     i_req[client].last >= i_req[client].lba[LINE_OFFSET_W-1:0])
    else $error("trim of client %0d ends before it starts", client);
  end

  assert property (i_accept_valid |-> int'(i_accept_client) < MAP_CLIENTS &&
                   i_req_valid[i_accept_client])
  else $error("acceptance for a client with no request");

  assert property (o_op_valid && i_op_ready |-> (grant & i_busy) == '0)
  else $error("client granted while its operation is still at tag compare");

  assert property ($onehot0(o_req_ready))
  else $error("two map requests taken in one cycle");

  assert property (disable iff (1'b0) !i_rst_n |-> o_req_ready == '0 && !o_op_valid)
  else $error("map request taken during reset");
`endif

endmodule
