`include "frs_defs.vh"

module frs_mul36 #(
    // 1: each partial product is formed over two stages from 9 by 18 bit
    // products, and the latency grows by one
    parameter PP_SPLIT = 0
) (
    input         clk,
    input         rst_n,
    input         in_valid,
    input  [35:0] in_a,
    input  [35:0] in_b,
    output        out_valid,
    output [71:0] out_p
);

  localparam HALF_W = 18;
  localparam LAT = `FRS_MUL36_LAT + PP_SPLIT;
  localparam PIECE_W = 9;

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
  generate
    if (PP_SPLIT != 0) begin : g_split
      // 9 by 18 bit products of the low and high nine bits of each half of a
      reg [PIECE_W+HALF_W-1:0] pc_ll0_reg;
      reg [PIECE_W+HALF_W-1:0] pc_ll1_reg;
      reg [PIECE_W+HALF_W-1:0] pc_lh0_reg;
      reg [PIECE_W+HALF_W-1:0] pc_lh1_reg;
      reg [PIECE_W+HALF_W-1:0] pc_hl0_reg;
      reg [PIECE_W+HALF_W-1:0] pc_hl1_reg;
      reg [PIECE_W+HALF_W-1:0] pc_hh0_reg;
      reg [PIECE_W+HALF_W-1:0] pc_hh1_reg;

      always @(posedge clk) begin
        pc_ll0_reg <= a_lo[PIECE_W-1:0] * b_lo;
        pc_ll1_reg <= a_lo[HALF_W-1:PIECE_W] * b_lo;
        pc_lh0_reg <= a_lo[PIECE_W-1:0] * b_hi;
        pc_lh1_reg <= a_lo[HALF_W-1:PIECE_W] * b_hi;
        pc_hl0_reg <= a_hi[PIECE_W-1:0] * b_lo;
        pc_hl1_reg <= a_hi[HALF_W-1:PIECE_W] * b_lo;
        pc_hh0_reg <= a_hi[PIECE_W-1:0] * b_hi;
        pc_hh1_reg <= a_hi[HALF_W-1:PIECE_W] * b_hi;
      end

      always @(posedge clk) begin
        pp_ll_reg <= {9'd0, pc_ll0_reg} + {pc_ll1_reg, 9'd0};
        pp_lh_reg <= {9'd0, pc_lh0_reg} + {pc_lh1_reg, 9'd0};
        pp_hl_reg <= {9'd0, pc_hl0_reg} + {pc_hl1_reg, 9'd0};
        pp_hh_reg <= {9'd0, pc_hh0_reg} + {pc_hh1_reg, 9'd0};
      end
    end else begin : g_whole
      always @(posedge clk) begin
        pp_ll_reg <= a_lo * b_lo;
        pp_lh_reg <= a_lo * b_hi;
        pp_hl_reg <= a_hi * b_lo;
        pp_hh_reg <= a_hi * b_hi;
      end
    end
  endgenerate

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
