`include "frs_defs.vh"

module m21_miter #(
    parameter L_MAX    = 24,
    parameter CA_W     = 10,
    parameter QA_W     = 5,
    parameter WQ_DEPTH = 8,
    parameter WQ_CNT_W = 4
) (
    input                   clk,
    input                   rst_n,
    input                   start,
    input [`FRS_LOGN_W-1:0] log_n,
    input [ `FRS_LVL_W-1:0] lvl,
    input [           35:0] sh_q,
    input                   sh_q_big,
    input [           35:0] sh_psi,
    input                   sh_psi_big,
    input                   rec_ready,
    input                   wq_full,
    input [   WQ_CNT_W-1:0] wq_level
);

  localparam LIMB_W = `FRS_LVL_W;
  localparam CW = `FRS_CONST_W;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_DECIDE = 4'd4;
  localparam [3:0] S_CALC = 4'd5;
  localparam [3:0] S_WREC = 4'd6;
  localparam [3:0] S_NEXT = 4'd11;
  localparam [3:0] S_DONE = 4'd12;

  wire              gold_sh_rd_en;
  wire [LIMB_W-1:0] gold_sh_rd_limb;
  wire              gold_qram_wr_en;
  wire [  QA_W-1:0] gold_qram_wr_addr;
  wire [      35:0] gold_qram_wr_data;
  wire              gold_rec_valid;
  wire [LIMB_W-1:0] gold_rec_limb;
  wire [  CA_W-5:0] gold_rec_row;
  wire [      35:0] gold_rec_q;
  wire [      35:0] gold_rec_qinv;
  wire [      35:0] gold_rec_r2;
  wire [      35:0] gold_rec_ninv;
  wire [      35:0] gold_rec_psi;
  wire              gold_wq_push;
  wire [  CA_W-1:0] gold_wq_addr;
  wire [    CW-1:0] gold_wq_data;
  wire              gold_fail_valid;
  wire [LIMB_W-1:0] gold_fail_limb;
  wire [       3:0] gold_fail_code;
  wire              gold_done;

  wire              gate_sh_rd_en;
  wire [LIMB_W-1:0] gate_sh_rd_limb;
  wire              gate_qram_wr_en;
  wire [  QA_W-1:0] gate_qram_wr_addr;
  wire [      35:0] gate_qram_wr_data;
  wire              gate_rec_valid;
  wire [LIMB_W-1:0] gate_rec_limb;
  wire [  CA_W-5:0] gate_rec_row;
  wire [      35:0] gate_rec_q;
  wire [      35:0] gate_rec_qinv;
  wire [      35:0] gate_rec_r2;
  wire [      35:0] gate_rec_ninv;
  wire [      35:0] gate_rec_psi;
  wire              gate_wq_push;
  wire [  CA_W-1:0] gate_wq_addr;
  wire [    CW-1:0] gate_wq_data;
  wire              gate_fail_valid;
  wire [LIMB_W-1:0] gate_fail_limb;
  wire [       3:0] gate_fail_code;
  wire              gate_done;

  frs_derive_limb #(
      .L_MAX   (L_MAX),
      .CA_W    (CA_W),
      .QA_W    (QA_W),
      .WQ_DEPTH(WQ_DEPTH),
      .WQ_CNT_W(WQ_CNT_W)
  ) u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .log_n       (log_n),
      .lvl         (lvl),
      .sh_rd_en    (gold_sh_rd_en),
      .sh_rd_limb  (gold_sh_rd_limb),
      .sh_q        (sh_q),
      .sh_q_big    (sh_q_big),
      .sh_psi      (sh_psi),
      .sh_psi_big  (sh_psi_big),
      .qram_wr_en  (gold_qram_wr_en),
      .qram_wr_addr(gold_qram_wr_addr),
      .qram_wr_data(gold_qram_wr_data),
      .rec_valid   (gold_rec_valid),
      .rec_ready   (rec_ready),
      .rec_limb    (gold_rec_limb),
      .rec_row     (gold_rec_row),
      .rec_q       (gold_rec_q),
      .rec_qinv    (gold_rec_qinv),
      .rec_r2      (gold_rec_r2),
      .rec_ninv    (gold_rec_ninv),
      .rec_psi     (gold_rec_psi),
      .wq_push     (gold_wq_push),
      .wq_addr     (gold_wq_addr),
      .wq_data     (gold_wq_data),
      .wq_full     (wq_full),
      .wq_level    (wq_level),
      .fail_valid  (gold_fail_valid),
      .fail_limb   (gold_fail_limb),
      .fail_code   (gold_fail_code),
      .done        (gold_done)
  );

  frs_derive_limb_mutant #(
      .L_MAX   (L_MAX),
      .CA_W    (CA_W),
      .QA_W    (QA_W),
      .WQ_DEPTH(WQ_DEPTH),
      .WQ_CNT_W(WQ_CNT_W)
  ) u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .log_n       (log_n),
      .lvl         (lvl),
      .sh_rd_en    (gate_sh_rd_en),
      .sh_rd_limb  (gate_sh_rd_limb),
      .sh_q        (sh_q),
      .sh_q_big    (sh_q_big),
      .sh_psi      (sh_psi),
      .sh_psi_big  (sh_psi_big),
      .qram_wr_en  (gate_qram_wr_en),
      .qram_wr_addr(gate_qram_wr_addr),
      .qram_wr_data(gate_qram_wr_data),
      .rec_valid   (gate_rec_valid),
      .rec_ready   (rec_ready),
      .rec_limb    (gate_rec_limb),
      .rec_row     (gate_rec_row),
      .rec_q       (gate_rec_q),
      .rec_qinv    (gate_rec_qinv),
      .rec_r2      (gate_rec_r2),
      .rec_ninv    (gate_rec_ninv),
      .rec_psi     (gate_rec_psi),
      .wq_push     (gate_wq_push),
      .wq_addr     (gate_wq_addr),
      .wq_data     (gate_wq_data),
      .wq_full     (wq_full),
      .wq_level    (wq_level),
      .fail_valid  (gate_fail_valid),
      .fail_limb   (gate_fail_limb),
      .fail_code   (gate_fail_code),
      .done        (gate_done)
  );

  // reset in the first cycle
  reg                   started = 1'b0;
  reg                   begun = 1'b0;
  reg                   zero_seen = 1'b0;
  reg [`FRS_LOGN_W-1:0] log_n_prev;
  reg [     LIMB_W-1:0] lvl_prev;

  always @(posedge clk) begin
    started <= 1'b1;
    log_n_prev <= log_n;
    lvl_prev <= lvl;
    if (!rst_n) begin
      begun <= 1'b0;
    end else if (start) begin
      begun <= 1'b1;
    end
    if (u_gold.state_reg == S_DECIDE && u_gold.bl_reg != u_gate.bl_reg) begin
      zero_seen <= 1'b1;
    end
  end

  // frs_derive starts the limb unit once per commit with L in range, holds log N and L until
  // dv_done, and starts a commit only after the dv_done of the one before, which waits for the
  // limb unit to be done
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    if (start) begin
      assume (lvl != {LIMB_W{1'b0}} && lvl <= L_MAX);
    end
    if (start && begun) begin
      assume (gold_done);
    end
    if (begun && !gold_done) begin
      assume (log_n == log_n_prev && lvl == lvl_prev);
    end
  end

  // outputs, each payload while its strobe is high
  always @(*) begin
    a_out_sh_rd_en: assert (gold_sh_rd_en == gate_sh_rd_en);
    a_out_qram_wr_en: assert (gold_qram_wr_en == gate_qram_wr_en);
    a_out_rec_valid: assert (gold_rec_valid == gate_rec_valid);
    a_out_wq_push: assert (gold_wq_push == gate_wq_push);
    a_out_fail_valid: assert (gold_fail_valid == gate_fail_valid);
    a_out_done: assert (gold_done == gate_done);
    if (gold_sh_rd_en) begin
      a_out_sh_rd_limb: assert (gold_sh_rd_limb == gate_sh_rd_limb);
    end
    if (gold_qram_wr_en) begin
      a_out_qram_wr: assert ({gold_qram_wr_addr, gold_qram_wr_data}
                             == {gate_qram_wr_addr, gate_qram_wr_data});
    end
    if (gold_rec_valid) begin
      a_out_rec: assert ({gold_rec_limb, gold_rec_row, gold_rec_q, gold_rec_qinv, gold_rec_r2,
                          gold_rec_ninv, gold_rec_psi}
                         == {gate_rec_limb, gate_rec_row, gate_rec_q, gate_rec_qinv, gate_rec_r2,
                             gate_rec_ninv, gate_rec_psi});
    end
    if (gold_wq_push) begin
      a_out_wq: assert ({gold_wq_addr, gold_wq_data} == {gate_wq_addr, gate_wq_data});
    end
    if (gold_fail_valid) begin
      a_out_fail: assert ({gold_fail_limb, gold_fail_code} == {gate_fail_limb, gate_fail_code});
    end
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  // the registers fed by bit_length differ only after a limb with q = 0, which fails the range
  // check in S_DECIDE, and S_DECIDE reloads them before any later limb reads them
  wire [3:0] state = u_gold.state_reg;
  wire       busy = (state >= S_CALC) && (state <= S_NEXT);

  always @(*) begin
`define FREE_bl_reg
`define FREE_k_reg
`define FREE_r_exp_reg
`define FREE_r_reg
`define FREE_one_reg
`include "state_frs_derive_limb.svh"
    h_bl_range: assert (u_gold.bl_reg <= 6'd36 && u_gate.bl_reg <= 6'd36);
    h_idle_before_start: assert (begun || state == S_IDLE);
    if (state != S_IDLE && state != S_DONE) begin
      h_limb_range: assert (u_gold.limb_reg < lvl && lvl <= L_MAX);
    end
    h_rec_idle: assert (!u_gold.rec_valid_reg || (state >= S_WREC && state <= S_NEXT));
    if (state == S_DECIDE && u_gold.q_reg == 36'd0) begin
      h_zero_fails: assert (u_gold.range_bad_reg);
    end
    if (state == S_DECIDE && u_gold.bl_reg != u_gate.bl_reg) begin
      h_zero_only: assert (u_gold.q_reg == 36'd0);
    end
    if (busy) begin
      h_busy_q: assert (u_gold.q_reg != 36'd0);
      h_busy_bl: assert (u_gold.bl_reg == u_gate.bl_reg);
      h_busy_k: assert (u_gold.k_reg == u_gate.k_reg);
      h_busy_r: assert ({u_gold.r_exp_reg, u_gold.r_reg} == {u_gate.r_exp_reg, u_gate.r_reg});
    end
    if (busy && (state != S_CALC || u_gold.r_exp_reg > 7'd35)) begin
      h_busy_one: assert (u_gold.one_reg == u_gate.one_reg);
    end
  end

`endif

  // the copies part, and a later commit still reaches S_CALC
  always @(*) begin
    c_zero: cover (u_gold.state_reg == S_DECIDE && u_gold.bl_reg != u_gate.bl_reg);
    c_calc_after_zero: cover (zero_seen && u_gold.state_reg == S_CALC);
  end

endmodule
