`include "frs_ks_defs.vh"

module m84_miter #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24
) (
    input                       clk,
    input                       rst_n,
    input                       job_start,
    input                       stop,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input  [`FRS_KS_LCNT_W-1:0] job_l,
    input  [`FRS_KS_LCNT_W-1:0] job_kl,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    input  [`FRS_KS_AXI_AW-1:0] job_prm_addr,
    input                       prm_rd_ready,
    input                       prm_rdata_valid,
    input  [`FRS_KS_AXI_DW-1:0] prm_rdata
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_CMD_A = 2'd1;
  localparam [1:0] F_CMD_B = 2'd2;
  localparam [1:0] F_BEATS = 2'd3;

  wire gold_rd_valid;
  wire [`FRS_KS_RC_W-1:0] gold_rd_cmd;
  wire [1:0] gold_cap_we;
  wire [IDX_W-1:0] gold_cap_idx0;
  wire [IDX_W-1:0] gold_cap_idx1;
  wire [RW-1:0] gold_cap_q0;
  wire [RW-1:0] gold_cap_q1;
  wire [RW-1:0] gold_cap_psi0;
  wire [RW-1:0] gold_cap_psi1;
  wire gold_first_bad;
  wire [IDX_W:0] gold_first_pos;
  wire [`FRS_KS_LIMB_W-1:0] gold_first_entry;
  wire [`FRS_KS_CHECK_W-1:0] gold_first_check;
  wire gold_done;
  wire gold_idle;

  wire gate_rd_valid;
  wire [`FRS_KS_RC_W-1:0] gate_rd_cmd;
  wire [1:0] gate_cap_we;
  wire [IDX_W-1:0] gate_cap_idx0;
  wire [IDX_W-1:0] gate_cap_idx1;
  wire [RW-1:0] gate_cap_q0;
  wire [RW-1:0] gate_cap_q1;
  wire [RW-1:0] gate_cap_psi0;
  wire [RW-1:0] gate_cap_psi1;
  wire gate_first_bad;
  wire [IDX_W:0] gate_first_pos;
  wire [`FRS_KS_LIMB_W-1:0] gate_first_entry;
  wire [`FRS_KS_CHECK_W-1:0] gate_first_check;
  wire gate_done;
  wire gate_idle;

  frs_ks_setup_fetch #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .stop           (stop),
      .job_log_n      (job_log_n),
      .job_l          (job_l),
      .job_kl         (job_kl),
      .job_k          (job_k),
      .job_prm_addr   (job_prm_addr),
      .prm_rd_valid   (gold_rd_valid),
      .prm_rd_ready   (prm_rd_ready),
      .prm_rd_cmd     (gold_rd_cmd),
      .prm_rdata_valid(prm_rdata_valid),
      .prm_rdata      (prm_rdata),
      .cap_we         (gold_cap_we),
      .cap_idx0       (gold_cap_idx0),
      .cap_idx1       (gold_cap_idx1),
      .cap_q0         (gold_cap_q0),
      .cap_q1         (gold_cap_q1),
      .cap_psi0       (gold_cap_psi0),
      .cap_psi1       (gold_cap_psi1),
      .first_bad      (gold_first_bad),
      .first_pos      (gold_first_pos),
      .first_entry    (gold_first_entry),
      .first_check    (gold_first_check),
      .done           (gold_done),
      .idle           (gold_idle)
  );

  frs_ks_setup_fetch_mutant #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .stop           (stop),
      .job_log_n      (job_log_n),
      .job_l          (job_l),
      .job_kl         (job_kl),
      .job_k          (job_k),
      .job_prm_addr   (job_prm_addr),
      .prm_rd_valid   (gate_rd_valid),
      .prm_rd_ready   (prm_rd_ready),
      .prm_rd_cmd     (gate_rd_cmd),
      .prm_rdata_valid(prm_rdata_valid),
      .prm_rdata      (prm_rdata),
      .cap_we         (gate_cap_we),
      .cap_idx0       (gate_cap_idx0),
      .cap_idx1       (gate_cap_idx1),
      .cap_q0         (gate_cap_q0),
      .cap_q1         (gate_cap_q1),
      .cap_psi0       (gate_cap_psi0),
      .cap_psi1       (gate_cap_psi1),
      .first_bad      (gate_first_bad),
      .first_pos      (gate_first_pos),
      .first_entry    (gate_first_entry),
      .first_check    (gate_first_check),
      .done           (gate_done),
      .idle           (gate_idle)
  );

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // beats the read engine still owes the unit
  reg [7:0] owed_reg = 8'd0;
  wire cmd_take = gold_rd_valid && prm_rd_ready;
  wire [`FRS_KS_BEATS_W-1:0] cmd_beats = gold_rd_cmd[`FRS_KS_RC_BEATS];

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      owed_reg <= 8'd0;
    end else begin
      owed_reg <= owed_reg + (cmd_take ? cmd_beats[7:0] : 8'd0)
          - {7'd0, prm_rdata_valid};
    end
  end

  // a validated job started on an idle unit, and beats only of commands taken and not stopped
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    if (job_start) begin
      assume (gold_idle && !stop);
      assume ((job_l != 0) && (job_kl >= job_l) && (job_kl <= L_MAX));
      assume ((job_k != 0) && (job_k <= 4'd8));
    end
    if (prm_rdata_valid) begin
      assume ((owed_reg != 8'd0) && !stop && rst_n);
    end
  end

  // outputs, payloads while their strobe is high
  always @(*) begin
    a_out_rd_valid: assert (gold_rd_valid == gate_rd_valid);
    if (gold_rd_valid) begin
      a_out_rd_cmd: assert (gold_rd_cmd == gate_rd_cmd);
    end
    a_out_cap_we: assert (gold_cap_we == gate_cap_we);
    if (gold_cap_we[0]) begin
      a_out_cap0: assert ((gold_cap_idx0 == gate_cap_idx0) && (gold_cap_q0 == gate_cap_q0)
          && (gold_cap_psi0 == gate_cap_psi0));
    end
    if (gold_cap_we[1]) begin
      a_out_cap1: assert ((gold_cap_idx1 == gate_cap_idx1) && (gold_cap_q1 == gate_cap_q1)
          && (gold_cap_psi1 == gate_cap_psi1));
    end
    a_out_first_bad: assert (gold_first_bad == gate_first_bad);
    if (gold_first_bad) begin
      a_out_first: assert ((gold_first_pos == gate_first_pos)
          && (gold_first_entry == gate_first_entry) && (gold_first_check == gate_first_check));
    end
    a_out_done: assert (gold_done == gate_done);
    a_out_idle: assert (gold_idle == gate_idle);
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  wire [9:0] owed_sum = {2'b00, owed_reg} + {4'd0, u_gold.got_reg};

  // the beats owed and taken make up those of the commands taken, so none is left once the
  // count is reached, and the two copies take the same beats
  always @(*) begin
`include "state_frs_ks_setup_fetch.svh"
    h_got_range: assert (u_gold.got_reg <= u_gold.beat_total);
    if (u_gold.state_reg != F_IDLE) begin
      h_beats_a: assert (u_gold.beats_a_reg != 0);
      h_beats_b: assert (u_gold.beats_b_reg != 0);
    end
    case (u_gold.state_reg)
      F_IDLE: h_owed_idle: assert (owed_reg == 8'd0);
      F_CMD_A: h_owed_cmd_a: assert ((owed_reg == 8'd0) && (u_gold.got_reg == 0));
      F_CMD_B: h_owed_cmd_b: assert (owed_sum == {5'd0, u_gold.beats_a_reg});
      default: h_owed_beats: assert (owed_sum == {4'd0, u_gold.beat_total});
    endcase
  end
`endif

  // a fetch reaches the cycle after its last beat, where the copies could part, and ends
  always @(*) begin
    c_last_beat: cover ((u_gold.state_reg == F_BEATS) && (u_gold.got_reg == u_gold.beat_total)
        && u_gold.cap_valid_reg);
    c_done: cover (gold_done);
  end

endmodule
