module dcf_apb_regs
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = MAX_DIES,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int NUM_SBS    = MAX_SBS,
    parameter int NUM_WLS    = MAX_WLS,
    parameter int NUM_LBAS   = MAX_LBAS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_apb_psel,
    input  logic                           i_apb_penable,
    input  logic                           i_apb_pwrite,
    input  logic          [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic          [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic          [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic          [           2:0] i_apb_pprot,
    output logic          [APB_DATA_W-1:0] o_apb_prdata,
    output logic                           o_apb_pready,
    output logic                           o_apb_pslverr,
    output regs_config_t                   o_config,
    input  regs_status_t                   i_status,
    input  logic                           i_tables_ready,
    output logic                           o_mounted,
    output logic                           o_format_start,
    output logic                           o_format_precleared,
    input  logic                           i_format_done,
    input  logic                           i_format_fail,
    input  fatal_cause_e                   i_format_cause,
    output logic                           o_mount_start,
    input  logic                           i_mount_done,
    input  logic                           i_mount_fail,
    input  fatal_cause_e                   i_mount_cause,
    output logic                           o_checkpoint_start,
    input  logic                           i_checkpoint_done,
    input  logic                           i_checkpoint_fail,
    input  logic                           i_stop_valid,
    input  fatal_cause_e                   i_stop_cause,
    input  logic                           i_dram_read_error_valid,
    input  dram_error_t                    i_dram_read_error,
    input  logic                           i_dram_write_error_valid,
    input  dram_error_t                    i_dram_write_error,
    input  logic                           i_media_error_valid,
    input  media_error_t                   i_media_error,
    output logic                           o_command_error,
    output logic                           o_sb_read_valid,
    input  logic                           i_sb_read_ready,
    output logic          [      SB_W-1:0] o_sb_read_sb,
    input  logic                           i_sb_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the register shows count, state and protection only
    input  sb_report_t                     i_sb_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stat_events_t                   i_stat_events,
    input  error_events_t                  i_error_events,
    output logic                           o_irq
);

  // offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_GEOMETRY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_WORD_LINES = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_LBAS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_POOL = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_HOT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_COLD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_GC = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CHECKPOINT_SEQ = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ROOT_SEQ = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_SEQ = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_QUARANTINED = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FATAL_CAUSE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_SB_SELECT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_BITMAP_BASE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_BAD_BLOCK_BASE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_READ_COUNT_BASE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_JOURNAL_BASE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SORT_BASE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SORT_SIZE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_SCRATCH_BASE = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_SB_INFO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_GC_START = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_GC_STOP = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_RESERVE = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_ERASE_GATE_TIMEOUT = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_READ_DISTURB = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CORRECTED_LIMIT = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_CLOSES = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_CHECKPOINT_OPENS = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_SPAN_MARK = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_DRAM_ADDR = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_DRAM_INFO = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_MEDIA_PPA = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_MEDIA_INFO = 12'h12C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_INT_SET = 12'h308;

  // constant contents
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4443_4601;
  localparam int COUNT_FIELD_W = SB_W + 1;
  localparam int GEOMETRY_SBS_W = 11;
  localparam int GEOMETRY_PLANES_W = 3;
  localparam int GEOMETRY_DIES_W = 7;

  // SB_INFO fields
  localparam int INFO_STATE_LSB = 24;
  localparam int INFO_PROTECTED = 27;
  localparam int INFO_BUSY = 31;

  localparam int INT_W = $bits(irq_events_t);

  // threshold reset values
  localparam logic [COUNT_FIELD_W-1:0] GC_START_RESET = 11'd8;
  localparam logic [COUNT_FIELD_W-1:0] GC_STOP_RESET = 11'd12;
  localparam logic [COUNT_FIELD_W-1:0] RESERVE_RESET = 11'd2;
  localparam logic [31:0] ERASE_GATE_TIMEOUT_RESET = 32'd333_333;
  localparam logic [15:0] READ_DISTURB_RESET = 16'd50_000;
  localparam logic [CORRECTED_W-1:0] CORRECTED_LIMIT_RESET = 8'd96;
  localparam logic [15:0] EPOCH_CLOSES_RESET = 16'd16;
  localparam logic [15:0] CHECKPOINT_OPENS_RESET = 16'd64;
  localparam logic [SEQ_W-1:0] SEQ_SPAN_MARK_RESET = 32'h0010_0000;

  // CONTROL bits
  localparam int CONTROL_FORMAT = 0;
  localparam int CONTROL_MOUNT = 1;
  localparam int CONTROL_CHECKPOINT = 2;
  localparam int CONTROL_PRECLEARED = 3;

  logic                          access;
  logic                          setup;
  logic                          write;
  logic         [APB_DATA_W-1:0] lane_mask;
  logic         [APB_DATA_W-1:0] write_value;
  logic         [APB_DATA_W-1:0] read_data;
  logic                          read_mapped;
  logic         [APB_DATA_W-1:0] prdata_r;
  logic                          pslverr_r;

  logic                          mounted_r;
  logic                          format_pending_r;
  logic                          format_running_r;
  logic                          format_start_r;
  logic                          precleared_r;
  logic                          mount_pending_r;
  logic                          mount_running_r;
  logic                          mount_start_r;
  logic                          checkpoint_pending_r;
  logic                          checkpoint_start_r;
  logic                          stopped_r;
  fatal_cause_e                  fatal_cause_r;
  logic                          format_busy;
  logic                          mount_busy;
  logic                          layout_open;

  logic                          control_write;
  logic                          want_format;
  logic                          want_mount;
  logic                          want_checkpoint;
  logic                          accept_format;
  logic                          accept_mount;
  logic                          accept_checkpoint;
  logic                          refuse;
  logic                          command_error_r;

  regs_config_t                  config_r;
  dram_error_t                   dram_error_r;
  media_error_t                  media_error_r;

  logic         [APB_DATA_W-1:0] control_value;
  logic         [APB_DATA_W-1:0] status_value;

  logic                          select_write;
  logic         [      SB_W-1:0] select_value;
  logic                          select_known;
  logic         [      SB_W-1:0] select_r;
  logic                          want_r;
  logic                          read_valid_r;
  logic         [      SB_W-1:0] read_sb_r;
  logic                          in_flight_r;
  logic                          current_r;
  logic                          info_busy;
  logic         [   COUNT_W-1:0] info_count_r;
  sb_state_e                     info_state_r;
  logic                          info_protected_r;
  logic         [APB_DATA_W-1:0] info_value;

  logic         [APB_DATA_W-1:0] counter_data;
  logic                          counter_mapped;

  irq_events_t                   irq_events;
  logic                          free_low;
  logic                          free_low_r;
  logic         [        SB_W:0] quarantined_r;
  logic         [     INT_W-1:0] int_clear;
  logic         [     INT_W-1:0] int_set;
  logic                          int_enable_write;
  logic         [     INT_W-1:0] int_status;
  logic         [     INT_W-1:0] int_enable;

  // apb phases
  assign setup  = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable && i_rst_n;
  assign write  = access && i_apb_pwrite;

  // byte lanes merged into the current value
  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      lane_mask[8*lane+:8] = {8{i_apb_pstrb[lane]}};
    end
  end

  assign write_value = (read_data & ~lane_mask) | (i_apb_pwdata & lane_mask);

  function automatic logic [APB_DATA_W-1:0] stream_word(input stream_position_t position);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[31] = position.open;
    word[10+:WL_W] = position.wl;
    word[0+:SB_W] = position.sb;
    return word;
  endfunction

  // operation state
  assign format_busy = format_pending_r || format_running_r;
  assign mount_busy = mount_pending_r || mount_running_r;
  assign layout_open = !mounted_r && !format_busy && !mount_busy;

  // control requests
  assign control_write = write && (i_apb_paddr == REG_CONTROL) && i_apb_pstrb[0];
  assign want_format = control_write && i_apb_pwdata[CONTROL_FORMAT];
  assign want_mount = control_write && i_apb_pwdata[CONTROL_MOUNT];
  assign want_checkpoint = control_write && i_apb_pwdata[CONTROL_CHECKPOINT];
  assign accept_format = want_format && !want_mount && layout_open;
  assign accept_mount = want_mount && !want_format && layout_open;
  assign accept_checkpoint = want_checkpoint && mounted_r;
  assign refuse = ((want_format || want_mount) && !accept_format && !accept_mount) ||
      (want_checkpoint && !accept_checkpoint);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mounted_r <= 1'b0;
      format_pending_r <= 1'b0;
      format_running_r <= 1'b0;
      format_start_r <= 1'b0;
      precleared_r <= 1'b0;
      mount_pending_r <= 1'b0;
      mount_running_r <= 1'b0;
      mount_start_r <= 1'b0;
      checkpoint_pending_r <= 1'b0;
      checkpoint_start_r <= 1'b0;
      command_error_r <= 1'b0;
    end else begin
      format_start_r <= 1'b0;
      mount_start_r <= 1'b0;
      checkpoint_start_r <= 1'b0;
      command_error_r <= refuse;

      // format
      if (accept_format) begin
        format_pending_r <= 1'b1;
        precleared_r <= i_apb_pwdata[CONTROL_PRECLEARED];
      end else if (format_pending_r && i_tables_ready) begin
        format_pending_r <= 1'b0;
        format_running_r <= 1'b1;
        format_start_r   <= 1'b1;
      end else if (format_running_r && (i_format_done || i_format_fail)) begin
        format_running_r <= 1'b0;
        precleared_r <= 1'b0;
      end

      // mount
      if (accept_mount) begin
        mount_pending_r <= 1'b1;
      end else if (mount_pending_r && i_tables_ready) begin
        mount_pending_r <= 1'b0;
        mount_running_r <= 1'b1;
        mount_start_r   <= 1'b1;
      end else if (mount_running_r && (i_mount_done || i_mount_fail)) begin
        mount_running_r <= 1'b0;
      end

      if ((format_running_r && i_format_done) || (mount_running_r && i_mount_done)) begin
        mounted_r <= 1'b1;
      end

      // checkpoint, one request held while one runs
      if (accept_checkpoint) begin
        checkpoint_pending_r <= 1'b1;
      end else if (checkpoint_pending_r && !i_status.checkpointing && !checkpoint_start_r) begin
        checkpoint_pending_r <= 1'b0;
        checkpoint_start_r   <= 1'b1;
      end
    end
  end

  // fatal cause
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
      fatal_cause_r <= FATAL_NONE;
    end else begin
      if (i_stop_valid) begin
        stopped_r <= 1'b1;
        fatal_cause_r <= i_stop_cause;
      end else if (format_running_r && i_format_fail) begin
        fatal_cause_r <= i_format_cause;
      end else if (mount_running_r && i_mount_fail) begin
        fatal_cause_r <= i_mount_cause;
      end
    end
  end

  // error details
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_error_r  <= '0;
      media_error_r <= '0;
    end else begin
      // a write error in the same cycle as a read error is the one kept
      if (i_dram_write_error_valid) begin
        dram_error_r <= i_dram_write_error;
      end else if (i_dram_read_error_valid) begin
        dram_error_r <= i_dram_read_error;
      end
      if (i_media_error_valid) begin
        media_error_r <= i_media_error;
      end
    end
  end

  // layout and thresholds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r <= '0;
      config_r.gc_start <= GC_START_RESET;
      config_r.gc_stop <= GC_STOP_RESET;
      config_r.reserve <= RESERVE_RESET;
      config_r.erase_gate_timeout <= ERASE_GATE_TIMEOUT_RESET;
      config_r.read_disturb <= READ_DISTURB_RESET;
      config_r.corrected_limit <= CORRECTED_LIMIT_RESET;
      config_r.epoch_closes <= EPOCH_CLOSES_RESET;
      config_r.checkpoint_opens <= CHECKPOINT_OPENS_RESET;
      config_r.seq_span_mark <= SEQ_SPAN_MARK_RESET;
    end else if (write) begin
      if (layout_open) begin
        case (i_apb_paddr)
          REG_MAP_BASE: config_r.map_base <= write_value[DRAM_PAGE_W-1:0];
          REG_BITMAP_BASE: config_r.bitmap_base <= write_value[DRAM_PAGE_W-1:0];
          REG_BAD_BLOCK_BASE: config_r.bad_block_base <= write_value[DRAM_PAGE_W-1:0];
          REG_READ_COUNT_BASE: config_r.read_count_base <= write_value[DRAM_PAGE_W-1:0];
          REG_JOURNAL_BASE: config_r.journal_base <= write_value[DRAM_PAGE_W-1:0];
          REG_SORT_BASE: config_r.sort_base <= write_value[DRAM_PAGE_W-1:0];
          REG_SORT_SIZE: config_r.sort_size <= write_value[DRAM_PAGE_W-1:0];
          REG_SCRATCH_BASE: config_r.scratch_base <= write_value[DRAM_PAGE_W-1:0];
          default: ;
        endcase
      end

      case (i_apb_paddr)
        REG_GC_START: config_r.gc_start <= write_value[COUNT_FIELD_W-1:0];
        REG_GC_STOP: config_r.gc_stop <= write_value[COUNT_FIELD_W-1:0];
        REG_RESERVE: config_r.reserve <= write_value[COUNT_FIELD_W-1:0];
        REG_ERASE_GATE_TIMEOUT: config_r.erase_gate_timeout <= write_value;
        REG_READ_DISTURB: config_r.read_disturb <= write_value[15:0];
        REG_CORRECTED_LIMIT: config_r.corrected_limit <= write_value[CORRECTED_W-1:0];
        REG_EPOCH_CLOSES: config_r.epoch_closes <= write_value[15:0];
        REG_CHECKPOINT_OPENS: config_r.checkpoint_opens <= write_value[15:0];
        REG_SEQ_SPAN_MARK: config_r.seq_span_mark <= write_value;
        default: ;
      endcase
    end
  end

  // read values
  always_comb begin
    control_value = '0;
    control_value[CONTROL_FORMAT] = format_busy;
    control_value[CONTROL_MOUNT] = mount_busy;
    control_value[CONTROL_CHECKPOINT] = checkpoint_pending_r || checkpoint_start_r ||
        i_status.checkpointing;
    control_value[CONTROL_PRECLEARED] = precleared_r && format_busy;

    status_value = '0;
    status_value[0] = mounted_r;
    status_value[1] = format_busy;
    status_value[2] = mount_busy;
    status_value[3] = i_status.checkpointing;
    status_value[4] = checkpoint_pending_r || checkpoint_start_r;
    status_value[5] = stopped_r;
    status_value[6] = i_status.throttled;
    status_value[7] = i_status.gc_active;
    status_value[8] = i_status.dies_idle;
    status_value[9] = i_status.root_sb;
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    case (i_apb_paddr)
      REG_ID: read_data = ID_VALUE;
      REG_GEOMETRY: begin
        read_data[16+:GEOMETRY_SBS_W]   = GEOMETRY_SBS_W'(NUM_SBS);
        read_data[8+:GEOMETRY_PLANES_W] = GEOMETRY_PLANES_W'(NUM_PLANES);
        read_data[0+:GEOMETRY_DIES_W]   = GEOMETRY_DIES_W'(NUM_DIES);
      end
      REG_WORD_LINES: read_data[0+:WL_W] = WL_W'(NUM_WLS);
      REG_LBAS: read_data = APB_DATA_W'(NUM_LBAS);
      REG_CONTROL: read_data = control_value;
      REG_STATUS: read_data = status_value;
      REG_FREE_POOL: read_data[0+:COUNT_FIELD_W] = i_status.free_pool;
      REG_STREAM_HOT: read_data = stream_word(i_status.streams[STREAM_HOT]);
      REG_STREAM_COLD: read_data = stream_word(i_status.streams[STREAM_COLD]);
      REG_STREAM_GC: read_data = stream_word(i_status.streams[STREAM_GC]);
      REG_CHECKPOINT_SEQ: read_data = i_status.checkpoint_seq;
      REG_ROOT_SEQ: read_data = i_status.root_seq;
      REG_NEXT_SEQ: read_data = i_status.next_seq;
      REG_QUARANTINED: read_data[0+:COUNT_FIELD_W] = i_status.quarantined;
      REG_FATAL_CAUSE: read_data[0+:FATAL_CAUSE_W] = fatal_cause_r;
      REG_SB_SELECT: read_data[0+:SB_W] = select_r;
      REG_SB_INFO: read_data = info_value;
      REG_MAP_BASE: read_data[0+:DRAM_PAGE_W] = config_r.map_base;
      REG_BITMAP_BASE: read_data[0+:DRAM_PAGE_W] = config_r.bitmap_base;
      REG_BAD_BLOCK_BASE: read_data[0+:DRAM_PAGE_W] = config_r.bad_block_base;
      REG_READ_COUNT_BASE: read_data[0+:DRAM_PAGE_W] = config_r.read_count_base;
      REG_JOURNAL_BASE: read_data[0+:DRAM_PAGE_W] = config_r.journal_base;
      REG_SORT_BASE: read_data[0+:DRAM_PAGE_W] = config_r.sort_base;
      REG_SORT_SIZE: read_data[0+:DRAM_PAGE_W] = config_r.sort_size;
      REG_SCRATCH_BASE: read_data[0+:DRAM_PAGE_W] = config_r.scratch_base;
      REG_GC_START: read_data[0+:COUNT_FIELD_W] = config_r.gc_start;
      REG_GC_STOP: read_data[0+:COUNT_FIELD_W] = config_r.gc_stop;
      REG_RESERVE: read_data[0+:COUNT_FIELD_W] = config_r.reserve;
      REG_ERASE_GATE_TIMEOUT: read_data = config_r.erase_gate_timeout;
      REG_READ_DISTURB: read_data[15:0] = config_r.read_disturb;
      REG_CORRECTED_LIMIT: read_data[0+:CORRECTED_W] = config_r.corrected_limit;
      REG_EPOCH_CLOSES: read_data[15:0] = config_r.epoch_closes;
      REG_CHECKPOINT_OPENS: read_data[15:0] = config_r.checkpoint_opens;
      REG_SEQ_SPAN_MARK: read_data = config_r.seq_span_mark;
      REG_ERR_DRAM_ADDR: read_data = dram_error_r.addr[31:0];
      REG_ERR_DRAM_INFO: begin
        read_data[31] = dram_error_r.write;
        read_data[8+:AXI_ID_W] = dram_error_r.id;
        read_data[1:0] = dram_error_r.addr[AXI_ADDR_W-1:32];
      end
      REG_ERR_MEDIA_PPA: read_data[0+:PPA_W] = media_error_r.ppa;
      REG_ERR_MEDIA_INFO: begin
        read_data[4+:DIE_UNIT_W] = media_error_r.unit;
        read_data[2:0] = media_error_r.result;
      end
      REG_INT_STATUS: read_data[0+:INT_W] = int_status;
      REG_INT_ENABLE: read_data[0+:INT_W] = int_enable;
      REG_INT_SET: ;
      default: begin
        read_data   = counter_data;
        read_mapped = counter_mapped;
      end
    endcase
  end

  dcf_regs_counters u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stat_events     (i_stat_events),
      .i_error_events    (i_error_events),
      .i_dram_read_error (i_dram_read_error_valid),
      .i_dram_write_error(i_dram_write_error_valid),
      .i_addr            (i_apb_paddr),
      .o_read_data       (counter_data),
      .o_read_mapped     (counter_mapped)
  );

  // interrupt events
  assign free_low = mounted_r && (i_status.free_pool <= config_r.reserve);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_low_r <= 1'b0;
      quarantined_r <= '0;
    end else begin
      free_low_r <= free_low;
      quarantined_r <= i_status.quarantined;
    end
  end

  always_comb begin
    irq_events = '0;
    irq_events.mount_done = (format_running_r && i_format_done) ||
        (mount_running_r && i_mount_done);
    irq_events.mount_fail = (format_running_r && i_format_fail) ||
        (mount_running_r && i_mount_fail);
    irq_events.checkpoint_done = i_checkpoint_done;
    irq_events.checkpoint_fail = i_checkpoint_fail;
    irq_events.dram_error = i_dram_read_error_valid || i_dram_write_error_valid;
    irq_events.ecc_corrected = i_error_events.ecc_corrected;
    irq_events.ecc_double = i_error_events.ecc_double;
    irq_events.program_fail = i_error_events.program_fail;
    irq_events.erase_fail = i_error_events.erase_fail;
    irq_events.uncorrectable = i_error_events.uncorrectable;
    irq_events.poisoned = i_stat_events.poisoned != '0;
    irq_events.quarantine = mounted_r && (i_status.quarantined > quarantined_r);
    irq_events.summary_lost = i_error_events.summary_lost;
    irq_events.free_low = free_low && !free_low_r;
    irq_events.fatal = i_stop_valid;
    irq_events.command_error = command_error_r;
  end

  // W1C, W1S and RW act on enabled byte lanes only
  assign int_clear = (write && (i_apb_paddr == REG_INT_STATUS)) ?
      INT_W'(i_apb_pwdata & lane_mask) : '0;
  assign int_set = (write && (i_apb_paddr == REG_INT_SET)) ? INT_W'(i_apb_pwdata & lane_mask) : '0;
  assign int_enable_write = write && (i_apb_paddr == REG_INT_ENABLE);

  dcf_regs_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_events      (irq_events),
      .i_clear       (int_clear),
      .i_set         (int_set),
      .i_enable_write(int_enable_write),
      .i_enable_value(write_value[INT_W-1:0]),
      .o_status      (int_status),
      .o_enable      (int_enable),
      .o_irq         (o_irq)
  );

  // Writing SB_SELECT asks the valid tracker for that superblock, and SB_INFO keeps the answer.
  // A newer selection makes an answer still on its way stale, and the request is not withdrawn
  // because the tracker port holds it to its handshake.
  assign select_write = write && (i_apb_paddr == REG_SB_SELECT);
  assign select_value = write_value[SB_W-1:0];
  assign select_known = int'(select_value) < NUM_SBS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
      want_r <= 1'b0;
      read_valid_r <= 1'b0;
      in_flight_r <= 1'b0;
      current_r <= 1'b0;
      info_count_r <= '0;
      info_state_r <= SB_FREE;
      info_protected_r <= 1'b0;
    end else begin
      if (select_write) begin
        select_r <= select_value;
        want_r <= select_known;
        current_r <= 1'b0;
        if (!select_known) begin
          info_count_r <= '0;
          info_state_r <= SB_FREE;
          info_protected_r <= 1'b0;
        end
      end else if (want_r && !read_valid_r && !in_flight_r) begin
        want_r <= 1'b0;
        current_r <= 1'b1;
      end

      if (want_r && !read_valid_r && !in_flight_r) begin
        read_valid_r <= 1'b1;
      end else if (read_valid_r && i_sb_read_ready) begin
        read_valid_r <= 1'b0;
      end

      if (read_valid_r && i_sb_read_ready) begin
        in_flight_r <= 1'b1;
      end else if (i_sb_report_valid) begin
        in_flight_r <= 1'b0;
      end

      if (i_sb_report_valid && current_r && !select_write) begin
        info_count_r <= i_sb_report.info.count;
        info_state_r <= i_sb_report.info.state;
        info_protected_r <= i_sb_report.info.is_protected;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (want_r && !read_valid_r && !in_flight_r) begin
      read_sb_r <= select_r;
    end
  end

  assign info_busy = want_r || (current_r && (read_valid_r || in_flight_r));

  always_comb begin
    info_value = '0;
    info_value[0+:COUNT_W] = info_count_r;
    info_value[INFO_STATE_LSB+:$bits(sb_state_e)] = info_state_r;
    info_value[INFO_PROTECTED] = info_protected_r;
    info_value[INFO_BUSY] = info_busy;
  end

  // Read data and the error flag are taken in the setup phase, so the access phase drives them
  // straight from flops. The capture is not reset because a setup phase may fall in the last
  // reset cycle and must still see the reset values.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      prdata_r  <= read_mapped ? read_data : '0;
      pslverr_r <= !read_mapped;
    end
  end

  // outputs
  assign o_apb_pready = i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = access && pslverr_r;

  assign o_config = config_r;
  assign o_mounted = mounted_r;
  assign o_format_start = format_start_r && i_rst_n;
  assign o_format_precleared = precleared_r;
  assign o_mount_start = mount_start_r && i_rst_n;
  assign o_checkpoint_start = checkpoint_start_r && i_rst_n;
  assign o_command_error = command_error_r && i_rst_n;
  assign o_sb_read_valid = read_valid_r && i_rst_n;
  assign o_sb_read_sb = read_sb_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // apb protocol on the inputs
  assert property (i_apb_penable |-> i_apb_psel)
  else $error("PENABLE without PSEL");

  assert property (setup |=> i_apb_psel && i_apb_penable)
  else $error("APB setup phase not followed by an access phase");

  assert property (i_apb_psel && i_apb_penable |-> $past(setup))
  else $error("APB access phase without a setup phase");

  // pprot is ignored, but must still be driven
  assert property (i_apb_psel |-> !$isunknown({i_apb_paddr, i_apb_pwrite, i_apb_pprot}))
  else $error("APB control unknown during a transfer");

  assert property (i_apb_psel && i_apb_penable |-> $stable(i_apb_paddr) && $stable(i_apb_pwrite))
  else $error("APB address or direction changed in the access phase");

  assert property (i_apb_psel && i_apb_penable && i_apb_pwrite |-> $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))
  else $error("APB write data changed in the access phase");

  // zero wait states and reset
  assert property (i_apb_psel && i_apb_penable |-> o_apb_pready)
  else $error("APB access phase without PREADY");

  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |-> !o_apb_pready && !write)
  else $error("APB transfer completed in reset");

  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |-> !o_format_start && !o_mount_start && !o_checkpoint_start)
  else $error("start pulse in reset");

  // operations
  assert property (!(format_busy && mount_busy))
  else $error("format and mount both busy");

  assert property (o_format_start |-> !mounted_r && format_running_r)
  else $error("format started while mounted or not running");

  assert property (o_mount_start |-> !mounted_r && mount_running_r)
  else $error("mount started while mounted or not running");

  assert property (o_checkpoint_start |-> mounted_r)
  else $error("checkpoint started while unmounted");

  assert property (o_format_start |=> !o_format_start)
  else $error("format start longer than one cycle");

  assert property (o_mount_start |=> !o_mount_start)
  else $error("mount start longer than one cycle");

  assert property (o_checkpoint_start |=> !o_checkpoint_start)
  else $error("checkpoint start longer than one cycle");

  assert property (!(i_format_done && i_format_fail))
  else $error("format done and failed together");

  assert property (!(i_mount_done && i_mount_fail))
  else $error("mount done and failed together");

  assert property (i_format_done || i_format_fail |-> format_running_r)
  else $error("format end without a running format");

  assert property (i_mount_done || i_mount_fail |-> mount_running_r)
  else $error("mount end without a running mount");

  // superblock reads
  assert property (o_sb_read_valid && !i_sb_read_ready |=> o_sb_read_valid && $stable(o_sb_read_sb))
  else $error("superblock read dropped or changed before it was taken");

  assert property (o_sb_read_valid |-> int'(o_sb_read_sb) < NUM_SBS)
  else $error("superblock read past the last superblock");

  assert property (i_sb_report_valid |-> in_flight_r)
  else $error("superblock answer with no read outstanding");

  assert property (i_sb_report_valid && current_r |-> i_sb_report.sb == read_sb_r)
  else $error("superblock answer for another superblock");

  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |-> !o_sb_read_valid)
  else $error("superblock read in reset");
`endif

endmodule
