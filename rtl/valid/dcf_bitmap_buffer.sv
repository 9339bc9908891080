module dcf_bitmap_buffer
  import dcf_pkg::*;
#(
    parameter int WORDS = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [  DRAM_PAGE_W-1:0] i_bitmap_page,
    input  logic                            i_bit_valid,
    output logic                            o_bit_ready,
    input  logic        [        PPA_W-1:0] i_bit_index,
    input  logic                            i_bit_value,
    output logic                            o_ar_valid,
    input  logic                            i_ar_ready,
    output dram_cmd_t                       o_ar,
    input  logic                            i_r_valid,
    output logic                            o_r_ready,
    input  dram_rbeat_t                     i_r,
    output logic                            o_aw_valid,
    input  logic                            i_aw_ready,
    output dram_cmd_t                       o_aw,
    output logic                            o_w_valid,
    input  logic                            i_w_ready,
    output dram_wbeat_t                     o_w,
    input  logic                            i_b_valid,
    output logic                            o_b_ready,
    input  dram_bresp_t                     i_b,
    output logic                            o_count_valid,
    input  logic                            i_count_ready,
    output logic        [         SB_W-1:0] o_count_sb,
    output logic signed [COUNT_DELTA_W-1:0] o_count_delta,
    input  logic        [         SB_W-1:0] i_drain_sb,
    output logic                            o_drain_busy,
    output logic                            o_idle,
    output logic                            o_error
);

  localparam int INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int POP_W = BITMAP_BIT_W + 1;
  localparam int WORD_BITS = 1 << BITMAP_BIT_W;
  localparam int PAGE_WORD_W = 12 - $clog2(AXI_STRB_W);
  localparam int PAGE_INDEX_W = BITMAP_WORD_W - PAGE_WORD_W;

  typedef enum logic [2:0] {
    WORD_FREE    = 3'd0,
    WORD_FETCH   = 3'd1,
    WORD_READING = 3'd2,
    WORD_DIRTY   = 3'd3,
    WORD_WRITING = 3'd4
  } word_state_e;

  typedef logic [BITMAP_WORD_W-1:0] word_index_t;
  typedef logic [WORD_BITS-1:0] word_data_t;

  // buffered words
  // While a word is being fetched, touched_r marks the bits that operations have already set
  // or cleared, and data_r holds their values. Once the word is present, data_r is the current
  // value and base_r is what DRAM holds (or will hold after the write in flight).
  word_state_e                         state_r            [WORDS];
  word_state_e                         state_nxt          [WORDS];
  word_index_t                         word_r             [WORDS];
  word_index_t                         word_nxt           [WORDS];
  word_data_t                          data_r             [WORDS];
  word_data_t                          data_nxt           [WORDS];
  word_data_t                          base_r             [WORDS];
  word_data_t                          base_nxt           [WORDS];
  word_data_t                          touched_r          [WORDS];
  word_data_t                          touched_nxt        [WORDS];

  // incoming bit operation
  logic                                bit_valid_r;
  word_index_t                         bit_word_r;
  logic        [     BITMAP_BIT_W-1:0] bit_offset_r;
  logic                                bit_value_r;
  word_data_t                          bit_mask;
  logic        [            WORDS-1:0] match;
  logic        [            WORDS-1:0] free;
  logic        [            WORDS-1:0] allocate;
  logic        [            WORDS-1:0] apply;
  logic                                hit;
  logic                                take;

  // read requests
  logic        [            WORDS-1:0] fetch_request;
  logic        [            WORDS-1:0] fetch_grant;
  logic        [          INDEX_W-1:0] fetch_index;
  logic                                ar_load;
  logic                                ar_valid_r;
  word_index_t                         ar_word_r;
  logic                                read_order_ready;
  logic                                read_order_valid;
  logic        [          INDEX_W-1:0] read_order_head;
  logic        [$clog2(WORDS + 1)-1:0] reads_outstanding;
  logic        [            WORDS-1:0] response;
  logic                                r_take;

  // write-backs
  logic        [            WORDS-1:0] dirty_request;
  logic        [            WORDS-1:0] dirty_grant;
  logic        [          INDEX_W-1:0] dirty_index;
  logic                                write_load;
  logic                                write_valid_r;
  word_index_t                         write_word_r;
  word_data_t                          write_data_r;
  word_data_t                          write_sets_r;
  word_data_t                          write_clears_r;
  logic                                aw_done_r;
  logic                                w_done_r;
  logic                                counted_r;
  logic                                write_retire;
  logic                                write_order_ready;
  logic                                write_order_valid;
  logic        [          INDEX_W-1:0] write_order_head;
  logic        [$clog2(WORDS + 1)-1:0] writes_outstanding;
  logic        [            WORDS-1:0] written;
  logic                                b_take;

  // sets of one superblock not yet in DRAM
  logic        [            WORDS-1:0] drain_sets_r;
  logic        [            WORDS-1:0] drain_match;
  logic                                drain_busy_r;

  // count updates
  logic        [            POP_W-1:0] set_flips;
  logic        [            POP_W-1:0] clear_flips;
  logic signed [    COUNT_DELTA_W-1:0] delta;
  logic                                count_load;
  logic                                count_valid_r;
  logic        [             SB_W-1:0] count_sb_r;
  logic signed [    COUNT_DELTA_W-1:0] count_delta_r;

  // dram address of a word
  function automatic logic [AXI_ADDR_W-1:0] word_address(input logic [DRAM_PAGE_W-1:0] page,
                                                         input word_index_t word);
    logic [DRAM_PAGE_W-1:0] word_page;
    word_page = page + DRAM_PAGE_W'(word[BITMAP_WORD_W-1-:PAGE_INDEX_W]);
    return {word_page, word[PAGE_WORD_W-1:0], {$clog2(AXI_STRB_W) {1'b0}}};
  endfunction

  function automatic logic [POP_W-1:0] popcount(input word_data_t bits);
    logic [POP_W-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < WORD_BITS; bit_index++) begin
      total = total + POP_W'(bits[bit_index]);
    end
    return total;
  endfunction

  // input register
  assign o_bit_ready = i_rst_n && (!bit_valid_r || take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_valid_r <= 1'b0;
    end else if (o_bit_ready) begin
      bit_valid_r <= i_bit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_bit_ready) begin
      bit_word_r   <= i_bit_index[PPA_W-1:BITMAP_BIT_W];
      bit_offset_r <= i_bit_index[BITMAP_BIT_W-1:0];
      bit_value_r  <= i_bit_value;
    end
  end

  // lookup and allocation
  assign bit_mask = word_data_t'(1) << bit_offset_r;

  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      match[entry] = (state_r[entry] != WORD_FREE) && (word_r[entry] == bit_word_r);
      free[entry]  = (state_r[entry] == WORD_FREE);
    end
  end

  assign allocate = free & (~free + 1'b1);
  assign hit = |match;
  assign take = bit_valid_r && (hit || (|free));
  assign apply = take ? (hit ? match : allocate) : '0;

  // per-entry next state
  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      state_nxt[entry] = state_r[entry];
      word_nxt[entry] = word_r[entry];
      data_nxt[entry] = data_r[entry];
      base_nxt[entry] = base_r[entry];
      touched_nxt[entry] = touched_r[entry];

      if (response[entry]) begin
        data_nxt[entry] = (i_r.data & ~touched_r[entry]) | (data_r[entry] & touched_r[entry]);
        base_nxt[entry] = i_r.data;
      end

      if (write_load && dirty_grant[entry]) begin
        base_nxt[entry] = data_r[entry];
      end

      if (apply[entry]) begin
        if (state_r[entry] == WORD_FREE) begin
          word_nxt[entry] = bit_word_r;
          touched_nxt[entry] = bit_mask;
          data_nxt[entry] = bit_value_r ? bit_mask : '0;
        end else begin
          touched_nxt[entry] = touched_r[entry] | bit_mask;
          data_nxt[entry] = bit_value_r ? (data_nxt[entry] | bit_mask) :
              (data_nxt[entry] & ~bit_mask);
        end
      end

      unique case (state_r[entry])
        WORD_FREE: begin
          if (apply[entry]) begin
            state_nxt[entry] = WORD_FETCH;
          end
        end
        WORD_FETCH: begin
          if (ar_load && fetch_grant[entry]) begin
            state_nxt[entry] = WORD_READING;
          end
        end
        WORD_READING: begin
          if (response[entry]) begin
            state_nxt[entry] = (data_nxt[entry] != base_nxt[entry]) ? WORD_DIRTY : WORD_FREE;
          end
        end
        WORD_DIRTY: begin
          if (write_load && dirty_grant[entry]) begin
            state_nxt[entry] = WORD_WRITING;
          end
        end
        WORD_WRITING: begin
          if (written[entry]) begin
            state_nxt[entry] = (data_nxt[entry] != base_nxt[entry]) ? WORD_DIRTY : WORD_FREE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WORDS; entry++) begin
      if (!i_rst_n) begin
        state_r[entry] <= WORD_FREE;
      end else begin
        state_r[entry] <= state_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WORDS; entry++) begin
      word_r[entry]    <= word_nxt[entry];
      data_r[entry]    <= data_nxt[entry];
      base_r[entry]    <= base_nxt[entry];
      touched_r[entry] <= touched_nxt[entry];
    end
  end

  // read requests
  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      fetch_request[entry] = (state_r[entry] == WORD_FETCH);
    end
  end

  assign ar_load = (|fetch_request) && (!ar_valid_r || i_ar_ready) && read_order_ready;

  dcf_rr_arb #(
      .N(WORDS)
  ) u_fetch_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (fetch_request),
      .i_advance(ar_load),
      .o_grant  (fetch_grant),
      .o_index  (fetch_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_word_r <= word_r[fetch_index];
    end
  end

  assign o_ar_valid = ar_valid_r && i_rst_n;
  assign o_ar.tag   = '0;
  assign o_ar.addr  = word_address(i_bitmap_page, ar_word_r);
  assign o_ar.len   = '0;

  // Reads and writes each use one id, so responses come back in request order and the
  // entry they belong to is the head of the matching order queue.
  dcf_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(WORDS)
  ) u_read_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_load),
      .o_ready(read_order_ready),
      .i_data (fetch_index),
      .o_valid(read_order_valid),
      .i_ready(r_take),
      .o_data (read_order_head),
      .o_count(reads_outstanding)
  );

  assign o_r_ready = i_rst_n;
  assign r_take = i_r_valid && o_r_ready;

  always_comb begin
    response = '0;
    if (r_take) begin
      response[read_order_head] = 1'b1;
    end
  end

  // write-backs
  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      dirty_request[entry] = (state_r[entry] == WORD_DIRTY);
    end
  end

  assign write_retire = write_valid_r && (aw_done_r || i_aw_ready) && (w_done_r || i_w_ready) &&
      (counted_r || count_load || delta == '0);
  assign write_load = (|dirty_request) && (!write_valid_r || write_retire) && write_order_ready;

  dcf_rr_arb #(
      .N(WORDS)
  ) u_dirty_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (dirty_request),
      .i_advance(write_load),
      .o_grant  (dirty_grant),
      .o_index  (dirty_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      aw_done_r <= 1'b0;
      w_done_r <= 1'b0;
      counted_r <= 1'b0;
    end else if (write_load) begin
      write_valid_r <= 1'b1;
      aw_done_r <= 1'b0;
      w_done_r <= 1'b0;
      counted_r <= 1'b0;
    end else if (write_retire) begin
      write_valid_r <= 1'b0;
    end else begin
      aw_done_r <= aw_done_r || i_aw_ready;
      w_done_r  <= w_done_r || i_w_ready;
      counted_r <= counted_r || count_load || delta == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_load) begin
      write_word_r   <= word_r[dirty_index];
      write_data_r   <= data_r[dirty_index];
      write_sets_r   <= data_r[dirty_index] & ~base_r[dirty_index];
      write_clears_r <= base_r[dirty_index] & ~data_r[dirty_index];
    end
  end

  assign o_aw_valid = write_valid_r && !aw_done_r && i_rst_n;
  assign o_aw.tag   = '0;
  assign o_aw.addr  = word_address(i_bitmap_page, write_word_r);
  assign o_aw.len   = '0;
  assign o_w_valid  = write_valid_r && !w_done_r && i_rst_n;
  assign o_w.data   = write_data_r;
  assign o_w.strb   = '1;
  assign o_w.last   = 1'b1;

  dcf_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(WORDS)
  ) u_write_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_load),
      .o_ready(write_order_ready),
      .i_data (dirty_index),
      .o_valid(write_order_valid),
      .i_ready(b_take),
      .o_data (write_order_head),
      .o_count(writes_outstanding)
  );

  assign o_b_ready = i_rst_n;
  assign b_take = i_b_valid && o_b_ready;

  always_comb begin
    written = '0;
    if (b_take) begin
      written[write_order_head] = 1'b1;
    end
  end

  // count change of the word being written
  assign set_flips = popcount(write_sets_r);
  assign clear_flips = popcount(write_clears_r);
  assign delta = signed'(COUNT_DELTA_W'(set_flips) - COUNT_DELTA_W'(clear_flips));
  assign count_load = write_valid_r && !counted_r && delta != '0 &&
      (!count_valid_r || i_count_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
    end else if (count_load) begin
      count_valid_r <= 1'b1;
    end else if (i_count_ready) begin
      count_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_load) begin
      count_sb_r    <= write_word_r[BITMAP_WORD_W-1-:SB_W];
      count_delta_r <= delta;
    end
  end

  assign o_count_valid = count_valid_r;
  assign o_count_sb = count_sb_r;
  assign o_count_delta = count_delta_r;

  // A set still buffered for the drain superblock keeps it busy, in the input register, in an
  // entry, or in a write whose response has not returned. Clears are left out, so a closed
  // superblock that only loses slots drains at once.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WORDS; entry++) begin
      if (!i_rst_n) begin
        drain_sets_r[entry] <= 1'b0;
      end else if (write_load && dirty_grant[entry]) begin
        drain_sets_r[entry] <= (data_r[entry] & ~base_r[entry]) != '0;
      end else if (written[entry]) begin
        drain_sets_r[entry] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      drain_match[entry] = state_r[entry] != WORD_FREE &&
          word_r[entry][BITMAP_WORD_W-1-:SB_W] == i_drain_sb &&
          (drain_sets_r[entry] ||
           (state_r[entry] inside {WORD_FETCH, WORD_READING} ? (data_r[entry] & touched_r[entry]) :
                                                               (data_r[entry] & ~base_r[entry])) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_busy_r <= 1'b0;
    end else begin
      drain_busy_r <= drain_match != '0 ||
          (bit_valid_r && bit_value_r && bit_word_r[BITMAP_WORD_W-1-:SB_W] == i_drain_sb);
    end
  end

  assign o_drain_busy = drain_busy_r;

  // status
  always_comb begin
    o_idle = !bit_valid_r && !ar_valid_r && !write_valid_r && !count_valid_r;
    for (int entry = 0; entry < WORDS; entry++) begin
      o_idle &= (state_r[entry] == WORD_FREE);
    end
  end

  assign o_error = (r_take && i_r.resp != AXI_RESP_OKAY) || (b_take && i_b.resp != AXI_RESP_OKAY);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property ($onehot0(match))
  else $error("bitmap word held in two entries");

  assert property (i_r_valid |-> read_order_valid && state_r[read_order_head] == WORD_READING)
  else $error("bitmap read response with no read outstanding");

  assert property (i_r_valid |-> i_r.last && i_r.tag == '0)
  else $error("bitmap read response of a burst or foreign tag");

  assert property (i_b_valid |-> write_order_valid && state_r[write_order_head] == WORD_WRITING)
  else $error("bitmap write response with no write outstanding");

  assert property (i_b_valid |-> i_b.tag == '0)
  else $error("bitmap write response with a foreign tag");

  assert property (o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar))
  else $error("AR changed while stalled");

  assert property (o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(o_aw))
  else $error("AW changed while stalled");

  assert property (o_w_valid && !i_w_ready |=> o_w_valid && $stable(o_w))
  else $error("W changed while stalled");

  assert property (o_count_valid && !i_count_ready |=> o_count_valid && $stable(o_count_delta))
  else $error("count update changed while stalled");

  assert property (i_bit_valid && !o_bit_ready |=> i_bit_valid && $stable(i_bit_index))
  else $error("bit operation changed while stalled");

  // a write leaves one entry for each word at most, so two writes of a word never overlap
  for (genvar entry = 0; entry < WORDS; entry++) begin : g_entry
    assert property (state_r[entry] inside {WORD_FREE, WORD_FETCH, WORD_READING, WORD_DIRTY,
                                            WORD_WRITING})
    else $error("bitmap entry %0d in an unknown state", entry);
  end

  assert property (o_idle |-> reads_outstanding == '0 && writes_outstanding == '0)
  else $error("idle with DRAM responses outstanding");

  logic [WORDS-1:0] writing;

  always_comb begin
    for (int entry = 0; entry < WORDS; entry++) begin
      writing[entry] = (state_r[entry] == WORD_WRITING);
    end
  end

  cover property (take && (match & writing) != '0);
  cover property (bit_valid_r && !hit && free == '0);
  cover property (take && (match & response) != '0);
  cover property (take && (match & written) != '0);
`endif

endmodule
