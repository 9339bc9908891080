module dcf_map_arbiter
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic     [ MAP_CLIENTS-1:0] i_req_valid,
    output logic     [ MAP_CLIENTS-1:0] o_req_ready,
    input  map_req_t [ MAP_CLIENTS-1:0] i_req,
    output logic                        o_op_valid,
    input  logic                        i_op_ready,
    output map_req_t                    o_op,
    input  logic                        i_accept_valid,
    input  logic                        i_reject_valid,
    input  logic     [    CLIENT_W-1:0] i_decided_client,
    /* verilator lint_off UNUSEDSIGNAL */
    // the decided operation is only checked against the queue head
    input  logic     [MAP_REQ_ID_W-1:0] i_decided_id,
    input  logic     [ MAP_INDEX_W-1:0] i_decided_lba
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One entry can sit at tag compare while the next is granted beside it, so two are enough for
  // one operation per slot from a single client.
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = 2;
  localparam logic [QUEUE_COUNT_W-1:0] FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);

  logic     [MAP_CLIENTS-1:0] eligible;
  logic     [MAP_CLIENTS-1:0] grant;
  logic     [   CLIENT_W-1:0] grant_index;
  logic                       grant_taken;
  map_req_t [MAP_CLIENTS-1:0] issue_op;

  for (genvar client = 0; client < MAP_CLIENTS; client++) begin : g_queue
    map_req_t [  QUEUE_DEPTH-1:0] entry_r;
    logic                         head_r;
    logic     [QUEUE_COUNT_W-1:0] count_r;
    logic     [QUEUE_COUNT_W-1:0] count_nxt;
    logic                         accept_mid_r;
    logic     [LINE_OFFSET_W-1:0] accept_offset_r;
    logic     [QUEUE_COUNT_W-1:0] issue_ahead_r;
    logic     [QUEUE_COUNT_W-1:0] issue_ahead_nxt;
    logic                         issue_mid_r;
    logic     [LINE_OFFSET_W-1:0] issue_offset_r;
    /* verilator lint_off UNUSEDSIGNAL */
    // the payload of the head is read only by the order check
    map_req_t                     head;
    /* verilator lint_on UNUSEDSIGNAL */
    map_req_t                     next;
    logic     [LINE_OFFSET_W-1:0] accept_offset;
    logic     [LINE_OFFSET_W-1:0] issue_offset;
    logic                         accept_last;
    logic                         issue_last;
    logic                         push;
    logic                         pop;
    logic                         accept;
    logic                         reject;
    logic                         issue;

    // accept and grant cursors
    assign head = entry_r[head_r];
    assign next = entry_r[head_r^issue_ahead_r[0]];
    assign accept_offset = accept_mid_r ? accept_offset_r : offset_of(head.lba);
    assign issue_offset = issue_mid_r ? issue_offset_r : offset_of(next.lba);
    assign accept_last = head.op != MAP_TRIM || accept_offset >= head.last;
    assign issue_last = next.op != MAP_TRIM || issue_offset >= next.last;

    assign o_req_ready[client] = count_r != FULL && i_rst_n;
    assign push = i_req_valid[client] && o_req_ready[client];
    assign accept = i_accept_valid && i_decided_client == CLIENT_W'(unsigned'(client));
    assign reject = i_reject_valid && i_decided_client == CLIENT_W'(unsigned'(client));
    assign pop = accept && accept_last;
    assign issue = grant_taken && grant[client];

    assign eligible[client] = issue_ahead_r < count_r;

    always_comb begin
      issue_op[client] = next;
      issue_op[client].client = map_client_e'(client);
      issue_op[client].lba[LINE_OFFSET_W-1:0] = issue_offset;
    end

    // queue
    always_ff @(posedge i_clk) begin
      if (push) begin
        entry_r[head_r^count_r[0]] <= i_req[client];
      end
    end

    assign count_nxt = count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);

    // A reject sends the grant cursor back to the rejected entry. A younger entry granted in the
    // same slot is squashed by the cache at T0, so it is granted again after the older one.
    always_comb begin
      issue_ahead_nxt = issue_ahead_r + QUEUE_COUNT_W'(issue && issue_last) - QUEUE_COUNT_W'(pop);
      if (reject) begin
        issue_ahead_nxt = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r <= 1'b0;
        count_r <= '0;
        accept_mid_r <= 1'b0;
        accept_offset_r <= '0;
        issue_ahead_r <= '0;
        issue_mid_r <= 1'b0;
        issue_offset_r <= '0;
      end else begin
        count_r <= count_nxt;
        issue_ahead_r <= issue_ahead_nxt;

        // a trim moves to its next entry until its last one is accepted
        if (accept) begin
          accept_mid_r <= !accept_last;
          accept_offset_r <= accept_offset + 1'b1;
          if (accept_last) begin
            head_r <= !head_r;
          end
        end

        if (reject) begin
          issue_mid_r <= accept_mid_r;
          issue_offset_r <= accept_offset_r;
        end else if (issue) begin
          issue_mid_r <= !issue_last;
          issue_offset_r <= issue_offset + 1'b1;
        end
      end
    end
  end

  // round robin over the clients with an entry left to grant
  dcf_rr_arb #(
      .N(MAP_CLIENTS)
  ) u_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible),
      .i_advance(grant_taken),
      .o_grant  (grant),
      .o_index  (grant_index)
  );

  assign o_op_valid = (eligible != '0) && i_rst_n;
  assign o_op = issue_op[grant_index];
  assign grant_taken = o_op_valid && i_op_ready;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  for (genvar client = 0; client < MAP_CLIENTS; client++) begin : g_checks
    logic [QUEUE_COUNT_W-1:0] pending_r;
    logic                     push;
    logic                     accept;
    logic                     reject;
    logic                     issue;
    logic [  MAP_INDEX_W-1:0] head_lba;

    assign push = g_queue[client].push;
    assign accept = g_queue[client].accept;
    assign reject = g_queue[client].reject;
    assign issue = g_queue[client].issue;
    assign head_lba = {line_of(g_queue[client].head.lba), g_queue[client].accept_offset};

    // operations granted and not yet accepted or rejected
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= '0;
      end else if (reject) begin
        pending_r <= '0;
      end else begin
        pending_r <= pending_r + QUEUE_COUNT_W'(issue) - QUEUE_COUNT_W'(accept);
      end
    end

    assert property (i_req_valid[client] && !o_req_ready[client] |=> i_req_valid[client] && $stable(
        i_req[client]
    ))
    else $error("map request of client %0d dropped or changed before ready", client);

    assert property (push && i_req[client].op == MAP_TRIM |-> i_req[client].last >= offset_of(
        i_req[client].lba
    ))
    else $error("trim of client %0d ends before it starts", client);

    assert property (g_queue[client].count_r <= FULL &&
                     g_queue[client].issue_ahead_r <= g_queue[client].count_r)
    else $error("queue of client %0d out of range", client);

    assert property (accept || reject |-> pending_r != '0)
    else $error("client %0d decided at tag compare with nothing granted", client);

    assert property (issue |-> pending_r < FULL)
    else $error("client %0d granted with two operations still undecided", client);

    assert property (accept || reject |->
                     i_decided_id == g_queue[client].head.id && i_decided_lba == head_lba)
    else $error("client %0d decided out of order at tag compare", client);

    cover property (issue && pending_r != '0);
    cover property (reject && pending_r == FULL);
  end

  assert property (!(i_accept_valid && i_reject_valid))
  else $error("operation accepted and rejected together");

  assert property (i_accept_valid || i_reject_valid |-> int'(i_decided_client) < MAP_CLIENTS)
  else $error("decision for no client");

  assert property (disable iff (1'b0) !i_rst_n |-> o_req_ready == '0 && !o_op_valid)
  else $error("map request taken during reset");
`endif

endmodule
