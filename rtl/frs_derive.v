`include "frs_defs.vh"

module frs_derive #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24
) (
    input                                     clk,
    input                                     rst_n,
    input                                     dv_start,
    input  [                 `FRS_SLOT_W-1:0] dv_slot,
    input  [                 `FRS_LOGN_W-1:0] dv_logn,
    input  [                  `FRS_LVL_W-1:0] dv_lvl,
    output                                    dv_busy,
    output                                    dv_sh_rd_en,
    output [                  `FRS_LVL_W-1:0] dv_sh_rd_limb,
    input  [                            35:0] dv_sh_q,
    input                                     dv_sh_q_big,
    input  [                            35:0] dv_sh_psi,
    input                                     dv_sh_psi_big,
    output                                    dv_cw_en,
    output [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] dv_cw_addr,
    output [                `FRS_CONST_W-1:0] dv_cw_data,
    output                                    dv_cr_en,
    output [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] dv_cr_addr,
    input  [                `FRS_CONST_W-1:0] dv_cr_data,
    output                                    dv_done,
    output                                    dv_ok,
    output [                 `FRS_FAIL_W-1:0] dv_fail_code,
    output [                  `FRS_LVL_W-1:0] dv_fail_limb
);

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam QA_W = (L_MAX > 1) ? $clog2(L_MAX) : 1;
  localparam LOGN_W = `FRS_LOGN_W;
  localparam LIMB_W = `FRS_LVL_W;
  localparam FAIL_W = `FRS_FAIL_W;
  localparam CW = `FRS_CONST_W;
  localparam LO = (LOG_N_MAX + 1) / 2;
  localparam integer LOGN_TOP_INT = LOG_N_MAX;
  localparam integer LVL_TOP_INT = L_MAX;
  localparam [LOGN_W-1:0] LOGN_MIN = 5'd10;
  localparam [LOGN_W-1:0] LOGN_TOP = LOGN_TOP_INT[LOGN_W-1:0];
  localparam [LIMB_W-1:0] LVL_TOP = LVL_TOP_INT[LIMB_W-1:0];
  localparam WQ_DEPTH = 8;
  localparam WQ_CNT_W = 4;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_CHECK = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_DONE = 2'd3;

  // the engine keeps its own copy of everything it needs, so the read port stays idle
  wire                unused_inputs = &{1'b0, dv_slot, dv_cr_data};

  reg  [         1:0] state_reg;
  reg  [         1:0] state_next;
  reg  [  LOGN_W-1:0] logn_reg;
  reg  [  LIMB_W-1:0] lvl_reg;
  reg                 fail_reg;
  reg  [  LIMB_W-1:0] fail_limb_reg;
  reg  [  FAIL_W-1:0] fail_code_reg;

  // exponents and N for the current log N
  // psi^(2N - 1) is psi^-1 only for a root that passes its check, and a failing one ends the commit
  // the second job raises psi^-1 to 2^LO + N/2, writes the accumulator out after bit LO and
  // restarts it from N^-1, so it ends on psi^-(N/2) N^-1
  reg  [        35:0] n_value_reg;
  reg  [        35:0] exp_psi_reg;
  reg  [        35:0] exp_hi_reg;

  wire                logn_bad = (logn_reg < LOGN_MIN) || (logn_reg > LOGN_TOP);
  wire                lvl_bad = (lvl_reg == {LIMB_W{1'b0}}) || (lvl_reg > LVL_TOP);
  wire                run_start = (state_reg == S_CHECK) && !logn_bad && !lvl_bad;

  // units
  wire                limb_done;
  wire                feed_idle;
  wire                exp_idle;

  wire                qram_wr_en;
  wire [    QA_W-1:0] qram_wr_addr;
  wire [        35:0] qram_wr_data;
  wire                qram_rd_en;
  wire [    QA_W-1:0] qram_rd_addr;
  wire [        35:0] qram_rd_data;

  wire                rec_valid;
  wire                rec_ready;
  wire [  LIMB_W-1:0] rec_limb;
  wire [    CA_W-5:0] rec_row;
  wire [        35:0] rec_q;
  wire [        35:0] rec_qinv;
  wire [        35:0] rec_r2;
  wire [        35:0] rec_ninv;
  wire [        35:0] rec_psi;

  wire                wq_push;
  wire [    CA_W-1:0] wq_addr;
  wire [      CW-1:0] wq_data;
  wire                wq_full;
  wire                wq_empty;
  wire                wq_pop;
  wire [WQ_CNT_W-1:0] wq_level;
  wire [ CA_W+CW-1:0] wq_head;

  wire                aux_valid;
  wire                aux_ready;
  wire [        35:0] aux_a;
  wire [        35:0] aux_b;
  wire [        35:0] aux_q;
  wire [        35:0] aux_qinv;
  wire [         1:0] aux_kind;
  wire [  LIMB_W-1:0] aux_limb;
  wire [    CA_W-1:0] aux_addr;
  wire [        35:0] aux_data;
  wire                ret_valid;
  wire [        35:0] ret_p;
  wire [         1:0] ret_kind;
  wire [    CA_W-1:0] ret_addr;
  wire [        35:0] ret_data;

  wire                job_valid;
  wire                job_pop;
  wire [         1:0] job_kind;
  wire [        35:0] job_base;
  wire [        35:0] job_exp;
  wire [        35:0] job_q;
  wire [        35:0] job_qinv;
  wire [        35:0] job_x;
  wire [        35:0] job_op;
  wire [  LIMB_W-1:0] job_limb;
  wire [    CA_W-1:0] job_addr;

  wire                ring_wr_valid;
  wire [    CA_W-1:0] ring_wr_addr;
  wire [        35:0] ring_wr_data;

  wire                limb_fail_valid;
  wire [  LIMB_W-1:0] limb_fail_limb;
  wire [  FAIL_W-1:0] limb_fail_code;
  wire                feed_fail_valid;
  wire [  LIMB_W-1:0] feed_fail_limb;
  wire [  FAIL_W-1:0] feed_fail_code;
  wire                exp_fail_valid;
  wire [  LIMB_W-1:0] exp_fail_limb;
  wire [  FAIL_W-1:0] exp_fail_code;

  frs_derive_limb #(
      .L_MAX   (L_MAX),
      .CA_W    (CA_W),
      .QA_W    (QA_W),
      .WQ_DEPTH(WQ_DEPTH),
      .WQ_CNT_W(WQ_CNT_W)
  ) u_limb (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (run_start),
      .log_n       (logn_reg),
      .lvl         (lvl_reg),
      .sh_rd_en    (dv_sh_rd_en),
      .sh_rd_limb  (dv_sh_rd_limb),
      .sh_q        (dv_sh_q),
      .sh_q_big    (dv_sh_q_big),
      .sh_psi      (dv_sh_psi),
      .sh_psi_big  (dv_sh_psi_big),
      .qram_wr_en  (qram_wr_en),
      .qram_wr_addr(qram_wr_addr),
      .qram_wr_data(qram_wr_data),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec_limb    (rec_limb),
      .rec_row     (rec_row),
      .rec_q       (rec_q),
      .rec_qinv    (rec_qinv),
      .rec_r2      (rec_r2),
      .rec_ninv    (rec_ninv),
      .rec_psi     (rec_psi),
      .wq_push     (wq_push),
      .wq_addr     (wq_addr),
      .wq_data     (wq_data),
      .wq_full     (wq_full),
      .wq_level    (wq_level),
      .fail_valid  (limb_fail_valid),
      .fail_limb   (limb_fail_limb),
      .fail_code   (limb_fail_code),
      .done        (limb_done)
  );

  // moduli of the limbs seen so far, for the pair conversions
  frs_ram_1r1w #(
      .WIDTH (36),
      .DEPTH (L_MAX),
      .ADDR_W(QA_W)
  ) u_moduli (
      .clk    (clk),
      .wr_en  (qram_wr_en),
      .wr_addr(qram_wr_addr),
      .wr_data(qram_wr_data),
      .rd_en  (qram_rd_en),
      .rd_addr(qram_rd_addr),
      .rd_data(qram_rd_data)
  );

  frs_derive_feed #(
      .L_MAX(L_MAX),
      .CA_W (CA_W),
      .QA_W (QA_W)
  ) u_feed (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (run_start),
      .n_value     (n_value_reg),
      .exp_psi     (exp_psi_reg),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec_limb    (rec_limb),
      .rec_row     (rec_row),
      .rec_q       (rec_q),
      .rec_qinv    (rec_qinv),
      .rec_r2      (rec_r2),
      .rec_ninv    (rec_ninv),
      .rec_psi     (rec_psi),
      .qram_rd_en  (qram_rd_en),
      .qram_rd_addr(qram_rd_addr),
      .qram_rd_data(qram_rd_data),
      .aux_valid   (aux_valid),
      .aux_ready   (aux_ready),
      .aux_a       (aux_a),
      .aux_b       (aux_b),
      .aux_q       (aux_q),
      .aux_qinv    (aux_qinv),
      .aux_kind    (aux_kind),
      .aux_limb    (aux_limb),
      .aux_addr    (aux_addr),
      .aux_data    (aux_data),
      .ret_valid   (ret_valid),
      .ret_p       (ret_p),
      .ret_kind    (ret_kind),
      .ret_addr    (ret_addr),
      .ret_data    (ret_data),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_kind    (job_kind),
      .job_base    (job_base),
      .job_exp     (job_exp),
      .job_q       (job_q),
      .job_qinv    (job_qinv),
      .job_x       (job_x),
      .job_op      (job_op),
      .job_limb    (job_limb),
      .job_addr    (job_addr),
      .fail_valid  (feed_fail_valid),
      .fail_limb   (feed_fail_limb),
      .fail_code   (feed_fail_code),
      .idle        (feed_idle)
  );

  frs_derive_exp #(
      .LOG_N_MAX(LOG_N_MAX),
      .CA_W     (CA_W)
  ) u_exp (
      .clk       (clk),
      .rst_n     (rst_n),
      .log_n     (logn_reg),
      .exp_hi    (exp_hi_reg),
      .job_valid (job_valid),
      .job_pop   (job_pop),
      .job_kind  (job_kind),
      .job_base  (job_base),
      .job_exp   (job_exp),
      .job_q     (job_q),
      .job_qinv  (job_qinv),
      .job_x     (job_x),
      .job_op    (job_op),
      .job_limb  (job_limb),
      .job_addr  (job_addr),
      .aux_valid (aux_valid),
      .aux_ready (aux_ready),
      .aux_a     (aux_a),
      .aux_b     (aux_b),
      .aux_q     (aux_q),
      .aux_qinv  (aux_qinv),
      .aux_kind  (aux_kind),
      .aux_limb  (aux_limb),
      .aux_addr  (aux_addr),
      .aux_data  (aux_data),
      .ret_valid (ret_valid),
      .ret_p     (ret_p),
      .ret_kind  (ret_kind),
      .ret_addr  (ret_addr),
      .ret_data  (ret_data),
      .wr_valid  (ring_wr_valid),
      .wr_addr   (ring_wr_addr),
      .wr_data   (ring_wr_data),
      .fail_valid(exp_fail_valid),
      .fail_limb (exp_fail_limb),
      .fail_code (exp_fail_code),
      .idle      (exp_idle)
  );

  // constant writes, the ring first because it cannot wait
  frs_fifo #(
      .WIDTH(CA_W + CW),
      .DEPTH(WQ_DEPTH),
      .CNT_W(WQ_CNT_W)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_push),
      .push_data({wq_addr, wq_data}),
      .full     (wq_full),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .level    (wq_level)
  );

  assign wq_pop = ~ring_wr_valid & ~wq_empty;

  reg            cw_en_reg;
  reg [CA_W-1:0] cw_addr_reg;
  reg [  CW-1:0] cw_data_reg;

  always @(posedge clk) begin
    if (ring_wr_valid) begin
      cw_addr_reg <= ring_wr_addr;
      cw_data_reg <= {4'd0, ring_wr_data};
    end else begin
      cw_addr_reg <= wq_head[CW+:CA_W];
      cw_data_reg <= wq_head[CW-1:0];
    end
  end

  // lowest limb, then lowest code
  function better;
    input a_valid;
    input [LIMB_W-1:0] a_limb;
    input [FAIL_W-1:0] a_code;
    input b_valid;
    input [LIMB_W-1:0] b_limb;
    input [FAIL_W-1:0] b_code;
    begin
      better = a_valid && (!b_valid || ({a_limb, a_code} < {b_limb, b_code}));
    end
  endfunction

  wire pick_a = better(
      limb_fail_valid,
      limb_fail_limb,
      limb_fail_code,
      feed_fail_valid,
      feed_fail_limb,
      feed_fail_code
  );
  wire mid_valid = limb_fail_valid | feed_fail_valid;
  wire [LIMB_W-1:0] mid_limb = pick_a ? limb_fail_limb : feed_fail_limb;
  wire [FAIL_W-1:0] mid_code = pick_a ? limb_fail_code : feed_fail_code;
  wire pick_b = better(
      exp_fail_valid, exp_fail_limb, exp_fail_code, fail_reg, fail_limb_reg, fail_code_reg
  );
  wire low_valid = exp_fail_valid | fail_reg;
  wire [LIMB_W-1:0] low_limb = pick_b ? exp_fail_limb : fail_limb_reg;
  wire [FAIL_W-1:0] low_code = pick_b ? exp_fail_code : fail_code_reg;
  wire pick_mid = better(mid_valid, mid_limb, mid_code, low_valid, low_limb, low_code);

  wire all_idle = limb_done & feed_idle & exp_idle & wq_empty & ~cw_en_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (dv_start) begin
          state_next = S_CHECK;
        end
      end
      S_CHECK: begin
        state_next = (logn_bad || lvl_bad) ? S_DONE : S_RUN;
      end
      S_RUN: begin
        if (all_idle) begin
          state_next = S_DONE;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      logn_reg      <= {LOGN_W{1'b0}};
      lvl_reg       <= {LIMB_W{1'b0}};
      fail_reg      <= 1'b0;
      fail_limb_reg <= {LIMB_W{1'b0}};
      fail_code_reg <= `FRS_FAIL_NONE;
      cw_en_reg     <= 1'b0;
    end else begin
      state_reg <= state_next;
      cw_en_reg <= ring_wr_valid | ~wq_empty;
      if (state_reg == S_IDLE && dv_start) begin
        logn_reg      <= dv_logn;
        lvl_reg       <= dv_lvl;
        fail_reg      <= 1'b0;
        fail_limb_reg <= {LIMB_W{1'b0}};
        fail_code_reg <= `FRS_FAIL_NONE;
      end else if (state_reg == S_CHECK) begin
        fail_reg <= logn_bad | lvl_bad;
        if (logn_bad) begin
          fail_code_reg <= `FRS_FAIL_LOGN;
        end else if (lvl_bad) begin
          fail_code_reg <= `FRS_FAIL_LEVEL;
        end
      end else if (mid_valid | low_valid) begin
        fail_reg      <= 1'b1;
        fail_limb_reg <= pick_mid ? mid_limb : low_limb;
        fail_code_reg <= pick_mid ? mid_code : low_code;
      end
    end
  end

  always @(posedge clk) begin
    n_value_reg <= 36'd1 << logn_reg;
    exp_psi_reg <= (36'd1 << (logn_reg + 1'b1)) - 36'd1;
    exp_hi_reg  <= (36'd1 << LO) | (36'd1 << (logn_reg - 1'b1));
  end

  assign dv_busy      = (state_reg != S_IDLE);
  assign dv_cw_en     = cw_en_reg;
  assign dv_cw_addr   = cw_addr_reg;
  assign dv_cw_data   = cw_data_reg;
  assign dv_cr_en     = 1'b0;
  assign dv_cr_addr   = {CA_W{1'b0}};
  assign dv_done      = (state_reg == S_DONE);
  assign dv_ok        = (state_reg == S_DONE) & ~fail_reg;
  assign dv_fail_code = fail_code_reg;
  assign dv_fail_limb = fail_limb_reg;

endmodule
