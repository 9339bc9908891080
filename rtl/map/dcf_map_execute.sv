module dcf_map_execute
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  back_t                                        i_e,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the data write of the operation one slot ahead is forwarded
    input  back_t                                        i_w,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [LINE_ENTRIES-1:0][CODEWORD_W-1:0] i_codes,
    output back_t                                        o_c,
    output tag_word_t                                    o_view,
    output logic                                         o_refetch,
    output logic                                         o_victim_load,
    output entry_t    [LINE_ENTRIES-1:0]                 o_victim_entries,
    output logic                                         o_corrected,
    output logic                                         o_double
);

  logic      [ LINE_ENTRIES-1:0] forward;
  entry_t    [ LINE_ENTRIES-1:0] lane_entry;
  logic      [ LINE_ENTRIES-1:0] lane_single;
  logic      [ LINE_ENTRIES-1:0] lane_double;
  logic      [LINE_OFFSET_W-1:0] offset;
  logic                          w_same_set;
  logic                          w_marks_way;
  logic                          dirty_now;
  logic                          single;
  logic                          double;
  logic                          poison;
  logic                          single_op;
  entry_t                        old_entry;
  entry_t                        new_entry;
  logic                          change;
  tag_word_t                     view;
  logic      [   CODEWORD_W-1:0] new_code;
  logic                          entry_op;

  assign offset   = offset_of(i_e.op.lba);
  assign entry_op = i_e.path == PATH_HIT || i_e.path == PATH_REPLAY;

  // lanes, with the write one slot ahead forwarded over the macro output
  for (genvar lane = 0; lane < LINE_ENTRIES; lane++) begin : g_lane
    logic [ENTRY_W-1:0] data;
    logic [  ECC_W-1:0] syndrome;
    logic               lane_single_raw;
    logic               lane_double_raw;

    assign forward[lane] = i_w.valid && i_w.write_data && i_w.way == i_e.way &&
        i_w.set == i_e.set && offset_of(
        i_w.op.lba
    ) == LINE_OFFSET_W'(unsigned'(lane));

    dcf_secded_dec u_dec (
        .i_code    (i_codes[lane]),
        .o_data    (data),
        .o_syndrome(syndrome),
        .o_single  (lane_single_raw),
        .o_double  (lane_double_raw)
    );

    assign lane_entry[lane]  = forward[lane] ? i_w.entry : entry_t'(data);
    assign lane_single[lane] = lane_single_raw && !forward[lane];
    assign lane_double[lane] = lane_double_raw && !forward[lane];

`ifndef SYNTHESIS
    always_comb begin
      if (!$isunknown(i_codes[lane])) begin
        assert ((syndrome == '0) == !(lane_single_raw || lane_double_raw))
        else $error("error flags disagree with the syndrome");
      end
    end
`endif
  end

  // The op one slot ahead may have marked its way dirty at E after this op took its tag word.
  assign w_same_set  = i_w.valid && i_w.set == i_e.set;
  assign w_marks_way = w_same_set && i_w.mark_dirty && i_w.way == i_e.way;

  always_comb begin
    view = i_e.tags;
    if (w_same_set && i_w.mark_dirty) begin
      view[i_w.way].dirty = 1'b1;
    end
  end

  assign o_view = view;
  assign dirty_now = i_e.was_dirty || w_marks_way;

  // entry of the operation
  assign single = lane_single[offset];
  assign double = lane_double[offset];
  assign o_refetch = i_e.valid && i_e.path == PATH_HIT && double && !dirty_now;
  assign poison = double && !o_refetch;
  assign single_op = single && !double;
  assign old_entry = poison ? ENTRY_POISON : lane_entry[offset];

  always_comb begin
    change = 1'b0;
    new_entry = old_entry;
    case (i_e.op.kind)
      MAP_UPDATE: begin
        change = 1'b1;
        new_entry = i_e.op.desired;
      end
      MAP_CAS: begin
        change = old_entry == i_e.op.expected;
        if (change) begin
          new_entry = i_e.op.desired;
        end
      end
      MAP_TRIM: begin
        change = old_entry != ENTRY_UNMAPPED;
        new_entry = ENTRY_UNMAPPED;
      end
      MAP_LOOKUP: begin
        change = 1'b0;
      end
      default: begin
        change = 1'b0;
      end
    endcase
  end

  dcf_secded_enc u_enc (
      .i_data(new_entry),
      .o_code(new_code)
  );

  always_comb begin
    o_c = i_e;
    o_c.tags = view;
    o_c.previous = old_entry;
    o_c.entry = new_entry;
    o_c.code = new_code;
    o_c.changed = 1'b0;
    o_c.write_data = 1'b0;
    o_c.mark_dirty = 1'b0;
    if (i_e.valid && entry_op) begin
      if (o_refetch) begin
        o_c.path = PATH_REFETCH;
        o_c.tags[i_e.way].valid = 1'b0;
        o_c.tags[i_e.way].dirty = 1'b0;
        o_c.write_tag = 1'b1;
      end else begin
        o_c.changed = change;
        o_c.write_data = change || single_op || poison;
        o_c.mark_dirty = single_op || poison;
        if (single_op || poison) begin
          o_c.tags[i_e.way].dirty = 1'b1;
          o_c.write_tag = 1'b1;
        end
      end
    end
  end

  // victim line to its write-back slot
  always_comb begin
    for (int lane = 0; lane < LINE_ENTRIES; lane++) begin
      o_victim_entries[lane] = lane_double[lane] ? ENTRY_POISON : lane_entry[lane];
    end
  end

  assign o_victim_load = i_e.valid && i_e.path == PATH_VICTIM && i_e.victim_read;

  assign o_corrected = i_e.valid && ((entry_op && single_op && !o_refetch) ||
                                     (o_victim_load && lane_single != '0));
  assign o_double = i_e.valid && ((entry_op && double) || (o_victim_load && lane_double != '0));

endmodule
