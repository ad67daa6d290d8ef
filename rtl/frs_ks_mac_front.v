`include "frs_ks_defs.vh"

module frs_ks_mac_front (
    input                        clk,
    input                        rst_n,
    input                        clear,
    input                        stop,
    input  [`FRS_KS_BEATS_W-1:0] beats,
    input                        cmd_valid,
    output                       cmd_ready,
    input  [   `FRS_KS_MC_W-1:0] cmd,
    output [  `FRS_KS_LID_W-1:0] lt_lid,
    input  [   `FRS_KS_LR_W-1:0] lt_rec,
    output                       key0_rd_valid,
    input                        key0_rd_ready,
    output [   `FRS_KS_RC_W-1:0] key0_rd_cmd,
    output                       key1_rd_valid,
    input                        key1_rd_ready,
    output [   `FRS_KS_RC_W-1:0] key1_rd_cmd,
    output                       direct_rd_valid,
    input                        direct_rd_ready,
    output [   `FRS_KS_RC_W-1:0] direct_rd_cmd,
    output                       out_wr_valid,
    input                        out_wr_ready,
    output [   `FRS_KS_WC_W-1:0] out_wr_cmd,
    output                       ex_valid,
    input                        ex_pop,
    output                       ex_op,
    output                       ex_src,
    output                       ex_first,
    output                       ex_last,
    output                       ex_kind,
    output                       ex_part,
    output [  `FRS_KS_RES_W-1:0] ex_q,
    output [  `FRS_KS_RES_W-1:0] ex_qinv,
    output [  `FRS_KS_RES_W-1:0] ex_c1,
    output [  `FRS_KS_RES_W-1:0] ex_c2,
    output                       front_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam RC_W = `FRS_KS_RC_W;
  localparam WC_W = `FRS_KS_WC_W;

  // execution queue entry
  localparam E_OP = 0;
  localparam E_SRC = 1;
  localparam E_FIRST = 2;
  localparam E_LAST = 3;
  localparam E_KIND = 4;
  localparam E_PART = 5;
  localparam E_Q = 6;
  localparam E_QINV = E_Q + RES_W;
  localparam E_C1 = E_QINV + RES_W;
  localparam E_C2 = E_C1 + RES_W;
  localparam ENTRY_W = E_C2 + RES_W;
  localparam EX_DEPTH = 2;
  localparam EX_CNT_W = 2;

  // held command and its limb record
  reg hold_valid_reg;
  reg [`FRS_KS_MC_W-1:0] hold_cmd_reg;
  reg rec_ok_reg;
  reg [RES_W-1:0] q_reg;
  reg [RES_W-1:0] qinv_reg;
  reg [RES_W-1:0] c1_reg;
  reg [RES_W-1:0] c2_reg;
  reg key0_done_reg;
  reg key1_done_reg;
  reg direct_done_reg;
  reg out_done_reg;

  wire op = hold_cmd_reg[`FRS_KS_MC_OP];
  wire src = hold_cmd_reg[`FRS_KS_MC_SRC];
  wire need_key = (op == `FRS_KS_MOP_RAISED);
  wire need_direct = need_key && (src == `FRS_KS_MSRC_DIRECT);
  wire need_out = (op == `FRS_KS_MOP_COMBINE);
  wire issue = hold_valid_reg && rec_ok_reg && !clear;

  wire ex_full;
  wire ex_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EX_CNT_W-1:0] ex_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire all_done = (!need_key || (key0_done_reg && key1_done_reg))
                && (!need_direct || direct_done_reg) && (!need_out || out_done_reg);
  wire push = issue && all_done && !ex_full;

  // commands offered during stop are taken and dropped
  wire take = cmd_valid && cmd_ready && !clear;
  assign cmd_ready = stop || (!clear && !hold_valid_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid_reg  <= 1'b0;
      rec_ok_reg      <= 1'b0;
      key0_done_reg   <= 1'b0;
      key1_done_reg   <= 1'b0;
      direct_done_reg <= 1'b0;
      out_done_reg    <= 1'b0;
    end else if (take) begin
      hold_valid_reg  <= 1'b1;
      rec_ok_reg      <= 1'b0;
      key0_done_reg   <= 1'b0;
      key1_done_reg   <= 1'b0;
      direct_done_reg <= 1'b0;
      out_done_reg    <= 1'b0;
    end else begin
      if (push) begin
        hold_valid_reg <= 1'b0;
      end
      if (hold_valid_reg) begin
        rec_ok_reg <= 1'b1;
      end
      if (key0_rd_valid && key0_rd_ready) begin
        key0_done_reg <= 1'b1;
      end
      if (key1_rd_valid && key1_rd_ready) begin
        key1_done_reg <= 1'b1;
      end
      if (direct_rd_valid && direct_rd_ready) begin
        direct_done_reg <= 1'b1;
      end
      if (out_wr_valid && out_wr_ready) begin
        out_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      hold_cmd_reg <= cmd;
    end
  end

  // limb record, one cycle after the command is held
  assign lt_lid = hold_cmd_reg[`FRS_KS_MC_LID];

  always @(posedge clk) begin
    if (hold_valid_reg && !rec_ok_reg) begin
      q_reg    <= lt_rec[`FRS_KS_LR_Q];
      qinv_reg <= lt_rec[`FRS_KS_LR_QINV];
      c1_reg   <= lt_rec[`FRS_KS_LR_C1];
      c2_reg   <= lt_rec[`FRS_KS_LR_C2];
    end
  end

  // bus commands
  wire [`FRS_KS_STEP_W-1:0] step = hold_cmd_reg[`FRS_KS_MC_STEP];

  reg [RC_W-1:0] key0_cmd;
  reg [RC_W-1:0] key1_cmd;
  reg [RC_W-1:0] direct_cmd;
  reg [WC_W-1:0] out_cmd;

  always @(*) begin
    key0_cmd                     = {RC_W{1'b0}};
    key0_cmd[`FRS_KS_RC_ADDR]    = hold_cmd_reg[`FRS_KS_MC_KEY0_ADDR];
    key0_cmd[`FRS_KS_RC_BEATS]   = beats;
    key0_cmd[`FRS_KS_RC_Q]       = q_reg;
    key0_cmd[`FRS_KS_RC_AREA]    = `FRS_KS_AREA_KEY;
    key0_cmd[`FRS_KS_RC_LIMB]    = hold_cmd_reg[`FRS_KS_MC_KEY0_LIMB];
    key0_cmd[`FRS_KS_RC_STEP]    = step;

    key1_cmd                     = {RC_W{1'b0}};
    key1_cmd[`FRS_KS_RC_ADDR]    = hold_cmd_reg[`FRS_KS_MC_KEY1_ADDR];
    key1_cmd[`FRS_KS_RC_BEATS]   = beats;
    key1_cmd[`FRS_KS_RC_Q]       = q_reg;
    key1_cmd[`FRS_KS_RC_AREA]    = `FRS_KS_AREA_KEY;
    key1_cmd[`FRS_KS_RC_LIMB]    = hold_cmd_reg[`FRS_KS_MC_KEY1_LIMB];
    key1_cmd[`FRS_KS_RC_STEP]    = step;

    direct_cmd                   = {RC_W{1'b0}};
    direct_cmd[`FRS_KS_RC_ADDR]  = hold_cmd_reg[`FRS_KS_MC_ADDR];
    direct_cmd[`FRS_KS_RC_BEATS] = beats;
    direct_cmd[`FRS_KS_RC_Q]     = q_reg;
    direct_cmd[`FRS_KS_RC_AREA]  = `FRS_KS_AREA_INPUT;
    direct_cmd[`FRS_KS_RC_LIMB]  = hold_cmd_reg[`FRS_KS_MC_LIMB];
    direct_cmd[`FRS_KS_RC_STEP]  = step;

    out_cmd                      = {WC_W{1'b0}};
    out_cmd[`FRS_KS_WC_ADDR]     = hold_cmd_reg[`FRS_KS_MC_ADDR];
    out_cmd[`FRS_KS_WC_BEATS]    = beats;
    out_cmd[`FRS_KS_WC_AREA]     = `FRS_KS_AREA_OUTPUT;
    out_cmd[`FRS_KS_WC_STEP]     = step;
  end

  assign key0_rd_valid   = issue && need_key && !key0_done_reg;
  assign key0_rd_cmd     = key0_cmd;
  assign key1_rd_valid   = issue && need_key && !key1_done_reg;
  assign key1_rd_cmd     = key1_cmd;
  assign direct_rd_valid = issue && need_direct && !direct_done_reg;
  assign direct_rd_cmd   = direct_cmd;
  assign out_wr_valid    = issue && need_out && !out_done_reg;
  assign out_wr_cmd      = out_cmd;

  // execution queue
  wire [ENTRY_W-1:0] entry_in;
  wire [ENTRY_W-1:0] entry_out;

  assign entry_in[E_OP]          = op;
  assign entry_in[E_SRC]         = src;
  assign entry_in[E_FIRST]       = hold_cmd_reg[`FRS_KS_MC_FIRST];
  assign entry_in[E_LAST]        = hold_cmd_reg[`FRS_KS_MC_LAST];
  assign entry_in[E_KIND]        = hold_cmd_reg[`FRS_KS_MC_KIND];
  assign entry_in[E_PART]        = hold_cmd_reg[`FRS_KS_MC_PART];
  assign entry_in[E_Q+:RES_W]    = q_reg;
  assign entry_in[E_QINV+:RES_W] = qinv_reg;
  assign entry_in[E_C1+:RES_W]   = c1_reg;
  assign entry_in[E_C2+:RES_W]   = c2_reg;

  wire fifo_rst_n = rst_n && !clear;

  frs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(EX_DEPTH),
      .CNT_W(EX_CNT_W)
  ) u_ex_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (push),
      .push_data(entry_in),
      .full     (ex_full),
      .pop      (ex_pop),
      .pop_data (entry_out),
      .empty    (ex_empty),
      .level    (ex_level)
  );

  assign ex_valid   = !ex_empty;
  assign ex_op      = entry_out[E_OP];
  assign ex_src     = entry_out[E_SRC];
  assign ex_first   = entry_out[E_FIRST];
  assign ex_last    = entry_out[E_LAST];
  assign ex_kind    = entry_out[E_KIND];
  assign ex_part    = entry_out[E_PART];
  assign ex_q       = entry_out[E_Q+:RES_W];
  assign ex_qinv    = entry_out[E_QINV+:RES_W];
  assign ex_c1      = entry_out[E_C1+:RES_W];
  assign ex_c2      = entry_out[E_C2+:RES_W];
  assign front_idle = !hold_valid_reg && ex_empty;

  // fields of the limb record that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FRS_KS_LR_W-1:0] unused_rec = lt_rec;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
