module dcf_cmd_table
  import dcf_pkg::*;
  import dcf_frontend_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_insert_valid,
    input logic     [TAG_W-1:0] i_insert_tag,
    input host_op_e             i_insert_op,
    input logic     [LBA_W-1:0] i_insert_lba,
    input logic     [NLB_W-1:0] i_insert_nlb,
    input logic                 i_insert_cold,

    input logic               i_end_valid,
    input logic [  TAG_W-1:0] i_end_tag,
    input logic [RANGE_W-1:0] i_end,

    input logic             i_drop_valid,
    input logic [TAG_W-1:0] i_drop_tag,

    input logic             i_block_valid,
    input logic [TAG_W-1:0] i_block_tag,

    input logic                    i_admit_valid,
    input logic [       TAG_W-1:0] i_admit_tag,
    input logic [WAIT_COUNT_W-1:0] i_admit_count,

    input logic [ CMDS-1:0] i_release,
    input logic             i_unblock_valid,
    input logic [TAG_W-1:0] i_unblock_tag,

    input logic             i_handle_take_valid,
    input logic [TAG_W-1:0] i_handle_take_tag,
    input logic [ CMDS-1:0] i_lookup_issue,
    input logic             i_trim_issue_valid,
    input logic [TAG_W-1:0] i_trim_issue_tag,
    input logic [NLB_W-1:0] i_trim_issued,

    input logic                     i_block_done_valid,
    input logic         [TAG_W-1:0] i_block_done_tag,
    input logic                     i_result_sent_valid,
    input logic         [TAG_W-1:0] i_result_sent_tag,
    input host_status_e             i_result_sent_status,
    input logic                     i_trim_resp_valid,
    input logic         [TAG_W-1:0] i_trim_resp_tag,
    input logic                     i_flush_done_valid,
    input logic         [TAG_W-1:0] i_flush_done_tag,

    input logic [ CMDS-1:0] i_cpl_pick,
    input logic             i_retire_valid,
    input logic [TAG_W-1:0] i_retire_tag,

    output cmd_state_e                 o_state   [CMDS],
    output host_op_e                   o_op      [CMDS],
    output logic         [  LBA_W-1:0] o_lba     [CMDS],
    output logic         [RANGE_W-1:0] o_end     [CMDS],
    output logic         [  NLB_W-1:0] o_nlb     [CMDS],
    output logic         [   CMDS-1:0] o_cold,
    output logic         [  NLB_W-1:0] o_issued  [CMDS],
    output host_status_e               o_status  [CMDS],
    output logic         [   CMDS-1:0] o_blocking,
    output logic         [   CMDS-1:0] o_modifies
);

  cmd_state_e state_r[CMDS];
  host_op_e op_r[CMDS];
  logic [LBA_W-1:0] lba_r[CMDS];
  logic [RANGE_W-1:0] end_r[CMDS];
  logic [NLB_W-1:0] nlb_r[CMDS];
  logic [CMDS-1:0] cold_r;
  logic [NLB_W-1:0] issued_r[CMDS];
  logic [NLB_W-1:0] done_r[CMDS];
  logic [WAIT_COUNT_W-1:0] count_r[CMDS];
  host_status_e status_r[CMDS];
  logic [CMDS-1:0] blocking_r;

  for (genvar entry = 0; entry < CMDS; entry++) begin : g_entry
    localparam logic [TAG_W-1:0] TAG = TAG_W'(entry);

    cmd_state_e state_nxt;
    logic [WAIT_COUNT_W-1:0] count_nxt;
    logic [NLB_W-1:0] issued_nxt;
    logic [NLB_W-1:0] done_nxt;
    host_status_e status_nxt;
    logic result_sent;
    logic insert;
    logic admit;
    logic finished;

    assign insert = i_insert_valid && i_insert_tag == TAG;
    assign admit = i_admit_valid && i_admit_tag == TAG;
    assign finished = op_r[entry] != HOST_FLUSH && done_r[entry] == nlb_r[entry];
    assign result_sent = i_result_sent_valid && i_result_sent_tag == TAG;

    // read completion takes the worst result
    always_comb begin
      status_nxt = status_r[entry];
      if (insert) begin
        status_nxt = STATUS_OK;
      end else if (result_sent && i_result_sent_status == STATUS_UNCORRECTABLE) begin
        status_nxt = STATUS_UNCORRECTABLE;
      end else if (result_sent && i_result_sent_status == STATUS_POISONED &&
                   status_r[entry] != STATUS_UNCORRECTABLE) begin
        status_nxt = STATUS_POISONED;
      end
    end

    // lifecycle
    always_comb begin
      state_nxt = state_r[entry];
      count_nxt = count_r[entry];
      case (state_r[entry])
        CMD_FREE: begin
          if (insert) begin
            state_nxt = CMD_CHECK;
          end
        end
        CMD_CHECK: begin
          if (i_drop_valid && i_drop_tag == TAG) begin
            state_nxt = CMD_FREE;
          end else if (admit) begin
            count_nxt = i_admit_count;
            state_nxt = (i_admit_count == '0) ? CMD_RUN : CMD_WAIT;
          end
        end
        CMD_WAIT: begin
          if (i_release[entry]) begin
            count_nxt = count_r[entry] - 1'b1;
            if (count_r[entry] == WAIT_COUNT_W'(1'b1)) begin
              state_nxt = CMD_RUN;
            end
          end
        end
        CMD_RUN: begin
          if (finished || (i_flush_done_valid && i_flush_done_tag == TAG)) begin
            state_nxt = CMD_DONE;
          end
        end
        CMD_DONE: begin
          if (i_cpl_pick[entry]) begin
            state_nxt = CMD_CPL;
          end
        end
        CMD_CPL: begin
          if (i_retire_valid && i_retire_tag == TAG) begin
            state_nxt = CMD_FREE;
          end
        end
        default: state_nxt = CMD_FREE;
      endcase
    end

    // progress counters
    always_comb begin
      issued_nxt = issued_r[entry];
      done_nxt   = done_r[entry];
      if (insert) begin
        issued_nxt = '0;
        done_nxt   = '0;
      end else begin
        if ((i_handle_take_valid && i_handle_take_tag == TAG) || i_lookup_issue[entry]) begin
          issued_nxt = issued_r[entry] + 1'b1;
        end else if (i_trim_issue_valid && i_trim_issue_tag == TAG) begin
          issued_nxt = i_trim_issued;
        end
        if ((i_block_done_valid && i_block_done_tag == TAG) ||
            result_sent ||
            (i_trim_resp_valid && i_trim_resp_tag == TAG)) begin
          done_nxt = done_r[entry] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[entry] <= CMD_FREE;
        blocking_r[entry] <= 1'b0;
      end else begin
        state_r[entry] <= state_nxt;
        if (i_block_valid && i_block_tag == TAG) begin
          blocking_r[entry] <= 1'b1;
        end else if (i_unblock_valid && i_unblock_tag == TAG) begin
          blocking_r[entry] <= 1'b0;
        end
      end
    end

    // command fields, written once per command
    always_ff @(posedge i_clk) begin
      if (insert) begin
        op_r[entry]   <= i_insert_op;
        lba_r[entry]  <= i_insert_lba;
        nlb_r[entry]  <= i_insert_nlb;
        cold_r[entry] <= i_insert_cold;
      end
      if (i_end_valid && i_end_tag == TAG) begin
        end_r[entry] <= i_end;
      end
      count_r[entry]  <= count_nxt;
      status_r[entry] <= status_nxt;
      issued_r[entry] <= issued_nxt;
      done_r[entry]   <= done_nxt;
    end

    assign o_state[entry] = state_r[entry];
    assign o_op[entry] = op_r[entry];
    assign o_lba[entry] = lba_r[entry];
    assign o_end[entry] = end_r[entry];
    assign o_nlb[entry] = nlb_r[entry];
    assign o_issued[entry] = issued_r[entry];
    assign o_status[entry] = status_r[entry];
    assign o_modifies[entry] = op_r[entry] == HOST_WRITE || op_r[entry] == HOST_TRIM;
  end

  assign o_cold = cold_r;
  assign o_blocking = blocking_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  function automatic cmd_state_e state_of(input logic [TAG_W-1:0] tag);
    return state_r[tag];
  endfunction

  assert property (i_insert_valid |-> state_of(i_insert_tag) == CMD_FREE)
  else $error("command inserted over a live entry");

  assert property (i_drop_valid |-> state_of(i_drop_tag) == CMD_CHECK)
  else $error("drop of an entry not under check");

  assert property (i_admit_valid |-> state_of(i_admit_tag) == CMD_CHECK)
  else $error("admit of an entry not under check");

  assert property (i_block_valid |-> state_of(i_block_tag) == CMD_CHECK && !blocking_r[i_block_tag])
  else $error("blocking set twice");

  assert property (i_unblock_valid |-> blocking_r[i_unblock_tag])
  else $error("unblock of a command that was not blocking");

  assert property (i_handle_take_valid |-> state_of(
      i_handle_take_tag
  ) == CMD_RUN && op_r[i_handle_take_tag] == HOST_WRITE &&
      issued_r[i_handle_take_tag] != nlb_r[i_handle_take_tag])
  else $error("handle taken for a write that is not running or has every handle");


  assert property (i_trim_issue_valid |-> state_of(
      i_trim_issue_tag
  ) == CMD_RUN && op_r[i_trim_issue_tag] == HOST_TRIM &&
      i_trim_issued > issued_r[i_trim_issue_tag] && i_trim_issued <= nlb_r[i_trim_issue_tag])
  else $error("trim issue out of range");

  assert property (i_block_done_valid |-> state_of(
      i_block_done_tag
  ) == CMD_RUN && op_r[i_block_done_tag] == HOST_WRITE &&
      done_r[i_block_done_tag] != issued_r[i_block_done_tag])
  else $error("block done for no outstanding write block");

  assert property (i_result_sent_valid |-> state_of(
      i_result_sent_tag
  ) == CMD_RUN && op_r[i_result_sent_tag] == HOST_READ &&
      done_r[i_result_sent_tag] != issued_r[i_result_sent_tag])
  else $error("read result after the read finished");

  assert property (i_trim_resp_valid |-> state_of(
      i_trim_resp_tag
  ) == CMD_RUN && op_r[i_trim_resp_tag] == HOST_TRIM &&
      done_r[i_trim_resp_tag] != issued_r[i_trim_resp_tag])
  else $error("trim response for no outstanding trim entry");

  assert property (i_flush_done_valid |-> state_of(
      i_flush_done_tag
  ) == CMD_RUN && op_r[i_flush_done_tag] == HOST_FLUSH)
  else $error("barrier done for a flush that is not running");


  assert property (i_retire_valid |-> state_of(i_retire_tag) == CMD_CPL)
  else $error("retire of a command without a queued completion");

  assert property ($onehot0(i_lookup_issue) && $onehot0(i_cpl_pick))
  else $error("more than one lookup or completion picked");

  for (genvar entry = 0; entry < CMDS; entry++) begin : g_check
    assert property (i_lookup_issue[entry] |-> state_r[entry] == CMD_RUN &&
                     op_r[entry] == HOST_READ && issued_r[entry] != nlb_r[entry])
    else $error("lookup issued beyond read %0d", entry);

    assert property (i_cpl_pick[entry] |-> state_r[entry] == CMD_DONE)
    else $error("completion picked for unfinished command %0d", entry);

    assert property (state_r[entry] == CMD_WAIT |-> count_r[entry] != '0)
    else $error("entry %0d waits on nothing", entry);

    assert property (state_r[entry] inside {CMD_WAIT, CMD_RUN, CMD_DONE, CMD_CPL} &&
                     op_r[entry] != HOST_FLUSH |->
                     done_r[entry] <= issued_r[entry] && issued_r[entry] <= nlb_r[entry])
    else $error("entry %0d progress out of order", entry);

    assert property (state_r[entry] inside {CMD_WAIT, CMD_RUN, CMD_DONE} |->
                     blocking_r[entry] == (op_r[entry] != HOST_FLUSH))
    else $error("entry %0d blocking flag wrong for its opcode", entry);
  end
`endif

endmodule
