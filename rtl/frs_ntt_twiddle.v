`include "frs_ntt_defs.vh"
`include "frs_defs.vh"

module frs_ntt_twiddle #(
    parameter LOG_N_MAX = 17
) (
    input                           clk,
    input                           rst_n,
    input  [   `FRS_NTT_LOGN_W-1:0] log_n,
    input                           tbl_we,
    input                           tbl_buf,
    input  [                   1:0] tbl_kind,
    input  [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    input  [    `FRS_NTT_RES_W-1:0] tbl_data,
    input                           tbl_ready,
    input                           tbl_ready_buf,
    input                           tbl_release,
    input                           tbl_release_buf,
    output [  2*`FRS_NTT_RES_W-1:0] buf_q,
    output [  2*`FRS_NTT_RES_W-1:0] buf_qinv,
    input                           tw_req_valid,
    input                           tw_req_buf,
    input  [    `FRS_NTT_EXP_W-1:0] tw_req_exp,
    output                          tw_out_valid,
    output [    `FRS_NTT_RES_W-1:0] tw_out,
    input                           fac_req_valid,
    input                           fac_req_buf,
    input  [  4*`FRS_NTT_EXP_W-1:0] fac_req_exp,
    output                          fac_out_valid,
    output [  4*`FRS_NTT_RES_W-1:0] fac_out
);

  localparam RES_W = `FRS_NTT_RES_W;
  localparam EXP_W = `FRS_NTT_EXP_W;
  localparam IDX_W = `FRS_NTT_TBL_IDX_W;
  localparam COPIES = 5;

  // table sizes of the largest job: T_lo has 2^LO_W entries, T_hi 2^HI_W
  localparam E_W = LOG_N_MAX + 1;
  localparam LO_W = (LOG_N_MAX + 2) / 2;
  localparam HI_W = E_W - LO_W;

  // ready and release pulses are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] unused_handshake = {tbl_ready, tbl_ready_buf, tbl_release, tbl_release_buf};
  /* verilator lint_on UNUSEDSIGNAL */

  // table writes, registered once to ease the fanout to every copy
  reg              wr_valid_reg;
  reg              wr_buf_reg;
  reg  [      1:0] wr_kind_reg;
  reg  [IDX_W-1:0] wr_index_reg;
  reg  [RES_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= tbl_we;
    end
  end

  always @(posedge clk) begin
    wr_buf_reg   <= tbl_buf;
    wr_kind_reg  <= tbl_kind;
    wr_index_reg <= tbl_index;
    wr_data_reg  <= tbl_data;
  end

  wire             wr_lo = wr_valid_reg && (wr_kind_reg == `FRS_NTT_TBL_LO);
  wire             wr_hi_tw = wr_valid_reg && (wr_kind_reg == `FRS_NTT_TBL_HI_TW);
  wire             wr_hi_fac = wr_valid_reg && (wr_kind_reg == `FRS_NTT_TBL_HI_FAC);
  wire             wr_const = wr_valid_reg && (wr_kind_reg == `FRS_NTT_TBL_CONST);

  // index bits above the largest table are zero by the table size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] unused_index = wr_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [   LO_W:0] wr_lo_addr = {wr_buf_reg, wr_index_reg[LO_W-1:0]};
  wire [   HI_W:0] wr_hi_addr = {wr_buf_reg, wr_index_reg[HI_W-1:0]};

  // limb constants of both buffers
  reg  [RES_W-1:0] q_reg                                                            [0:1];
  reg  [RES_W-1:0] qinv_reg                                                         [0:1];

  always @(posedge clk) begin
    if (wr_const && (wr_index_reg == `FRS_NTT_CONST_Q)) begin
      q_reg[wr_buf_reg] <= wr_data_reg;
    end
    if (wr_const && (wr_index_reg == `FRS_NTT_CONST_QINV)) begin
      qinv_reg[wr_buf_reg] <= wr_data_reg;
    end
  end

  assign buf_q    = {q_reg[1], q_reg[0]};
  assign buf_qinv = {qinv_reg[1], qinv_reg[0]};

  // exponent mask and split point of the running job
  wire [             3:0] split = log_n[4:1] + 4'd1;
  wire [         E_W-1:0] exp_mask = ~({E_W{1'b1}} << (log_n + 5'd1));
  wire [        LO_W-1:0] lo_mask = ~({LO_W{1'b1}} << split);

  // requests of the five copies, stage twiddle copy first
  wire [      COPIES-1:0] req_valid = {{4{fac_req_valid}}, tw_req_valid};
  wire [      COPIES-1:0] req_buf = {{4{fac_req_buf}}, tw_req_buf};
  wire [COPIES*EXP_W-1:0] req_exp = {fac_req_exp, tw_req_exp};

  wire [      COPIES-1:0] out_valid;
  wire [COPIES*RES_W-1:0] out_value;

  // table read indices of every copy, gathered for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      COPIES-1:0] look_valid;
  wire [ COPIES*LO_W-1:0] look_lo_index;
  wire [ COPIES*HI_W-1:0] look_hi_index;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy

      // every exponent is reduced mod 2N before the lookup
      wire [EXP_W-1:0] exp_in = req_exp[EXP_W*copy+:EXP_W];
      wire [  E_W-1:0] exp_masked = exp_in[E_W-1:0] & exp_mask;
      wire [  E_W-1:0] exp_high = exp_masked >> split;

      // exponent bits above 2 N_max are dropped by the mask
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXP_W-1:0] unused_exp = exp_in;
      wire [  E_W-1:0] unused_high = exp_high;
      /* verilator lint_on UNUSEDSIGNAL */

      reg              look_valid_reg;
      reg              look_buf_reg;
      reg  [ LO_W-1:0] lo_index_reg;
      reg  [ HI_W-1:0] hi_index_reg;
      reg              mul_valid_reg;
      reg              mul_buf_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          look_valid_reg <= 1'b0;
          mul_valid_reg  <= 1'b0;
        end else begin
          look_valid_reg <= req_valid[copy];
          mul_valid_reg  <= look_valid_reg;
        end
      end

      always @(posedge clk) begin
        look_buf_reg <= req_buf[copy];
        lo_index_reg <= exp_masked[LO_W-1:0] & lo_mask;
        hi_index_reg <= exp_high[HI_W-1:0];
        mul_buf_reg  <= look_buf_reg;
      end

      assign look_valid[copy] = look_valid_reg;
      assign look_lo_index[LO_W*copy+:LO_W] = lo_index_reg;
      assign look_hi_index[HI_W*copy+:HI_W] = hi_index_reg;

      // T_lo and T_hi of both buffers, buffer in the top address bit
      wire [RES_W-1:0] lo_value;
      wire [RES_W-1:0] hi_value;
      wire             hi_we = (copy == 0) ? wr_hi_tw : wr_hi_fac;

      frs_ram_1r1w #(
          .WIDTH (RES_W),
          .DEPTH (2 << LO_W),
          .ADDR_W(LO_W + 1)
      ) u_lo_ram (
          .clk    (clk),
          .wr_en  (wr_lo),
          .wr_addr(wr_lo_addr),
          .wr_data(wr_data_reg),
          .rd_en  (look_valid_reg),
          .rd_addr({look_buf_reg, lo_index_reg}),
          .rd_data(lo_value)
      );

      frs_ram_1r1w #(
          .WIDTH (RES_W),
          .DEPTH (2 << HI_W),
          .ADDR_W(HI_W + 1)
      ) u_hi_ram (
          .clk    (clk),
          .wr_en  (hi_we),
          .wr_addr(wr_hi_addr),
          .wr_data(wr_data_reg),
          .rd_en  (look_valid_reg),
          .rd_addr({look_buf_reg, hi_index_reg}),
          .rd_data(hi_value)
      );

      // product T_hi T_lo R^-1
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_tag;
      /* verilator lint_on UNUSEDSIGNAL */

      // m q takes one more stage here, because the q of a buffer is read
      // through a mux and was the latest path of the default build
      frs_mont_mul #(
          .A_W     (RES_W),
          .TAG_W   (1),
          .MQ_SPLIT(1)
      ) u_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (mul_valid_reg),
          .in_a     (hi_value),
          .in_b     (lo_value),
          .in_q     (q_reg[mul_buf_reg]),
          .in_qinv  (qinv_reg[mul_buf_reg]),
          .in_tag   (1'b0),
          .out_valid(out_valid[copy]),
          .out_p    (out_value[RES_W*copy+:RES_W]),
          .out_tag  (unused_tag)
      );
    end
  endgenerate

  // the four factor copies run in lockstep, so the first one's valid stands for all
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_valid = out_valid[4:2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign tw_out_valid  = out_valid[0];
  assign tw_out        = out_value[RES_W-1:0];
  assign fac_out_valid = out_valid[1];
  assign fac_out       = out_value[COPIES*RES_W-1:RES_W];

endmodule
