module dcf_victim_lists
  import dcf_pkg::*;
  import dcf_victim_pkg::*;
#(
    parameter int NUM_SBS = MAX_SBS
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_entry_valid,
    output logic                                          o_entry_ready,
    input  victim_entry_t                                 i_entry,
    input  logic                                          i_hold,
    input  logic                                          i_victim_valid,
    input  logic          [        SB_W-1:0]              i_victim_sb,
    output logic                                          o_idle,
    output logic          [ GENERATIONS-1:0][BUCKETS-1:0] o_nonempty,
    output logic          [GENERATION_W-1:0]              o_newest_generation,
    input  logic          [GENERATION_W-1:0]              i_head_generation,
    input  logic          [    BUCKET_W-1:0]              i_head_bucket,
    output logic          [        SB_W-1:0]              o_head_sb
);

  localparam int INDEX_W = $clog2(NUM_SBS);
  localparam int PLACE_W = $bits(victim_place_t);
  localparam logic [SB_W-1:0] NULL_SB = '0;
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);
  localparam logic [EPOCH_TAG_W-1:0] OLDEST_AGE = EPOCH_TAG_W'(unsigned'(GENERATIONS - 1));
  localparam logic [CLOSE_EPOCH_W-1:0] OLDEST_CLOSE_AGE = CLOSE_EPOCH_W'(unsigned'(GENERATIONS - 1));
  localparam logic [SB_W-1:0] FIRST_SB = SB_W'(unsigned'(ROOT_SBS));

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_UNLINK,
    ST_LINK,
    ST_SPLICE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // current operation
  victim_entry_t op_r;
  victim_entry_t op_nxt;
  logic op_victim_r;
  logic op_victim_nxt;
  logic [EPOCH_TAG_W-1:0] epoch_r;
  logic [EPOCH_TAG_W-1:0] epoch_nxt;
  logic [BUCKET_W-1:0] splice_bucket_r;
  logic [BUCKET_W-1:0] splice_bucket_nxt;

  // pending link writes
  logic unlink_r;
  logic link_r;
  logic [SB_W-1:0] before_r;
  logic [SB_W-1:0] after_r;
  logic [SB_W-1:0] tail_before_r;

  // list ends and membership
  logic [SB_W-1:0] head_r[GENERATIONS][BUCKETS];
  logic [SB_W-1:0] tail_r[GENERATIONS][BUCKETS];
  logic [GENERATIONS-1:0][BUCKETS-1:0] nonempty_r;
  logic [NUM_SBS-1:0] member_r;
  logic [NUM_SBS-1:0] chosen_r;

  // link and place RAMs
  logic prev_en;
  logic prev_we;
  logic [INDEX_W-1:0] prev_addr;
  logic [SB_W-1:0] prev_wdata;
  logic [SB_W-1:0] prev_rdata;
  logic next_en;
  logic next_we;
  logic [INDEX_W-1:0] next_addr;
  logic [SB_W-1:0] next_wdata;
  logic [SB_W-1:0] next_rdata;
  logic place_en;
  logic place_we;
  logic [INDEX_W-1:0] place_addr;
  victim_place_t place_wdata;
  logic [PLACE_W-1:0] place_rdata;
  victim_place_t place_read;

  // decision on the looked-up superblock
  logic [INDEX_W-1:0] op_index;
  logic is_member;
  logic is_chosen;
  logic wanted;
  logic do_unlink;
  logic do_link;
  logic [EPOCH_TAG_W-1:0] old_age;
  logic [GENERATION_W-1:0] old_generation;
  logic [CLOSE_EPOCH_W-1:0] close_age;
  logic [EPOCH_TAG_W-1:0] new_tag;
  logic [GENERATION_W-1:0] new_generation;
  logic new_nonempty;
  logic [SB_W-1:0] new_tail;

  // splice of the oldest generation into the next
  logic [GENERATION_W-1:0] oldest_generation;
  logic [GENERATION_W-1:0] younger_generation;
  logic splice_old;
  logic splice_join;

  logic start_victim;
  logic start_entry;

  assign o_newest_generation = epoch_r[GENERATION_W-1:0];
  assign oldest_generation = o_newest_generation + 1'b1;
  assign younger_generation = o_newest_generation + 2'd2;
  assign o_nonempty = nonempty_r;
  assign o_head_sb = head_r[i_head_generation][i_head_bucket];
  assign o_idle = state_r == ST_IDLE;

  // operation start
  assign start_victim = o_idle && i_victim_valid;
  assign o_entry_ready = i_rst_n && o_idle && !i_victim_valid && !i_hold;
  assign start_entry = o_entry_ready && i_entry_valid;

  // decision
  assign op_index = INDEX_W'(op_r.sb);
  assign place_read = victim_place_t'(place_rdata);
  assign is_member = member_r[op_index];
  assign is_chosen = chosen_r[op_index];
  assign wanted = op_r.eligible && !is_chosen && !op_victim_r;
  assign do_unlink = is_member && (!wanted || place_read.bucket != op_r.bucket);
  assign do_link = wanted && (!is_member || place_read.bucket != op_r.bucket);

  assign old_age = epoch_r - place_read.tag;
  assign old_generation = (old_age >= OLDEST_AGE) ? oldest_generation :
      place_read.tag[GENERATION_W-1:0];

  // an enrolment whose generation was spliced away joins the oldest one
  assign close_age = epoch_r[CLOSE_EPOCH_W-1:0] - op_r.close_epoch;
  assign new_tag = is_member ? place_read.tag :
      epoch_r - ((close_age >= OLDEST_CLOSE_AGE) ? OLDEST_AGE : EPOCH_TAG_W'(close_age));
  assign new_generation = is_member ? old_generation : new_tag[GENERATION_W-1:0];
  assign new_nonempty = nonempty_r[new_generation][op_r.bucket];
  assign new_tail = new_nonempty ? tail_r[new_generation][op_r.bucket] : NULL_SB;

  assign splice_old = nonempty_r[oldest_generation][splice_bucket_r];
  assign splice_join = splice_old && nonempty_r[younger_generation][splice_bucket_r];

  // sequence
  always_comb begin
    state_nxt = state_r;
    op_nxt = op_r;
    op_victim_nxt = op_victim_r;
    epoch_nxt = epoch_r;
    splice_bucket_nxt = splice_bucket_r;

    case (state_r)
      ST_IDLE: begin
        if (start_victim) begin
          op_nxt = '0;
          op_nxt.list_change = 1'b1;
          op_nxt.sb = i_victim_sb;
          op_victim_nxt = 1'b1;
          state_nxt = ST_DECIDE;
        end else if (start_entry) begin
          op_nxt = i_entry;
          op_victim_nxt = 1'b0;
          splice_bucket_nxt = '0;
          state_nxt = i_entry.list_change ? ST_DECIDE : ST_SPLICE;
        end
      end
      ST_DECIDE: state_nxt = ST_UNLINK;
      ST_UNLINK: state_nxt = ST_LINK;
      ST_LINK: begin
        splice_bucket_nxt = '0;
        state_nxt = op_r.epoch_end ? ST_SPLICE : ST_IDLE;
      end
      ST_SPLICE: begin
        splice_bucket_nxt = splice_bucket_r + 1'b1;
        if (splice_bucket_r == LAST_BUCKET) begin
          epoch_nxt = epoch_r + 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      op_victim_r <= 1'b0;
      epoch_r <= '0;
      splice_bucket_r <= '0;
      unlink_r <= 1'b0;
      link_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      op_victim_r <= op_victim_nxt;
      epoch_r <= epoch_nxt;
      splice_bucket_r <= splice_bucket_nxt;
      if (state_r == ST_DECIDE) begin
        unlink_r <= do_unlink;
        link_r   <= do_link;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r <= op_nxt;
    if (state_r == ST_DECIDE) begin
      before_r <= prev_rdata;
      after_r <= next_rdata;
      tail_before_r <= new_tail;
    end
  end

  // membership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_r <= '0;
      chosen_r <= '0;
    end else if (state_r == ST_DECIDE) begin
      member_r[op_index] <= wanted;
      if (op_victim_r) begin
        chosen_r[op_index] <= 1'b1;
      end else if (!op_r.eligible) begin
        chosen_r[op_index] <= 1'b0;
      end
    end
  end

  // list ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
    end else if (state_r == ST_DECIDE) begin
      if (do_unlink && prev_rdata == NULL_SB && next_rdata == NULL_SB) begin
        nonempty_r[old_generation][place_read.bucket] <= 1'b0;
      end
      if (do_link) begin
        nonempty_r[new_generation][op_r.bucket] <= 1'b1;
      end
    end else if (state_r == ST_SPLICE && splice_old) begin
      nonempty_r[oldest_generation][splice_bucket_r]  <= 1'b0;
      nonempty_r[younger_generation][splice_bucket_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DECIDE) begin
      if (do_unlink && prev_rdata == NULL_SB) begin
        head_r[old_generation][place_read.bucket] <= next_rdata;
      end
      if (do_unlink && next_rdata == NULL_SB) begin
        tail_r[old_generation][place_read.bucket] <= prev_rdata;
      end
      if (do_link && !new_nonempty) begin
        head_r[new_generation][op_r.bucket] <= op_r.sb;
      end
      if (do_link) begin
        tail_r[new_generation][op_r.bucket] <= op_r.sb;
      end
    end else if (state_r == ST_SPLICE && splice_old) begin
      head_r[younger_generation][splice_bucket_r] <= head_r[oldest_generation][splice_bucket_r];
      if (!splice_join) begin
        tail_r[younger_generation][splice_bucket_r] <= tail_r[oldest_generation][splice_bucket_r];
      end
    end
  end

  // RAM ports
  // each link RAM takes at most one write per cycle, so a move spreads its three next-pointer
  // writes over DECIDE, UNLINK and LINK.
  always_comb begin
    prev_en = 1'b0;
    prev_we = 1'b0;
    prev_addr = '0;
    prev_wdata = '0;
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = '0;
    next_wdata = '0;
    place_en = 1'b0;
    place_we = 1'b0;
    place_addr = '0;
    place_wdata = '0;

    case (state_r)
      ST_IDLE: begin
        if (start_victim || (start_entry && i_entry.list_change)) begin
          prev_en = 1'b1;
          next_en = 1'b1;
          place_en = 1'b1;
          prev_addr = INDEX_W'(start_victim ? i_victim_sb : i_entry.sb);
          next_addr = prev_addr;
          place_addr = prev_addr;
        end
      end
      ST_DECIDE: begin
        if (do_link) begin
          prev_en = 1'b1;
          prev_we = 1'b1;
          prev_addr = op_index;
          prev_wdata = new_tail;
          next_en = 1'b1;
          next_we = 1'b1;
          next_addr = op_index;
          next_wdata = NULL_SB;
          place_en = 1'b1;
          place_we = 1'b1;
          place_addr = op_index;
          place_wdata.bucket = op_r.bucket;
          place_wdata.tag = new_tag;
        end
      end
      ST_UNLINK: begin
        if (unlink_r && before_r != NULL_SB) begin
          next_en = 1'b1;
          next_we = 1'b1;
          next_addr = INDEX_W'(before_r);
          next_wdata = after_r;
        end
        if (unlink_r && after_r != NULL_SB) begin
          prev_en = 1'b1;
          prev_we = 1'b1;
          prev_addr = INDEX_W'(after_r);
          prev_wdata = before_r;
        end
      end
      ST_LINK: begin
        if (link_r && tail_before_r != NULL_SB) begin
          next_en = 1'b1;
          next_we = 1'b1;
          next_addr = INDEX_W'(tail_before_r);
          next_wdata = op_r.sb;
        end
      end
      ST_SPLICE: begin
        if (splice_join) begin
          next_en = 1'b1;
          next_we = 1'b1;
          next_addr = INDEX_W'(tail_r[oldest_generation][splice_bucket_r]);
          next_wdata = head_r[younger_generation][splice_bucket_r];
          prev_en = 1'b1;
          prev_we = 1'b1;
          prev_addr = INDEX_W'(head_r[younger_generation][splice_bucket_r]);
          prev_wdata = tail_r[oldest_generation][splice_bucket_r];
        end
      end
      default: ;
    endcase
  end

  dcf_ram_sp #(
      .DEPTH(NUM_SBS),
      .WIDTH(SB_W)
  ) u_prev (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (prev_en),
      .i_we   (prev_we),
      .i_addr (prev_addr),
      .i_wdata(prev_wdata),
      .o_rdata(prev_rdata)
  );

  dcf_ram_sp #(
      .DEPTH(NUM_SBS),
      .WIDTH(SB_W)
  ) u_next (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (next_en),
      .i_we   (next_we),
      .i_addr (next_addr),
      .i_wdata(next_wdata),
      .o_rdata(next_rdata)
  );

  dcf_ram_sp #(
      .DEPTH(NUM_SBS),
      .WIDTH(PLACE_W)
  ) u_place (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (place_en),
      .i_we   (place_we),
      .i_addr (place_addr),
      .i_wdata(place_wdata),
      .o_rdata(place_rdata)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  initial begin
    assert (NUM_SBS > ROOT_SBS && NUM_SBS <= MAX_SBS && EPOCH_TAG_W >= CLOSE_EPOCH_W)
    else $fatal(1, "bad victim list shape");
  end

  logic [GENERATIONS-1:0][BUCKETS-1:0] end_match;
  logic [GENERATIONS-1:0][BUCKETS-1:0] own_list;

  for (genvar generation = 0; generation < GENERATIONS; generation++) begin : g_match
    for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
      assign end_match[generation][bucket] = nonempty_r[generation][bucket] &&
          (head_r[generation][bucket] == op_r.sb || tail_r[generation][bucket] == op_r.sb);
      assign own_list[generation][bucket] = is_member && generation == int'(old_generation) &&
          bucket == int'(place_read.bucket);
    end
  end

  logic old_head;
  logic old_tail;

  assign old_head = head_r[old_generation][place_read.bucket] == op_r.sb;
  assign old_tail = tail_r[old_generation][place_read.bucket] == op_r.sb;

  // list integrity on every superblock the engine looks up
  assert property (state_r == ST_DECIDE && is_member |->
      nonempty_r[old_generation][place_read.bucket])
  else $error("member of an empty list");

  assert property (state_r == ST_DECIDE && is_member |-> (prev_rdata == NULL_SB) == old_head)
  else $error("list head and null previous link disagree");

  assert property (state_r == ST_DECIDE && is_member |-> (next_rdata == NULL_SB) == old_tail)
  else $error("list tail and null next link disagree");

  assert property (state_r == ST_DECIDE && is_member |->
      prev_rdata != op_r.sb && next_rdata != op_r.sb)
  else $error("superblock linked to itself");

  // each superblock on at most one list, and never a root or the null link
  assert property (state_r == ST_DECIDE |-> (end_match & ~own_list) == '0)
  else $error("superblock at the end of a list it is not on");

  assert property (state_r == ST_DECIDE && do_link |-> op_r.sb >= FIRST_SB)
  else $error("root superblock enrolled");

  assert property (start_entry && i_entry.list_change |-> int'(i_entry.sb) < NUM_SBS)
  else $error("superblock number out of range");

  assert property (state_r == ST_DECIDE && is_member && do_link |-> do_unlink)
  else $error("move without leaving the old list");

  // ends of every non-empty list
  for (genvar generation = 0; generation < GENERATIONS; generation++) begin : g_ends
    for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
      assert property (nonempty_r[generation][bucket] |->
          member_r[INDEX_W'(head_r[generation][bucket])] &&
          member_r[INDEX_W'(tail_r[generation][bucket])])
      else $error("list end is not a member");
    end
  end

  assert property (start_victim |-> member_r[INDEX_W'(i_victim_sb)])
  else $error("victim is not on a list");

  assert property (state_r == ST_SPLICE && splice_old |->
      member_r[INDEX_W'(head_r[oldest_generation][splice_bucket_r])])
  else $error("spliced list head is not a member");

  assert property (start_entry |-> !i_victim_valid)
  else $error("entry taken beside a victim removal");

  assert property (i_victim_valid |-> o_idle)
  else $error("victim removal while the engine is busy");

  cover property (state_r == ST_SPLICE && splice_join);
  cover property (state_r == ST_DECIDE && do_unlink && do_link);
  cover property (state_r == ST_DECIDE && is_member && old_age >= OLDEST_AGE);
`endif

endmodule
