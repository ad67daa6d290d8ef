`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_setup #(
    parameter LOG_N_MAX = 17
) (
    input                           clk,
    input                           rst_n,
    input                           setup_start,
    input                           setup_inverse,
    input  [   `FRS_NTT_LOGN_W-1:0] setup_log_n,
    input  [      `FRS_NTT_L_W-1:0] setup_l,
    input  [   `FRS_NTT_AXI_AW-1:0] setup_prm_addr,
    output                          setup_done,
    output                          setup_fail,
    output [   `FRS_NTT_LIMB_W-1:0] setup_limb,
    output [  `FRS_NTT_CHECK_W-1:0] setup_check,
    output                          setup_idle,
    input                           stop,
    output                          prm_cmd_valid,
    input                           prm_cmd_ready,
    output [   `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    output [                   5:0] prm_cmd_beats,
    input                           prm_valid,
    input  [   `FRS_NTT_AXI_DW-1:0] prm_data,
    input  [   `FRS_NTT_LIMB_W-1:0] q_limb,
    output [    `FRS_NTT_RES_W-1:0] q_value,
    output                          tbl_we,
    output                          tbl_buf,
    output [                   1:0] tbl_kind,
    output [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    output [    `FRS_NTT_RES_W-1:0] tbl_data,
    output                          tbl_ready,
    output                          tbl_ready_buf,
    input                           tbl_release,
    input                           tbl_release_buf
);

  localparam RW = `FRS_NTT_RES_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam CONST_W = 5 * RW;

  // limb constants
  wire               const_wr_en;
  wire [ LIMB_W-1:0] const_wr_limb;
  wire [     RW-1:0] wr_q;
  wire [     RW-1:0] wr_qinv;
  wire [     RW-1:0] wr_r2;
  wire [     RW-1:0] wr_psi;
  wire [     RW-1:0] wr_ninv;
  wire               const_rd_en;
  wire [ LIMB_W-1:0] const_rd_limb;
  wire [CONST_W-1:0] const_rd_data;

  frs_ram_1r1w #(
      .WIDTH (CONST_W),
      .DEPTH (`FRS_NTT_L_MAX),
      .ADDR_W(LIMB_W)
  ) u_const (
      .clk    (clk),
      .wr_en  (rst_n & const_wr_en),
      .wr_addr(const_wr_limb),
      .wr_data({wr_ninv, wr_psi, wr_r2, wr_qinv, wr_q}),
      .rd_en  (rst_n & const_rd_en),
      .rd_addr(const_rd_limb),
      .rd_data(const_rd_data)
  );

  // check phase
  wire check_done;
  wire check_fail;
  wire check_idle;

  frs_ntt_setup_check #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (setup_start),
      .log_n        (setup_log_n),
      .num_limbs    (setup_l),
      .prm_addr     (setup_prm_addr),
      .stop         (stop),
      .prm_cmd_valid(prm_cmd_valid),
      .prm_cmd_ready(prm_cmd_ready),
      .prm_cmd_addr (prm_cmd_addr),
      .prm_cmd_beats(prm_cmd_beats),
      .prm_valid    (prm_valid),
      .prm_data     (prm_data),
      .q_limb       (q_limb),
      .q_value      (q_value),
      .done         (check_done),
      .fail         (check_fail),
      .fail_limb    (setup_limb),
      .fail_check   (setup_check),
      .const_wr_en  (const_wr_en),
      .const_wr_limb(const_wr_limb),
      .const_q      (wr_q),
      .const_qinv   (wr_qinv),
      .const_r2     (wr_r2),
      .const_psi    (wr_psi),
      .const_ninv   (wr_ninv),
      .idle         (check_idle)
  );

  // table builds
  wire table_idle;

  frs_ntt_setup_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (check_done && !check_fail && !stop),
      .inverse        (setup_inverse),
      .log_n          (setup_log_n),
      .num_limbs      (setup_l),
      .stop           (stop),
      .const_rd_en    (const_rd_en),
      .const_rd_limb  (const_rd_limb),
      .const_q        (const_rd_data[0*RW+:RW]),
      .const_qinv     (const_rd_data[1*RW+:RW]),
      .const_r2       (const_rd_data[2*RW+:RW]),
      .const_psi      (const_rd_data[3*RW+:RW]),
      .const_ninv     (const_rd_data[4*RW+:RW]),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (tbl_release),
      .tbl_release_buf(tbl_release_buf),
      .idle           (table_idle)
  );

  // Stop drops every operation still in a multiplier (the live lines of both units), so a
  // new job can start in any cycle in which setup_idle is high.
  assign setup_done = check_done;
  assign setup_fail = check_fail;
  assign setup_idle = check_idle && table_idle;

endmodule
