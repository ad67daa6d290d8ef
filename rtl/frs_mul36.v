`include "frs_defs.vh"

module frs_mul36 (
    input         clk,
    input         rst_n,
    input         in_valid,
    input  [35:0] in_a,
    input  [35:0] in_b,
    output        out_valid,
    output [71:0] out_p
);

  localparam HALF_W = 18;
  localparam LAT = `FRS_MUL36_LAT;

  wire [HALF_W-1:0] a_lo = in_a[HALF_W-1:0];
  wire [HALF_W-1:0] a_hi = in_a[35:HALF_W];
  wire [HALF_W-1:0] b_lo = in_b[HALF_W-1:0];
  wire [HALF_W-1:0] b_hi = in_b[35:HALF_W];

  reg [LAT-1:0] valid_reg;

  reg [35:0] pp_ll_reg;
  reg [35:0] pp_lh_reg;
  reg [35:0] pp_hl_reg;
  reg [35:0] pp_hh_reg;

  reg [37:0] sum_lo_reg;
  reg [35:0] sum_hi_reg;

  reg [71:0] prod_reg;

  // partial products
  always @(posedge clk) begin
    pp_ll_reg <= a_lo * b_lo;
    pp_lh_reg <= a_lo * b_hi;
    pp_hl_reg <= a_hi * b_lo;
    pp_hh_reg <= a_hi * b_hi;
  end

  // column sums
  // the upper sum cannot overflow 36 bits because it is at most the product over 2^36
  always @(posedge clk) begin
    sum_lo_reg <= {2'b00, pp_ll_reg}
                + {2'b00, pp_lh_reg[HALF_W-1:0], {HALF_W{1'b0}}}
                + {2'b00, pp_hl_reg[HALF_W-1:0], {HALF_W{1'b0}}};
    sum_hi_reg <= pp_hh_reg
                + {{HALF_W{1'b0}}, pp_lh_reg[35:HALF_W]}
                + {{HALF_W{1'b0}}, pp_hl_reg[35:HALF_W]};
  end

  // carry into the upper half
  always @(posedge clk) begin
    prod_reg <= {sum_hi_reg + {34'd0, sum_lo_reg[37:36]}, sum_lo_reg[35:0]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAT-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[LAT-1];
  assign out_p     = prod_reg;

endmodule
