`include "tb_dram.svh"

module tb_journal
  import dcf_pkg::*;
#(
    parameter int NUM_DIES   = 4,
    parameter int NUM_PLANES = 4,
    parameter int NUM_WLS    = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic            [DRAM_PAGE_W-1:0] journal_page,
    input  logic            [      SEQ_W-1:0] seq_next,
    input  logic                              seq_load,
    input  logic            [      SEQ_W-1:0] seq_start,
    input  logic                              s0_load,
    input  logic            [      SEQ_W-1:0] s0,
    input  logic            [      SEQ_W-1:0] span_mark,
    output logic                              span_ok,
    output logic            [      SEQ_W-1:0] durable_seq,
    input  logic                              record_valid,
    output logic                              record_ready,
    input  map_record_t                       record,
    input  logic                              control_valid,
    output logic                              control_ready,
    input  control_record_t                   control,
    input  logic                              retire_valid,
    output logic                              retire_ready,
    input  control_record_t                   retire,
    input  logic                              open_valid,
    output logic                              open_ready,
    output logic            [    STREAMS-1:0][NUM_DIES-1:0] open_full,
    input  dwl_t                              open,
    input  logic                              open_records,
    input  logic                              redrive_busy,
    input  logic                              seal_valid,
    output logic                              seal_ready,
    input  dwl_seal_t                         seal,
    output logic                              staged_valid,
    output dwl_staged_t                       staged,
    input  logic                              done_valid,
    output logic                              done_ready,
    input  dwl_done_t                         done,
    input  logic            [    STREAMS-1:0] successor_wait,
    output logic                              extra_valid,
    input  logic                              extra_ready,
    output dwl_ref_t                          extra,
    output logic            [            6:0] trim_credit,
    input  logic            [            4:0] trim_credit_take,
    input  logic                              trim_credit_return,
    output logic            [            6:0] poison_credit,
    input  logic                              poison_credit_take,
    input  logic                              poison_credit_return,
    output logic                              pad_valid,
    input  logic                              pad_ready,
    output dwl_ref_t                          pad,
    output logic                              open_durable_valid,
    output stream_e                           open_durable_stream,
    input  logic                              flush_valid,
    output logic                              flush_ready,
    input  logic            [      SEQ_W-1:0] flush_target,
    output logic                              flush_done,
    input  logic                              gate_valid,
    output logic                              gate_ready,
    input  logic            [      SEQ_W-1:0] gate_target,
    output logic                              gate_done,
    input  logic                              ckpt_valid,
    output logic                              ckpt_ready,
    input  logic            [      SEQ_W-1:0] ckpt_target,
    output logic                              ckpt_done,
    output logic                              failed_valid,
    input  logic                              failed_ready,
    output dwl_t                              failed_dwl,
    output logic            [DRAM_PAGE_W-1:0] failed_page,
    output logic            [           13:0] failed_records,
    input  logic                              release_valid,
    output logic                              release_ready,
    input  dwl_t                              release_dwl,
    output logic                              dram_error,
    output logic                              idle,
    `TB_AXI_PORTS
);

  localparam int PORT = 1 + int'(DRAM_CLIENT_JOURNAL);

  `TB_DRAM_CLIENTS

  logic                               journal_ar_valid;
  dram_cmd_t                          journal_ar;
  logic                               journal_aw_valid;
  dram_cmd_t                          journal_aw;
  logic                               journal_w_valid;
  dram_wbeat_t                        journal_w;
  logic                               journal_r_ready;
  logic                               journal_b_ready;

  // the journal alone on its own port
  always_comb begin
    ar_valid = '0;
    ar = '0;
    aw_valid = '0;
    aw = '0;
    w_valid = '0;
    w = '0;
    r_ready = '0;
    b_ready = '0;
    ar_valid[PORT] = journal_ar_valid;
    ar[PORT] = journal_ar;
    aw_valid[PORT] = journal_aw_valid;
    aw[PORT] = journal_aw;
    w_valid[PORT] = journal_w_valid;
    w[PORT] = journal_w;
    r_ready[PORT] = journal_r_ready;
    b_ready[PORT] = journal_b_ready;
  end

  dcf_journal #(
      .NUM_DIES  (NUM_DIES),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_journal_page        (journal_page),
      .i_seq_next            (seq_next),
      .i_seq_load            (seq_load),
      .i_seq_start           (seq_start),
      .i_s0_load             (s0_load),
      .i_s0                  (s0),
      .i_span_mark           (span_mark),
      .o_span_ok             (span_ok),
      .o_durable_seq         (durable_seq),
      .i_record_valid        (record_valid),
      .o_record_ready        (record_ready),
      .i_record              (record),
      .i_control_valid       (control_valid),
      .o_control_ready       (control_ready),
      .i_control             (control),
      .i_retire_valid        (retire_valid),
      .o_retire_ready        (retire_ready),
      .i_retire              (retire),
      .i_dwl_open_valid      (open_valid),
      .o_dwl_open_ready      (open_ready),
      .o_dwl_open_full       (open_full),
      .i_dwl_open            (open),
      .i_dwl_open_records    (open_records),
      .i_redrive_busy        (redrive_busy),
      .i_dwl_seal_valid      (seal_valid),
      .o_dwl_seal_ready      (seal_ready),
      .i_dwl_seal            (seal),
      .o_dwl_staged_valid    (staged_valid),
      .o_dwl_staged          (staged),
      .i_dwl_done_valid      (done_valid),
      .o_dwl_done_ready      (done_ready),
      .i_dwl_done            (done),
      .i_successor_wait      (successor_wait),
      .o_extra_valid         (extra_valid),
      .i_extra_ready         (extra_ready),
      .o_extra               (extra),
      .o_trim_credit         (trim_credit),
      .i_trim_credit_take    (trim_credit_take),
      .i_trim_credit_return  (trim_credit_return),
      .o_poison_credit       (poison_credit),
      .i_poison_credit_take  (poison_credit_take),
      .i_poison_credit_return(poison_credit_return),
      .o_pad_valid           (pad_valid),
      .i_pad_ready           (pad_ready),
      .o_pad                 (pad),
      .o_open_durable_valid  (open_durable_valid),
      .o_open_durable_stream (open_durable_stream),
      .i_flush_valid         (flush_valid),
      .o_flush_ready         (flush_ready),
      .i_flush_target        (flush_target),
      .o_flush_done          (flush_done),
      .i_gate_valid          (gate_valid),
      .o_gate_ready          (gate_ready),
      .i_gate_target         (gate_target),
      .o_gate_done           (gate_done),
      .i_ckpt_valid          (ckpt_valid),
      .o_ckpt_ready          (ckpt_ready),
      .i_ckpt_target         (ckpt_target),
      .o_ckpt_done           (ckpt_done),
      .o_failed_valid        (failed_valid),
      .i_failed_ready        (failed_ready),
      .o_failed_dwl          (failed_dwl),
      .o_failed_page         (failed_page),
      .o_failed_records      (failed_records),
      .i_release_valid       (release_valid),
      .o_release_ready       (release_ready),
      .i_release             (release_dwl),
      .o_dram_ar_valid       (journal_ar_valid),
      .i_dram_ar_ready       (ar_ready[PORT]),
      .o_dram_ar             (journal_ar),
      .i_dram_r_valid        (r_valid[PORT]),
      .o_dram_r_ready        (journal_r_ready),
      .i_dram_r              (r),
      .o_dram_aw_valid       (journal_aw_valid),
      .i_dram_aw_ready       (aw_ready[PORT]),
      .o_dram_aw             (journal_aw),
      .o_dram_w_valid        (journal_w_valid),
      .i_dram_w_ready        (w_ready[PORT]),
      .o_dram_w              (journal_w),
      .i_dram_b_valid        (b_valid[PORT]),
      .o_dram_b_ready        (journal_b_ready),
      .i_dram_b              (b),
      .o_dram_error          (dram_error),
      .o_idle                (idle)
  );

  `TB_DRAM_PORT(rst_n, axi_bresp, axi_rresp)

endmodule
