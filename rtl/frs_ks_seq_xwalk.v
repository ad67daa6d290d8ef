`include "frs_ks_defs.vh"

module frs_ks_seq_xwalk (
    input                       clk,
    input                       rst_n,
    input                       enable,
    input                       start,
    input                       advance,
    input  [`FRS_KS_LCNT_W-1:0] job_l,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    input  [`FRS_KS_KCNT_W-1:0] job_alpha,
    input  [`FRS_KS_LCNT_W-1:0] job_dnum,
    input  [`FRS_KS_LCNT_W+1:0] geo_m,
    output                      emit,
    output                      done,
    output [               2:0] pos_phase,
    output [`FRS_KS_LCNT_W-1:0] pos_i,
    output [`FRS_KS_LCNT_W-1:0] pos_j,
    output [`FRS_KS_KCNT_W-1:0] pos_k,
    output                      pos_c,
    output [`FRS_KS_LCNT_W-1:0] pos_di,
    output [ `FRS_KS_MAT_W-1:0] pos_jm,
    output [ `FRS_KS_MAT_W-1:0] pos_j1k,
    output [ `FRS_KS_MAT_W-1:0] pos_j1l,
    output [`FRS_KS_LCNT_W+1:0] pos_hi,
    output [ `FRS_KS_LID_W-1:0] lid
);

  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam SUM_W = LCNT_W + 2;
  localparam LID_W = `FRS_KS_LID_W;

  // positions of the transform order
  localparam [2:0] XW_IDLE = 3'd0;
  localparam [2:0] XW_Y = 3'd1;
  localparam [2:0] XW_P = 3'd2;
  localparam [2:0] XW_NEXT = 3'd3;
  localparam [2:0] XW_ACC = 3'd4;
  localparam [2:0] XW_Q = 3'd5;
  localparam [2:0] XW_Z = 3'd6;
  localparam [2:0] XW_END = 3'd7;

  reg [2:0] phase_reg;
  reg [LCNT_W-1:0] i_reg;
  reg [LCNT_W-1:0] j_reg;
  reg [KCNT_W-1:0] k_reg;
  reg c_reg;
  reg [LCNT_W-1:0] di_reg;
  reg [KCNT_W-1:0] dpos_reg;
  reg [MAT_W-1:0] jm_reg;
  reg [MAT_W-1:0] j1k_reg;
  reg [MAT_W-1:0] j1l_reg;
  reg [SUM_W-1:0] hi_reg;

  wire [LCNT_W-1:0] l_last = job_l - 1'b1;
  wire [LCNT_W-1:0] dnum_last = job_dnum - 1'b1;
  wire [KCNT_W-1:0] k_last = job_k - 1'b1;
  wire [KCNT_W-1:0] alpha_last = job_alpha - 1'b1;
  wire one_digit = (job_dnum == {{(LCNT_W - 1) {1'b0}}, 1'b1});

  wire [MAT_W-1:0] m_ext = {{(MAT_W - SUM_W) {1'b0}}, geo_m};
  wire [MAT_W-1:0] k_ext = {{(MAT_W - KCNT_W) {1'b0}}, job_k};
  wire [MAT_W-1:0] l_ext = {{(MAT_W - LCNT_W) {1'b0}}, job_l};
  wire [SUM_W-1:0] l_sum = {2'b00, job_l};
  wire [SUM_W-1:0] alpha_sum = {{(SUM_W - KCNT_W) {1'b0}}, job_alpha};
  wire [SUM_W-1:0] hi_first = (alpha_sum < l_sum) ? alpha_sum : l_sum;
  wire [SUM_W-1:0] hi_step = hi_reg + alpha_sum;
  wire [SUM_W-1:0] hi_next = (hi_step < l_sum) ? hi_step : l_sum;

  // Q positions skip the target's own digit, and E_(1,q_0), which went out in step 2
  wire q_skip = (j_reg == di_reg) || ((i_reg == {LCNT_W{1'b0}})
      && (j_reg == {{(LCNT_W - 1) {1'b0}}, 1'b1}));

  reg emit_now;

  always @* begin
    case (phase_reg)
      XW_Y, XW_P, XW_ACC, XW_Z: emit_now = 1'b1;
      XW_NEXT: emit_now = (k_reg != k_last) || !one_digit;
      XW_Q: emit_now = !q_skip;
      default: emit_now = 1'b0;
    endcase
  end

  wire live = (phase_reg != XW_IDLE) && (phase_reg != XW_END);
  wire step = live && (emit_now ? advance : 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= XW_IDLE;
      i_reg     <= {LCNT_W{1'b0}};
      j_reg     <= {LCNT_W{1'b0}};
      k_reg     <= {KCNT_W{1'b0}};
      c_reg     <= 1'b0;
      di_reg    <= {LCNT_W{1'b0}};
      dpos_reg  <= {KCNT_W{1'b0}};
      jm_reg    <= {MAT_W{1'b0}};
      j1k_reg   <= {MAT_W{1'b0}};
      j1l_reg   <= {MAT_W{1'b0}};
      hi_reg    <= {SUM_W{1'b0}};
    end else if (!enable) begin
      phase_reg <= XW_IDLE;
    end else if (start) begin
      phase_reg <= XW_Y;
      i_reg     <= {LCNT_W{1'b0}};
      j_reg     <= {LCNT_W{1'b0}};
      k_reg     <= {KCNT_W{1'b0}};
      c_reg     <= 1'b0;
      di_reg    <= {LCNT_W{1'b0}};
      dpos_reg  <= {KCNT_W{1'b0}};
      jm_reg    <= {MAT_W{1'b0}};
      j1k_reg   <= k_ext;
      j1l_reg   <= l_ext;
      hi_reg    <= hi_first;
    end else if (step) begin
      case (phase_reg)
        XW_Y: begin
          if (i_reg == l_last) begin
            phase_reg <= XW_P;
            i_reg     <= {LCNT_W{1'b0}};
          end else begin
            i_reg <= i_reg + 1'b1;
          end
        end
        XW_P: begin
          if (j_reg == dnum_last) begin
            phase_reg <= XW_NEXT;
          end else begin
            j_reg   <= j_reg + 1'b1;
            jm_reg  <= jm_reg + m_ext;
            j1k_reg <= j1k_reg + k_ext;
          end
        end
        XW_NEXT: begin
          phase_reg <= XW_ACC;
          c_reg     <= 1'b0;
        end
        XW_ACC: begin
          if (!c_reg) begin
            c_reg <= 1'b1;
          end else if (k_reg != k_last) begin
            // the next target's first limb went out before these two
            k_reg <= k_reg + 1'b1;
            c_reg <= 1'b0;
            if (one_digit) begin
              phase_reg <= XW_NEXT;
            end else begin
              phase_reg <= XW_P;
              j_reg     <= {{(LCNT_W - 1) {1'b0}}, 1'b1};
              jm_reg    <= m_ext;
              j1k_reg   <= k_ext + k_ext;
            end
          end else begin
            phase_reg <= XW_Q;
            c_reg     <= 1'b0;
            j_reg     <= {LCNT_W{1'b0}};
            jm_reg    <= {MAT_W{1'b0}};
            j1l_reg   <= l_ext;
            hi_reg    <= hi_first;
          end
        end
        XW_Q: begin
          if (j_reg == dnum_last) begin
            phase_reg <= XW_Z;
            c_reg     <= 1'b0;
          end else begin
            j_reg   <= j_reg + 1'b1;
            jm_reg  <= jm_reg + m_ext;
            j1l_reg <= j1l_reg + l_ext;
            hi_reg  <= hi_next;
          end
        end
        XW_Z: begin
          if (!c_reg) begin
            c_reg <= 1'b1;
          end else if (i_reg == l_last) begin
            phase_reg <= XW_END;
          end else begin
            phase_reg <= XW_Q;
            c_reg     <= 1'b0;
            i_reg     <= i_reg + 1'b1;
            j_reg     <= {LCNT_W{1'b0}};
            jm_reg    <= {MAT_W{1'b0}};
            j1l_reg   <= l_ext;
            hi_reg    <= hi_first;
            if (dpos_reg == alpha_last) begin
              di_reg   <= di_reg + 1'b1;
              dpos_reg <= {KCNT_W{1'b0}};
            end else begin
              dpos_reg <= dpos_reg + 1'b1;
            end
          end
        end
        default: phase_reg <= phase_reg;
      endcase
    end
  end

  // limb id of the position
  reg [LID_W-1:0] lid_now;

  always @* begin
    case (phase_reg)
      XW_P, XW_ACC: lid_now = `FRS_KS_LID_P + {{(LID_W - KCNT_W) {1'b0}}, k_reg};
      XW_NEXT: begin
        if (k_reg != k_last) begin
          lid_now = `FRS_KS_LID_P + {{(LID_W - KCNT_W) {1'b0}}, k_reg} + 1'b1;
        end else begin
          lid_now = {LID_W{1'b0}};
        end
      end
      default: lid_now = i_reg;
    endcase
  end

  assign emit      = live && emit_now;
  assign done      = (phase_reg == XW_END);
  assign pos_phase = phase_reg;
  assign pos_i     = i_reg;
  assign pos_j     = j_reg;
  assign pos_k     = k_reg;
  assign pos_c     = c_reg;
  assign pos_di    = di_reg;
  assign pos_jm    = jm_reg;
  assign pos_j1k   = j1k_reg;
  assign pos_j1l   = j1l_reg;
  assign pos_hi    = hi_reg;
  assign lid       = lid_now;

endmodule
