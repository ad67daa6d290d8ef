`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_setup #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8
) (
    input                         clk,
    input                         rst_n,
    input                         job_start,
    input                         stop,
    input  [  `FRS_KS_LOGN_W-1:0] job_log_n,
    input  [  `FRS_KS_LCNT_W-1:0] job_l,
    input  [  `FRS_KS_LCNT_W-1:0] job_kl,
    input  [  `FRS_KS_KCNT_W-1:0] job_k,
    input  [  `FRS_KS_KCNT_W-1:0] job_alpha,
    input  [  `FRS_KS_LCNT_W-1:0] job_dnum,
    input  [  `FRS_KS_AXI_AW-1:0] job_prm_addr,
    output                        setup_done,
    output                        setup_fail,
    output [  `FRS_KS_LIMB_W-1:0] setup_fail_limb,
    output [ `FRS_KS_CHECK_W-1:0] setup_fail_check,
    output                        prm_rd_valid,
    input                         prm_rd_ready,
    output [    `FRS_KS_RC_W-1:0] prm_rd_cmd,
    input                         prm_rdata_valid,
    output                        prm_rdata_ready,
    input  [  `FRS_KS_AXI_DW-1:0] prm_rdata,
    input  [   `FRS_KS_LID_W-1:0] lt_lid_x,
    output [    `FRS_KS_LR_W-1:0] lt_rec_x,
    input  [   `FRS_KS_LID_W-1:0] lt_lid_m,
    output [    `FRS_KS_LR_W-1:0] lt_rec_m,
    input  [   `FRS_KS_LID_W-1:0] lt_lid_s,
    output [    `FRS_KS_LR_W-1:0] lt_rec_s,
    input  [   `FRS_KS_LID_W-1:0] lt_lid_t,
    output [    `FRS_KS_LR_W-1:0] lt_rec_t,
    input                         mat_rd_en,
    input  [   `FRS_KS_MAT_W-1:0] mat_rd_addr,
    output [   `FRS_KS_RES_W-1:0] mat_rd_data,
    input                         tb_valid,
    output                        tb_ready,
    input  [   `FRS_KS_LID_W-1:0] tb_lid,
    output                        tw_wr_en,
    output                        tw_wr_buf,
    output                        tw_wr_hi,
    output [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    output [   `FRS_KS_RES_W-1:0] tw_wr_data,
    output                        tw_built,
    input                         tw_freed,
    output                        setup_idle
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam CNT_W = IDX_W + 1;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam CHK_W = `FRS_KS_CHECK_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam NREC = L_MAX + K_MAX;
  localparam MAT_DEPTH = L_MAX * (L_MAX + K_MAX - 1) + K_MAX * L_MAX;
  localparam MAT_AW = $clog2(MAT_DEPTH);
  localparam integer P_BASE_INT = L_MAX;
  localparam [IDX_W-1:0] P_BASE = P_BASE_INT[IDX_W-1:0];
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_FETCH = 3'd1;
  localparam [2:0] S_PREP = 3'd2;
  localparam [2:0] S_RING = 3'd3;
  localparam [2:0] S_TABLE = 3'd4;
  localparam [2:0] S_DEAD = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // job fields
  reg [LOGN_W-1:0] logn_reg;
  reg [LCNT_W-1:0] l_reg;
  reg [LCNT_W-1:0] kl_reg;
  reg [KCNT_W-1:0] k_reg;
  reg [KCNT_W-1:0] alpha_reg;
  reg [KCNT_W-1:0] cnt_last_reg;
  reg [KCNT_W-1:0] spow_last_reg;
  reg [NREC-1:0] used_reg;

  // only the low bits of the last digit's limb count matter, because it is at most alpha
  wire [LCNT_W-1:0] dnum_less = job_dnum - 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LCNT_W+KCNT_W-1:0] lead_limbs = dnum_less * job_alpha;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KCNT_W-1:0] spow_max = (job_alpha > job_k) ? job_alpha : job_k;

  always @(posedge clk) begin
    if (job_start) begin
      logn_reg      <= job_log_n;
      l_reg         <= job_l;
      kl_reg        <= job_kl;
      k_reg         <= job_k;
      alpha_reg     <= job_alpha;
      cnt_last_reg  <= job_l[KCNT_W-1:0] - lead_limbs[KCNT_W-1:0];
      spow_last_reg <= spow_max - 1'b1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NREC; g = g + 1) begin : g_used
      localparam [IDX_W-1:0] G = g;
      if (g < L_MAX) begin : g_q
        always @(posedge clk) begin
          if (job_start) begin
            used_reg[g] <= ({1'b0, G} < {1'b0, job_l});
          end
        end
      end else begin : g_p
        always @(posedge clk) begin
          if (job_start) begin
            used_reg[g] <= (G - P_BASE < {1'b0, job_k});
          end
        end
      end
    end
  endgenerate

  // entry of the parameter array for a slot
  function [LIMB_W-1:0] slot_entry;
    input [IDX_W-1:0] slot;
    begin
      if (slot < P_BASE) begin
        slot_entry = {{(LIMB_W - IDX_W) {1'b0}}, slot};
      end else begin
        slot_entry = {{(LIMB_W - IDX_W) {1'b0}}, kl_reg + slot - P_BASE};
      end
    end
  endfunction

  function [IDX_W:0] lowest;
    input [NREC-1:0] bits;
    integer i;
    begin
      lowest = {(IDX_W + 1) {1'b0}};
      for (i = NREC - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest = {1'b1, i[IDX_W-1:0]};
        end
      end
    end
  endfunction

  // units
  wire [1:0] cap_we;
  wire [IDX_W-1:0] cap_idx0;
  wire [IDX_W-1:0] cap_idx1;
  wire [RW-1:0] cap_q0;
  wire [RW-1:0] cap_q1;
  wire [RW-1:0] cap_psi0;
  wire [RW-1:0] cap_psi1;
  wire first_bad;
  wire [CNT_W-1:0] first_pos;
  wire [LIMB_W-1:0] first_entry;
  wire [CHK_W-1:0] first_check;
  wire fetch_done;
  wire fetch_idle;

  wire halt;
  wire prep_start;
  wire ring_start;
  wire prep_done;
  wire prep_idle;
  wire items_busy;
  wire ring_busy;
  wire ring_idle;
  wire table_idle;
  wire tables_on;

  wire [IDX_W-1:0] prep_rd_idx;
  wire [RW-1:0] prep_rd_q;
  wire [IDX_W-1:0] dist_idx;
  wire [RW-1:0] dist_q;
  wire prep_we;
  wire [IDX_W-1:0] prep_idx;
  wire [RW-1:0] prep_qinv;
  wire [39:0] prep_qinv40;
  wire [RW-1:0] prep_r1;
  wire [RW-1:0] prep_r2;
  wire dup_valid;
  wire [IDX_W-1:0] dup_idx;

  wire [IDX_W-1:0] gen_idx;
  wire [RW-1:0] gen_q;
  wire [RW-1:0] gen_qinv;
  wire [RW-1:0] gen_r1;
  wire [RW-1:0] gen_r2;
  wire [RW-1:0] gen_psi;
  wire [RW-1:0] gen_sa;
  wire [RW-1:0] gen_sc;
  wire [RW-1:0] gen_sk;
  wire [IDX_W-1:0] gen_fac_idx;
  wire [RW-1:0] gen_fac_q;

  wire it_valid;
  wire it_take;
  wire [2:0] it_kind;
  wire [IDX_W-1:0] it_slot;
  wire [RW-1:0] it_q;
  wire [RW-1:0] it_qinv;
  wire [RW-1:0] it_r1;
  wire [RW-1:0] it_r2;
  wire [RW-1:0] it_opnd;
  wire [RW-1:0] it_fac;
  wire [IDX_W-1:0] it_fidx;
  wire [3:0] it_fcnt;
  wire it_skip_en;
  wire [IDX_W-1:0] it_skip;
  wire [MAT_W-1:0] it_addr;

  wire [IDX_W-1:0] fac_idx;
  wire [RW-1:0] fac_q;
  wire [IDX_W-1:0] st_idx;
  wire [RW-1:0] st_data;
  wire st_psim;
  wire [2:0] st_spow;
  wire st_scale;
  wire st_c1;
  wire st_c2;
  wire order_valid;
  wire order_bad;
  wire inv_valid;
  wire inv_bad;
  wire mat_we;
  wire [MAT_W-1:0] mat_addr;
  wire [RW-1:0] mat_data;
  wire [CNT_W-1:0] psi_done;
  wire [CNT_W-1:0] spow_done;

  wire [IDX_W-1:0] tbl_lid;
  wire [RW-1:0] tbl_q;
  wire [RW-1:0] tbl_qinv;
  wire [RW-1:0] tbl_r1;
  wire [RW-1:0] tbl_psim;

  frs_ks_setup_fetch #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .stop           (stop),
      .job_log_n      (job_log_n),
      .job_l          (job_l),
      .job_kl         (job_kl),
      .job_k          (job_k),
      .job_prm_addr   (job_prm_addr),
      .prm_rd_valid   (prm_rd_valid),
      .prm_rd_ready   (prm_rd_ready),
      .prm_rd_cmd     (prm_rd_cmd),
      .prm_rdata_valid(prm_rdata_valid),
      .prm_rdata      (prm_rdata),
      .cap_we         (cap_we),
      .cap_idx0       (cap_idx0),
      .cap_idx1       (cap_idx1),
      .cap_q0         (cap_q0),
      .cap_q1         (cap_q1),
      .cap_psi0       (cap_psi0),
      .cap_psi1       (cap_psi1),
      .first_bad      (first_bad),
      .first_pos      (first_pos),
      .first_entry    (first_entry),
      .first_check    (first_check),
      .done           (fetch_done),
      .idle           (fetch_idle)
  );

  frs_ks_setup_store #(
      .L_MAX(L_MAX),
      .K_MAX(K_MAX)
  ) u_store (
      .clk        (clk),
      .cap_we     (cap_we),
      .cap_idx0   (cap_idx0),
      .cap_idx1   (cap_idx1),
      .cap_q0     (cap_q0),
      .cap_q1     (cap_q1),
      .cap_psi0   (cap_psi0),
      .cap_psi1   (cap_psi1),
      .prep_we    (prep_we),
      .prep_idx   (prep_idx),
      .prep_qinv  (prep_qinv),
      .prep_qinv40(prep_qinv40),
      .prep_r1    (prep_r1),
      .prep_r2    (prep_r2),
      .ring_idx   (st_idx),
      .ring_data  (st_data),
      .ring_psim  (st_psim),
      .ring_spow  (st_spow),
      .ring_scale (st_scale),
      .ring_c1    (st_c1),
      .ring_c2    (st_c2),
      .prep_rd_idx(prep_rd_idx),
      .prep_rd_q  (prep_rd_q),
      .dist_idx   (dist_idx),
      .dist_q     (dist_q),
      .gen_idx    (gen_idx),
      .gen_q      (gen_q),
      .gen_qinv   (gen_qinv),
      .gen_r1     (gen_r1),
      .gen_r2     (gen_r2),
      .gen_psi    (gen_psi),
      .gen_sa     (gen_sa),
      .gen_sc     (gen_sc),
      .gen_sk     (gen_sk),
      .gen_fac_idx(gen_fac_idx),
      .gen_fac_q  (gen_fac_q),
      .fac_idx    (fac_idx),
      .fac_q      (fac_q),
      .tbl_lid    (tbl_lid),
      .tbl_q      (tbl_q),
      .tbl_qinv   (tbl_qinv),
      .tbl_r1     (tbl_r1),
      .tbl_psim   (tbl_psim),
      .lt_lid_x   (lt_lid_x),
      .lt_rec_x   (lt_rec_x),
      .lt_lid_m   (lt_lid_m),
      .lt_rec_m   (lt_rec_m),
      .lt_lid_s   (lt_lid_s),
      .lt_rec_s   (lt_rec_s),
      .lt_lid_t   (lt_lid_t),
      .lt_rec_t   (lt_rec_t)
  );

  frs_ks_setup_prep #(
      .L_MAX(L_MAX),
      .K_MAX(K_MAX)
  ) u_prep (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (prep_start),
      .halt     (halt),
      .job_l    (l_reg),
      .job_k    (k_reg),
      .rd_idx   (prep_rd_idx),
      .rd_q     (prep_rd_q),
      .dist_idx (dist_idx),
      .dist_q   (dist_q),
      .we       (prep_we),
      .idx      (prep_idx),
      .qinv     (prep_qinv),
      .qinv40   (prep_qinv40),
      .r1       (prep_r1),
      .r2       (prep_r2),
      .dup_valid(dup_valid),
      .dup_idx  (dup_idx),
      .done     (prep_done),
      .idle     (prep_idle)
  );

  // PSI items run for the entries below the first one that failed on its words
  wire [CNT_W-1:0] used_n = {1'b0, l_reg} + {2'b00, k_reg};
  wire [CNT_W-1:0] psi_count = first_bad ? first_pos : used_n;

  frs_ks_setup_items #(
      .L_MAX(L_MAX)
  ) u_items (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (ring_start),
      .halt       (halt),
      .job_l      (l_reg),
      .job_k      (k_reg),
      .job_alpha  (alpha_reg),
      .psi_count  (psi_count),
      .full       (!first_bad),
      .spow_ready (spow_done == used_n),
      .gen_idx    (gen_idx),
      .gen_q      (gen_q),
      .gen_qinv   (gen_qinv),
      .gen_r1     (gen_r1),
      .gen_r2     (gen_r2),
      .gen_psi    (gen_psi),
      .gen_sa     (gen_sa),
      .gen_sc     (gen_sc),
      .gen_sk     (gen_sk),
      .gen_fac_idx(gen_fac_idx),
      .gen_fac_q  (gen_fac_q),
      .it_valid   (it_valid),
      .it_take    (it_take),
      .it_kind    (it_kind),
      .it_slot    (it_slot),
      .it_q       (it_q),
      .it_qinv    (it_qinv),
      .it_r1      (it_r1),
      .it_r2      (it_r2),
      .it_opnd    (it_opnd),
      .it_fac     (it_fac),
      .it_fidx    (it_fidx),
      .it_fcnt    (it_fcnt),
      .it_skip_en (it_skip_en),
      .it_skip    (it_skip),
      .it_addr    (it_addr),
      .busy       (items_busy)
  );

  frs_ks_setup_ring u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (ring_start),
      .halt       (halt),
      .job_log_n  (logn_reg),
      .job_k      (k_reg),
      .job_alpha  (alpha_reg),
      .cnt_last   (cnt_last_reg),
      .spow_last  (spow_last_reg),
      .it_valid   (it_valid),
      .it_take    (it_take),
      .it_kind    (it_kind),
      .it_slot    (it_slot),
      .it_q       (it_q),
      .it_qinv    (it_qinv),
      .it_r1      (it_r1),
      .it_r2      (it_r2),
      .it_opnd    (it_opnd),
      .it_fac     (it_fac),
      .it_fidx    (it_fidx),
      .it_fcnt    (it_fcnt),
      .it_skip_en (it_skip_en),
      .it_skip    (it_skip),
      .it_addr    (it_addr),
      .fac_idx    (fac_idx),
      .fac_q      (fac_q),
      .st_idx     (st_idx),
      .st_data    (st_data),
      .st_psim    (st_psim),
      .st_spow    (st_spow),
      .st_scale   (st_scale),
      .st_c1      (st_c1),
      .st_c2      (st_c2),
      .order_valid(order_valid),
      .order_bad  (order_bad),
      .inv_valid  (inv_valid),
      .inv_bad    (inv_bad),
      .mat_we     (mat_we),
      .mat_addr   (mat_addr),
      .mat_data   (mat_data),
      .psi_done   (psi_done),
      .spow_done  (spow_done),
      .busy       (ring_busy),
      .idle       (ring_idle)
  );

  // conversion matrix, addressed with as many bits as its depth needs
  wire mat_wr_on;
  wire mat_rd_on;

  generate
    if (MAT_AW < MAT_W) begin : g_mat_short
      assign mat_wr_on = mat_we && (mat_addr[MAT_W-1:MAT_AW] == {(MAT_W - MAT_AW) {1'b0}});
      assign mat_rd_on = mat_rd_en && (mat_rd_addr[MAT_W-1:MAT_AW] == {(MAT_W - MAT_AW) {1'b0}});
    end else begin : g_mat_full
      assign mat_wr_on = mat_we;
      assign mat_rd_on = mat_rd_en;
    end
  endgenerate

  frs_ram_1r1w #(
      .WIDTH (RW),
      .DEPTH (MAT_DEPTH),
      .ADDR_W(MAT_AW)
  ) u_matrix (
      .clk    (clk),
      .wr_en  (mat_wr_on),
      .wr_addr(mat_addr[MAT_AW-1:0]),
      .wr_data(mat_data),
      .rd_en  (mat_rd_on),
      .rd_addr(mat_rd_addr[MAT_AW-1:0]),
      .rd_data(mat_rd_data)
  );

  frs_ks_setup_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_start (job_start),
      .stop      (halt),
      .on        (tables_on),
      .job_log_n (logn_reg),
      .tb_valid  (tb_valid),
      .tb_ready  (tb_ready),
      .tb_lid    (tb_lid),
      .tbl_lid   (tbl_lid),
      .tbl_q     (tbl_q),
      .tbl_qinv  (tbl_qinv),
      .tbl_r1    (tbl_r1),
      .tbl_psim  (tbl_psim),
      .tw_wr_en  (tw_wr_en),
      .tw_wr_buf (tw_wr_buf),
      .tw_wr_hi  (tw_wr_hi),
      .tw_wr_idx (tw_wr_idx),
      .tw_wr_data(tw_wr_data),
      .tw_built  (tw_built),
      .tw_freed  (tw_freed),
      .idle      (table_idle)
  );

  // check results per slot
  reg [NREC-1:0] order_vec_reg;
  reg [NREC-1:0] dup_vec_reg;
  reg [NREC-1:0] inv_vec_reg;

  generate
    for (g = 0; g < NREC; g = g + 1) begin : g_flag
      localparam [IDX_W-1:0] G = g;
      always @(posedge clk) begin
        if (!rst_n || job_start) begin
          order_vec_reg[g] <= 1'b0;
          dup_vec_reg[g]   <= 1'b0;
          inv_vec_reg[g]   <= 1'b0;
        end else begin
          if (order_valid && order_bad && (st_idx == G)) begin
            order_vec_reg[g] <= 1'b1;
          end
          if (dup_valid && (dup_idx == G)) begin
            dup_vec_reg[g] <= 1'b1;
          end
          if (inv_valid && inv_bad && (st_idx == G)) begin
            inv_vec_reg[g] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  wire [IDX_W:0] order_low = lowest(order_vec_reg & used_reg);
  wire [IDX_W:0] dup_low = lowest(dup_vec_reg & used_reg);
  wire [IDX_W:0] inv_low = lowest(inv_vec_reg & used_reg);

  // the per-entry and distinct checks are decided once every PSI item is back, the inverse
  // check once the ring is empty
  reg checked_reg;
  reg failed_reg;
  reg first_built_reg;
  reg done_reg;
  reg fail_reg;
  reg [LIMB_W-1:0] fail_limb_reg;
  reg [CHK_W-1:0] fail_check_reg;

  wire ring_empty = !items_busy && !ring_busy;
  wire decide = (state_reg == S_RING) && !checked_reg && (psi_done == psi_count);
  // PSI items run only below the first entry that failed on its words, so an order failure
  // they find is the lower entry
  wire decide_fail = order_low[IDX_W] || first_bad || dup_low[IDX_W];
  wire finish = (state_reg == S_RING) && checked_reg && ring_empty;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (job_start) begin
          state_next = S_FETCH;
        end
      end
      S_FETCH: begin
        if (fetch_done) begin
          state_next = S_PREP;
        end
      end
      S_PREP: begin
        if (prep_done) begin
          state_next = S_RING;
        end
      end
      S_RING: begin
        if (decide && decide_fail) begin
          state_next = S_DEAD;
        end else if (finish) begin
          state_next = inv_low[IDX_W] ? S_DEAD : S_TABLE;
        end
      end
      S_TABLE: begin
        if (first_built_reg) begin
          state_next = S_IDLE;
        end
      end
      default: begin
        if (prep_idle && ring_idle && !items_busy) begin
          state_next = S_IDLE;
        end
      end
    endcase
    if (stop) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= S_IDLE;
      checked_reg     <= 1'b0;
      failed_reg      <= 1'b0;
      first_built_reg <= 1'b0;
      done_reg        <= 1'b0;
      fail_reg        <= 1'b0;
      fail_limb_reg   <= {LIMB_W{1'b0}};
      fail_check_reg  <= `FRS_KS_CHK_NONE;
    end else begin
      state_reg <= state_next;

      if (job_start || stop) begin
        checked_reg <= 1'b0;
      end else if (decide && !decide_fail) begin
        checked_reg <= 1'b1;
      end

      if (job_start) begin
        failed_reg <= 1'b0;
      end else if (state_next == S_DEAD) begin
        failed_reg <= 1'b1;
      end

      if (job_start || stop) begin
        first_built_reg <= 1'b0;
      end else if (tw_built) begin
        first_built_reg <= 1'b1;
      end

      done_reg <= (state_reg == S_TABLE) && first_built_reg && !stop;
      fail_reg <= 1'b0;
      if (stop) begin
        fail_reg <= 1'b0;
      end else if (decide && decide_fail) begin
        fail_reg <= 1'b1;
        if (order_low[IDX_W]) begin
          fail_limb_reg  <= slot_entry(order_low[IDX_W-1:0]);
          fail_check_reg <= `FRS_KS_CHK_PSI_ORDER;
        end else if (first_bad) begin
          fail_limb_reg  <= first_entry;
          fail_check_reg <= first_check;
        end else begin
          fail_limb_reg  <= slot_entry(dup_low[IDX_W-1:0]);
          fail_check_reg <= `FRS_KS_CHK_DISTINCT;
        end
      end else if (finish && inv_low[IDX_W]) begin
        fail_reg       <= 1'b1;
        fail_limb_reg  <= slot_entry(inv_low[IDX_W-1:0]);
        fail_check_reg <= `FRS_KS_CHK_INVERSE;
      end
    end
  end

  assign halt = stop || (state_reg == S_DEAD);
  assign prep_start = (state_reg == S_FETCH) && (state_next == S_PREP);
  assign ring_start = (state_reg == S_PREP) && (state_next == S_RING);
  assign tables_on = checked_reg && !failed_reg && !halt;

  assign prm_rdata_ready = 1'b1;

  assign setup_done = done_reg;
  assign setup_fail = fail_reg;
  assign setup_fail_limb = fail_limb_reg;
  assign setup_fail_check = fail_check_reg;
  assign setup_idle = (state_reg == S_IDLE) && fetch_idle && prep_idle && ring_idle
      && !items_busy && table_idle && !done_reg && !fail_reg;

endmodule
