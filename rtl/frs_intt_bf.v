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
  localparam LOW_W = 18;
  localparam HIGH_W = SUM_W - LOW_W;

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

  // Synthesis builds these adds as ripple-carry chains to save area, and a 37-bit chain fills
  // the clock period, so each add is split at bit LOW_W over two cycles. q is shared by every
  // lane and arrives late, so it passes a single full-adder level ahead of the low halves.

  // U + V - q and U - V + q in carry-save form, with one sum vector for both
  wire [ SUM_W-1:0] save = {1'b1, ~(in_u ^ in_v ^ q_reg)};
  wire [ SUM_W-1:0] sum_minus_q_carry = {(in_u & in_v) | ((in_u | in_v) & ~q_reg), 1'b1};
  wire [ SUM_W-1:0] diff_plus_q_carry = {(in_u & q_reg) | ((in_u | q_reg) & ~in_v), 1'b1};

  // low halves
  reg               valid_reg;
  reg               last_reg;
  reg  [   LOW_W:0] sum_low_reg;
  reg  [   LOW_W:0] sum_minus_q_low_reg;
  reg  [   LOW_W:0] diff_plus_q_low_reg;
  reg  [HIGH_W-1:0] u_high_reg;
  reg  [HIGH_W-1:0] v_high_reg;
  reg  [HIGH_W-1:0] save_high_reg;
  reg  [HIGH_W-1:0] sum_minus_q_carry_high_reg;
  reg  [HIGH_W-1:0] diff_plus_q_carry_high_reg;

  always @(posedge clk) begin
    sum_low_reg                <= {1'b0, in_u[LOW_W-1:0]} + {1'b0, in_v[LOW_W-1:0]};
    sum_minus_q_low_reg        <= {1'b0, save[LOW_W-1:0]} + {1'b0, sum_minus_q_carry[LOW_W-1:0]};
    diff_plus_q_low_reg        <= {1'b0, save[LOW_W-1:0]} + {1'b0, diff_plus_q_carry[LOW_W-1:0]};
    u_high_reg                 <= {1'b0, in_u[35:LOW_W]};
    v_high_reg                 <= {1'b0, in_v[35:LOW_W]};
    save_high_reg              <= save[SUM_W-1:LOW_W];
    sum_minus_q_carry_high_reg <= sum_minus_q_carry[SUM_W-1:LOW_W];
    diff_plus_q_carry_high_reg <= diff_plus_q_carry[SUM_W-1:LOW_W];
    last_reg                   <= in_last;
  end

  // high halves: U + V, U + V - q, and U - V + q below 2q
  localparam [HIGH_W-2:0] PAD = {(HIGH_W - 1) {1'b0}};

  wire [HIGH_W-1:0] sum_high = u_high_reg + v_high_reg + {PAD, sum_low_reg[LOW_W]};
  wire [HIGH_W-1:0] sum_minus_q_high = save_high_reg + sum_minus_q_carry_high_reg
                                     + {PAD, sum_minus_q_low_reg[LOW_W]};
  wire [HIGH_W-1:0] diff_plus_q_high = save_high_reg + diff_plus_q_carry_high_reg
                                     + {PAD, diff_plus_q_low_reg[LOW_W]};

  reg mul_valid_reg;
  reg mul_last_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] sum_minus_q_reg;
  reg [SUM_W-1:0] diff_plus_q_reg;

  always @(posedge clk) begin
    sum_reg         <= {sum_high, sum_low_reg[LOW_W-1:0]};
    sum_minus_q_reg <= {sum_minus_q_high, sum_minus_q_low_reg[LOW_W-1:0]};
    diff_plus_q_reg <= {diff_plus_q_high, diff_plus_q_low_reg[LOW_W-1:0]};
    mul_last_reg    <= last_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= 1'b0;
      mul_valid_reg <= 1'b0;
    end else begin
      valid_reg     <= in_valid;
      mul_valid_reg <= valid_reg;
    end
  end

  // twiddle multiplier: T_hi T_lo in a normal stage, (U + V) N^-1 in the last one
  wire        mul_last = mul_valid_reg && mul_last_reg;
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
      .in_valid (mul_valid_reg),
      .in_a     (diff_plus_q_reg),
      .in_b     (mul_last_reg ? last_tw_reg : tw_out),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   (mul_last_reg),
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
