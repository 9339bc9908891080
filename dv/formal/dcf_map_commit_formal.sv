module dcf_map_commit_formal
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input back_t             i_c,
    input logic              i_record_ready,
    input logic              i_valid_op_ready,
    input logic              i_seq_load,
    input logic  [SEQ_W-1:0] i_seq_start
);

`ifdef FORMAL
  localparam int COUNT_W = 2;

  logic                init_r = 1'b1;
  back_t               c_r;
  logic                stall;
  logic                commit_return;
  logic                resp_valid;
  logic                record_valid;
  logic                valid_op_valid;
  logic                entry_op;
  logic                changes;
  logic                moves;

  // handshakes of the operation now at commit
  logic  [COUNT_W-1:0] records_r;
  logic  [COUNT_W-1:0] valid_ops_r;
  logic  [COUNT_W-1:0] records_now;
  logic  [COUNT_W-1:0] valid_ops_now;
  logic                resp_due_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // commit stage register, held while the stage stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_r <= '0;
    end else if (!stall) begin
      c_r <= i_c;
    end
  end

  dcf_map_commit u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_c             (c_r),
      .o_stall         (stall),
      .o_return        (commit_return),
      .o_resp_valid    (resp_valid),
      .o_resp          (),
      .o_record_valid  (record_valid),
      .i_record_ready  (i_record_ready),
      .o_record        (),
      .o_valid_op_valid(valid_op_valid),
      .i_valid_op_ready(i_valid_op_ready),
      .o_valid_op      (),
      .o_seq_next      (),
      .i_seq_load      (i_seq_load),
      .i_seq_start     (i_seq_start)
  );

  assign entry_op = c_r.valid && (c_r.path == PATH_HIT || c_r.path == PATH_REPLAY);
  assign changes = entry_op && c_r.changed;
  assign moves = changes && (mapped(c_r.previous) || mapped(c_r.entry));
  assign records_now = records_r + COUNT_W'(record_valid && i_record_ready);
  assign valid_ops_now = valid_ops_r + COUNT_W'(valid_op_valid && i_valid_op_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !stall) begin
      records_r   <= '0;
      valid_ops_r <= '0;
    end else begin
      records_r   <= records_now;
      valid_ops_r <= valid_ops_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_due_r <= 1'b0;
    end else begin
      resp_due_r <= commit_return;
    end
  end

  // environment
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_seq_load || !c_r.valid);
  end

  // Every operation leaves commit once, with one record if it changed its entry, one
  // valid-tracker operation if that change moved a mapped PPA, and its result one cycle later.
  always_comb begin
    if (!init_r && i_rst_n) begin
      if (c_r.valid && !stall) begin
        assert (commit_return == entry_op);
        assert (records_now == COUNT_W'(changes));
        assert (valid_ops_now == COUNT_W'(moves));
      end
      if (stall) begin
        assert (changes);
        assert (records_now <= 1 && valid_ops_now <= 1);
        assert (!commit_return);
      end
      if (!c_r.valid) begin
        assert (!commit_return && !record_valid && !valid_op_valid);
      end
      assert (records_r == COUNT_W'(u_commit.record_sent_r));
      // a change that moves no PPA counts as sent without a handshake
      assert (valid_ops_r == COUNT_W'(u_commit.valid_op_sent_r && moves));
      assert (resp_valid == resp_due_r);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (c_r.valid && !stall && records_r == 1 && valid_ops_r == 0);
    end
  end
`endif

endmodule
