module dcf_map_oplist
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_append_valid,
    input  logic                                 i_append_new,
    input  logic    [  MSHR_W-1:0]               i_append_mshr,
    input  map_op_t                              i_append_op,
    input  logic                                 i_pop_valid,
    input  logic    [  MSHR_W-1:0]               i_pop_mshr,
    output logic                                 o_pop_last,
    output map_op_t                              o_pop_op,
    output logic    [OP_INDEX_W:0]               o_free_count,
    output logic    [   MSHRS-1:0][OP_INDEX_W:0] o_length
);

  logic [            OPS-1:0]                 free_r;
  logic [       OP_INDEX_W:0]                 free_count_r;
  logic [     OP_INDEX_W-1:0]                 free_index;
  logic [            OPS-1:0][OP_INDEX_W-1:0] next_r;
  logic [          MSHRS-1:0][OP_INDEX_W-1:0] head_r;
  logic [          MSHRS-1:0][OP_INDEX_W-1:0] tail_r;
  logic [          MSHRS-1:0][  OP_INDEX_W:0] length_r;
  logic [     OP_INDEX_W-1:0]                 pop_entry;
  logic                                       append_same;
  logic [$bits(map_op_t)-1:0]                 read_data;

  // lowest free entry
  always_comb begin
    free_index = '0;
    for (int entry = OPS - 1; entry >= 0; entry--) begin
      if (free_r[entry]) begin
        free_index = OP_INDEX_W'(unsigned'(entry));
      end
    end
  end

  // An append lands before a pop in the same cycle, so a list with one entry that is joined
  // as its last entry leaves does not end.
  assign pop_entry   = head_r[i_pop_mshr];
  assign append_same = i_append_valid && !i_append_new && i_append_mshr == i_pop_mshr;
  assign o_pop_last  = length_r[i_pop_mshr] == 1 && !append_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      free_count_r <= (OP_INDEX_W + 1)'(OPS);
      length_r <= '0;
    end else begin
      if (i_append_valid) begin
        free_r[free_index] <= 1'b0;
      end
      if (i_pop_valid) begin
        free_r[pop_entry] <= 1'b1;
      end
      free_count_r <= free_count_r - (OP_INDEX_W + 1)'(i_append_valid) +
          (OP_INDEX_W + 1)'(i_pop_valid);

      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_append_valid && i_append_mshr == MSHR_W'(unsigned'(mshr)) && i_pop_valid &&
            i_pop_mshr == MSHR_W'(unsigned'(mshr))) begin
          length_r[mshr] <= length_r[mshr];
        end else if (i_append_valid && i_append_mshr == MSHR_W'(unsigned'(mshr))) begin
          length_r[mshr] <= i_append_new ? (OP_INDEX_W + 1)'(1) : length_r[mshr] + 1'b1;
        end else if (i_pop_valid && i_pop_mshr == MSHR_W'(unsigned'(mshr))) begin
          length_r[mshr] <= length_r[mshr] - 1'b1;
        end
      end
    end
  end

  // links
  always_ff @(posedge i_clk) begin
    if (i_append_valid) begin
      tail_r[i_append_mshr] <= free_index;
      if (i_append_new) begin
        head_r[i_append_mshr] <= free_index;
      end else begin
        next_r[tail_r[i_append_mshr]] <= free_index;
      end
    end
    if (i_pop_valid) begin
      head_r[i_pop_mshr] <= (length_r[i_pop_mshr] == 1) ? free_index : next_r[pop_entry];
    end
  end

  dcf_ram_1r1w #(
      .DEPTH(OPS),
      .WIDTH($bits(map_op_t))
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_pop_valid),
      .i_raddr(pop_entry),
      .o_rdata(read_data),
      .i_we   (i_append_valid),
      .i_waddr(free_index),
      .i_wdata(i_append_op)
  );

  assign o_pop_op = map_op_t'(read_data);
  assign o_free_count = free_count_r;
  assign o_length = length_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_append_valid |-> free_count_r != '0 && free_r[free_index])
  else $error("append with no free list entry");

  assert property (i_pop_valid |-> length_r[i_pop_mshr] != '0 && !free_r[pop_entry])
  else $error("pop from an empty waiting list");

  assert property (i_append_valid && i_append_new |-> length_r[i_append_mshr] == '0)
  else $error("new waiting list over a live one");

  assert property (i_append_valid && !i_append_new |-> length_r[i_append_mshr] != '0)
  else $error("join to a list that has ended");

  assert property (free_count_r == (OP_INDEX_W + 1)'(unsigned'($countones(free_r))))
  else $error("free count out of step with the free entries");

  assert property ($countones(free_r) + length_sum(length_r) == OPS)
  else $error("list entries lost or counted twice");

  function automatic int length_sum(input logic [MSHRS-1:0][OP_INDEX_W:0] lengths);
    int sum = 0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      sum += int'(lengths[mshr]);
    end
    return sum;
  endfunction
`endif

endmodule
