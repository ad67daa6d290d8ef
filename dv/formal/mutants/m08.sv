`include "frs_defs.vh"

module m08_miter #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24
) (
    input                                    clk,
    input                                    rst_n,
    input                                    dv_start,
    input [                 `FRS_SLOT_W-1:0] dv_slot,
    input [                 `FRS_LOGN_W-1:0] dv_logn,
    input [                  `FRS_LVL_W-1:0] dv_lvl,
    input [                            35:0] dv_sh_q,
    input                                    dv_sh_q_big,
    input [                            35:0] dv_sh_psi,
    input                                    dv_sh_psi_big,
    input [                `FRS_CONST_W-1:0] dv_cr_data
);

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam LIMB_W = `FRS_LVL_W;
  localparam FAIL_W = `FRS_FAIL_W;
  localparam CW = `FRS_CONST_W;

  localparam [1:0] D_RUN = 2'd2;
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_PSI = 3'd2;
  localparam [2:0] F_PAIR = 3'd5;
  localparam [2:0] F_DRAIN = 3'd6;
  localparam [3:0] L_IDLE = 4'd0;
  localparam [3:0] L_WREC = 4'd6;
  localparam [3:0] L_NEXT = 4'd11;
  localparam [3:0] L_DONE = 4'd12;

  wire              gold_busy;
  wire              gold_sh_rd_en;
  wire [LIMB_W-1:0] gold_sh_rd_limb;
  wire              gold_cw_en;
  wire [  CA_W-1:0] gold_cw_addr;
  wire [    CW-1:0] gold_cw_data;
  wire              gold_cr_en;
  wire [  CA_W-1:0] gold_cr_addr;
  wire              gold_done;
  wire              gold_ok;
  wire [FAIL_W-1:0] gold_fail_code;
  wire [LIMB_W-1:0] gold_fail_limb;

  wire              gate_busy;
  wire              gate_sh_rd_en;
  wire [LIMB_W-1:0] gate_sh_rd_limb;
  wire              gate_cw_en;
  wire [  CA_W-1:0] gate_cw_addr;
  wire [    CW-1:0] gate_cw_data;
  wire              gate_cr_en;
  wire [  CA_W-1:0] gate_cr_addr;
  wire              gate_done;
  wire              gate_ok;
  wire [FAIL_W-1:0] gate_fail_code;
  wire [LIMB_W-1:0] gate_fail_limb;

  frs_derive #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .dv_start     (dv_start),
      .dv_slot      (dv_slot),
      .dv_logn      (dv_logn),
      .dv_lvl       (dv_lvl),
      .dv_busy      (gold_busy),
      .dv_sh_rd_en  (gold_sh_rd_en),
      .dv_sh_rd_limb(gold_sh_rd_limb),
      .dv_sh_q      (dv_sh_q),
      .dv_sh_q_big  (dv_sh_q_big),
      .dv_sh_psi    (dv_sh_psi),
      .dv_sh_psi_big(dv_sh_psi_big),
      .dv_cw_en     (gold_cw_en),
      .dv_cw_addr   (gold_cw_addr),
      .dv_cw_data   (gold_cw_data),
      .dv_cr_en     (gold_cr_en),
      .dv_cr_addr   (gold_cr_addr),
      .dv_cr_data   (dv_cr_data),
      .dv_done      (gold_done),
      .dv_ok        (gold_ok),
      .dv_fail_code (gold_fail_code),
      .dv_fail_limb (gold_fail_limb)
  );

  frs_derive_mutant #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .dv_start     (dv_start),
      .dv_slot      (dv_slot),
      .dv_logn      (dv_logn),
      .dv_lvl       (dv_lvl),
      .dv_busy      (gate_busy),
      .dv_sh_rd_en  (gate_sh_rd_en),
      .dv_sh_rd_limb(gate_sh_rd_limb),
      .dv_sh_q      (dv_sh_q),
      .dv_sh_q_big  (dv_sh_q_big),
      .dv_sh_psi    (dv_sh_psi),
      .dv_sh_psi_big(dv_sh_psi_big),
      .dv_cw_en     (gate_cw_en),
      .dv_cw_addr   (gate_cw_addr),
      .dv_cw_data   (gate_cw_data),
      .dv_cr_en     (gate_cr_en),
      .dv_cr_addr   (gate_cr_addr),
      .dv_cr_data   (dv_cr_data),
      .dv_done      (gate_done),
      .dv_ok        (gate_ok),
      .dv_fail_code (gate_fail_code),
      .dv_fail_limb (gate_fail_limb)
  );

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // the slots start a derivation only while the engine is not busy
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    if (dv_start) begin
      assume (!gold_busy);
    end
  end

  // outputs, each payload while its strobe is high, and the result with dv_done
  always @(*) begin
    a_out_busy: assert (gold_busy == gate_busy);
    a_out_sh_rd_en: assert (gold_sh_rd_en == gate_sh_rd_en);
    a_out_cw_en: assert (gold_cw_en == gate_cw_en);
    a_out_cr_en: assert (gold_cr_en == gate_cr_en);
    a_out_done: assert (gold_done == gate_done);
    if (gold_sh_rd_en) begin
      a_out_sh_rd_limb: assert (gold_sh_rd_limb == gate_sh_rd_limb);
    end
    if (gold_cw_en) begin
      a_out_cw: assert ({gold_cw_addr, gold_cw_data} == {gate_cw_addr, gate_cw_data});
    end
    if (gold_cr_en) begin
      a_out_cr_addr: assert (gold_cr_addr == gate_cr_addr);
    end
    if (gold_done) begin
      a_out_result: assert ({gold_ok, gold_fail_code, gold_fail_limb}
                            == {gate_ok, gate_fail_code, gate_fail_limb});
    end
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  // the mutant repeats the duplicate failure on every cycle that the pair check waits for the
  // multiply slot, which registers the failure early with the same limb and code
  localparam REC_W = 1 + LIMB_W + FAIL_W;

  wire [       1:0] derive_state = u_gold.state_reg;
  wire [       2:0] feed_state = u_gold.u_feed.state_reg;
  wire [       3:0] limb_state = u_gold.u_limb.state_reg;
  wire              compare = u_gold.qram_rd_data == u_gold.u_feed.q_reg;
  wire              owed = (feed_state == F_PAIR && compare) || u_gold.u_feed.dup_reg;
  wire [LIMB_W-1:0] dup_limb = u_gold.u_feed.limb_reg;
  wire [ REC_W-1:0] gold_record = {u_gold.fail_reg, u_gold.fail_limb_reg, u_gold.fail_code_reg};
  wire [ REC_W-1:0] gate_record = {u_gate.fail_reg, u_gate.fail_limb_reg, u_gate.fail_code_reg};
  wire              dup_first = !u_gold.fail_reg || ({dup_limb, `FRS_FAIL_DUPLICATE}
                                                     < gold_record[REC_W-2:0]);
  wire [ REC_W-1:0] early_record = dup_first ? {1'b1, dup_limb, `FRS_FAIL_DUPLICATE} : gold_record;

  always @(*) begin
`define FREE_u_feed_dup_reg
`define FREE_fail_reg
`define FREE_fail_limb_reg
`define FREE_fail_code_reg
`include "state_frs_derive.svh"
    h_dup: assert (!u_gold.u_feed.dup_reg || u_gate.u_feed.dup_reg);
    if (u_gate.u_feed.dup_reg && !u_gold.u_feed.dup_reg) begin
      h_dup_extra: assert (feed_state == F_PAIR && compare);
    end
    h_record: assert (gate_record == gold_record || (owed && gate_record == early_record));
    if (u_gold.u_feed.dup_reg) begin
      h_dup_state: assert (feed_state == F_PAIR || feed_state == F_DRAIN);
    end
    if (feed_state >= F_PSI) begin
      h_dup_limb: assert (u_gold.u_feed.dup_limb_reg == u_gold.u_feed.limb_reg);
    end
    if (feed_state != F_IDLE) begin
      h_feed_run: assert (derive_state == D_RUN);
      h_feed_limb: assert (u_gold.u_feed.limb_reg < u_gold.lvl_reg && u_gold.lvl_reg <= L_MAX);
    end
    if (limb_state != L_IDLE && limb_state != L_DONE) begin
      h_limb_run: assert (derive_state == D_RUN);
      h_limb_limb: assert (u_gold.u_limb.limb_reg < u_gold.lvl_reg && u_gold.lvl_reg <= L_MAX);
    end
    if (u_gold.u_limb.rec_valid_reg) begin
      h_rec_state: assert (limb_state >= L_WREC && limb_state <= L_NEXT);
    end
    h_ring_pos: assert (u_gold.u_exp.pos_reg <= 4'd12);
  end

`endif

endmodule
