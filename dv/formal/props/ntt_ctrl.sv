`include "frs_ntt_defs.vh"

module ntt_ctrl_props #(
    parameter NUM_LANES = 4
) (
    input                          clk,
    input                          rst_n,
    input                          s_axil_awvalid,
    input  [ `FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input                          s_axil_wvalid,
    input  [ `FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input                          s_axil_bready,
    input                          s_axil_arvalid,
    input  [ `FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input                          s_axil_rready,
    input                          m_axi_arready,
    input                          m_axi_rvalid,
    input  [                  1:0] m_axi_rresp,
    input                          m_axi_awready,
    input                          m_axi_wready,
    input                          m_axi_bvalid,
    input  [                  1:0] m_axi_bresp,
    input                          pick
);

  localparam TAG_W = `FRS_NTT_TAG_W;
  localparam CNT_W = `FRS_NTT_QUEUE_CNT_W;
  localparam STATUS_W = `FRS_NTT_STATUS_W;
  localparam [3:0] SEQ_IDLE = 4'd0;
  localparam [3:0] SEQ_DONE = 4'd12;

  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_wlast;
  wire m_axi_bready;

  `include "ntt_top_inst.svh"

  // signals between the units
  wire                       jq_push = u_top.jq_push;
  wire [`FRS_NTT_DESC_W-1:0] jq_push_desc = u_top.jq_push_desc;
  wire                       jq_pop = u_top.jq_pop;
  wire [`FRS_NTT_DESC_W-1:0] jq_head = u_top.jq_head;
  wire [          CNT_W-1:0] jq_level = u_top.jq_level;
  wire                       cq_push = u_top.cq_push;
  wire                       cq_full = u_top.cq_full;
  wire [ `FRS_NTT_CPL_W-1:0] cq_entry = u_top.cq_push_entry;
  wire                       abort_valid = u_top.abort_valid;
  wire [          TAG_W-1:0] abort_tag = u_top.abort_tag;
  wire                       run_busy = u_top.run_busy;
  wire                       stop = u_top.stop;
  wire                       setup_start = u_top.setup_start;
  wire                       setup_done = u_top.setup_done;
  wire                       setup_fail = u_top.setup_fail;
  wire                       rd_err_valid = u_top.rd_err_valid;
  wire [       STATUS_W-1:0] rd_err_status = u_top.rd_err_status;
  wire                       wr_err_valid = u_top.wr_err_valid;
  wire                       drain_idle = u_top.core_idle && u_top.setup_idle && u_top.rd_idle
      && u_top.wr_idle;

  wire [TAG_W-1:0] push_tag = jq_push_desc[`FRS_NTT_D_TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] head_tag = jq_head[`FRS_NTT_D_TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] cpl_tag = cq_entry[`FRS_NTT_C_TAG_LSB+:TAG_W];
  wire [STATUS_W-1:0] cpl_status = cq_entry[`FRS_NTT_C_STATUS_LSB+:STATUS_W];

  // a job has ended when its entry only waits for room in the completion queue
  wire ended = (u_top.u_seq.state_reg == SEQ_DONE);

  reg init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @* begin
    if (init) assume (!rst_n);
  end

  // jobs owed a completion, the running job and its first error
  reg [CNT_W:0] owed_reg;
  reg running_reg;
  reg [TAG_W-1:0] run_tag_reg;
  reg check_reg;
  reg failed_reg;
  reg [STATUS_W-1:0] fail_status_reg;
  reg [2:0] fail_age_reg;
  reg stop_prev_reg;
  reg idle_prev_reg;

  wire live = running_reg && !ended;
  wire abort_hit = abort_valid && ((jq_pop && abort_tag == head_tag)
      || (live && abort_tag == run_tag_reg));
  wire rd_hit = live && rd_err_valid;
  wire wr_hit = live && wr_err_valid;
  wire param_hit = live && check_reg && setup_done && setup_fail;
  wire fail_now = (jq_pop || !failed_reg) && (rd_hit || wr_hit || abort_hit || param_hit);

  always @(posedge clk) begin
    stop_prev_reg <= stop;
    idle_prev_reg <= drain_idle;
    if (!rst_n) begin
      owed_reg     <= {(CNT_W + 1) {1'b0}};
      running_reg  <= 1'b0;
      check_reg    <= 1'b0;
      failed_reg   <= 1'b0;
      fail_age_reg <= 3'd0;
    end else begin
      owed_reg <= owed_reg + jq_push - cq_push;
      if (jq_pop) begin
        running_reg <= 1'b1;
        run_tag_reg <= head_tag;
      end else if (cq_push) begin
        running_reg <= 1'b0;
      end
      if (setup_start) begin
        check_reg <= 1'b1;
      end else if (setup_done || cq_push) begin
        check_reg <= 1'b0;
      end
      if ((jq_pop || cq_push) && !fail_now) begin
        failed_reg <= 1'b0;
      end else if (fail_now) begin
        failed_reg <= 1'b1;
        if (rd_hit) begin
          fail_status_reg <= rd_err_status;
        end else if (wr_hit) begin
          fail_status_reg <= `FRS_NTT_ST_BUS_ERROR;
        end else if (abort_hit) begin
          fail_status_reg <= `FRS_NTT_ST_ABORTED;
        end else begin
          fail_status_reg <= `FRS_NTT_ST_PARAM;
        end
      end
      if (!failed_reg || stop) begin
        fail_age_reg <= 3'd0;
      end else if (fail_age_reg != 3'd7) begin
        fail_age_reg <= fail_age_reg + 1'b1;
      end
    end
  end

  // one watched job from submission to completion
  reg w_queued_reg;
  reg w_running_reg;
  reg w_done_reg;
  reg [TAG_W-1:0] w_tag_reg;
  reg [CNT_W-1:0] w_ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_queued_reg  <= 1'b0;
      w_running_reg <= 1'b0;
      w_done_reg    <= 1'b0;
    end else begin
      if (jq_push && pick && !w_queued_reg && !w_running_reg && !w_done_reg) begin
        w_queued_reg <= 1'b1;
        w_tag_reg    <= push_tag;
        w_ahead_reg  <= jq_level - jq_pop;
      end else if (w_queued_reg && jq_pop) begin
        if (w_ahead_reg == {CNT_W{1'b0}}) begin
          w_queued_reg  <= 1'b0;
          w_running_reg <= 1'b1;
        end else begin
          w_ahead_reg <= w_ahead_reg - 1'b1;
        end
      end
      if (w_running_reg && cq_push) begin
        w_running_reg <= 1'b0;
        w_done_reg    <= 1'b1;
      end
    end
  end

  // every accepted job is queued, running or completed, and completes once
  a_jobs_owed :
  assert property (@(posedge clk) !rst_n || owed_reg == jq_level + running_reg);

  a_pop_idle :
  assert property (@(posedge clk) !rst_n || !jq_pop || !running_reg);

  a_cpl_running :
  assert property (@(posedge clk) !rst_n || !cq_push || (running_reg && !jq_pop && !cq_full));

  a_busy :
  assert property (@(posedge clk) !rst_n || run_busy == (running_reg || jq_pop));

  // the watched job starts in its turn and completes with its own tag
  a_start_order :
  assert property (@(posedge clk)
    !rst_n || !(w_queued_reg && jq_pop && w_ahead_reg == 0) || head_tag == w_tag_reg);

  a_w_kept :
  assert property (@(posedge clk) !rst_n || !w_queued_reg || w_ahead_reg < jq_level);

  a_cpl_owner :
  assert property (@(posedge clk) !rst_n || !(w_running_reg && cq_push) || cpl_tag == w_tag_reg);

  a_w_running :
  assert property (@(posedge clk)
    !rst_n || !w_running_reg || (running_reg && run_tag_reg == w_tag_reg));

  // a failed job drains under stop and reports its first error, any other job does not stop
  a_fail_stop :
  assert property (@(posedge clk) !rst_n || !cq_push || stop == failed_reg);

  a_fail_status :
  assert property (@(posedge clk) !rst_n || !cq_push || !failed_reg || cpl_status == fail_status_reg);

  a_ok_status :
  assert property (@(posedge clk)
    !rst_n || !cq_push || failed_reg || cpl_status == `FRS_NTT_ST_OK
      || cpl_status == `FRS_NTT_ST_BAD_JOB);

  // progress: stop within five cycles of the error, the completion two cycles after every unit
  // is idle under stop, and an ended job as soon as there is room
  a_fail_to_stop :
  assert property (@(posedge clk) !rst_n || !failed_reg || !running_reg || stop || fail_age_reg < 5);

  a_stop_exit :
  assert property (@(posedge clk)
    !rst_n || !(stop && stop_prev_reg && drain_idle && idle_prev_reg && !cq_full) || cq_push);

  a_ended_exit :
  assert property (@(posedge clk) !rst_n || !ended || cq_full || cq_push);

  a_stop_in_job :
  assert property (@(posedge clk) !rst_n || !stop || (running_reg && failed_reg));

  // induction invariants that tie the records to the queue and the sequencer
  wire [2:0] rd_ptr = u_top.u_queue.u_job_fifo.rd_ptr_reg;
  wire [2:0] wr_ptr = u_top.u_queue.u_job_fifo.wr_ptr_reg;
  wire [2:0] w_slot = rd_ptr + w_ahead_reg[2:0];
  wire [`FRS_NTT_DESC_W-1:0] w_desc = u_top.u_queue.u_job_fifo.mem_reg[w_slot];

  a_queue :
  assert property (@(posedge clk)
    !rst_n || (wr_ptr == rd_ptr + jq_level[2:0] && jq_level <= 8
      && (!w_queued_reg || w_desc[`FRS_NTT_D_TAG_LSB+:TAG_W] == w_tag_reg)));

  a_seq :
  assert property (@(posedge clk)
    !rst_n || (running_reg == (u_top.u_seq.state_reg != SEQ_IDLE)
      && (!running_reg || u_top.u_seq.job_tag_reg == run_tag_reg)
      && failed_reg == (running_reg && u_top.u_seq.err_reg)
      && (!failed_reg || u_top.u_seq.out_status_reg == fail_status_reg)
      && (!failed_reg || !running_reg || stop || (u_top.u_seq.state_reg >= 4'd1
        && u_top.u_seq.state_reg <= 4'd5 && fail_age_reg + 1'b1 <= u_top.u_seq.state_reg))
      && (!ended || !failed_reg) && (!check_reg || running_reg)
      && (!running_reg || failed_reg || u_top.u_seq.out_status_reg == `FRS_NTT_ST_OK
        || (u_top.u_seq.out_status_reg == `FRS_NTT_ST_BAD_JOB && ended))
      && (u_top.u_seq.state_reg == 4'd7) == (running_reg && check_reg && !failed_reg)
      && !(w_done_reg && (w_queued_reg || w_running_reg)) && !(w_queued_reg && w_running_reg)));

  c_abort_cpl :
  cover property (@(posedge clk) rst_n && cq_push && cpl_status == `FRS_NTT_ST_ABORTED && w_done_reg == 0
    && w_running_reg);

  c_ok_cpl :
  cover property (@(posedge clk) rst_n && cq_push && cpl_status == `FRS_NTT_ST_OK);

  c_full_running :
  cover property (@(posedge clk) rst_n && running_reg && u_top.jq_full);

  c_abort_at_pop :
  cover property (@(posedge clk) rst_n && jq_pop && abort_hit);

endmodule
