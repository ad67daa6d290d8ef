`include "frs_ks_defs.vh"

module frs_ks_seq_chk (
    input                        clk,
    input                        rst_n,
    input                        job_valid,
    input                        job_pop,
    input [   `FRS_KS_TAG_W-1:0] head_tag,
    input                        cpl_valid,
    input                        cpl_ready,
    input [    `FRS_KS_CE_W-1:0] cpl_entry,
    input                        running,
    input                        job_start,
    input                        stop,
    input [  `FRS_KS_LCNT_W-1:0] job_l,
    input [  `FRS_KS_KCNT_W-1:0] job_k,
    input [  `FRS_KS_LCNT_W-1:0] job_dnum,
    input                        setup_done,
    input                        setup_fail,
    input [  `FRS_KS_LIMB_W-1:0] setup_fail_limb,
    input [ `FRS_KS_CHECK_W-1:0] setup_fail_check,
    input                        setup_idle,
    input                        tb_valid,
    input                        tb_ready,
    input [   `FRS_KS_LID_W-1:0] tb_lid,
    input                        xcmd_valid,
    input                        xcmd_ready,
    input [    `FRS_KS_XC_W-1:0] xcmd,
    input                        mcmd_valid,
    input                        mcmd_ready,
    input [    `FRS_KS_MC_W-1:0] mcmd,
    input                        bcmd_valid,
    input                        bcmd_ready,
    input [    `FRS_KS_BC_W-1:0] bcmd,
    input                        xform_idle,
    input                        mac_idle,
    input                        bconv_idle,
    input                        rd_idle,
    input                        wr_idle,
    input                        abort_valid,
    input [   `FRS_KS_TAG_W-1:0] abort_tag,
    input                        rd_err_valid,
    input [`FRS_KS_STATUS_W-1:0] rd_err_status,
    input [  `FRS_KS_AREA_W-1:0] rd_err_area,
    input [  `FRS_KS_LIMB_W-1:0] rd_err_limb,
    input [  `FRS_KS_STEP_W-1:0] rd_err_step,
    input [                 1:0] rd_err_resp,
    input                        wr_err_valid,
    input [                 1:0] wr_err_resp,
    input [  `FRS_KS_AREA_W-1:0] wr_err_area,
    input [  `FRS_KS_STEP_W-1:0] wr_err_step,
    input                        job_ended
);

  localparam TAG_W = `FRS_KS_TAG_W;
  localparam CYC_W = `FRS_KS_CYC_W;
  localparam DET_W = `FRS_KS_DET_W;

  wire cpl_fire = cpl_valid && cpl_ready;
  wire xcmd_fire = xcmd_valid && xcmd_ready;
  wire mcmd_fire = mcmd_valid && mcmd_ready;
  wire bcmd_fire = bcmd_valid && bcmd_ready;
  wire tb_fire = tb_valid && tb_ready;
  wire all_idle = setup_idle && xform_idle && mac_idle && bconv_idle && rd_idle && wr_idle;

  wire [7:0] cpl_status = cpl_entry[`FRS_KS_CE_STATUS];
  wire [TAG_W-1:0] cpl_tag = cpl_entry[`FRS_KS_CE_TAG];
  wire [DET_W-1:0] cpl_detail = cpl_entry[`FRS_KS_CE_DETAIL];
  wire [CYC_W-1:0] cpl_cycles = cpl_entry[`FRS_KS_CE_CYCLES];

  // the running job as seen from the ports
  logic job_open;
  logic started;
  logic setup_passed;
  logic [TAG_W-1:0] run_tag;
  logic [CYC_W-1:0] run_cycles;
  int xcmds;
  int mcmds;
  int bcmds;
  int tbs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      started      <= 1'b0;
      setup_passed <= 1'b0;
      run_tag      <= '0;
      run_cycles   <= '0;
      xcmds        <= 0;
      mcmds        <= 0;
      bcmds        <= 0;
      tbs          <= 0;
    end else begin
      if (job_pop) begin
        job_open   <= 1'b1;
        run_tag    <= head_tag;
        run_cycles <= CYC_W'(2);
      end else begin
        if (cpl_fire) job_open <= 1'b0;
        if (run_cycles != '1) run_cycles <= run_cycles + 1'b1;
      end
      if (job_start) begin
        started <= 1'b1;
        xcmds   <= 0;
        mcmds   <= 0;
        bcmds   <= 0;
        tbs     <= 0;
      end else begin
        if (cpl_fire) started <= 1'b0;
        xcmds <= xcmds + int'(xcmd_fire);
        mcmds <= mcmds + int'(mcmd_fire);
        bcmds <= bcmds + int'(bcmd_fire);
        tbs   <= tbs + int'(tb_fire);
      end
      if (started && setup_done && !setup_fail && !stop) begin
        setup_passed <= 1'b1;
      end else if (cpl_fire || job_start) begin
        setup_passed <= 1'b0;
      end
    end
  end

  // one completion for every job taken from the queue
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !job_open && job_valid)
  else $error("%m: job taken while another runs");

  a_cpl_job :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> job_open)
  else $error("%m: completion without a running job");

  // the cycle count runs on until the entry is written
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_tag
  ) && $stable(
      cpl_status
  ) && $stable(
      cpl_detail
  ))
  else $error("%m: completion entry dropped or changed before it was written");

  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running == (job_open || job_pop))
  else $error("%m: running differs from pop and completion");

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> cpl_tag == run_tag && cpl_cycles == run_cycles)
  else $error("%m: completion tag or cycle count differs from the running job");

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> cpl_status <= 8'(`FRS_KS_ST_ABORTED))
  else $error("%m: unknown status %0d", cpl_status);

  a_plain_detail :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && (cpl_status == 8'(`FRS_KS_ST_OK) || cpl_status == 8'(`FRS_KS_ST_BAD_JOB)
      || cpl_status == 8'(`FRS_KS_ST_ABORTED)) |-> cpl_detail == '0)
  else $error("%m: detail fields set for status %0d", cpl_status);

  // job start and the command streams
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start)
  else $error("%m: job_start longer than a cycle");

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> job_open && !started && !stop && all_idle)
  else $error("%m: job_start outside a fresh job or with a unit busy");

  a_table_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) tb_valid |-> started && !stop)
  else $error("%m: table command outside a started job");

  a_streams_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    xcmd_valid || mcmd_valid || bcmd_valid |-> setup_passed && !stop)
  else $error("%m: command before setup passed or while stopped");

  a_tb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    tb_valid && !tb_ready |=> stop || (tb_valid && $stable(
      tb_lid
  )))
  else $error("%m: table command dropped or changed before it was taken");

  a_xcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xcmd_valid && !xcmd_ready |=> stop || (xcmd_valid && $stable(
      xcmd
  )))
  else $error("%m: transform command dropped or changed before it was taken");

  a_mcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    mcmd_valid && !mcmd_ready |=> stop || (mcmd_valid && $stable(
      mcmd
  )))
  else $error("%m: accumulator command dropped or changed before it was taken");

  a_bcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    bcmd_valid && !bcmd_ready |=> stop || (bcmd_valid && $stable(
      bcmd
  )))
  else $error("%m: conversion command dropped or changed before it was taken");

  // the table stream names the limbs of the transform stream in the same order
  logic [`FRS_KS_LID_W-1:0] tb_model[$];
  logic [`FRS_KS_LID_W-1:0] xc_model[$];
  logic tb_bad;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      tb_model.delete();
      xc_model.delete();
      tb_bad <= 1'b0;
    end else begin
      if (tb_fire) tb_model.push_back(tb_lid);
      if (xcmd_fire) xc_model.push_back(xcmd[`FRS_KS_XC_LID]);
      tb_bad <= 1'b0;
      if (tb_model.size() > 0 && xc_model.size() > 0) begin
        tb_bad <= (tb_model[0] != xc_model[0]);
        void'(tb_model.pop_front());
        void'(xc_model.pop_front());
      end
    end
  end

  a_table_order :
  assert property (@(posedge clk) disable iff (!rst_n) !tb_bad)
  else $error("%m: table command and transform command of the same rank on different limbs");

  // stream lengths of a job that completes OK: (L + K)(dnum + 2) transforms, K dnum +
  // L(dnum + 2) accumulator commands, and dnum P, dnum - 1 or 0 Q and two ModDown conversions
  int l_int;
  int k_int;
  int d_int;

  assign l_int = int'(job_l);
  assign k_int = int'(job_k);
  assign d_int = int'(job_dnum);

  a_ok_streams :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_status == 8'(`FRS_KS_ST_OK) |-> xcmds == (l_int + k_int) * (d_int + 2)
      && tbs == xcmds && mcmds == k_int * d_int + l_int * (d_int + 2)
      && bcmds == d_int + ((d_int > 1) ? d_int : 0) + 2)
  else
    $error(
        "%m: OK after %0d transform, %0d table, %0d accumulator and %0d conversion commands",
        xcmds,
        tbs,
        mcmds,
        bcmds
    );

  a_ok_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_status == 8'(`FRS_KS_ST_OK) |-> setup_passed)
  else $error("%m: OK without a passed setup");

  a_bad_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_status == 8'(`FRS_KS_ST_BAD_JOB) |-> !started)
  else $error("%m: BAD_JOB after the job was started");

  // first error of the job, in the order R bus error or range, B bus error, PARAM, ABORT
  logic failed;
  logic [7:0] fail_status;
  logic [DET_W-1:0] fail_detail;
  int fail_age;

  wire live = job_open && !job_ended && !failed;
  wire rd_hit = live && rd_err_valid;
  wire wr_hit = live && wr_err_valid;
  wire param_hit = live && started && !setup_passed && setup_fail;
  wire abort_hit = abort_valid && ((job_pop && abort_tag == head_tag)
      || (live && abort_tag == run_tag));
  wire fail_now = rd_hit || wr_hit || param_hit || abort_hit;

  logic [DET_W-1:0] detail_now;

  always_comb begin
    detail_now = '0;
    if (rd_hit) begin
      detail_now[`FRS_KS_DET_STEP] = rd_err_step;
      detail_now[`FRS_KS_DET_AREA] = rd_err_area;
      if (rd_err_status == `FRS_KS_ST_INPUT_RANGE) begin
        detail_now[`FRS_KS_DET_LIMB] = rd_err_limb;
      end else begin
        detail_now[`FRS_KS_DET_RESP] = rd_err_resp;
      end
    end else if (wr_hit) begin
      detail_now[`FRS_KS_DET_STEP] = wr_err_step;
      detail_now[`FRS_KS_DET_AREA] = wr_err_area;
      detail_now[`FRS_KS_DET_CHAN] = 1'b1;
      detail_now[`FRS_KS_DET_RESP] = wr_err_resp;
    end else if (param_hit) begin
      detail_now[`FRS_KS_DET_LIMB]  = setup_fail_limb;
      detail_now[`FRS_KS_DET_CHECK] = setup_fail_check;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed      <= 1'b0;
      fail_status <= '0;
      fail_detail <= '0;
      fail_age    <= 0;
    end else begin
      if (fail_now) begin
        failed      <= 1'b1;
        fail_detail <= detail_now;
        if (rd_hit) fail_status <= 8'(rd_err_status);
        else if (wr_hit) fail_status <= 8'(`FRS_KS_ST_BUS_ERROR);
        else if (param_hit) fail_status <= 8'(`FRS_KS_ST_PARAM);
        else fail_status <= 8'(`FRS_KS_ST_ABORTED);
      end else if (cpl_fire) begin
        failed <= 1'b0;
      end
      fail_age <= (failed && !stop) ? fail_age + 1 : 0;
    end
  end

  a_fail_stop :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> stop == failed)
  else $error("%m: completion with stop %0b for a job that failed %0b", stop, failed);

  a_fail_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && failed |-> cpl_status == fail_status && cpl_detail == fail_detail)
  else
    $error(
        "%m: status %0d detail %h, expected the first error %0d detail %h",
        cpl_status,
        cpl_detail,
        fail_status,
        fail_detail
    );

  a_ok_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !failed |-> cpl_status == 8'(`FRS_KS_ST_OK)
      || cpl_status == 8'(`FRS_KS_ST_BAD_JOB))
  else $error("%m: status %0d without an error", cpl_status);

  a_fail_to_stop :
  assert property (@(posedge clk) disable iff (!rst_n) failed && job_open && !stop |-> fail_age < 2)
  else $error("%m: no stop in the cycle after the first error");

  // stop lasts until the completion is written, which needs every unit idle
  a_stop_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> job_open && failed)
  else $error("%m: stop outside a failed job");

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(stop) |-> $past(cpl_fire))
  else $error("%m: stop fell without the completion");

  a_stop_seen :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && stop |-> $past(stop))
  else $error("%m: completion in the first cycle of stop");

  a_cpl_drained :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && started |-> all_idle)
  else $error("%m: completion while a unit still works on the job");

  a_quiet_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |-> !tb_valid && !xcmd_valid && !mcmd_valid && !bcmd_valid)
  else $error("%m: command while stopped");

  // a drained stop ends within a few cycles
  int drained;

  always_ff @(posedge clk) begin
    if (!rst_n || !stop || !all_idle || cpl_valid) begin
      drained <= 0;
    end else begin
      drained <= drained + 1;
    end
  end

  a_stop_exit :
  assert property (@(posedge clk) disable iff (!rst_n) drained < 8)
  else $error("%m: no completion eight cycles into a drained stop");

  c_stop :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(stop));

  c_cpl_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready);

