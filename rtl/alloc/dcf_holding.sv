module dcf_holding
  import dcf_pkg::*;
#(
    parameter int ENTRIES = 96,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_failed_valid,
    output logic                          o_failed_ready,
    input  ppa_t                          i_failed_ppa,
    input  logic        [   HANDLE_W-1:0] i_failed_handle,
    input  logic        [MAP_INDEX_W-1:0] i_failed_lba,
    input  logic                          i_failed_record,
    output logic                          o_map_valid,
    input  logic                          i_map_ready,
    output map_req_t                      o_map,
    input  logic                          i_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a lookup answer needs only its entry and the entry it read
    input  map_resp_t                     i_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_redrive_valid,
    input  logic                          i_redrive_ready,
    output relocation_t                   o_redrive,
    output logic        [    INDEX_W-1:0] o_redrive_index,
    input  logic        [      DIE_W-1:0] i_assign_die,
    input  logic        [       SB_W-1:0] i_assign_sb,
    input  logic        [       WL_W-1:0] i_assign_wl,
    input  logic                          i_cas_done_valid,
    input  logic        [    INDEX_W-1:0] i_cas_done_index,
    input  logic                          i_copy_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every notice here is the GC stream's own
    input  dwl_t                          i_copy_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_release_valid,
    input  logic                          i_release_ready,
    output logic        [   HANDLE_W-1:0] o_release_handle,
    input  logic                          i_query_valid,
    input  ppa_t                          i_query_ppa,
    output logic                          o_query_hit,
    output logic        [   HANDLE_W-1:0] o_query_handle,
    input  logic        [       SB_W-1:0] i_named_sb,
    output logic                          o_named,
    output logic                          o_pad,
    output logic                          o_busy
);

  typedef enum logic [2:0] {
    HOLD_FREE     = 3'd0,
    HOLD_LOOKUP   = 3'd1,
    HOLD_LOOKING  = 3'd2,
    HOLD_REDRIVE  = 3'd3,
    HOLD_OFFERED  = 3'd4,
    HOLD_ASSIGNED = 3'd5,
    HOLD_COPY     = 3'd6,
    HOLD_RELEASE  = 3'd7
  } hold_state_e;

  // lookups of the holding table carry stream field 3, which no stream uses
  localparam logic [STREAM_W-1:0] LOOKUP_STREAM = '1;

  function automatic logic [INDEX_W-1:0] lowest(input logic [ENTRIES-1:0] bits);
    logic [INDEX_W-1:0] found;
    found = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (bits[entry]) begin
        found = INDEX_W'(unsigned'(entry));
      end
    end
    return found;
  endfunction

  hold_state_e [ ENTRIES-1:0]                  state_r;
  ppa_t        [ ENTRIES-1:0]                  ppa_r;
  logic        [ ENTRIES-1:0][   HANDLE_W-1:0] handle_r;
  logic        [ ENTRIES-1:0][MAP_INDEX_W-1:0] lba_r;
  logic        [ ENTRIES-1:0][      DIE_W-1:0] copy_die_r;
  logic        [ ENTRIES-1:0][       SB_W-1:0] copy_sb_r;
  logic        [ ENTRIES-1:0][       WL_W-1:0] copy_wl_r;

  logic        [ ENTRIES-1:0]                  free;
  logic        [ ENTRIES-1:0]                  lookup_wait;
  logic        [ ENTRIES-1:0]                  redrive_wait;
  logic        [ ENTRIES-1:0]                  release_wait;
  logic        [ ENTRIES-1:0]                  unresolved;
  logic        [ ENTRIES-1:0]                  query_match;
  logic        [ ENTRIES-1:0]                  names_sb;
  logic                                        named_r;
  logic        [ INDEX_W-1:0]                  free_index;
  logic        [ INDEX_W-1:0]                  lookup_index;
  logic        [ INDEX_W-1:0]                  redrive_index;
  logic        [ INDEX_W-1:0]                  release_index;
  logic        [ INDEX_W-1:0]                  resp_index;
  logic                                        intake;
  logic                                        resp_fire;
  logic                                        resp_mapped;

  logic                                        map_valid_r;
  logic                                        map_load;
  map_req_t                                    map_r;
  logic                                        redrive_valid_r;
  logic                                        redrive_load;
  logic                                        redrive_fire;
  relocation_t                                 redrive_r;
  logic        [ INDEX_W-1:0]                  redrive_index_r;
  logic                                        release_valid_r;
  logic                                        release_load;
  logic                                        release_fire;
  logic        [HANDLE_W-1:0]                  release_handle_r;
  logic        [ INDEX_W-1:0]                  release_index_r;
  logic                                        placed_r;
  logic                                        query_stage1_r;
  logic                                        query_stage2_r;
  ppa_t                                        query_ppa1_r;
  ppa_t                                        query_ppa2_r;

  // entry classes
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = state_r[entry] == HOLD_FREE;
      lookup_wait[entry] = state_r[entry] == HOLD_LOOKUP;
      redrive_wait[entry] = state_r[entry] == HOLD_REDRIVE;
      release_wait[entry] = state_r[entry] == HOLD_RELEASE && !(release_valid_r &&
          release_index_r == INDEX_W'(unsigned'(entry)));
      unresolved[entry] = state_r[entry] inside {HOLD_LOOKUP, HOLD_LOOKING, HOLD_REDRIVE,
                                                 HOLD_OFFERED, HOLD_ASSIGNED};
      query_match[entry] = state_r[entry] != HOLD_FREE && ppa_r[entry] == query_ppa2_r;
      names_sb[entry] = state_r[entry] != HOLD_FREE && ppa_r[entry].block == i_named_sb;
    end
  end

  assign free_index = lowest(free);
  assign lookup_index = lowest(lookup_wait);
  assign redrive_index = lowest(redrive_wait);
  assign release_index = lowest(release_wait);

  // intake from the failed walks
  assign o_failed_ready = i_rst_n && free != '0;
  assign intake = i_failed_valid && o_failed_ready;

  // map lookups
  assign map_load = lookup_wait != '0 && (!map_valid_r || i_map_ready);
  assign resp_fire = i_resp_valid;
  assign resp_index = INDEX_W'(i_resp.id);
  assign resp_mapped = i_resp.previous == entry_t'({1'b0, ppa_r[resp_index]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= 1'b0;
    end else if (map_load) begin
      map_valid_r <= 1'b1;
    end else if (i_map_ready) begin
      map_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (map_load) begin
      map_r.op <= MAP_LOOKUP;
      map_r.client <= MAP_CLIENT_ALLOC;
      map_r.id <= {LOOKUP_STREAM, (MAP_REQ_ID_W - STREAM_W)'(lookup_index)};
      map_r.lba <= lba_r[lookup_index];
      map_r.last <= '0;
      map_r.expected <= ENTRY_UNMAPPED;
      map_r.desired <= ENTRY_UNMAPPED;
    end
  end

  assign o_map_valid = i_rst_n && map_valid_r;
  assign o_map = map_r;

  // re-drives into the GC stream
  assign redrive_load = redrive_wait != '0 && (!redrive_valid_r || i_redrive_ready);
  assign redrive_fire = redrive_valid_r && i_redrive_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      redrive_valid_r <= 1'b0;
    end else if (redrive_load) begin
      redrive_valid_r <= 1'b1;
    end else if (i_redrive_ready) begin
      redrive_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (redrive_load) begin
      redrive_r.lba <= lba_r[redrive_index];
      redrive_r.victim <= ppa_r[redrive_index];
      redrive_r.handle <= handle_r[redrive_index];
      redrive_index_r <= redrive_index;
    end
  end

  assign o_redrive_valid = i_rst_n && redrive_valid_r;
  assign o_redrive = redrive_r;
  assign o_redrive_index = redrive_index_r;

  // dead slots give their handle back at once
  assign release_load = release_wait != '0 && (!release_valid_r || i_release_ready);
  assign release_fire = release_valid_r && i_release_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else if (release_load) begin
      release_valid_r <= 1'b1;
    end else if (i_release_ready) begin
      release_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_load) begin
      release_handle_r <= handle_r[release_index];
      release_index_r  <= release_index;
    end
  end

  assign o_release_valid  = i_rst_n && release_valid_r;
  assign o_release_handle = release_handle_r;

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        state_r[entry] <= HOLD_FREE;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [INDEX_W-1:0] here;
        here = INDEX_W'(unsigned'(entry));
        if (intake && free_index == here) begin
          state_r[entry] <= i_failed_record ? HOLD_LOOKUP : HOLD_RELEASE;
        end else if (map_load && lookup_index == here) begin
          state_r[entry] <= HOLD_LOOKING;
        end else if (resp_fire && resp_index == here) begin
          state_r[entry] <= resp_mapped ? HOLD_REDRIVE : HOLD_RELEASE;
        end else if (redrive_load && redrive_index == here) begin
          state_r[entry] <= HOLD_OFFERED;
        end else if (redrive_fire && redrive_index_r == here) begin
          state_r[entry] <= HOLD_ASSIGNED;
        end else if (i_cas_done_valid && i_cas_done_index == here) begin
          state_r[entry] <= HOLD_COPY;
        end else if (release_fire && release_index_r == here) begin
          state_r[entry] <= HOLD_FREE;
        end else if (i_copy_done_valid && state_r[entry] == HOLD_COPY &&
                     copy_die_r[entry] == i_copy_done.die &&
                     copy_sb_r[entry] == i_copy_done.sb &&
                     copy_wl_r[entry] == i_copy_done.wl) begin
          // A copy that failed again comes back through its own failed walk.
          state_r[entry] <= HOLD_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake) begin
      ppa_r[free_index] <= i_failed_ppa;
      handle_r[free_index] <= i_failed_handle;
      lba_r[free_index] <= i_failed_lba;
    end
    if (redrive_fire) begin
      copy_die_r[redrive_index_r] <= i_assign_die;
      copy_sb_r[redrive_index_r]  <= i_assign_sb;
      copy_wl_r[redrive_index_r]  <= i_assign_wl;
    end
  end

  // The die word line holding copies is padded once no more re-drives wait, so the copies
  // program without waiting for a barrier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= 1'b0;
    end else if (redrive_fire) begin
      placed_r <= 1'b1;
    end else if (o_pad) begin
      placed_r <= 1'b0;
    end
  end

  assign o_pad = i_rst_n && placed_r && !redrive_valid_r && redrive_wait == '0 &&
      lookup_wait == '0 && !map_valid_r;
  assign o_busy = i_rst_n && unresolved != '0;

  // erase gate check, an entry written in this cycle included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_r <= 1'b0;
    end else begin
      named_r <= names_sb != '0 || (intake && i_failed_ppa.block == i_named_sb);
    end
  end

  assign o_named = named_r;

  // in-flight query, compared in the answer cycle so that an entry written by the failed walk
  // in the cycle its slot left the stream table is seen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_stage1_r <= 1'b0;
      query_stage2_r <= 1'b0;
    end else begin
      query_stage1_r <= i_query_valid;
      query_stage2_r <= query_stage1_r;
    end
    query_ppa1_r <= i_query_ppa;
    query_ppa2_r <= query_ppa1_r;
  end

  always_comb begin
    o_query_handle = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (query_match[entry]) begin
        o_query_handle = o_query_handle | handle_r[entry];
      end
    end
  end

  assign o_query_hit = query_stage2_r && query_match != '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_map_valid && !i_map_ready |=> o_map_valid && $stable(o_map))
  else $error("holding lookup changed while stalled");

  assert property (o_redrive_valid && !i_redrive_ready |=> o_redrive_valid && $stable(o_redrive))
  else $error("re-drive changed while stalled");

  assert property (o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release_handle
  ))
  else $error("dead handle release changed while stalled");

  assert property (resp_fire |-> int'(resp_index) < ENTRIES && state_r[resp_index] == HOLD_LOOKING)
  else $error("lookup response for no waiting entry");

  assert property (i_cas_done_valid |-> int'(i_cas_done_index) < ENTRIES &&
                   state_r[i_cas_done_index] == HOLD_ASSIGNED)
  else $error("re-drive response for an entry not assigned");

  assert property ($onehot0(query_match))
  else $error("failed slot held twice");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_map_valid && !o_redrive_valid &&
                   !o_release_valid && !o_failed_ready && !o_pad && !o_busy)
  else $error("holding table open during reset");
`endif

endmodule
