`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_lane (
    input         clk,
    input         rst_n,
    input  [35:0] rd_data0,
    input  [35:0] rd_data1,
    input         in_swap,
    input  [35:0] pre_q,
    input         mul_valid,
    input         mul_gs,
    input  [35:0] mul_tw,
    input  [35:0] mul_q,
    input  [35:0] mul_qinv,
    input  [35:0] post_q,
    input         out_gs,
    input         out_swap,
    output [35:0] wr_data0,
    output [35:0] wr_data1
);

  localparam RES_W = `FRS_NTT_RES_W;
  localparam MONT_LAT = `FRS_MONT_LAT;

  // operands, u from the bank of the lower address
  reg [RES_W-1:0] u_reg;
  reg [RES_W-1:0] v_reg;

  always @(posedge clk) begin
    u_reg <= in_swap ? rd_data1 : rd_data0;
    v_reg <= in_swap ? rd_data0 : rd_data1;
  end

  // sum and difference ahead of the multiplier (Gentleman-Sande)
  wire [RES_W-1:0] pre_sum;
  wire [RES_W-1:0] pre_diff;

  frs_ntt_addsub u_pre (
      .clk     (clk),
      .in_a    (u_reg),
      .in_b    (v_reg),
      .in_q    (pre_q),
      .out_sum (pre_sum),
      .out_diff(pre_diff)
  );

  reg [RES_W-1:0] u_line_reg[0:1];
  reg [RES_W-1:0] v_line_reg[0:1];

  always @(posedge clk) begin
    u_line_reg[0] <= u_reg;
    u_line_reg[1] <= u_line_reg[0];
    v_line_reg[0] <= v_reg;
    v_line_reg[1] <= v_line_reg[0];
  end

  wire [RES_W-1:0] mul_a = mul_gs ? pre_diff : v_line_reg[1];
  wire [RES_W-1:0] keep = mul_gs ? pre_sum : u_line_reg[1];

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
      .in_valid (mul_valid),
      .in_a     (mul_a),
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
    keep_line_reg <= {keep_line_reg[RES_W*(MONT_LAT-1)-1:0], keep};
  end

  wire [RES_W-1:0] kept = keep_line_reg[RES_W*(MONT_LAT-1)+:RES_W];

  // sum and difference after the multiplier (Cooley-Tukey)
  wire [RES_W-1:0] post_sum;
  wire [RES_W-1:0] post_diff;

  frs_ntt_addsub u_post (
      .clk     (clk),
      .in_a    (kept),
      .in_b    (prod),
      .in_q    (post_q),
      .out_sum (post_sum),
      .out_diff(post_diff)
  );

  reg [RES_W-1:0] kept_line_reg[0:1];
  reg [RES_W-1:0] prod_line_reg[0:1];

  always @(posedge clk) begin
    kept_line_reg[0] <= kept;
    kept_line_reg[1] <= kept_line_reg[0];
    prod_line_reg[0] <= prod;
    prod_line_reg[1] <= prod_line_reg[0];
  end

  // results to the banks of their addresses
  wire [RES_W-1:0] x = out_gs ? kept_line_reg[1] : post_sum;
  wire [RES_W-1:0] y = out_gs ? prod_line_reg[1] : post_diff;

  assign wr_data0 = out_swap ? y : x;
  assign wr_data1 = out_swap ? x : y;

endmodule
