module dcf_mount_root
  import dcf_pkg::*;
  import dcf_mount_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic         [DRAM_PAGE_W-1:0] i_root_page,
    output logic                           o_done,
    output logic                           o_fail,
    output fatal_cause_e                   o_fail_cause,
    output root_cursor_t                   o_cursor,
    output root_header_t                   o_header,
    output logic                           o_die_valid,
    input  logic                           i_die_ready,
    output die_beat_t                      o_die,
    input  logic         [   MAX_DIES-1:0] i_die_ready_bits,
    input  logic         [   MAX_DIES-1:0] i_die_open,
    input  logic                           i_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a root probe reads one slot, so only the result matters
    input  die_status_t                    i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_dram_ar_valid,
    input  logic                           i_dram_ar_ready,
    output dram_cmd_t                      o_dram_ar,
    input  logic                           i_dram_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // single-beat reads on one id, so neither tag nor last is needed
    input  dram_rbeat_t                    i_dram_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [MAX_DIES-1:0] PRESENT = MAX_DIES'((65'd1 << NUM_DIES) - 1);
  localparam logic [WL_W-1:0] LAST_WL = WL_W'(NUM_WLS - 1);
  localparam logic [WL_W:0] WL_COUNT = (WL_W + 1)'(NUM_WLS);
  localparam logic [LEVEL_W-1:0] UPPER = LEVEL_W'(2);
  localparam int ENTRY_BYTES_W = 4;

  typedef enum logic [3:0] {
    ROOT_IDLE,
    ROOT_ISSUE,
    ROOT_STATUS,
    ROOT_HEADER_ASK,
    ROOT_HEADER_TAKE,
    ROOT_MASK_ASK,
    ROOT_MASK_TAKE,
    ROOT_CHOOSE,
    ROOT_PLAN,
    ROOT_FINISH,
    ROOT_CURSOR,
    ROOT_DONE,
    ROOT_FAIL
  } root_state_e;

  typedef enum logic [1:0] {
    PROBE_FIRST,
    PROBE_SEARCH,
    PROBE_LAST,
    PROBE_BEFORE
  } probe_e;

  root_state_e                 state_r;
  fatal_cause_e                cause_r;

  // probe position
  probe_e                      probe_r;
  logic                        sb_r;
  logic         [    WL_W-1:0] wl_r;
  logic         [   DIE_W-1:0] die_r;
  logic         [ LEVEL_W-1:0] level_r;
  logic                        final_r;
  logic                        whole_check;
  logic         [MAX_DIES-1:0] probe_dies;
  logic         [     DIE_W:0] next_die;
  /* verilator lint_off UNUSEDSIGNAL */
  // a probe always has a die, so the none flag is not needed
  logic         [     DIE_W:0] first_die;
  /* verilator lint_on UNUSEDSIGNAL */

  // binary search bounds
  logic         [    WL_W-1:0] low_r;
  logic         [    WL_W-1:0] high_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the carry of the midpoint sum
  logic         [      WL_W:0] middle;
  /* verilator lint_on UNUSEDSIGNAL */

  // one probe
  logic                        readable_r;
  logic                        erased_r;
  logic                        nonempty_r;
  logic         [   DIE_W-1:0] top_die_r;
  root_header_t                header_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the magic is checked before the entry is taken
  root_header_t                entry_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [MAX_DIES-1:0] mask_r;

  // word line 0 of the superblock being searched
  logic                        first_found_r;
  logic         [   SEQ_W-1:0] first_seq_r;
  logic         [MAX_DIES-1:0] excluded_r;

  // last non-empty word line of each root superblock
  logic         [    WL_W-1:0] last_wl_r     [ROOT_SBS];
  logic         [   DIE_W-1:0] last_die_r    [ROOT_SBS];

  // newest root so far
  logic                        best_found_r;
  root_header_t                best_header_r;
  logic                        best_sb_r;
  logic         [    WL_W-1:0] best_wl_r;
  logic         [   DIE_W-1:0] best_die_r;
  logic         [MAX_DIES-1:0] best_mask_r;
  logic                        newer;
  logic                        parameters_ok;

  // cursor
  logic         [MAX_DIES-1:0] usable_dies;
  logic         [     DIE_W:0] cursor_same;
  /* verilator lint_off UNUSEDSIGNAL */
  // a root superblock always has a usable die
  logic         [     DIE_W:0] cursor_first;
  /* verilator lint_on UNUSEDSIGNAL */
  root_cursor_t                cursor_r;

  logic                        die_take;
  logic                        ar_take;
  logic                        r_take;
  logic                        r_error;

  assign probe_dies = (probe_r == PROBE_FIRST) ? PRESENT : PRESENT & ~excluded_r;
  assign next_die = die_from(probe_dies, (DIE_W + 1)'(die_r) + 1'b1);
  assign first_die = die_from(PRESENT & ~excluded_r, '0);
  assign whole_check = probe_r == PROBE_SEARCH || probe_r == PROBE_LAST;
  assign middle = ((WL_W + 1)'(low_r) + (WL_W + 1)'(high_r) + 1'b1) >> 1;

  assign entry_header = root_header_t'(i_dram_r.data);
  assign die_take = o_die_valid && i_die_ready;
  assign ar_take = o_dram_ar_valid && i_dram_ar_ready;
  assign r_take = i_dram_r_valid;
  assign r_error = i_dram_r.resp != AXI_RESP_OKAY;

  assign newer = !best_found_r || header_r.root_seq > best_header_r.root_seq;
  assign parameters_ok = int'(best_header_r.dies) == NUM_DIES &&
      int'(best_header_r.planes) == NUM_PLANES && int'(best_header_r.sbs) == NUM_SBS &&
      int'(best_header_r.wls) == NUM_WLS;

  assign usable_dies = PRESENT & ~best_mask_r;
  assign cursor_same = die_from(usable_dies, (DIE_W + 1)'(last_die_r[best_sb_r]) + 1'b1);
  assign cursor_first = die_from(usable_dies, '0);

  // probe read
  always_comb begin
    o_die = '0;
    o_die.die = die_r;
    o_die.first = 1'b1;
    o_die.last = 1'b1;
    o_die.data = read_header(
      die_r,
      '0,
      MAX_PLANES'(1),
      BLOCK_W'(sb_r),
      wl_page(
        wl_r, level_r
      ),
      SLOTS_PER_PAGE'(1),
      page_address(
        i_root_page)
    );
  end

  assign o_die_valid = state_r == ROOT_ISSUE && i_die_ready_bits[die_r] && !i_die_open[die_r];

  // header and exclusion entries
  always_comb begin
    o_dram_ar = '0;
    o_dram_ar.addr = page_address(i_root_page);
    if (state_r == ROOT_MASK_ASK) begin
      o_dram_ar.addr[ENTRY_BYTES_W+:7] = 7'(ROOT_EXCLUDED_ENTRY);
    end
  end

  assign o_dram_ar_valid = state_r == ROOT_HEADER_ASK || state_r == ROOT_MASK_ASK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ROOT_IDLE;
      cause_r <= FATAL_NONE;
      probe_r <= PROBE_FIRST;
      sb_r <= 1'b0;
      wl_r <= '0;
      die_r <= '0;
      level_r <= '0;
      final_r <= 1'b0;
      low_r <= '0;
      high_r <= '0;
      readable_r <= 1'b0;
      erased_r <= 1'b0;
      nonempty_r <= 1'b0;
      top_die_r <= '0;
      first_found_r <= 1'b0;
      first_seq_r <= '0;
      excluded_r <= '0;
      best_found_r <= 1'b0;
      best_sb_r <= 1'b0;
      best_wl_r <= '0;
      best_die_r <= '0;
      best_mask_r <= '0;
      best_header_r <= '0;
      for (int sb = 0; sb < ROOT_SBS; sb++) begin
        last_wl_r[sb]  <= '0;
        last_die_r[sb] <= '0;
      end
      cursor_r <= '0;
    end else begin
      case (state_r)
        ROOT_IDLE, ROOT_DONE, ROOT_FAIL: begin
          if (i_start) begin
            state_r <= ROOT_ISSUE;
            cause_r <= FATAL_NONE;
            probe_r <= PROBE_FIRST;
            sb_r <= 1'b0;
            wl_r <= '0;
            die_r <= '0;
            level_r <= '0;
            final_r <= 1'b0;
            nonempty_r <= 1'b0;
            first_found_r <= 1'b0;
            excluded_r <= '0;
            best_found_r <= 1'b0;
          end else if (state_r != ROOT_IDLE) begin
            state_r <= ROOT_IDLE;
          end
        end

        ROOT_ISSUE: begin
          if (die_take) begin
            state_r <= ROOT_STATUS;
          end
        end

        // A torn root program can leave its root slot erased while the middle or upper page holds
        // data, so a die of the search or of the last word line counts as erased only when all
        // three pages of plane 0 read erased.
        ROOT_STATUS: begin
          if (i_status_valid) begin
            readable_r <= 1'b0;
            erased_r <= i_status.result == DIE_ERASED;
            level_r <= '0;
            if (i_status.result == DIE_OK && level_r == '0) begin
              state_r <= ROOT_HEADER_ASK;
            end else if (final_r) begin
              state_r <= ROOT_FAIL;
              cause_r <= FATAL_NO_ROOT;
            end else if (i_status.result == DIE_ERASED && whole_check && level_r != UPPER) begin
              level_r <= level_r + 1'b1;
              state_r <= ROOT_ISSUE;
            end else begin
              state_r <= ROOT_CHOOSE;
            end
          end
        end

        ROOT_HEADER_ASK: begin
          if (ar_take) begin
            state_r <= ROOT_HEADER_TAKE;
          end
        end

        ROOT_HEADER_TAKE: begin
          if (r_take) begin
            if (r_error) begin
              state_r <= ROOT_FAIL;
              cause_r <= FATAL_CHECKPOINT_READ;
            end else if (final_r) begin
              state_r <= ROOT_DONE;
            end else if (entry_header.magic == ROOT_MAGIC) begin
              state_r <= ROOT_MASK_ASK;
            end else begin
              state_r <= ROOT_CHOOSE;
            end
          end
        end

        ROOT_MASK_ASK: begin
          if (ar_take) begin
            state_r <= ROOT_MASK_TAKE;
          end
        end

        ROOT_MASK_TAKE: begin
          if (r_take) begin
            readable_r <= 1'b1;
            if (r_error) begin
              state_r <= ROOT_FAIL;
              cause_r <= FATAL_CHECKPOINT_READ;
            end else begin
              state_r <= ROOT_CHOOSE;
            end
          end
        end

        // fold one probe result in, then go on to the next die or end the probe
        ROOT_CHOOSE: begin
          if (!erased_r) begin
            nonempty_r <= 1'b1;
            top_die_r  <= die_r;
          end
          if (readable_r && newer) begin
            best_found_r <= 1'b1;
            best_header_r <= header_r;
            best_sb_r <= sb_r;
            best_wl_r <= wl_r;
            best_die_r <= die_r;
            best_mask_r <= mask_r;
          end
          if (readable_r && probe_r == PROBE_FIRST &&
              (!first_found_r || header_r.root_seq > first_seq_r)) begin
            first_found_r <= 1'b1;
            first_seq_r <= header_r.root_seq;
            excluded_r <= mask_r;
          end
          if (!next_die[DIE_W]) begin
            die_r   <= next_die[DIE_W-1:0];
            state_r <= ROOT_ISSUE;
          end else begin
            state_r <= ROOT_PLAN;
          end
        end

        ROOT_PLAN: begin
          state_r <= ROOT_ISSUE;
          nonempty_r <= 1'b0;
          case (probe_r)
            PROBE_FIRST: begin
              low_r  <= '0;
              high_r <= LAST_WL;
              wl_r   <= '0;
              if (!first_found_r) begin
                state_r <= ROOT_FINISH;
              end else if (NUM_WLS > 1) begin
                probe_r <= PROBE_SEARCH;
                wl_r <= WL_W'(((NUM_WLS - 1) + 1) / 2);
              end else begin
                probe_r <= PROBE_LAST;
              end
            end
            PROBE_SEARCH: begin
              if (nonempty_r) begin
                low_r <= wl_r;
              end else begin
                high_r <= wl_r - 1'b1;
              end
              state_r <= ROOT_FINISH;
            end
            PROBE_LAST: begin
              last_wl_r[sb_r]  <= wl_r;
              last_die_r[sb_r] <= top_die_r;
              if (wl_r != '0) begin
                probe_r <= PROBE_BEFORE;
                wl_r <= wl_r - 1'b1;
              end else begin
                state_r <= ROOT_FINISH;
              end
            end
            PROBE_BEFORE: begin
              state_r <= ROOT_FINISH;
            end
            default: ;
          endcase
          die_r <= first_die[DIE_W-1:0];
        end

        // next binary search step, the next root superblock or the end of the search
        ROOT_FINISH: begin
          state_r <= ROOT_ISSUE;
          if (probe_r == PROBE_SEARCH) begin
            if (low_r < high_r) begin
              wl_r <= middle[WL_W-1:0];
            end else begin
              probe_r <= PROBE_LAST;
              wl_r <= low_r;
            end
          end else if (!sb_r) begin
            sb_r <= 1'b1;
            probe_r <= PROBE_FIRST;
            wl_r <= '0;
            die_r <= '0;
            first_found_r <= 1'b0;
            excluded_r <= '0;
          end else if (!best_found_r) begin
            state_r <= ROOT_FAIL;
            cause_r <= FATAL_NO_ROOT;
          end else if (!parameters_ok) begin
            state_r <= ROOT_FAIL;
            cause_r <= FATAL_ROOT_PARAMETERS;
          end else begin
            state_r <= ROOT_CURSOR;
          end
        end

        // the next root goes after the last programmed die of the current superblock
        ROOT_CURSOR: begin
          cursor_r.root_sb  <= best_sb_r;
          cursor_r.excluded <= best_mask_r;
          cursor_r.root_seq <= best_header_r.root_seq;
          if (!cursor_same[DIE_W]) begin
            cursor_r.wl   <= last_wl_r[best_sb_r];
            cursor_r.die  <= cursor_same[DIE_W-1:0];
            cursor_r.full <= 1'b0;
          end else begin
            cursor_r.wl   <= last_wl_r[best_sb_r] + 1'b1;
            cursor_r.die  <= cursor_first[DIE_W-1:0];
            cursor_r.full <= (WL_W + 1)'(last_wl_r[best_sb_r]) + 1'b1 == WL_COUNT;
          end
          final_r <= 1'b1;
          sb_r <= best_sb_r;
          wl_r <= best_wl_r;
          die_r <= best_die_r;
          state_r <= ROOT_ISSUE;
        end

        default: state_r <= ROOT_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ROOT_HEADER_TAKE && r_take) begin
      header_r <= root_header_t'(i_dram_r.data);
    end
    if (state_r == ROOT_MASK_TAKE && r_take) begin
      mask_r <= i_dram_r.data[MAX_DIES-1:0];
    end
  end

  assign o_done = state_r == ROOT_DONE;
  assign o_fail = state_r == ROOT_FAIL;
  assign o_fail_cause = cause_r;
  assign o_cursor = cursor_r;
  assign o_header = best_header_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_die_valid |-> int'(o_die.die) < NUM_DIES)
  else $error("root probe of an absent die");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ROOT_HEADER_TAKE || state_r == ROOT_MASK_TAKE) |-> !o_dram_ar_valid)
  else $error("second entry read while one is outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> best_found_r)
  else $error("search ended without a root");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_die_valid && level_r != '0 |-> whole_check && !final_r)
  else $error("root probe of a middle or upper page outside the search");
`endif

endmodule
