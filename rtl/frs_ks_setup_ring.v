`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_setup_ring (
    input                       clk,
    input                       rst_n,
    input                       start,
    input                       halt,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    input  [`FRS_KS_KCNT_W-1:0] job_alpha,
    input  [`FRS_KS_KCNT_W-1:0] cnt_last,
    input  [`FRS_KS_KCNT_W-1:0] spow_last,
    input                       it_valid,
    output                      it_take,
    input  [               2:0] it_kind,
    input  [ `FRS_KS_LID_W-1:0] it_slot,
    input  [ `FRS_KS_RES_W-1:0] it_q,
    input  [ `FRS_KS_RES_W-1:0] it_qinv,
    input  [ `FRS_KS_RES_W-1:0] it_r1,
    input  [ `FRS_KS_RES_W-1:0] it_r2,
    input  [ `FRS_KS_RES_W-1:0] it_opnd,
    input  [ `FRS_KS_RES_W-1:0] it_fac,
    input  [ `FRS_KS_LID_W-1:0] it_fidx,
    input  [               3:0] it_fcnt,
    input                       it_skip_en,
    input  [ `FRS_KS_LID_W-1:0] it_skip,
    input  [ `FRS_KS_MAT_W-1:0] it_addr,
    output [ `FRS_KS_LID_W-1:0] fac_idx,
    input  [ `FRS_KS_RES_W-1:0] fac_q,
    output [ `FRS_KS_LID_W-1:0] st_idx,
    output [ `FRS_KS_RES_W-1:0] st_data,
    output                      st_psim,
    output [               2:0] st_spow,
    output                      st_scale,
    output                      st_c1,
    output                      st_c2,
    output                      order_valid,
    output                      order_bad,
    output                      inv_valid,
    output                      inv_bad,
    output                      mat_we,
    output [ `FRS_KS_MAT_W-1:0] mat_addr,
    output [ `FRS_KS_RES_W-1:0] mat_data,
    output [   `FRS_KS_LID_W:0] psi_done,
    output [   `FRS_KS_LID_W:0] spow_done,
    output                      busy,
    output                      idle
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam CNT_W = IDX_W + 1;
  // one position per cycle of the multiply loop, so a result returns to its own position
  localparam POS = `FRS_MONT_LAT + 1;
  localparam POS_W = 4;
  localparam [POS_W-1:0] POS_LAST = POS - 1;
  localparam STEP_W = 6;
  localparam [STEP_W-1:0] EXP_LAST = 6'd35;

  localparam [2:0] K_PSI = 3'd0;
  localparam [2:0] K_SPOW = 3'd1;
  localparam [2:0] K_DHAT = 3'd2;
  localparam [2:0] K_PHAT = 3'd3;
  localparam [2:0] K_PINV = 3'd4;
  localparam [2:0] K_MAT = 3'd5;

  // phases, of which PSI uses the first two and SPOW and MAT the first
  localparam [2:0] PH_BF = 3'd0;
  localparam [2:0] PH_BR = 3'd1;
  localparam [2:0] PH_FS = 3'd2;
  localparam [2:0] PH_FM = 3'd3;
  localparam [2:0] PH_CK = 3'd4;
  localparam [2:0] PH_P1 = 3'd5;
  localparam [2:0] PH_P2 = 3'd6;
  localparam [2:0] PH_P3 = 3'd7;

  reg [POS_W-1:0] pos_reg;

  // contexts, one packed word a position, read through a span of 2^POS_W words
  localparam C_KIND = 0;
  localparam C_PHASE = C_KIND + 3;
  localparam C_CNT = C_PHASE + 3;
  localparam C_ACC = C_CNT + STEP_W;
  localparam C_AUX = C_ACC + RW;
  localparam C_Q = C_AUX + RW;
  localparam C_QINV = C_Q + RW;
  localparam C_R1 = C_QINV + RW;
  localparam C_R2 = C_R1 + RW;
  localparam C_EXP = C_R2 + RW;
  localparam C_FIDX = C_EXP + RW;
  localparam C_FLEFT = C_FIDX + IDX_W;
  localparam C_SKIP_EN = C_FLEFT + 4;
  localparam C_SKIP = C_SKIP_EN + 1;
  localparam C_SLOT = C_SKIP + IDX_W;
  localparam C_ADDR = C_SLOT + IDX_W;
  localparam CTX_W = C_ADDR + MAT_W;
  localparam SPAN = 1 << POS_W;

  reg  [  POS-1:0] valid_reg;
  reg  [CTX_W-1:0] ctx_reg                                         [ 0:POS-1];
  wire [CTX_W-1:0] ctx_span                                        [0:SPAN-1];
  wire [ SPAN-1:0] valid_span = {{(SPAN - POS) {1'b0}}, valid_reg};

  genvar g;
  generate
    for (g = 0; g < SPAN; g = g + 1) begin : g_span
      if (g < POS) begin : g_used
        assign ctx_span[g] = ctx_reg[g];
      end else begin : g_past
        assign ctx_span[g] = {CTX_W{1'b0}};
      end
    end
  endgenerate

  wire [ CTX_W-1:0] cur = ctx_span[pos_reg];
  wire              cur_valid = valid_span[pos_reg];
  wire [       2:0] cur_kind = cur[C_KIND+:3];
  wire [       2:0] cur_phase = cur[C_PHASE+:3];
  wire [STEP_W-1:0] cur_cnt = cur[C_CNT+:STEP_W];
  wire [    RW-1:0] cur_acc = cur[C_ACC+:RW];
  wire [    RW-1:0] cur_aux = cur[C_AUX+:RW];
  wire [    RW-1:0] cur_q = cur[C_Q+:RW];
  wire [    RW-1:0] cur_qinv = cur[C_QINV+:RW];
  wire [    RW-1:0] cur_r1 = cur[C_R1+:RW];
  wire [    RW-1:0] cur_r2 = cur[C_R2+:RW];
  wire [    RW-1:0] cur_exp = cur[C_EXP+:RW];
  wire [ IDX_W-1:0] cur_fidx = cur[C_FIDX+:IDX_W];
  wire [       3:0] cur_fleft = cur[C_FLEFT+:4];
  wire              cur_skip_en = cur[C_SKIP_EN];
  wire [ IDX_W-1:0] cur_skip = cur[C_SKIP+:IDX_W];
  wire [ IDX_W-1:0] cur_slot = cur[C_SLOT+:IDX_W];
  wire [ MAT_W-1:0] cur_addr = cur[C_ADDR+:MAT_W];

  // the multiplier
  reg               iss_valid_reg;
  reg  [    RW-1:0] iss_a_reg;
  reg  [    RW-1:0] iss_b_reg;
  reg  [    RW-1:0] iss_q_reg;
  reg  [    RW-1:0] iss_qinv_reg;
  reg  [ POS_W-1:0] iss_pos_reg;

  wire              mul_valid;
  wire [    RW-1:0] mul_p;
  wire [ POS_W-1:0] mul_pos;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(POS_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iss_valid_reg),
      .in_a     (iss_a_reg),
      .in_b     (iss_b_reg),
      .in_q     (iss_q_reg),
      .in_qinv  (iss_qinv_reg),
      .in_tag   (iss_pos_reg),
      .out_valid(mul_valid),
      .out_p    (mul_p),
      .out_tag  (mul_pos)
  );

  // next factor of a product, stepping over the excluded one
  function [IDX_W-1:0] fac_next;
    input [IDX_W-1:0] fidx;
    input skip_en;
    input [IDX_W-1:0] skip;
    reg [IDX_W-1:0] plus;
    begin
      plus = fidx + 1'b1;
      fac_next = (skip_en && (plus == skip)) ? plus + 1'b1 : plus;
    end
  endfunction

  wire              step = cur_valid && mul_valid && (mul_pos == pos_reg) && !halt;
  wire [    RW-1:0] res = mul_p;
  wire [    RW-1:0] shifted = cur_q >> job_log_n;
  wire [    RW-1:0] ninv = cur_q - shifted;
  wire [STEP_W-1:0] k_last = {2'b00, job_k} - 1'b1;
  wire [STEP_W-1:0] a_last = {2'b00, job_alpha} - 1'b1;
  wire [STEP_W-1:0] c_last = {2'b00, cnt_last} - 1'b1;
  wire [STEP_W-1:0] logn_last = {1'b0, job_log_n} - 1'b1;

  reg               fin;
  reg               iss;
  reg  [    RW-1:0] iss_a;
  reg  [    RW-1:0] iss_b;
  reg  [       2:0] phase_next;
  reg  [STEP_W-1:0] cnt_next;
  reg  [    RW-1:0] acc_next;
  reg  [    RW-1:0] aux_next;
  reg  [    RW-1:0] exp_next;
  reg  [ IDX_W-1:0] fidx_next;
  reg  [       3:0] fleft_next;
  reg               w_psim;
  reg  [       2:0] w_spow;
  reg               w_spow_fin;
  reg               w_scale;
  reg               w_c1;
  reg               w_c2;
  reg               w_order;
  reg               w_inv;
  reg               w_mat;

  always @(*) begin
    fin        = 1'b0;
    iss        = 1'b0;
    iss_a      = res;
    iss_b      = res;
    phase_next = cur_phase;
    cnt_next   = cur_cnt;
    acc_next   = cur_acc;
    aux_next   = cur_aux;
    exp_next   = cur_exp;
    fidx_next  = cur_fidx;
    fleft_next = cur_fleft;
    w_psim     = 1'b0;
    w_spow     = 3'b000;
    w_spow_fin = 1'b0;
    w_scale    = 1'b0;
    w_c1       = 1'b0;
    w_c2       = 1'b0;
    w_order    = 1'b0;
    w_inv      = 1'b0;
    w_mat      = 1'b0;
    if (step) begin
      case (cur_kind)
        // psi R, then log N squarings compared with -R
        K_PSI: begin
          if (cur_phase == PH_BF) begin
            w_psim     = 1'b1;
            aux_next   = cur_q - cur_r1;
            cnt_next   = logn_last;
            phase_next = PH_BR;
            iss        = 1'b1;
          end else if (cur_cnt == {STEP_W{1'b0}}) begin
            fin     = 1'b1;
            w_order = 1'b1;
          end else begin
            cnt_next = cur_cnt - 1'b1;
            iss = 1'b1;
          end
        end

        // 2^40 R^m for the start of a matrix product of m factors
        K_SPOW: begin
          w_spow = {cur_cnt == k_last, cur_cnt == c_last, cur_cnt == a_last};
          if (cur_cnt == {2'b00, spow_last}) begin
            fin        = 1'b1;
            w_spow_fin = 1'b1;
          end else begin
            cnt_next = cur_cnt + 1'b1;
            iss = 1'b1;
            iss_b = cur_r2;
          end
        end

        K_MAT: begin
          if (cur_fleft == 4'd0) begin
            fin   = 1'b1;
            w_mat = 1'b1;
          end else begin
            fleft_next = cur_fleft - 4'd1;
            fidx_next  = fac_next(cur_fidx, cur_skip_en, cur_skip);
            iss        = 1'b1;
            iss_a      = fac_q;
          end
        end

        // base, Fermat inverse, multiply-back check, scale
        default: begin
          case (cur_phase)
            PH_BF: begin
              phase_next = PH_BR;
              iss        = 1'b1;
              iss_b      = cur_r2;
            end
            PH_BR: begin
              iss = 1'b1;
              if (cur_fleft != 4'd0) begin
                fleft_next = cur_fleft - 4'd1;
                fidx_next = fac_next(cur_fidx, cur_skip_en, cur_skip);
                phase_next = PH_BF;
                iss_a = fac_q;
              end else begin
                aux_next = res;
                cnt_next = EXP_LAST;
                phase_next = PH_FS;
                iss_a = cur_r1;
                iss_b = cur_r1;
              end
            end
            PH_FS: begin
              phase_next = PH_FM;
              iss        = 1'b1;
              iss_b      = cur_exp[RW-1] ? cur_aux : cur_r1;
            end
            PH_FM: begin
              exp_next = {cur_exp[RW-2:0], 1'b0};
              iss = 1'b1;
              if (cur_cnt != {STEP_W{1'b0}}) begin
                cnt_next   = cur_cnt - 1'b1;
                phase_next = PH_FS;
              end else begin
                acc_next = res;
                phase_next = PH_CK;
                iss_b = cur_aux;
              end
            end
            PH_CK: begin
              w_inv      = 1'b1;
              w_c2       = (cur_kind == K_PINV);
              aux_next   = ninv;
              phase_next = PH_P1;
              iss        = 1'b1;
              iss_a      = cur_acc;
              iss_b      = cur_r2;
            end
            PH_P1: begin
              if (cur_kind == K_PINV) begin
                fin  = 1'b1;
                w_c1 = 1'b1;
              end else begin
                phase_next = PH_P2;
                iss        = 1'b1;
                iss_a      = cur_aux;
              end
            end
            PH_P2: begin
              if (cur_kind == K_DHAT) begin
                fin     = 1'b1;
                w_scale = 1'b1;
              end else begin
                phase_next = PH_P3;
                iss        = 1'b1;
                iss_b      = cur_r2;
              end
            end
            default: begin
              fin     = 1'b1;
              w_scale = 1'b1;
            end
          endcase
        end
      endcase
    end
  end

  // a free position takes the next item and issues its first product
  wire             take = (!cur_valid || fin) && it_valid && !halt;
  wire [IDX_W-1:0] it_fnext = fac_next(it_fidx, it_skip_en, it_skip);
  wire             it_nofac = (it_fcnt == 4'd0);
  reg  [   RW-1:0] load_a;
  reg  [   RW-1:0] load_b;
  reg  [      2:0] load_phase;

  always @(*) begin
    load_a     = it_fac;
    load_b     = it_r1;
    load_phase = PH_BF;
    case (it_kind)
      K_PSI: begin
        load_a = it_opnd;
        load_b = it_r2;
      end
      K_SPOW: begin
        load_a = {{(RW - 5) {1'b0}}, 5'd16};
        load_b = it_r2;
      end
      K_MAT: begin
        load_a = it_nofac ? it_opnd : it_fac;
        load_b = it_nofac ? it_r1 : it_opnd;
      end
      default: begin
        if (it_nofac) begin
          load_a     = it_r1;
          load_phase = PH_FS;
        end
      end
    endcase
  end

  wire it_inv = (it_kind == K_DHAT) || (it_kind == K_PHAT) || (it_kind == K_PINV);

  // context written back at its own position
  reg [CTX_W-1:0] ctx_next;

  always @(*) begin
    ctx_next = cur;
    if (take) begin
      ctx_next[C_KIND+:3]     = it_kind;
      ctx_next[C_PHASE+:3]    = load_phase;
      ctx_next[C_CNT+:STEP_W] = it_inv ? EXP_LAST : {STEP_W{1'b0}};
      ctx_next[C_AUX+:RW]     = it_r1;
      ctx_next[C_Q+:RW]       = it_q;
      ctx_next[C_QINV+:RW]    = it_qinv;
      ctx_next[C_R1+:RW]      = it_r1;
      ctx_next[C_R2+:RW]      = it_r2;
      ctx_next[C_EXP+:RW]     = it_q - 36'd2;
      ctx_next[C_FIDX+:IDX_W] = it_fnext;
      ctx_next[C_FLEFT+:4]    = it_nofac ? 4'd0 : it_fcnt - 4'd1;
      ctx_next[C_SKIP_EN]     = it_skip_en;
      ctx_next[C_SKIP+:IDX_W] = it_skip;
      ctx_next[C_SLOT+:IDX_W] = it_slot;
      ctx_next[C_ADDR+:MAT_W] = it_addr;
    end else begin
      ctx_next[C_PHASE+:3]    = phase_next;
      ctx_next[C_CNT+:STEP_W] = cnt_next;
      ctx_next[C_ACC+:RW]     = acc_next;
      ctx_next[C_AUX+:RW]     = aux_next;
      ctx_next[C_EXP+:RW]     = exp_next;
      ctx_next[C_FIDX+:IDX_W] = fidx_next;
      ctx_next[C_FLEFT+:4]    = fleft_next;
    end
  end

  generate
    for (g = 0; g < POS; g = g + 1) begin : g_ctx
      localparam [POS_W-1:0] G = g;
      always @(posedge clk) begin
        if ((take || step) && (pos_reg == G)) begin
          ctx_reg[g] <= ctx_next;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || halt) begin
          valid_reg[g] <= 1'b0;
        end else if (pos_reg == G) begin
          if (take) begin
            valid_reg[g] <= 1'b1;
          end else if (fin) begin
            valid_reg[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    iss_a_reg    <= take ? load_a : iss_a;
    iss_b_reg    <= take ? load_b : iss_b;
    iss_q_reg    <= take ? it_q : cur_q;
    iss_qinv_reg <= take ? it_qinv : cur_qinv;
    iss_pos_reg  <= pos_reg;
  end

  // writes, one cycle after the result
  reg             st_psim_reg;
  reg [      2:0] st_spow_reg;
  reg             st_scale_reg;
  reg             st_c1_reg;
  reg             st_c2_reg;
  reg             order_valid_reg;
  reg             inv_valid_reg;
  reg             mat_we_reg;
  reg             spow_fin_reg;
  reg [IDX_W-1:0] st_idx_reg;
  reg [   RW-1:0] st_data_reg;
  reg             order_bad_reg;
  reg             inv_bad_reg;
  reg [MAT_W-1:0] mat_addr_reg;
  reg [CNT_W-1:0] psi_done_reg;
  reg [CNT_W-1:0] spow_done_reg;
  reg [      3:0] inflight_reg;

  always @(posedge clk) begin
    st_idx_reg    <= cur_slot;
    st_data_reg   <= w_c2 ? cur_acc : res;
    order_bad_reg <= (res != cur_aux);
    inv_bad_reg   <= (res != cur_r1);
    mat_addr_reg  <= cur_addr;
  end

  // the position count runs on through a halt, so products still in flight return in step
  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= {POS_W{1'b0}};
    end else begin
      pos_reg <= (pos_reg == POS_LAST) ? {POS_W{1'b0}} : pos_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      iss_valid_reg   <= 1'b0;
      st_psim_reg     <= 1'b0;
      st_spow_reg     <= 3'b000;
      st_scale_reg    <= 1'b0;
      st_c1_reg       <= 1'b0;
      st_c2_reg       <= 1'b0;
      order_valid_reg <= 1'b0;
      inv_valid_reg   <= 1'b0;
      mat_we_reg      <= 1'b0;
      spow_fin_reg    <= 1'b0;
      psi_done_reg    <= {CNT_W{1'b0}};
      spow_done_reg   <= {CNT_W{1'b0}};
    end else begin
      iss_valid_reg   <= take || iss;
      st_psim_reg     <= w_psim;
      st_spow_reg     <= w_spow;
      st_scale_reg    <= w_scale;
      st_c1_reg       <= w_c1;
      st_c2_reg       <= w_c2;
      order_valid_reg <= w_order;
      inv_valid_reg   <= w_inv;
      mat_we_reg      <= w_mat;
      spow_fin_reg    <= w_spow_fin;
      // counted once the store holds the values
      if (start) begin
        psi_done_reg  <= {CNT_W{1'b0}};
        spow_done_reg <= {CNT_W{1'b0}};
      end else if (order_valid_reg) begin
        psi_done_reg <= psi_done_reg + 1'b1;
      end else if (spow_fin_reg) begin
        spow_done_reg <= spow_done_reg + 1'b1;
      end
    end
  end

  // products in flight, kept across a halt so that idle waits for them
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 4'd0;
    end else if (iss_valid_reg && !mul_valid) begin
      inflight_reg <= inflight_reg + 4'd1;
    end else if (!iss_valid_reg && mul_valid) begin
      inflight_reg <= inflight_reg - 4'd1;
    end
  end

  wire pending = st_psim_reg || (|st_spow_reg) || st_scale_reg || st_c1_reg || st_c2_reg
      || order_valid_reg || inv_valid_reg || mat_we_reg || spow_fin_reg;

  assign it_take = take;
  assign fac_idx = cur_fidx;

  assign st_idx = st_idx_reg;
  assign st_data = st_data_reg;
  assign st_psim = st_psim_reg;
  assign st_spow = st_spow_reg;
  assign st_scale = st_scale_reg;
  assign st_c1 = st_c1_reg;
  assign st_c2 = st_c2_reg;
  assign order_valid = order_valid_reg;
  assign order_bad = order_bad_reg;
  assign inv_valid = inv_valid_reg;
  assign inv_bad = inv_bad_reg;
  assign mat_we = mat_we_reg;
  assign mat_addr = mat_addr_reg;
  assign mat_data = st_data_reg;
  assign psi_done = psi_done_reg;
  assign spow_done = spow_done_reg;
  assign busy = (|valid_reg) || pending;
  assign idle = !busy && !iss_valid_reg && (inflight_reg == 4'd0);

endmodule
