module tb_map_cache
  import dcf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [                 DRAM_PAGE_W-1:0] map_page,
    input  logic [                 MAP_CLIENTS-1:0] req_valid,
    output logic [                 MAP_CLIENTS-1:0] req_ready,
    input  logic [MAP_CLIENTS*$bits(map_req_t)-1:0] req,
    output logic                                    accept_valid,
    output logic                                    reject_valid,
    output logic [                             1:0] accept_client,
    output logic                                    resp_valid,
    output logic [           $bits(map_resp_t)-1:0] resp,
    output logic                                    record_valid,
    input  logic                                    record_ready,
    output logic [         $bits(map_record_t)-1:0] record,
    output logic                                    valid_op_valid,
    input  logic                                    valid_op_ready,
    output logic [           $bits(valid_op_t)-1:0] valid_op,
    output logic [                       SEQ_W-1:0] seq_next,
    input  logic                                    seq_load,
    input  logic [                       SEQ_W-1:0] seq_start,
    input  logic                                    drain_flip,
    output logic                                    drain_done,
    input  logic                                    clean_start,
    output logic                                    clean_done,
    output logic                                    writeback_fail,
    output logic                                    ecc_corrected,
    output logic                                    ecc_double,
    output logic                                    idle,
    output logic                                    stat_hit,
    output logic                                    stat_miss,
    output logic                                    stat_relocation,
    output logic                                    stat_cas_failed,
    output logic [               STAT_POISON_W-1:0] stat_poisoned,
    output logic [                    AXI_ID_W-1:0] axi_awid,
    output logic [                  AXI_ADDR_W-1:0] axi_awaddr,
    output logic [                   AXI_LEN_W-1:0] axi_awlen,
    output logic [                             2:0] axi_awsize,
    output logic [                             1:0] axi_awburst,
    output logic                                    axi_awvalid,
    input  logic                                    axi_awready,
    output logic [                  AXI_DATA_W-1:0] axi_wdata,
    output logic [                  AXI_STRB_W-1:0] axi_wstrb,
    output logic                                    axi_wlast,
    output logic                                    axi_wvalid,
    input  logic                                    axi_wready,
    input  logic [                    AXI_ID_W-1:0] axi_bid,
    input  logic [                             1:0] axi_bresp,
    input  logic                                    axi_bvalid,
    output logic                                    axi_bready,
    output logic [                    AXI_ID_W-1:0] axi_arid,
    output logic [                  AXI_ADDR_W-1:0] axi_araddr,
    output logic [                   AXI_LEN_W-1:0] axi_arlen,
    output logic [                             2:0] axi_arsize,
    output logic [                             1:0] axi_arburst,
    output logic                                    axi_arvalid,
    input  logic                                    axi_arready,
    input  logic [                    AXI_ID_W-1:0] axi_rid,
    input  logic [                  AXI_DATA_W-1:0] axi_rdata,
    input  logic [                             1:0] axi_rresp,
    input  logic                                    axi_rlast,
    input  logic                                    axi_rvalid,
    output logic                                    axi_rready
);

  // The design sees reset until the testbench has applied it once, so assertions stay off
  // while the random initial state is still in the registers.
  logic reset_seen = 1'b0;
  logic design_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign design_rst_n = rst_n && reset_seen;

  map_req_t    [ MAP_CLIENTS-1:0] requests;
  logic                           op_valid;
  logic                           op_ready;
  map_req_t                       op;
  logic        [MAP_REQ_ID_W-1:0] decided_id;
  logic        [ MAP_INDEX_W-1:0] decided_lba;
  map_resp_t                      response;
  map_record_t                    journal_record;
  valid_op_t                      tracker_op;
  dram_cmd_t                      ar;
  dram_cmd_t                      aw;
  dram_wbeat_t                    w;
  dram_rbeat_t                    r;
  dram_bresp_t                    b;

  assign requests = req;

  dcf_map_arbiter u_arbiter (
      .i_clk           (clk),
      .i_rst_n         (design_rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (requests),
      .o_op_valid      (op_valid),
      .i_op_ready      (op_ready),
      .o_op            (op),
      .i_accept_valid  (accept_valid),
      .i_reject_valid  (reject_valid),
      .i_decided_client(accept_client),
      .i_decided_id    (decided_id),
      .i_decided_lba   (decided_lba)
  );

  dcf_map_cache u_cache (
      .i_clk            (clk),
      .i_rst_n          (design_rst_n),
      .i_map_page       (map_page),
      .i_op_valid       (op_valid),
      .o_op_ready       (op_ready),
      .i_op             (op),
      .o_accept_valid   (accept_valid),
      .o_reject_valid   (reject_valid),
      .o_decided_client (accept_client),
      .o_decided_id     (decided_id),
      .o_decided_lba    (decided_lba),
      .o_resp_valid     (resp_valid),
      .o_resp           (response),
      .o_record_valid   (record_valid),
      .i_record_ready   (record_ready),
      .o_record         (journal_record),
      .o_valid_op_valid (valid_op_valid),
      .i_valid_op_ready (valid_op_ready),
      .o_valid_op       (tracker_op),
      .o_seq_next       (seq_next),
      .i_seq_load       (seq_load),
      .i_seq_start      (seq_start),
      .i_drain_flip     (drain_flip),
      .o_drain_done     (drain_done),
      .i_clean_start    (clean_start),
      .o_clean_done     (clean_done),
      .o_dram_ar_valid  (axi_arvalid),
      .i_dram_ar_ready  (axi_arready),
      .o_dram_ar        (ar),
      .i_dram_r_valid   (axi_rvalid),
      .o_dram_r_ready   (axi_rready),
      .i_dram_r         (r),
      .o_dram_aw_valid  (axi_awvalid),
      .i_dram_aw_ready  (axi_awready),
      .o_dram_aw        (aw),
      .o_dram_w_valid   (axi_wvalid),
      .i_dram_w_ready   (axi_wready),
      .o_dram_w         (w),
      .i_dram_b_valid   (axi_bvalid),
      .o_dram_b_ready   (axi_bready),
      .i_dram_b         (b),
      .o_writeback_fail (writeback_fail),
      .o_ecc_corrected  (ecc_corrected),
      .o_ecc_double     (ecc_double),
      .o_idle           (idle),
      .o_stat_hit       (stat_hit),
      .o_stat_miss      (stat_miss),
      .o_stat_relocation(stat_relocation),
      .o_stat_cas_failed(stat_cas_failed),
      .o_stat_poisoned  (stat_poisoned)
  );

  assign resp = response;
  assign record = journal_record;
  assign valid_op = tracker_op;

  // AXI fields the DRAM port adds for the map cache
  assign axi_arid = {AXI_ID_MAP_CACHE, ar.tag};
  assign axi_araddr = ar.addr;
  assign axi_arlen = ar.len;
  assign axi_arsize = AXI_SIZE_16;
  assign axi_arburst = AXI_BURST_INCR;
  assign axi_awid = {AXI_ID_MAP_CACHE, aw.tag};
  assign axi_awaddr = aw.addr;
  assign axi_awlen = aw.len;
  assign axi_awsize = AXI_SIZE_16;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_wdata = w.data;
  assign axi_wstrb = w.strb;
  assign axi_wlast = w.last;
  assign r.tag = axi_rid[DRAM_TAG_W-1:0];
  assign r.data = axi_rdata;
  assign r.resp = axi_rresp;
  assign r.last = axi_rlast;
  assign b.tag = axi_bid[DRAM_TAG_W-1:0];
  assign b.resp = axi_bresp;

endmodule
