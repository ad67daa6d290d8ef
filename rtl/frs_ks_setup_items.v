`include "frs_ks_defs.vh"

module frs_ks_setup_items #(
    parameter L_MAX = 24
) (
    input                       clk,
    input                       rst_n,
    input                       start,
    input                       halt,
    input  [`FRS_KS_LCNT_W-1:0] job_l,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    input  [`FRS_KS_KCNT_W-1:0] job_alpha,
    input  [   `FRS_KS_LID_W:0] psi_count,
    input                       full,
    input                       spow_ready,
    output [ `FRS_KS_LID_W-1:0] gen_idx,
    input  [ `FRS_KS_RES_W-1:0] gen_q,
    input  [ `FRS_KS_RES_W-1:0] gen_qinv,
    input  [ `FRS_KS_RES_W-1:0] gen_r1,
    input  [ `FRS_KS_RES_W-1:0] gen_r2,
    input  [ `FRS_KS_RES_W-1:0] gen_psi,
    input  [ `FRS_KS_RES_W-1:0] gen_sa,
    input  [ `FRS_KS_RES_W-1:0] gen_sc,
    input  [ `FRS_KS_RES_W-1:0] gen_sk,
    output [ `FRS_KS_LID_W-1:0] gen_fac_idx,
    input  [ `FRS_KS_RES_W-1:0] gen_fac_q,
    output                      it_valid,
    input                       it_take,
    output [               2:0] it_kind,
    output [ `FRS_KS_LID_W-1:0] it_slot,
    output [ `FRS_KS_RES_W-1:0] it_q,
    output [ `FRS_KS_RES_W-1:0] it_qinv,
    output [ `FRS_KS_RES_W-1:0] it_r1,
    output [ `FRS_KS_RES_W-1:0] it_r2,
    output [ `FRS_KS_RES_W-1:0] it_opnd,
    output [ `FRS_KS_RES_W-1:0] it_fac,
    output [ `FRS_KS_LID_W-1:0] it_fidx,
    output [               3:0] it_fcnt,
    output                      it_skip_en,
    output [ `FRS_KS_LID_W-1:0] it_skip,
    output [ `FRS_KS_MAT_W-1:0] it_addr,
    output                      busy
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam CNT_W = IDX_W + 1;
  localparam integer P_BASE_INT = L_MAX;
  localparam [IDX_W-1:0] P_BASE = P_BASE_INT[IDX_W-1:0];

  // item kinds, shared with the ring
  localparam [2:0] K_PSI = 3'd0;
  localparam [2:0] K_SPOW = 3'd1;
  localparam [2:0] K_DHAT = 3'd2;
  localparam [2:0] K_PHAT = 3'd3;
  localparam [2:0] K_PINV = 3'd4;
  localparam [2:0] K_MAT = 3'd5;

  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_PSI = 3'd1;
  localparam [2:0] G_SPOW = 3'd2;
  localparam [2:0] G_DHAT = 3'd3;
  localparam [2:0] G_PHAT = 3'd4;
  localparam [2:0] G_PINV = 3'd5;
  localparam [2:0] G_MAT = 3'd6;
  localparam [2:0] G_MD = 3'd7;

  reg [2:0] phase_reg;
  reg [CNT_W-1:0] pos_reg;
  reg [CNT_W-1:0] lo_reg;
  reg [3:0] cnt_reg;
  reg [3:0] src_reg;
  reg [CNT_W-1:0] tgt_reg;
  reg [3:0] part_reg;
  reg [MAT_W-1:0] addr_reg;

  wire [CNT_W-1:0] l_w = {1'b0, job_l};
  wire [CNT_W-1:0] k_w = {2'b00, job_k};
  wire [CNT_W-1:0] used_n = l_w + k_w;
  wire [3:0] k_last = job_k - 4'd1;

  // next digit
  wire [CNT_W-1:0] lo_after = lo_reg + {2'b00, job_alpha};
  wire [CNT_W-1:0] rest_after = l_w - lo_after;
  wire [3:0] cnt_after = (rest_after < {2'b00, job_alpha}) ? rest_after[3:0] : job_alpha;
  wire digit_last = (lo_after >= l_w);
  wire [3:0] cnt_first = (l_w < {2'b00, job_alpha}) ? job_l[3:0] : job_alpha;

  wire [CNT_W-1:0] pos_after = pos_reg + 1'b1;
  wire src_last = (src_reg == cnt_reg - 4'd1);
  wire [CNT_W-1:0] tgt_count = used_n - {2'b00, cnt_reg};
  wire tgt_last = (tgt_reg + 1'b1 == tgt_count);

  // current item, whose slot and factor indices stay below 32
  reg [2:0] kind;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CNT_W-1:0] slot;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CNT_W-1:0] f_lo;
  reg [3:0] fcnt;
  reg skip_en;
  reg [CNT_W-1:0] skip;
  reg [1:0] start_sel;

  wire [CNT_W-1:0] pos_slot = (pos_reg < l_w) ? pos_reg : {1'b0, P_BASE} + pos_reg - l_w;
  wire [CNT_W-1:0] tgt_q = tgt_reg - k_w;
  wire [CNT_W-1:0] tgt_slot = (tgt_reg < k_w) ? {1'b0, P_BASE} + tgt_reg :
      ((tgt_q < lo_reg) ? tgt_q : tgt_q + {2'b00, cnt_reg});

  always @(*) begin
    kind = K_PSI;
    slot = pos_slot;
    f_lo = lo_reg;
    fcnt = 4'd0;
    skip_en = 1'b0;
    skip = lo_reg + {2'b00, src_reg};
    start_sel = 2'd0;
    case (phase_reg)
      G_SPOW: begin
        kind = K_SPOW;
      end
      G_DHAT: begin
        kind = K_DHAT;
        slot = lo_reg + {2'b00, src_reg};
        fcnt = cnt_reg - 4'd1;
        skip_en = 1'b1;
      end
      G_PHAT: begin
        kind = K_PHAT;
        slot = {1'b0, P_BASE} + pos_reg;
        f_lo = {1'b0, P_BASE};
        fcnt = k_last;
        skip_en = 1'b1;
        skip = {1'b0, P_BASE} + pos_reg;
      end
      G_PINV: begin
        kind = K_PINV;
        slot = pos_reg;
        f_lo = {1'b0, P_BASE};
        fcnt = job_k;
      end
      G_MAT: begin
        kind = K_MAT;
        slot = tgt_slot;
        fcnt = cnt_reg - 4'd1;
        skip_en = 1'b1;
        start_sel = (cnt_reg == job_alpha) ? 2'd0 : 2'd1;
      end
      G_MD: begin
        kind = K_MAT;
        slot = pos_reg;
        f_lo = {1'b0, P_BASE};
        fcnt = k_last;
        skip_en = 1'b1;
        skip = {1'b0, P_BASE} + {2'b00, part_reg};
        start_sel = 2'd2;
      end
      default: begin
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CNT_W-1:0] fidx0 = (skip_en && (f_lo == skip)) ? f_lo + 1'b1 : f_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  // item buffer
  wire gated = (phase_reg == G_MAT) || (phase_reg == G_MD);
  wire active = (phase_reg != G_IDLE) && (!gated || spow_ready) && !halt;
  reg buf_valid_reg;
  wire load = active && (!buf_valid_reg || it_take);

  reg [2:0] kind_reg;
  reg [IDX_W-1:0] slot_reg;
  reg [RW-1:0] q_reg;
  reg [RW-1:0] qinv_reg;
  reg [RW-1:0] r1_reg;
  reg [RW-1:0] r2_reg;
  reg [RW-1:0] opnd_reg;
  reg [RW-1:0] fac_reg;
  reg [IDX_W-1:0] fidx_reg;
  reg [3:0] fcnt_reg;
  reg skip_en_reg;
  reg [IDX_W-1:0] skip_reg;
  reg [MAT_W-1:0] item_addr_reg;

  always @(posedge clk) begin
    if (load) begin
      kind_reg      <= kind;
      slot_reg      <= slot[IDX_W-1:0];
      q_reg         <= gen_q;
      qinv_reg      <= gen_qinv;
      r1_reg        <= gen_r1;
      r2_reg        <= gen_r2;
      fac_reg       <= gen_fac_q;
      fidx_reg      <= fidx0[IDX_W-1:0];
      fcnt_reg      <= fcnt;
      skip_en_reg   <= skip_en;
      skip_reg      <= skip[IDX_W-1:0];
      item_addr_reg <= addr_reg;
      case (start_sel)
        2'd0: opnd_reg <= (phase_reg == G_MAT) ? gen_sa : gen_psi;
        2'd1: opnd_reg <= gen_sc;
        default: opnd_reg <= gen_sk;
      endcase
    end
  end

  // walk over the items
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= G_IDLE;
      pos_reg       <= {CNT_W{1'b0}};
      lo_reg        <= {CNT_W{1'b0}};
      cnt_reg       <= 4'd0;
      src_reg       <= 4'd0;
      tgt_reg       <= {CNT_W{1'b0}};
      part_reg      <= 4'd0;
      addr_reg      <= {MAT_W{1'b0}};
      buf_valid_reg <= 1'b0;
    end else if (halt) begin
      phase_reg     <= G_IDLE;
      buf_valid_reg <= 1'b0;
    end else if (start) begin
      phase_reg     <= (psi_count != {CNT_W{1'b0}}) ? G_PSI : (full ? G_SPOW : G_IDLE);
      pos_reg       <= {CNT_W{1'b0}};
      lo_reg        <= {CNT_W{1'b0}};
      cnt_reg       <= cnt_first;
      src_reg       <= 4'd0;
      tgt_reg       <= {CNT_W{1'b0}};
      part_reg      <= 4'd0;
      addr_reg      <= {MAT_W{1'b0}};
      buf_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        buf_valid_reg <= 1'b1;
      end else if (it_take) begin
        buf_valid_reg <= 1'b0;
      end

      if (load) begin
        case (phase_reg)
          G_PSI: begin
            pos_reg <= pos_after;
            if (pos_after == psi_count) begin
              pos_reg   <= {CNT_W{1'b0}};
              phase_reg <= full ? G_SPOW : G_IDLE;
            end
          end
          G_SPOW: begin
            pos_reg <= pos_after;
            if (pos_after == used_n) begin
              pos_reg   <= {CNT_W{1'b0}};
              phase_reg <= G_DHAT;
            end
          end
          G_DHAT: begin
            src_reg <= src_reg + 4'd1;
            if (src_last) begin
              src_reg <= 4'd0;
              lo_reg  <= lo_after;
              cnt_reg <= cnt_after;
              if (digit_last) begin
                lo_reg    <= {CNT_W{1'b0}};
                cnt_reg   <= cnt_first;
                phase_reg <= G_PHAT;
              end
            end
          end
          G_PHAT: begin
            pos_reg <= pos_after;
            if (pos_after == k_w) begin
              pos_reg   <= {CNT_W{1'b0}};
              phase_reg <= G_PINV;
            end
          end
          G_PINV: begin
            pos_reg <= pos_after;
            if (pos_after == l_w) begin
              pos_reg   <= {CNT_W{1'b0}};
              phase_reg <= G_MAT;
            end
          end
          G_MAT: begin
            addr_reg <= addr_reg + 1'b1;
            src_reg  <= src_reg + 4'd1;
            if (src_last) begin
              src_reg <= 4'd0;
              tgt_reg <= tgt_reg + 1'b1;
              if (tgt_last) begin
                tgt_reg <= {CNT_W{1'b0}};
                lo_reg  <= lo_after;
                cnt_reg <= cnt_after;
                if (digit_last) begin
                  phase_reg <= G_MD;
                end
              end
            end
          end
          G_MD: begin
            addr_reg <= addr_reg + 1'b1;
            part_reg <= part_reg + 4'd1;
            if (part_reg == k_last) begin
              part_reg <= 4'd0;
              pos_reg  <= pos_after;
              if (pos_after == l_w) begin
                phase_reg <= G_IDLE;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign gen_idx = slot[IDX_W-1:0];
  assign gen_fac_idx = fidx0[IDX_W-1:0];

  assign it_valid = buf_valid_reg;
  assign it_kind = kind_reg;
  assign it_slot = slot_reg;
  assign it_q = q_reg;
  assign it_qinv = qinv_reg;
  assign it_r1 = r1_reg;
  assign it_r2 = r2_reg;
  assign it_opnd = opnd_reg;
  assign it_fac = fac_reg;
  assign it_fidx = fidx_reg;
  assign it_fcnt = fcnt_reg;
  assign it_skip_en = skip_en_reg;
  assign it_skip = skip_reg;
  assign it_addr = item_addr_reg;
  assign busy = (phase_reg != G_IDLE) || buf_valid_reg;

endmodule
