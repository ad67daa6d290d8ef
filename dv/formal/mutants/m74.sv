`include "frs_ks_defs.vh"

module m74_miter #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8
) (
    input clk,
    input rst_n,
    input job_valid,
    input [`FRS_KS_JD_W-1:0] job_desc,
    input abort_valid,
    input [`FRS_KS_TAG_W-1:0] abort_tag,
    input cpl_ready,
    input setup_done,
    input setup_fail,
    input [`FRS_KS_LIMB_W-1:0] setup_fail_limb,
    input [`FRS_KS_CHECK_W-1:0] setup_fail_check,
    input setup_idle,
    input tb_ready,
    input xcmd_ready,
    input mcmd_ready,
    input bcmd_ready,
    input xform_idle,
    input mac_idle,
    input bconv_idle,
    input rd_idle,
    input wr_idle,
    input rd_err_valid,
    input [`FRS_KS_STATUS_W-1:0] rd_err_status,
    input [`FRS_KS_AREA_W-1:0] rd_err_area,
    input [`FRS_KS_LIMB_W-1:0] rd_err_limb,
    input [`FRS_KS_STEP_W-1:0] rd_err_step,
    input [1:0] rd_err_resp,
    input wr_err_valid,
    input [1:0] wr_err_resp,
    input [`FRS_KS_AREA_W-1:0] wr_err_area,
    input [`FRS_KS_STEP_W-1:0] wr_err_step
);

  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [3:0] V_FIELDS = 4'd0;
  localparam [3:0] V_CMP = 4'd6;
  localparam [3:0] V_HOLD = 4'd8;
  localparam [2:0] BW_IDLE = 3'd0;

  wire gold_job_pop;
  wire gold_cpl_valid;
  wire [`FRS_KS_CE_W-1:0] gold_cpl_entry;
  wire gold_running;
  wire [`FRS_KS_STEP_W-1:0] gold_job_step;
  wire gold_job_start;
  wire gold_stop;
  wire [`FRS_KS_LOGN_W-1:0] gold_job_log_n;
  wire [`FRS_KS_LCNT_W-1:0] gold_job_l;
  wire [`FRS_KS_LCNT_W-1:0] gold_job_kl;
  wire [`FRS_KS_KCNT_W-1:0] gold_job_k;
  wire [`FRS_KS_KCNT_W-1:0] gold_job_alpha;
  wire [`FRS_KS_LCNT_W-1:0] gold_job_dnum;
  wire [`FRS_KS_AXI_AW-1:0] gold_job_prm_addr;
  wire gold_tb_valid;
  wire [`FRS_KS_LID_W-1:0] gold_tb_lid;
  wire gold_xcmd_valid;
  wire [`FRS_KS_XC_W-1:0] gold_xcmd;
  wire gold_mcmd_valid;
  wire [`FRS_KS_MC_W-1:0] gold_mcmd;
  wire gold_bcmd_valid;
  wire [`FRS_KS_BC_W-1:0] gold_bcmd;

  wire gate_job_pop;
  wire gate_cpl_valid;
  wire [`FRS_KS_CE_W-1:0] gate_cpl_entry;
  wire gate_running;
  wire [`FRS_KS_STEP_W-1:0] gate_job_step;
  wire gate_job_start;
  wire gate_stop;
  wire [`FRS_KS_LOGN_W-1:0] gate_job_log_n;
  wire [`FRS_KS_LCNT_W-1:0] gate_job_l;
  wire [`FRS_KS_LCNT_W-1:0] gate_job_kl;
  wire [`FRS_KS_KCNT_W-1:0] gate_job_k;
  wire [`FRS_KS_KCNT_W-1:0] gate_job_alpha;
  wire [`FRS_KS_LCNT_W-1:0] gate_job_dnum;
  wire [`FRS_KS_AXI_AW-1:0] gate_job_prm_addr;
  wire gate_tb_valid;
  wire [`FRS_KS_LID_W-1:0] gate_tb_lid;
  wire gate_xcmd_valid;
  wire [`FRS_KS_XC_W-1:0] gate_xcmd;
  wire gate_mcmd_valid;
  wire [`FRS_KS_MC_W-1:0] gate_mcmd;
  wire gate_bcmd_valid;
  wire [`FRS_KS_BC_W-1:0] gate_bcmd;

  frs_ks_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_desc(job_desc),
      .job_pop(gold_job_pop),
      .abort_valid(abort_valid),
      .abort_tag(abort_tag),
      .cpl_valid(gold_cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_entry(gold_cpl_entry),
      .running(gold_running),
      .job_step(gold_job_step),
      .job_start(gold_job_start),
      .stop(gold_stop),
      .job_log_n(gold_job_log_n),
      .job_l(gold_job_l),
      .job_kl(gold_job_kl),
      .job_k(gold_job_k),
      .job_alpha(gold_job_alpha),
      .job_dnum(gold_job_dnum),
      .job_prm_addr(gold_job_prm_addr),
      .setup_done(setup_done),
      .setup_fail(setup_fail),
      .setup_fail_limb(setup_fail_limb),
      .setup_fail_check(setup_fail_check),
      .setup_idle(setup_idle),
      .tb_valid(gold_tb_valid),
      .tb_ready(tb_ready),
      .tb_lid(gold_tb_lid),
      .xcmd_valid(gold_xcmd_valid),
      .xcmd_ready(xcmd_ready),
      .xcmd(gold_xcmd),
      .mcmd_valid(gold_mcmd_valid),
      .mcmd_ready(mcmd_ready),
      .mcmd(gold_mcmd),
      .bcmd_valid(gold_bcmd_valid),
      .bcmd_ready(bcmd_ready),
      .bcmd(gold_bcmd),
      .xform_idle(xform_idle),
      .mac_idle(mac_idle),
      .bconv_idle(bconv_idle),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .rd_err_valid(rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_area(rd_err_area),
      .rd_err_limb(rd_err_limb),
      .rd_err_step(rd_err_step),
      .rd_err_resp(rd_err_resp),
      .wr_err_valid(wr_err_valid),
      .wr_err_resp(wr_err_resp),
      .wr_err_area(wr_err_area),
      .wr_err_step(wr_err_step)
  );

  frs_ks_seq_mutant #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_desc(job_desc),
      .job_pop(gate_job_pop),
      .abort_valid(abort_valid),
      .abort_tag(abort_tag),
      .cpl_valid(gate_cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_entry(gate_cpl_entry),
      .running(gate_running),
      .job_step(gate_job_step),
      .job_start(gate_job_start),
      .stop(gate_stop),
      .job_log_n(gate_job_log_n),
      .job_l(gate_job_l),
      .job_kl(gate_job_kl),
      .job_k(gate_job_k),
      .job_alpha(gate_job_alpha),
      .job_dnum(gate_job_dnum),
      .job_prm_addr(gate_job_prm_addr),
      .setup_done(setup_done),
      .setup_fail(setup_fail),
      .setup_fail_limb(setup_fail_limb),
      .setup_fail_check(setup_fail_check),
      .setup_idle(setup_idle),
      .tb_valid(gate_tb_valid),
      .tb_ready(tb_ready),
      .tb_lid(gate_tb_lid),
      .xcmd_valid(gate_xcmd_valid),
      .xcmd_ready(xcmd_ready),
      .xcmd(gate_xcmd),
      .mcmd_valid(gate_mcmd_valid),
      .mcmd_ready(mcmd_ready),
      .mcmd(gate_mcmd),
      .bcmd_valid(gate_bcmd_valid),
      .bcmd_ready(bcmd_ready),
      .bcmd(gate_bcmd),
      .xform_idle(xform_idle),
      .mac_idle(mac_idle),
      .bconv_idle(bconv_idle),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .rd_err_valid(rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_area(rd_err_area),
      .rd_err_limb(rd_err_limb),
      .rd_err_step(rd_err_step),
      .rd_err_resp(rd_err_resp),
      .wr_err_valid(wr_err_valid),
      .wr_err_resp(wr_err_resp),
      .wr_err_area(wr_err_area),
      .wr_err_step(wr_err_step)
  );

  // reset in the first cycle
  reg started = 1'b0;
  reg parted = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (u_gold.u_check.md_reg != u_gate.u_check.md_reg) begin
      parted <= 1'b1;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // outputs, payloads included, in every cycle
  always @(*) begin
    a_out_job_pop: assert (gold_job_pop == gate_job_pop);
    a_out_cpl_valid: assert (gold_cpl_valid == gate_cpl_valid);
    a_out_cpl_entry: assert (gold_cpl_entry == gate_cpl_entry);
    a_out_running: assert (gold_running == gate_running);
    a_out_job_step: assert (gold_job_step == gate_job_step);
    a_out_job_start: assert (gold_job_start == gate_job_start);
    a_out_stop: assert (gold_stop == gate_stop);
    a_out_job_log_n: assert (gold_job_log_n == gate_job_log_n);
    a_out_job_l: assert (gold_job_l == gate_job_l);
    a_out_job_kl: assert (gold_job_kl == gate_job_kl);
    a_out_job_k: assert (gold_job_k == gate_job_k);
    a_out_job_alpha: assert (gold_job_alpha == gate_job_alpha);
    a_out_job_dnum: assert (gold_job_dnum == gate_job_dnum);
    a_out_job_prm_addr: assert (gold_job_prm_addr == gate_job_prm_addr);
    a_out_tb_valid: assert (gold_tb_valid == gate_tb_valid);
    a_out_tb_lid: assert (gold_tb_lid == gate_tb_lid);
    a_out_xcmd_valid: assert (gold_xcmd_valid == gate_xcmd_valid);
    a_out_xcmd: assert (gold_xcmd == gate_xcmd);
    a_out_mcmd_valid: assert (gold_mcmd_valid == gate_mcmd_valid);
    a_out_mcmd: assert (gold_mcmd == gate_mcmd);
    a_out_bcmd_valid: assert (gold_bcmd_valid == gate_bcmd_valid);
    a_out_bcmd: assert (gold_bcmd == gate_bcmd);
  end

  // the last cycle in which validation ran ended it
  reg held_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
    end else if (u_gold.state_reg == ST_CHECK) begin
      held_reg <= (u_gold.u_check.step_reg == V_HOLD);
    end
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  // md_reg is loaded from the products in V_END_LO, which the mutant skips, and the products
  // change only in V_SIZE, so both copies hold their sum from V_CMP until the next validation.
  // Only the conversion stream reads geo_md, and it runs only after a validation has ended.
  wire streams = (u_gold.state_reg == ST_SETUP) || (u_gold.state_reg == ST_RUN);
  wire bconv_live = (u_gold.u_bgen.phase_reg != BW_IDLE);

  always @(*) begin
`define FREE_u_check_md_reg
`include "state_frs_ks_seq.svh"
    if (u_gold.u_check.step_reg >= V_CMP || held_reg) begin
      h_md_sum: assert (u_gold.u_check.md_reg == u_gold.u_check.md_full);
      h_md_equal: assert (u_gold.u_check.md_reg == u_gate.u_check.md_reg);
    end
    if (held_reg) begin
      h_held_step: assert ((u_gold.u_check.step_reg == V_HOLD)
          || (u_gold.u_check.step_reg == V_FIELDS));
    end
    if (streams) begin
      h_streams_held: assert (held_reg);
    end
    if (bconv_live) begin
      h_bconv_held: assert (held_reg && (u_gold.state_reg != ST_CHECK));
    end
    h_step_range: assert (u_gold.u_check.step_reg <= V_HOLD);
  end

  // stage registers of the command streams, which the generated list leaves out
  always @(*) begin
    h_xgen_dir: assert (u_gold.u_xgen.s1_dir == u_gate.u_xgen.s1_dir);
    h_xgen_scale: assert (u_gold.u_xgen.s1_scale == u_gate.u_xgen.s1_scale);
    h_xgen_ld_acc: assert (u_gold.u_xgen.s1_ld_acc == u_gate.u_xgen.s1_ld_acc);
    h_xgen_ul_mac: assert (u_gold.u_xgen.s1_ul_mac == u_gate.u_xgen.s1_ul_mac);
    h_xgen_lid: assert (u_gold.u_xgen.s1_lid == u_gate.u_xgen.s1_lid);
    h_xgen_step: assert (u_gold.u_xgen.s1_step == u_gate.u_xgen.s1_step);
    h_xgen_ld_input: assert (u_gold.u_xgen.s1_ld_input == u_gate.u_xgen.s1_ld_input);
    h_xgen_ld_limb: assert (u_gold.u_xgen.s1_ld_limb == u_gate.u_xgen.s1_ld_limb);
    h_xgen_wm_en: assert (u_gold.u_xgen.s1_wm_en == u_gate.u_xgen.s1_wm_en);
    h_xgen_wm_limbs: assert (u_gold.u_xgen.s1_wm_limbs == u_gate.u_xgen.s1_wm_limbs);
    h_xgen_ul_limb: assert (u_gold.u_xgen.s1_ul_limb == u_gate.u_xgen.s1_ul_limb);
    h_mgen_op: assert (u_gold.u_mgen.s1_op == u_gate.u_mgen.s1_op);
    h_mgen_src: assert (u_gold.u_mgen.s1_src == u_gate.u_mgen.s1_src);
    h_mgen_first: assert (u_gold.u_mgen.s1_first == u_gate.u_mgen.s1_first);
    h_mgen_last: assert (u_gold.u_mgen.s1_last == u_gate.u_mgen.s1_last);
    h_mgen_kind: assert (u_gold.u_mgen.s1_kind == u_gate.u_mgen.s1_kind);
    h_mgen_part: assert (u_gold.u_mgen.s1_part == u_gate.u_mgen.s1_part);
    h_mgen_lid: assert (u_gold.u_mgen.s1_lid == u_gate.u_mgen.s1_lid);
    h_mgen_step: assert (u_gold.u_mgen.s1_step == u_gate.u_mgen.s1_step);
    h_mgen_key0: assert (u_gold.u_mgen.s1_key0 == u_gate.u_mgen.s1_key0);
    h_mgen_key1: assert (u_gold.u_mgen.s1_key1 == u_gate.u_mgen.s1_key1);
    h_mgen_addr_input: assert (u_gold.u_mgen.s1_addr_input == u_gate.u_mgen.s1_addr_input);
    h_mgen_limb: assert (u_gold.u_mgen.s1_limb == u_gate.u_mgen.s1_limb);
    h_bgen_s: assert (u_gold.u_bgen.s1_s == u_gate.u_bgen.s1_s);
    h_bgen_t: assert (u_gold.u_bgen.s1_t == u_gate.u_bgen.s1_t);
    h_bgen_src_lid: assert (u_gold.u_bgen.s1_src_lid == u_gate.u_bgen.s1_src_lid);
    h_bgen_tgt_lid: assert (u_gold.u_bgen.s1_tgt_lid == u_gate.u_bgen.s1_tgt_lid);
    h_bgen_skip_at: assert (u_gold.u_bgen.s1_skip_at == u_gate.u_bgen.s1_skip_at);
    h_bgen_skip_len: assert (u_gold.u_bgen.s1_skip_len == u_gate.u_bgen.s1_skip_len);
    h_bgen_src_limb: assert (u_gold.u_bgen.s1_src_limb == u_gate.u_bgen.s1_src_limb);
    h_bgen_tgt_limb: assert (u_gold.u_bgen.s1_tgt_limb == u_gate.u_bgen.s1_tgt_limb);
    h_bgen_mat: assert (u_gold.u_bgen.s1_mat == u_gate.u_bgen.s1_mat);
    h_bgen_wm_limbs: assert (u_gold.u_bgen.s1_wm_limbs == u_gate.u_bgen.s1_wm_limbs);
    h_bgen_step: assert (u_gold.u_bgen.s1_step == u_gate.u_bgen.s1_step);
  end

`endif

  // the copies part, and a later job still sends its conversion commands
  always @(*) begin
    c_parted: cover (u_gold.u_check.md_reg != u_gate.u_check.md_reg);
    c_bcmd_after_parted: cover (parted && gold_bcmd_valid && bcmd_ready);
  end

endmodule
