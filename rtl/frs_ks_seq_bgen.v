`include "frs_ks_defs.vh"

module frs_ks_seq_bgen (
    input                        clk,
    input                        rst_n,
    input                        enable,
    input                        start,
    input  [ `FRS_KS_LOGN_W-1:0] job_log_n,
    input  [ `FRS_KS_LCNT_W-1:0] job_l,
    input  [ `FRS_KS_KCNT_W-1:0] job_k,
    input  [ `FRS_KS_KCNT_W-1:0] job_alpha,
    input  [ `FRS_KS_LCNT_W-1:0] job_dnum,
    input  [`FRS_KS_AXI_AW-13:0] scr_page,
    input  [ `FRS_KS_LCNT_W+1:0] geo_m,
    input  [ `FRS_KS_KCNT_W-1:0] geo_cnt_last,
    input  [  `FRS_KS_MAT_W-1:0] geo_am,
    input  [  `FRS_KS_MAT_W-1:0] geo_md,
    input  [  `FRS_KS_MAT_W-1:0] geo_wbase,
    input  [  `FRS_KS_MAT_W-1:0] geo_zbase,
    output                       cmd_valid,
    input                        cmd_ready,
    output [   `FRS_KS_BC_W-1:0] cmd,
    output                       done
);

  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam PAGE_LSB = 12;
  localparam PAGE_W = ADDR_W - PAGE_LSB;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam TCNT_W = `FRS_KS_TCNT_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam SUM_W = LCNT_W + 2;
  localparam LID_W = `FRS_KS_LID_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam WM_W = `FRS_KS_WM_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;

  // positions of the conversion order
  localparam [2:0] BW_IDLE = 3'd0;
  localparam [2:0] BW_P = 3'd1;
  localparam [2:0] BW_Q = 3'd2;
  localparam [2:0] BW_DOWN = 3'd3;
  localparam [2:0] BW_END = 3'd4;

  reg [2:0] phase_reg;
  reg [LCNT_W-1:0] j_reg;
  reg c_reg;
  reg [LCNT_W-1:0] lo_reg;
  reg [MAT_W-1:0] jm_reg;
  reg [MAT_W-1:0] mb_reg;

  wire [LCNT_W-1:0] dnum_last = job_dnum - 1'b1;
  wire one_digit = (job_dnum == {{(LCNT_W - 1) {1'b0}}, 1'b1});
  wire [MAT_W-1:0] m_ext = {{(MAT_W - SUM_W) {1'b0}}, geo_m};

  wire live = (phase_reg != BW_IDLE) && (phase_reg != BW_END);
  wire emit_now = (phase_reg != BW_Q) || !one_digit;

  // two-stage build: limb numbers, then addresses
  reg s1_valid_reg;
  reg out_valid_reg;
  wire out_load = !out_valid_reg || cmd_ready;
  wire s1_load = !s1_valid_reg || out_load;

  wire emit = live && emit_now;
  wire step = live && (emit_now ? s1_load : 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= BW_IDLE;
      j_reg     <= {LCNT_W{1'b0}};
      c_reg     <= 1'b0;
      lo_reg    <= {LCNT_W{1'b0}};
      jm_reg    <= {MAT_W{1'b0}};
      mb_reg    <= {MAT_W{1'b0}};
    end else if (!enable) begin
      phase_reg <= BW_IDLE;
    end else if (start) begin
      phase_reg <= BW_P;
      j_reg     <= {LCNT_W{1'b0}};
      c_reg     <= 1'b0;
      lo_reg    <= {LCNT_W{1'b0}};
      jm_reg    <= {MAT_W{1'b0}};
      mb_reg    <= {MAT_W{1'b0}};
    end else if (step) begin
      case (phase_reg)
        BW_P, BW_Q: begin
          if (j_reg != dnum_last) begin
            j_reg  <= j_reg + 1'b1;
            lo_reg <= lo_reg + {{(LCNT_W - KCNT_W) {1'b0}}, job_alpha};
            jm_reg <= jm_reg + m_ext;
            mb_reg <= mb_reg + geo_am;
          end else begin
            phase_reg <= (phase_reg == BW_P) ? BW_Q : BW_DOWN;
            j_reg     <= {LCNT_W{1'b0}};
            lo_reg    <= {LCNT_W{1'b0}};
            jm_reg    <= {MAT_W{1'b0}};
            mb_reg    <= {MAT_W{1'b0}};
          end
        end
        BW_DOWN: begin
          if (c_reg) begin
            phase_reg <= BW_END;
          end else begin
            c_reg <= 1'b1;
          end
        end
        default: phase_reg <= phase_reg;
      endcase
    end
  end

  // stage 1
  wire [KCNT_W-1:0] cnt = (j_reg == dnum_last) ? geo_cnt_last : job_alpha;
  wire [MAT_W-1:0] cnt_ext = {{(MAT_W - KCNT_W) {1'b0}}, cnt};
  wire [MAT_W-1:0] l_ext = {{(MAT_W - LCNT_W) {1'b0}}, job_l};
  wire [MAT_W-1:0] k_ext = {{(MAT_W - KCNT_W) {1'b0}}, job_k};
  wire [MAT_W-1:0] lo_ext = {{(MAT_W - LCNT_W) {1'b0}}, lo_reg};
  wire [2*KCNT_W-1:0] k_cnt = job_k * cnt;

  reg [KCNT_W-1:0] s_now;
  reg [TCNT_W-1:0] t_now;
  reg [LID_W-1:0] src_lid_now;
  reg [LID_W-1:0] tgt_lid_now;
  reg [LCNT_W-1:0] skip_at_now;
  reg [KCNT_W-1:0] skip_len_now;
  reg [MAT_W-1:0] src_limb_now;
  reg [MAT_W-1:0] tgt_limb_now;
  reg [MAT_W-1:0] mat_now;
  reg [MAT_W-1:0] wm_limbs_now;
  reg [STEP_W-1:0] step_now;

  always @* begin
    s_now        = cnt;
    t_now        = {{(TCNT_W - KCNT_W) {1'b0}}, job_k};
    src_lid_now  = lo_reg;
    tgt_lid_now  = `FRS_KS_LID_P;
    skip_at_now  = {LCNT_W{1'b0}};
    skip_len_now = {KCNT_W{1'b0}};
    src_limb_now = lo_ext;
    tgt_limb_now = l_ext + jm_reg;
    mat_now      = mb_reg;
    wm_limbs_now = lo_ext + cnt_ext;
    step_now     = `FRS_KS_STEP_MODUP;
    case (phase_reg)
      BW_Q: begin
        t_now        = job_l - {{(TCNT_W - KCNT_W) {1'b0}}, cnt};
        tgt_lid_now  = {LID_W{1'b0}};
        skip_at_now  = lo_reg;
        skip_len_now = cnt;
        tgt_limb_now = l_ext + jm_reg + k_ext;
        mat_now      = mb_reg + {{(MAT_W - 2 * KCNT_W) {1'b0}}, k_cnt};
        wm_limbs_now = l_ext;
        step_now     = `FRS_KS_STEP_PTGT;
      end
      BW_DOWN: begin
        s_now        = job_k;
        t_now        = job_l;
        src_lid_now  = `FRS_KS_LID_P;
        tgt_lid_now  = {LID_W{1'b0}};
        src_limb_now = geo_wbase + (c_reg ? k_ext : {MAT_W{1'b0}});
        tgt_limb_now = geo_zbase + (c_reg ? l_ext : {MAT_W{1'b0}});
        mat_now      = geo_md;
        wm_limbs_now = l_ext + k_ext + k_ext - 1'b1 + {{(MAT_W - 1) {1'b0}}, c_reg};
        step_now     = `FRS_KS_STEP_MODDOWN;
      end
      default: ;
    endcase
  end

  reg [KCNT_W-1:0] s1_s;
  reg [TCNT_W-1:0] s1_t;
  reg [ LID_W-1:0] s1_src_lid;
  reg [ LID_W-1:0] s1_tgt_lid;
  reg [LCNT_W-1:0] s1_skip_at;
  reg [KCNT_W-1:0] s1_skip_len;
  reg [ MAT_W-1:0] s1_src_limb;
  reg [ MAT_W-1:0] s1_tgt_limb;
  reg [ MAT_W-1:0] s1_mat;
  reg [ MAT_W-1:0] s1_wm_limbs;
  reg [STEP_W-1:0] s1_step;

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
      s1_s        <= {KCNT_W{1'b0}};
      s1_t        <= {TCNT_W{1'b0}};
      s1_src_lid  <= {LID_W{1'b0}};
      s1_tgt_lid  <= {LID_W{1'b0}};
      s1_skip_at  <= {LCNT_W{1'b0}};
      s1_skip_len <= {KCNT_W{1'b0}};
      s1_src_limb <= {MAT_W{1'b0}};
      s1_tgt_limb <= {MAT_W{1'b0}};
      s1_mat      <= {MAT_W{1'b0}};
      s1_wm_limbs <= {MAT_W{1'b0}};
      s1_step     <= {STEP_W{1'b0}};
    end else if (s1_load) begin
      s1_s        <= s_now;
      s1_t        <= t_now;
      s1_src_lid  <= src_lid_now;
      s1_tgt_lid  <= tgt_lid_now;
      s1_skip_at  <= skip_at_now;
      s1_skip_len <= skip_len_now;
      s1_src_limb <= src_limb_now;
      s1_tgt_limb <= tgt_limb_now;
      s1_mat      <= mat_now;
      s1_wm_limbs <= wm_limbs_now;
      s1_step     <= step_now;
    end
  end

  // stage 2, limb l of the scratch area at base + 8N l
  wire [LOGN_W-1:0] page_shift = job_log_n - 5'd9;
  wire [LOGN_W-1:0] burst_shift = job_log_n - 5'd6;
  wire [PAGE_W-1:0] src_page = scr_page + ({{(PAGE_W - MAT_W) {1'b0}}, s1_src_limb} << page_shift);
  wire [PAGE_W-1:0] tgt_page = scr_page + ({{(PAGE_W - MAT_W) {1'b0}}, s1_tgt_limb} << page_shift);
  wire [WM_W-1:0] wm_count = {{(WM_W - MAT_W) {1'b0}}, s1_wm_limbs} << burst_shift;

  reg [`FRS_KS_BC_W-1:0] cmd_reg;
  reg [`FRS_KS_BC_W-1:0] cmd_now;

  always @* begin
    cmd_now = {`FRS_KS_BC_W{1'b0}};
    cmd_now[`FRS_KS_BC_S] = s1_s;
    cmd_now[`FRS_KS_BC_T] = s1_t;
    cmd_now[`FRS_KS_BC_SRC_LID] = s1_src_lid;
    cmd_now[`FRS_KS_BC_TGT_LID] = s1_tgt_lid;
    cmd_now[`FRS_KS_BC_SKIP_AT] = s1_skip_at;
    cmd_now[`FRS_KS_BC_SKIP_LEN] = s1_skip_len;
    cmd_now[`FRS_KS_BC_SRC_ADDR] = {src_page, {PAGE_LSB{1'b0}}};
    cmd_now[`FRS_KS_BC_SRC_LIMB] = {{(LIMB_W - MAT_W) {1'b0}}, s1_src_limb};
    cmd_now[`FRS_KS_BC_TGT_ADDR] = {tgt_page, {PAGE_LSB{1'b0}}};
    cmd_now[`FRS_KS_BC_MAT_BASE] = s1_mat;
    cmd_now[`FRS_KS_BC_WM_EN] = 1'b1;
    cmd_now[`FRS_KS_BC_WM_CLIENT] = `FRS_KS_WRC_XFORM;
    cmd_now[`FRS_KS_BC_WM_COUNT] = wm_count;
    cmd_now[`FRS_KS_BC_STEP] = s1_step;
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
      cmd_reg <= {`FRS_KS_BC_W{1'b0}};
    end else if (out_load) begin
      cmd_reg <= cmd_now;
    end
  end

  assign cmd_valid = out_valid_reg;
  assign cmd       = cmd_reg;
  assign done      = (phase_reg == BW_END) && !s1_valid_reg && !out_valid_reg;

endmodule
