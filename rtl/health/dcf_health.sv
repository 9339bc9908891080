module dcf_health
  import dcf_pkg::*;
  import dcf_health_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int CREDIT_W   = 7,
    parameter int HOST_READS = 256
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic            [ DRAM_PAGE_W-1:0] i_bbt_page,
    input  logic            [ DRAM_PAGE_W-1:0] i_count_page,
    input  logic            [ DRAM_PAGE_W-1:0] i_scratch_page,
    input  logic            [READ_COUNT_W-1:0] i_read_disturb,
    input  logic            [ CORRECTED_W-1:0] i_corrected_limit,
    input  logic            [       SEQ_W-1:0] i_seq_next,
    input  logic                               i_poison_valid,
    output logic                               o_poison_ready,
    input  poison_req_t                        i_poison,
    input  logic            [    CREDIT_W-1:0] i_poison_credit,
    output logic                               o_poison_credit_take,
    output logic                               o_poison_credit_return,
    input  logic                               i_throttle,
    output logic                               o_map_valid,
    input  logic                               i_map_ready,
    output map_req_t                           o_map,
    input  logic                               i_map_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a poison needs only its outcome
    input  map_resp_t                          i_map_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_program_fail_valid,
    input  media_fail_t                        i_program_fail,
    input  logic                               i_erase_fail_valid,
    input  media_fail_t                        i_erase_fail,
    input  logic                               i_checkpoint_fail_valid,
    input  logic                               i_checkpoint_fail_erase,
    input  media_fail_t                        i_checkpoint_fail,
    input  logic                               i_mount_fail_valid,
    input  media_fail_t                        i_mount_fail,
    output logic                               o_retire_valid,
    input  logic                               i_retire_ready,
    output control_record_t                    o_retire,
    input  logic                               i_lost_valid,
    output logic                               o_lost_ready,
    input  ppa_t                               i_lost,
    output logic                               o_refresh_valid,
    input  logic                               i_refresh_ready,
    output refresh_req_t                       o_refresh,
    output logic                               o_sb_read_valid,
    input  logic                               i_sb_read_ready,
    output logic            [        SB_W-1:0] o_sb_read_sb,
    input  logic                               i_sb_report_valid,
    input  sb_report_t                         i_sb_report,
    input  logic                               i_snoop_cmd_valid,
    input  logic                               i_snoop_cmd_first,
    input  logic            [  DIE_BEAT_W-1:0] i_snoop_cmd_beat,
    input  logic                               i_snoop_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the corrected bits of a read and its owner
    input  die_status_t                        i_snoop_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [    MAX_DIES-1:0] i_dies_ready,
    input  logic            [    MAX_DIES-1:0] i_dies_open,
    output logic                               o_die_valid,
    input  logic                               i_die_ready,
    output die_beat_t                          o_die,
    input  logic                               i_status_valid,
    output logic                               o_status_ready,
    input  die_status_t                        i_status,
    output logic                               o_dram_ar_valid,
    input  logic                               i_dram_ar_ready,
    output dram_cmd_t                          o_dram_ar,
    input  logic                               i_dram_r_valid,
    output logic                               o_dram_r_ready,
    input  dram_rbeat_t                        i_dram_r,
    output logic                               o_dram_aw_valid,
    input  logic                               i_dram_aw_ready,
    output dram_cmd_t                          o_dram_aw,
    output logic                               o_dram_w_valid,
    input  logic                               i_dram_w_ready,
    output dram_wbeat_t                        o_dram_w,
    input  logic                               i_dram_b_valid,
    output logic                               o_dram_b_ready,
    input  dram_bresp_t                        i_dram_b,
    output logic                               o_lost_report_valid,
    output lost_report_t                       o_lost_report,
    output logic                               o_lost_done_clear,
    output logic                               o_media_error_valid,
    output media_error_t                       o_media_error,
    output logic                               o_count_hold,
    output logic                               o_dram_error,
    output logic                               o_idle
);

  localparam int ROOM_W = CANDIDATE_ROOM_W;
  localparam int HOST_READ_W = $clog2(HOST_READS);

  // die command stream
  /* verilator lint_off UNUSEDSIGNAL */
  // reads and erases are counted by block
  die_header_t                      seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             seen_read;
  logic                             seen_erase;
  logic         [BLOCK_INDEX_W-1:0] seen_index;
  logic                             event_valid_r;
  count_event_t                     event_r;
  logic                             erase_valid_r;
  logic         [         SB_W-1:0] erase_sb_r;
  logic         [         SB_W-1:0] gc_block_r;

  // corrected bits
  logic                             status_high;
  logic                             corrected_valid_r;
  logic                             corrected_gc_r;
  logic         [         SB_W-1:0] host_block;

  // map client
  logic                             poison_head_valid;
  poison_req_t                      poison_head;
  logic                             poison_pop;
  logic                             request_valid_r;
  map_req_t                         request_r;
  logic                             request_load;
  logic                             request_take;
  logic                             lost_cas_valid;
  poison_req_t                      lost_cas;
  logic                             lost_cas_ready;
  logic                             resp_mine;
  logic                             credit_return_r;
  logic                             lost_done_valid;
  logic                             media_valid_r;

  // units
  logic                             retire_ar_valid;
  logic                             retire_ar_ready;
  logic         [   AXI_ADDR_W-1:0] retire_ar_addr;
  logic                             retire_write_valid;
  logic                             retire_write_ready;
  logic         [   AXI_ADDR_W-1:0] retire_write_addr;
  logic         [   AXI_DATA_W-1:0] retire_write_data;
  logic                             retire_media_valid;
  media_error_t                     retire_media;
  logic                             retire_dram_error;
  logic                             retire_idle;
  logic                             lost_ar_valid;
  logic                             lost_ar_ready;
  logic         [   AXI_ADDR_W-1:0] lost_ar_addr;
  logic         [    AXI_LEN_W-1:0] lost_ar_len;
  logic                             lost_media_valid;
  media_error_t                     lost_media;
  logic                             lost_dram_error;
  logic                             lost_idle;
  logic                             counts_ar_valid;
  logic                             counts_ar_ready;
  logic         [   AXI_ADDR_W-1:0] counts_ar_addr;
  logic                             counts_write_valid;
  logic                             counts_write_ready;
  logic         [   AXI_ADDR_W-1:0] counts_write_addr;
  logic         [   AXI_DATA_W-1:0] counts_write_data;
  logic                             counts_dram_error;
  logic                             counts_idle;
  logic         [       ROOM_W-1:0] counts_reads;
  logic         [       ROOM_W-1:0] cross_room;
  logic                             cross_valid;
  logic         [         SB_W-1:0] cross_sb;
  logic                             refresh_idle;

  // DRAM routing
  logic                             r_error;
  logic         [   DRAM_SUB_W-1:0] r_sub;
  logic         [   DRAM_SUB_W-1:0] b_sub;
  logic                             b_error;
  logic                             ar_load;
  logic                             ar_valid_r;
  dram_cmd_t                        ar_r;
  logic                             write_valid_r;
  logic                             aw_sent_r;
  logic                             w_sent_r;
  dram_cmd_t                        aw_r;
  logic         [   AXI_DATA_W-1:0] w_data_r;
  logic                             aw_fire;
  logic                             w_fire;
  logic                             write_free;
  logic                             write_load;

  // decode of every command beat that starts a command
  assign seen = die_header_t'(i_snoop_cmd_beat);
  assign seen_read = i_snoop_cmd_valid && i_snoop_cmd_first && seen.kind == DIE_READ &&
      (seen.ctx.unit == DIE_UNIT_FRONTEND || seen.ctx.unit == DIE_UNIT_GC);
  assign seen_erase = i_snoop_cmd_valid && i_snoop_cmd_first && seen.kind == DIE_ERASE &&
      seen.planes != '0;
  assign seen_index = {seen.block, seen.die, lowest_plane(seen.planes)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
      erase_valid_r <= 1'b0;
    end else begin
      event_valid_r <= seen_read || seen_erase;
      erase_valid_r <= seen_erase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seen_erase) begin
      event_r.word  <= COUNT_WORD_W'({seen.block, seen.die[DIE_W-1:1]});
      event_r.lanes <= COUNT_LANES'(seen.planes) << {seen.die[0], 2'b00};
      event_r.clear <= 1'b1;
    end else begin
      event_r.word  <= COUNT_WORD_W'(seen_index >> COUNT_LANE_W);
      event_r.lanes <= COUNT_LANES'(1'b1) << seen_index[COUNT_LANE_W-1:0];
      event_r.clear <= 1'b0;
    end
    erase_sb_r <= seen.block;
  end

  // block of each read in flight, by host read index or the one GC victim
  dcf_ram_1r1w #(
      .DEPTH(HOST_READS),
      .WIDTH(SB_W)
  ) u_host_blocks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (status_high),
      .i_raddr(HOST_READ_W'(i_snoop_status.ctx.index)),
      .o_rdata(host_block),
      .i_we   (seen_read && seen.ctx.unit == DIE_UNIT_FRONTEND),
      .i_waddr(HOST_READ_W'(seen.ctx.index)),
      .i_wdata(seen.block)
  );

  always_ff @(posedge i_clk) begin
    if (seen_read && seen.ctx.unit == DIE_UNIT_GC) begin
      gc_block_r <= seen.block;
    end
  end

  assign status_high = i_snoop_status_valid && i_snoop_status.result == DIE_OK &&
      i_snoop_status.corrected > i_corrected_limit &&
      (i_snoop_status.ctx.unit == DIE_UNIT_FRONTEND || i_snoop_status.ctx.unit == DIE_UNIT_GC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_valid_r <= 1'b0;
    end else begin
      corrected_valid_r <= status_high;
    end
  end

  always_ff @(posedge i_clk) begin
    corrected_gc_r <= i_snoop_status.ctx.unit == DIE_UNIT_GC;
  end

  dcf_health_counts #(
      .ROOM_W(ROOM_W)
  ) u_counts (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_count_page  (i_count_page),
      .i_read_disturb(i_read_disturb),
      .i_event_valid (event_valid_r),
      .i_event       (event_r),
      .o_event_hold  (o_count_hold),
      .o_ar_valid    (counts_ar_valid),
      .i_ar_ready    (counts_ar_ready),
      .o_ar_addr     (counts_ar_addr),
      .i_r_valid     (i_dram_r_valid && r_sub == SUB_COUNTS),
      .i_r_data      (i_dram_r.data),
      .i_r_error     (r_error),
      .o_write_valid (counts_write_valid),
      .i_write_ready (counts_write_ready),
      .o_write_addr  (counts_write_addr),
      .o_write_data  (counts_write_data),
      .i_b_valid     (i_dram_b_valid && b_sub == SUB_COUNTS),
      .i_b_error     (b_error),
      .i_cross_room  (cross_room),
      .o_reads       (counts_reads),
      .o_cross_valid (cross_valid),
      .o_cross_sb    (cross_sb),
      .o_dram_error  (counts_dram_error),
      .o_idle        (counts_idle)
  );

  dcf_health_refresh #(
      .ROOM_W(ROOM_W)
  ) u_refresh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cross_valid    (cross_valid),
      .i_cross_sb       (cross_sb),
      .i_corrected_valid(corrected_valid_r),
      .i_corrected_sb   (corrected_gc_r ? gc_block_r : host_block),
      .i_reserved       (counts_reads),
      .o_room           (cross_room),
      .i_erase_valid    (erase_valid_r),
      .i_erase_sb       (erase_sb_r),
      .o_sb_read_valid  (o_sb_read_valid),
      .i_sb_read_ready  (i_sb_read_ready),
      .o_sb_read_sb     (o_sb_read_sb),
      .i_sb_report_valid(i_sb_report_valid),
      .i_sb_report      (i_sb_report),
      .o_refresh_valid  (o_refresh_valid),
      .i_refresh_ready  (i_refresh_ready),
      .o_refresh        (o_refresh),
      .o_idle           (refresh_idle)
  );

  dcf_health_retire #(
      .NUM_PLANES(NUM_PLANES)
  ) u_retire (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_bbt_page             (i_bbt_page),
      .i_seq_next             (i_seq_next),
      .i_program_fail_valid   (i_program_fail_valid),
      .i_program_fail         (i_program_fail),
      .i_erase_fail_valid     (i_erase_fail_valid),
      .i_erase_fail           (i_erase_fail),
      .i_checkpoint_fail_valid(i_checkpoint_fail_valid),
      .i_checkpoint_fail_erase(i_checkpoint_fail_erase),
      .i_checkpoint_fail      (i_checkpoint_fail),
      .i_mount_fail_valid     (i_mount_fail_valid),
      .i_mount_fail           (i_mount_fail),
      .o_ar_valid             (retire_ar_valid),
      .i_ar_ready             (retire_ar_ready),
      .o_ar_addr              (retire_ar_addr),
      .i_r_valid              (i_dram_r_valid && r_sub == SUB_RETIRE),
      .i_r_data               (i_dram_r.data),
      .i_r_error              (r_error),
      .o_write_valid          (retire_write_valid),
      .i_write_ready          (retire_write_ready),
      .o_write_addr           (retire_write_addr),
      .o_write_data           (retire_write_data),
      .i_b_valid              (i_dram_b_valid && b_sub == SUB_RETIRE),
      .i_b_error              (b_error),
      .o_retire_valid         (o_retire_valid),
      .i_retire_ready         (i_retire_ready),
      .o_retire               (o_retire),
      .o_media_error_valid    (retire_media_valid),
      .o_media_error          (retire_media),
      .o_dram_error           (retire_dram_error),
      .o_idle                 (retire_idle)
  );

  dcf_health_lost #(
      .NUM_PLANES(NUM_PLANES)
  ) u_lost (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bbt_page         (i_bbt_page),
      .i_scratch_page     (i_scratch_page),
      .i_lost_valid       (i_lost_valid),
      .o_lost_ready       (o_lost_ready),
      .i_lost             (i_lost),
      .o_ar_valid         (lost_ar_valid),
      .i_ar_ready         (lost_ar_ready),
      .o_ar_addr          (lost_ar_addr),
      .o_ar_len           (lost_ar_len),
      .i_r_valid          (i_dram_r_valid && r_sub == SUB_LOST),
      .i_r_data           (i_dram_r.data),
      .i_r_error          (r_error),
      .i_r_last           (i_dram_r.last),
      .i_dies_ready       (i_dies_ready),
      .i_dies_open        (i_dies_open),
      .o_die_valid        (o_die_valid),
      .i_die_ready        (i_die_ready),
      .o_die              (o_die),
      .i_status_valid     (i_status_valid),
      .o_status_ready     (o_status_ready),
      .i_status           (i_status),
      .o_cas_valid        (lost_cas_valid),
      .i_cas_ready        (lost_cas_ready),
      .o_cas              (lost_cas),
      .i_cas_done_valid   (lost_done_valid),
      .i_cas_done_changed (i_map_resp.changed),
      .o_report_valid     (o_lost_report_valid),
      .o_report           (o_lost_report),
      .o_done_clear       (o_lost_done_clear),
      .o_media_error_valid(lost_media_valid),
      .o_media_error      (lost_media),
      .o_dram_error       (lost_dram_error),
      .o_idle             (lost_idle)
  );

  // host poisons wait here for their turn at the map
  /* verilator lint_off PINCONNECTEMPTY */
  dcf_fifo #(
      .WIDTH($bits(poison_req_t)),
      .DEPTH(POISON_DEPTH)
  ) u_poisons (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_poison_valid),
      .o_ready(o_poison_ready),
      .i_data (i_poison),
      .o_valid(poison_head_valid),
      .i_ready(poison_pop),
      .o_data (poison_head),
      .o_count()
  );

  // one compare-and-swap at the map client, lost slots first, none taken while throttled
  assign request_load = !request_valid_r || (o_map_valid && i_map_ready);
  assign request_take = request_load && !i_throttle;
  assign lost_cas_ready = request_take;
  assign poison_pop = request_take && !lost_cas_valid && poison_head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else if (request_load) begin
      request_valid_r <= request_take && (lost_cas_valid || poison_head_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_load) begin
      request_r.op <= MAP_CAS;
      request_r.client <= MAP_CLIENT_HEALTH;
      request_r.id <= lost_cas_valid ? MAP_ID_LOST : MAP_ID_HOST;
      request_r.lba <= lost_cas_valid ? lost_cas.lba : poison_head.lba;
      request_r.last <= '0;
      request_r.expected <= '{poison: 1'b0, ppa: lost_cas_valid ? lost_cas.ppa : poison_head.ppa};
      request_r.desired <= '{poison: 1'b1, ppa: lost_cas_valid ? lost_cas.ppa : poison_head.ppa};
    end
  end

  // each request holds a poison credit, given back when nothing changed
  assign o_map_valid = request_valid_r && i_poison_credit != '0 && i_rst_n;
  assign o_map = request_r;
  assign o_poison_credit_take = o_map_valid && i_map_ready;

  assign resp_mine = i_map_resp_valid && i_map_resp.client == MAP_CLIENT_HEALTH;
  assign lost_done_valid = resp_mine && i_map_resp.id == MAP_ID_LOST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_return_r <= 1'b0;
    end else begin
      credit_return_r <= resp_mine && !i_map_resp.changed;
    end
  end

  assign o_poison_credit_return = credit_return_r && i_rst_n;

  // last media failure, one report per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      media_valid_r <= 1'b0;
    end else begin
      media_valid_r <= retire_media_valid || lost_media_valid || (i_poison_valid && o_poison_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_media_valid) begin
      o_media_error <= retire_media;
    end else if (lost_media_valid) begin
      o_media_error <= lost_media;
    end else begin
      o_media_error <= '{unit: DIE_UNIT_FRONTEND, result: DIE_UNCORRECTABLE, ppa: i_poison.ppa};
    end
  end

  assign o_media_error_valid = media_valid_r && i_rst_n;

  // DRAM reads, one address register for the three users
  assign r_sub = i_dram_r.tag[DRAM_SUB_W-1:0];
  assign r_error = i_dram_r.resp != AXI_RESP_OKAY;
  assign o_dram_r_ready = i_rst_n;
  assign ar_load = !ar_valid_r || i_dram_ar_ready;
  assign retire_ar_ready = ar_load && retire_ar_valid;
  assign lost_ar_ready = ar_load && !retire_ar_valid && lost_ar_valid;
  assign counts_ar_ready = ar_load && !retire_ar_valid && !lost_ar_valid && counts_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= retire_ar_valid || lost_ar_valid || counts_ar_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      if (retire_ar_valid) begin
        ar_r <= '{tag: DRAM_TAG_W'(SUB_RETIRE), addr: retire_ar_addr, len: '0};
      end else if (lost_ar_valid) begin
        ar_r <= '{tag: DRAM_TAG_W'(SUB_LOST), addr: lost_ar_addr, len: lost_ar_len};
      end else begin
        ar_r <= '{tag: DRAM_TAG_W'(SUB_COUNTS), addr: counts_ar_addr, len: '0};
      end
    end
  end

  assign o_dram_ar_valid = ar_valid_r && i_rst_n;
  assign o_dram_ar = ar_r;

  // DRAM writes, one beat each, address and data held until both are taken
  assign aw_fire = o_dram_aw_valid && i_dram_aw_ready;
  assign w_fire = o_dram_w_valid && i_dram_w_ready;
  assign write_free = !write_valid_r || ((aw_sent_r || aw_fire) && (w_sent_r || w_fire));
  assign write_load = write_free && (retire_write_valid || counts_write_valid);
  assign retire_write_ready = write_free && retire_write_valid;
  assign counts_write_ready = write_free && !retire_write_valid && counts_write_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
    end else if (write_free) begin
      write_valid_r <= write_load;
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
    end else begin
      aw_sent_r <= aw_sent_r || aw_fire;
      w_sent_r  <= w_sent_r || w_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_load) begin
      if (retire_write_valid) begin
        aw_r <= '{tag: DRAM_TAG_W'(SUB_RETIRE), addr: retire_write_addr, len: '0};
        w_data_r <= retire_write_data;
      end else begin
        aw_r <= '{tag: DRAM_TAG_W'(SUB_COUNTS), addr: counts_write_addr, len: '0};
        w_data_r <= counts_write_data;
      end
    end
  end

  assign o_dram_aw_valid = write_valid_r && !aw_sent_r && i_rst_n;
  assign o_dram_aw = aw_r;
  assign o_dram_w_valid = write_valid_r && !w_sent_r && i_rst_n;
  assign o_dram_w = '{data: w_data_r, strb: '1, last: 1'b1};

  assign b_sub = i_dram_b.tag[DRAM_SUB_W-1:0];
  assign b_error = i_dram_b.resp != AXI_RESP_OKAY;
  assign o_dram_b_ready = i_rst_n;

  assign o_dram_error = counts_dram_error || retire_dram_error || lost_dram_error;
  assign o_idle = counts_idle && refresh_idle && retire_idle && lost_idle && !request_valid_r &&
      !event_valid_r && !corrected_valid_r && !credit_return_r &&
      !poison_head_valid && !ar_valid_r && !write_valid_r;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (o_map_valid && !i_map_ready |=> o_map_valid && $stable(o_map))
  else $error("health map request changed while waiting");

  assert property (o_poison_credit_take |-> i_poison_credit != '0)
  else $error("poison credit taken with none left");

  assert property (o_dram_ar_valid && !i_dram_ar_ready |=> o_dram_ar_valid && $stable(o_dram_ar))
  else $error("health DRAM read changed while waiting");

  assert property (o_dram_aw_valid && !i_dram_aw_ready |=> o_dram_aw_valid && $stable(o_dram_aw))
  else $error("health DRAM write address changed while waiting");

  assert property (o_dram_w_valid && !i_dram_w_ready |=> o_dram_w_valid && $stable(o_dram_w))
  else $error("health DRAM write data changed while waiting");

  assert property (i_dram_r_valid |-> r_sub == SUB_RETIRE || r_sub == SUB_COUNTS ||
                   r_sub == SUB_LOST)
  else $error("DRAM data for an unused health sub-ID");

  assert property (i_dram_b_valid |-> b_sub == SUB_RETIRE || b_sub == SUB_COUNTS)
  else $error("DRAM write response for an unused health sub-ID");

  assert property (i_snoop_cmd_valid && i_snoop_cmd_first && seen.kind == DIE_READ &&
                   seen.ctx.unit == DIE_UNIT_FRONTEND |-> int'(seen.ctx.index) < HOST_READS)
  else $error("host read index past the block table");

  assert property (i_snoop_cmd_valid |-> int'(i_snoop_cmd_beat[DIE_BEAT_W-3-:DIE_W]) < NUM_DIES ||
                   !i_snoop_cmd_first)
  else $error("command for a die past NUM_DIES");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_map_valid && !o_dram_ar_valid &&
                   !o_dram_aw_valid && !o_dram_w_valid && !o_refresh_valid && !o_retire_valid &&
                   !o_die_valid && !o_poison_ready && !o_lost_ready && !o_media_error_valid)
  else $error("health handshake open during reset");
`endif

endmodule
