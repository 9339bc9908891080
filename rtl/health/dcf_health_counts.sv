module dcf_health_counts
  import dcf_pkg::*;
  import dcf_health_pkg::*;
#(
    parameter int ROOM_W = CANDIDATE_ROOM_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic         [ DRAM_PAGE_W-1:0] i_count_page,
    input  logic         [READ_COUNT_W-1:0] i_read_disturb,
    input  logic                            i_event_valid,
    input  count_event_t                    i_event,
    output logic                            o_event_hold,
    output logic                            o_ar_valid,
    input  logic                            i_ar_ready,
    output logic         [  AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                            i_r_valid,
    input  logic         [  AXI_DATA_W-1:0] i_r_data,
    input  logic                            i_r_error,
    output logic                            o_write_valid,
    input  logic                            i_write_ready,
    output logic         [  AXI_ADDR_W-1:0] o_write_addr,
    output logic         [  AXI_DATA_W-1:0] o_write_data,
    input  logic                            i_b_valid,
    input  logic                            i_b_error,
    input  logic         [      ROOM_W-1:0] i_cross_room,
    output logic         [      ROOM_W-1:0] o_reads,
    output logic                            o_cross_valid,
    output logic         [        SB_W-1:0] o_cross_sb,
    output logic                            o_dram_error,
    output logic                            o_idle
);

  localparam int ENTRY_INDEX_W = $clog2(COUNT_ENTRIES);
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  // An event enters the queue a cycle after its command beat, and the hold reaches the die
  // clients a cycle after the count that raised it, so two more events can arrive after the
  // hold is decided.
  localparam logic [EVENT_COUNT_W:0] HOLD_LEVEL = (EVENT_COUNT_W + 1)'(EVENT_DEPTH - 3);

  typedef enum logic [1:0] {
    PHASE_GATHER = 2'd0,
    PHASE_READ   = 2'd1,
    PHASE_WRITE  = 2'd2
  } phase_e;

  typedef logic [COUNT_LANES-1:0][DELTA_W-1:0] deltas_t;

  typedef struct packed {
    logic [ENTRY_INDEX_W-1:0]    entry;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } write_t;

  // entries
  logic         [        COUNT_ENTRIES-1:0]                   valid_r;
  logic         [        COUNT_ENTRIES-1:0]                   valid_nxt;
  logic         [        COUNT_ENTRIES-1:0][COUNT_WORD_W-1:0] word_r;
  logic         [        COUNT_ENTRIES-1:0][COUNT_WORD_W-1:0] word_nxt;
  deltas_t      [        COUNT_ENTRIES-1:0]                   delta_r;
  deltas_t      [        COUNT_ENTRIES-1:0]                   delta_nxt;
  logic         [        COUNT_ENTRIES-1:0][ COUNT_LANES-1:0] clear_r;
  logic         [        COUNT_ENTRIES-1:0][ COUNT_LANES-1:0] clear_nxt;
  phase_e       [        COUNT_ENTRIES-1:0]                   phase_r;
  phase_e       [        COUNT_ENTRIES-1:0]                   phase_nxt;

  // events
  logic                                                       event_valid;
  count_event_t                                               event_head;
  logic                                                       event_pop;
  logic                                                       event_push_ready;
  logic         [        EVENT_COUNT_W-1:0]                   event_count;
  logic                                                       hold_r;
  logic         [        COUNT_ENTRIES-1:0]                   hit;
  logic         [        COUNT_ENTRIES-1:0]                   free;
  logic         [        COUNT_ENTRIES-1:0]                   free_first;
  logic         [        COUNT_ENTRIES-1:0]                   target;

  // reads
  logic         [        COUNT_ENTRIES-1:0]                   gather;
  logic         [        ENTRY_INDEX_W-1:0]                   issue_index;
  logic                                                       issue;
  logic         [               ROOM_W-1:0]                   reads_r;
  logic                                                       read_order_ready;
  logic                                                       read_order_valid;
  logic         [        ENTRY_INDEX_W-1:0]                   read_entry;
  logic                                                       r_fire;
  logic         [           AXI_DATA_W-1:0]                   merged;
  logic                                                       crossed;

  // writes
  logic                                                       write_push_ready;
  logic                                                       write_valid;
  write_t                                                     write_head;
  write_t                                                     write_in;
  logic         [$clog2(COUNT_READS+1)-1:0]                   write_count;
  logic                                                       write_pop;
  logic                                                       done_order_ready;
  logic                                                       done_order_valid;
  logic         [        ENTRY_INDEX_W-1:0]                   done_entry;
  logic                                                       b_fire;

  function automatic logic [AXI_ADDR_W-1:0] count_address(input logic [DRAM_PAGE_W-1:0] page,
                                                          input logic [COUNT_WORD_W-1:0] word);
    return word_address(page, 20'(word));
  endfunction

  // event queue, taken off the die command stream
  /* verilator lint_off PINCONNECTEMPTY */
  dcf_fifo #(
      .WIDTH($bits(count_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_event_valid),
      .o_ready(event_push_ready),
      .i_data (i_event),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_head),
      .o_count(event_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= (EVENT_COUNT_W + 1)'(event_count) + (EVENT_COUNT_W + 1)'(i_event_valid) >= HOLD_LEVEL;
    end
  end

  assign o_event_hold = hold_r;

  // entry lookup, one event per cycle
  always_comb begin
    for (int entry = 0; entry < COUNT_ENTRIES; entry++) begin
      hit[entry] = valid_r[entry] && word_r[entry] == event_head.word;
    end
  end

  assign free = ~valid_r;
  assign free_first = free & (~free + 1'b1);
  assign target = (hit != '0) ? hit : free_first;
  assign event_pop = event_valid && target != '0;

  // read issue, only with room for its merged word and for a crossing
  always_comb begin
    for (int entry = 0; entry < COUNT_ENTRIES; entry++) begin
      gather[entry] = valid_r[entry] && phase_r[entry] == PHASE_GATHER;
    end
  end

  dcf_rr_arb #(
      .N(COUNT_ENTRIES)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (gather),
      .i_advance(issue),
      .o_grant  (),
      .o_index  (issue_index)
  );

  assign o_ar_valid = i_rst_n && gather != '0 && reads_r < i_cross_room &&
      int'(reads_r) + int'(write_count) < COUNT_READS && read_order_ready;
  assign o_ar_addr = count_address(i_count_page, word_r[issue_index]);
  assign issue = o_ar_valid && i_ar_ready;

  dcf_fifo #(
      .WIDTH(ENTRY_INDEX_W),
      .DEPTH(COUNT_READS)
  ) u_read_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(read_order_ready),
      .i_data (issue_index),
      .o_valid(read_order_valid),
      .i_ready(r_fire),
      .o_data (read_entry),
      .o_count()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + ROOM_W'(issue) - ROOM_W'(r_fire);
    end
  end

  assign o_reads = reads_r;

  // merge, saturating at the count's top
  assign r_fire  = i_r_valid && read_order_valid;

  always_comb begin
    logic [READ_COUNT_W-1:0] stored;
    logic [  READ_COUNT_W:0] sum;
    logic [READ_COUNT_W-1:0] merged_count;
    merged  = '0;
    crossed = 1'b0;
    for (int lane = 0; lane < COUNT_LANES; lane++) begin
      stored = clear_r[read_entry][lane] ? '0 : i_r_data[lane*READ_COUNT_W+:READ_COUNT_W];
      sum = (READ_COUNT_W + 1)'(stored) + (READ_COUNT_W + 1)'(delta_r[read_entry][lane]);
      merged_count = sum[READ_COUNT_W] ? '1 : sum[READ_COUNT_W-1:0];
      merged[lane*READ_COUNT_W+:READ_COUNT_W] = merged_count;
      if (stored < i_read_disturb && merged_count >= i_read_disturb) begin
        crossed = 1'b1;
      end
    end
  end

  assign o_cross_valid = r_fire && !i_r_error && crossed;
  assign o_cross_sb = SB_W'(word_r[read_entry] >> (COUNT_WORD_W - SB_W));

  assign write_in = '{
          entry: read_entry,
          addr: count_address(i_count_page, word_r[read_entry]),
          data: merged
      };

  dcf_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(COUNT_READS)
  ) u_writes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_fire && !i_r_error),
      .o_ready(write_push_ready),
      .i_data (write_in),
      .o_valid(write_valid),
      .i_ready(write_pop),
      .o_data (write_head),
      .o_count(write_count)
  );

  assign o_write_valid = write_valid && done_order_ready;
  assign o_write_addr = write_head.addr;
  assign o_write_data = write_head.data;
  assign write_pop = o_write_valid && i_write_ready;

  dcf_fifo #(
      .WIDTH(ENTRY_INDEX_W),
      .DEPTH(COUNT_READS)
  ) u_done_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_pop),
      .o_ready(done_order_ready),
      .i_data (write_head.entry),
      .o_valid(done_order_valid),
      .i_ready(b_fire),
      .o_data (done_entry),
      .o_count()
  );

  assign b_fire = i_b_valid && done_order_valid;

  // entry updates
  always_comb begin
    logic               settle;
    logic [DELTA_W-1:0] bumped;
    bumped    = '0;
    valid_nxt = valid_r;
    word_nxt  = word_r;
    delta_nxt = delta_r;
    clear_nxt = clear_r;
    phase_nxt = phase_r;
    for (int entry = 0; entry < COUNT_ENTRIES; entry++) begin
      settle = 1'b0;

      if (issue && issue_index == ENTRY_INDEX_W'(unsigned'(entry))) begin
        phase_nxt[entry] = PHASE_READ;
      end

      if (r_fire && read_entry == ENTRY_INDEX_W'(unsigned'(entry))) begin
        delta_nxt[entry] = '0;
        clear_nxt[entry] = '0;
        phase_nxt[entry] = i_r_error ? PHASE_GATHER : PHASE_WRITE;
        settle = i_r_error;
      end

      if (b_fire && done_entry == ENTRY_INDEX_W'(unsigned'(entry))) begin
        phase_nxt[entry] = PHASE_GATHER;
        settle = 1'b1;
      end

      if (event_pop && target[entry]) begin
        if (!hit[entry]) begin
          valid_nxt[entry] = 1'b1;
          word_nxt[entry]  = event_head.word;
          delta_nxt[entry] = '0;
          clear_nxt[entry] = '0;
          phase_nxt[entry] = PHASE_GATHER;
        end
        for (int lane = 0; lane < COUNT_LANES; lane++) begin
          if (event_head.lanes[lane]) begin
            bumped = delta_nxt[entry][lane] + 1'b1;
            if (event_head.clear) begin
              delta_nxt[entry][lane] = '0;
              clear_nxt[entry][lane] = 1'b1;
            end else if (bumped != '0) begin
              delta_nxt[entry][lane] = bumped;
            end
          end
        end
      end

      // an entry with nothing left to write leaves once its last access is over
      if (settle && delta_nxt[entry] == '0 && clear_nxt[entry] == '0) begin
        valid_nxt[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      phase_r <= '{default: PHASE_GATHER};
    end else begin
      valid_r <= valid_nxt;
      phase_r <= phase_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r  <= word_nxt;
    delta_r <= delta_nxt;
    clear_r <= clear_nxt;
  end

  assign o_dram_error = i_rst_n && ((r_fire && i_r_error) || (b_fire && i_b_error));
  assign o_idle = valid_r == '0 && !event_valid;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  for (genvar entry = 0; entry < COUNT_ENTRIES; entry++) begin : g_checks
    for (genvar other = entry + 1; other < COUNT_ENTRIES; other++) begin : g_pairs
      assert property (!(valid_r[entry] && valid_r[other] && word_r[entry] == word_r[other]))
      else $error("two count entries hold one word");
    end

    assert property (valid_r[entry] && phase_r[entry] == PHASE_GATHER |->
                     delta_r[entry] != '0 || clear_r[entry] != '0)
    else $error("count entry waits with nothing to write");
  end

  assert property ($onehot0(hit))
  else $error("event hits two entries");

  assert property (i_event_valid |-> event_push_ready)
  else $error("read count event with the queue full");

  assert property (i_r_valid |-> read_order_valid)
  else $error("read count data with no read in flight");

  assert property (i_b_valid |-> done_order_valid)
  else $error("read count response with no write in flight");

  assert property (r_fire && !i_r_error |-> write_push_ready)
  else $error("merged read count word has no room");

  assert property (o_cross_valid |-> reads_r <= i_cross_room && i_cross_room != '0)
  else $error("crossing without a reserved candidate place");

  assert property (o_write_valid && !i_write_ready |=> o_write_valid && $stable(
      o_write_addr
  ) && $stable(
      o_write_data
  ))
  else $error("read count write changed while waiting");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ar_valid && !o_write_valid && !o_cross_valid)
  else $error("read count handshake open during reset");
`endif

endmodule
