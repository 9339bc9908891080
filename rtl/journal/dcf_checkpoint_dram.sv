module dcf_checkpoint_dram
  import dcf_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [  DRAM_PAGE_W-1:0] i_bad_block_page,
    input  logic        [  DRAM_PAGE_W-1:0] i_scratch_page,
    input  logic                            i_valid,
    input  logic        [              2:0] i_op,
    input  logic        [         SB_W-1:0] i_sb,
    output logic                            o_done,
    output logic                            o_error,
    output logic        [MEMBER_MASK_W-1:0] o_bad,
    output logic        [              7:0] o_entry_index,
    input  logic        [   AXI_DATA_W-1:0] i_entry,
    input  logic        [     MAX_DIES-1:0] i_excluded,
    input  logic        [        SEQ_W-1:0] i_root_seq,
    output logic                            o_ar_valid,
    input  logic                            i_ar_ready,
    output dram_cmd_t                       o_ar,
    input  logic                            i_r_valid,
    output logic                            o_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // one read at a time, so the tag is not needed
    input  dram_rbeat_t                     i_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_aw_valid,
    input  logic                            i_aw_ready,
    output dram_cmd_t                       o_aw,
    output logic                            o_w_valid,
    input  logic                            i_w_ready,
    output dram_wbeat_t                     o_w,
    input  logic                            i_b_valid,
    output logic                            o_b_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // one write at a time, so the tag is not needed
    input  dram_bresp_t                     i_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  // operations
  localparam logic [2:0] OP_MASK = 3'd0;
  localparam logic [2:0] OP_PAGE = 3'd1;
  localparam logic [2:0] OP_EXCLUDE = 3'd2;
  localparam logic [2:0] OP_SEQ = 3'd3;
  localparam logic [2:0] OP_TABLE = 3'd4;

  localparam logic [AXI_ADDR_W-1:0] EXCLUDE_OFFSET = AXI_ADDR_W'(94 * 16);
  localparam int SEQ_LSB = 80;
  localparam logic [AXI_LEN_W-1:0] PAGE_LEN = AXI_LEN_W'(255);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_AR,
    STEP_R,
    STEP_AW,
    STEP_W,
    STEP_B,
    STEP_DONE
  } step_e;

  step_e                  step_r;
  logic  [           2:0] op_r;
  logic  [      SB_W-1:0] sb_r;
  logic                   beat_r;
  logic  [           7:0] index_r;
  logic  [AXI_DATA_W-1:0] header_r;
  logic  [AXI_ADDR_W-1:0] staging_addr;
  logic                   w_last;

  assign staging_addr = {i_scratch_page + SCRATCH_ROOT_STAGING, 12'h000};
  assign w_last = (op_r != OP_PAGE) || index_r == 8'hff;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= STEP_IDLE;
      o_error <= 1'b0;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          if (i_valid) begin
            o_error <= 1'b0;
            step_r  <= (i_op == OP_MASK || i_op == OP_SEQ) ? STEP_AR : STEP_AW;
          end
        end
        STEP_AR: if (i_ar_ready) step_r <= STEP_R;
        STEP_R: begin
          if (i_r_valid && i_r.last) begin
            step_r <= (op_r == OP_SEQ) ? STEP_AW : STEP_DONE;
          end
        end
        STEP_AW: if (i_aw_ready) step_r <= STEP_W;
        STEP_W: if (i_w_ready && w_last) step_r <= STEP_B;
        STEP_B: if (i_b_valid) step_r <= STEP_DONE;
        STEP_DONE: step_r <= STEP_IDLE;
        default: step_r <= STEP_IDLE;
      endcase

      if (step_r != STEP_IDLE) begin
        if (i_r_valid && i_r.resp != AXI_RESP_OKAY) begin
          o_error <= 1'b1;
        end
        if (i_b_valid && i_b.resp != AXI_RESP_OKAY) begin
          o_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_IDLE && i_valid) begin
      op_r <= i_op;
      sb_r <= i_sb;
    end
  end

  // read beats: the two words of a bad-block row or the root header
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_AR) begin
      beat_r <= 1'b0;
    end else if (step_r == STEP_R && i_r_valid) begin
      beat_r <= 1'b1;
      if (op_r == OP_SEQ) begin
        header_r <= i_r.data;
      end else if (beat_r) begin
        o_bad[AXI_DATA_W+:AXI_DATA_W] <= i_r.data;
      end else begin
        o_bad[AXI_DATA_W-1:0] <= i_r.data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_AW) begin
      index_r <= '0;
    end else if (step_r == STEP_W && i_w_ready) begin
      index_r <= index_r + 1'b1;
    end
  end

  always_comb begin
    o_ar = '0;
    o_ar.addr = staging_addr;
    if (op_r == OP_MASK) begin
      o_ar.addr = {i_bad_block_page, 12'h000} + AXI_ADDR_W'({sb_r, 5'd0});
      o_ar.len  = AXI_LEN_W'(1);
    end
  end

  always_comb begin
    o_aw = '0;
    o_aw.addr = staging_addr;
    case (op_r)
      OP_PAGE: o_aw.len = PAGE_LEN;
      OP_EXCLUDE: o_aw.addr = staging_addr + EXCLUDE_OFFSET;
      OP_TABLE: o_aw.addr = {i_scratch_page, 12'h000} + AXI_ADDR_W'({sb_r, 4'd0});
      default: o_aw.len = '0;
    endcase
  end

  always_comb begin
    o_w = '0;
    o_w.strb = '1;
    o_w.last = w_last;
    case (op_r)
      OP_PAGE, OP_TABLE: o_w.data = i_entry;
      OP_EXCLUDE: o_w.data = AXI_DATA_W'(i_excluded);
      default: begin
        o_w.data = header_r;
        o_w.data[SEQ_LSB+:SEQ_W] = i_root_seq;
      end
    endcase
  end

  assign o_entry_index = index_r;
  assign o_ar_valid = step_r == STEP_AR && i_rst_n;
  assign o_r_ready = i_rst_n;
  assign o_aw_valid = step_r == STEP_AW && i_rst_n;
  assign o_w_valid = step_r == STEP_W && i_rst_n;
  assign o_b_ready = i_rst_n;
  assign o_done = step_r == STEP_DONE && i_rst_n;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_valid |-> step_r == STEP_IDLE)
  else $error("checkpoint DRAM request while busy");

  assert property (i_r_valid |-> step_r == STEP_R)
  else $error("checkpoint read data with no read outstanding");

  assert property (i_b_valid |-> step_r == STEP_B)
  else $error("checkpoint write response with no write outstanding");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ar_valid && !o_aw_valid && !o_w_valid && !o_done)
  else $error("checkpoint DRAM client active during reset");
`endif

endmodule
