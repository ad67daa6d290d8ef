`include "frs_ntt_defs.vh"

module frs_ntt_seq_chk (
    input                       clk,
    input                       rst_n,
    input                       jq_empty,
    input                       jq_pop,
    input [ `FRS_NTT_TAG_W-1:0] head_tag,
    input                       cq_push,
    input [ `FRS_NTT_CPL_W-1:0] cq_push_entry,
    input                       cq_full,
    input                       run_busy,
    input                       setup_start,
    input                       setup_done,
    input                       setup_fail,
    input                       setup_idle,
    input                       stop,
    input                       bat_valid,
    input                       bat_ready,
    input                       bat_inverse,
    input                       bat_pass,
    input [`FRS_NTT_LOGN_W-1:0] bat_log_n,
    input [`FRS_NTT_LIMB_W-1:0] bat_limb,
    input [                7:0] bat_index,
    input                       bat_last,
    input [`FRS_NTT_AXI_AW-1:0] bat_rd_base,
    input [`FRS_NTT_AXI_AW-1:0] bat_wr_base,
    input                       core_idle,
    input                       rd_idle,
    input                       wr_idle,
    input                       abort_valid,
    input [ `FRS_NTT_TAG_W-1:0] abort_tag,
    input                       rd_err_valid,
    input [`FRS_NTT_STATUS_W-1:0] rd_err_status,
    input                       wr_err_valid,
    input                       job_ended
);

  localparam STATUS_W = `FRS_NTT_STATUS_W;
  localparam TAG_W = `FRS_NTT_TAG_W;
  localparam DETAIL_W = `FRS_NTT_C_CYC_LSB - `FRS_NTT_C_LIMB_LSB;
  localparam CYC_W = `FRS_NTT_CYC_W;

  wire bat_fire = bat_valid && bat_ready;
  wire all_idle = core_idle && setup_idle && rd_idle && wr_idle;
  wire [STATUS_W-1:0] push_status = cq_push_entry[`FRS_NTT_C_STATUS_LSB+:STATUS_W];
  wire [TAG_W-1:0] push_tag = cq_push_entry[`FRS_NTT_C_TAG_LSB+:TAG_W];
  wire [DETAIL_W-1:0] push_detail = cq_push_entry[`FRS_NTT_C_LIMB_LSB+:DETAIL_W];
  wire [CYC_W-1:0] push_cycles = cq_push_entry[`FRS_NTT_C_CYC_LSB+:CYC_W];

  // job from pop to completion, check phase passed, pass-1 writes not yet answered
  logic job_open;
  logic check_passed;
  logic pass1_unanswered;
  logic [TAG_W-1:0] job_tag;
  logic [CYC_W-1:0] job_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_tag    <= '0;
      job_cycles <= '0;
    end else if (jq_pop) begin
      job_tag    <= head_tag;
      job_cycles <= CYC_W'(2);
    end else if (job_cycles != '1) begin
      job_cycles <= job_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open         <= 1'b0;
      check_passed     <= 1'b0;
      pass1_unanswered <= 1'b0;
    end else begin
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
      if (bat_fire && !bat_pass) begin
        pass1_unanswered <= 1'b1;
      end else if (core_idle && wr_idle) begin
        pass1_unanswered <= 1'b0;
      end
    end
  end

  // one completion for every started job
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jq_pop |-> !job_open && !jq_empty)
  else $error("%m: job started while another runs");

  a_push_job :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> job_open && !cq_full)
  else $error("%m: completion without a running job or into a full queue");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy == (job_open || jq_pop))
  else $error("%m: job running flag differs from pop and completion");

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push |-> push_status <= `FRS_NTT_ST_ABORTED)
  else $error("%m: unknown status %0d", push_status);

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push |-> push_tag == job_tag && push_cycles == job_cycles)
  else $error("%m: completion tag or cycle count differs from the running job");

  a_ok_detail :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push && (push_status == `FRS_NTT_ST_OK || push_status ==
  `FRS_NTT_ST_BAD_JOB
  || push_status == `FRS_NTT_ST_ABORTED) |-> push_detail == '0)
  else $error("%m: detail fields set for status %0d", push_status);

  // job barrier and check phase
  a_job_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_start |-> job_open && wr_idle && rd_idle && core_idle && !stop)
  else $error("%m: check phase started while a write of a job awaits its response");

  a_setup_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |=> !setup_start)
  else $error("%m: setup start longer than a cycle");

  a_batch_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) bat_valid |-> check_passed && job_open)
  else $error("%m: batch command before the check phase passed");

  // pass barrier
  a_pass_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) bat_valid && bat_pass |-> !pass1_unanswered)
  else $error("%m: pass-2 batch while a pass-1 write awaits its response");

  // batch command handshake
  a_bat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bat_valid && !bat_ready |=> stop || (bat_valid && $stable(
      bat_inverse
  ) && $stable(
      bat_pass
  ) && $stable(
      bat_log_n
  ) && $stable(
      bat_limb
  ) && $stable(
      bat_index
  ) && $stable(
      bat_last
  ) && $stable(
      bat_rd_base
  ) && $stable(
      bat_wr_base
  )))
  else $error("%m: batch command dropped or changed before bat_ready");

  a_bat_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) bat_valid |-> !stop)
  else $error("%m: batch command while stopped");

  a_bat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    bat_fire && !bat_last |=> bat_valid |-> bat_index == $past(
      bat_index
  ) + 8'd1 && bat_pass == $past(
      bat_pass
  ) && bat_limb == $past(
      bat_limb
  ))
  else $error("%m: batch skipped or out of order");

  // stop and drain
  a_stop_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> job_open)
  else $error("%m: stop outside a job");

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(stop) |-> $past(all_idle && cq_push))
  else $error("%m: stop fell before every unit drained or without the completion");

  // the drain must be seen idle in two cycles of stop, so stop never lasts a single cycle
  a_stop_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stop) |=> stop)
  else $error("%m: stop high for a single cycle");

  a_barrier_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
    bat_valid && bat_pass && (bat_index == 8'd0) |-> !$past(
      bat_valid
  ) && !$past(
      bat_valid, 2
  ))
  else $error("%m: pass-2 batch without two cycles of barrier wait");

  a_stop_push :
  assert property (@(posedge clk) disable iff (!rst_n) stop && cq_push |=> !stop)
  else $error("%m: stop held past the completion");

  a_push_drained :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> all_idle)
  else $error("%m: completion while a unit still works on the job");

  // first error of the job, counted while it is live, and an abort also at its pop
  logic check_open;
  logic failed;
  logic [STATUS_W-1:0] fail_status;
  int fail_age;
  logic [TAG_W-1:0] run_tag;

  wire live = job_open && !job_ended;
  wire abort_hit = abort_valid && ((jq_pop && abort_tag == head_tag) || (live && abort_tag == run_tag));
  wire rd_hit = live && rd_err_valid;
  wire wr_hit = live && wr_err_valid;
  wire param_hit = live && check_open && setup_done && setup_fail;
  wire fail_now = (jq_pop || !failed) && (rd_hit || wr_hit || abort_hit || param_hit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_open <= 1'b0;
      failed     <= 1'b0;
      fail_age   <= 0;
    end else begin
      if (jq_pop) run_tag <= head_tag;
      if (setup_start) begin
        check_open <= 1'b1;
      end else if (setup_done || cq_push) begin
        check_open <= 1'b0;
      end
      if ((jq_pop || cq_push) && !fail_now) begin
        failed <= 1'b0;
      end else if (fail_now) begin
        failed <= 1'b1;
        if (rd_hit) fail_status <= rd_err_status;
        else if (wr_hit) fail_status <= `FRS_NTT_ST_BUS_ERROR;
        else if (abort_hit) fail_status <= `FRS_NTT_ST_ABORTED;
        else fail_status <= `FRS_NTT_ST_PARAM;
      end
      fail_age <= (failed && !stop) ? fail_age + 1 : 0;
    end
  end

  // a failed job drains under stop and reports its first error, any other job never stops
  a_fail_stop :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> stop == failed)
  else $error("%m: completion with stop %0b for a job that failed %0b", stop, failed);

  a_fail_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push && failed |-> push_status == fail_status)
  else $error("%m: status %0d, expected the first error %0d", push_status, fail_status);

  a_ok_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push && !failed |-> push_status == `FRS_NTT_ST_OK || push_status == `FRS_NTT_ST_BAD_JOB)
  else $error("%m: status %0d without an error", push_status);

  // progress after an error, after the drain and after the end of a job
  a_fail_to_stop :
  assert property (@(posedge clk) disable iff (!rst_n) failed && job_open && !stop |-> fail_age < 5)
  else $error("%m: no stop five cycles after the first error");

  a_stop_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop && $past(stop) && all_idle && $past(all_idle) && !cq_full |-> cq_push)
  else $error("%m: no completion two cycles into a drained stop");

  a_ended_exit :
  assert property (@(posedge clk) disable iff (!rst_n) job_ended && !cq_full |-> cq_push)
  else $error("%m: ended job not completed with room in the queue");

  a_stop_failed :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> failed)
  else $error("%m: stop without an error of the job");

  c_stop :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(stop));

  c_cpl_full :
  cover property (@(posedge clk) disable iff (!rst_n) job_open && cq_full && !jq_empty);

endmodule

bind frs_ntt_seq frs_ntt_seq_chk u_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jq_empty     (jq_empty),
    .jq_pop       (jq_pop),
    .head_tag     (jq_head[`FRS_NTT_D_TAG_LSB+:`FRS_NTT_TAG_W]),
    .cq_push      (cq_push),
    .cq_push_entry(cq_push_entry),
    .cq_full      (cq_full),
    .run_busy     (run_busy),
    .setup_start  (setup_start),
    .setup_done   (setup_done),
    .setup_fail   (setup_fail),
    .setup_idle   (setup_idle),
    .stop         (stop),
    .bat_valid    (bat_valid),
    .bat_ready    (bat_ready),
    .bat_inverse  (bat_inverse),
    .bat_pass     (bat_pass),
    .bat_log_n    (bat_log_n),
    .bat_limb     (bat_limb),
    .bat_index    (bat_index),
    .bat_last     (bat_last),
    .bat_rd_base  (bat_rd_base),
    .bat_wr_base  (bat_wr_base),
    .core_idle    (core_idle),
    .rd_idle      (rd_idle),
    .wr_idle      (wr_idle),
    .abort_valid  (abort_valid),
    .abort_tag    (abort_tag),
    .rd_err_valid (rd_err_valid),
    .rd_err_status(rd_err_status),
    .wr_err_valid (wr_err_valid),
    .job_ended    (state_reg == ST_DONE)
);
