`include "frs_ntt_defs.vh"

module frs_ntt_addsub (
    input         clk,
    input  [35:0] in_a,
    input  [35:0] in_b,
    input  [35:0] in_q,
    output [35:0] out_sum,
    output [35:0] out_diff
);

  localparam W = `FRS_NTT_RES_W + 2;
  localparam LOW_W = 19;
  localparam HIGH_W = W - LOW_W;

  wire [W-1:0] a = {2'b00, in_a};
  wire [W-1:0] b = {2'b00, in_b};
  wire [W-1:0] q = {2'b00, in_q};
  wire [W-1:0] b_neg = ~b;
  wire [W-1:0] q_neg = ~q;

  // a + b - q and a - b + q in carry-save form, the +1 of each negation
  // enters as bit 0 of the carry vector
  wire [W-1:0] sum_red_save = a ^ b ^ q_neg;
  wire [W-1:0] sum_red_carry = {
    (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & q_neg[W-2:0]) | (b[W-2:0] & q_neg[W-2:0]), 1'b1
  };
  wire [W-1:0] diff_red_save = a ^ b_neg ^ q;
  wire [W-1:0] diff_red_carry = {
    (a[W-2:0] & b_neg[W-2:0]) | (a[W-2:0] & q[W-2:0]) | (b_neg[W-2:0] & q[W-2:0]), 1'b1
  };

  // synthesis builds ripple-carry adders, so every add is split at bit LOW_W
  // over two cycles
  reg [LOW_W-1:0] sum_low_reg;
  reg [LOW_W-1:0] sum_red_low_reg;
  reg [LOW_W-1:0] diff_low_reg;
  reg [LOW_W-1:0] diff_red_low_reg;
  reg [3:0] carry_reg;
  reg [HIGH_W-1:0] a_high_reg;
  reg [HIGH_W-1:0] b_high_reg;
  reg [HIGH_W-1:0] b_neg_high_reg;
  reg [HIGH_W-1:0] sum_red_save_high_reg;
  reg [HIGH_W-1:0] sum_red_carry_high_reg;
  reg [HIGH_W-1:0] diff_red_save_high_reg;
  reg [HIGH_W-1:0] diff_red_carry_high_reg;

  wire [LOW_W:0] sum_low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
  wire [LOW_W:0] sum_red_low = {1'b0, sum_red_save[LOW_W-1:0]} + {1'b0, sum_red_carry[LOW_W-1:0]};
  wire [LOW_W:0] diff_low = {1'b0, a[LOW_W-1:0]} + {1'b0, b_neg[LOW_W-1:0]} + 1'b1;
  wire [LOW_W:0] diff_red_low = {1'b0, diff_red_save[LOW_W-1:0]} +
      {1'b0, diff_red_carry[LOW_W-1:0]};

  always @(posedge clk) begin
    sum_low_reg <= sum_low[LOW_W-1:0];
    sum_red_low_reg <= sum_red_low[LOW_W-1:0];
    diff_low_reg <= diff_low[LOW_W-1:0];
    diff_red_low_reg <= diff_red_low[LOW_W-1:0];
    carry_reg <= {diff_red_low[LOW_W], diff_low[LOW_W], sum_red_low[LOW_W], sum_low[LOW_W]};
    a_high_reg <= a[W-1:LOW_W];
    b_high_reg <= b[W-1:LOW_W];
    b_neg_high_reg <= b_neg[W-1:LOW_W];
    sum_red_save_high_reg <= sum_red_save[W-1:LOW_W];
    sum_red_carry_high_reg <= sum_red_carry[W-1:LOW_W];
    diff_red_save_high_reg <= diff_red_save[W-1:LOW_W];
    diff_red_carry_high_reg <= diff_red_carry[W-1:LOW_W];
  end

  // high halves, then the reduced or the plain result by the sign
  localparam [HIGH_W-2:0] PAD = {(HIGH_W - 1) {1'b0}};

  wire [HIGH_W-1:0] sum_high = a_high_reg + b_high_reg + {PAD, carry_reg[0]};
  wire [HIGH_W-1:0] sum_red_high = sum_red_save_high_reg + sum_red_carry_high_reg +
      {PAD, carry_reg[1]};
  wire [HIGH_W-1:0] diff_high = a_high_reg + b_neg_high_reg + {PAD, carry_reg[2]};
  wire [HIGH_W-1:0] diff_red_high = diff_red_save_high_reg + diff_red_carry_high_reg +
      {PAD, carry_reg[3]};

  // the result selected is below q, so only the signs and bits 35:0 are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W-1:0] sum = {sum_high, sum_low_reg};
  wire [W-1:0] sum_red = {sum_red_high, sum_red_low_reg};
  wire [W-1:0] diff = {diff_high, diff_low_reg};
  wire [W-1:0] diff_red = {diff_red_high, diff_red_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [35:0] sum_reg;
  reg [35:0] diff_reg;

  always @(posedge clk) begin
    sum_reg  <= sum_red[W-1] ? sum[35:0] : sum_red[35:0];
    diff_reg <= diff[W-1] ? diff_red[35:0] : diff[35:0];
  end

  assign out_sum  = sum_reg;
  assign out_diff = diff_reg;

endmodule
