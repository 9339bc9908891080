module dcf_health_refresh
  import dcf_pkg::*;
  import dcf_health_pkg::*;
#(
    parameter int ROOM_W = CANDIDATE_ROOM_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_cross_valid,
    input  logic         [  SB_W-1:0] i_cross_sb,
    input  logic                      i_corrected_valid,
    input  logic         [  SB_W-1:0] i_corrected_sb,
    input  logic         [ROOM_W-1:0] i_reserved,
    output logic         [ROOM_W-1:0] o_room,
    input  logic                      i_erase_valid,
    input  logic         [  SB_W-1:0] i_erase_sb,
    output logic                      o_sb_read_valid,
    input  logic                      i_sb_read_ready,
    output logic         [  SB_W-1:0] o_sb_read_sb,
    input  logic                      i_sb_report_valid,
    input  sb_report_t                i_sb_report,
    output logic                      o_refresh_valid,
    input  logic                      i_refresh_ready,
    output refresh_req_t              o_refresh,
    output logic                      o_idle
);

  localparam int RECENT_W = $clog2(RECENT_REQUESTS);

  typedef enum logic [1:0] {
    STEP_IDLE = 2'd0,
    STEP_READ = 2'd1,
    STEP_WAIT = 2'd2,
    STEP_SEND = 2'd3
  } step_e;

  step_e                                           step_r;
  step_e                                           step_nxt;
  logic                                            push;
  logic  [                     SB_W-1:0]           push_sb;
  logic                                            push_ready;
  logic                                            head_valid;
  logic  [                     SB_W-1:0]           head_sb;
  logic                                            pop;
  logic  [$clog2(CANDIDATE_DEPTH+1)-1:0]           count;
  logic                                            cross_take;
  logic                                            corrected_take;
  logic  [          SB_GENERATION_W-1:0]           generation_r;
  logic  [          RECENT_REQUESTS-1:0]           recent_valid_r;
  logic  [          RECENT_REQUESTS-1:0][SB_W-1:0] recent_sb_r;
  logic  [                 RECENT_W-1:0]           recent_next_r;
  logic                                            insert;

  function automatic logic recent_hit(input logic [RECENT_REQUESTS-1:0] valid,
                                      input logic [RECENT_REQUESTS-1:0][SB_W-1:0] sbs,
                                      input logic [SB_W-1:0] sb);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < RECENT_REQUESTS; entry++) begin
      if (valid[entry] && sbs[entry] == sb) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // candidates; a crossing always has its place, a corrected-bit event only spare room
  assign o_room = ROOM_W'(unsigned'(CANDIDATE_DEPTH)) - ROOM_W'(count);
  assign cross_take = i_cross_valid && !recent_hit(recent_valid_r, recent_sb_r, i_cross_sb);
  assign corrected_take = i_corrected_valid && !i_cross_valid && !recent_hit(
      recent_valid_r, recent_sb_r, i_corrected_sb
  ) && (32'(o_room) > 32'(i_reserved) + 1);
  assign push = cross_take || corrected_take;
  assign push_sb = cross_take ? i_cross_sb : i_corrected_sb;

  dcf_fifo #(
      .WIDTH(SB_W),
      .DEPTH(CANDIDATE_DEPTH)
  ) u_candidates (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(push_ready),
      .i_data (push_sb),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head_sb),
      .o_count(count)
  );

  // generation from the tracker, then the request
  always_comb begin
    step_nxt = step_r;
    pop = 1'b0;
    insert = 1'b0;
    case (step_r)
      STEP_IDLE: begin
        if (head_valid) begin
          if (recent_hit(recent_valid_r, recent_sb_r, head_sb)) begin
            pop = 1'b1;
          end else begin
            step_nxt = STEP_READ;
          end
        end
      end
      STEP_READ: begin
        if (i_sb_read_ready) begin
          step_nxt = STEP_WAIT;
        end
      end
      STEP_WAIT: begin
        if (i_sb_report_valid) begin
          step_nxt = STEP_SEND;
        end
      end
      STEP_SEND: begin
        if (i_refresh_ready) begin
          pop = 1'b1;
          insert = !(i_erase_valid && i_erase_sb == head_sb);
          step_nxt = STEP_IDLE;
        end
      end
      default: begin
        step_nxt = STEP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else begin
      step_r <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_WAIT && i_sb_report_valid) begin
      generation_r <= i_sb_report.info.generation;
    end
  end

  assign o_sb_read_valid = i_rst_n && step_r == STEP_READ;
  assign o_sb_read_sb = head_sb;
  assign o_refresh_valid = i_rst_n && step_r == STEP_SEND;
  assign o_refresh = '{sb: head_sb, generation: generation_r};

  // superblocks requested since their last erase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
      recent_next_r  <= '0;
    end else begin
      for (int entry = 0; entry < RECENT_REQUESTS; entry++) begin
        if (i_erase_valid && recent_sb_r[entry] == i_erase_sb) begin
          recent_valid_r[entry] <= 1'b0;
        end
      end
      if (insert) begin
        recent_valid_r[recent_next_r] <= 1'b1;
        recent_next_r <= recent_next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      recent_sb_r[recent_next_r] <= head_sb;
    end
  end

  assign o_idle = step_r == STEP_IDLE && !head_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (push |-> push_ready)
  else $error("refresh candidate queue overflow");

  assert property (step_r == STEP_WAIT && i_sb_report_valid |-> i_sb_report.sb == head_sb)
  else $error("superblock report names another superblock");

  assert property (step_r != STEP_IDLE |-> head_valid)
  else $error("refresh step with no candidate");

  assert property (o_refresh_valid && !i_refresh_ready |=> o_refresh_valid && $stable(o_refresh))
  else $error("refresh request changed while waiting");

  assert property (o_sb_read_valid && !i_sb_read_ready |=> o_sb_read_valid && $stable(o_sb_read_sb))
  else $error("superblock read changed while waiting");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_refresh_valid && !o_sb_read_valid)
  else $error("refresh handshake open during reset");
`endif

endmodule
