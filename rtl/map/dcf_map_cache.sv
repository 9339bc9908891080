module dcf_map_cache
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [  DRAM_PAGE_W-1:0] i_map_page,
    input  logic                            i_op_valid,
    output logic                            o_op_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // a trim arrives one entry at a time, so its range end stays with the arbiter
    input  map_req_t                        i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_accept_valid,
    output logic                            o_reject_valid,
    output logic        [     CLIENT_W-1:0] o_decided_client,
    output logic        [ MAP_REQ_ID_W-1:0] o_decided_id,
    output logic        [  MAP_INDEX_W-1:0] o_decided_lba,
    output logic                            o_resp_valid,
    output map_resp_t                       o_resp,
    output logic                            o_record_valid,
    input  logic                            i_record_ready,
    output map_record_t                     o_record,
    output logic                            o_valid_op_valid,
    input  logic                            i_valid_op_ready,
    output valid_op_t                       o_valid_op,
    output logic        [        SEQ_W-1:0] o_seq_next,
    input  logic                            i_seq_load,
    input  logic        [        SEQ_W-1:0] i_seq_start,
    input  logic                            i_drain_flip,
    output logic                            o_drain_done,
    input  logic                            i_clean_start,
    output logic                            o_clean_done,
    output logic                            o_dram_ar_valid,
    input  logic                            i_dram_ar_ready,
    output dram_cmd_t                       o_dram_ar,
    input  logic                            i_dram_r_valid,
    output logic                            o_dram_r_ready,
    input  dram_rbeat_t                     i_dram_r,
    output logic                            o_dram_aw_valid,
    input  logic                            i_dram_aw_ready,
    output dram_cmd_t                       o_dram_aw,
    output logic                            o_dram_w_valid,
    input  logic                            i_dram_w_ready,
    output dram_wbeat_t                     o_dram_w,
    input  logic                            i_dram_b_valid,
    output logic                            o_dram_b_ready,
    input  dram_bresp_t                     i_dram_b,
    output logic                            o_writeback_fail,
    output logic                            o_ecc_corrected,
    output logic                            o_ecc_double,
    output logic                            o_idle,
    output logic                            o_stat_hit,
    output logic                            o_stat_miss,
    output logic                            o_stat_relocation,
    output logic                            o_stat_cas_failed,
    output logic        [STAT_POISON_W-1:0] o_stat_poisoned
);

  localparam int EPOCH_COUNT_W = 8;
  localparam logic [SET_W-1:0] LAST_SET = '1;

  // slot phase and table clearing
  logic                                            phase_r;
  logic                                            clearing_r;
  logic      [       SET_W-1:0]                    clear_set_r;

  // pipeline
  front_t                                          t0_r;
  front_t                                          t0_nxt;
  front_t                                          t1_r;
  front_t                                          t1_nxt;
  front_t                                          t1_front;
  back_t                                           d_r;
  back_t                                           d_nxt;
  back_t                                           e_r;
  back_t                                           c_r;
  back_t                                           c_nxt;
  back_t                                           w_r;
  map_op_t                                         t0_op;
  logic                                            stall;
  logic                                            hold;
  logic      [ MAP_CLIENTS-1:0]                    squash_r;
  logic                                            squash;

  // arbitration
  logic                                            a_open;
  logic                                            replay_go;
  logic                                            clean_want;
  logic                                            clean_go;
  logic                                            client_go;

  // tag compare
  tag_word_t                                       tag_rdata;
  tag_word_t                                       e_view;
  tag_word_t                                       view;
  logic      [       SET_W-1:0]                    t1_set;
  logic      [        WAYS-1:0]                    exclude;
  logic      [        SETS-1:0][        WAY_W-1:0] pointer_r;
  logic                                            lookup_accept;
  logic                                            lookup_reject;
  back_t                                           lookup_back;
  logic                                            lookup_mshr_alloc;
  logic      [      LINE_W-1:0]                    lookup_mshr_line;
  logic      [       WAY_W-1:0]                    lookup_mshr_way;
  logic                                            lookup_mshr_wait;
  logic      [   WB_SLOT_W-1:0]                    lookup_mshr_slot;
  logic                                            lookup_append;
  logic                                            lookup_append_new;
  logic      [      MSHR_W-1:0]                    lookup_append_mshr;
  logic                                            lookup_slot_alloc;
  logic      [      LINE_W-1:0]                    lookup_slot_line;
  logic                                            lookup_pointer_write;
  logic      [       WAY_W-1:0]                    lookup_pointer;
  logic                                            lookup_clean_next;
  logic                                            t1_live;

  // MSHRs and lists
  logic                                            cam_hit;
  logic      [      MSHR_W-1:0]                    cam_index;
  logic      [        WAYS-1:0]                    cam_reserved;
  logic      [        MSHR_W:0]                    mshr_free;
  logic      [      MSHR_W-1:0]                    mshr_index;
  logic                                            mshr_alloc;
  logic      [      LINE_W-1:0]                    mshr_line;
  logic      [       WAY_W-1:0]                    mshr_way;
  logic                                            mshr_wait;
  logic      [   WB_SLOT_W-1:0]                    mshr_slot;
  logic                                            mshr_release;
  logic                                            replay_valid;
  logic      [      MSHR_W-1:0]                    replay_index;
  logic      [       WAY_W-1:0]                    replay_way;
  logic      [      LINE_W-1:0]                    replay_line;
  logic                                            replay_dirty;
  logic                                            append;
  logic                                            append_new;
  logic      [      MSHR_W-1:0]                    append_mshr;
  map_op_t                                         append_op;
  logic                                            pop_last;
  map_op_t                                         pop_op;
  logic      [    OP_INDEX_W:0]                    op_free;
  logic      [       MSHRS-1:0][     OP_INDEX_W:0] list_length;
  logic                                            mshr_idle;
  logic                                            hit_check;

  // fills
  logic                                            fill_valid;
  logic      [       WAY_W-1:0]                    fill_way;
  logic      [       SET_W-1:0]                    fill_set;
  logic      [      BEAT_W-1:0]                    fill_beat;
  logic      [BEAT_ENTRIES-1:0][   CODEWORD_W-1:0] fill_code;
  logic                                            fill_write;
  logic      [   WB_SLOT_W-1:0]                    local_slot;
  logic      [      BEAT_W-1:0]                    local_beat;
  logic      [  AXI_DATA_W-1:0]                    local_data;
  logic                                            local_done;
  logic      [      LINE_W-1:0]                    ar_line;
  logic                                            read_error;

  // write-back slots
  logic      [ WRITE_BACKS-1:0]                    slot_hit;
  logic      [ WRITE_BACKS-1:0]                    slot_free;
  logic      [ WRITE_BACKS-1:0]                    slot_failed;
  logic      [   WB_SLOT_W-1:0]                    slot_index;
  logic                                            victim_load;
  entry_t    [LINE_ENTRIES-1:0]                    victim_entries;
  logic                                            write_failed;
  logic                                            slots_idle;
  logic                                            slots_retry;

  // data macros
  logic      [LINE_ENTRIES-1:0]                    d_read;
  logic      [LINE_ENTRIES-1:0]                    w_write;
  logic      [LINE_ENTRIES-1:0]                    fill_lane;
  logic      [LINE_ENTRIES-1:0][   CODEWORD_W-1:0] data_rdata;
  logic                                            fill_blocked;
  logic                                            refetch;
  logic                                            ecc_corrected;
  logic                                            ecc_double;
  logic                                            w_tag;

  // commit, drain and clean
  logic                                            commit_return;
  logic                                            epoch_r;
  logic      [             1:0][EPOCH_COUNT_W-1:0] epoch_count_r;
  logic                                            clean_active_r;
  logic                                            clean_drain_r;
  logic      [       SET_W-1:0]                    clean_set_r;
  logic                                            clean_inflight;
  logic                                            clean_done_r;
  logic                                            local_hold;
  logic      [ WRITE_BACKS-1:0]                    local_slots;
  logic                                            local_pending;

  // statistics
  logic                                            entry_poisoned;
  logic                                            commit_cas;
  logic                                            commit_poisoned;

  // phase: the even cycle reads the macros, the odd cycle writes them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else if (!stall) begin
      phase_r <= !phase_r;
    end
  end

  // The tag array holds no reset, so every set is written invalid before the first grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_set_r <= '0;
    end else if (clearing_r) begin
      clear_set_r <= clear_set_r + 1'b1;
      if (clear_set_r == LAST_SET) begin
        clearing_r <= 1'b0;
      end
    end
  end

  // A: replay first, then the clean walk, then the clients
  assign a_open = phase_r && !clearing_r && !hold && i_rst_n;
  assign clean_inflight = (t0_r.valid && t0_r.source == SOURCE_CLEAN) ||
      (t1_r.valid && t1_r.source == SOURCE_CLEAN);
  assign clean_want = clean_active_r && !clean_inflight && !local_pending;
  assign replay_go = a_open && replay_valid;
  assign clean_go = a_open && !replay_valid && clean_want;
  assign o_op_ready = a_open && !replay_valid && !clean_want;
  assign client_go = o_op_ready && i_op_valid;

  always_comb begin
    t0_nxt = '0;
    if (hold) begin
      t0_nxt = t1_r;
    end else if (replay_go) begin
      t0_nxt.valid = 1'b1;
      t0_nxt.source = SOURCE_REPLAY;
      t0_nxt.mshr = replay_index;
      t0_nxt.way = replay_way;
      t0_nxt.dirty_fill = replay_dirty;
      t0_nxt.op.lba = {replay_line, LINE_OFFSET_W'(0)};
    end else if (clean_go) begin
      t0_nxt.valid  = 1'b1;
      t0_nxt.source = SOURCE_CLEAN;
      t0_nxt.loaded = 1'b1;
      t0_nxt.op.lba = MAP_INDEX_W'({clean_set_r, LINE_OFFSET_W'(0)});
    end else if (client_go) begin
      t0_nxt.valid = 1'b1;
      t0_nxt.source = SOURCE_CLIENT;
      t0_nxt.loaded = 1'b1;
      t0_nxt.op.kind = i_op.op;
      t0_nxt.op.client = i_op.client;
      t0_nxt.op.id = i_op.id;
      t0_nxt.op.lba = i_op.lba;
      t0_nxt.op.expected = i_op.expected;
      t0_nxt.op.desired = i_op.desired;
    end
  end

  // T0: tag read, MSHR and write-back cams, victim pointer
  assign t0_op = t0_r.loaded ? t0_r.op : pop_op;

  always_comb begin
    t1_nxt = t0_r;
    t1_nxt.op = t0_op;
    t1_nxt.loaded = 1'b1;
    t1_nxt.mshr_hit = cam_hit;
    t1_nxt.mshr_index = cam_index;
    t1_nxt.reserved = cam_reserved;
    t1_nxt.slot_hit = slot_hit;
    t1_nxt.pointer = pointer_r[set_of(t0_r.op.lba)];
  end

  // T1: bypass from the youngest older operation of the set
  assign t1_set = set_of(t1_r.op.lba);

  always_comb begin
    view = tag_rdata;
    exclude = '0;
    if (e_r.valid && e_r.set == t1_set) begin
      view = e_view;
      if (e_r.path == PATH_HIT || e_r.path == PATH_REPLAY) begin
        exclude[e_r.way] = 1'b1;
      end
    end else if (w_r.valid && w_r.set == t1_set) begin
      view = w_r.tags;
    end
  end

  // a client operation joins the drain epoch in which it is accepted
  always_comb begin
    t1_front = t1_r;
    if (t1_r.source == SOURCE_CLIENT) begin
      t1_front.op.epoch = epoch_r;
    end
  end

  dcf_map_lookup u_lookup (
      .i_front        (t1_front),
      .i_view         (view),
      .i_exclude      (exclude),
      .i_mshr_free    (mshr_free),
      .i_op_free      (op_free),
      .i_slot_free    (slot_free),
      .i_slot_failed  (slot_failed),
      .i_slot_index   (slot_index),
      .o_accept       (lookup_accept),
      .o_reject       (lookup_reject),
      .o_back         (lookup_back),
      .o_mshr_alloc   (lookup_mshr_alloc),
      .o_mshr_line    (lookup_mshr_line),
      .o_mshr_way     (lookup_mshr_way),
      .o_mshr_wait    (lookup_mshr_wait),
      .o_mshr_slot    (lookup_mshr_slot),
      .o_append       (lookup_append),
      .o_append_new   (lookup_append_new),
      .o_append_mshr  (lookup_append_mshr),
      .o_slot_alloc   (lookup_slot_alloc),
      .o_slot_line    (lookup_slot_line),
      .o_pointer_write(lookup_pointer_write),
      .o_pointer      (lookup_pointer),
      .o_clean_next   (lookup_clean_next)
  );

  // A refetch at E holds T1 for one slot, so nothing that T1 decided is kept.
  assign t1_live = t1_r.valid && !hold && i_rst_n;
  assign d_nxt = t1_live ? lookup_back : '0;
  assign o_accept_valid = t1_live && t1_r.source == SOURCE_CLIENT && lookup_accept;
  assign o_reject_valid = t1_live && t1_r.source == SOURCE_CLIENT && lookup_reject;
  assign o_decided_client = CLIENT_W'(t1_r.op.client);
  assign o_decided_id = t1_r.op.id;
  assign o_decided_lba = t1_r.op.lba;
  assign hit_check = o_accept_valid && lookup_back.valid && lookup_back.path == PATH_HIT;

  // The arbiter grants a client's next operation while the previous one is at T1. When that one
  // is rejected, the younger operation is dropped at T0 so the client keeps its order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      squash_r <= '0;
    end else if (!stall) begin
      squash_r <= '0;
      if (o_reject_valid) begin
        squash_r[t1_r.op.client] <= 1'b1;
      end
    end
  end

  assign squash = t0_r.valid && t0_r.source == SOURCE_CLIENT && squash_r[t0_r.op.client];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (t1_live && lookup_pointer_write) begin
      pointer_r[t1_set] <= lookup_pointer;
    end
  end

  // MSHR and list updates from T1, or from a refetch at E
  assign mshr_alloc = (t1_live && lookup_mshr_alloc) || refetch;
  assign mshr_line = refetch ? line_of(e_r.op.lba) : lookup_mshr_line;
  assign mshr_way = refetch ? e_r.way : lookup_mshr_way;
  assign mshr_wait = !refetch && lookup_mshr_wait;
  assign mshr_slot = lookup_mshr_slot;
  assign append = (t1_live && lookup_append) || refetch;
  assign append_new = refetch || lookup_append_new;
  assign append_mshr = append_new ? mshr_index : lookup_append_mshr;
  assign append_op = refetch ? e_r.op : t1_front.op;
  assign mshr_release = replay_go && pop_last;

  dcf_map_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_page     (i_map_page),
      .i_cam_line     (line_of(t0_r.op.lba)),
      .o_cam_hit      (cam_hit),
      .o_cam_index    (cam_index),
      .o_cam_reserved (cam_reserved),
      .o_free_count   (mshr_free),
      .i_alloc_valid  (mshr_alloc),
      .i_alloc_line   (mshr_line),
      .i_alloc_way    (mshr_way),
      .i_alloc_wait   (mshr_wait),
      .i_alloc_slot   (mshr_slot),
      .o_alloc_index  (mshr_index),
      .i_release_valid(mshr_release),
      .i_release_index(replay_index),
      .o_replay_valid (replay_valid),
      .o_replay_index (replay_index),
      .o_replay_way   (replay_way),
      .o_replay_line  (replay_line),
      .o_replay_dirty (replay_dirty),
      .i_slot_free    (slot_free),
      .i_slot_failed  (slot_failed),
      .o_local_slot   (local_slot),
      .o_local_beat   (local_beat),
      .i_local_data   (local_data),
      .o_local_done   (local_done),
      .i_local_hold   (local_hold),
      .o_local_slots  (local_slots),
      .o_local_pending(local_pending),
      .o_fill_valid   (fill_valid),
      .o_fill_way     (fill_way),
      .o_fill_set     (fill_set),
      .o_fill_beat    (fill_beat),
      .o_fill_code    (fill_code),
      .i_fill_write   (fill_write),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (o_dram_ar),
      .o_dram_ar_line (ar_line),
      .i_dram_r_valid (i_dram_r_valid),
      .o_dram_r_ready (o_dram_r_ready),
      .i_dram_r       (i_dram_r),
      .o_read_error   (read_error),
      .o_idle         (mshr_idle),
      .i_hit_valid    (hit_check),
      .i_hit_line     (line_of(t1_r.op.lba))
  );

  dcf_map_oplist u_oplist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append_valid(append),
      .i_append_new  (append_new),
      .i_append_mshr (append_mshr),
      .i_append_op   (append_op),
      .i_pop_valid   (replay_go),
      .i_pop_mshr    (replay_index),
      .o_pop_last    (pop_last),
      .o_pop_op      (pop_op),
      .o_free_count  (op_free),
      .o_length      (list_length)
  );

  dcf_map_writeback u_writeback (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_page     (i_map_page),
      .i_cam_line     (line_of(t0_r.op.lba)),
      .o_cam_hit      (slot_hit),
      .o_slot_free    (slot_free),
      .o_slot_failed  (slot_failed),
      .o_free_index   (slot_index),
      .i_alloc_valid  (t1_live && lookup_slot_alloc),
      .i_alloc_line   (lookup_slot_line),
      .i_load_valid   (victim_load),
      .i_load_slot    (e_r.slot),
      .i_load_entries (victim_entries),
      .i_local_slot   (local_slot),
      .i_local_beat   (local_beat),
      .o_local_data   (local_data),
      .i_local_done   (local_done),
      .i_resend       (i_clean_start),
      .i_resend_skip  (local_slots),
      .o_retry        (slots_retry),
      .o_dram_aw_valid(o_dram_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (o_dram_aw),
      .o_dram_w_valid (o_dram_w_valid),
      .i_dram_w_ready (i_dram_w_ready),
      .o_dram_w       (o_dram_w),
      .i_dram_b_valid (i_dram_b_valid),
      .o_dram_b_ready (o_dram_b_ready),
      .i_dram_b       (i_dram_b),
      .o_write_failed (write_failed),
      .i_read_valid   (o_dram_ar_valid && i_dram_ar_ready),
      .i_read_line    (ar_line),
      .o_idle         (slots_idle)
  );

  // D: one macro for an entry, all sixteen for a victim
  always_comb begin
    for (int lane = 0; lane < LINE_ENTRIES; lane++) begin
      d_read[lane] = d_r.valid &&
          (((d_r.path == PATH_HIT || d_r.path == PATH_REPLAY) && offset_of(d_r.op.lba) ==
            LINE_OFFSET_W'(unsigned'(lane))) || (d_r.path == PATH_VICTIM && d_r.victim_read));
      w_write[lane] = w_r.valid && w_r.write_data &&
          offset_of(w_r.op.lba) == LINE_OFFSET_W'(unsigned'(lane));
    end
  end

  // fill beats take the four macros of the beat when neither D nor W uses them
  always_comb begin
    fill_blocked = 1'b0;
    for (int lane = 0; lane < LINE_ENTRIES; lane++) begin
      if (fill_beat == BEAT_W'(unsigned'(lane / BEAT_ENTRIES)) && (d_read[lane] || w_write[lane]))
      begin
        fill_blocked = 1'b1;
      end
    end
  end

  assign fill_write = fill_valid && !fill_blocked;

  always_comb begin
    for (int lane = 0; lane < LINE_ENTRIES; lane++) begin
      fill_lane[lane] = fill_write && fill_beat == BEAT_W'(unsigned'(lane / BEAT_ENTRIES));
    end
  end

  for (genvar lane = 0; lane < LINE_ENTRIES; lane++) begin : g_data
    logic [DATA_ADDR_W-1:0] address;
    logic [ CODEWORD_W-1:0] wdata;

    always_comb begin
      address = {fill_way, fill_set};
      wdata   = fill_code[lane%BEAT_ENTRIES];
      if (d_read[lane]) begin
        address = {d_r.way, d_r.set};
      end else if (w_write[lane]) begin
        address = {w_r.way, w_r.set};
        wdata   = w_r.code;
      end
    end

    dcf_ram_sp #(
        .DEPTH(WAYS * SETS),
        .WIDTH(CODEWORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (d_read[lane] || w_write[lane] || fill_lane[lane]),
        .i_we   (w_write[lane] || fill_lane[lane]),
        .i_addr (address),
        .i_wdata(wdata),
        .o_rdata(data_rdata[lane])
    );
  end

  // tag array: read at T0, written at W
  assign w_tag = w_r.valid && w_r.write_tag;

  logic [TAG_WORD_W-1:0] tag_word;

  assign tag_rdata = tag_word_t'(tag_word);

  dcf_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(TAG_WORD_W)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (clearing_r || t0_r.valid || w_tag),
      .i_we   (clearing_r || w_tag),
      .i_addr (clearing_r ? clear_set_r : (w_tag ? w_r.set : set_of(t0_r.op.lba))),
      .i_wdata(clearing_r ? '0 : w_r.tags),
      .o_rdata(tag_word)
  );

  // E
  dcf_map_execute u_execute (
      .i_e             (e_r),
      .i_w             (w_r),
      .i_codes         (data_rdata),
      .o_c             (c_nxt),
      .o_view          (e_view),
      .o_refetch       (refetch),
      .o_victim_load   (victim_load),
      .o_victim_entries(victim_entries),
      .o_corrected     (ecc_corrected),
      .o_double        (ecc_double)
  );

  assign o_ecc_corrected = ecc_corrected && i_rst_n;
  assign o_ecc_double = ecc_double && i_rst_n;

  assign hold = refetch;

  // C
  dcf_map_commit u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_c             (c_r),
      .o_stall         (stall),
      .o_return        (commit_return),
      .o_resp_valid    (o_resp_valid),
      .o_resp          (o_resp),
      .o_record_valid  (o_record_valid),
      .i_record_ready  (i_record_ready),
      .o_record        (o_record),
      .o_valid_op_valid(o_valid_op_valid),
      .i_valid_op_ready(i_valid_op_ready),
      .o_valid_op      (o_valid_op),
      .o_seq_next      (o_seq_next),
      .i_seq_load      (i_seq_load),
      .i_seq_start     (i_seq_start)
  );

  // Commit holds the whole pipeline, and T0 and D read their macros again each held cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t0_r <= '0;
      t1_r <= '0;
      d_r  <= '0;
      e_r  <= '0;
      c_r  <= '0;
      w_r  <= '0;
    end else if (!stall) begin
      t0_r <= t0_nxt;
      t1_r <= t0_r.valid && !squash ? t1_nxt : '0;
      d_r  <= d_nxt;
      e_r  <= d_r;
      c_r  <= c_nxt;
      w_r  <= c_r;
    end else if (t0_r.valid && !t0_r.loaded) begin
      t0_r.op <= pop_op;
      t0_r.loaded <= 1'b1;
    end
  end

  // drain epochs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
      epoch_count_r <= '0;
    end else begin
      if (i_drain_flip) begin
        epoch_r <= !epoch_r;
      end
      for (int epoch = 0; epoch < 2; epoch++) begin
        epoch_count_r[epoch] <= epoch_count_r[epoch] +
            EPOCH_COUNT_W'(o_accept_valid && epoch_r == epoch[0]) -
            EPOCH_COUNT_W'(commit_return && c_r.op.epoch == epoch[0]);
      end
    end
  end

  assign o_drain_done = epoch_count_r[!epoch_r] == '0 && i_rst_n;

  // clean walk over every set
  // No local fill starts during a walk, and the walk waits for those under way, because a line
  // filled from a failed slot reaches the cache dirty and could land in a set already walked. No
  // local fill starts either in the cycle in which failed slots are sent again.
  assign local_hold   = i_clean_start || slots_retry || clean_active_r || clean_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_active_r <= 1'b0;
      clean_drain_r <= 1'b0;
      clean_set_r <= '0;
      clean_done_r <= 1'b0;
    end else begin
      clean_done_r <= 1'b0;
      if (i_clean_start) begin
        clean_active_r <= 1'b1;
        clean_drain_r <= 1'b0;
        clean_set_r <= '0;
      end else if (t1_live && t1_r.source == SOURCE_CLEAN && lookup_clean_next) begin
        clean_set_r <= clean_set_r + 1'b1;
        if (clean_set_r == LAST_SET) begin
          clean_active_r <= 1'b0;
          clean_drain_r  <= 1'b1;
        end
      end else if (clean_drain_r && slots_idle && !clean_inflight) begin
        clean_drain_r <= 1'b0;
        clean_done_r  <= 1'b1;
      end
    end
  end

  assign o_clean_done = clean_done_r && i_rst_n;

  assign o_writeback_fail = write_failed && i_rst_n;

  assign o_idle = !clearing_r && !t0_r.valid && !t1_r.valid && !d_r.valid && !e_r.valid &&
      !c_r.valid && !w_r.valid && mshr_idle && slots_idle && op_free == (OP_INDEX_W + 1)'(unsigned'(OPS)) &&
      !clean_active_r && !clean_drain_r;

  // statistics
  // An operation is counted once at T1 when accepted. A refetch sends it back through an MSHR
  // without a second count.
  assign entry_poisoned = ecc_double && !refetch &&
      (e_r.path == PATH_HIT || e_r.path == PATH_REPLAY);
  assign commit_cas = commit_return && c_r.op.kind == MAP_CAS;
  assign commit_poisoned = commit_return && c_r.changed && c_r.entry.poison && !c_r.previous.poison;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_hit        <= 1'b0;
      o_stat_miss       <= 1'b0;
      o_stat_relocation <= 1'b0;
      o_stat_cas_failed <= 1'b0;
      o_stat_poisoned   <= '0;
    end else begin
      o_stat_hit <= o_accept_valid && lookup_back.valid && lookup_back.path == PATH_HIT;
      o_stat_miss <= o_accept_valid && !(lookup_back.valid && lookup_back.path == PATH_HIT);
      o_stat_relocation <= commit_cas && c_r.changed && c_r.op.client == MAP_CLIENT_ALLOC;
      o_stat_cas_failed <= commit_cas && !c_r.changed;
      o_stat_poisoned   <= (read_error ? STAT_POISON_W'(unsigned'(BEAT_ENTRIES)) : '0) +
          STAT_POISON_W'(entry_poisoned) + STAT_POISON_W'(commit_poisoned);
    end
  end