endmodule

bind frs_ks_seq frs_ks_seq_chk u_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_pop         (job_pop),
    .head_tag        (job_desc[`FRS_KS_JD_TAG]),
    .cpl_valid       (cpl_valid),
    .cpl_ready       (cpl_ready),
    .cpl_entry       (cpl_entry),
    .running         (running),
    .job_start       (job_start),
    .stop            (stop),
    .job_l           (job_l),
    .job_k           (job_k),
    .job_dnum        (job_dnum),
    .setup_done      (setup_done),
    .setup_fail      (setup_fail),
    .setup_fail_limb (setup_fail_limb),
    .setup_fail_check(setup_fail_check),
    .setup_idle      (setup_idle),
    .tb_valid        (tb_valid),
    .tb_ready        (tb_ready),
    .tb_lid          (tb_lid),
    .xcmd_valid      (xcmd_valid),
    .xcmd_ready      (xcmd_ready),
    .xcmd            (xcmd),
    .mcmd_valid      (mcmd_valid),
    .mcmd_ready      (mcmd_ready),
    .mcmd            (mcmd),
    .bcmd_valid      (bcmd_valid),
    .bcmd_ready      (bcmd_ready),
    .bcmd            (bcmd),
    .xform_idle      (xform_idle),
    .mac_idle        (mac_idle),
    .bconv_idle      (bconv_idle),
    .rd_idle         (rd_idle),
    .wr_idle         (wr_idle),
    .abort_valid     (abort_valid),
    .abort_tag       (abort_tag),
    .rd_err_valid    (rd_err_valid),
    .rd_err_status   (rd_err_status),
    .rd_err_area     (rd_err_area),
    .rd_err_limb     (rd_err_limb),
    .rd_err_step     (rd_err_step),
    .rd_err_resp     (rd_err_resp),
    .wr_err_valid    (wr_err_valid),
    .wr_err_resp     (wr_err_resp),
    .wr_err_area     (wr_err_area),
    .wr_err_step     (wr_err_step),
    .job_ended       (state_reg == ST_DONE)
);
