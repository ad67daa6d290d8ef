`include "frs_ks_defs.vh"

module frs_ks_setup_chk #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8
) (
    input                        clk,
    input                        rst_n,
    input                        job_start,
    input                        stop,
    input [  `FRS_KS_LOGN_W-1:0] job_log_n,
    input [  `FRS_KS_LCNT_W-1:0] job_kl,
    input [  `FRS_KS_KCNT_W-1:0] job_k,
    input [  `FRS_KS_AXI_AW-1:0] job_prm_addr,
    input                        setup_done,
    input                        setup_fail,
    input [  `FRS_KS_LIMB_W-1:0] setup_fail_limb,
    input [ `FRS_KS_CHECK_W-1:0] setup_fail_check,
    input                        prm_rd_valid,
    input                        prm_rd_ready,
    input [    `FRS_KS_RC_W-1:0] prm_rd_cmd,
    input                        prm_rdata_ready,
    input                        tb_valid,
    input                        tb_ready,
    input                        tw_wr_en,
    input                        tw_wr_buf,
    input                        tw_wr_hi,
    input [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    input                        tw_built,
    input                        tw_freed,
    input                        setup_idle,
    input                        halt,
    input                        ring_cur_valid,
    input                        ring_mul_valid,
    input                        ring_pos_ok,
    input [                 3:0] ring_inflight,
    input [                 3:0] table_inflight,
    input                        prep_busy,
    input                        prep_issue
);

  localparam int MONT_LAT = 12;

  // job state as seen on the ports
  logic        open;
  logic        built_seen;
  logic [ 1:0] cmds;
  logic [ 2:0] held;
  logic [15:0] built;
  logic [ 4:0] logn;
  logic [ 5:0] entries;
  logic [39:0] prm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open       <= 1'b0;
      built_seen <= 1'b0;
      cmds       <= '0;
      held       <= '0;
      built      <= '0;
    end else if (job_start) begin
      open       <= 1'b1;
      built_seen <= 1'b0;
      cmds       <= '0;
      held       <= '0;
      built      <= '0;
      logn       <= job_log_n;
      entries    <= {1'b0, job_kl} + {2'b00, job_k};
      prm        <= job_prm_addr;
    end else begin
      if (setup_done || setup_fail || stop) begin
        open <= 1'b0;
      end
      if (tw_built) begin
        built_seen <= 1'b1;
      end
      if (prm_rd_valid && prm_rd_ready) begin
        cmds <= cmds + 2'd1;
      end
      if (stop) begin
        held  <= '0;
        built <= '0;
      end else begin
        held  <= held + {2'b00, tw_built} - {2'b00, tw_freed};
        built <= built + {15'd0, tw_built};
      end
    end
  end

  // job start and result
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> setup_idle && !stop)
  else $error("%m: job_start while setup is busy or stopped");

  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> (ring_inflight == 4'd0) && (table_inflight == 4'd0) && !prep_busy && !prep_issue)
  else $error("%m: products of an earlier job in flight at job_start");

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n) setup_done || setup_fail |-> open)
  else $error("%m: setup result outside a job or a second result");

  a_result_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(setup_done && setup_fail))
  else $error("%m: setup_done and setup_fail together");

  a_done_table :
  assert property (@(posedge clk) disable iff (!rst_n) setup_done |-> built_seen)
  else $error("%m: setup_done before the first table");

  a_fail_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_fail |-> (setup_fail_check >= `FRS_KS_CHK_Q_RANGE) && ({5'd0, entries} > setup_fail_limb))
  else $error("%m: failure at entry %0d check %0d", setup_fail_limb, setup_fail_check);

  // parameter reads
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    prm_rd_valid && !prm_rd_ready |=> prm_rd_valid && $stable(
      prm_rd_cmd
  ))
  else $error("%m: parameter command dropped or changed while held");

  a_rd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    prm_rd_valid |-> (prm_rd_cmd[`FRS_KS_RC_Q] == '0)
        && (prm_rd_cmd[`FRS_KS_RC_AREA] == `FRS_KS_AREA_PARAM)
        && (prm_rd_cmd[`FRS_KS_RC_STEP] == `FRS_KS_STEP_SETUP) && !prm_rd_cmd[`FRS_KS_RC_WM_EN]
        && (prm_rd_cmd[4:0] == 5'd0) && (prm_rd_cmd[`FRS_KS_RC_BEATS] != '0)
        && (prm_rd_cmd[`FRS_KS_RC_ADDR] >= prm)
        && (prm_rd_cmd[`FRS_KS_RC_ADDR] + {prm_rd_cmd[`FRS_KS_RC_BEATS], 5'd0}
            <= prm + {entries, 4'd0} + 40'd16))
  else $error("%m: parameter command %h", prm_rd_cmd);

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) prm_rd_valid |-> (cmds != 2'd2))
  else $error("%m: a third parameter command");

  a_rd_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !prm_rd_valid)
  else $error("%m: parameter command under stop");

  a_rdata_ready :
  assert property (@(posedge clk) disable iff (!rst_n) prm_rdata_ready)
  else $error("%m: parameter beats held back");

  // tables
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 3'd2)
  else $error("%m: %0d tables built and not freed", held);

  a_freed_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop || job_start)
    tw_freed |-> (held != 3'd0) || tw_built)
  else $error("%m: tw_freed without a table held");

  a_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) tb_valid && tb_ready |-> !stop && !job_start)
  else $error("%m: table command taken under stop or at job_start");

  a_write_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || stop) tw_wr_en |-> tw_wr_buf == built[0])
  else $error("%m: table %0d written into buffer %0d", built, tw_wr_buf);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tw_wr_en && tw_wr_hi |-> {1'b0, tw_wr_idx} < (10'd1 << (logn - 5'd8)))
  else $error("%m: hi table index %0d at log N %0d", tw_wr_idx, logn);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stop && $past(
      stop
  ) |-> !tw_wr_en && !tw_built && !setup_done && !setup_fail)
  else $error("%m: table or result under stop");

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stop) |-> ##[1:MONT_LAT+1] setup_idle)
  else $error("%m: setup not idle soon after stop");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) setup_idle |-> !prm_rd_valid && !tw_wr_en)
  else $error("%m: activity while idle");

  // every valid ring position has exactly one product in flight, returning in its own slot
  a_ring_return :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
    ring_cur_valid |-> ring_mul_valid && ring_pos_ok)
  else $error("%m: ring position without its product");

  a_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ring_mul_valid |-> ring_pos_ok)
  else $error("%m: product returned to another position");

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_inflight <= MONT_LAT + 1) && (table_inflight <= MONT_LAT + 1))
  else $error("%m: %0d and %0d products in flight", ring_inflight, table_inflight);

endmodule

bind frs_ks_setup frs_ks_setup_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .L_MAX    (L_MAX),
    .K_MAX    (K_MAX)
) u_setup_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_start),
    .stop            (stop),
    .job_log_n       (job_log_n),
    .job_kl          (job_kl),
    .job_k           (job_k),
    .job_prm_addr    (job_prm_addr),
    .setup_done      (setup_done),
    .setup_fail      (setup_fail),
    .setup_fail_limb (setup_fail_limb),
    .setup_fail_check(setup_fail_check),
    .prm_rd_valid    (prm_rd_valid),
    .prm_rd_ready    (prm_rd_ready),
    .prm_rd_cmd      (prm_rd_cmd),
    .prm_rdata_ready (prm_rdata_ready),
    .tb_valid        (tb_valid),
    .tb_ready        (tb_ready),
    .tw_wr_en        (tw_wr_en),
    .tw_wr_buf       (tw_wr_buf),
    .tw_wr_hi        (tw_wr_hi),
    .tw_wr_idx       (tw_wr_idx),
    .tw_built        (tw_built),
    .tw_freed        (tw_freed),
    .setup_idle      (setup_idle),
    .halt            (halt),
    .ring_cur_valid  (u_ring.cur_valid),
    .ring_mul_valid  (u_ring.mul_valid),
    .ring_pos_ok     (u_ring.mul_pos == u_ring.pos_reg),
    .ring_inflight   (u_ring.inflight_reg),
    .table_inflight  (u_table.inflight_reg),
    .prep_busy       (u_prep.nt_busy_reg),
    .prep_issue      (u_prep.nt_issue_reg)
);
