`include "frs_ntt_defs.vh"

module m34_miter #(
    parameter LOG_N_MAX = 12,
    parameter NUM_LANES = 4
) (
    input clk,
    input rst_n,
    input stop,
    input bat_valid,
    input bat_inverse,
    input bat_pass,
    input [`FRS_NTT_LOGN_W-1:0] bat_log_n,
    input [`FRS_NTT_LIMB_W-1:0] bat_limb,
    input [7:0] bat_index,
    input bat_last,
    input [`FRS_NTT_AXI_AW-1:0] bat_rd_base,
    input [`FRS_NTT_AXI_AW-1:0] bat_wr_base,
    input rd_cmd_ready,
    input ld_valid,
    input [1:0] ld_region,
    input [(LOG_N_MAX+1)/2-1:0] ld_word,
    input [1:0] ld_beat,
    input [`FRS_NTT_AXI_DW-1:0] ld_data,
    input tbl_we,
    input tbl_buf,
    input [1:0] tbl_kind,
    input [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    input [`FRS_NTT_RES_W-1:0] tbl_data,
    input tbl_ready,
    input tbl_ready_buf,
    input wr_ready
);

  wire gold_bat_ready;
  wire gold_core_idle;
  wire gold_lane_busy;
  wire gold_rd_cmd_valid;
  wire [`FRS_NTT_AXI_AW-1:0] gold_rd_cmd_addr;
  wire [1:0] gold_rd_cmd_region;
  wire [(LOG_N_MAX+1)/2-1:0] gold_rd_cmd_word;
  wire [`FRS_NTT_LIMB_W-1:0] gold_rd_cmd_limb;
  wire [`FRS_NTT_PHASE_W-1:0] gold_rd_cmd_phase;
  wire gold_tbl_release;
  wire gold_tbl_release_buf;
  wire gold_wr_valid;
  wire [`FRS_NTT_AXI_DW-1:0] gold_wr_data;
  wire gold_wr_last;
  wire [`FRS_NTT_AXI_AW-1:0] gold_wr_addr;
  wire [`FRS_NTT_LIMB_W-1:0] gold_wr_limb;
  wire [`FRS_NTT_PHASE_W-1:0] gold_wr_phase;

  wire gate_bat_ready;
  wire gate_core_idle;
  wire gate_lane_busy;
  wire gate_rd_cmd_valid;
  wire [`FRS_NTT_AXI_AW-1:0] gate_rd_cmd_addr;
  wire [1:0] gate_rd_cmd_region;
  wire [(LOG_N_MAX+1)/2-1:0] gate_rd_cmd_word;
  wire [`FRS_NTT_LIMB_W-1:0] gate_rd_cmd_limb;
  wire [`FRS_NTT_PHASE_W-1:0] gate_rd_cmd_phase;
  wire gate_tbl_release;
  wire gate_tbl_release_buf;
  wire gate_wr_valid;
  wire [`FRS_NTT_AXI_DW-1:0] gate_wr_data;
  wire gate_wr_last;
  wire [`FRS_NTT_AXI_AW-1:0] gate_wr_addr;
  wire [`FRS_NTT_LIMB_W-1:0] gate_wr_limb;
  wire [`FRS_NTT_PHASE_W-1:0] gate_wr_phase;

  frs_ntt_core #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .stop(stop),
      .bat_valid(bat_valid),
      .bat_ready(gold_bat_ready),
      .bat_inverse(bat_inverse),
      .bat_pass(bat_pass),
      .bat_log_n(bat_log_n),
      .bat_limb(bat_limb),
      .bat_index(bat_index),
      .bat_last(bat_last),
      .bat_rd_base(bat_rd_base),
      .bat_wr_base(bat_wr_base),
      .core_idle(gold_core_idle),
      .lane_busy(gold_lane_busy),
      .rd_cmd_valid(gold_rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr(gold_rd_cmd_addr),
      .rd_cmd_region(gold_rd_cmd_region),
      .rd_cmd_word(gold_rd_cmd_word),
      .rd_cmd_limb(gold_rd_cmd_limb),
      .rd_cmd_phase(gold_rd_cmd_phase),
      .ld_valid(ld_valid),
      .ld_region(ld_region),
      .ld_word(ld_word),
      .ld_beat(ld_beat),
      .ld_data(ld_data),
      .tbl_we(tbl_we),
      .tbl_buf(tbl_buf),
      .tbl_kind(tbl_kind),
      .tbl_index(tbl_index),
      .tbl_data(tbl_data),
      .tbl_ready(tbl_ready),
      .tbl_ready_buf(tbl_ready_buf),
      .tbl_release(gold_tbl_release),
      .tbl_release_buf(gold_tbl_release_buf),
      .wr_valid(gold_wr_valid),
      .wr_ready(wr_ready),
      .wr_data(gold_wr_data),
      .wr_last(gold_wr_last),
      .wr_addr(gold_wr_addr),
      .wr_limb(gold_wr_limb),
      .wr_phase(gold_wr_phase)
  );

  frs_ntt_core_mutant #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .stop(stop),
      .bat_valid(bat_valid),
      .bat_ready(gate_bat_ready),
      .bat_inverse(bat_inverse),
      .bat_pass(bat_pass),
      .bat_log_n(bat_log_n),
      .bat_limb(bat_limb),
      .bat_index(bat_index),
      .bat_last(bat_last),
      .bat_rd_base(bat_rd_base),
      .bat_wr_base(bat_wr_base),
      .core_idle(gate_core_idle),
      .lane_busy(gate_lane_busy),
      .rd_cmd_valid(gate_rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr(gate_rd_cmd_addr),
      .rd_cmd_region(gate_rd_cmd_region),
      .rd_cmd_word(gate_rd_cmd_word),
      .rd_cmd_limb(gate_rd_cmd_limb),
      .rd_cmd_phase(gate_rd_cmd_phase),
      .ld_valid(ld_valid),
      .ld_region(ld_region),
      .ld_word(ld_word),
      .ld_beat(ld_beat),
      .ld_data(ld_data),
      .tbl_we(tbl_we),
      .tbl_buf(tbl_buf),
      .tbl_kind(tbl_kind),
      .tbl_index(tbl_index),
      .tbl_data(tbl_data),
      .tbl_ready(tbl_ready),
      .tbl_ready_buf(tbl_ready_buf),
      .tbl_release(gate_tbl_release),
      .tbl_release_buf(gate_tbl_release_buf),
      .wr_valid(gate_wr_valid),
      .wr_ready(wr_ready),
      .wr_data(gate_wr_data),
      .wr_last(gate_wr_last),
      .wr_addr(gate_wr_addr),
      .wr_limb(gate_wr_limb),
      .wr_phase(gate_wr_phase)
  );

  // reset in the first cycle
  reg started = 1'b0;
  reg parted = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (u_gold.g_region[0].started_bit_reg != u_gate.g_region[0].started_bit_reg) begin
      parted <= 1'b1;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the cut submodules answer alike while they are driven alike
  always @(*) begin
`include "cut_frs_ntt_core.svh"
  end

  // outputs, payloads included, in every cycle
  always @(*) begin
    a_out_bat_ready: assert (gold_bat_ready == gate_bat_ready);
    a_out_core_idle: assert (gold_core_idle == gate_core_idle);
    a_out_lane_busy: assert (gold_lane_busy == gate_lane_busy);
    a_out_rd_cmd_valid: assert (gold_rd_cmd_valid == gate_rd_cmd_valid);
    a_out_rd_cmd_addr: assert (gold_rd_cmd_addr == gate_rd_cmd_addr);
    a_out_rd_cmd_region: assert (gold_rd_cmd_region == gate_rd_cmd_region);
    a_out_rd_cmd_word: assert (gold_rd_cmd_word == gate_rd_cmd_word);
    a_out_rd_cmd_limb: assert (gold_rd_cmd_limb == gate_rd_cmd_limb);
    a_out_rd_cmd_phase: assert (gold_rd_cmd_phase == gate_rd_cmd_phase);
    a_out_tbl_release: assert (gold_tbl_release == gate_tbl_release);
    a_out_tbl_release_buf: assert (gold_tbl_release_buf == gate_tbl_release_buf);
    a_out_wr_valid: assert (gold_wr_valid == gate_wr_valid);
    a_out_wr_data: assert (gold_wr_data == gate_wr_data);
    a_out_wr_last: assert (gold_wr_last == gate_wr_last);
    a_out_wr_addr: assert (gold_wr_addr == gate_wr_addr);
    a_out_wr_limb: assert (gold_wr_limb == gate_wr_limb);
    a_out_wr_phase: assert (gold_wr_phase == gate_wr_phase);
  end

`ifndef OUTPUTS_ONLY
  // induction invariants
  // started_bit_reg is read only through xf_start, which also needs the region busy, and the
  // load start that makes a region busy clears the bit in both copies
  always @(*) begin
`define FREE_g_region_0__started_bit_reg
`define FREE_g_region_1__started_bit_reg
`define FREE_g_region_2__started_bit_reg
`include "state_frs_ntt_core.svh"
    if (u_gold.g_region[0].busy_bit_reg) begin
      h_started_0: assert (u_gold.g_region[0].started_bit_reg == u_gate.g_region[0].started_bit_reg);
    end
    if (u_gold.g_region[1].busy_bit_reg) begin
      h_started_1: assert (u_gold.g_region[1].started_bit_reg == u_gate.g_region[1].started_bit_reg);
    end
    if (u_gold.g_region[2].busy_bit_reg) begin
      h_started_2: assert (u_gold.g_region[2].started_bit_reg == u_gate.g_region[2].started_bit_reg);
    end
  end

`endif

  // the copies part after reset and agree again once region 0 is loaded
  always @(*) begin
    c_parted: cover (u_gold.g_region[0].started_bit_reg != u_gate.g_region[0].started_bit_reg);
    c_busy_after_parted: cover (parted && u_gold.g_region[0].busy_bit_reg);
  end

endmodule
