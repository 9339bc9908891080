module dcf_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata
);

`ifdef DCF_SYNTH_MACROS
  localparam int MAX_FLOP_BITS = 4096;

  // Tiling picks the shape of least total area, where each macro also costs its periphery,
  // taken as 4,096 bits. This keeps a deep array from becoming dozens of small macros.
  localparam longint MACRO_OVERHEAD_BITS = 4096;

  localparam int NUM_SHAPES = 3;

  // shapes of the ASAP7 fakeregfile macros
  function automatic int shape_depth(int shape);
    case (shape)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 64;
      1: return 64;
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
  assign write = i_we && i_rst_n;

  // A read and a write of the same address in one cycle return the old word.
  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (write) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // no output hold on idle cycles, as in the macro
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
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
      check_armed_r <= !i_rst_n && int'(i_waddr) < DEPTH;
      check_addr_r  <= i_waddr;
      check_word_r  <= mem[i_waddr];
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

    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [ROW_WIDTH-1:0] write_row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide[ROWS];

    assign macro_raddr = MACRO_ADDR_WIDTH'(i_raddr);
    assign macro_waddr = MACRO_ADDR_WIDTH'(i_waddr);
    assign read_row = ROW_WIDTH'(i_raddr >> MACRO_ADDR_WIDTH);
    assign write_row = ROW_WIDTH'(i_waddr >> MACRO_ADDR_WIDTH);
    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic macro_re;
      logic macro_we;

      assign macro_re = i_re && (ROWS == 1 || read_row == row_index);
      assign macro_we = write && (ROWS == 1 || write_row == row_index);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_wide[row_index][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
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

  assert property (@(posedge i_clk) !$isunknown(i_re) && !$isunknown(i_we))
  else $error("RAM enable unknown");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> !$isunknown(
      i_raddr
  ) && int'(i_raddr) < DEPTH)
  else $error("RAM read address unknown or out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> !$isunknown(
      i_waddr
  ) && int'(i_waddr) < DEPTH)
  else $error("RAM write address unknown or out of range");

  // no write in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !write)
  else $error("RAM written in reset");

  cover property (@(posedge i_clk) i_re && i_we && i_raddr == i_waddr);
`endif

endmodule
