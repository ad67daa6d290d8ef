`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_bconv_reduce #(
    // R' = 2^RADIX_W
    parameter RADIX_W = 40
) (
    input                                clk,
    input                                rst_n,
    input                                in_valid,
    input  [                RADIX_W-1:0] in_low,
    input  [2*`FRS_KS_RES_W+2-RADIX_W:0] in_high_a,
    input  [2*`FRS_KS_RES_W+2-RADIX_W:0] in_high_b,
    input                                in_carry,
    input                                in_sel,
    input  [        2*`FRS_KS_RES_W-1:0] bank_q,
    input  [              2*RADIX_W-1:0] bank_qinv,
    output [          `FRS_KS_RES_W-1:0] out_res
);

  localparam RES_W = `FRS_KS_RES_W;
  // both products form their partial products over two stages, because in
  // one stage they were the latest paths of the whole block at 2.60 ns
  localparam PP_SPLIT = 1;
  localparam MUL_LAT = `FRS_MUL36_LAT + PP_SPLIT;
  localparam SUM_W = 2 * RES_W + 3;
  localparam HIGH_W = SUM_W - RADIX_W;
  localparam EXTRA_W = RADIX_W - RES_W;
  localparam MQ_HIGH_W = RES_W + EXTRA_W;
  localparam U_W = RES_W + 1;

  // stage indices, counted in clock edges after the input cycle
  localparam ST_M = MUL_LAT + 2;
  localparam ST_MQ = ST_M + MUL_LAT;
  localparam ST_SAVE = ST_MQ + 1;
  localparam SEL_LEN = ST_SAVE;
  localparam HIGH_LEN = ST_MQ - 3;
  localparam CARRY_LEN = ST_MQ - 1;
  localparam HIGH_HALF_W = HIGH_W / 2;

  // the final adds run in two halves over two stages
  localparam LOW_W = 19;
  localparam D_W = U_W + 1;

  // operands
  reg               valid_s1_reg;
  reg [RADIX_W-1:0] sum_s1_reg;
  reg [ HIGH_W-1:0] high_a_s1_reg;
  reg [ HIGH_W-1:0] high_b_s1_reg;
  reg               high_carry_s1_reg;
  reg [RADIX_W-1:0] qinv_s1_reg;
  reg [SEL_LEN-1:0] sel_line_reg;

  always @(posedge clk) begin
    sum_s1_reg        <= in_low;
    high_a_s1_reg     <= in_high_a;
    high_b_s1_reg     <= in_high_b;
    high_carry_s1_reg <= in_carry;
    qinv_s1_reg       <= in_sel ? bank_qinv[RADIX_W+:RADIX_W] : bank_qinv[0+:RADIX_W];
    sel_line_reg      <= {sel_line_reg[SEL_LEN-2:0], in_sel};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s1_reg <= 1'b0;
    end else begin
      valid_s1_reg <= in_valid;
    end
  end

  // m = (sum mod R') (-q^-1) mod R'
  // bits 35:0 come from one 36 by 36 product; the upper bits add the two cross
  // products of the top EXTRA_W bits, which matter only modulo 2^EXTRA_W
  wire        m_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] m_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mul36 #(
      .PP_SPLIT(PP_SPLIT)
  ) u_mul_m (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s1_reg),
      .in_a     (sum_s1_reg[RES_W-1:0]),
      .in_b     (qinv_s1_reg[RES_W-1:0]),
      .out_valid(m_valid),
      .out_p    (m_prod)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*EXTRA_W-1:0] cross_a = sum_s1_reg[RADIX_W-1:RES_W] * qinv_s1_reg[EXTRA_W-1:0];
  wire [2*EXTRA_W-1:0] cross_b = sum_s1_reg[EXTRA_W-1:0] * qinv_s1_reg[RADIX_W-1:RES_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [EXTRA_W*MUL_LAT-1:0] cross_line_reg;

  always @(posedge clk) begin
    cross_line_reg <= {
      cross_line_reg[EXTRA_W*(MUL_LAT-1)-1:0], cross_a[EXTRA_W-1:0] + cross_b[EXTRA_W-1:0]
    };
  end

  wire [EXTRA_W-1:0] cross_sum = cross_line_reg[EXTRA_W*(MUL_LAT-1)+:EXTRA_W];

  reg                valid_m_reg;
  reg  [RADIX_W-1:0] m_reg;
  reg  [  RES_W-1:0] q_m_reg;

  always @(posedge clk) begin
    m_reg   <= {m_prod[RADIX_W-1:RES_W] + cross_sum, m_prod[RES_W-1:0]};
    q_m_reg <= sel_line_reg[ST_M-2] ? bank_q[RES_W+:RES_W] : bank_q[0+:RES_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_m_reg <= 1'b0;
    end else begin
      valid_m_reg <= m_valid;
    end
  end

  // m q, from bits 35:0 of m in one product and the top bits beside it
  /* verilator lint_off UNUSEDSIGNAL */
  wire        mq_valid;
  wire [71:0] mq_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mul36 #(
      .PP_SPLIT(PP_SPLIT)
  ) u_mul_mq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_m_reg),
      .in_a     (m_reg[RES_W-1:0]),
      .in_b     (q_m_reg),
      .out_valid(mq_valid),
      .out_p    (mq_prod)
  );

  // the top EXTRA_W bits of m times q, beside the product and in as many
  // stages: four rows compressed to two, added in two halves, then held
  localparam MQ_HALF_W = MQ_HIGH_W / 2;

  wire [MQ_HIGH_W-1:0] mq_row[0:EXTRA_W-1];

  genvar row;
  generate
    for (row = 0; row < EXTRA_W; row = row + 1) begin : g_mq_row
      assign mq_row[row] = m_reg[RES_W+row] ? ({{EXTRA_W{1'b0}}, q_m_reg} << row) : {MQ_HIGH_W{1'b0}};
    end
  endgenerate

  wire [MQ_HIGH_W-1:0] mq_sum1 = mq_row[0] ^ mq_row[1] ^ mq_row[2];
  wire [MQ_HIGH_W-1:0] mq_carry1 = {
    (mq_row[0][MQ_HIGH_W-2:0] & mq_row[1][MQ_HIGH_W-2:0])
        | (mq_row[0][MQ_HIGH_W-2:0] & mq_row[2][MQ_HIGH_W-2:0])
        | (mq_row[1][MQ_HIGH_W-2:0] & mq_row[2][MQ_HIGH_W-2:0]),
    1'b0
  };

  reg [MQ_HIGH_W-1:0] mq_a_reg;
  reg [MQ_HIGH_W-1:0] mq_b_reg;

  always @(posedge clk) begin
    mq_a_reg <= mq_sum1 ^ mq_carry1 ^ mq_row[3];
    mq_b_reg <= {
      (mq_sum1[MQ_HIGH_W-2:0] & mq_carry1[MQ_HIGH_W-2:0])
          | (mq_sum1[MQ_HIGH_W-2:0] & mq_row[3][MQ_HIGH_W-2:0])
          | (mq_carry1[MQ_HIGH_W-2:0] & mq_row[3][MQ_HIGH_W-2:0]),
      1'b0
    };
  end

  reg [MQ_HALF_W:0] mq_low_reg;
  reg [MQ_HIGH_W-MQ_HALF_W-1:0] mq_a_top_reg;
  reg [MQ_HIGH_W-MQ_HALF_W-1:0] mq_b_top_reg;
  reg [MQ_HIGH_W-1:0] mq_top_reg;

  always @(posedge clk) begin
    mq_low_reg <= {1'b0, mq_a_reg[MQ_HALF_W-1:0]} + {1'b0, mq_b_reg[MQ_HALF_W-1:0]};
    mq_a_top_reg <= mq_a_reg[MQ_HIGH_W-1:MQ_HALF_W];
    mq_b_top_reg <= mq_b_reg[MQ_HIGH_W-1:MQ_HALF_W];
    mq_top_reg <= {
      mq_a_top_reg + mq_b_top_reg + {{(MQ_HIGH_W - MQ_HALF_W - 1) {1'b0}}, mq_low_reg[MQ_HALF_W]},
      mq_low_reg[MQ_HALF_W-1:0]
    };
  end

  reg [MQ_HIGH_W-1:0] mq_high_reg;

  always @(posedge clk) begin
    mq_high_reg <= mq_top_reg;
  end

  wire [         MQ_HIGH_W-1:0] mq_high = mq_high_reg;

  // sum / R', resolved in two halves from its carry-save form, and the carry
  // of the low halves, which sum to 0 or exactly R'
  reg  [         HIGH_HALF_W:0] high_low_reg;
  reg  [HIGH_W-HIGH_HALF_W-1:0] high_a_top_reg;
  reg  [HIGH_W-HIGH_HALF_W-1:0] high_b_top_reg;
  reg  [            HIGH_W-1:0] high_reg;

  always @(posedge clk) begin
    high_low_reg <= {1'b0, high_a_s1_reg[HIGH_HALF_W-1:0]} + {1'b0, high_b_s1_reg[HIGH_HALF_W-1:0]}
                  + {{HIGH_HALF_W{1'b0}}, high_carry_s1_reg};
    high_a_top_reg <= high_a_s1_reg[HIGH_W-1:HIGH_HALF_W];
    high_b_top_reg <= high_b_s1_reg[HIGH_W-1:HIGH_HALF_W];
    high_reg <= {
      high_a_top_reg + high_b_top_reg + {{(HIGH_W - HIGH_HALF_W - 1) {1'b0}}, high_low_reg[HIGH_HALF_W]},
      high_low_reg[HIGH_HALF_W-1:0]
    };
  end

  reg [HIGH_W*HIGH_LEN-1:0] high_line_reg;
  reg [CARRY_LEN-1:0] carry_line_reg;

  always @(posedge clk) begin
    high_line_reg  <= {high_line_reg[HIGH_W*(HIGH_LEN-1)-1:0], high_reg};
    carry_line_reg <= {carry_line_reg[CARRY_LEN-2:0], |sum_s1_reg};
  end

  wire [HIGH_W-1:0] sum_high = high_line_reg[HIGH_W*(HIGH_LEN-1)+:HIGH_W];
  wire              sum_carry = carry_line_reg[CARRY_LEN-1];

  // u = (sum + m q) / R', below 1.5 q
  // (m q) / R' takes the top bits of both products and the carry of the
  // EXTRA_W bits below them; the three terms stay in carry-save form for one
  // stage to keep the adds short
  wire [ EXTRA_W:0] low_sum = {1'b0, mq_prod[RADIX_W-1:RES_W]} + {1'b0, mq_high[EXTRA_W-1:0]};
  wire [ RES_W-1:0] term_a = {{EXTRA_W{1'b0}}, mq_prod[2*RES_W-1:RADIX_W]};
  wire [ RES_W-1:0] term_b = mq_high[MQ_HIGH_W-1:EXTRA_W];
  wire [ RES_W-1:0] term_c = {{(RES_W - HIGH_W) {1'b0}}, sum_high};

  reg  [ RES_W-1:0] save_sum_reg;
  reg  [ RES_W-1:0] save_carry_reg;
  reg               low_carry_reg;
  reg               sum_carry_reg;

  always @(posedge clk) begin
    save_sum_reg   <= term_a ^ term_b ^ term_c;
    save_carry_reg <= (term_a & term_b) | (term_a & term_c) | (term_b & term_c);
    low_carry_reg  <= low_sum[EXTRA_W];
    sum_carry_reg  <= sum_carry;
  end

  // u and d = u - q from the saved terms, whose carry vector holds the low
  // carry in its free bit; d adds ~q and 1 by one more carry-save level
  wire [U_W-1:0] u_a = {1'b0, save_sum_reg};
  wire [U_W-1:0] u_b = {save_carry_reg, low_carry_reg};
  wire [RES_W-1:0] q_out = sel_line_reg[SEL_LEN-1] ? bank_q[RES_W+:RES_W] : bank_q[0+:RES_W];
  wire [D_W-1:0] not_q = ~{2'b00, q_out};
  wire [D_W-1:0] d_a = {1'b0, u_a} ^ {1'b0, u_b} ^ not_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  D_W-1:0] d_major = ({1'b0, u_a} & {1'b0, u_b}) | ({1'b0, u_a} & not_q)
                           | ({1'b0, u_b} & not_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [D_W-1:0] d_b = {d_major[D_W-2:0], 1'b1};

  // low halves
  wire [LOW_W:0] u_low = {1'b0, u_a[LOW_W-1:0]} + {1'b0, u_b[LOW_W-1:0]}
                       + {{LOW_W{1'b0}}, sum_carry_reg};
  wire [LOW_W:0] d_low = {1'b0, d_a[LOW_W-1:0]} + {1'b0, d_b[LOW_W-1:0]}
                       + {{LOW_W{1'b0}}, sum_carry_reg};

  reg [LOW_W:0] u_low_reg;
  reg [LOW_W:0] d_low_reg;
  reg [U_W-LOW_W-1:0] u_a_high_reg;
  reg [U_W-LOW_W-1:0] u_b_high_reg;
  reg [D_W-LOW_W-1:0] d_a_high_reg;
  reg [D_W-LOW_W-1:0] d_b_high_reg;

  always @(posedge clk) begin
    u_low_reg    <= u_low;
    d_low_reg    <= d_low;
    u_a_high_reg <= u_a[U_W-1:LOW_W];
    u_b_high_reg <= u_b[U_W-1:LOW_W];
    d_a_high_reg <= d_a[D_W-1:LOW_W];
    d_b_high_reg <= d_b[D_W-1:LOW_W];
  end

  // high halves; u is below 1.5 q, so d is negative exactly when u < q
  /* verilator lint_off UNUSEDSIGNAL */
  wire [U_W-LOW_W-1:0] u_high = u_a_high_reg + u_b_high_reg
                              + {{(U_W - LOW_W - 1) {1'b0}}, u_low_reg[LOW_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [D_W-LOW_W-1:0] d_high = d_a_high_reg + d_b_high_reg
                              + {{(D_W - LOW_W - 1) {1'b0}}, d_low_reg[LOW_W]};

  reg [RES_W-1:0] u_reg;
  reg [RES_W-1:0] d_reg;
  reg d_sign_reg;

  always @(posedge clk) begin
    u_reg      <= {u_high[RES_W-LOW_W-1:0], u_low_reg[LOW_W-1:0]};
    d_reg      <= {d_high[RES_W-LOW_W-1:0], d_low_reg[LOW_W-1:0]};
    d_sign_reg <= d_high[D_W-LOW_W-1];
  end

  // one conditional subtraction
  reg [RES_W-1:0] res_reg;

  always @(posedge clk) begin
    res_reg <= d_sign_reg ? u_reg : d_reg;
  end

  assign out_res = res_reg;

endmodule
