`include "frs_ks_defs.vh"

module frs_ks_seq_xgen (
    input                        clk,
    input                        rst_n,
    input                        enable,
    input                        start,
    input  [ `FRS_KS_LOGN_W-1:0] job_log_n,
    input  [ `FRS_KS_LCNT_W-1:0] job_l,
    input  [ `FRS_KS_KCNT_W-1:0] job_k,
    input  [ `FRS_KS_KCNT_W-1:0] job_alpha,
    input  [ `FRS_KS_LCNT_W-1:0] job_dnum,
    input  [`FRS_KS_AXI_AW-13:0] in_page,
    input  [`FRS_KS_AXI_AW-13:0] scr_page,
    input  [ `FRS_KS_LCNT_W+1:0] geo_m,
    input  [  `FRS_KS_MAT_W-1:0] geo_dk,
    input  [  `FRS_KS_MAT_W-1:0] geo_wbase,
    input  [  `FRS_KS_MAT_W-1:0] geo_zbase,
    output                       cmd_valid,
    input                        cmd_ready,
    output [   `FRS_KS_XC_W-1:0] cmd,
    output                       done
);

  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam PAGE_LSB = 12;
  localparam PAGE_W = ADDR_W - PAGE_LSB;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam SUM_W = LCNT_W + 2;
  localparam LID_W = `FRS_KS_LID_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam WM_W = `FRS_KS_WM_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;

  // walker positions
  localparam [2:0] XW_Y = 3'd1;
  localparam [2:0] XW_P = 3'd2;
  localparam [2:0] XW_NEXT = 3'd3;
  localparam [2:0] XW_ACC = 3'd4;
  localparam [2:0] XW_Q = 3'd5;
  localparam [2:0] XW_Z = 3'd6;

  wire emit;
  wire walk_done;
  wire [2:0] phase;
  wire [LCNT_W-1:0] pos_i;
  wire [LCNT_W-1:0] pos_j;
  wire [KCNT_W-1:0] pos_k;
  wire pos_c;
  wire [LCNT_W-1:0] pos_di;
  wire [MAT_W-1:0] pos_jm;
  wire [MAT_W-1:0] pos_j1k;
  wire [MAT_W-1:0] pos_j1l;
  wire [SUM_W-1:0] pos_hi;
  wire [LID_W-1:0] pos_lid;

  // two-stage build: limb numbers, then addresses
  reg s1_valid_reg;
  reg out_valid_reg;
  wire out_load = !out_valid_reg || cmd_ready;
  wire s1_load = !s1_valid_reg || out_load;
  wire advance = s1_load;

  frs_ks_seq_xwalk u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .start    (start),
      .advance  (advance),
      .job_l    (job_l),
      .job_k    (job_k),
      .job_alpha(job_alpha),
      .job_dnum (job_dnum),
      .geo_m    (geo_m),
      .emit     (emit),
      .done     (walk_done),
      .pos_phase(phase),
      .pos_i    (pos_i),
      .pos_j    (pos_j),
      .pos_k    (pos_k),
      .pos_c    (pos_c),
      .pos_di   (pos_di),
      .pos_jm   (pos_jm),
      .pos_j1k  (pos_j1k),
      .pos_j1l  (pos_j1l),
      .pos_hi   (pos_hi),
      .lid      (pos_lid)
  );

  wire [MAT_W-1:0] l_ext = {{(MAT_W - LCNT_W) {1'b0}}, job_l};
  wire [MAT_W-1:0] k_ext = {{(MAT_W - KCNT_W) {1'b0}}, job_k};
  wire [MAT_W-1:0] m_ext = {{(MAT_W - SUM_W) {1'b0}}, geo_m};
  wire [MAT_W-1:0] i_ext = {{(MAT_W - LCNT_W) {1'b0}}, pos_i};
  wire [MAT_W-1:0] alpha_ext = {{(MAT_W - KCNT_W) {1'b0}}, job_alpha};
  wire [MAT_W-1:0] hi_ext = {{(MAT_W - SUM_W) {1'b0}}, pos_hi};
  wire [KCNT_W-1:0] k_last = job_k - 1'b1;

  // E_(j,q_i): i counts the Q limbs outside digit j, and digits below i's are full
  wire [MAT_W-1:0] q_rank = (pos_j < pos_di) ? i_ext - alpha_ext : i_ext;

  // E_(1,q_0) waits for the end of Q conversion 1
  wire [MAT_W-1:0] two_alpha = alpha_ext + alpha_ext;
  wire [MAT_W-1:0] hi_second = (two_alpha < l_ext) ? two_alpha : l_ext;

  // stage 1
  reg s1_dir;
  reg s1_scale;
  reg s1_ld_acc;
  reg s1_ul_mac;
  reg [LID_W-1:0] s1_lid;
  reg [STEP_W-1:0] s1_step;
  reg s1_ld_input;
  reg [MAT_W-1:0] s1_ld_limb;
  reg s1_wm_en;
  reg [MAT_W-1:0] s1_wm_limbs;
  reg [MAT_W-1:0] s1_ul_limb;

  reg dir_now;
  reg scale_now;
  reg ld_acc_now;
  reg ul_mac_now;
  reg [STEP_W-1:0] step_now;
  reg ld_input_now;
  reg [MAT_W-1:0] ld_limb_now;
  reg wm_en_now;
  reg [MAT_W-1:0] wm_limbs_now;
  reg [MAT_W-1:0] ul_limb_now;

  always @* begin
    dir_now      = `FRS_KS_DIR_FWD;
    scale_now    = 1'b0;
    ld_acc_now   = `FRS_KS_LD_MEM;
    ul_mac_now   = `FRS_KS_UL_MAC;
    step_now     = `FRS_KS_STEP_QTGT;
    ld_input_now = 1'b0;
    ld_limb_now  = {MAT_W{1'b0}};
    wm_en_now    = 1'b1;
    wm_limbs_now = {MAT_W{1'b0}};
    ul_limb_now  = {MAT_W{1'b0}};
    case (phase)
      XW_Y: begin
        dir_now      = `FRS_KS_DIR_INV;
        scale_now    = 1'b1;
        ul_mac_now   = `FRS_KS_UL_MEM;
        step_now     = `FRS_KS_STEP_MODUP;
        ld_input_now = 1'b1;
        ld_limb_now  = i_ext;
        wm_en_now    = 1'b0;
        ul_limb_now  = i_ext;
      end
      XW_P: begin
        step_now     = `FRS_KS_STEP_PTGT;
        ld_limb_now  = l_ext + pos_jm + {{(MAT_W - KCNT_W) {1'b0}}, pos_k};
        wm_limbs_now = pos_j1k;
      end
      XW_NEXT: begin
        if (pos_k != k_last) begin
          step_now     = `FRS_KS_STEP_PTGT;
          ld_limb_now  = l_ext + {{(MAT_W - KCNT_W) {1'b0}}, pos_k} + 1'b1;
          wm_limbs_now = k_ext;
        end else begin
          ld_limb_now  = l_ext + m_ext + k_ext;
          wm_limbs_now = geo_dk + l_ext + l_ext - hi_second;
        end
      end
      XW_ACC: begin
        dir_now = `FRS_KS_DIR_INV;
        scale_now = 1'b1;
        ld_acc_now = `FRS_KS_LD_ACC;
        ul_mac_now = `FRS_KS_UL_MEM;
        step_now = `FRS_KS_STEP_PTGT;
        wm_en_now = 1'b0;
        ul_limb_now = geo_wbase + (pos_c ? k_ext : {MAT_W{1'b0}})
            + {{(MAT_W - KCNT_W) {1'b0}}, pos_k};
      end
      XW_Q: begin
        ld_limb_now  = l_ext + pos_jm + k_ext + q_rank;
        wm_limbs_now = geo_dk + pos_j1l - hi_ext;
      end
      XW_Z: begin
        ld_limb_now  = geo_zbase + (pos_c ? l_ext : {MAT_W{1'b0}}) + i_ext;
        wm_limbs_now = geo_wbase + (pos_c ? l_ext : {MAT_W{1'b0}});
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (!enable) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_load) begin
      s1_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_dir      <= 1'b0;
      s1_scale    <= 1'b0;
      s1_ld_acc   <= 1'b0;
      s1_ul_mac   <= 1'b0;
      s1_lid      <= {LID_W{1'b0}};
      s1_step     <= {STEP_W{1'b0}};
      s1_ld_input <= 1'b0;
      s1_ld_limb  <= {MAT_W{1'b0}};
      s1_wm_en    <= 1'b0;
      s1_wm_limbs <= {MAT_W{1'b0}};
      s1_ul_limb  <= {MAT_W{1'b0}};
    end else if (s1_load) begin
      s1_dir      <= dir_now;
      s1_scale    <= scale_now;
      s1_ld_acc   <= ld_acc_now;
      s1_ul_mac   <= ul_mac_now;
      s1_lid      <= pos_lid;
      s1_step     <= step_now;
      s1_ld_input <= ld_input_now;
      s1_ld_limb  <= ld_limb_now;
      s1_wm_en    <= wm_en_now;
      s1_wm_limbs <= wm_limbs_now;
      s1_ul_limb  <= ul_limb_now;
    end
  end

  // stage 2, limb l of an area at base + 8N l
  wire [LOGN_W-1:0] page_shift = job_log_n - 5'd9;
  wire [LOGN_W-1:0] burst_shift = job_log_n - 5'd6;
  wire [PAGE_W-1:0] ld_base = s1_ld_input ? in_page : scr_page;
  wire [PAGE_W-1:0] ld_page = ld_base + ({{(PAGE_W - MAT_W) {1'b0}}, s1_ld_limb} << page_shift);
  wire [PAGE_W-1:0] ul_page = scr_page + ({{(PAGE_W - MAT_W) {1'b0}}, s1_ul_limb} << page_shift);
  wire [WM_W-1:0] wm_count = {{(WM_W - MAT_W) {1'b0}}, s1_wm_limbs} << burst_shift;

  reg [`FRS_KS_XC_W-1:0] cmd_reg;
  reg [`FRS_KS_XC_W-1:0] cmd_now;

  always @* begin
    cmd_now = {`FRS_KS_XC_W{1'b0}};
    cmd_now[`FRS_KS_XC_DIR] = s1_dir;
    cmd_now[`FRS_KS_XC_SCALE_EN] = s1_scale;
    cmd_now[`FRS_KS_XC_LD_SRC] = s1_ld_acc;
    cmd_now[`FRS_KS_XC_UL_DST] = s1_ul_mac;
    cmd_now[`FRS_KS_XC_LID] = s1_lid;
    cmd_now[`FRS_KS_XC_STEP] = s1_step;
    if (s1_ld_acc == `FRS_KS_LD_MEM) begin
      cmd_now[`FRS_KS_XC_LD_ADDR] = {ld_page, {PAGE_LSB{1'b0}}};
      cmd_now[`FRS_KS_XC_LD_AREA] = s1_ld_input ? `FRS_KS_AREA_INPUT : `FRS_KS_AREA_SCRATCH;
      cmd_now[`FRS_KS_XC_LD_LIMB] = {{(LIMB_W - MAT_W) {1'b0}}, s1_ld_limb};
    end
    if (s1_wm_en) begin
      cmd_now[`FRS_KS_XC_LD_WM_EN] = 1'b1;
      cmd_now[`FRS_KS_XC_LD_WM_CLIENT] = `FRS_KS_WRC_BCONV;
      cmd_now[`FRS_KS_XC_LD_WM_COUNT] = wm_count;
    end
    if (s1_ul_mac == `FRS_KS_UL_MEM) begin
      cmd_now[`FRS_KS_XC_UL_ADDR] = {ul_page, {PAGE_LSB{1'b0}}};
      cmd_now[`FRS_KS_XC_UL_AREA] = `FRS_KS_AREA_SCRATCH;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (!enable) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_reg <= {`FRS_KS_XC_W{1'b0}};
    end else if (out_load) begin
      cmd_reg <= cmd_now;
    end
  end

  assign cmd_valid = out_valid_reg;
  assign cmd       = cmd_reg;
  assign done      = walk_done && !s1_valid_reg && !out_valid_reg;

endmodule
