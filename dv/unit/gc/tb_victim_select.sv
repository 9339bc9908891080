module tb_victim_select
  import dcf_pkg::*;
#(
    parameter int NUM_DIES = 2,
    parameter int NUM_PLANES = 2,
    parameter int NUM_SBS = 64,
    parameter int NUM_WLS = 10
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     event_valid,
    input  logic [              2:0] event_kind,
    input  logic [         SB_W-1:0] event_sb,
    input  logic [      COUNT_W-1:0] previous_count,
    input  logic [              2:0] previous_state,
    input  logic                     previous_protected,
    input  logic [CLOSE_EPOCH_W-1:0] previous_epoch,
    input  logic [      COUNT_W-1:0] event_count,
    input  logic [              2:0] event_state,
    input  logic                     event_protected,
    input  logic [CLOSE_EPOCH_W-1:0] event_epoch,
    input  logic                     event_epoch_end,
    output logic                     event_room,
    input  logic                     req_valid,
    output logic                     req_ready,
    output logic                     victim_valid,
    output logic                     victim_found,
    output logic [         SB_W-1:0] victim_sb,
    output logic                     no_victim
);

  sb_op_t op;
  sb_info_t previous;
  sb_report_t report;
  logic armed = 1'b0;
  logic dut_rst_n;

  // inputs start from random values, so a clock edge at time zero could sample assertions before
  // the testbench drives reset. Reset is held until the first falling edge.
  always @(negedge clk) armed <= 1'b1;

  assign dut_rst_n = rst_n && armed;

  always_comb begin
    op = '0;
    op.kind = sb_op_e'(event_kind);
    op.sb = event_sb;
    op.state = sb_state_e'(event_state);
    op.epoch = event_epoch;

    previous = '0;
    previous.count = previous_count;
    previous.state = sb_state_e'(previous_state);
    previous.is_protected = previous_protected;
    previous.close_epoch = previous_epoch;

    report = '0;
    report.sb = event_sb;
    report.info.count = event_count;
    report.info.state = sb_state_e'(event_state);
    report.info.is_protected = event_protected;
    report.info.close_epoch = event_epoch;
  end

  dcf_victim_select #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES),
      .NUM_SBS   (NUM_SBS),
      .NUM_WLS   (NUM_WLS)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (dut_rst_n),
      .i_sb_event_valid    (event_valid),
      .i_sb_event_op       (op),
      .i_sb_event_previous (previous),
      .i_sb_event          (report),
      .i_sb_event_epoch_end(event_epoch_end),
      .o_sb_event_room     (event_room),
      .i_victim_req_valid  (req_valid),
      .o_victim_req_ready  (req_ready),
      .o_victim_valid      (victim_valid),
      .o_victim_found      (victim_found),
      .o_victim_sb         (victim_sb),
      .o_no_victim         (no_victim)
  );

endmodule
