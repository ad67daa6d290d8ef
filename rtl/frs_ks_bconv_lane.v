`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_bconv_lane #(
    parameter K_MAX   = 8,
    // R' = 2^RADIX_W
    parameter RADIX_W = 40
) (
    input                                clk,
    input                                rst_n,
    input                                in_valid,
    input  [    K_MAX*`FRS_KS_RES_W-1:0] in_x,
    input  [    K_MAX*`FRS_KS_RES_W-1:0] in_m,
    output [                RADIX_W-1:0] out_low,
    output [2*`FRS_KS_RES_W+2-RADIX_W:0] out_high_a,
    output [2*`FRS_KS_RES_W+2-RADIX_W:0] out_high_b,
    output                               out_carry
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam PROD_W = 2 * RES_W;
  localparam TREE_IN = 8;
  localparam SUM_W = PROD_W + 3;
  localparam HIGH_W = SUM_W - RADIX_W;
  localparam HALF_W = RADIX_W / 2;

  // raw products, the inputs above K_MAX are zero
  // the caller tracks the valid of the lane and clears it on stop, so the
  // valid of each multiplier is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [K_MAX-1:0] prod_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] prod       [0:TREE_IN-1];

  genvar index;
  generate
    for (index = 0; index < TREE_IN; index = index + 1) begin : g_prod
      if (index < K_MAX) begin : g_mul
        wire [PROD_W-1:0] product;

        frs_mul36 u_mul (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (in_valid),
            .in_a     (in_x[RES_W*index+:RES_W]),
            .in_b     (in_m[RES_W*index+:RES_W]),
            .out_valid(prod_valid[index]),
            .out_p    (product)
        );

        assign prod[index] = {3'b000, product};
      end else begin : g_none
        assign prod[index] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // carry-save tree, two 3:2 levels a stage; the sum is below 2^SUM_W, so
  // every vector is kept modulo 2^SUM_W
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-2:0] major;
    begin
      major = (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0])
            | (b[SUM_W-2:0] & c[SUM_W-2:0]);
      compress = {major, 1'b0, a ^ b ^ c};
    end
  endfunction

  wire [2*SUM_W-1:0] level1_a = compress(prod[0], prod[1], prod[2]);
  wire [2*SUM_W-1:0] level1_b = compress(prod[3], prod[4], prod[5]);
  wire [2*SUM_W-1:0] level2_a = compress(
      level1_a[SUM_W-1:0], level1_a[2*SUM_W-1:SUM_W], level1_b[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] level2_b = compress(level1_b[2*SUM_W-1:SUM_W], prod[6], prod[7]);

  reg [SUM_W-1:0] four_reg[0:3];

  always @(posedge clk) begin
    four_reg[0] <= level2_a[SUM_W-1:0];
    four_reg[1] <= level2_a[2*SUM_W-1:SUM_W];
    four_reg[2] <= level2_b[SUM_W-1:0];
    four_reg[3] <= level2_b[2*SUM_W-1:SUM_W];
  end

  wire [2*SUM_W-1:0] level3 = compress(four_reg[0], four_reg[1], four_reg[2]);
  wire [2*SUM_W-1:0] level4 = compress(level3[SUM_W-1:0], level3[2*SUM_W-1:SUM_W], four_reg[3]);

  reg  [  SUM_W-1:0] two_a_reg;
  reg  [  SUM_W-1:0] two_b_reg;

  always @(posedge clk) begin
    two_a_reg <= level4[SUM_W-1:0];
    two_b_reg <= level4[2*SUM_W-1:SUM_W];
  end

  // bits below R' resolved in two halves; the bits above stay in carry-save
  // form, because the reduction needs them only much later
  reg [        HALF_W:0] low0_reg;
  reg [SUM_W-HALF_W-1:0] rest_a_reg;
  reg [SUM_W-HALF_W-1:0] rest_b_reg;

  always @(posedge clk) begin
    low0_reg   <= {1'b0, two_a_reg[HALF_W-1:0]} + {1'b0, two_b_reg[HALF_W-1:0]};
    rest_a_reg <= two_a_reg[SUM_W-1:HALF_W];
    rest_b_reg <= two_b_reg[SUM_W-1:HALF_W];
  end

  wire [HALF_W:0] low1 = {1'b0, rest_a_reg[HALF_W-1:0]} + {1'b0, rest_b_reg[HALF_W-1:0]}
                       + {{HALF_W{1'b0}}, low0_reg[HALF_W]};

  reg [RADIX_W-1:0] low_reg;
  reg [HIGH_W-1:0] high_a_reg;
  reg [HIGH_W-1:0] high_b_reg;
  reg carry_reg;

  always @(posedge clk) begin
    low_reg    <= {low1[HALF_W-1:0], low0_reg[HALF_W-1:0]};
    carry_reg  <= low1[HALF_W];
    high_a_reg <= rest_a_reg[SUM_W-HALF_W-1:HALF_W];
    high_b_reg <= rest_b_reg[SUM_W-HALF_W-1:HALF_W];
  end

  assign out_low    = low_reg;
  assign out_high_a = high_a_reg;
  assign out_high_b = high_b_reg;
  assign out_carry  = carry_reg;

endmodule
