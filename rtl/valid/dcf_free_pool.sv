module dcf_free_pool
  import dcf_pkg::*;
#(
    parameter int NUM_SBS   = MAX_SBS,
    parameter int ALLOWANCE = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push_valid,
    input  logic    [SB_W-1:0] i_push_sb,
    input  logic    [  SB_W:0] i_reserve,
    input  logic               i_mounted,
    input  logic               i_hold,
    input  logic               i_req_valid,
    output logic               o_req_ready,
    input  stream_e            i_req_stream,
    input  logic               i_req_redrive,
    input  logic               i_req_checkpoint,
    output logic               o_grant_valid,
    output logic    [SB_W-1:0] o_grant_sb,
    output logic    [  SB_W:0] o_count,
    output logic               o_low
);

  localparam int ADDR_W = (NUM_SBS > 1) ? $clog2(NUM_SBS) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(NUM_SBS - 1);
  localparam logic [SB_W:0] CAPACITY = (SB_W + 1)'(NUM_SBS);

  logic [ADDR_W-1:0] head_r;
  logic [ADDR_W-1:0] tail_r;
  logic [    SB_W:0] count_r;
  logic [    SB_W:0] count_nxt;
  logic              grant_valid_r;
  logic [    SB_W:0] gc_floor;
  logic [    SB_W:0] host_floor;
  logic              allowed;
  logic              pop;
  logic [  SB_W-1:0] ram_rdata;

  // reserve rules
  assign gc_floor = i_reserve + (SB_W + 1)'(unsigned'(ALLOWANCE));
  assign host_floor = gc_floor + 1'b1;
  assign o_low = count_r <= host_floor;

  // A GC request for a re-drive destination may empty the reserve. Format and mount take their
  // superblocks whatever the thresholds, so they end at every legal setting of them.
  always_comb begin
    if (!i_mounted) begin
      allowed = count_r != '0;
    end else if (i_req_checkpoint) begin
      allowed = count_r > i_reserve;
    end else if (i_req_stream == STREAM_GC) begin
      allowed = count_r > gc_floor || (i_req_redrive && count_r != '0);
    end else begin
      allowed = count_r > host_floor;
    end
  end
  assign o_req_ready = i_rst_n && !i_clear && !i_hold && allowed;
  assign pop = i_req_valid && o_req_ready;

  // pointers and count
  always_comb begin
    count_nxt = count_r;
    if (i_push_valid && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !i_push_valid) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      grant_valid_r <= 1'b0;
    end else begin
      if (i_push_valid) begin
        tail_r <= (tail_r == LAST_ADDR) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= (head_r == LAST_ADDR) ? '0 : head_r + 1'b1;
      end
      count_r <= count_nxt;
      grant_valid_r <= pop;
    end
  end

  dcf_ram_1r1w #(
      .DEPTH(NUM_SBS),
      .WIDTH(SB_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (pop),
      .i_raddr(head_r),
      .o_rdata(ram_rdata),
      .i_we   (i_push_valid),
      .i_waddr(tail_r),
      .i_wdata(i_push_sb)
  );

  assign o_grant_valid = grant_valid_r;
  assign o_grant_sb = ram_rdata;
  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_push_valid |-> count_r != CAPACITY || pop)
  else $error("free pool overflow");

  assert property (i_push_valid |-> int'(i_push_sb) < NUM_SBS)
  else $error("free pool push of superblock %0d", i_push_sb);

  assert property (i_req_valid |-> i_req_stream inside {STREAM_HOT, STREAM_COLD, STREAM_GC})
  else $error("pool request from an unknown stream");

  assert property (pop |-> count_r != '0 && (!i_mounted ||
                   ((count_r > i_reserve || i_req_redrive) &&
                    (i_req_checkpoint || i_req_redrive || count_r > gc_floor) &&
                    (i_req_checkpoint || i_req_stream == STREAM_GC || count_r > host_floor))))
  else $error("grant breaks the reserve rule");

  assert property (i_req_checkpoint |-> !i_req_redrive)
  else $error("checkpoint request marked as a re-drive");

  assert property (count_r <= CAPACITY)
  else $error("free pool count above capacity");

  assert property (i_push_valid && pop |-> count_r != '0)
  else $error("push and pop of an empty pool in one cycle");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_req_ready)
  else $error("pool request taken in reset");

  cover property (i_req_valid && !o_req_ready && i_req_stream != STREAM_GC && count_r > i_reserve);
  cover property (pop && i_req_stream == STREAM_GC && !i_req_checkpoint && count_r == host_floor);
  cover property (pop && i_req_checkpoint && count_r <= gc_floor);
  cover property (pop && !i_mounted && count_r <= i_reserve);
`endif

endmodule
