`include "frs_defs.vh"
`include "frs_derive_defs.vh"

module frs_derive_exp #(
    parameter LOG_N_MAX = 16,
    parameter CA_W      = 10
) (
    input                    clk,
    input                    rst_n,
    input  [`FRS_LOGN_W-1:0] log_n,
    input  [           35:0] exp_hi,
    input                    job_valid,
    output                   job_pop,
    input  [            1:0] job_kind,
    input  [           35:0] job_base,
    input  [           35:0] job_exp,
    input  [           35:0] job_q,
    input  [           35:0] job_qinv,
    input  [           35:0] job_x,
    input  [           35:0] job_op,
    input  [ `FRS_LVL_W-1:0] job_limb,
    input  [       CA_W-1:0] job_addr,
    input                    aux_valid,
    output                   aux_ready,
    input  [           35:0] aux_a,
    input  [           35:0] aux_b,
    input  [           35:0] aux_q,
    input  [           35:0] aux_qinv,
    input  [            1:0] aux_kind,
    input  [ `FRS_LVL_W-1:0] aux_limb,
    input  [       CA_W-1:0] aux_addr,
    input  [           35:0] aux_data,
    output                   ret_valid,
    output [           35:0] ret_p,
    output [            1:0] ret_kind,
    output [       CA_W-1:0] ret_addr,
    output [           35:0] ret_data,
    output                   wr_valid,
    output [       CA_W-1:0] wr_addr,
    output [           35:0] wr_data,
    output                   fail_valid,
    output [ `FRS_LVL_W-1:0] fail_limb,
    output [`FRS_FAIL_W-1:0] fail_code,
    output                   idle
);

  localparam LIMB_W = `FRS_LVL_W;
  // one position per cycle of the square and reissue loop
  localparam POS = `FRS_MONT_LAT + 1;
  localparam POS_W = $clog2(POS);
  localparam [POS_W-1:0] POS_LAST = POS - 1;
  localparam STEP_W = 6;
  localparam integer STEP_LO_INT = (LOG_N_MAX + 1) / 2;
  localparam [STEP_W-1:0] STEP_LO = STEP_LO_INT[STEP_W-1:0];
  localparam CNT_W = 4;

  // context of one ring position
  localparam C_KIND = 0;
  localparam C_EXP = C_KIND + 2;
  localparam C_Q = C_EXP + 36;
  localparam C_QINV = C_Q + 36;
  localparam C_ACC = C_QINV + 36;
  localparam C_BASE = C_ACC + 36;
  localparam C_X = C_BASE + 36;
  localparam C_OP = C_X + 36;
  localparam C_LIMB = C_OP + 36;
  localparam C_ADDR = C_LIMB + LIMB_W;
  localparam C_STEP = C_ADDR + CA_W;
  localparam C_ONE = C_STEP + STEP_W;
  localparam C_WAIT = C_ONE + 1;
  localparam CTX_W = C_WAIT + 1;

  // multiply lane tag
  localparam T_DATA = 0;
  localparam T_ADDR = T_DATA + 36;
  localparam T_LIMB = T_ADDR + CA_W;
  localparam T_KIND = T_LIMB + LIMB_W;
  localparam T_RING = T_KIND + 2;
  localparam TAG_W = T_RING + 1;

  // check queue entry
  localparam K_A = 0;
  localparam K_B = K_A + 36;
  localparam K_Q = K_B + 36;
  localparam K_QINV = K_Q + 36;
  localparam K_LIMB = K_QINV + 36;
  localparam K_ROOT = K_LIMB + LIMB_W;
  localparam CHK_W = K_ROOT + 1;
  localparam CHK_DEPTH = 2;
  localparam CHK_CNT_W = 2;

  reg  [POS_W-1:0] pos_reg;
  reg  [  POS-1:0] occ_reg;
  reg  [  POS-1:0] occ_next;

  wire [POS_W-1:0] pos_next = (pos_reg == POS_LAST) ? {POS_W{1'b0}} : pos_reg + 1'b1;

  // context store
  wire [CTX_W-1:0] ctx_rd;
  reg  [CTX_W-1:0] ctx_wr;
  wire             ctx_wr_en;

  frs_ram_1r1w #(
      .WIDTH (CTX_W),
      .DEPTH (POS),
      .ADDR_W(POS_W)
  ) u_ctx (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(pos_reg),
      .wr_data(ctx_wr),
      .rd_en  (rst_n),
      .rd_addr(pos_next),
      .rd_data(ctx_rd)
  );

  wire [       1:0] c_kind = ctx_rd[C_KIND+:2];
  wire [      35:0] c_exp = ctx_rd[C_EXP+:36];
  wire [      35:0] c_q = ctx_rd[C_Q+:36];
  wire [      35:0] c_qinv = ctx_rd[C_QINV+:36];
  wire [      35:0] c_acc = ctx_rd[C_ACC+:36];
  wire [      35:0] c_base = ctx_rd[C_BASE+:36];
  wire [      35:0] c_x = ctx_rd[C_X+:36];
  wire [      35:0] c_op = ctx_rd[C_OP+:36];
  wire [LIMB_W-1:0] c_limb = ctx_rd[C_LIMB+:LIMB_W];
  wire [  CA_W-1:0] c_addr = ctx_rd[C_ADDR+:CA_W];
  wire [STEP_W-1:0] c_step = ctx_rd[C_STEP+:STEP_W];
  wire              c_one = ctx_rd[C_ONE];
  wire              c_wait = ctx_rd[C_WAIT];

  // the two lanes
  reg               sq_valid_reg;
  reg  [      35:0] sq_base_reg;
  reg  [      35:0] sq_q_reg;
  reg  [      35:0] sq_qinv_reg;
  reg               mul_valid_reg;
  reg  [      35:0] mul_a_reg;
  reg  [      35:0] mul_b_reg;
  reg  [      35:0] mul_q_reg;
  reg  [      35:0] mul_qinv_reg;
  reg  [ TAG_W-1:0] mul_tag_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // the ring knows when its squares return, so the lane's own valid and tag go unread
  wire              sq_out_valid;
  wire [       0:0] sq_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      35:0] sq_out_p;
  wire              mul_out_valid;
  wire [      35:0] mul_out_p;
  wire [ TAG_W-1:0] mul_out_tag;

  frs_mont_mul #(
      .A_W  (36),
      .TAG_W(1)
  ) u_square (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sq_valid_reg),
      .in_a     (sq_base_reg),
      .in_b     (sq_base_reg),
      .in_q     (sq_q_reg),
      .in_qinv  (sq_qinv_reg),
      .in_tag   (1'b0),
      .out_valid(sq_out_valid),
      .out_p    (sq_out_p),
      .out_tag  (sq_out_tag)
  );

  frs_mont_mul #(
      .A_W  (36),
      .TAG_W(TAG_W)
  ) u_multiply (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid_reg),
      .in_a     (mul_a_reg),
      .in_b     (mul_b_reg),
      .in_q     (mul_q_reg),
      .in_qinv  (mul_qinv_reg),
      .in_tag   (mul_tag_reg),
      .out_valid(mul_out_valid),
      .out_p    (mul_out_p),
      .out_tag  (mul_out_tag)
  );

  // check queue
  wire                 chk_full;
  wire                 chk_empty;
  wire                 chk_push;
  wire                 chk_pop;
  reg  [    CHK_W-1:0] chk_in;
  wire [    CHK_W-1:0] chk_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHK_CNT_W-1:0] chk_level;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_fifo #(
      .WIDTH(CHK_W),
      .DEPTH(CHK_DEPTH),
      .CNT_W(CHK_CNT_W)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (chk_push),
      .push_data(chk_in),
      .full     (chk_full),
      .pop      (chk_pop),
      .pop_data (chk_head),
      .empty    (chk_empty),
      .level    (chk_level)
  );

  // service of the position whose square returns now
  wire [POS-1:0] pos_hot = {{(POS - 1) {1'b0}}, 1'b1} << pos_reg;
  wire occ_p = |(occ_reg & pos_hot);
  wire ring_ret = mul_out_valid & mul_out_tag[T_RING];

  wire [35:0] b_cur = c_wait ? c_base : sq_out_p;
  wire [35:0] acc_cur = ring_ret ? mul_out_p : c_acc;

  wire last = (c_exp == 36'd0);
  wire is_psi = (c_kind == `FRS_DV_JOB_PSI);
  wire is_hi = (c_kind == `FRS_DV_JOB_HI);
  wire tap = is_psi & (c_step == {1'b0, log_n}) & ~last;
  wire ninv_hit = is_psi & (c_step == 1);
  wire lo_hit = is_hi & (c_step == STEP_LO);
  wire chk_need = tap | (last & ~is_hi);

  // a position whose check cannot be queued keeps its base and accumulator and tries again
  // on its next turn, issuing nothing, which frees its multiply slot for the queue to drain
  wire stall = occ_p & chk_need & chk_full;
  wire adv = occ_p & ~stall;
  wire finish = adv & last;
  wire cont = adv & ~last;
  wire chain = finish & is_psi;
  wire load = (~occ_p | finish) & ~chain & job_valid;
  wire go = cont | chain | load;

  assign job_pop = load;

  // operands of the step issued by this service
  reg [       1:0] n_kind;
  reg [      35:0] n_base;
  reg [      35:0] n_exp;
  reg [      35:0] n_q;
  reg [      35:0] n_qinv;
  reg [      35:0] n_acc;
  reg [      35:0] n_x;
  reg [      35:0] n_op;
  reg [LIMB_W-1:0] n_limb;
  reg [  CA_W-1:0] n_addr;
  reg [STEP_W-1:0] n_step;
  reg              n_one;

  always @(*) begin
    if (cont) begin
      n_kind = c_kind;
      n_base = b_cur;
      n_exp  = c_exp;
      n_q    = c_q;
      n_qinv = c_qinv;
      n_acc  = acc_cur;
      n_x    = c_x;
      n_op   = c_op;
      n_limb = c_limb;
      n_addr = c_addr;
      n_step = c_step;
      n_one  = c_one;
    end else if (chain) begin
      n_kind = `FRS_DV_JOB_HI;
      n_base = acc_cur;
      n_exp  = exp_hi;
      n_q    = c_q;
      n_qinv = c_qinv;
      n_acc  = acc_cur;
      n_x    = c_x;
      n_op   = c_op;
      n_limb = c_limb;
      n_addr = c_addr;
      n_step = {STEP_W{1'b0}};
      n_one  = 1'b1;
    end else begin
      n_kind = job_kind;
      n_base = job_base;
      n_exp  = job_exp;
      n_q    = job_q;
      n_qinv = job_qinv;
      n_acc  = job_base;
      n_x    = job_x;
      n_op   = job_op;
      n_limb = job_limb;
      n_addr = job_addr;
      n_step = {STEP_W{1'b0}};
      n_one  = 1'b1;
    end
  end

  // right-to-left step
  // while the accumulator is still one, a set bit copies the base instead of multiplying
  wire bit_set = n_exp[0];
  wire use_mul = go & bit_set & ~n_one;
  wire take = bit_set & n_one;
  wire lo_take = cont & lo_hit;
  wire [35:0] acc_keep = take ? (lo_take ? n_x : n_base) : n_acc;
  wire one_keep = n_one & ~bit_set;

  // enables are qualified by reset, because the RAMs have none and their checkers watch them
  assign ctx_wr_en = rst_n & (go | stall);

  always @(*) begin
    ctx_wr = ctx_rd;
    if (stall) begin
      ctx_wr[C_BASE+:36] = b_cur;
      ctx_wr[C_ACC+:36]  = acc_cur;
      ctx_wr[C_WAIT]     = 1'b1;
    end else begin
      ctx_wr[C_KIND+:2]      = n_kind;
      ctx_wr[C_EXP+:36]      = {1'b0, n_exp[35:1]};
      ctx_wr[C_Q+:36]        = n_q;
      ctx_wr[C_QINV+:36]     = n_qinv;
      ctx_wr[C_ACC+:36]      = acc_keep;
      ctx_wr[C_BASE+:36]     = n_base;
      ctx_wr[C_X+:36]        = n_x;
      ctx_wr[C_OP+:36]       = n_op;
      ctx_wr[C_LIMB+:LIMB_W] = n_limb;
      ctx_wr[C_ADDR+:CA_W]   = n_addr;
      ctx_wr[C_STEP+:STEP_W] = n_step + 1'b1;
      ctx_wr[C_ONE]          = one_keep;
      ctx_wr[C_WAIT]         = 1'b0;
    end
  end

  always @(*) begin
    occ_next = (occ_reg & ~pos_hot) | (pos_hot & {POS{go | stall}});
  end

  // checks raised by the ring
  assign chk_push = adv & chk_need;

  always @(*) begin
    chk_in                 = {CHK_W{1'b0}};
    chk_in[K_A+:36]        = tap ? b_cur : c_op;
    chk_in[K_B+:36]        = tap ? {c_q[35:1], 1'b0} : acc_cur;
    chk_in[K_Q+:36]        = c_q;
    chk_in[K_QINV+:36]     = c_qinv;
    chk_in[K_LIMB+:LIMB_W] = c_limb;
    chk_in[K_ROOT]         = tap;
  end

  // results to the constant RAM
  reg [3:0] rec_word;

  always @(*) begin
    if (ninv_hit) begin
      rec_word = `FRS_CR_NINV;
    end else if (lo_hit) begin
      rec_word = `FRS_CR_PSI_INV_HI;
    end else if (is_psi) begin
      rec_word = `FRS_CR_PSI_INV;
    end else begin
      rec_word = `FRS_CR_LAST_TW;
    end
  end

  wire wr_valid_next = adv & (ninv_hit | lo_hit | last);
  wire [CA_W-1:0] wr_addr_next = (last & ~is_psi & ~is_hi) ? c_addr : {c_addr[CA_W-1:4], rec_word};
  wire [35:0] wr_data_next = ninv_hit ? c_x : (lo_hit ? b_cur : acc_cur);

  reg wr_valid_reg;
  reg [CA_W-1:0] wr_addr_reg;
  reg [35:0] wr_data_reg;

  // free multiply slots, queued checks before the feeder
  assign chk_pop   = ~use_mul & ~chk_empty;
  assign aux_ready = ~use_mul & chk_empty;

  wire aux_go = chk_pop | (aux_ready & aux_valid);

  reg [TAG_W-1:0] aux_tag;

  always @(*) begin
    aux_tag = {TAG_W{1'b0}};
    if (chk_pop) begin
      aux_tag[T_KIND+:2]      = `FRS_DV_AUX_CHECK;
      aux_tag[T_LIMB+:LIMB_W] = chk_head[K_LIMB+:LIMB_W];
      aux_tag[T_DATA]         = chk_head[K_ROOT];
    end else begin
      aux_tag[T_KIND+:2]      = aux_kind;
      aux_tag[T_LIMB+:LIMB_W] = aux_limb;
      aux_tag[T_ADDR+:CA_W]   = aux_addr;
      aux_tag[T_DATA+:36]     = aux_data;
    end
  end

  always @(posedge clk) begin
    sq_base_reg <= n_base;
    sq_q_reg    <= n_q;
    sq_qinv_reg <= n_qinv;
    if (use_mul) begin
      mul_a_reg    <= n_acc;
      mul_b_reg    <= n_base;
      mul_q_reg    <= n_q;
      mul_qinv_reg <= n_qinv;
      mul_tag_reg  <= {1'b1, {(TAG_W - 1) {1'b0}}};
    end else if (chk_pop) begin
      mul_a_reg    <= chk_head[K_A+:36];
      mul_b_reg    <= chk_head[K_B+:36];
      mul_q_reg    <= chk_head[K_Q+:36];
      mul_qinv_reg <= chk_head[K_QINV+:36];
      mul_tag_reg  <= aux_tag;
    end else begin
      mul_a_reg    <= aux_a;
      mul_b_reg    <= aux_b;
      mul_q_reg    <= aux_q;
      mul_qinv_reg <= aux_qinv;
      mul_tag_reg  <= aux_tag;
    end
    wr_addr_reg <= wr_addr_next;
    wr_data_reg <= wr_data_next;
  end

  // returns of the free-slot operations
  wire aux_ret = mul_out_valid & ~mul_out_tag[T_RING];
  wire [1:0] aux_ret_kind = mul_out_tag[T_KIND+:2];
  wire check_bad = aux_ret & (aux_ret_kind == `FRS_DV_AUX_CHECK) & (mul_out_p != 36'd1);

  reg fail_valid_reg;
  reg [LIMB_W-1:0] fail_limb_reg;
  reg [`FRS_FAIL_W-1:0] fail_code_reg;
  reg [CNT_W-1:0] aux_cnt_reg;

  always @(posedge clk) begin
    fail_limb_reg <= mul_out_tag[T_LIMB+:LIMB_W];
    fail_code_reg <= mul_out_tag[T_DATA] ? `FRS_FAIL_ROOT : `FRS_FAIL_INVERSE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg        <= {POS_W{1'b0}};
      occ_reg        <= {POS{1'b0}};
      sq_valid_reg   <= 1'b0;
      mul_valid_reg  <= 1'b0;
      wr_valid_reg   <= 1'b0;
      fail_valid_reg <= 1'b0;
      aux_cnt_reg    <= {CNT_W{1'b0}};
    end else begin
      pos_reg <= pos_next;
      occ_reg <= occ_next;
      sq_valid_reg <= go;
      mul_valid_reg <= use_mul | aux_go;
      wr_valid_reg <= wr_valid_next;
      fail_valid_reg <= check_bad;
      aux_cnt_reg <= aux_cnt_reg + {{(CNT_W - 1) {1'b0}}, aux_go} - {{(CNT_W - 1) {1'b0}}, aux_ret};
    end
  end

  assign ret_valid = aux_ret;
  assign ret_p = mul_out_p;
  assign ret_kind = aux_ret_kind;
  assign ret_addr = mul_out_tag[T_ADDR+:CA_W];
  assign ret_data = mul_out_tag[T_DATA+:36];

  assign wr_valid = wr_valid_reg;
  assign wr_addr = wr_addr_reg;
  assign wr_data = wr_data_reg;

  assign fail_valid = fail_valid_reg;
  assign fail_limb = fail_limb_reg;
  assign fail_code = fail_code_reg;

  assign idle = ~|occ_reg & chk_empty & (aux_cnt_reg == {CNT_W{1'b0}}) & ~wr_valid_reg
              & ~fail_valid_reg;

endmodule
