`include "frs_ks_defs.vh"

module frs_ks_seq_check #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8
) (
    input                       clk,
    input                       rst_n,
    input                       enable,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input  [`FRS_KS_LCNT_W-1:0] job_l,
    input  [`FRS_KS_LCNT_W-1:0] job_kl,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    input  [`FRS_KS_KCNT_W-1:0] job_alpha,
    input  [`FRS_KS_AXI_AW-1:0] job_in_addr,
    input  [`FRS_KS_AXI_AW-1:0] job_key_addr,
    input  [`FRS_KS_AXI_AW-1:0] job_prm_addr,
    input  [`FRS_KS_AXI_AW-1:0] job_scr_addr,
    input  [`FRS_KS_AXI_AW-1:0] job_out_addr,
    output                      done,
    output                      bad,
    output [`FRS_KS_LCNT_W-1:0] geo_dnum,
    output [`FRS_KS_LCNT_W+1:0] geo_m,
    output [`FRS_KS_KCNT_W-1:0] geo_cnt_last,
    output [ `FRS_KS_MAT_W-1:0] geo_am,
    output [ `FRS_KS_MAT_W-1:0] geo_md,
    output [ `FRS_KS_MAT_W-1:0] geo_dk,
    output [ `FRS_KS_MAT_W-1:0] geo_wbase,
    output [ `FRS_KS_MAT_W-1:0] geo_zbase
);

  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam SUM_W = LCNT_W + 2;
  localparam PROD_W = MAT_W;
  localparam END_W = ADDR_W + 1;
  localparam LO_W = ADDR_W / 2;
  localparam HI_W = END_W - LO_W;

  localparam [LOGN_W-1:0] LOG_N_LO = `FRS_KS_LOGN_MIN;
  localparam [LOGN_W-1:0] LOG_N_HI = LOG_N_MAX[LOGN_W-1:0];
  localparam [LCNT_W-1:0] L_HI = L_MAX[LCNT_W-1:0];
  localparam [KCNT_W-1:0] K_HI = K_MAX[KCNT_W-1:0];

  // validation steps
  localparam [3:0] V_FIELDS = 4'd0;
  localparam [3:0] V_DNUM = 4'd1;
  localparam [3:0] V_PROD = 4'd2;
  localparam [3:0] V_SIZE = 4'd3;
  localparam [3:0] V_END_LO = 4'd4;
  localparam [3:0] V_END_HI = 4'd5;
  localparam [3:0] V_CMP = 4'd6;
  localparam [3:0] V_DECIDE = 4'd7;
  localparam [3:0] V_HOLD = 4'd8;

  // areas
  localparam AREAS = 5;
  localparam A_IN = 0;
  localparam A_KEY = 1;
  localparam A_PRM = 2;
  localparam A_SCR = 3;
  localparam A_OUT = 4;

  reg [3:0] step_reg;
  reg done_reg;
  reg bad_reg;
  reg fields_bad_reg;

  // job geometry
  reg [LCNT_W-1:0] dnum_reg;
  reg [SUM_W-1:0] covered_reg;
  reg [SUM_W-1:0] lk_reg;
  reg [SUM_W-1:0] klk_reg;
  reg [SUM_W-1:0] m_reg;
  reg [PROD_W-1:0] key_limbs_reg;
  reg [PROD_W-1:0] scr_limbs_reg;
  reg [MAT_W-1:0] am_reg;
  reg [MAT_W-1:0] dk_reg;
  reg [KCNT_W-1:0] cnt_last_reg;
  reg [PROD_W-1:0] md_head_reg;
  reg [PROD_W-1:0] md_tail_reg;
  reg [MAT_W-1:0] md_reg;

  wire [ADDR_W-1:0] base[0:AREAS-1];

  assign base[A_IN]  = job_in_addr;
  assign base[A_KEY] = job_key_addr;
  assign base[A_PRM] = job_prm_addr;
  assign base[A_SCR] = job_scr_addr;
  assign base[A_OUT] = job_out_addr;

  // ranges and alignment
  wire range_bad = (job_log_n < LOG_N_LO) || (job_log_n > LOG_N_HI)
      || (job_l == {LCNT_W{1'b0}}) || (job_kl < job_l) || (job_kl > L_HI)
      || (job_k == {KCNT_W{1'b0}}) || (job_k > K_HI)
      || (job_alpha == {KCNT_W{1'b0}}) || (job_alpha > job_k);
  wire align_bad = (job_in_addr[11:0] != 12'd0) || (job_key_addr[11:0] != 12'd0)
      || (job_scr_addr[11:0] != 12'd0) || (job_out_addr[11:0] != 12'd0)
      || (job_prm_addr[4:0] != 5'd0);

  wire [SUM_W-1:0] l_ext = {2'b00, job_l};
  wire [SUM_W-1:0] kl_ext = {2'b00, job_kl};
  wire [SUM_W-1:0] k_ext = {{(SUM_W - KCNT_W) {1'b0}}, job_k};
  wire [SUM_W-1:0] alpha_ext = {{(SUM_W - KCNT_W) {1'b0}}, job_alpha};

  // dnum = ceil(L / alpha), one digit a cycle
  wire dnum_end = fields_bad_reg || (covered_reg >= l_ext);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg       <= V_FIELDS;
      done_reg       <= 1'b0;
      fields_bad_reg <= 1'b0;
      dnum_reg       <= {LCNT_W{1'b0}};
      covered_reg    <= {SUM_W{1'b0}};
      lk_reg         <= {SUM_W{1'b0}};
      klk_reg        <= {SUM_W{1'b0}};
      m_reg          <= {SUM_W{1'b0}};
    end else if (!enable) begin
      step_reg <= V_FIELDS;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (step_reg)
        V_FIELDS: begin
          fields_bad_reg <= range_bad || align_bad;
          dnum_reg       <= {LCNT_W{1'b0}};
          covered_reg    <= {SUM_W{1'b0}};
          lk_reg         <= l_ext + k_ext;
          klk_reg        <= kl_ext + k_ext;
          m_reg          <= l_ext + k_ext - alpha_ext;
          step_reg       <= V_DNUM;
        end
        V_DNUM: begin
          if (dnum_end) begin
            step_reg <= V_PROD;
          end else begin
            covered_reg <= covered_reg + alpha_ext;
            dnum_reg    <= dnum_reg + 1'b1;
          end
        end
        V_DECIDE: begin
          done_reg <= 1'b1;
          step_reg <= V_HOLD;
        end
        V_HOLD:  step_reg <= V_HOLD;
        default: step_reg <= step_reg + 1'b1;
      endcase
    end
  end

  // limb counts of the areas and the matrix blocks
  wire [PROD_W-1:0] dnum_ext = {{(PROD_W - LCNT_W) {1'b0}}, dnum_reg};
  wire [PROD_W-1:0] dnum_less = dnum_ext - 1'b1;
  wire [KCNT_W-1:0] lo_last = covered_reg[KCNT_W-1:0] - job_alpha;
  wire [KCNT_W-1:0] cnt_last = job_l[KCNT_W-1:0] - lo_last;
  wire [PROD_W-1:0] am_full = {{(PROD_W - SUM_W) {1'b0}}, alpha_ext}
      * {{(PROD_W - SUM_W) {1'b0}}, m_reg};
  wire [PROD_W-1:0] dk_full = dnum_ext * {{(PROD_W - SUM_W) {1'b0}}, k_ext};
  wire [PROD_W-1:0] md_full = md_head_reg + md_tail_reg;
  wire [PROD_W-1:0] cnt_last_ext = {{(PROD_W - KCNT_W) {1'b0}}, cnt_last_reg};
  wire [PROD_W-1:0] lk_rest = {{(PROD_W - SUM_W) {1'b0}}, lk_reg} - cnt_last_ext;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_limbs_reg <= {PROD_W{1'b0}};
      scr_limbs_reg <= {PROD_W{1'b0}};
      am_reg        <= {MAT_W{1'b0}};
      dk_reg        <= {MAT_W{1'b0}};
      cnt_last_reg  <= {KCNT_W{1'b0}};
      md_head_reg   <= {PROD_W{1'b0}};
      md_tail_reg   <= {PROD_W{1'b0}};
      md_reg        <= {MAT_W{1'b0}};
    end else if (enable) begin
      if (step_reg == V_PROD) begin
        key_limbs_reg <= dnum_ext * {{(PROD_W - SUM_W) {1'b0}}, klk_reg};
        scr_limbs_reg <= dnum_ext * {{(PROD_W - SUM_W) {1'b0}}, lk_reg};
        am_reg        <= am_full;
        dk_reg        <= dk_full;
        cnt_last_reg  <= cnt_last;
      end
      if (step_reg == V_SIZE) begin
        md_head_reg <= dnum_less * am_reg;
        md_tail_reg <= cnt_last_ext * lk_rest;
      end
      if (step_reg == V_END_LO) begin
        md_reg <= md_full;
      end
    end
  end

  // area sizes in bytes, limbs of 8N bytes
  wire [LOGN_W:0] limb_shift = {1'b0, job_log_n} + 6'd3;
  wire [END_W-1:0] in_limbs = {{(END_W - LCNT_W) {1'b0}}, job_l};
  wire [END_W-1:0] out_limbs = {{(END_W - LCNT_W - 1) {1'b0}}, job_l, 1'b0};
  wire [END_W-1:0] key_limbs = {{(END_W - PROD_W - 1) {1'b0}}, key_limbs_reg, 1'b0};
  wire [END_W-1:0] scr_limbs = {{(END_W - PROD_W) {1'b0}}, scr_limbs_reg}
      + {{(END_W - SUM_W - 1) {1'b0}}, k_ext, 1'b0} + {{(END_W - SUM_W - 1) {1'b0}}, l_ext, 1'b0};
  // the parameter area is read in whole beats, so an odd entry count takes a half beat more
  wire [SUM_W-1:0] klk_even = klk_reg + {{(SUM_W - 1) {1'b0}}, klk_reg[0]};
  wire [END_W-1:0] prm_bytes = {{(END_W - SUM_W - 4) {1'b0}}, klk_even, 4'd0};

  reg [END_W-1:0] size_reg[0:AREAS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      size_reg[A_IN]  <= {END_W{1'b0}};
      size_reg[A_KEY] <= {END_W{1'b0}};
      size_reg[A_PRM] <= {END_W{1'b0}};
      size_reg[A_SCR] <= {END_W{1'b0}};
      size_reg[A_OUT] <= {END_W{1'b0}};
    end else if (enable && (step_reg == V_SIZE)) begin
      size_reg[A_IN]  <= in_limbs << limb_shift;
      size_reg[A_KEY] <= key_limbs << limb_shift;
      size_reg[A_PRM] <= prm_bytes;
      size_reg[A_SCR] <= scr_limbs << limb_shift;
      size_reg[A_OUT] <= out_limbs << limb_shift;
    end
  end

  // ends with their carry, and each begin against every other end, in halves
  wire [AREAS-1:0] past_top;
  wire [AREAS*AREAS-1:0] below_end;

  genvar gx;
  genvar gy;

  generate
    for (gx = 0; gx < AREAS; gx = gx + 1) begin : g_area
      reg [LO_W:0] end_lo_reg;
      reg [END_W-1:0] end_reg;
      reg past_top_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          end_lo_reg   <= {(LO_W + 1) {1'b0}};
          end_reg      <= {END_W{1'b0}};
          past_top_reg <= 1'b0;
        end else if (enable) begin
          if (step_reg == V_END_LO) begin
            end_lo_reg <= {1'b0, base[gx][LO_W-1:0]} + {1'b0, size_reg[gx][LO_W-1:0]};
          end
          if (step_reg == V_END_HI) begin
            end_reg <= {
              {1'b0, base[gx][ADDR_W-1:LO_W]} + size_reg[gx][END_W-1:LO_W]
                  + {{(HI_W - 1) {1'b0}}, end_lo_reg[LO_W]},
              end_lo_reg[LO_W-1:0]
            };
          end
          if (step_reg == V_CMP) begin
            past_top_reg <= end_reg[ADDR_W] && (end_reg[ADDR_W-1:0] != {ADDR_W{1'b0}});
          end
        end
      end

      assign past_top[gx] = past_top_reg;

      // begin of area gx below the end of area gy
      for (gy = 0; gy < AREAS; gy = gy + 1) begin : g_pair
        if (gx == gy) begin : g_self
          assign below_end[gx*AREAS+gy] = 1'b0;
        end else begin : g_other
          reg hi_lt_reg;
          reg hi_eq_reg;
          reg lo_lt_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              hi_lt_reg <= 1'b0;
              hi_eq_reg <= 1'b0;
              lo_lt_reg <= 1'b0;
            end else if (enable && (step_reg == V_CMP)) begin
              hi_lt_reg <= {1'b0, base[gx][ADDR_W-1:LO_W]} < g_area[gy].end_reg[END_W-1:LO_W];
              hi_eq_reg <= {1'b0, base[gx][ADDR_W-1:LO_W]} == g_area[gy].end_reg[END_W-1:LO_W];
              lo_lt_reg <= base[gx][LO_W-1:0] < g_area[gy].end_reg[LO_W-1:0];
            end
          end

          assign below_end[gx*AREAS+gy] = hi_lt_reg || (hi_eq_reg && lo_lt_reg);
        end
      end
    end
  endgenerate

  // two areas overlap when each begins below the end of the other
  reg overlap;

  integer x;
  integer y;

  always @* begin
    overlap = 1'b0;
    for (x = 0; x < AREAS; x = x + 1) begin
      for (y = x + 1; y < AREAS; y = y + 1) begin
        if (below_end[x*AREAS+y] && below_end[y*AREAS+x]) begin
          overlap = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bad_reg <= 1'b0;
    end else if (enable && (step_reg == V_DECIDE)) begin
      bad_reg <= fields_bad_reg || (past_top != {AREAS{1'b0}}) || overlap;
    end
  end

  assign done         = done_reg;
  assign bad          = bad_reg;
  assign geo_dnum     = dnum_reg;
  assign geo_m        = m_reg;
  assign geo_cnt_last = cnt_last_reg;
  assign geo_am       = am_reg;
  assign geo_md       = md_reg;
  assign geo_dk       = dk_reg;
  assign geo_wbase    = scr_limbs_reg;
  assign geo_zbase    = scr_limbs_reg + {{(MAT_W - KCNT_W - 1) {1'b0}}, job_k, 1'b0};

endmodule
