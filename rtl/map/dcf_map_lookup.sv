module dcf_map_lookup
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the replay MSHR and the loaded flag are not needed past T0
    input  front_t                      i_front,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_word_t                   i_view,
    input  logic      [       WAYS-1:0] i_exclude,
    input  logic      [       MSHR_W:0] i_mshr_free,
    input  logic      [   OP_INDEX_W:0] i_op_free,
    input  logic      [WRITE_BACKS-1:0] i_slot_free,
    input  logic      [WRITE_BACKS-1:0] i_slot_failed,
    input  logic      [  WB_SLOT_W-1:0] i_slot_index,
    output logic                        o_accept,
    output logic                        o_reject,
    output back_t                       o_back,
    output logic                        o_mshr_alloc,
    output logic      [     LINE_W-1:0] o_mshr_line,
    output logic      [      WAY_W-1:0] o_mshr_way,
    output logic                        o_mshr_wait,
    output logic      [  WB_SLOT_W-1:0] o_mshr_slot,
    output logic                        o_append,
    output logic                        o_append_new,
    output logic      [     MSHR_W-1:0] o_append_mshr,
    output logic                        o_slot_alloc,
    output logic      [     LINE_W-1:0] o_slot_line,
    output logic                        o_pointer_write,
    output logic      [      WAY_W-1:0] o_pointer,
    output logic                        o_clean_next
);

  localparam logic [MSHR_W:0] TWO_MSHRS = (MSHR_W + 1)'(2);
  localparam logic [OP_INDEX_W:0] TWO_OPS = (OP_INDEX_W + 1)'(2);

  map_op_t                   op;
  logic    [      SET_W-1:0] set;
  logic    [  MAP_TAG_W-1:0] tag;
  logic    [       WAYS-1:0] valid;
  logic    [       WAYS-1:0] dirty;
  logic    [       WAYS-1:0] match;
  logic                      hit;
  logic    [      WAY_W-1:0] hit_way;
  logic    [       WAYS-1:0] candidate;
  logic                      victim_found;
  logic    [      WAY_W-1:0] victim;
  logic                      victim_dirty;
  logic    [       WAYS-1:0] clean_dirty;
  logic    [      WAY_W-1:0] clean_way;
  logic    [WRITE_BACKS-1:0] slot_busy_hit;
  logic    [  WB_SLOT_W-1:0] slot_hit_index;
  logic                      slot_free_any;
  logic                      slots_stuck;
  logic                      miss_ok;
  logic                      hit_ok;
  logic                      join_ok;

  assign op  = i_front.op;
  assign set = set_of(op.lba);
  assign tag = tag_of(op.lba);

  // tag compare
  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      valid[way] = i_view[way].valid;
      dirty[way] = i_view[way].dirty;
      match[way] = i_view[way].valid && i_view[way].tag == tag;
      if (match[way]) begin
        hit = 1'b1;
        hit_way = WAY_W'(unsigned'(way));
      end
    end
  end

  // victim: lowest invalid free way, else round robin over the free ways
  assign candidate = ~i_front.reserved & ~i_exclude;

  always_comb begin
    logic [WAY_W-1:0] way;
    victim_found = 1'b0;
    victim = '0;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (candidate[index] && !valid[index]) begin
        victim_found = 1'b1;
        victim = WAY_W'(unsigned'(index));
      end
    end
    if (!victim_found) begin
      for (int step = WAYS - 1; step >= 0; step--) begin
        way = i_front.pointer + WAY_W'(unsigned'(step));
        if (candidate[way]) begin
          victim_found = 1'b1;
          victim = way;
        end
      end
    end
  end

  assign victim_dirty = valid[victim] && dirty[victim];

  // clean walk: lowest dirty way that no MSHR holds
  assign clean_dirty  = valid & dirty;

  always_comb begin
    clean_way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (clean_dirty[index] && !i_front.reserved[index]) begin
        clean_way = WAY_W'(unsigned'(index));
      end
    end
  end

  // write-back in flight for the missing line
  assign slot_busy_hit = i_front.slot_hit & ~i_slot_free;
  assign slot_free_any = i_slot_free != '0;
  assign slots_stuck   = (i_slot_free | i_slot_failed) == '1 && !slot_free_any;

  always_comb begin
    slot_hit_index = '0;
    for (int slot = 0; slot < WRITE_BACKS; slot++) begin
      if (slot_busy_hit[slot]) begin
        slot_hit_index = WB_SLOT_W'(unsigned'(slot));
      end
    end
  end

  // One MSHR and one list entry stay free for a refetch, and a hit could need them at E.
  assign join_ok = i_op_free >= TWO_OPS;
  assign hit_ok = i_mshr_free != '0 && i_op_free != '0;
  assign miss_ok = victim_found && i_mshr_free >= TWO_MSHRS && i_op_free >= TWO_OPS &&
      (!victim_dirty || slot_free_any);

  always_comb begin
    o_accept = 1'b0;
    o_reject = 1'b0;
    o_back = '0;
    o_back.op = op;
    o_back.set = set;
    o_back.tags = i_view;
    o_back.slot = i_slot_index;
    o_mshr_alloc = 1'b0;
    o_mshr_line = line_of(op.lba);
    o_mshr_way = victim;
    o_mshr_wait = slot_busy_hit != '0;
    o_mshr_slot = slot_hit_index;
    o_append = 1'b0;
    o_append_new = 1'b0;
    o_append_mshr = i_front.mshr_index;
    o_slot_alloc = 1'b0;
    o_slot_line = {i_view[victim].tag, set};
    o_pointer_write = 1'b0;
    o_pointer = victim + 1'b1;
    o_clean_next = 1'b0;

    if (i_front.valid) begin
      case (i_front.source)
        SOURCE_REPLAY: begin
          o_back.valid = 1'b1;
          o_back.path = PATH_REPLAY;
          o_back.way = i_front.way;
          o_back.was_dirty = dirty[i_front.way] || i_front.dirty_fill;
          o_back.tags[i_front.way].tag = tag;
          o_back.tags[i_front.way].valid = 1'b1;
          o_back.tags[i_front.way].dirty = dirty[i_front.way] || i_front.dirty_fill ||
              op.kind != MAP_LOOKUP;
          o_back.write_tag = 1'b1;
        end

        SOURCE_CLEAN: begin
          if (i_exclude != '0) begin
            o_clean_next = 1'b0;
          end else if ((clean_dirty & ~i_front.reserved) == '0) begin
            o_clean_next = (clean_dirty & i_front.reserved) == '0;
          end else if (!slot_free_any) begin
            o_clean_next = slots_stuck;
          end else begin
            o_back.valid = 1'b1;
            o_back.path = PATH_VICTIM;
            o_back.way = clean_way;
            o_back.victim_read = 1'b1;
            o_back.tags[clean_way].valid = 1'b0;
            o_back.tags[clean_way].dirty = 1'b0;
            o_back.write_tag = 1'b1;
            o_slot_alloc = 1'b1;
            o_slot_line = {i_view[clean_way].tag, set};
          end
        end

        SOURCE_CLIENT: begin
          if (i_front.mshr_hit) begin
            o_accept = join_ok;
            o_reject = !join_ok;
            o_append = join_ok;
          end else if (hit) begin
            o_accept = hit_ok;
            o_reject = !hit_ok;
            o_back.valid = hit_ok;
            o_back.path = PATH_HIT;
            o_back.way = hit_way;
            o_back.was_dirty = dirty[hit_way];
            if (op.kind != MAP_LOOKUP) begin
              o_back.tags[hit_way].dirty = 1'b1;
              o_back.write_tag = 1'b1;
            end
          end else begin
            o_accept = miss_ok;
            o_reject = !miss_ok;
            o_back.valid = miss_ok;
            o_back.path = PATH_VICTIM;
            o_back.way = victim;
            o_back.victim_read = victim_dirty;
            o_back.tags[victim].tag = tag;
            o_back.tags[victim].valid = 1'b0;
            o_back.tags[victim].dirty = 1'b0;
            o_back.write_tag = 1'b1;
            o_mshr_alloc = miss_ok;
            o_append = miss_ok;
            o_append_new = 1'b1;
            o_slot_alloc = miss_ok && victim_dirty;
            o_pointer_write = miss_ok && valid[victim];
          end
        end

        default: begin
          o_reject = 1'b0;
        end
      endcase
    end
  end

endmodule
