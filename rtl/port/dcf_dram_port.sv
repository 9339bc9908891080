module dcf_dram_port
  import dcf_pkg::*;
#(
    parameter int WRITE_ORDER_DEPTH = 4,
    parameter int READS_TRACKED = 64,
    parameter int WRITES_TRACKED = 32
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic        [      DRAM_PORTS-1:0] i_ar_valid,
    output logic        [      DRAM_PORTS-1:0] o_ar_ready,
    input  dram_cmd_t   [      DRAM_PORTS-1:0] i_ar,
    input  logic        [DRAM_WRITE_PORTS-1:0] i_aw_valid,
    output logic        [DRAM_WRITE_PORTS-1:0] o_aw_ready,
    input  dram_cmd_t   [DRAM_WRITE_PORTS-1:0] i_aw,
    input  logic        [DRAM_WRITE_PORTS-1:0] i_w_valid,
    output logic        [DRAM_WRITE_PORTS-1:0] o_w_ready,
    input  dram_wbeat_t [DRAM_WRITE_PORTS-1:0] i_w,
    output logic        [      DRAM_PORTS-1:0] o_r_valid,
    input  logic        [      DRAM_PORTS-1:0] i_r_ready,
    output dram_rbeat_t                        o_r,
    output logic        [DRAM_WRITE_PORTS-1:0] o_b_valid,
    input  logic        [DRAM_WRITE_PORTS-1:0] i_b_ready,
    output dram_bresp_t                        o_b,
    output logic                               o_read_error_valid,
    output dram_error_t                        o_read_error,
    output logic                               o_write_error_valid,
    output dram_error_t                        o_write_error,
    output logic        [        AXI_ID_W-1:0] o_axi_awid,
    output logic        [      AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic        [       AXI_LEN_W-1:0] o_axi_awlen,
    output logic        [                 2:0] o_axi_awsize,
    output logic        [                 1:0] o_axi_awburst,
    output logic                               o_axi_awvalid,
    input  logic                               i_axi_awready,
    output logic        [      AXI_DATA_W-1:0] o_axi_wdata,
    output logic        [      AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                               o_axi_wlast,
    output logic                               o_axi_wvalid,
    input  logic                               i_axi_wready,
    input  logic        [        AXI_ID_W-1:0] i_axi_bid,
    input  logic        [      AXI_RESP_W-1:0] i_axi_bresp,
    input  logic                               i_axi_bvalid,
    output logic                               o_axi_bready,
    output logic        [        AXI_ID_W-1:0] o_axi_arid,
    output logic        [      AXI_ADDR_W-1:0] o_axi_araddr,
    output logic        [       AXI_LEN_W-1:0] o_axi_arlen,
    output logic        [                 2:0] o_axi_arsize,
    output logic        [                 1:0] o_axi_arburst,
    output logic                               o_axi_arvalid,
    input  logic                               i_axi_arready,
    input  logic        [        AXI_ID_W-1:0] i_axi_rid,
    input  logic        [      AXI_DATA_W-1:0] i_axi_rdata,
    input  logic        [      AXI_RESP_W-1:0] i_axi_rresp,
    input  logic                               i_axi_rlast,
    input  logic                               i_axi_rvalid,
    output logic                               o_axi_rready
);

  localparam int CLIENT_W = AXI_ID_W - 1 - DRAM_SUB_W;
  localparam int ORDER_COUNT_W = $clog2(WRITE_ORDER_DEPTH + 1);
  localparam logic [DRAM_PORT_W:0] PORT_LIMIT = (DRAM_PORT_W + 1)'(DRAM_PORTS);
  localparam logic [DRAM_PORT_W:0] WRITE_PORT_LIMIT = (DRAM_PORT_W + 1)'(DRAM_WRITE_PORTS);
  localparam int BEAT_W = $clog2(AXI_STRB_W);
  localparam int DIRECTIONS = 2;
  localparam int DIR_READ = 0;
  localparam int DIR_WRITE = 1;

  logic        [      DRAM_PORTS-1:0]                 ar_grant;
  logic        [     DRAM_PORT_W-1:0]                 ar_index;
  logic                                               ar_load;
  logic                                               ar_valid_r;
  logic        [        AXI_ID_W-1:0]                 ar_id_r;
  logic        [      AXI_ADDR_W-1:0]                 ar_addr_r;
  logic        [       AXI_LEN_W-1:0]                 ar_len_r;
  logic        [DRAM_WRITE_PORTS-1:0]                 aw_grant;
  logic        [     DRAM_PORT_W-1:0]                 aw_index;
  logic                                               aw_load;
  logic                                               aw_valid_r;
  logic        [        AXI_ID_W-1:0]                 aw_id_r;
  logic        [      AXI_ADDR_W-1:0]                 aw_addr_r;
  logic        [       AXI_LEN_W-1:0]                 aw_len_r;
  logic                                               order_ready;
  logic                                               order_valid;
  logic        [     DRAM_PORT_W-1:0]                 order_head;
  logic        [   ORDER_COUNT_W-1:0]                 order_count;
  logic                                               w_load;
  logic                                               w_valid_r;
  dram_wbeat_t                                        w_r;
  logic                                               r_valid_r;
  logic        [     DRAM_PORT_W-1:0]                 r_port_r;
  logic                                               r_known_r;
  dram_rbeat_t                                        r_r;
  logic                                               b_valid_r;
  logic        [     DRAM_PORT_W-1:0]                 b_port_r;
  logic                                               b_known_r;
  dram_bresp_t                                        b_r;
  logic                                               r_take;
  logic                                               b_take;

  // requests and responses seen by the trackers, by direction
  logic        [      DIRECTIONS-1:0]                 reserve;
  logic        [      DIRECTIONS-1:0]                 room;
  logic        [      DIRECTIONS-1:0]                 issue_r;
  logic        [      DIRECTIONS-1:0][  AXI_ID_W-1:0] issue_id;
  logic        [      DIRECTIONS-1:0][AXI_ADDR_W-1:0] issue_addr;
  logic        [      DIRECTIONS-1:0]                 answer;
  logic        [      DIRECTIONS-1:0]                 answer_end;
  logic        [      DIRECTIONS-1:0]                 answer_error;
  logic        [      DIRECTIONS-1:0][  AXI_ID_W-1:0] answer_id;
  logic        [      DIRECTIONS-1:0]                 error_valid;
  dram_error_t [      DIRECTIONS-1:0]                 error;

  // id of a port's request
  function automatic logic [AXI_ID_W-1:0] axi_id(input logic [DRAM_PORT_W-1:0] port,
                                                 input logic [DRAM_TAG_W-1:0] tag);
    logic [DRAM_PORT_W-1:0] client;
    client = port - 1'b1;
    if (port == '0) begin
      return {AXI_ID_MAP_CACHE, tag};
    end
    return {~AXI_ID_MAP_CACHE, client[CLIENT_W-1:0], tag[DRAM_SUB_W-1:0]};
  endfunction

  // port a response id belongs to; client 7 has no port
  function automatic logic [DRAM_PORT_W:0] id_port(input logic [AXI_ID_W-1:0] id);
    if (id[AXI_ID_W-1] == AXI_ID_MAP_CACHE) begin
      return '0;
    end
    return (DRAM_PORT_W + 1)'(id[AXI_ID_W-2-:CLIENT_W]) + 1'b1;
  endfunction

  function automatic logic [DRAM_TAG_W-1:0] id_tag(input logic [AXI_ID_W-1:0] id);
    if (id[AXI_ID_W-1] == AXI_ID_MAP_CACHE) begin
      return id[DRAM_TAG_W-1:0];
    end
    return DRAM_TAG_W'(id[DRAM_SUB_W-1:0]);
  endfunction

  // read address
  assign ar_load = (|i_ar_valid) && (!ar_valid_r || i_axi_arready) && room[DIR_READ];

  dcf_rr_arb #(
      .N(DRAM_PORTS)
  ) u_ar_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_ar_valid),
      .i_advance(ar_load),
      .o_grant  (ar_grant),
      .o_index  (ar_index)
  );

  assign o_ar_ready = (ar_load && i_rst_n) ? ar_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_addr_r <= i_ar[ar_index].addr;
      ar_len_r  <= i_ar[ar_index].len;
      ar_id_r   <= axi_id(ar_index, i_ar[ar_index].tag);
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = AXI_SIZE_16;
  assign o_axi_arburst = AXI_BURST_INCR;

  // write address; its data burst follows in the same order
  assign aw_load = (|i_aw_valid) && (!aw_valid_r || i_axi_awready) && order_ready &&
      room[DIR_WRITE];

  dcf_rr_arb #(
      .N          (DRAM_WRITE_PORTS),
      .INDEX_WIDTH(DRAM_PORT_W)
  ) u_aw_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_aw_valid),
      .i_advance(aw_load),
      .o_grant  (aw_grant),
      .o_index  (aw_index)
  );

  assign o_aw_ready = (aw_load && i_rst_n) ? aw_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_addr_r <= i_aw[aw_index].addr;
      aw_len_r  <= i_aw[aw_index].len;
      aw_id_r   <= axi_id(aw_index, i_aw[aw_index].tag);
    end
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awid = aw_id_r;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = AXI_SIZE_16;
  assign o_axi_awburst = AXI_BURST_INCR;

  dcf_fifo #(
      .WIDTH(DRAM_PORT_W),
      .DEPTH(WRITE_ORDER_DEPTH)
  ) u_write_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(order_ready),
      .i_data (aw_index),
      .o_valid(order_valid),
      .i_ready(w_load && i_w[order_head].last),
      .o_data (order_head),
      .o_count(order_count)
  );

  // write data
  assign w_load = order_valid && i_w_valid[order_head] && (!w_valid_r || i_axi_wready);

  always_comb begin
    o_w_ready = '0;
    o_w_ready[order_head] = w_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
    end else if (i_axi_wready) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_r <= i_w[order_head];
    end
  end

  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata  = w_r.data;
  assign o_axi_wstrb  = w_r.strb;
  assign o_axi_wlast  = w_r.last;

  // read data by id
  assign o_axi_rready = i_rst_n && (!r_valid_r || !r_known_r || i_r_ready[r_port_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (o_axi_rready) begin
      r_valid_r <= i_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_axi_rready) begin
      r_port_r  <= DRAM_PORT_W'(id_port(i_axi_rid));
      r_known_r <= id_port(i_axi_rid) < PORT_LIMIT;
      r_r.tag   <= id_tag(i_axi_rid);
      r_r.data  <= i_axi_rdata;
      r_r.resp  <= i_axi_rresp;
      r_r.last  <= i_axi_rlast;
    end
  end

  always_comb begin
    o_r_valid = '0;
    o_r_valid[r_port_r] = r_valid_r && r_known_r && i_rst_n;
  end

  assign o_r = r_r;
  assign r_take = r_valid_r && r_known_r && i_r_ready[r_port_r] && i_rst_n;

  // write responses by id
  assign o_axi_bready = i_rst_n && (!b_valid_r || !b_known_r || i_b_ready[b_port_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (o_axi_bready) begin
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_axi_bready) begin
      b_port_r  <= DRAM_PORT_W'(id_port(i_axi_bid));
      b_known_r <= id_port(i_axi_bid) < WRITE_PORT_LIMIT;
      b_r.tag   <= id_tag(i_axi_bid);
      b_r.resp  <= i_axi_bresp;
    end
  end

  always_comb begin
    o_b_valid = '0;
    o_b_valid[b_port_r] = b_valid_r && b_known_r && i_rst_n;
  end

  assign o_b = b_r;
  assign b_take = b_valid_r && b_known_r && i_b_ready[b_port_r] && i_rst_n;

  // burst addresses for error reports
  // AXI keeps order only within an id, so a response belongs to the oldest outstanding burst of
  // its id. Each entry keeps its rank among the entries of its id, and rank 0 answers. Entries
  // are written a cycle after the request is loaded, from the address registers, which keeps the
  // id compare and the rank count off the arbiter's path.
  assign reserve[DIR_READ] = ar_load;
  assign reserve[DIR_WRITE] = aw_load;
  assign issue_id[DIR_READ] = ar_id_r;
  assign issue_id[DIR_WRITE] = aw_id_r;
  assign issue_addr[DIR_READ] = ar_addr_r;
  assign issue_addr[DIR_WRITE] = aw_addr_r;

  assign answer[DIR_READ] = r_take;
  assign answer_end[DIR_READ] = r_take && r_r.last;
  assign answer_error[DIR_READ] = r_take && (r_r.resp != AXI_RESP_OKAY);
  assign answer_id[DIR_READ] = axi_id(r_port_r, r_r.tag);
  assign answer[DIR_WRITE] = b_take;
  assign answer_end[DIR_WRITE] = b_take;
  assign answer_error[DIR_WRITE] = b_take && (b_r.resp != AXI_RESP_OKAY);
  assign answer_id[DIR_WRITE] = axi_id(b_port_r, b_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
    end else begin
      issue_r <= reserve;
    end
  end

  for (genvar dir = 0; dir < DIRECTIONS; dir++) begin : g_track
    localparam int ENTRIES = (dir == DIR_WRITE) ? WRITES_TRACKED : READS_TRACKED;
    localparam int SLOT_INDEX_W = $clog2(ENTRIES);
    localparam int RESERVED_W = $clog2(ENTRIES + 1);

    logic [          ENTRIES-1:0] busy_r;
    logic [         AXI_ID_W-1:0] id_r         [ENTRIES];
    logic [     SLOT_INDEX_W-1:0] rank_r       [ENTRIES];
    logic [       RESERVED_W-1:0] reserved_r;
    logic                         room_r;
    logic [       RESERVED_W-1:0] reserved_nxt;
    logic [          ENTRIES-1:0] same;
    logic [          ENTRIES-1:0] head;
    logic [          ENTRIES-1:0] leave;
    logic [          ENTRIES-1:0] peers;
    logic [     SLOT_INDEX_W-1:0] free_index;
    logic [     SLOT_INDEX_W-1:0] head_index;
    logic [     SLOT_INDEX_W-1:0] issue_rank;
    logic                         error_r;
    logic [         AXI_ID_W-1:0] error_id_r;
    logic [AXI_ADDR_W-BEAT_W-1:0] error_addr;

    // lowest free entry and the answering entry
    always_comb begin
      free_index = '0;
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (!busy_r[entry]) begin
          free_index = SLOT_INDEX_W'(unsigned'(entry));
        end
      end
    end

    always_comb begin
      head_index = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        same[entry]  = busy_r[entry] && (id_r[entry] == answer_id[dir]);
        head[entry]  = same[entry] && (rank_r[entry] == '0);
        leave[entry] = head[entry] && answer_end[dir];
        peers[entry] = busy_r[entry] && !leave[entry] && (id_r[entry] == issue_id[dir]);
        if (head[entry]) begin
          head_index = SLOT_INDEX_W'(unsigned'(entry));
        end
      end
    end

    assign issue_rank   = SLOT_INDEX_W'(unsigned'($countones(peers)));

    // reservations
    assign reserved_nxt = reserved_r + RESERVED_W'(reserve[dir]) - RESERVED_W'(answer_end[dir]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reserved_r <= '0;
        room_r <= 1'b1;
      end else begin
        reserved_r <= reserved_nxt;
        room_r <= reserved_nxt != RESERVED_W'(unsigned'(ENTRIES));
      end
    end

    assign room[dir] = room_r;

    // entries
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r <= '0;
      end else begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (issue_r[dir] && (free_index == SLOT_INDEX_W'(unsigned'(entry)))) begin
            busy_r[entry] <= 1'b1;
          end else if (leave[entry]) begin
            busy_r[entry] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (issue_r[dir] && (free_index == SLOT_INDEX_W'(unsigned'(entry)))) begin
          id_r[entry]   <= issue_id[dir];
          rank_r[entry] <= issue_rank;
        end else if (answer_end[dir] && same[entry] && !head[entry]) begin
          rank_r[entry] <= rank_r[entry] - 1'b1;
        end
      end
    end

    dcf_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(AXI_ADDR_W - BEAT_W)
    ) u_addr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (answer_error[dir]),
        .i_raddr(head_index),
        .o_rdata(error_addr),
        .i_we   (issue_r[dir]),
        .i_waddr(free_index),
        .i_wdata(issue_addr[dir][AXI_ADDR_W-1:BEAT_W])
    );

    // error report, a cycle after the response reaches its client
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        error_r <= 1'b0;
      end else begin
        error_r <= answer_error[dir];
      end
    end

    always_ff @(posedge i_clk) begin
      if (answer_error[dir]) begin
        error_id_r <= answer_id[dir];
      end
    end

    assign error_valid[dir] = error_r && i_rst_n;
    assign error[dir] = '{
            write: dir == DIR_WRITE,
            id: error_id_r,
            addr: {error_addr, BEAT_W'(0)}
        };

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) answer[dir] |-> $onehot(head))
    else $error("DRAM response %0d with no single outstanding burst of its id", dir);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     int'(reserved_r) <= ENTRIES && $countones(
        busy_r
    ) <= int'(reserved_r))
    else $error("DRAM tracker %0d holds more bursts than it reserved", dir);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r[dir] |-> !(&busy_r))
    else $error("DRAM tracker %0d written while full", dir);

    cover property (@(posedge i_clk) !room_r);
