module dcf_cmd_conflict
  import dcf_pkg::*;
  import dcf_frontend_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_check_valid,
    input logic [  TAG_W-1:0] i_check_tag,
    input logic               i_check_ranged,
    input logic               i_check_modifies,
    input logic [RANGE_W-1:0] i_check_lba,
    input logic [RANGE_W-1:0] i_check_end,

    input logic [RANGE_W-1:0] i_lba     [CMDS],
    input logic [RANGE_W-1:0] i_end     [CMDS],
    input logic [   CMDS-1:0] i_modifies,
    input logic [   CMDS-1:0] i_blocking,
    input logic [   CMDS-1:0] i_waiting,

    input logic             i_retire_valid,
    input logic [TAG_W-1:0] i_retire_tag,

    output logic                    o_admit_valid,
    output logic [       TAG_W-1:0] o_admit_tag,
    output logic                    o_admit_ranged,
    output logic [WAIT_COUNT_W-1:0] o_admit_count,

    output logic [ CMDS-1:0] o_release,
    output logic             o_unblock_valid,
    output logic [TAG_W-1:0] o_unblock_tag
);

  localparam int GROUP = 16;
  localparam int GROUPS = CMDS / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int SUM_W = $clog2(CMDS + 1);

  function automatic logic overlaps(
      input logic [RANGE_W-1:0] a_lba, input logic [RANGE_W-1:0] a_end,
      input logic [RANGE_W-1:0] b_lba, input logic [RANGE_W-1:0] b_end);
    return a_lba < b_end && b_lba < a_end;
  endfunction

  logic retire1_valid_r;
  logic [TAG_W-1:0] retire1_tag_r;
  logic retire2_valid_r;
  logic [TAG_W-1:0] retire2_tag_r;
  logic [RANGE_W-1:0] retire2_lba_r;
  logic [RANGE_W-1:0] retire2_end_r;
  logic retire2_modifies_r;
  logic [CMDS-1:0] retiring;

  logic [CMDS-1:0] conflict;
  logic count1_valid_r;
  logic [TAG_W-1:0] count1_tag_r;
  logic count1_ranged_r;
  logic [CMDS-1:0] count1_vector_r;
  logic [CMDS-1:0] count1_vector;
  logic count2_valid_r;
  logic [TAG_W-1:0] count2_tag_r;
  logic count2_ranged_r;
  logic [CMDS-1:0] count2_vector_r;
  logic [GROUP_COUNT_W-1:0] count2_partial_r[GROUPS];
  logic [SUM_W-1:0] count2_sum;

  // The retire of an older command can land while a new command is between its compare and
  // its admit, when the new entry is not yet waiting and so misses the release. Each stage
  // therefore drops the bit of the command retiring in that cycle.
  always_comb begin
    retiring = '0;
    retiring[retire2_tag_r] = retire2_valid_r;
  end

  // retire fetch and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire1_valid_r <= 1'b0;
      retire2_valid_r <= 1'b0;
    end else begin
      retire1_valid_r <= i_retire_valid && i_blocking[i_retire_tag];
      retire2_valid_r <= retire1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    retire1_tag_r <= i_retire_tag;
    retire2_tag_r <= retire1_tag_r;
    retire2_lba_r <= i_lba[retire1_tag_r];
    retire2_end_r <= i_end[retire1_tag_r];
    retire2_modifies_r <= i_modifies[retire1_tag_r];
  end

  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      conflict[entry] = i_blocking[entry] && !retiring[entry] &&
          (i_check_modifies || i_modifies[entry]) &&
          overlaps(i_check_lba, i_check_end, i_lba[entry], i_end[entry]);

      o_release[entry] = retire2_valid_r && i_waiting[entry] &&
          (retire2_modifies_r || i_modifies[entry]) &&
          overlaps(retire2_lba_r, retire2_end_r, i_lba[entry], i_end[entry]);
    end
  end

  assign o_unblock_valid = retire2_valid_r;
  assign o_unblock_tag   = retire2_tag_r;

  // compare stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count1_valid_r <= 1'b0;
      count2_valid_r <= 1'b0;
    end else begin
      count1_valid_r <= i_check_valid;
      count2_valid_r <= count1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    count1_tag_r    <= i_check_tag;
    count1_ranged_r <= i_check_ranged;
    count1_vector_r <= i_check_ranged ? conflict : '0;
  end

  // partial counts
  assign count1_vector = count1_vector_r & ~retiring;

  always_ff @(posedge i_clk) begin
    count2_tag_r    <= count1_tag_r;
    count2_ranged_r <= count1_ranged_r;
    count2_vector_r <= count1_vector;
    for (int group = 0; group < GROUPS; group++) begin
      count2_partial_r[group] <=
          GROUP_COUNT_W'(unsigned'($countones(count1_vector[group*GROUP+:GROUP])));
    end
  end

  // total and admit
  always_comb begin
    count2_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      count2_sum = count2_sum + SUM_W'(count2_partial_r[group]);
    end
    count2_sum = count2_sum - SUM_W'(|(count2_vector_r & retiring));
  end

  assign o_admit_valid  = count2_valid_r;
  assign o_admit_tag    = count2_tag_r;
  assign o_admit_ranged = count2_ranged_r;
  assign o_admit_count  = WAIT_COUNT_W'(count2_sum);

`ifndef SYNTHESIS
  initial begin
    assert (CMDS % GROUP == 0)
    else $fatal(1, "table size not a multiple of the count group");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (count2_valid_r |-> count2_sum < SUM_W'(unsigned'(CMDS)))
  else $error("conflict count out of range");

  assert property (i_check_valid |-> !i_blocking[i_check_tag])
  else $error("command compared against itself");

  assert property (retire2_valid_r |-> !i_waiting[retire2_tag_r])
  else $error("retiring command still waits");

  assert property (i_retire_valid |=> !i_retire_valid || retire1_tag_r != i_retire_tag)
  else $error("same command retired twice in a row");

  assert property (count2_valid_r |-> count2_ranged_r || count2_vector_r == '0)
  else $error("flush picked up a conflict");
`endif

endmodule
