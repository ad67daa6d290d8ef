`include "frs_ntt_defs.vh"

module frs_ntt_top_chk #(
    parameter NUM_LANES = 16
) (
    input                            clk,
    input                            rst_n,
    input                            s_axil_awready,
    input                            s_axil_wready,
    input                            s_axil_arready,
    input                            s_axil_bvalid,
    input                            s_axil_rvalid,
    input                            m_axi_arvalid,
    input                            m_axi_rready,
    input                            m_axi_awvalid,
    input                            m_axi_wvalid,
    input                            m_axi_bready,
    input                            irq,
    input                            jq_push,
    input                            jq_pop,
    input [`FRS_NTT_QUEUE_CNT_W-1:0] jq_level,
    input                            cq_push,
    input                            run_busy,
    input                            stop,
    input                            setup_done,
    input                            setup_fail,
    input                            rd_cmd_valid,
    input                            rd_cmd_ready,
    input [    `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input                            ld_valid,
    input [                     1:0] ld_beat,
    input                            wr_valid,
    input [    `FRS_NTT_PHASE_W-1:0] wr_phase
);

  localparam CNT_W = `FRS_NTT_QUEUE_CNT_W;
  localparam SEG_W = 32;
  localparam integer LAST_BEAT_INT = NUM_LANES / `FRS_NTT_BEAT_WORDS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INT[1:0];

  // jobs accepted and not completed, and the running one
  logic [CNT_W:0] jobs_owed;
  logic job_open;
  logic check_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_owed    <= '0;
      job_open     <= 1'b0;
      check_passed <= 1'b0;
    end else begin
      jobs_owed <= jobs_owed + (CNT_W + 1)'(jq_push) - (CNT_W + 1)'(cq_push);
      if (jq_pop) begin
        job_open <= 1'b1;
      end else if (cq_push) begin
        job_open <= 1'b0;
      end
      if (setup_done && !setup_fail) begin
        check_passed <= 1'b1;
      end else if (cq_push) begin
        check_passed <= 1'b0;
      end
    end
  end

  // segment reads return in order, so a pass-2 read is outstanding while fewer segments have
  // returned than had been requested up to the last pass-2 request; the counts restart with
  // every stop because the beats dropped under stop never reach the load port
  logic [SEG_W-1:0] segs_requested;
  logic [SEG_W-1:0] segs_returned;
  logic [SEG_W-1:0] pass2_mark;

  wire rd_cmd_fire = rd_cmd_valid && rd_cmd_ready;
  wire seg_return = ld_valid && (ld_beat == LAST_BEAT);
  wire [SEG_W-1:0] pass2_ahead = pass2_mark - segs_returned;
  wire pass2_pending = (pass2_ahead != '0) && !pass2_ahead[SEG_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      segs_requested <= '0;
      segs_returned  <= '0;
      pass2_mark     <= '0;
    end else begin
      segs_requested <= segs_requested + SEG_W'(rd_cmd_fire);
      segs_returned  <= segs_returned + SEG_W'(seg_return);
      if (rd_cmd_fire && (rd_cmd_phase == `FRS_NTT_PH_PASS2)) begin
        pass2_mark <= segs_requested + 1'b1;
      end
    end
  end

  // next-limb rule
  a_next_limb :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    wr_valid && (wr_phase == `FRS_NTT_PH_PASS1) |-> !pass2_pending)
  else $error("%m: pass-1 write while a pass-2 read of the previous limb has not returned");

  a_load_requested :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    seg_return |-> segs_returned != segs_requested)
  else $error("%m: segment returned that was never requested");

  // every accepted job completes once
  a_jobs_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobs_owed == {1'b0, jq_level} + (CNT_W + 1)'(job_open))
  else
    $error(
        "%m: %0d jobs owed a completion, %0d queued and %0d running", jobs_owed, jq_level, job_open
    );

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> job_open && !jq_pop)
  else $error("%m: completion without a running job");

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) jq_pop |-> !job_open)
  else $error("%m: job started while another runs");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy == (job_open || jq_pop))
  else $error("%m: running flag differs from the job");

  // memory traffic only inside a job, writes only after its check phase
  a_read_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> job_open)
  else $error("%m: read request outside a job");

  a_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid || m_axi_wvalid || wr_valid |-> job_open && check_passed)
  else $error("%m: write outside a job or before its check phase passed");

  // no transfer in reset or in the cycle it rises
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n || ($past(
      rst_n
  ) === 1'b0) |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq)
  else $error("%m: port active in reset or in the cycle it rises");

  c_next_limb :
  cover property (@(posedge clk) disable iff (!rst_n)
    wr_valid && (wr_phase == `FRS_NTT_PH_PASS1) && (pass2_mark != '0));

endmodule

bind frs_ntt_top frs_ntt_top_chk #(
    .NUM_LANES(NUM_LANES)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq),
    .jq_push       (jq_push),
    .jq_pop        (jq_pop),
    .jq_level      (jq_level),
    .cq_push       (cq_push),
    .run_busy      (run_busy),
    .stop          (stop),
    .setup_done    (setup_done),
    .setup_fail    (setup_fail),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_ready  (rd_cmd_ready),
    .rd_cmd_phase  (rd_cmd_phase),
    .ld_valid      (ld_valid),
    .ld_beat       (ld_beat),
    .wr_valid      (wr_valid),
    .wr_phase      (wr_phase)
);
