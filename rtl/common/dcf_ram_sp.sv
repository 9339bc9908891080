module dcf_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

`ifdef DCF_SYNTH_MACROS
  localparam int MAX_FLOP_BITS = 4096;

  // Tiling picks the shape of least total area, where each macro also costs its periphery,
  // taken as 4,096 bits. This keeps a deep array from becoming dozens of small macros.
  localparam longint MACRO_OVERHEAD_BITS = 4096;

  localparam int NUM_SHAPES = 15;

  // shapes of the ASAP7 fakeram macros
  function automatic int shape_depth(int shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 64;
      13: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 34;
      3: return 32;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      8: return 21;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 22;
      13: return 20;
      default: return 46;
    endcase
  endfunction

  function automatic int best_shape();
    int best = 0;
    longint best_cost = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      longint rows = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
      longint cols = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
      longint cost = rows * cols * (shape_depth(shape) * shape_width(shape) + MACRO_OVERHEAD_BITS);
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) > MAX_FLOP_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic write;

  // Writes are gated with reset because the enables come from control state that is not yet
  // reset in the first cycle of a reset.
  assign write = i_en && i_we && i_rst_n;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // The macro returns the old word on a write and does not hold its output on an idle
    // cycle, so the model does the same and drives X when the port was idle.
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        o_rdata <= mem[i_addr];
        if (write) begin
          mem[i_addr] <= i_wdata;
        end
      end else begin
        o_rdata <= 'x;
      end
    end

`ifndef SYNTHESIS
    // no earlier edge to compare with at the first one
    logic                  check_armed_r = 1'b0;
    logic [ADDR_WIDTH-1:0] check_addr_r;
    logic [     WIDTH-1:0] check_word_r;

    // The word at the write address before an edge in reset, compared at the next edge. An
    // immediate assertion at the edge reads one word; a concurrent one would sample the whole
    // array on every evaluation of a simulation.
    always_ff @(posedge i_clk) begin
      check_armed_r <= !i_rst_n && int'(i_addr) < DEPTH;
      check_addr_r  <= i_addr;
      check_word_r  <= mem[i_addr];
      if (check_armed_r) begin
        assert (mem[check_addr_r] == check_word_r)
        else $error("RAM word changed in reset");
      end
    end
`endif

  end else begin : g_macro

`ifdef DCF_SYNTH_MACROS
    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] row_r;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide[ROWS];

    assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
    assign row = ROW_WIDTH'(i_addr >> MACRO_ADDR_WIDTH);
    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic macro_en;

      assign macro_en = i_en && (ROWS == 1 || row == row_index);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_wide[row_index][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          8: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          9: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          10: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          11: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          12: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          13: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          14: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_en),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
`endif

  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1 && ADDR_WIDTH == $clog2(DEPTH))
    else $fatal(1, "bad RAM shape");
  end

  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_we) && !$isunknown(i_addr))
  else $error("RAM access with unknown control");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> int'(i_addr) < DEPTH)
  else $error("RAM address out of range");

  // no write in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !write)
  else $error("RAM written in reset");
`endif

endmodule
