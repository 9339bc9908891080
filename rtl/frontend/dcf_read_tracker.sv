module dcf_read_tracker
  import dcf_pkg::*;
  import dcf_frontend_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_alloc_valid,
    input  logic [  TAG_W-1:0] i_alloc_tag,
    input  logic [  NLB_W-1:0] i_alloc_offset,
    output logic               o_alloc_ready,
    output logic [TRACK_W-1:0] o_alloc_index,

    input  logic               i_begin_valid,
    input  logic [TRACK_W-1:0] i_begin_index,
    input  logic               i_epoch,
    output logic [        1:0] o_read_end_valid,
    output logic [        1:0] o_read_end_epoch,

    input logic                 i_lookup_valid,
    input logic   [TRACK_W-1:0] i_lookup_index,
    input entry_t               i_lookup_entry,

    output logic          o_query_valid,
    input  logic          i_query_ready,
    output ppa_t          o_query,
    input  logic          i_query_answer_valid,
    input  query_answer_t i_query_answer,
    input  logic          i_retain_sent,

    input  logic        [MAX_DIES-1:0] i_die_ready,
    output logic                       o_die_read_valid,
    input  logic                       i_die_read_ready,
    output die_beat_t                  o_die_read,
    input  logic                       i_die_status_valid,
    output logic                       o_die_status_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // a host read takes the buffer handle and the result, the rest is for the health manager
    input  die_status_t                i_die_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      o_poison_req_valid,
    input  logic                      i_poison_req_ready,
    output poison_req_t               o_poison_req,
    output logic        [  TAG_W-1:0] o_poison_tag,
    input  logic        [RANGE_W-1:0] i_poison_base,

    output logic         o_result_valid,
    input  logic         i_result_ready,
    output read_result_t o_result
);

  // Entry fields are packed arrays, so that synthesis does not infer them as memories. As
  // unpacked arrays they took one memory write port per entry and assignment (over 2,500 in all), and
  // Yosys spent most of its run resolving the priority of those ports.
  track_state_e state_r[TRACKS];
  track_state_e state_nxt[TRACKS];
  logic [TRACKS-1:0][TAG_W-1:0] tag_r;
  logic [TRACKS-1:0][NLB_W-1:0] offset_r;
  ppa_t [TRACKS-1:0] ppa_r;
  logic [TRACKS-1:0][HANDLE_W-1:0] handle_r;
  host_status_e [TRACKS-1:0] status_r;
  logic [TRACKS-1:0] epoch_r;
  logic [TRACKS-1:0] from_die_r;

  logic [TRACKS-1:0] free;
  logic [TRACKS-1:0] want_query;
  logic [TRACKS-1:0] want_die;
  logic [TRACKS-1:0] want_poison;
  logic [TRACKS-1:0] want_result;
  logic [TRACKS-1:0] alloc;
  logic [TRACKS-1:0] lookup;
  logic [TRACKS-1:0] answer;
  logic [TRACKS-1:0] status;
  logic [TRACKS-1:0] begin_epoch;

  logic query_load;
  logic [TRACKS-1:0] query_grant;
  logic [TRACK_W-1:0] query_index;
  logic query_valid_r;
  ppa_t query_r;
  logic query_fire;
  logic [TRACK_W-1:0] query_index_r;
  logic [QUERY_LATENCY-1:0] answer_valid_r;
  logic [QUERY_LATENCY-1:0][TRACK_W-1:0] answer_index_r;
  logic answer_valid;
  logic [TRACK_W-1:0] answer_index;

  logic retain_push;
  logic retain_push_ready;
  logic retain_head_valid;
  logic [TRACK_W-1:0] retain_head;
  logic [RETAIN_COUNT_W-1:0] retain_count;
  logic [TRACKS-1:0] retained;

  logic die_load;
  logic [TRACKS-1:0] die_grant;
  logic [TRACK_W-1:0] die_index;
  logic die_valid_r;
  die_header_t die_read_r;
  logic [TRACKS-1:0] target_ready_r;
  logic [TRACKS-1:0] die_held_r;
  logic die_fire;
  logic [TRACK_W-1:0] status_index;

  logic poison_load;
  logic [TRACKS-1:0] poison_grant;
  logic [TRACK_W-1:0] poison_index;
  logic poison_busy_r;
  logic poison_ready_r;
  logic [TRACK_W-1:0] poison_index_r;
  logic [TAG_W-1:0] poison_tag_r;
  logic [NLB_W-1:0] poison_offset_r;
  ppa_t poison_ppa_r;
  poison_req_t poison_req_r;
  logic poison_fire;

  logic result_load;
  logic [TRACKS-1:0] result_grant;
  logic [TRACK_W-1:0] result_index;
  logic result_valid_r;
  read_result_t result_r;
  logic [TRACK_W-1:0] result_index_r;
  logic result_fire;

  // free entry
  always_comb begin
    o_alloc_index = '0;
    for (int track = TRACKS - 1; track >= 0; track--) begin
      if (free[track]) begin
        o_alloc_index = TRACK_W'(unsigned'(track));
      end
    end
  end

  assign o_alloc_ready = i_rst_n && free != '0;

  // allocator query
  assign query_load = (!query_valid_r || i_query_ready) && want_query != '0;
  assign query_fire = o_query_valid && i_query_ready;

  dcf_rr_arb #(
      .N(TRACKS)
  ) u_query_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want_query),
      .i_advance(query_load),
      .o_grant  (query_grant),
      .o_index  (query_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r  <= 1'b0;
      answer_valid_r <= '0;
    end else begin
      if (query_load) begin
        query_valid_r <= 1'b1;
      end else if (query_fire) begin
        query_valid_r <= 1'b0;
      end
      answer_valid_r <= {answer_valid_r[QUERY_LATENCY-2:0], query_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    if (query_load) begin
      query_r <= ppa_r[query_index];
      query_index_r <= query_index;
    end
    answer_index_r[0] <= query_index_r;
    for (int stage = 1; stage < QUERY_LATENCY; stage++) begin
      answer_index_r[stage] <= answer_index_r[stage-1];
    end
  end

  assign o_query_valid = query_valid_r && i_rst_n;
  assign o_query = query_r;
  assign answer_valid = answer_valid_r[QUERY_LATENCY-1];
  assign answer_index = answer_index_r[QUERY_LATENCY-1];

  // retains in answer order
  // A hit result names a handle that the buffer manager may not have retained yet, since the
  // buffer port can stall the retain. The entry waits for the allocator's retain_sent pulse.
  assign retain_push = answer_valid && i_query_answer.hit;

  dcf_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(RETAIN_DEPTH)
  ) u_retain_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(retain_push),
      .o_ready(retain_push_ready),
      .i_data (answer_index),
      .o_valid(retain_head_valid),
      .i_ready(i_retain_sent),
      .o_data (retain_head),
      .o_count(retain_count)
  );

  // die read
  // A read is picked only if its die was ready in the previous cycle and is offered only while the
  // die is still ready. An offer the die port does not take is replaced by the next pick, so a busy
  // die holds up no other.
  always_ff @(posedge i_clk) begin
    for (int track = 0; track < TRACKS; track++) begin
      target_ready_r[track] <= i_die_ready[ppa_r[track].die];
    end
  end

  assign die_load = want_die != '0;
  assign die_fire = o_die_read_valid && i_die_read_ready;

  dcf_rr_arb #(
      .N(TRACKS)
  ) u_die_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want_die),
      .i_advance(die_load),
      .o_grant  (die_grant),
      .o_index  (die_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      die_valid_r <= 1'b0;
      die_held_r  <= '0;
    end else if (die_load) begin
      die_valid_r <= 1'b1;
      die_held_r  <= die_grant;
    end else if (die_fire) begin
      die_valid_r <= 1'b0;
      die_held_r  <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (die_load) begin
      die_read_r <= '0;
      die_read_r.kind <= DIE_READ;
      die_read_r.die <= ppa_r[die_index].die;
      die_read_r.ctx.unit <= DIE_UNIT_FRONTEND;
      die_read_r.ctx.index <= (DIE_CTX_W - DIE_UNIT_W)'(die_index);
      die_read_r.priority_read <= 1'b1;
      die_read_r.planes <= MAX_PLANES'(1'b1) << ppa_r[die_index].plane;
      die_read_r.block <= ppa_r[die_index].block;
      die_read_r.page <= ppa_r[die_index].page;
      die_read_r.slots <= SLOTS_PER_PAGE'(1'b1) << ppa_r[die_index].slot;
    end
  end

  assign o_die_read_valid = die_valid_r && i_rst_n && i_die_ready[die_read_r.die];
  assign o_die_read = '{die: die_read_r.die, first: 1'b1, last: 1'b1, data: die_read_r};
  assign o_die_status_ready = i_rst_n;
  assign status_index = i_die_status.ctx.index[TRACK_W-1:0];

  // Uncorrectable reads are rare, so one poison request is built at a time. The command's LBA is
  // read from the table in the cycle after the pick.
  assign poison_load = !poison_busy_r && want_poison != '0;
  assign poison_fire = o_poison_req_valid && i_poison_req_ready;

  dcf_rr_arb #(
      .N(TRACKS)
  ) u_poison_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want_poison),
      .i_advance(poison_load),
      .o_grant  (poison_grant),
      .o_index  (poison_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_busy_r  <= 1'b0;
      poison_ready_r <= 1'b0;
    end else begin
      if (poison_load) begin
        poison_busy_r <= 1'b1;
      end else if (poison_fire) begin
        poison_busy_r <= 1'b0;
      end
      if (poison_fire) begin
        poison_ready_r <= 1'b0;
      end else if (poison_busy_r) begin
        poison_ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (poison_load) begin
      poison_index_r  <= poison_index;
      poison_tag_r    <= tag_r[poison_index];
      poison_offset_r <= offset_r[poison_index];
      poison_ppa_r    <= ppa_r[poison_index];
    end
    if (poison_busy_r && !poison_ready_r) begin
      poison_req_r.lba <= i_poison_base + RANGE_W'(poison_offset_r);
      poison_req_r.ppa <= poison_ppa_r;
    end
  end

  assign o_poison_tag = poison_tag_r;
  assign o_poison_req_valid = poison_ready_r && i_rst_n;
  assign o_poison_req = poison_req_r;

  // host result
  assign result_load = (!result_valid_r || i_result_ready) && want_result != '0;
  assign result_fire = o_result_valid && i_result_ready;

  dcf_rr_arb #(
      .N(TRACKS)
  ) u_result_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want_result),
      .i_advance(result_load),
      .o_grant  (result_grant),
      .o_index  (result_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else if (result_load) begin
      result_valid_r <= 1'b1;
    end else if (i_result_ready) begin
      result_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_load) begin
      result_r.tag <= tag_r[result_index];
      result_r.offset <= offset_r[result_index];
      result_r.handle <= handle_r[result_index];
      result_r.status <= status_r[result_index];
      result_index_r <= result_index;
    end
  end

  assign o_result_valid = result_valid_r && i_rst_n;
  assign o_result = result_r;

  // A read counts against its epoch until its die status returns, or until its result leaves when
  // it needed no die read.
  assign o_read_end_valid[0] = i_die_status_valid && o_die_status_ready;
  assign o_read_end_epoch[0] = epoch_r[status_index];
  assign o_read_end_valid[1] = result_fire && !from_die_r[result_index_r];
  assign o_read_end_epoch[1] = epoch_r[result_index_r];

  // entry events
  always_comb begin
    alloc = '0;
    lookup = '0;
    answer = '0;
    retained = '0;
    status = '0;
    begin_epoch = '0;
    alloc[o_alloc_index] = i_alloc_valid;
    lookup[i_lookup_index] = i_lookup_valid;
    answer[answer_index] = answer_valid;
    retained[retain_head] = i_retain_sent && retain_head_valid;
    status[status_index] = i_die_status_valid;
    begin_epoch[i_begin_index] = i_begin_valid;
  end

  // entry states
  always_comb begin
    for (int track = 0; track < TRACKS; track++) begin
      state_nxt[track] = state_r[track];
      case (state_r[track])
        TRACK_FREE: begin
          if (alloc[track]) begin
            state_nxt[track] = TRACK_LOOKUP;
          end
        end
        TRACK_LOOKUP: begin
          if (lookup[track]) begin
            state_nxt[track] = (i_lookup_entry.poison || i_lookup_entry == ENTRY_UNMAPPED) ?
                TRACK_RESULT : TRACK_QUERY;
          end
        end
        TRACK_QUERY: begin
          if (query_load && query_grant[track]) begin
            state_nxt[track] = TRACK_ANSWER;
          end
        end
        TRACK_ANSWER: begin
          if (answer[track]) begin
            state_nxt[track] = i_query_answer.hit ? TRACK_RETAIN : TRACK_DIE;
          end
        end
        TRACK_RETAIN: begin
          if (retained[track]) begin
            state_nxt[track] = TRACK_RESULT;
          end
        end
        TRACK_DIE: begin
          if (die_fire && die_held_r[track]) begin
            state_nxt[track] = TRACK_DIE_WAIT;
          end
        end
        TRACK_DIE_WAIT: begin
          if (status[track]) begin
            state_nxt[track] = (i_die_status.result == DIE_OK) ? TRACK_RESULT : TRACK_POISON;
          end
        end
        TRACK_POISON: begin
          if (poison_load && poison_grant[track]) begin
            state_nxt[track] = TRACK_POISONING;
          end
        end
        TRACK_POISONING: begin
          if (poison_fire) begin
            state_nxt[track] = TRACK_RESULT;
          end
        end
        TRACK_RESULT: begin
          if (result_load && result_grant[track]) begin
            state_nxt[track] = TRACK_SENDING;
          end
        end
        TRACK_SENDING: begin
          if (result_fire && result_index_r == TRACK_W'(unsigned'(track))) begin
            state_nxt[track] = TRACK_FREE;
          end
        end
        default: state_nxt[track] = TRACK_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int track = 0; track < TRACKS; track++) begin
        state_r[track] <= TRACK_FREE;
      end
    end else begin
      state_r <= state_nxt;
    end
  end

  // entry fields
  always_ff @(posedge i_clk) begin
    for (int track = 0; track < TRACKS; track++) begin
      if (alloc[track]) begin
        tag_r[track]      <= i_alloc_tag;
        offset_r[track]   <= i_alloc_offset;
        from_die_r[track] <= 1'b0;
      end
      if (begin_epoch[track]) begin
        epoch_r[track] <= i_epoch;
      end
      if (die_fire && die_held_r[track]) begin
        from_die_r[track] <= 1'b1;
      end
      if (lookup[track]) begin
        ppa_r[track] <= i_lookup_entry.ppa;
        handle_r[track] <= '0;
        if (i_lookup_entry.poison) begin
          status_r[track] <= STATUS_POISONED;
        end else if (i_lookup_entry == ENTRY_UNMAPPED) begin
          status_r[track] <= STATUS_UNWRITTEN;
        end else begin
          status_r[track] <= STATUS_OK;
        end
      end
      if (answer[track]) begin
        handle_r[track] <= i_query_answer.handle;
      end
      if (status[track]) begin
        handle_r[track] <= i_die_status.handle;
        status_r[track] <= (i_die_status.result == DIE_OK) ? STATUS_OK : STATUS_UNCORRECTABLE;
      end
    end
  end

  always_comb begin
    for (int track = 0; track < TRACKS; track++) begin
      free[track] = state_r[track] == TRACK_FREE;
      want_query[track] = state_r[track] == TRACK_QUERY;
      want_die[track] = state_r[track] == TRACK_DIE && target_ready_r[track] && !die_held_r[track];
      want_poison[track] = state_r[track] == TRACK_POISON;
      want_result[track] = state_r[track] == TRACK_RESULT;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (QUERY_LATENCY >= 2 && TRACKS == 1 << TRACK_W && TRACK_W <= DIE_CTX_W - DIE_UNIT_W)
    else $fatal(1, "read tracker shape not supported");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  function automatic track_state_e state_of(input logic [TRACK_W-1:0] index);
    return state_r[index];
  endfunction

  assert property (i_alloc_valid |-> o_alloc_ready)
  else $error("tracker allocated while full");

  assert property (i_begin_valid |-> state_of(i_begin_index) == TRACK_LOOKUP)
  else $error("read epoch taken by a tracker entry not looking up");

  assert property (i_lookup_valid |-> state_of(i_lookup_index) == TRACK_LOOKUP)
  else $error("lookup response for a tracker entry not waiting for one");

  assert property (answer_valid |-> state_of(answer_index) == TRACK_ANSWER)
  else $error("query answer for a tracker entry not waiting for one");

  assert property (i_query_answer_valid == answer_valid)
  else $error("query answer out of step with its query");

  assert property (retain_push |-> retain_push_ready)
  else $error("retain queue overflow");

  assert property (int'(retain_count) < RETAIN_DEPTH)
  else $error("more retains outstanding than the allocator can hold");

  assert property (i_retain_sent |-> retain_head_valid)
  else $error("retain sent with no hit answer waiting");

  assert property (retain_head_valid |-> state_of(retain_head) == TRACK_RETAIN)
  else $error("retain queued for an entry not waiting for one");

  cover property (i_retain_sent && retain_push);

  assert property (i_die_status_valid |-> i_die_status.ctx.unit == DIE_UNIT_FRONTEND &&
                   i_die_status.ctx.index < (DIE_CTX_W - DIE_UNIT_W)'(unsigned'(TRACKS)) &&
                   state_of(
      status_index
  ) == TRACK_DIE_WAIT && i_die_status.last)
  else $error("die status for a tracker entry not waiting for one");

  assert property (i_die_status_valid |->
                   i_die_status.result inside {DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED})
  else $error("die status result not possible for a read");

  assert property (query_valid_r && !i_query_ready |=> query_valid_r && $stable(query_r))
  else $error("query dropped while stalled");

  assert property (o_die_read_valid |-> i_die_ready[o_die_read.die])
  else $error("die read offered to a die that is not ready");

  assert property (die_valid_r && !die_fire |=> die_valid_r)
  else $error("die read withdrawn with nothing in its place");

  assert property (die_valid_r |-> $onehot(
      die_held_r
  ) && die_held_r[die_read_r.ctx.index[TRACK_W-1:0]] && state_of(
      die_read_r.ctx.index[TRACK_W-1:0]
  ) == TRACK_DIE)
  else $error("die read offered for an entry not waiting for one");

  assert property (!die_valid_r |-> die_held_r == '0)
  else $error("entry held for a die read that is not offered");

  cover property (die_valid_r && !i_die_ready[die_read_r.die] && die_load);
  cover property (die_valid_r && i_die_ready[die_read_r.die] && !i_die_read_ready && die_load);

  assert property (poison_ready_r && !i_poison_req_ready |=> poison_ready_r && $stable(
      poison_req_r
  ))
  else $error("poison request dropped while stalled");

  assert property (result_valid_r && !i_result_ready |=> result_valid_r && $stable(result_r))
  else $error("read result dropped while stalled");

  assert property (query_valid_r |-> state_of(query_index_r) == TRACK_ANSWER)
  else $error("query outstanding for an entry in the wrong state");

  assert property (result_valid_r |-> state_of(result_index_r) == TRACK_SENDING)
  else $error("result outstanding for an entry in the wrong state");

  assert property (poison_busy_r |-> state_of(poison_index_r) == TRACK_POISONING)
  else $error("poison outstanding for an entry in the wrong state");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_query_valid && !o_die_read_valid &&
                   !o_poison_req_valid && !o_result_valid && !o_die_status_ready && !o_alloc_ready)
  else $error("tracker handshake open during reset");
`endif

endmodule
