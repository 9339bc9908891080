module dcf_gc_walk
  import dcf_pkg::*;
  import dcf_gc_pkg::*;
#(
    parameter int NUM_DIES = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_WLS = MAX_WLS,
    parameter int WORD_DEPTH = 16,
    parameter int DIE_QUEUE_DEPTH = 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic        [   DRAM_PAGE_W-1:0] i_bitmap_page,
    input  logic        [   DRAM_PAGE_W-1:0] i_bbt_page,
    input  logic                             i_start,
    input  logic        [          SB_W-1:0] i_sb,
    output logic                             o_busy,
    output logic                             o_members_valid,
    output logic        [      MEMBER_W-1:0] o_members,
    output logic        [           DIE_W:0] o_member_dies,
    input  logic        [      MAX_DIES-1:0] i_dies_ready,
    input  logic                             i_credit_ok,
    output logic                             o_die_valid,
    input  logic                             i_die_ready,
    output die_beat_t                        o_die,
    output logic        [SLOTS_PER_PAGE-1:0] o_issue_slots,
    output logic                             o_dram_ar_valid,
    input  logic                             i_dram_ar_ready,
    output dram_cmd_t                        o_dram_ar,
    input  logic                             i_dram_r_valid,
    output logic                             o_dram_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // one ID and fixed burst lengths, so beats are counted instead
    input  dram_rbeat_t                      i_dram_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_dram_error
);

  localparam int PAGES = LEVELS * NUM_WLS;
  localparam int WORDS_PER_PAGE = (NUM_DIES + WORD_DIES - 1) / WORD_DIES;
  localparam int WORD_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int QUEUE_COUNT_W = $clog2(DIE_QUEUE_DEPTH + 1);
  localparam int MASK_BEATS = 2;
  localparam int MASK_DIES = AXI_DATA_W / MAX_PLANES;
  localparam int POP_W = $clog2(AXI_DATA_W + 1);
  localparam int DIE_INDEX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam logic [PAGE_W-1:0] LAST_PAGE = PAGE_W'(PAGES - 1);
  localparam logic [WORD_COUNT_W-1:0] PAGE_BEATS = WORD_COUNT_W'(WORDS_PER_PAGE);
  localparam logic [WORD_COUNT_W-1:0] WORD_LIMIT = WORD_COUNT_W'(WORD_DEPTH);
  localparam logic [PAGE_WORD_W-1:0] LAST_WORD = PAGE_WORD_W'(WORDS_PER_PAGE - 1);

  // bad-block bits of the members that exist in this build, per beat of the mask read
  function automatic logic [AXI_DATA_W-1:0] geometry_bits(input int beat);
    logic [AXI_DATA_W-1:0] bits;
    bits = '0;
    for (int die = 0; die < MASK_DIES; die++) begin
      for (int plane = 0; plane < MAX_PLANES; plane++) begin
        if (beat * MASK_DIES + die < NUM_DIES && plane < NUM_PLANES) begin
          bits[die*MAX_PLANES+plane] = 1'b1;
        end
      end
    end
    return bits;
  endfunction

  function automatic logic [POP_W-1:0] ones(input logic [AXI_DATA_W-1:0] bits);
    logic [POP_W-1:0] total;
    total = '0;
    for (int index = 0; index < AXI_DATA_W; index++) begin
      total = total + POP_W'(bits[index]);
    end
    return total;
  endfunction

  function automatic logic [DIE_W:0] dies_with_members(input logic [AXI_DATA_W-1:0] bits);
    logic [DIE_W:0] total;
    total = '0;
    for (int die = 0; die < MASK_DIES; die++) begin
      total = total + (DIE_W + 1)'(bits[die*MAX_PLANES+:MAX_PLANES] != '0);
    end
    return total;
  endfunction

  localparam logic [AXI_DATA_W-1:0] GEOMETRY_LOW = geometry_bits(0);
  localparam logic [AXI_DATA_W-1:0] GEOMETRY_HIGH = geometry_bits(1);
  localparam logic [DIE_MASK_W-1:0] PLANE_BITS = DIE_MASK_W'((1 << (NUM_PLANES * SLOTS_PER_PAGE)) - 1);

  // walk control
  logic                                                running_r;
  logic        [                SB_W-1:0]              sb_r;
  logic                                                mask_request_r;
  logic        [$clog2(MASK_BEATS+1)-1:0]              mask_beats_r;
  logic        [              PAGE_W-1:0]              request_page_r;
  logic                                                requests_done_r;
  logic        [        WORD_COUNT_W-1:0]              reserved_r;
  logic                                                finished;

  // read requests
  logic                                                ar_valid_r;
  dram_cmd_t                                           ar_r;
  logic                                                ar_load;
  logic                                                page_request;
  logic                                                page_load;
  logic                                                pop_word;

  // member count
  logic                                                mask_beat_valid_r;
  logic                                                mask_beat_high_r;
  logic        [          AXI_DATA_W-1:0]              mask_beat_r;
  logic                                                mask_error_r;
  logic        [            MEMBER_W-1:0]              members_r;
  logic        [               DIE_W:0]                member_dies_r;
  logic        [          AXI_DATA_W-1:0]              mask_good;
  logic                                                members_valid_r;
  logic                                                mask_last_r;
  logic                                                mask_beat;

  // bitmap words
  logic                                                word_push;
  logic                                                word_room;
  logic                                                word_valid;
  logic        [            AXI_DATA_W:0]              word_head;
  logic        [        WORD_COUNT_W-1:0]              word_count;
  logic        [         PAGE_WORD_W-1:0]              unpack_word_r;
  logic        [              PAGE_W-1:0]              unpack_page_r;
  logic        [          DIE_MASK_W-1:0]              word_masks        [WORD_DIES];

  // die queues
  logic        [            NUM_DIES-1:0]              want;
  logic        [            NUM_DIES-1:0]              room;
  logic        [            NUM_DIES-1:0]              head_valid;
  die_page_t   [            NUM_DIES-1:0]              head;
  logic        [            NUM_DIES-1:0][PLANE_W-1:0] head_plane;
  logic        [            NUM_DIES-1:0]              queue_empty;

  // read issue
  logic        [            NUM_DIES-1:0]              dies_ready_r;
  logic        [            NUM_DIES-1:0]              issue_request;
  logic        [            NUM_DIES-1:0]              issue_grant;
  logic        [         DIE_INDEX_W-1:0]              issue_index;
  logic                                                issue_load;
  logic                                                issue_taken;
  die_header_t                                         header;
  read_index_t                                         read_index;
  logic        [      SLOTS_PER_PAGE-1:0]              issue_slots;
  logic                                                offer_valid_r;
  logic        [            NUM_DIES-1:0]              offer_grant_r;
  die_header_t                                         offer_r;

  // start and finish
  assign finished = running_r && !mask_request_r && mask_beats_r == '0 && !mask_beat_valid_r &&
      !mask_last_r && requests_done_r && !ar_valid_r && reserved_r == '0 && (&queue_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end else if (finished) begin
      running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sb_r <= i_sb;
    end
  end

  assign o_busy = running_r;

  // read requests, the member mask first and then one burst per page
  assign page_request = running_r && !mask_request_r && !requests_done_r &&
      reserved_r + PAGE_BEATS <= WORD_LIMIT;
  assign ar_load = (!ar_valid_r || i_dram_ar_ready) && running_r &&
      (mask_request_r || page_request);
  assign page_load = ar_load && !mask_request_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_dram_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r.tag <= '0;
      if (mask_request_r) begin
        ar_r.addr <= {i_bbt_page, 12'h000} + AXI_ADDR_W'({sb_r, 5'b00000});
        ar_r.len  <= AXI_LEN_W'(MASK_BEATS - 1);
      end else begin
        ar_r.addr <= {i_bitmap_page, 12'h000} + AXI_ADDR_W'({sb_r, request_page_r, 7'b0000000});
        ar_r.len  <= AXI_LEN_W'(WORDS_PER_PAGE - 1);
      end
    end
  end

  assign o_dram_ar_valid = ar_valid_r && i_rst_n;
  assign o_dram_ar = ar_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_request_r  <= 1'b0;
      mask_beats_r    <= '0;
      request_page_r  <= '0;
      requests_done_r <= 1'b1;
    end else if (i_start) begin
      mask_request_r  <= 1'b1;
      mask_beats_r    <= ($clog2(MASK_BEATS + 1))'(MASK_BEATS);
      request_page_r  <= '0;
      requests_done_r <= 1'b0;
    end else begin
      if (ar_load && mask_request_r) begin
        mask_request_r <= 1'b0;
      end
      if (mask_beat) begin
        mask_beats_r <= mask_beats_r - 1'b1;
      end
      if (page_load) begin
        request_page_r  <= request_page_r + 1'b1;
        requests_done_r <= request_page_r == LAST_PAGE;
      end
    end
  end

  // Words are reserved when their burst is requested, so every beat finds room and the shared
  // read channel is never held up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (page_load ? PAGE_BEATS : '0) - WORD_COUNT_W'(pop_word);
    end
  end

  // read data
  assign o_dram_r_ready = i_rst_n;
  assign mask_beat = i_dram_r_valid && mask_beats_r != '0;
  assign word_push = i_dram_r_valid && mask_beats_r == '0;

  // member planes of the victim
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_beat_valid_r <= 1'b0;
      mask_last_r       <= 1'b0;
      members_valid_r   <= 1'b0;
    end else begin
      mask_beat_valid_r <= mask_beat;
      mask_last_r       <= mask_beat && mask_beats_r == 1;
      members_valid_r   <= mask_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mask_beat) begin
      mask_beat_r      <= i_dram_r.data;
      mask_beat_high_r <= mask_beats_r == 1;
    end
  end

  // A mask read with an error response counts no member, so the victim earns no grant.
  assign mask_good = ~mask_beat_r & (mask_beat_high_r ? GEOMETRY_HIGH : GEOMETRY_LOW);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      members_r     <= '0;
      member_dies_r <= '0;
      mask_error_r  <= 1'b0;
    end else begin
      if (mask_beat && i_dram_r.resp != AXI_RESP_OKAY) begin
        mask_error_r <= 1'b1;
      end
      if (mask_beat_valid_r) begin
        members_r     <= members_r + MEMBER_W'(ones(mask_good));
        member_dies_r <= member_dies_r + dies_with_members(mask_good);
      end
    end
  end

  assign o_members_valid = members_valid_r;
  assign o_members = mask_error_r ? '0 : members_r;
  assign o_member_dies = mask_error_r ? '0 : member_dies_r;

  // bitmap words, with their error flag
  dcf_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(word_push),
      .o_ready(word_room),
      .i_data ({i_dram_r.resp != AXI_RESP_OKAY, i_dram_r.data}),
      .o_valid(word_valid),
      .i_ready(pop_word),
      .o_data (word_head),
      .o_count(word_count)
  );

  assign o_dram_error = i_dram_r_valid && i_dram_r.resp != AXI_RESP_OKAY;

  // unpack a word into the queues of its eight dies
  always_comb begin
    for (int die = 0; die < WORD_DIES; die++) begin
      word_masks[die] = word_head[die*DIE_MASK_W+:DIE_MASK_W] & PLANE_BITS;
      if (word_head[AXI_DATA_W]) begin
        word_masks[die] = '0;
      end
    end
  end

  for (genvar die = 0; die < NUM_DIES; die++) begin : g_want
    assign want[die] = word_valid && unpack_word_r == PAGE_WORD_W'(unsigned'(die / WORD_DIES)) &&
        word_masks[die%WORD_DIES] != '0;
  end

  assign pop_word = word_valid && (want & ~room) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      unpack_word_r <= '0;
      unpack_page_r <= '0;
    end else if (pop_word) begin
      if (unpack_word_r == LAST_WORD) begin
        unpack_word_r <= '0;
        unpack_page_r <= unpack_page_r + 1'b1;
      end else begin
        unpack_word_r <= unpack_word_r + 1'b1;
      end
    end
  end

  // per-die queues of pages, the head giving up one plane per read
  for (genvar die = 0; die < NUM_DIES; die++) begin : g_die
    die_page_t                     entry_r   [DIE_QUEUE_DEPTH];
    logic      [QUEUE_COUNT_W-1:0] count_r;
    logic      [   DIE_MASK_W-1:0] remaining;
    logic                          push;
    logic                          taken;
    logic                          pop;
    logic      [      PLANE_W-1:0] plane;

    always_comb begin
      plane = '0;
      for (int index = MAX_PLANES - 1; index >= 0; index--) begin
        if (entry_r[0].masks[index*SLOTS_PER_PAGE+:SLOTS_PER_PAGE] != '0) begin
          plane = PLANE_W'(unsigned'(index));
        end
      end
    end

    assign push = want[die] && pop_word;
    assign taken = issue_taken && offer_grant_r[die];
    assign remaining = entry_r[0].masks &
        ~(DIE_MASK_W'({SLOTS_PER_PAGE{1'b1}}) << (int'(plane) * SLOTS_PER_PAGE));
    assign pop = taken && remaining == '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else begin
        count_r <= count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int index = 0; index < DIE_QUEUE_DEPTH; index++) begin
        if (pop) begin
          if (index + 1 < DIE_QUEUE_DEPTH) begin
            entry_r[index] <= entry_r[index+1];
          end
          if (push && int'(count_r) == index + 1) begin
            entry_r[index] <= '{page: unpack_page_r, masks: word_masks[die%WORD_DIES]};
          end
        end else begin
          if (taken && index == 0) begin
            entry_r[0].masks <= remaining;
          end
          if (push && int'(count_r) == index) begin
            entry_r[index] <= '{page: unpack_page_r, masks: word_masks[die%WORD_DIES]};
          end
        end
      end
    end

    assign room[die] = int'(count_r) < DIE_QUEUE_DEPTH;
    assign head_valid[die] = count_r != '0;
    assign head[die] = entry_r[0];
    assign head_plane[die] = plane;
    assign queue_empty[die] = count_r == '0;
  end

  // read pick
  // A read is picked from the dies seen ready in the previous cycle and is offered only while its
  // die is still ready. The offered die sits out the next pick, because taking the read changes
  // its queue head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dies_ready_r <= '0;
    end else begin
      dies_ready_r <= i_dies_ready[NUM_DIES-1:0];
    end
  end

  assign issue_request = head_valid & dies_ready_r & ~(offer_valid_r ? offer_grant_r : '0);
  assign issue_load = issue_request != '0;

  dcf_rr_arb #(
      .N(NUM_DIES)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (issue_request),
      .i_advance(issue_load),
      .o_grant  (issue_grant),
      .o_index  (issue_index)
  );

  assign issue_slots = head[issue_index].masks[int'(head_plane[issue_index])*SLOTS_PER_PAGE+:
      SLOTS_PER_PAGE];

  always_comb begin
    read_index = '{plane: head_plane[issue_index], page: head[issue_index].page};
    header = '0;
    header.kind = DIE_READ;
    header.die = DIE_W'(issue_index);
    header.ctx.unit = DIE_UNIT_GC;
    header.ctx.index = read_index;
    header.planes = MAX_PLANES'(1'b1) << head_plane[issue_index];
    header.block = sb_r;
    header.page = head[issue_index].page;
    header.slots = issue_slots;
  end

  // read offer
  // An offer that is not taken stays until a new pick replaces it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      offer_grant_r <= '0;
    end else if (issue_load) begin
      offer_valid_r <= 1'b1;
      offer_grant_r <= issue_grant;
    end else if (issue_taken) begin
      offer_valid_r <= 1'b0;
      offer_grant_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      offer_r <= header;
    end
  end

  assign o_die_valid = i_rst_n && offer_valid_r && i_credit_ok && i_dies_ready[offer_r.die];
  assign o_die = '{die: offer_r.die, first: 1'b1, last: 1'b1, data: offer_r};
  assign issue_taken = o_die_valid && i_die_ready;
  assign o_issue_slots = issue_taken ? offer_r.slots : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_start |-> !running_r)
  else $error("walk started while one runs");

  assert property (word_push |-> word_room && int'(word_count) < WORD_DEPTH)
  else $error("bitmap word with no room reserved");

  assert property (i_dram_r_valid |-> running_r)
  else $error("DRAM read data outside a walk");

  assert property (int'(reserved_r) <= WORD_DEPTH)
  else $error("more words reserved than the buffer holds");

  assert property (o_die_valid |-> i_dies_ready[o_die.die] && int'(o_die.die) < NUM_DIES)
  else $error("read offered to a die that is not ready");

  assert property (o_die_valid |-> offer_r.slots != '0)
  else $error("read with an empty slot mask");

  assert property (offer_valid_r |-> $onehot(offer_grant_r) && (offer_grant_r & head_valid) != '0)
  else $error("read offered for a die with no queued page");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("bitmap read changed while stalled");

  assert property (i_die_ready |-> o_die_valid)
  else $error("read taken while none is offered");

  assert property (pop_word |-> int'(unpack_page_r) < PAGES)
  else $error("bitmap word beyond the last page");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_die_valid && !o_dram_ar_valid &&
                   !o_dram_r_ready)
  else $error("walk handshake open in reset");

  cover property (o_die_valid && !i_die_ready);
  cover property (word_valid && !pop_word);
  cover property (issue_taken && $countones(issue_request) > 1);
  cover property (offer_valid_r && !i_dies_ready[offer_r.die]);
  cover property (o_die_valid && !i_die_ready && issue_load);
`endif

endmodule
