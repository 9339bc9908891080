module dcf_health_retire
  import dcf_pkg::*;
  import dcf_health_pkg::*;
#(
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic            [DRAM_PAGE_W-1:0] i_bbt_page,
    input  logic            [      SEQ_W-1:0] i_seq_next,
    input  logic                              i_program_fail_valid,
    input  media_fail_t                       i_program_fail,
    input  logic                              i_erase_fail_valid,
    input  media_fail_t                       i_erase_fail,
    input  logic                              i_checkpoint_fail_valid,
    input  logic                              i_checkpoint_fail_erase,
    input  media_fail_t                       i_checkpoint_fail,
    input  logic                              i_mount_fail_valid,
    input  media_fail_t                       i_mount_fail,
    output logic                              o_ar_valid,
    input  logic                              i_ar_ready,
    output logic            [ AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                              i_r_valid,
    input  logic            [ AXI_DATA_W-1:0] i_r_data,
    input  logic                              i_r_error,
    output logic                              o_write_valid,
    input  logic                              i_write_ready,
    output logic            [ AXI_ADDR_W-1:0] o_write_addr,
    output logic            [ AXI_DATA_W-1:0] o_write_data,
    input  logic                              i_b_valid,
    input  logic                              i_b_error,
    output logic                              o_retire_valid,
    input  logic                              i_retire_ready,
    output control_record_t                   o_retire,
    output logic                              o_media_error_valid,
    output media_error_t                      o_media_error,
    output logic                              o_dram_error,
    output logic                              o_idle
);

  typedef enum logic [2:0] {
    STEP_IDLE   = 3'd0,
    STEP_READ   = 3'd1,
    STEP_DATA   = 3'd2,
    STEP_WRITE  = 3'd3,
    STEP_ANSWER = 3'd4,
    STEP_RECORD = 3'd5
  } step_e;

  localparam logic [MAX_PLANES-1:0] PLANES_USED = MAX_PLANES'((1 << NUM_PLANES) - 1);

  step_e                        step_r;
  step_e                        step_nxt;
  logic                         push;
  retire_job_t                  push_job;
  logic                         push_ready;
  logic                         job_valid;
  retire_job_t                  job;
  logic                         pop;
  logic        [MAX_PLANES-1:0] left_r;
  logic        [AXI_DATA_W-1:0] word_r;
  logic        [     SEQ_W-1:0] newest_r;
  logic        [   PLANE_W-1:0] plane;
  logic        [AXI_DATA_W-1:0] bad_bits;
  logic                         start;

  // Failure reports have no backpressure. Every report comes with the transfer of its die status,
  // and the die port passes one status a cycle, so two sources never report in one cycle.
  assign push = i_program_fail_valid || i_erase_fail_valid || i_checkpoint_fail_valid ||
      i_mount_fail_valid;

  always_comb begin
    push_job = '{unit: DIE_UNIT_ALLOC, erase: 1'b0, fail: i_program_fail};
    if (i_checkpoint_fail_valid) begin
      push_job = '{unit: DIE_UNIT_CKPT, erase: i_checkpoint_fail_erase, fail: i_checkpoint_fail};
    end else if (i_erase_fail_valid) begin
      push_job = '{unit: DIE_UNIT_ALLOC, erase: 1'b1, fail: i_erase_fail};
    end else if (i_mount_fail_valid) begin
      push_job = '{unit: DIE_UNIT_MOUNT, erase: 1'b0, fail: i_mount_fail};
    end
  end

  dcf_health_queue #(
      .WIDTH($bits(retire_job_t)),
      .DEPTH(FAIL_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(push_ready),
      .i_data (push_job),
      .o_valid(job_valid),
      .i_ready(pop),
      .o_data (job)
  );

  // bad-block word read, set and written back, then one RETIRE per plane
  always_comb begin
    step_nxt = step_r;
    pop = 1'b0;
    start = 1'b0;
    case (step_r)
      STEP_IDLE: begin
        if (job_valid) begin
          start = 1'b1;
          step_nxt = (job.fail.planes & PLANES_USED) == '0 ? STEP_RECORD : STEP_READ;
        end
      end
      STEP_READ: begin
        if (i_ar_ready) begin
          step_nxt = STEP_DATA;
        end
      end
      STEP_DATA: begin
        if (i_r_valid) begin
          step_nxt = i_r_error ? STEP_RECORD : STEP_WRITE;
        end
      end
      STEP_WRITE: begin
        if (i_write_ready) begin
          step_nxt = STEP_ANSWER;
        end
      end
      STEP_ANSWER: begin
        if (i_b_valid) begin
          step_nxt = STEP_RECORD;
        end
      end
      STEP_RECORD: begin
        if (left_r == '0) begin
          pop = 1'b1;
          step_nxt = STEP_IDLE;
        end
      end
      default: begin
        step_nxt = STEP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else begin
      step_r <= step_nxt;
    end
  end

  assign bad_bits = AXI_DATA_W'(job.fail.planes & PLANES_USED) << {job.fail.dwl.die[DIE_W-2:0], 2'b00};

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_DATA && i_r_valid) begin
      word_r <= i_r_data | bad_bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (start) begin
      left_r <= job.fail.planes & PLANES_USED;
    end else if (o_retire_valid && i_retire_ready) begin
      left_r <= left_r & (left_r - 1'b1);
    end
  end

  // newest sequence number given, for diagnosis only
  always_ff @(posedge i_clk) begin
    if (start) begin
      newest_r <= i_seq_next - 1'b1;
    end
  end

  assign o_ar_valid = i_rst_n && step_r == STEP_READ;
  assign o_ar_addr = word_address(i_bbt_page, 20'(bbt_word(job.fail.dwl.sb, job.fail.dwl.die)));
  assign o_write_valid = i_rst_n && step_r == STEP_WRITE;
  assign o_write_addr = o_ar_addr;
  assign o_write_data = word_r;

  // records, lowest plane first
  assign plane = lowest_plane(left_r);

  always_comb begin
    o_retire = '0;
    o_retire.seq = newest_r;
    o_retire.control = 1'b1;
    o_retire.kind = CONTROL_RETIRE;
    o_retire.sb = job.fail.dwl.sb;
    o_retire.die = job.fail.dwl.die;
    o_retire.plane = plane;
  end

  assign o_retire_valid = i_rst_n && step_r == STEP_RECORD && left_r != '0;

  // last failure for the registers
  always_comb begin
    o_media_error = '0;
    o_media_error.unit = job.unit;
    o_media_error.result = job.erase ? DIE_ERASE_FAIL : DIE_PROGRAM_FAIL;
    o_media_error.ppa.die = job.fail.dwl.die;
    o_media_error.ppa.plane = lowest_plane(job.fail.planes);
    o_media_error.ppa.block = job.fail.dwl.sb;
    o_media_error.ppa.page = job.erase ? '0 : wl_page(job.fail.dwl.wl, '0);
  end

  assign o_media_error_valid = i_rst_n && start;
  assign o_dram_error = i_rst_n && ((step_r == STEP_DATA && i_r_valid && i_r_error) ||
                                    (step_r == STEP_ANSWER && i_b_valid && i_b_error));
  assign o_idle = step_r == STEP_IDLE && !job_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (push |-> push_ready)
  else $error("failure report queue overflow");

  assert property ($onehot0(
      {i_program_fail_valid, i_erase_fail_valid, i_checkpoint_fail_valid, i_mount_fail_valid}
  ))
  else $error("two failure reports in one cycle");

  assert property (i_r_valid |-> step_r == STEP_DATA)
  else $error("bad-block data with no read in flight");

  assert property (i_b_valid |-> step_r == STEP_ANSWER)
  else $error("bad-block write response with no write in flight");

  assert property (o_retire_valid && !i_retire_ready |=> o_retire_valid && $stable(
      o_retire.die
  ) && $stable(
      o_retire.plane
  ) && $stable(
      o_retire.sb
  ))
  else $error("RETIRE record changed while waiting");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ar_valid && !o_write_valid &&
                   !o_retire_valid && !o_media_error_valid)
  else $error("retire handshake open during reset");
`endif

endmodule
