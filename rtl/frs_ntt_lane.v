`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_lane (
    input         clk,
    input         rst_n,
    input  [35:0] rd_data0,
    input  [35:0] rd_data1,
    input         pre_valid,
    input         pre_swap,
    input         pre_gs,
    input  [35:0] pre_q,
    input  [35:0] mul_tw,
    input  [35:0] mul_q,
    input  [35:0] mul_qinv,
    input         post_swap,
    input         post_gs,
    input  [35:0] post_q,
    output [35:0] wr_data0,
    output [35:0] wr_data1
);

  localparam RES_W = `FRS_NTT_RES_W;
  localparam MONT_LAT = `FRS_MONT_LAT;

  // operands, u from the bank of the lower address
  wire [RES_W-1:0] u = pre_swap ? rd_data1 : rd_data0;
  wire [RES_W-1:0] v = pre_swap ? rd_data0 : rd_data1;

  // sum and difference ahead of the multiplier (Gentleman-Sande)
  wire [RES_W-1:0] pre_sum = u + v;
  wire [  RES_W:0] pre_sum_red = {1'b0, u} + {1'b0, v} - {1'b0, pre_q};
  wire [  RES_W:0] pre_diff = {1'b0, u} - {1'b0, v};
  wire [RES_W-1:0] pre_diff_red = u - v + pre_q;

  reg  [RES_W-1:0] keep_reg;
  reg  [RES_W-1:0] mul_a_reg;

  always @(posedge clk) begin
    if (pre_gs) begin
      keep_reg  <= pre_sum_red[RES_W] ? pre_sum : pre_sum_red[RES_W-1:0];
      mul_a_reg <= pre_diff[RES_W] ? pre_diff_red : pre_diff[RES_W-1:0];
    end else begin
      keep_reg  <= u;
      mul_a_reg <= v;
    end
  end

  reg mul_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= pre_valid;
    end
  end

  // twiddle product
  // the write enable travels in the control pipeline of the transform, which
  // stop clears, so the valid and tag of the multiplier are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire             prod_valid;
  wire             prod_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_W-1:0] prod;

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid_reg),
      .in_a     (mul_a_reg),
      .in_b     (mul_tw),
      .in_q     (mul_q),
      .in_qinv  (mul_qinv),
      .in_tag   (1'b0),
      .out_valid(prod_valid),
      .out_p    (prod),
      .out_tag  (prod_tag)
  );

  // the other operand waits for the product
  reg [RES_W*MONT_LAT-1:0] keep_line_reg;

  always @(posedge clk) begin
    keep_line_reg <= {keep_line_reg[RES_W*(MONT_LAT-1)-1:0], keep_reg};
  end

  wire [RES_W-1:0] k = keep_line_reg[RES_W*(MONT_LAT-1)+:RES_W];

  // sum and difference after the multiplier (Cooley-Tukey)
  wire [RES_W-1:0] post_sum = k + prod;
  wire [  RES_W:0] post_sum_red = {1'b0, k} + {1'b0, prod} - {1'b0, post_q};
  wire [  RES_W:0] post_diff = {1'b0, k} - {1'b0, prod};
  wire [RES_W-1:0] post_diff_red = k - prod + post_q;

  wire [RES_W-1:0] x_ct = post_sum_red[RES_W] ? post_sum : post_sum_red[RES_W-1:0];
  wire [RES_W-1:0] y_ct = post_diff[RES_W] ? post_diff_red : post_diff[RES_W-1:0];
  wire [RES_W-1:0] x = post_gs ? k : x_ct;
  wire [RES_W-1:0] y = post_gs ? prod : y_ct;

  reg  [RES_W-1:0] wr_data0_reg;
  reg  [RES_W-1:0] wr_data1_reg;

  always @(posedge clk) begin
    wr_data0_reg <= post_swap ? y : x;
    wr_data1_reg <= post_swap ? x : y;
  end

  assign wr_data0 = wr_data0_reg;
  assign wr_data1 = wr_data1_reg;

endmodule
