`include "frs_ntt_defs.vh"

module m42_miter #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input clk,
    input rst_n,
    input jq_empty,
    input [`FRS_NTT_DESC_W-1:0] jq_head,
    input cq_full,
    input abort_valid,
    input [`FRS_NTT_TAG_W-1:0] abort_tag,
    input setup_done,
    input setup_fail,
    input [`FRS_NTT_LIMB_W-1:0] setup_limb,
    input [`FRS_NTT_CHECK_W-1:0] setup_check,
    input setup_idle,
    input bat_ready,
    input core_idle,
    input rd_err_valid,
    input [`FRS_NTT_STATUS_W-1:0] rd_err_status,
    input [2-1:0] rd_err_resp,
    input [`FRS_NTT_LIMB_W-1:0] rd_err_limb,
    input [`FRS_NTT_PHASE_W-1:0] rd_err_phase,
    input wr_err_valid,
    input [2-1:0] wr_err_resp,
    input [`FRS_NTT_LIMB_W-1:0] wr_err_limb,
    input [`FRS_NTT_PHASE_W-1:0] wr_err_phase,
    input rd_idle,
    input wr_idle
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_STOP = 4'd11;

  wire gold_jq_pop;
  wire gold_cq_push;
  wire [`FRS_NTT_CPL_W-1:0] gold_cq_push_entry;
  wire gold_run_busy;
  wire gold_setup_start;
  wire gold_setup_inverse;
  wire [`FRS_NTT_LOGN_W-1:0] gold_setup_log_n;
  wire [`FRS_NTT_L_W-1:0] gold_setup_l;
  wire [`FRS_NTT_AXI_AW-1:0] gold_setup_prm_addr;
  wire gold_stop;
  wire gold_bat_valid;
  wire gold_bat_inverse;
  wire gold_bat_pass;
  wire [`FRS_NTT_LOGN_W-1:0] gold_bat_log_n;
  wire [`FRS_NTT_LIMB_W-1:0] gold_bat_limb;
  wire [8-1:0] gold_bat_index;
  wire gold_bat_last;
  wire [`FRS_NTT_AXI_AW-1:0] gold_bat_rd_base;
  wire [`FRS_NTT_AXI_AW-1:0] gold_bat_wr_base;

  wire gate_jq_pop;
  wire gate_cq_push;
  wire [`FRS_NTT_CPL_W-1:0] gate_cq_push_entry;
  wire gate_run_busy;
  wire gate_setup_start;
  wire gate_setup_inverse;
  wire [`FRS_NTT_LOGN_W-1:0] gate_setup_log_n;
  wire [`FRS_NTT_L_W-1:0] gate_setup_l;
  wire [`FRS_NTT_AXI_AW-1:0] gate_setup_prm_addr;
  wire gate_stop;
  wire gate_bat_valid;
  wire gate_bat_inverse;
  wire gate_bat_pass;
  wire [`FRS_NTT_LOGN_W-1:0] gate_bat_log_n;
  wire [`FRS_NTT_LIMB_W-1:0] gate_bat_limb;
  wire [8-1:0] gate_bat_index;
  wire gate_bat_last;
  wire [`FRS_NTT_AXI_AW-1:0] gate_bat_rd_base;
  wire [`FRS_NTT_AXI_AW-1:0] gate_bat_wr_base;

  frs_ntt_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .jq_empty(jq_empty),
      .jq_head(jq_head),
      .jq_pop(gold_jq_pop),
      .cq_push(gold_cq_push),
      .cq_push_entry(gold_cq_push_entry),
      .cq_full(cq_full),
      .abort_valid(abort_valid),
      .abort_tag(abort_tag),
      .run_busy(gold_run_busy),
      .setup_start(gold_setup_start),
      .setup_inverse(gold_setup_inverse),
      .setup_log_n(gold_setup_log_n),
      .setup_l(gold_setup_l),
      .setup_prm_addr(gold_setup_prm_addr),
      .setup_done(setup_done),
      .setup_fail(setup_fail),
      .setup_limb(setup_limb),
      .setup_check(setup_check),
      .setup_idle(setup_idle),
      .stop(gold_stop),
      .bat_valid(gold_bat_valid),
      .bat_ready(bat_ready),
      .bat_inverse(gold_bat_inverse),
      .bat_pass(gold_bat_pass),
      .bat_log_n(gold_bat_log_n),
      .bat_limb(gold_bat_limb),
      .bat_index(gold_bat_index),
      .bat_last(gold_bat_last),
      .bat_rd_base(gold_bat_rd_base),
      .bat_wr_base(gold_bat_wr_base),
      .core_idle(core_idle),
      .rd_err_valid(rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_resp(rd_err_resp),
      .rd_err_limb(rd_err_limb),
      .rd_err_phase(rd_err_phase),
      .wr_err_valid(wr_err_valid),
      .wr_err_resp(wr_err_resp),
      .wr_err_limb(wr_err_limb),
      .wr_err_phase(wr_err_phase),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle)
  );

  frs_ntt_seq_mutant #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .jq_empty(jq_empty),
      .jq_head(jq_head),
      .jq_pop(gate_jq_pop),
      .cq_push(gate_cq_push),
      .cq_push_entry(gate_cq_push_entry),
      .cq_full(cq_full),
      .abort_valid(abort_valid),
      .abort_tag(abort_tag),
      .run_busy(gate_run_busy),
      .setup_start(gate_setup_start),
      .setup_inverse(gate_setup_inverse),
      .setup_log_n(gate_setup_log_n),
      .setup_l(gate_setup_l),
      .setup_prm_addr(gate_setup_prm_addr),
      .setup_done(setup_done),
      .setup_fail(setup_fail),
      .setup_limb(setup_limb),
      .setup_check(setup_check),
      .setup_idle(setup_idle),
      .stop(gate_stop),
      .bat_valid(gate_bat_valid),
      .bat_ready(bat_ready),
      .bat_inverse(gate_bat_inverse),
      .bat_pass(gate_bat_pass),
      .bat_log_n(gate_bat_log_n),
      .bat_limb(gate_bat_limb),
      .bat_index(gate_bat_index),
      .bat_last(gate_bat_last),
      .bat_rd_base(gate_bat_rd_base),
      .bat_wr_base(gate_bat_wr_base),
      .core_idle(core_idle),
      .rd_err_valid(rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_resp(rd_err_resp),
      .rd_err_limb(rd_err_limb),
      .rd_err_phase(rd_err_phase),
      .wr_err_valid(wr_err_valid),
      .wr_err_resp(wr_err_resp),
      .wr_err_limb(wr_err_limb),
      .wr_err_phase(wr_err_phase),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle)
  );
  // reset in the first cycle
  reg started = 1'b0;
  reg parted = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (u_gold.idle_seen_reg != u_gate.idle_seen_reg) begin
      parted <= 1'b1;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // outputs, payloads included, in every cycle
  always @(*) begin
    a_out_jq_pop: assert (gold_jq_pop == gate_jq_pop);
    a_out_cq_push: assert (gold_cq_push == gate_cq_push);
    a_out_cq_push_entry: assert (gold_cq_push_entry == gate_cq_push_entry);
    a_out_run_busy: assert (gold_run_busy == gate_run_busy);
    a_out_setup_start: assert (gold_setup_start == gate_setup_start);
    a_out_setup_inverse: assert (gold_setup_inverse == gate_setup_inverse);
    a_out_setup_log_n: assert (gold_setup_log_n == gate_setup_log_n);
    a_out_setup_l: assert (gold_setup_l == gate_setup_l);
    a_out_setup_prm_addr: assert (gold_setup_prm_addr == gate_setup_prm_addr);
    a_out_stop: assert (gold_stop == gate_stop);
    a_out_bat_valid: assert (gold_bat_valid == gate_bat_valid);
    a_out_bat_inverse: assert (gold_bat_inverse == gate_bat_inverse);
    a_out_bat_pass: assert (gold_bat_pass == gate_bat_pass);
    a_out_bat_log_n: assert (gold_bat_log_n == gate_bat_log_n);
    a_out_bat_limb: assert (gold_bat_limb == gate_bat_limb);
    a_out_bat_index: assert (gold_bat_index == gate_bat_index);
    a_out_bat_last: assert (gold_bat_last == gate_bat_last);
    a_out_bat_rd_base: assert (gold_bat_rd_base == gate_bat_rd_base);
    a_out_bat_wr_base: assert (gold_bat_wr_base == gate_bat_wr_base);
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  // idle_seen_reg is read only through idle_held outside ST_IDLE, and the copies agree from the
  // first cycle after reset, because leaving ST_IDLE clears it and staying loads idle_now
  always @(*) begin
`define FREE_idle_seen_reg
`include "state_frs_ntt_seq.svh"
    if (u_gold.state_reg != ST_IDLE) begin
      h_idle_seen: assert (u_gold.idle_seen_reg == u_gate.idle_seen_reg);
    end
  end

`endif

  // the copies part after reset, and a later job still leaves ST_STOP
  always @(*) begin
    c_parted: cover (u_gold.idle_seen_reg != u_gate.idle_seen_reg);
    c_stop_after_parted: cover (parted && u_gold.state_reg == ST_STOP && gold_cq_push);
  end

endmodule
