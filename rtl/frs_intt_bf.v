`include "frs_defs.vh"

module frs_intt_bf (
    input         clk,
    input         rst_n,
    input  [35:0] q,
    input  [35:0] qinv,
    input  [35:0] ninv,
    input  [35:0] last_tw,
    input         tw_valid,
    input  [35:0] tw_hi,
    input  [35:0] tw_lo,
    input         in_valid,
    input         in_last,
    input  [35:0] in_u,
    input  [35:0] in_v,
    output        out_valid,
    output [35:0] out_upper,
    output [35:0] out_lower
);

  localparam LAT = `FRS_MONT_LAT;
  localparam SUM_W = 37;

  // local copies of the transform constants, to keep their fanout low
  reg [35:0] q_reg;
  reg [35:0] qinv_reg;
  reg [35:0] ninv_reg;
  reg [35:0] last_tw_reg;

  always @(posedge clk) begin
    q_reg       <= q;
    qinv_reg    <= qinv;
    ninv_reg    <= ninv;
    last_tw_reg <= last_tw;
  end

  // U + V and U - V + q, both below 2q
  reg             valid_reg;
  reg             last_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] sum_minus_q_reg;
  reg [SUM_W-1:0] diff_reg;

  always @(posedge clk) begin
    sum_reg         <= {1'b0, in_u} + {1'b0, in_v};
    sum_minus_q_reg <= {1'b0, in_u} + {1'b0, in_v} - {1'b0, q_reg};
    diff_reg        <= {1'b0, in_u} + {1'b0, q_reg} - {1'b0, in_v};
    last_reg        <= in_last;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  // twiddle multiplier: T_hi T_lo in a normal stage, (U + V) N^-1 in the last one
  wire        mul_last = valid_reg && last_reg;
  wire        tw_out_valid;
  wire [35:0] tw_out;

  frs_mont_mul #(
      .A_W  (SUM_W),
      .TAG_W(1)
  ) u_tw_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tw_valid || mul_last),
      .in_a     (mul_last ? sum_reg : {1'b0, tw_hi}),
      .in_b     (mul_last ? ninv_reg : tw_lo),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   (1'b0),
      .out_valid(tw_out_valid),
      .out_p    (tw_out),
      // the butterfly multiplier's tag marks the last stage for both products
      /* verilator lint_off PINCONNECTEMPTY */
      .out_tag  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // butterfly multiplier
  wire        bf_out_valid;
  wire [35:0] bf_out;
  wire        bf_out_last;

  frs_mont_mul #(
      .A_W  (SUM_W),
      .TAG_W(1)
  ) u_bf_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_reg),
      .in_a     (diff_reg),
      .in_b     (last_reg ? last_tw_reg : tw_out),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   (last_reg),
      .out_valid(bf_out_valid),
      .out_p    (bf_out),
      .out_tag  (bf_out_last)
  );

  // reduced U + V, delayed to meet the product
  reg [35:0] sum_red_reg;
  reg [36*(LAT-1)-1:0] sum_line_reg;

  always @(posedge clk) begin
    sum_red_reg  <= sum_minus_q_reg[SUM_W-1] ? sum_reg[35:0] : sum_minus_q_reg[35:0];
    sum_line_reg <= {sum_line_reg[36*(LAT-2)-1:0], sum_red_reg};
  end

  assign out_valid = bf_out_valid;
  assign out_lower = bf_out;
  assign out_upper = (bf_out_last && tw_out_valid) ? tw_out : sum_line_reg[36*(LAT-2)+:36];

endmodule
