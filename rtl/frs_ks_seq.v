`include "frs_ks_defs.vh"

module frs_ks_seq #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8
) (
    input                         clk,
    input                         rst_n,
    input                         job_valid,
    input  [    `FRS_KS_JD_W-1:0] job_desc,
    output                        job_pop,
    input                         abort_valid,
    input  [   `FRS_KS_TAG_W-1:0] abort_tag,
    output                        cpl_valid,
    input                         cpl_ready,
    output [    `FRS_KS_CE_W-1:0] cpl_entry,
    output                        running,
    output [  `FRS_KS_STEP_W-1:0] job_step,
    output                        job_start,
    output                        stop,
    output [  `FRS_KS_LOGN_W-1:0] job_log_n,
    output [  `FRS_KS_LCNT_W-1:0] job_l,
    output [  `FRS_KS_LCNT_W-1:0] job_kl,
    output [  `FRS_KS_KCNT_W-1:0] job_k,
    output [  `FRS_KS_KCNT_W-1:0] job_alpha,
    output [  `FRS_KS_LCNT_W-1:0] job_dnum,
    output [  `FRS_KS_AXI_AW-1:0] job_prm_addr,
    input                         setup_done,
    input                         setup_fail,
    input  [  `FRS_KS_LIMB_W-1:0] setup_fail_limb,
    input  [ `FRS_KS_CHECK_W-1:0] setup_fail_check,
    input                         setup_idle,
    output                        tb_valid,
    input                         tb_ready,
    output [   `FRS_KS_LID_W-1:0] tb_lid,
    output                        xcmd_valid,
    input                         xcmd_ready,
    output [    `FRS_KS_XC_W-1:0] xcmd,
    output                        mcmd_valid,
    input                         mcmd_ready,
    output [    `FRS_KS_MC_W-1:0] mcmd,
    output                        bcmd_valid,
    input                         bcmd_ready,
    output [    `FRS_KS_BC_W-1:0] bcmd,
    input                         xform_idle,
    input                         mac_idle,
    input                         bconv_idle,
    input                         rd_idle,
    input                         wr_idle,
    input                         rd_err_valid,
    input  [`FRS_KS_STATUS_W-1:0] rd_err_status,
    input  [  `FRS_KS_AREA_W-1:0] rd_err_area,
    input  [  `FRS_KS_LIMB_W-1:0] rd_err_limb,
    input  [  `FRS_KS_STEP_W-1:0] rd_err_step,
    input  [                 1:0] rd_err_resp,
    input                         wr_err_valid,
    input  [                 1:0] wr_err_resp,
    input  [  `FRS_KS_AREA_W-1:0] wr_err_area,
    input  [  `FRS_KS_STEP_W-1:0] wr_err_step
);

  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam PAGE_LSB = 12;
  localparam PAGE_W = ADDR_W - PAGE_LSB;
  localparam TAG_W = `FRS_KS_TAG_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam SUM_W = LCNT_W + 2;
  localparam LID_W = `FRS_KS_LID_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STATUS_W = `FRS_KS_STATUS_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam CHECK_W = `FRS_KS_CHECK_W;
  localparam AREA_W = `FRS_KS_AREA_W;
  localparam CYC_W = `FRS_KS_CYC_W;
  localparam DET_W = `FRS_KS_DET_W;

  localparam [CYC_W-1:0] CYC_SAT = {CYC_W{1'b1}};

  // the pop cycle is counted, so the count is 2 one cycle later
  localparam [CYC_W-1:0] CYC_FIRST = 2;

  // cycles every unit must stay idle before the job may end
  localparam IDLE_HOLD = 4;
  localparam [2:0] IDLE_LAST = IDLE_HOLD - 1;

  // job states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_STOP = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // running job
  reg [TAG_W-1:0] tag_reg;
  reg [LOGN_W-1:0] log_n_reg;
  reg [LCNT_W-1:0] l_reg;
  reg [LCNT_W-1:0] kl_reg;
  reg [KCNT_W-1:0] k_reg;
  reg [KCNT_W-1:0] alpha_reg;
  reg [ADDR_W-1:0] in_reg;
  reg [ADDR_W-1:0] key_reg;
  reg [ADDR_W-1:0] prm_reg;
  reg [ADDR_W-1:0] scr_reg;
  reg [ADDR_W-1:0] out_reg;
  reg [CYC_W-1:0] cycles_reg;
  reg job_start_reg;
  reg streams_start_reg;
  reg [STEP_W-1:0] step_reg;
  reg [2:0] idle_count_reg;

  // outcome
  reg err_reg;
  reg [STATUS_W-1:0] status_reg;
  reg [LIMB_W-1:0] out_limb_reg;
  reg [STEP_W-1:0] out_step_reg;
  reg [CHECK_W-1:0] out_check_reg;
  reg [AREA_W-1:0] out_area_reg;
  reg out_chan_reg;
  reg [1:0] out_resp_reg;

  wire [TAG_W-1:0] head_tag = job_desc[`FRS_KS_JD_TAG];

  // JOB_CFG keeps zeros between its fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FRS_KS_AXIL_DW-1:0] head_cfg = job_desc[`FRS_KS_JD_CFG];
  /* verilator lint_on UNUSEDSIGNAL */

  wire start = (state_reg == ST_IDLE) && job_valid;
  wire check_on = (state_reg == ST_CHECK);
  wire live = (state_reg == ST_CHECK) || (state_reg == ST_SETUP) || (state_reg == ST_RUN);

  assign job_pop = start;
  assign running = (state_reg != ST_IDLE) || start;

  // validation and job geometry
  wire check_done;
  wire check_bad;
  wire [LCNT_W-1:0] geo_dnum;
  wire [SUM_W-1:0] geo_m;
  wire [KCNT_W-1:0] geo_cnt_last;
  wire [MAT_W-1:0] geo_am;
  wire [MAT_W-1:0] geo_md;
  wire [MAT_W-1:0] geo_dk;
  wire [MAT_W-1:0] geo_wbase;
  wire [MAT_W-1:0] geo_zbase;

  frs_ks_seq_check #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (check_on),
      .job_log_n   (log_n_reg),
      .job_l       (l_reg),
      .job_kl      (kl_reg),
      .job_k       (k_reg),
      .job_alpha   (alpha_reg),
      .job_in_addr (in_reg),
      .job_key_addr(key_reg),
      .job_prm_addr(prm_reg),
      .job_scr_addr(scr_reg),
      .job_out_addr(out_reg),
      .done        (check_done),
      .bad         (check_bad),
      .geo_dnum    (geo_dnum),
      .geo_m       (geo_m),
      .geo_cnt_last(geo_cnt_last),
      .geo_am      (geo_am),
      .geo_md      (geo_md),
      .geo_dk      (geo_dk),
      .geo_wbase   (geo_wbase),
      .geo_zbase   (geo_zbase)
  );

  // first error or abort of the job, in reporting order
  wire err_open = live && !err_reg;
  wire rd_err_hit = err_open && rd_err_valid;
  wire wr_err_hit = err_open && wr_err_valid;
  wire param_hit = err_open && (state_reg == ST_SETUP) && setup_fail;
  wire abort_hit = abort_valid && (start ? (abort_tag == head_tag)
      : (err_open && (abort_tag == tag_reg)));
  wire err_now = rd_err_hit || wr_err_hit || param_hit || abort_hit;

  // command streams
  wire streams_on = ((state_reg == ST_SETUP) || (state_reg == ST_RUN)) && !err_now;
  wire setup_ok = (state_reg == ST_SETUP) && setup_done && !setup_fail;
  wire tb_done;
  wire xgen_done;
  wire mgen_done;
  wire bgen_done;
  wire streams_done = tb_done && xgen_done && mgen_done && bgen_done;
  wire all_idle = setup_idle && xform_idle && mac_idle && bconv_idle && rd_idle && wr_idle;
  wire idle_now = (state_reg == ST_STOP) || ((state_reg == ST_RUN) && streams_done);
  wire idle_held = idle_now && all_idle && (idle_count_reg == IDLE_LAST);

  // job sequence
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = abort_hit ? ST_STOP : ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (err_now) begin
          state_next = ST_STOP;
        end else if (check_done) begin
          state_next = check_bad ? ST_DONE : ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (err_now) begin
          state_next = ST_STOP;
        end else if (setup_done) begin
          state_next = ST_RUN;
        end
      end
      ST_RUN: begin
        if (err_now) begin
          state_next = ST_STOP;
        end else if (idle_held) begin
          state_next = ST_DONE;
        end
      end
      ST_STOP: begin
        if (idle_held) begin
          state_next = ST_DONE;
        end
      end
      ST_DONE: begin
        if (cpl_ready) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      idle_count_reg    <= 3'd0;
      job_start_reg     <= 1'b0;
      streams_start_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      job_start_reg     <= (state_reg == ST_CHECK) && (state_next == ST_SETUP);
      streams_start_reg <= setup_ok && !err_now;
      if ((state_next != state_reg) || !idle_now || !all_idle) begin
        idle_count_reg <= 3'd0;
      end else if (idle_count_reg != IDLE_LAST) begin
        idle_count_reg <= idle_count_reg + 1'b1;
      end
    end
  end

  // descriptor and cycle count
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg    <= {TAG_W{1'b0}};
      log_n_reg  <= {LOGN_W{1'b0}};
      l_reg      <= {LCNT_W{1'b0}};
      kl_reg     <= {LCNT_W{1'b0}};
      k_reg      <= {KCNT_W{1'b0}};
      alpha_reg  <= {KCNT_W{1'b0}};
      in_reg     <= {ADDR_W{1'b0}};
      key_reg    <= {ADDR_W{1'b0}};
      prm_reg    <= {ADDR_W{1'b0}};
      scr_reg    <= {ADDR_W{1'b0}};
      out_reg    <= {ADDR_W{1'b0}};
      cycles_reg <= {CYC_W{1'b0}};
    end else begin
      if (start) begin
        tag_reg    <= head_tag;
        log_n_reg  <= head_cfg[`FRS_KS_CFG_LOGN];
        l_reg      <= head_cfg[`FRS_KS_CFG_L];
        kl_reg     <= head_cfg[`FRS_KS_CFG_KL];
        k_reg      <= head_cfg[`FRS_KS_CFG_K];
        alpha_reg  <= head_cfg[`FRS_KS_CFG_ALPHA];
        in_reg     <= job_desc[`FRS_KS_JD_IN];
        key_reg    <= job_desc[`FRS_KS_JD_KEY];
        prm_reg    <= job_desc[`FRS_KS_JD_PRM];
        scr_reg    <= job_desc[`FRS_KS_JD_SCR];
        out_reg    <= job_desc[`FRS_KS_JD_OUT];
        cycles_reg <= CYC_FIRST;
      end else if (running && (cycles_reg != CYC_SAT)) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
    end
  end

  // step of the latest transform command taken
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= `FRS_KS_STEP_SETUP;
    end else if (start) begin
      step_reg <= `FRS_KS_STEP_SETUP;
    end else if (xcmd_valid && xcmd_ready) begin
      step_reg <= xcmd[`FRS_KS_XC_STEP];
    end
  end

  // outcome of the job
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg       <= 1'b0;
      status_reg    <= `FRS_KS_ST_OK;
      out_limb_reg  <= {LIMB_W{1'b0}};
      out_step_reg  <= {STEP_W{1'b0}};
      out_check_reg <= `FRS_KS_CHK_NONE;
      out_area_reg  <= {AREA_W{1'b0}};
      out_chan_reg  <= 1'b0;
      out_resp_reg  <= 2'd0;
    end else begin
      if (start) begin
        err_reg       <= 1'b0;
        status_reg    <= `FRS_KS_ST_OK;
        out_limb_reg  <= {LIMB_W{1'b0}};
        out_step_reg  <= {STEP_W{1'b0}};
        out_check_reg <= `FRS_KS_CHK_NONE;
        out_area_reg  <= {AREA_W{1'b0}};
        out_chan_reg  <= 1'b0;
        out_resp_reg  <= 2'd0;
      end
      if (err_now) begin
        err_reg <= 1'b1;
        if (rd_err_hit) begin
          status_reg   <= rd_err_status;
          out_step_reg <= rd_err_step;
          out_area_reg <= rd_err_area;
          if (rd_err_status == `FRS_KS_ST_INPUT_RANGE) begin
            out_limb_reg <= rd_err_limb;
          end else begin
            out_resp_reg <= rd_err_resp;
          end
        end else if (wr_err_hit) begin
          status_reg   <= `FRS_KS_ST_BUS_ERROR;
          out_step_reg <= wr_err_step;
          out_area_reg <= wr_err_area;
          out_chan_reg <= 1'b1;
          out_resp_reg <= wr_err_resp;
        end else if (param_hit) begin
          status_reg    <= `FRS_KS_ST_PARAM;
          out_limb_reg  <= setup_fail_limb;
          out_check_reg <= setup_fail_check;
        end else begin
          status_reg <= `FRS_KS_ST_ABORTED;
        end
      end else if ((state_reg == ST_CHECK) && check_done && check_bad) begin
        status_reg <= `FRS_KS_ST_BAD_JOB;
      end
    end
  end

  // completion entry
  reg [DET_W-1:0] detail;

  always @* begin
    detail = {DET_W{1'b0}};
    detail[`FRS_KS_DET_LIMB] = out_limb_reg;
    detail[`FRS_KS_DET_STEP] = out_step_reg;
    detail[`FRS_KS_DET_CHECK] = out_check_reg;
    detail[`FRS_KS_DET_AREA] = out_area_reg;
    detail[`FRS_KS_DET_CHAN] = out_chan_reg;
    detail[`FRS_KS_DET_RESP] = out_resp_reg;
  end

  assign cpl_valid = (state_reg == ST_DONE);
  assign cpl_entry[`FRS_KS_CE_TAG] = tag_reg;
  assign cpl_entry[`FRS_KS_CE_STATUS] = {{(8 - STATUS_W) {1'b0}}, status_reg};
  assign cpl_entry[`FRS_KS_CE_DETAIL] = detail;
  assign cpl_entry[`FRS_KS_CE_CYCLES] = cycles_reg;

  // job-level signals
  assign job_start = job_start_reg;
  assign stop = (state_reg == ST_STOP) || ((state_reg == ST_DONE) && err_reg);
  assign job_step = step_reg;
  assign job_log_n = log_n_reg;
  assign job_l = l_reg;
  assign job_kl = kl_reg;
  assign job_k = k_reg;
  assign job_alpha = alpha_reg;
  assign job_dnum = geo_dnum;
  assign job_prm_addr = prm_reg;

  wire [PAGE_W-1:0] in_page = in_reg[ADDR_W-1:PAGE_LSB];
  wire [PAGE_W-1:0] key_page = key_reg[ADDR_W-1:PAGE_LSB];
  wire [PAGE_W-1:0] scr_page = scr_reg[ADDR_W-1:PAGE_LSB];
  wire [PAGE_W-1:0] out_page = out_reg[ADDR_W-1:PAGE_LSB];

  // table stream, in transform order from job_start
  wire tb_emit;
  wire [LID_W-1:0] tb_walk_lid;
  reg tb_valid_reg;
  reg [LID_W-1:0] tb_lid_reg;
  wire tb_load = !tb_valid_reg || tb_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] tb_unused_phase;
  wire [LCNT_W-1:0] tb_unused_i;
  wire [LCNT_W-1:0] tb_unused_j;
  wire [KCNT_W-1:0] tb_unused_k;
  wire tb_unused_c;
  wire [LCNT_W-1:0] tb_unused_di;
  wire [MAT_W-1:0] tb_unused_jm;
  wire [MAT_W-1:0] tb_unused_j1k;
  wire [MAT_W-1:0] tb_unused_j1l;
  wire [SUM_W-1:0] tb_unused_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  wire tb_walk_done;

  frs_ks_seq_xwalk u_tb_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (streams_on),
      .start    (job_start_reg),
      .advance  (tb_load),
      .job_l    (l_reg),
      .job_k    (k_reg),
      .job_alpha(alpha_reg),
      .job_dnum (geo_dnum),
      .geo_m    (geo_m),
      .emit     (tb_emit),
      .done     (tb_walk_done),
      .pos_phase(tb_unused_phase),
      .pos_i    (tb_unused_i),
      .pos_j    (tb_unused_j),
      .pos_k    (tb_unused_k),
      .pos_c    (tb_unused_c),
      .pos_di   (tb_unused_di),
      .pos_jm   (tb_unused_jm),
      .pos_j1k  (tb_unused_j1k),
      .pos_j1l  (tb_unused_j1l),
      .pos_hi   (tb_unused_hi),
      .lid      (tb_walk_lid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg <= 1'b0;
      tb_lid_reg   <= {LID_W{1'b0}};
    end else if (!streams_on) begin
      tb_valid_reg <= 1'b0;
    end else if (tb_load) begin
      tb_valid_reg <= tb_emit;
      tb_lid_reg   <= tb_walk_lid;
    end
  end

  assign tb_valid = tb_valid_reg;
  assign tb_lid   = tb_lid_reg;
  assign tb_done  = tb_walk_done && !tb_valid_reg;

  // transform, accumulator and conversion streams, from setup_done
  frs_ks_seq_xgen u_xgen (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (streams_on),
      .start    (streams_start_reg),
      .job_log_n(log_n_reg),
      .job_l    (l_reg),
      .job_k    (k_reg),
      .job_alpha(alpha_reg),
      .job_dnum (geo_dnum),
      .in_page  (in_page),
      .scr_page (scr_page),
      .geo_m    (geo_m),
      .geo_dk   (geo_dk),
      .geo_wbase(geo_wbase),
      .geo_zbase(geo_zbase),
      .cmd_valid(xcmd_valid),
      .cmd_ready(xcmd_ready),
      .cmd      (xcmd),
      .done     (xgen_done)
  );

  frs_ks_seq_mgen u_mgen (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (streams_on),
      .start    (streams_start_reg),
      .job_log_n(log_n_reg),
      .job_l    (l_reg),
      .job_kl   (kl_reg),
      .job_k    (k_reg),
      .job_alpha(alpha_reg),
      .job_dnum (geo_dnum),
      .in_page  (in_page),
      .key_page (key_page),
      .out_page (out_page),
      .cmd_valid(mcmd_valid),
      .cmd_ready(mcmd_ready),
      .cmd      (mcmd),
      .done     (mgen_done)
  );

  frs_ks_seq_bgen u_bgen (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (streams_on),
      .start       (streams_start_reg),
      .job_log_n   (log_n_reg),
      .job_l       (l_reg),
      .job_k       (k_reg),
      .job_alpha   (alpha_reg),
      .job_dnum    (geo_dnum),
      .scr_page    (scr_page),
      .geo_m       (geo_m),
      .geo_cnt_last(geo_cnt_last),
      .geo_am      (geo_am),
      .geo_md      (geo_md),
      .geo_wbase   (geo_wbase),
      .geo_zbase   (geo_zbase),
      .cmd_valid   (bcmd_valid),
      .cmd_ready   (bcmd_ready),
      .cmd         (bcmd),
      .done        (bgen_done)
  );

endmodule
