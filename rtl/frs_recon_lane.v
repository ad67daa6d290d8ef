`include "frs_defs.vh"

module frs_recon_lane #(
    parameter L_MAX = 24
) (
    input                   clk,
    input                   rst_n,
    input                   iss_valid,
    input  [           1:0] iss_src,
    input  [`FRS_LVL_W-1:0] iss_limb,
    input  [          35:0] mul_q,
    input  [          35:0] dig_data,
    input                   dig_capture,
    input                   add_valid,
    input  [`FRS_LVL_W-1:0] add_limb,
    input                   add_first,
    input                   add_last,
    input                   add_final,
    input  [`FRS_LVL_W-1:0] sel_limb,
    input                   pass_valid,
    input                   pass_sub,
    input                   pass_first,
    input                   pass_last,
    input  [`FRS_LVL_W-1:0] pass_limb,
    input  [          35:0] pass_const,
    input                   pass_signed,
    output [  L_MAX*36-1:0] out_value,
    output                  out_neg
);

  localparam LVL_W = `FRS_LVL_W;
  localparam [LVL_W-1:0] LVL_ONE = 1;
  localparam [1:0] SRC_ACC = 2'd0;
  localparam [1:0] SRC_DIG = 2'd1;

  wire [L_MAX*36-1:0] acc_value;
  wire [32*36-1:0] acc_wide = {{((32 - L_MAX) * 36) {1'b0}}, acc_value};
  wire [32*36-1:0] out_wide = {{((32 - L_MAX) * 36) {1'b0}}, out_value};
  wire [35:0] acc_limb = acc_wide[36*iss_limb+:36];
  wire [35:0] mul_a = (iss_src == SRC_DIG) ? dig_data : ((iss_src == SRC_ACC) ? acc_limb : 36'd0);
  wire [71:0] prod;
  // the shared control pipeline carries the valid of every product
  /* verilator lint_off UNUSEDSIGNAL */
  wire prod_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  reg op_valid_reg;
  reg [35:0] op_reg;
  reg [35:0] dcarry_reg;
  reg [35:0] carry_reg;
  reg [35:0] pass_value_reg;
  reg borrow_reg;
  reg neg_reg;

  // operand register, because the multiplier forms partial products from its inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= iss_valid;
    end
    op_reg <= mul_a;
  end

  frs_mul36 u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_reg),
      .in_a     (op_reg),
      .in_b     (mul_q),
      .out_valid(prod_valid),
      .out_p    (prod)
  );

  // product plus carry, one limb a cycle
  // the carry stays below 2^36 because the high half of a 36x36 product is at most 2^36 - 2
  wire [35:0] carry_in = add_first ? dcarry_reg : carry_reg;
  wire [36:0] sum = {1'b0, prod[35:0]} + {1'b0, carry_in};
  wire [35:0] prod_hi_inc = prod[71:36] + 36'd1;
  wire [35:0] carry_out = sum[36] ? prod_hi_inc : prod[71:36];

  always @(posedge clk) begin
    if (dig_capture) begin
      dcarry_reg <= dig_data;
    end
    if (add_valid) begin
      carry_reg <= carry_out;
    end
  end

  // centering passes, X - (Q + 1)/2 then X - Q, with the limb picked a cycle ahead
  always @(posedge clk) begin
    pass_value_reg <= out_wide[36*sel_limb+:36];
  end

  wire        borrow_in = pass_first ? 1'b0 : borrow_reg;
  wire [36:0] diff = {1'b0, pass_value_reg} - {1'b0, pass_const} - {36'd0, borrow_in};
  wire        pass_write = pass_valid && pass_sub && neg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      borrow_reg <= 1'b0;
      neg_reg    <= 1'b0;
    end else if (pass_valid) begin
      borrow_reg <= diff[36];
      if (!pass_sub && pass_last) begin
        neg_reg <= pass_signed && !diff[36];
      end
    end
  end

  // accumulator and result limbs
  genvar m;
  generate
    for (m = 0; m < L_MAX; m = m + 1) begin : g_limb
      localparam [LVL_W-1:0] LIMB = m;
      wire lo_hit = add_valid && (add_limb == LIMB);
      wire hi_hit = add_valid && add_last && (add_limb + LVL_ONE == LIMB);
      reg [35:0] acc_limb_reg;
      reg [35:0] out_limb_reg;

      always @(posedge clk) begin
        if (!add_final && lo_hit) begin
          acc_limb_reg <= sum[35:0];
        end else if (!add_final && hi_hit) begin
          acc_limb_reg <= carry_out;
        end
        if (add_final && lo_hit) begin
          out_limb_reg <= sum[35:0];
        end else if (add_final && hi_hit) begin
          out_limb_reg <= carry_out;
        end else if (pass_write && (pass_limb == LIMB)) begin
          out_limb_reg <= diff[35:0];
        end
      end

      assign acc_value[36*m+:36] = acc_limb_reg;
      assign out_value[36*m+:36] = out_limb_reg;
    end
  endgenerate

  assign out_neg = neg_reg;

endmodule
