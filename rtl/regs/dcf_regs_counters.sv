module dcf_regs_counters
  import dcf_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  stat_events_t                   i_stat_events,
    input  error_events_t                  i_error_events,
    input  logic                           i_dram_read_error,
    input  logic                           i_dram_write_error,
    input  logic          [APB_ADDR_W-1:0] i_addr,
    output logic          [APB_DATA_W-1:0] o_read_data,
    output logic                           o_read_mapped
);

  localparam int COUNTER_W = APB_DATA_W;
  localparam int INDEX_W = 6;
  localparam int REGION_LSB = 8;
  localparam int REGION_W = APB_ADDR_W - REGION_LSB;
  localparam logic [REGION_W-1:0] ERROR_REGION = 4'h1;
  localparam logic [REGION_W-1:0] STAT_REGION = 4'h2;

  // error counters from 0x100
  localparam int ERR_DRAM_READ = 0;
  localparam int ERR_DRAM_WRITE = 1;
  localparam int ERR_ECC_CORRECTED = 2;
  localparam int ERR_ECC_DOUBLE = 3;
  localparam int ERR_PROGRAM_FAIL = 4;
  localparam int ERR_ERASE_FAIL = 5;
  localparam int ERR_UNCORRECTABLE = 6;
  localparam int ERR_SUMMARY_LOST = 7;
  localparam int ERRORS = 8;

  // statistics from 0x200
  localparam int STAT_HOST_READS = 0;
  localparam int STAT_HOST_WRITES = 1;
  localparam int STAT_HOST_TRIMS = 2;
  localparam int STAT_HOST_FLUSHES = 3;
  localparam int STAT_HOST_READ_BLOCKS = 4;
  localparam int STAT_HOST_WRITE_BLOCKS = 5;
  localparam int STAT_SLOTS_DATA = 6;
  localparam int STAT_SLOTS_RELOCATION = 7;
  localparam int STAT_SLOTS_PADDING = 8;
  localparam int STAT_SLOTS_SUMMARY = 9;
  localparam int STAT_SLOTS_CHECKPOINT = 10;
  localparam int STAT_NAND_READS = 11;
  localparam int STAT_NAND_PROGRAMS = 12;
  localparam int STAT_NAND_ERASES = 13;
  localparam int STAT_RELOCATIONS = 14;
  localparam int STAT_CAS_FAILED = 15;
  localparam int STAT_POISONED = 16;
  localparam int STAT_MAP_HITS = 17;
  localparam int STAT_MAP_MISSES = 18;
  localparam int STATS = 19;

  stat_events_t                               stat_events_r;
  logic         [  ERRORS-1:0]                error_step_r;
  logic         [   STATS-1:0][COUNTER_W-1:0] stat_step;
  logic         [   STATS-1:0][COUNTER_W-1:0] stat_count_r;
  logic         [  ERRORS-1:0][COUNTER_W-1:0] error_count_r;

  logic         [REGION_W-1:0]                region;
  logic         [ INDEX_W-1:0]                index;

  // event stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_events_r <= '0;
      error_step_r  <= '0;
    end else begin
      stat_events_r <= i_stat_events;
      error_step_r[ERR_DRAM_READ] <= i_dram_read_error;
      error_step_r[ERR_DRAM_WRITE] <= i_dram_write_error;
      error_step_r[ERR_ECC_CORRECTED] <= i_error_events.ecc_corrected;
      error_step_r[ERR_ECC_DOUBLE] <= i_error_events.ecc_double;
      error_step_r[ERR_PROGRAM_FAIL] <= i_error_events.program_fail;
      error_step_r[ERR_ERASE_FAIL] <= i_error_events.erase_fail;
      error_step_r[ERR_UNCORRECTABLE] <= i_error_events.uncorrectable;
      error_step_r[ERR_SUMMARY_LOST] <= i_error_events.summary_lost;
    end
  end

  always_comb begin
    stat_step[STAT_HOST_READS] = COUNTER_W'(stat_events_r.host_reads);
    stat_step[STAT_HOST_WRITES] = COUNTER_W'(stat_events_r.host_writes);
    stat_step[STAT_HOST_TRIMS] = COUNTER_W'(stat_events_r.host_trims);
    stat_step[STAT_HOST_FLUSHES] = COUNTER_W'(stat_events_r.host_flushes);
    stat_step[STAT_HOST_READ_BLOCKS] = COUNTER_W'(stat_events_r.host_read_blocks);
    stat_step[STAT_HOST_WRITE_BLOCKS] = COUNTER_W'(stat_events_r.host_write_blocks);
    stat_step[STAT_SLOTS_DATA] = COUNTER_W'(stat_events_r.slots_data);
    stat_step[STAT_SLOTS_RELOCATION] = COUNTER_W'(stat_events_r.slots_relocation);
    stat_step[STAT_SLOTS_PADDING] = COUNTER_W'(stat_events_r.slots_padding);
    stat_step[STAT_SLOTS_SUMMARY] = COUNTER_W'(stat_events_r.slots_summary);
    stat_step[STAT_SLOTS_CHECKPOINT] = COUNTER_W'(stat_events_r.slots_checkpoint);
    stat_step[STAT_NAND_READS] = COUNTER_W'(stat_events_r.nand_reads);
    stat_step[STAT_NAND_PROGRAMS] = COUNTER_W'(stat_events_r.nand_programs);
    stat_step[STAT_NAND_ERASES] = COUNTER_W'(stat_events_r.nand_erases);
    stat_step[STAT_RELOCATIONS] = COUNTER_W'(stat_events_r.relocations);
    stat_step[STAT_CAS_FAILED] = COUNTER_W'(stat_events_r.cas_failed);
    stat_step[STAT_POISONED] = COUNTER_W'(stat_events_r.poisoned);
    stat_step[STAT_MAP_HITS] = COUNTER_W'(stat_events_r.map_hits);
    stat_step[STAT_MAP_MISSES] = COUNTER_W'(stat_events_r.map_misses);
  end

  // statistics wrap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_count_r <= '0;
    end else begin
      for (int stat = 0; stat < STATS; stat++) begin
        stat_count_r[stat] <= stat_count_r[stat] + stat_step[stat];
      end
    end
  end

  // error counters saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_count_r <= '0;
    end else begin
      for (int error = 0; error < ERRORS; error++) begin
        if (error_step_r[error] && (error_count_r[error] != '1)) begin
          error_count_r[error] <= error_count_r[error] + COUNTER_W'(1'b1);
        end
      end
    end
  end

  // read port
  assign region = i_addr[APB_ADDR_W-1:REGION_LSB];
  assign index  = i_addr[2+:INDEX_W];

  always_comb begin
    o_read_data   = '0;
    o_read_mapped = 1'b0;
    if (i_addr[1:0] == 2'b00) begin
      if ((region == ERROR_REGION) && (int'(index) < ERRORS)) begin
        o_read_data   = error_count_r[index[2:0]];
        o_read_mapped = 1'b1;
      end else if ((region == STAT_REGION) && (int'(index) < STATS)) begin
        o_read_data   = stat_count_r[index[4:0]];
        o_read_mapped = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  for (genvar error = 0; error < ERRORS; error++) begin : g_error_checks
    assert property (error_count_r[error] == '1 |=> error_count_r[error] == '1)
    else $error("error counter %0d left saturation", error);

    assert property (error_count_r[error] != '1 |=> error_count_r[error] == $past(
        error_count_r[error]
    ) + COUNTER_W'($past(
        error_step_r[error]
    )))
    else $error("error counter %0d moved by other than its event", error);
  end

  assert property (!$isunknown(
      {i_stat_events, i_error_events, i_dram_read_error, i_dram_write_error}
  ))
  else $error("unknown statistics event");
`endif

endmodule
