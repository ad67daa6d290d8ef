`include "frs_ks_defs.vh"

module frs_ks_setup_fetch #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24
) (
    input                        clk,
    input                        rst_n,
    input                        job_start,
    input                        stop,
    input  [ `FRS_KS_LOGN_W-1:0] job_log_n,
    input  [ `FRS_KS_LCNT_W-1:0] job_l,
    input  [ `FRS_KS_LCNT_W-1:0] job_kl,
    input  [ `FRS_KS_KCNT_W-1:0] job_k,
    input  [ `FRS_KS_AXI_AW-1:0] job_prm_addr,
    output                       prm_rd_valid,
    input                        prm_rd_ready,
    output [   `FRS_KS_RC_W-1:0] prm_rd_cmd,
    input                        prm_rdata_valid,
    input  [ `FRS_KS_AXI_DW-1:0] prm_rdata,
    output [                1:0] cap_we,
    output [  `FRS_KS_LID_W-1:0] cap_idx0,
    output [  `FRS_KS_LID_W-1:0] cap_idx1,
    output [  `FRS_KS_RES_W-1:0] cap_q0,
    output [  `FRS_KS_RES_W-1:0] cap_q1,
    output [  `FRS_KS_RES_W-1:0] cap_psi0,
    output [  `FRS_KS_RES_W-1:0] cap_psi1,
    output                       first_bad,
    output [    `FRS_KS_LID_W:0] first_pos,
    output [ `FRS_KS_LIMB_W-1:0] first_entry,
    output [`FRS_KS_CHECK_W-1:0] first_check,
    output                       done,
    output                       idle
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam CNT_W = IDX_W + 1;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam CHK_W = `FRS_KS_CHECK_W;
  localparam BEATS_W = `FRS_KS_BEATS_W;
  localparam integer P_BASE_INT = L_MAX;
  localparam [IDX_W-1:0] P_BASE = P_BASE_INT[IDX_W-1:0];
  // 2N - 1 as a mask of the modulus check
  localparam MASK_W = LOG_N_MAX + 1;

  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_CMD_A = 2'd1;
  localparam [1:0] F_CMD_B = 2'd2;
  localparam [1:0] F_BEATS = 2'd3;

  reg [1:0] state_reg;
  reg [LCNT_W-1:0] l_reg;
  reg [LCNT_W-1:0] kl_reg;
  reg [KCNT_W-1:0] k_reg;
  reg [MASK_W-1:0] mod_mask_reg;
  reg [AW-1:0] addr_a_reg;
  reg [AW-1:0] addr_b_reg;
  reg [LCNT_W-1:0] beats_a_reg;
  reg [LCNT_W-1:0] beats_b_reg;
  reg [LCNT_W-1:0] beat0_b_reg;

  // entries 0 to L - 1 and KL to KL + K - 1, read as the beats that hold them
  wire [LCNT_W-1:0] kl_last = job_kl + {1'b0, job_k} - 1'b1;

  always @(posedge clk) begin
    if (job_start) begin
      l_reg        <= job_l;
      kl_reg       <= job_kl;
      k_reg        <= job_k;
      mod_mask_reg <= ({{(MASK_W - 1) {1'b0}}, 1'b1} << (job_log_n + 5'd1)) - 1'b1;
      addr_a_reg   <= job_prm_addr;
      addr_b_reg   <= job_prm_addr + {{(AW - LCNT_W - 4) {1'b0}}, job_kl[LCNT_W-1:1], 5'b00000};
      beats_a_reg  <= (job_l >> 1) + {{(LCNT_W - 1) {1'b0}}, job_l[0]};
      beats_b_reg  <= (kl_last >> 1) - (job_kl >> 1) + 1'b1;
      beat0_b_reg  <= job_kl >> 1;
    end
  end

  reg [LCNT_W:0] got_reg;
  wire [LCNT_W:0] beat_total = {1'b0, beats_a_reg} + {1'b0, beats_b_reg};
  wire beat_take = prm_rdata_valid && (state_reg != F_IDLE) && (got_reg != beat_total) && !stop;
  wire beat_is_a = (got_reg < {1'b0, beats_a_reg});
  wire [LCNT_W:0] beat_entry = beat_is_a ? got_reg :
      got_reg - {1'b0, beats_a_reg} + {1'b0, beat0_b_reg};

  // a beat is registered, then its two entries are checked and stored
  reg cap_valid_reg;
  reg cap_is_a_reg;
  reg [LCNT_W:0] cap_beat_reg;
  reg [DW-1:0] cap_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= F_IDLE;
      got_reg       <= {(LCNT_W + 1) {1'b0}};
      cap_valid_reg <= 1'b0;
    end else if (stop) begin
      state_reg     <= F_IDLE;
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= beat_take;
      if (job_start) begin
        state_reg <= F_CMD_A;
        got_reg   <= {(LCNT_W + 1) {1'b0}};
      end else begin
        if (beat_take) begin
          got_reg <= got_reg + 1'b1;
        end
        case (state_reg)
          F_CMD_A: begin
            if (prm_rd_ready) begin
              state_reg <= F_CMD_B;
            end
          end
          F_CMD_B: begin
            if (prm_rd_ready) begin
              state_reg <= F_BEATS;
            end
          end
          F_BEATS: begin
            if ((got_reg == beat_total) && !cap_valid_reg) begin
              state_reg <= F_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
    if (beat_take) begin
      cap_is_a_reg <= beat_is_a;
      cap_beat_reg <= beat_entry;
      cap_data_reg <= prm_rdata;
    end
  end

  function [CHK_W-1:0] entry_check;
    input [127:0] entry;
    input [MASK_W-1:0] mask;
    reg q_big;
    reg psi_big;
    reg [RW-1:0] q;
    reg [RW-1:0] psi;
    begin
      q_big   = |entry[63:RW];
      psi_big = |entry[127:64+RW];
      q       = entry[RW-1:0];
      psi     = entry[64+RW-1:64];
      if (q_big || (q < 36'd3)) begin
        entry_check = `FRS_KS_CHK_Q_RANGE;
      end else if (!q[0]) begin
        entry_check = `FRS_KS_CHK_Q_EVEN;
      end else if ((q[MASK_W-1:0] & mask) != {{(MASK_W - 1) {1'b0}}, 1'b1}) begin
        entry_check = `FRS_KS_CHK_Q_MOD;
      end else if (psi_big || (psi <= 36'd1) || (psi >= q)) begin
        entry_check = `FRS_KS_CHK_PSI_RANGE;
      end else begin
        entry_check = `FRS_KS_CHK_NONE;
      end
    end
  endfunction

  // the two entries of the beat: slot of the store, position in the used order
  wire [LCNT_W+1:0] entry0 = {cap_beat_reg, 1'b0};
  wire [LCNT_W+1:0] entry1 = {cap_beat_reg, 1'b1};
  wire [LCNT_W+1:0] l_wide = {2'b00, l_reg};
  wire [LCNT_W+1:0] kl_wide = {2'b00, kl_reg};
  wire [LCNT_W+1:0] k_wide = {3'b000, k_reg};
  wire [LCNT_W+1:0] p_index0 = entry0 - kl_wide;
  wire [LCNT_W+1:0] p_index1 = entry1 - kl_wide;
  wire use0 = cap_valid_reg && (cap_is_a_reg ? (entry0 < l_wide) :
      ((entry0 >= kl_wide) && (p_index0 < k_wide)));
  wire use1 = cap_valid_reg && (cap_is_a_reg ? (entry1 < l_wide) :
      ((entry1 >= kl_wide) && (p_index1 < k_wide)));
  wire [CNT_W-1:0] pos0 = cap_is_a_reg ? entry0[CNT_W-1:0] : {1'b0, l_reg} + p_index0[CNT_W-1:0];
  wire [CNT_W-1:0] pos1 = cap_is_a_reg ? entry1[CNT_W-1:0] : {1'b0, l_reg} + p_index1[CNT_W-1:0];
  wire [CHK_W-1:0] chk0 = entry_check(cap_data_reg[127:0], mod_mask_reg);
  wire [CHK_W-1:0] chk1 = entry_check(cap_data_reg[255:128], mod_mask_reg);
  wire bad0 = use0 && (chk0 != `FRS_KS_CHK_NONE);
  wire bad1 = use1 && (chk1 != `FRS_KS_CHK_NONE);

  // entries arrive in order, so the first failure seen is the lowest entry
  reg first_bad_reg;
  reg [CNT_W-1:0] first_pos_reg;
  reg [LIMB_W-1:0] first_entry_reg;
  reg [CHK_W-1:0] first_chk_reg;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      first_bad_reg <= 1'b0;
    end else if (bad0 || bad1) begin
      first_bad_reg <= 1'b1;
    end
    if (!first_bad_reg) begin
      if (bad0) begin
        first_pos_reg   <= pos0;
        first_entry_reg <= {{(LIMB_W - LCNT_W - 2) {1'b0}}, entry0};
        first_chk_reg   <= chk0;
      end else if (bad1) begin
        first_pos_reg   <= pos1;
        first_entry_reg <= {{(LIMB_W - LCNT_W - 2) {1'b0}}, entry1};
        first_chk_reg   <= chk1;
      end
    end
  end

  // read commands
  reg [`FRS_KS_RC_W-1:0] rd_cmd;

  always @(*) begin
    rd_cmd = {`FRS_KS_RC_W{1'b0}};
    rd_cmd[`FRS_KS_RC_AREA] = `FRS_KS_AREA_PARAM;
    rd_cmd[`FRS_KS_RC_STEP] = `FRS_KS_STEP_SETUP;
    if (state_reg == F_CMD_B) begin
      rd_cmd[`FRS_KS_RC_ADDR]  = addr_b_reg;
      rd_cmd[`FRS_KS_RC_BEATS] = {{(BEATS_W - LCNT_W) {1'b0}}, beats_b_reg};
      rd_cmd[`FRS_KS_RC_LIMB]  = {{(LIMB_W - LCNT_W) {1'b0}}, kl_reg};
    end else begin
      rd_cmd[`FRS_KS_RC_ADDR]  = addr_a_reg;
      rd_cmd[`FRS_KS_RC_BEATS] = {{(BEATS_W - LCNT_W) {1'b0}}, beats_a_reg};
    end
  end

  assign prm_rd_valid = ((state_reg == F_CMD_A) || (state_reg == F_CMD_B)) && !stop;
  assign prm_rd_cmd = rd_cmd;

  assign cap_we = {use1, use0};
  assign cap_idx0 = cap_is_a_reg ? entry0[IDX_W-1:0] : P_BASE + p_index0[IDX_W-1:0];
  assign cap_idx1 = cap_is_a_reg ? entry1[IDX_W-1:0] : P_BASE + p_index1[IDX_W-1:0];
  assign cap_q0 = cap_data_reg[RW-1:0];
  assign cap_q1 = cap_data_reg[128+RW-1:128];
  assign cap_psi0 = cap_data_reg[64+RW-1:64];
  assign cap_psi1 = cap_data_reg[192+RW-1:192];

  assign first_bad = first_bad_reg;
  assign first_pos = first_pos_reg;
  assign first_entry = first_entry_reg;
  assign first_check = first_chk_reg;
  assign done = (state_reg == F_BEATS) && (got_reg == beat_total) && !cap_valid_reg;
  assign idle = (state_reg == F_IDLE) && !cap_valid_reg;

endmodule
