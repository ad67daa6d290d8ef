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
    input [    `FRS_NTT_PHASE_W-1:0] wr_phase,
    input [     `FRS_NTT_DESC_W-1:0] jq_push_desc,
    input [     `FRS_NTT_DESC_W-1:0] jq_head,
    input [      `FRS_NTT_CPL_W-1:0] cq_push_entry,
    input                            cq_pop,
    input [      `FRS_NTT_CPL_W-1:0] cq_head,
    input                            bat_valid,
    input                            bat_ready,
    input                            bat_pass,
    input [     `FRS_NTT_LIMB_W-1:0] bat_limb,
    input                            core_idle,
    input [     `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    input                            wr_ready,
    input [     `FRS_NTT_LIMB_W-1:0] wr_limb,
    input                            wr_idle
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

  // both queues hand out their entries in the order they were pushed
  logic [`FRS_NTT_DESC_W-1:0] jq_model[$];
  logic [ `FRS_NTT_CPL_W-1:0] cq_model[$];
  logic jq_bad;
  logic cq_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jq_model.delete();
      cq_model.delete();
      jq_bad <= 1'b0;
      cq_bad <= 1'b0;
    end else begin
      jq_bad <= jq_pop && (jq_model.size() == 0 || jq_head != jq_model[0]);
      cq_bad <= cq_pop && (cq_model.size() == 0 || cq_head != cq_model[0]);
      if (jq_pop && jq_model.size() > 0) void'(jq_model.pop_front());
      if (cq_pop && cq_model.size() > 0) void'(cq_model.pop_front());
      if (jq_push) jq_model.push_back(jq_push_desc);
      if (cq_push) cq_model.push_back(cq_push_entry);
    end
  end

  a_jq_order :
  assert property (@(posedge clk) disable iff (!rst_n) !jq_bad)
  else $error("%m: job queue head out of order");

  a_cq_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cq_bad)
  else $error("%m: completion queue head out of order");

  // pass barrier per limb: pass-1 batches the core took since it was last idle, and pass-1
  // beats given to the write engine since it was last idle
  logic [`FRS_NTT_L_MAX-1:0] pass1_held;
  logic [`FRS_NTT_L_MAX-1:0] pass1_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass1_held    <= '0;
      pass1_written <= '0;
    end else begin
      if (core_idle) pass1_held <= '0;
      if (bat_valid && bat_ready && !bat_pass) pass1_held[bat_limb] <= 1'b1;
      if (wr_idle) pass1_written <= '0;
      if (wr_valid && wr_ready && wr_phase == `FRS_NTT_PH_PASS1) pass1_written[wr_limb] <= 1'b1;
    end
  end

  a_pass_barrier :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    rd_cmd_valid && rd_cmd_phase == `FRS_NTT_PH_PASS2 |-> !pass1_held[rd_cmd_limb]
      && !pass1_written[rd_cmd_limb])
  else $error("%m: pass-2 read of limb %0d while a pass-1 write of it is outstanding", rd_cmd_limb);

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
    .wr_phase      (wr_phase),
    .jq_push_desc  (jq_push_desc),
    .jq_head       (jq_head),
    .cq_push_entry (cq_push_entry),
    .cq_pop        (cq_pop),
    .cq_head       (cq_head),
    .bat_valid     (bat_valid),
    .bat_ready     (bat_ready),
    .bat_pass      (bat_pass),
    .bat_limb      (bat_limb),
    .core_idle     (core_idle),
    .rd_cmd_limb   (rd_cmd_limb),
    .wr_ready      (wr_ready),
    .wr_limb       (wr_limb),
    .wr_idle       (wr_idle)
);