`endif
  end

  assign o_read_error_valid = error_valid[DIR_READ];
  assign o_read_error = error[DIR_READ];
  assign o_write_error_valid = error_valid[DIR_WRITE];
  assign o_write_error = error[DIR_WRITE];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  for (genvar port = 1; port < DRAM_PORTS; port++) begin : g_client
    assert property (i_ar_valid[port] |-> i_ar[port].tag[DRAM_TAG_W-1:DRAM_SUB_W] == '0)
    else $error("DRAM client %0d read tag beyond its sub id", port - 1);
  end

  for (genvar port = 1; port < DRAM_WRITE_PORTS; port++) begin : g_write_client
    assert property (i_aw_valid[port] |-> i_aw[port].tag[DRAM_TAG_W-1:DRAM_SUB_W] == '0)
    else $error("DRAM client %0d write tag beyond its sub id", port - 1);
  end

  for (genvar port = 0; port < DRAM_PORTS; port++) begin : g_port
    assert property (i_ar_valid[port] && !o_ar_ready[port] |=> i_ar_valid[port] && $stable(
        i_ar[port]
    ))
    else $error("DRAM port %0d read request changed while stalled", port);
  end

  for (genvar port = 0; port < DRAM_WRITE_PORTS; port++) begin : g_write_port
    assert property (i_aw_valid[port] && !o_aw_ready[port] |=> i_aw_valid[port] && $stable(
        i_aw[port]
    ))
    else $error("DRAM port %0d write request changed while stalled", port);
  end

  assert property (o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_arlen
  ))
  else $error("AR changed while stalled");

  assert property (o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awlen
  ))
  else $error("AW changed while stalled");

  assert property (o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("W changed while stalled");

  assert property (r_valid_r |-> r_known_r)
  else $error("read response for an id with no client");

  assert property (b_valid_r |-> b_known_r)
  else $error("write response for an id with no client");

  assert property ($onehot0(o_r_valid) && $onehot0(o_b_valid))
  else $error("response routed to two ports");

  assert property (disable iff (1'b0) !i_rst_n |-> o_ar_ready == '0 && o_aw_ready == '0
                   && o_w_ready == '0 && !o_axi_rready && !o_axi_bready)
  else $error("DRAM port takes a transfer in reset");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_axi_arvalid && !o_axi_awvalid &&
                   !o_axi_wvalid && o_r_valid == '0 && o_b_valid == '0)
  else $error("DRAM port offers a transfer in reset");

  cover property (aw_load && order_valid && !w_load);
  cover property (int'(order_count) == WRITE_ORDER_DEPTH && |i_aw_valid);
  cover property (r_valid_r && r_known_r && !i_r_ready[r_port_r]);
`endif

endmodule