`ifndef SYNTHESIS
  int in_flight;

  always_comb begin
    in_flight = OPS - int'(op_free);
    in_flight += int'(t0_r.valid && t0_r.source == SOURCE_REPLAY);
    in_flight += int'(t1_r.valid && t1_r.source == SOURCE_REPLAY);
    in_flight += int'(d_r.valid && (d_r.path == PATH_HIT || d_r.path == PATH_REPLAY));
    in_flight += int'(e_r.valid && (e_r.path == PATH_HIT || e_r.path == PATH_REPLAY));
    in_flight += int'(c_r.valid && (c_r.path == PATH_HIT || c_r.path == PATH_REPLAY));
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // no lost operation: accepted = returned + in flight
  assert property (int'(epoch_count_r[0]) + int'(epoch_count_r[1]) == in_flight)
  else $error("map operations lost or duplicated in the cache");

  assert property (t0_r.valid || d_r.valid || c_r.valid |-> !phase_r)
  else $error("even stage busy in an odd cycle");

  assert property (t1_r.valid || e_r.valid || w_r.valid |-> phase_r)
  else $error("odd stage busy in an even cycle");

  assert property (stall |-> !phase_r)
  else $error("commit stall in an odd cycle");

  assert property (t1_live && lookup_mshr_alloc |-> mshr_free >= (MSHR_W + 1)'(unsigned'(2)))
  else $error("a miss took the MSHR kept for refetches");

  assert property (refetch |-> mshr_free != '0 && op_free != '0)
  else $error("refetch without the spare MSHR and list entry");

  assert property (refetch |-> !(t1_r.valid && lookup_mshr_alloc && !hold))
  else $error("two MSHR allocations in one cycle");

  assert property (o_accept_valid |-> !lookup_reject)
  else $error("operation accepted and rejected together");

  assert property (squash |-> !phase_r)
  else $error("squash outside T0");

  assert property (o_resp_valid |-> int'(o_resp.client) < MAP_CLIENTS)
  else $error("result for no client");

  assert property (list_length[replay_index] != '0 || !replay_valid)
  else $error("MSHR in the replay queue with an empty list");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_op_ready && !o_accept_valid &&
                   !o_reject_valid && !o_resp_valid && !o_record_valid && !o_valid_op_valid &&
                   !o_dram_ar_valid && !o_dram_r_ready && !o_dram_aw_valid && !o_dram_w_valid &&
                   !o_dram_b_ready && !o_drain_done && !o_clean_done &&
                   !o_writeback_fail && !o_ecc_corrected && !o_ecc_double)
  else $error("map cache handshake or event in reset");

  cover property (refetch);
  cover property (hit_check);
  cover property (append && !append_new && replay_go && append_mshr == replay_index);
  cover property (t1_live && t1_r.source == SOURCE_CLIENT && lookup_reject);
  cover property (squash);
  cover property (fill_valid && fill_blocked);
`endif

endmodule
