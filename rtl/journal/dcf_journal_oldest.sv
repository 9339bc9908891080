module dcf_journal_oldest
  import dcf_pkg::*;
  import dcf_journal_pkg::*;
#(
    parameter int N      = 8,
    parameter int STAGES = (N > 1) ? $clog2(N) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [    N-1:0]            i_valid,
    input  logic [    N-1:0][SEQ_W-1:0] i_seq,
    output logic                        o_valid,
    output logic [SEQ_W-1:0]            o_seq
);

  localparam int WIDTH = 1 << STAGES;

  // level 0 is the leaves, level s + 1 is registered from level s
  logic             valid[STAGES+1][WIDTH];
  logic [SEQ_W-1:0] seq  [STAGES+1][WIDTH];

  for (genvar leaf = 0; leaf < WIDTH; leaf++) begin : g_leaf
    if (leaf < N) begin : g_used
      assign valid[0][leaf] = i_valid[leaf];
      assign seq[0][leaf]   = i_seq[leaf];
    end else begin : g_spare
      assign valid[0][leaf] = 1'b0;
      assign seq[0][leaf]   = '0;
    end
  end

  // one comparison per stage
  for (genvar level = 0; level < STAGES; level++) begin : g_level
    localparam int NODES = WIDTH >> (level + 1);

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic take_right;

      assign take_right = valid[level][2*node+1] && (!valid[level][2*node] || seq_older(
          seq[level][2*node+1], seq[level][2*node]
      ));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid[level+1][node] <= 1'b0;
        end else begin
          valid[level+1][node] <= valid[level][2*node] || valid[level][2*node+1];
        end
      end

      always_ff @(posedge i_clk) begin
        seq[level+1][node] <= take_right ? seq[level][2*node+1] : seq[level][2*node];
      end
    end

    for (genvar node = NODES; node < WIDTH; node++) begin : g_spare
      assign valid[level+1][node] = 1'b0;
      assign seq[level+1][node]   = '0;
    end
  end

  assign o_valid = valid[STAGES][0];
  assign o_seq   = seq[STAGES][0];

endmodule
