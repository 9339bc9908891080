module dcf_map_cas_formal
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input back_t                                     i_d,
    input logic   [LINE_ENTRIES-1:0][CODEWORD_W-1:0] i_other_codes,
    input logic   [  CODEWORD_W-1:0]                 i_flip,
    input logic                                      i_record_ready,
    input logic                                      i_valid_op_ready,
    input logic                                      i_seq_load,
    input logic   [       SEQ_W-1:0]                 i_seq_start,
    input logic   [ MAP_INDEX_W-1:0]                 i_watch_lba,
    input logic   [       WAY_W-1:0]                 i_watch_way,
    input entry_t                                    i_start_entry
);

`ifdef FORMAL
  logic                                            init_r = 1'b1;
  logic                                            phase_r;
  back_t                                           d_r;
  back_t                                           e_r;
  back_t                                           c_r;
  back_t                                           c_nxt;
  back_t                                           w_r;
  logic                                            stall;
  logic                                            commit_return;
  logic                                            record_valid;
  map_record_t                                     record;
  logic        [ LINE_ENTRIES-1:0][CODEWORD_W-1:0] codes;

  logic        [  MAP_INDEX_W-1:0]                 watch_lba;
  logic        [        WAY_W-1:0]                 watch_way;
  logic        [        SET_W-1:0]                 watch_set;
  logic        [LINE_OFFSET_W-1:0]                 watch_offset;
  logic        [   CODEWORD_W-1:0]                 store_r;
  logic        [   CODEWORD_W-1:0]                 read_r;
  logic        [   CODEWORD_W-1:0]                 start_code;
  logic        [   CODEWORD_W-1:0]                 ref_code;
  logic        [   CODEWORD_W-1:0]                 next_code;
  entry_t                                          ref_r;
  entry_t                                          ref_next;
  entry_t                                          stored;
  logic                                            ref_changed;
  logic                                            d_watch;
  logic                                            e_watch;
  logic                                            w_watch;
  logic                                            watch_commit;

  // last committed operation on the watched entry
  logic                                            last_valid_r;
  map_op_e                                         last_kind_r;
  entry_t                                          last_expected_r;
  entry_t                                          last_desired_r;
  logic                                            last_changed_r;
  logic                                            race_lost_r;

  // The watched entry is chosen freely during reset and held.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_lba <= i_watch_lba;
      watch_way <= i_watch_way;
    end
  end

  assign watch_set = set_of(watch_lba);
  assign watch_offset = offset_of(watch_lba);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // back half of the map cache pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      d_r <= '0;
      e_r <= '0;
      c_r <= '0;
      w_r <= '0;
    end else if (!stall) begin
      phase_r <= !phase_r;
      d_r <= i_d;
      e_r <= d_r;
      c_r <= c_nxt;
      w_r <= c_r;
    end
  end

  dcf_map_execute u_execute (
      .i_e             (e_r),
      .i_w             (w_r),
      .i_codes         (codes),
      .o_c             (c_nxt),
      .o_view          (),
      .o_refetch       (),
      .o_victim_load   (),
      .o_victim_entries(),
      .o_corrected     (),
      .o_double        ()
  );

  dcf_map_commit u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_c             (c_r),
      .o_stall         (stall),
      .o_return        (commit_return),
      .o_resp_valid    (),
      .o_resp          (),
      .o_record_valid  (record_valid),
      .i_record_ready  (i_record_ready),
      .o_record        (record),
      .o_valid_op_valid(),
      .i_valid_op_ready(i_valid_op_ready),
      .o_valid_op      (),
      .o_seq_next      (),
      .i_seq_load      (i_seq_load),
      .i_seq_start     (i_seq_start)
  );

  // watched macro word
  assign d_watch = d_r.valid && d_r.way == watch_way && d_r.set == watch_set &&
      (((d_r.path == PATH_HIT || d_r.path == PATH_REPLAY) && offset_of(
      d_r.op.lba
  ) == watch_offset) || (d_r.path == PATH_VICTIM && d_r.victim_read));
  assign e_watch = e_r.way == watch_way && e_r.set == watch_set;
  assign w_watch = w_r.valid && w_r.write_data && w_r.way == watch_way && w_r.set == watch_set &&
      offset_of(
      w_r.op.lba
  ) == watch_offset;

  dcf_secded_enc u_start_enc (
      .i_data(i_start_entry),
      .o_code(start_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r <= start_code;
    end else if (w_watch) begin
      store_r <= w_r.code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_watch) begin
      read_r <= store_r;
    end
  end

  always_comb begin
    codes = i_other_codes;
    if (e_watch) begin
      codes[watch_offset] = read_r ^ i_flip;
    end
  end

  assign stored = entry_t'(store_r[ENTRY_W-1:0]);

  // reference value of the watched entry, in commit order
  assign watch_commit = commit_return && c_r.op.lba == watch_lba;

  always_comb begin
    ref_changed = 1'b0;
    ref_next = ref_r;
    case (c_r.op.kind)
      MAP_UPDATE: begin
        ref_changed = 1'b1;
        ref_next = c_r.op.desired;
      end
      MAP_CAS: begin
        ref_changed = ref_r == c_r.op.expected;
        ref_next = ref_changed ? c_r.op.desired : ref_r;
      end
      MAP_TRIM: begin
        ref_changed = ref_r != ENTRY_UNMAPPED;
        ref_next = ENTRY_UNMAPPED;
      end
      default: begin
        ref_changed = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_r <= i_start_entry;
    end else if (watch_commit) begin
      ref_r <= ref_next;
    end
  end

  dcf_secded_enc u_ref_enc (
      .i_data(ref_r),
      .o_code(ref_code)
  );

  dcf_secded_enc u_next_enc (
      .i_data(ref_next),
      .o_code(next_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      race_lost_r  <= 1'b0;
    end else if (watch_commit) begin
      last_valid_r <= 1'b1;
      last_kind_r <= c_r.op.kind;
      last_expected_r <= c_r.op.expected;
      last_desired_r <= c_r.op.desired;
      last_changed_r <= c_r.changed;
      race_lost_r     <= last_valid_r && last_kind_r == MAP_CAS && last_changed_r &&
          c_r.op.kind == MAP_CAS && c_r.op.expected == last_expected_r && !c_r.changed;
    end
  end

  // Entries are only compared and copied, so eight addresses and the poison flag stand for all.
  function automatic logic narrow(input entry_t entry);
    return entry.ppa[PPA_W-1:3] == '0;
  endfunction

  // environment
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ($countones(i_flip) <= 1);
    assume (!i_seq_load || !c_r.valid);
    assume (i_other_codes == '0);
    assume (narrow(i_start_entry));
    assume (i_d.tags == '0);
    assume (i_d.op.id == '0);
    assume (i_d.op.client == MAP_CLIENT_FRONTEND);
    assume (narrow(i_d.op.expected));
    assume (narrow(i_d.op.desired));
    if (i_d.valid) begin
      assume (phase_r);
      assume (i_d.path != PATH_REFETCH);
      if (i_d.path == PATH_HIT || i_d.path == PATH_REPLAY) begin
        assume (i_d.set == set_of(i_d.op.lba));
        assume ((i_d.op.lba == watch_lba) == (i_d.way == watch_way && i_d.set == watch_set &&
                                              offset_of(
            i_d.op.lba
        ) == watch_offset));
      end
    end
  end

  // properties
  always_comb begin
    if (!init_r && i_rst_n) begin
      if (watch_commit) begin
        assert (c_r.previous == ref_r);
        assert (c_r.changed == ref_changed);
        if (c_r.changed) begin
          assert (c_r.entry == ref_next);
        end
        if (c_r.op.kind == MAP_CAS && !c_r.changed) begin
          assert (!record_valid);
        end
        if (last_valid_r && last_kind_r == MAP_CAS && c_r.op.kind == MAP_CAS &&
            c_r.op.expected == last_expected_r && last_desired_r != last_expected_r) begin
          assert (!c_r.changed);
        end
      end
      if (w_watch && entry_t'(w_r.code[ENTRY_W-1:0]) != stored) begin
        assert (w_r.op.kind == MAP_UPDATE || w_r.op.kind == MAP_TRIM ||
                (w_r.op.kind == MAP_CAS && stored == w_r.op.expected));
      end
      if (!w_watch) begin
        assert (store_r == ref_code);
      end
    end
  end

  // invariants that let induction close
  function automatic logic entry_path(input back_t stage);
    return stage.path == PATH_HIT || stage.path == PATH_REPLAY;
  endfunction

  function automatic logic at_watch(input back_t stage);
    return stage.way == watch_way && stage.set == watch_set &&
        offset_of(stage.op.lba) == watch_offset;
  endfunction

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (!d_r.valid || !phase_r);
      assert (!e_r.valid || phase_r);
      assert (!c_r.valid || !phase_r);
      assert (!w_r.valid || phase_r);
      assert (!stall || !phase_r);
      assert (!w_r.valid || !w_r.write_data || entry_path(w_r));
      if (d_r.valid && entry_path(d_r)) begin
        assert ((d_r.op.lba == watch_lba) == at_watch(d_r));
        assert (d_r.set == set_of(d_r.op.lba));
      end
      if (e_r.valid && entry_path(e_r)) begin
        assert ((e_r.op.lba == watch_lba) == at_watch(e_r));
        assert (e_r.set == set_of(e_r.op.lba));
        if (e_r.op.lba == watch_lba) begin
          assert (read_r == store_r);
        end
      end
      if (c_r.valid && entry_path(c_r)) begin
        assert ((c_r.op.lba == watch_lba) == at_watch(c_r));
        assert (c_r.set == set_of(c_r.op.lba));
        if (c_r.op.lba == watch_lba) begin
          assert (c_r.previous == ref_r);
          assert (c_r.changed == ref_changed);
          assert (c_r.entry == ref_next);
          assert (!c_r.write_data || c_r.code == next_code);
          assert (!c_r.changed || c_r.write_data);
        end
      end
      if (w_r.valid && entry_path(w_r)) begin
        assert ((w_r.op.lba == watch_lba) == at_watch(w_r));
        assert (w_r.set == set_of(w_r.op.lba));
        if (w_r.op.lba == watch_lba) begin
          assert (w_r.entry == ref_r);
          assert (w_r.previous == stored);
          assert (!w_r.changed || w_r.write_data);
        end
      end
      if (w_watch) begin
        assert (w_r.code == ref_code);
      end
      assert (narrow(ref_r));
      assert (narrow(d_r.op.expected) && narrow(d_r.op.desired));
      assert (narrow(e_r.op.expected) && narrow(e_r.op.desired));
      assert (narrow(c_r.op.expected) && narrow(c_r.op.desired));
      assert (narrow(w_r.op.expected) && narrow(w_r.op.desired));
      if (last_valid_r && last_kind_r == MAP_CAS) begin
        assert (last_changed_r ? ref_r == last_desired_r : ref_r != last_expected_r);
      end
    end
  end

  // reachability of the race
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (race_lost_r);
    end
  end
`endif

endmodule
