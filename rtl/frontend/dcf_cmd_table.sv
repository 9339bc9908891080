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

    input logic             i_handle_count_valid,
    input logic [TAG_W-1:0] i_handle_count_tag,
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
  cmd_state_e state_nxt[CMDS];
  host_op_e op_r[CMDS];
  logic [LBA_W-1:0] lba_r[CMDS];
  logic [RANGE_W-1:0] end_r[CMDS];
  logic [NLB_W-1:0] nlb_r[CMDS];
  logic [CMDS-1:0] cold_r;
  logic [NLB_W-1:0] issued_r[CMDS];
  logic [NLB_W-1:0] issued_nxt[CMDS];
  logic [NLB_W-1:0] done_r[CMDS];
  logic [NLB_W-1:0] done_nxt[CMDS];
  logic [WAIT_COUNT_W-1:0] count_r[CMDS];
  logic [WAIT_COUNT_W-1:0] count_nxt[CMDS];
  host_status_e status_r[CMDS];
  host_status_e status_nxt[CMDS];
  logic [CMDS-1:0] blocking_r;

  logic [CMDS-1:0] insert;
  logic [CMDS-1:0] end_load;
  logic [CMDS-1:0] drop;
  logic [CMDS-1:0] block;
  logic [CMDS-1:0] admit;
  logic [CMDS-1:0] unblock;
  logic [CMDS-1:0] handle_counted;
  logic [CMDS-1:0] trim_issue;
  logic [CMDS-1:0] block_done;
  logic [CMDS-1:0] result_sent;
  logic [CMDS-1:0] trim_resp;
  logic [CMDS-1:0] flush_done;
  logic [CMDS-1:0] retire;
  logic [CMDS-1:0] finished;

  // event decode
  always_comb begin
    insert = '0;
    end_load = '0;
    drop = '0;
    block = '0;
    admit = '0;
    unblock = '0;
    handle_counted = '0;
    trim_issue = '0;
    block_done = '0;
    result_sent = '0;
    trim_resp = '0;
    flush_done = '0;
    retire = '0;
    insert[i_insert_tag] = i_insert_valid;
    end_load[i_end_tag] = i_end_valid;
    drop[i_drop_tag] = i_drop_valid;
    block[i_block_tag] = i_block_valid;
    admit[i_admit_tag] = i_admit_valid;
    unblock[i_unblock_tag] = i_unblock_valid;
    handle_counted[i_handle_count_tag] = i_handle_count_valid;
    trim_issue[i_trim_issue_tag] = i_trim_issue_valid;
    block_done[i_block_done_tag] = i_block_done_valid;
    result_sent[i_result_sent_tag] = i_result_sent_valid;
    trim_resp[i_trim_resp_tag] = i_trim_resp_valid;
    flush_done[i_flush_done_tag] = i_flush_done_valid;
    retire[i_retire_tag] = i_retire_valid;
  end

  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      finished[entry] = op_r[entry] != HOST_FLUSH && done_r[entry] == nlb_r[entry];
    end
  end

  // read completion takes the worst result
  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      status_nxt[entry] = status_r[entry];
      if (insert[entry]) begin
        status_nxt[entry] = STATUS_OK;
      end else if (result_sent[entry] && i_result_sent_status == STATUS_UNCORRECTABLE) begin
        status_nxt[entry] = STATUS_UNCORRECTABLE;
      end else if (result_sent[entry] && i_result_sent_status == STATUS_POISONED &&
                   status_r[entry] != STATUS_UNCORRECTABLE) begin
        status_nxt[entry] = STATUS_POISONED;
      end
    end
  end

  // lifecycle
  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      state_nxt[entry] = state_r[entry];
      count_nxt[entry] = count_r[entry];
      case (state_r[entry])
        CMD_FREE: begin
          if (insert[entry]) begin
            state_nxt[entry] = CMD_CHECK;
          end
        end
        CMD_CHECK: begin
          if (drop[entry]) begin
            state_nxt[entry] = CMD_ERROR;
          end else if (admit[entry]) begin
            count_nxt[entry] = i_admit_count;
            state_nxt[entry] = (i_admit_count == '0) ? CMD_RUN : CMD_WAIT;
          end
        end
        CMD_WAIT: begin
          if (i_release[entry]) begin
            count_nxt[entry] = count_r[entry] - 1'b1;
            if (count_r[entry] == WAIT_COUNT_W'(1'b1)) begin
              state_nxt[entry] = CMD_RUN;
            end
          end
        end
        CMD_RUN: begin
          if (finished[entry] || flush_done[entry]) begin
            state_nxt[entry] = CMD_DONE;
          end
        end
        CMD_DONE: begin
          if (i_cpl_pick[entry]) begin
            state_nxt[entry] = CMD_CPL;
          end
        end
        CMD_CPL, CMD_ERROR: begin
          if (retire[entry]) begin
            state_nxt[entry] = CMD_FREE;
          end
        end
        default: state_nxt[entry] = CMD_FREE;
      endcase
    end
  end

  // progress counters
  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      issued_nxt[entry] = issued_r[entry];
      done_nxt[entry]   = done_r[entry];
      if (insert[entry]) begin
        issued_nxt[entry] = '0;
        done_nxt[entry]   = '0;
      end else begin
        if (handle_counted[entry] || i_lookup_issue[entry]) begin
          issued_nxt[entry] = issued_r[entry] + 1'b1;
        end else if (trim_issue[entry]) begin
          issued_nxt[entry] = i_trim_issued;
        end
        if (block_done[entry] || result_sent[entry] || trim_resp[entry]) begin
          done_nxt[entry] = done_r[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < CMDS; entry++) begin
        state_r[entry] <= CMD_FREE;
      end
      blocking_r <= '0;
    end else begin
      state_r <= state_nxt;
      blocking_r <= (blocking_r | block) & ~(unblock & ~block);
    end
  end

  // command fields, written once per command
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < CMDS; entry++) begin
      if (insert[entry]) begin
        op_r[entry]   <= i_insert_op;
        lba_r[entry]  <= i_insert_lba;
        nlb_r[entry]  <= i_insert_nlb;
        cold_r[entry] <= i_insert_cold;
      end
      if (end_load[entry]) begin
        end_r[entry] <= i_end;
      end
    end
    count_r  <= count_nxt;
    status_r <= status_nxt;
    issued_r <= issued_nxt;
    done_r   <= done_nxt;
  end

  assign o_state = state_r;
  assign o_op = op_r;
  assign o_lba = lba_r;
  assign o_end = end_r;
  assign o_nlb = nlb_r;
  assign o_issued = issued_r;
  assign o_status = status_r;
  assign o_cold = cold_r;
  assign o_blocking = blocking_r;

  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      o_modifies[entry] = op_r[entry] == HOST_WRITE || op_r[entry] == HOST_TRIM;
    end
  end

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

  assert property (i_handle_count_valid |-> state_of(
      i_handle_count_tag
  ) inside {CMD_CHECK, CMD_WAIT, CMD_RUN} && op_r[i_handle_count_tag] == HOST_WRITE &&
      issued_r[i_handle_count_tag] != nlb_r[i_handle_count_tag])
  else $error("handle counted to a write that is finished or has every handle");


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


  assert property (i_retire_valid |-> state_of(i_retire_tag) inside {CMD_CPL, CMD_ERROR})
  else $error("retire of a command without a queued completion");

  assert property ($onehot0(i_lookup_issue) && $onehot0(i_cpl_pick))
  else $error("more than one lookup or completion picked");

  // per-entry checks, gathered into one vector each
  logic [CMDS-1:0] lookup_error;
  logic [CMDS-1:0] pick_error;
  logic [CMDS-1:0] wait_error;
  logic [CMDS-1:0] progress_error;
  logic [CMDS-1:0] blocking_error;

  always_comb begin
    for (int entry = 0; entry < CMDS; entry++) begin
      lookup_error[entry] = i_lookup_issue[entry] && !(state_r[entry] == CMD_RUN &&
          op_r[entry] == HOST_READ && issued_r[entry] != nlb_r[entry]);
      pick_error[entry] = i_cpl_pick[entry] && state_r[entry] != CMD_DONE;
      wait_error[entry] = state_r[entry] == CMD_WAIT && count_r[entry] == '0;
      progress_error[entry] = state_r[entry] inside {CMD_WAIT, CMD_RUN, CMD_DONE, CMD_CPL} &&
          op_r[entry] != HOST_FLUSH &&
          !(done_r[entry] <= issued_r[entry] && issued_r[entry] <= nlb_r[entry]);
      blocking_error[entry] = state_r[entry] inside {CMD_WAIT, CMD_RUN, CMD_DONE} &&
          blocking_r[entry] != (op_r[entry] != HOST_FLUSH);
    end
  end

  function automatic int lowest(input logic [CMDS-1:0] vector);
    for (int entry = 0; entry < CMDS; entry++) begin
      if (vector[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  assert property (lookup_error == '0)
  else $error("lookup issued beyond read %0d", lowest(lookup_error));

  assert property (pick_error == '0)
  else $error("completion picked for unfinished command %0d", lowest(pick_error));

  assert property (wait_error == '0)
  else $error("entry %0d waits on nothing", lowest(wait_error));

  assert property (progress_error == '0)
  else $error("entry %0d progress out of order", lowest(progress_error));

  assert property (blocking_error == '0)
  else $error("entry %0d blocking flag wrong for its opcode", lowest(blocking_error));
`endif

endmodule
