`include "frs_defs.vh"

module frs_mont_mul #(
    parameter A_W   = 36,
    parameter TAG_W = 1,
    // 1: the product m q takes one more stage (frs_mul36 PP_SPLIT), and so
    // does the multiplier; the Garner lanes use it, the butterflies do not
    parameter MQ_SPLIT = 0
) (
    input              clk,
    input              rst_n,
    input              in_valid,
    input  [  A_W-1:0] in_a,
    input  [     35:0] in_b,
    input  [     35:0] in_q,
    input  [     35:0] in_qinv,
    input  [TAG_W-1:0] in_tag,
    output             out_valid,
    output [     35:0] out_p,
    output [TAG_W-1:0] out_tag
);

  localparam LAT = `FRS_MONT_LAT + MQ_SPLIT;
  localparam MUL_LAT = `FRS_MUL36_LAT;
  localparam HALF_W = 18;
  localparam EXT_W = 38;

  // stage indices, counted in clock edges after the input cycle
  localparam ST_PROD = 1 + MUL_LAT;
  localparam ST_MLO = ST_PROD + 2;
  localparam ST_MQ = ST_MLO + MUL_LAT + MQ_SPLIT;
  localparam ST_SUM = ST_MQ + 1;

  // operand a, widened to 38 bits
  wire [EXT_W-1:0] a_ext;

  generate
    if (A_W < EXT_W) begin : g_pad
      assign a_ext = {{(EXT_W - A_W) {1'b0}}, in_a};
    end else begin : g_full
      assign a_ext = in_a;
    end
  endgenerate

  // input registers
  reg             valid_s1_reg;
  reg [     35:0] a_lo_s1_reg;
  reg [      1:0] a_hi_s1_reg;
  reg [     35:0] b_s1_reg;
  reg [     35:0] q_s1_reg;
  reg [     35:0] qinv_s1_reg;
  reg [TAG_W-1:0] tag_s1_reg;

  always @(posedge clk) begin
    a_lo_s1_reg <= a_ext[35:0];
    a_hi_s1_reg <= a_ext[37:36];
    b_s1_reg    <= in_b;
    q_s1_reg    <= in_q;
    qinv_s1_reg <= in_qinv;
    tag_s1_reg  <= in_tag;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s1_reg <= 1'b0;
    end else begin
      valid_s1_reg <= in_valid;
    end
  end

  // low 36 bits of a times b
  wire        prod_valid;
  wire [71:0] prod;

  frs_mul36 u_mul_ab (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s1_reg),
      .in_a     (a_lo_s1_reg),
      .in_b     (b_s1_reg),
      .out_valid(prod_valid),
      .out_p    (prod)
  );

  // bits 37:36 of a times b, aligned with the product
  reg [EXT_W-1:0] ahb_s2_reg;
  reg [EXT_W-1:0] ahb_s3_reg;
  reg [EXT_W-1:0] ahb_s4_reg;

  always @(posedge clk) begin
    ahb_s2_reg <= (a_hi_s1_reg[0] ? {2'b00, b_s1_reg} : {EXT_W{1'b0}})
                + (a_hi_s1_reg[1] ? {1'b0, b_s1_reg, 1'b0} : {EXT_W{1'b0}});
    ahb_s3_reg <= ahb_s2_reg;
    ahb_s4_reg <= ahb_s3_reg;
  end

  // q and -q^-1 travel beside the operation
  reg [ 36*(ST_SUM-1)-1:0] q_line_reg;
  reg [              37:0] q3_s2_reg;
  reg [ 38*(ST_SUM-2)-1:0] q3_line_reg;
  reg [36*(ST_PROD-1)-1:0] qinv_line_reg;

  always @(posedge clk) begin
    q_line_reg    <= {q_line_reg[36*(ST_SUM-2)-1:0], q_s1_reg};
    q3_s2_reg     <= {2'b00, q_s1_reg} + {1'b0, q_s1_reg, 1'b0};
    q3_line_reg   <= {q3_line_reg[38*(ST_SUM-3)-1:0], q3_s2_reg};
    qinv_line_reg <= {qinv_line_reg[36*(ST_PROD-2)-1:0], qinv_s1_reg};
  end

  wire [      35:0] q_mq = q_line_reg[36*(ST_MLO-2)+:36];
  wire [      35:0] q_sum = q_line_reg[36*(ST_SUM-2)+:36];
  wire [      37:0] q3_sum = q3_line_reg[38*(ST_SUM-3)+:38];
  wire [      35:0] qinv_prod = qinv_line_reg[36*(ST_PROD-2)+:36];

  // upper half of a times b, and m = (a b mod 2^36) (-q^-1) mod 2^36
  wire [HALF_W-1:0] t_lo = prod[HALF_W-1:0];
  wire [HALF_W-1:0] t_hi = prod[35:HALF_W];
  wire [HALF_W-1:0] qinv_lo = qinv_prod[HALF_W-1:0];
  wire [HALF_W-1:0] qinv_hi = qinv_prod[35:HALF_W];

  wire [      35:0] m_pp_ll = t_lo * qinv_lo;
  wire [HALF_W-1:0] m_pp_lh = t_lo * qinv_hi;
  wire [HALF_W-1:0] m_pp_hl = t_hi * qinv_lo;

  reg               valid_s5_reg;
  reg               valid_s6_reg;
  reg  [ EXT_W-1:0] upper_s5_reg;
  reg               nonzero_s5_reg;
  reg  [      35:0] m_pp_ll_s5_reg;
  reg  [HALF_W-1:0] m_pp_lh_s5_reg;
  reg  [HALF_W-1:0] m_pp_hl_s5_reg;

  always @(posedge clk) begin
    upper_s5_reg   <= {2'b00, prod[71:36]} + ahb_s4_reg;
    nonzero_s5_reg <= |prod[35:0];
    m_pp_ll_s5_reg <= m_pp_ll;
    m_pp_lh_s5_reg <= m_pp_lh;
    m_pp_hl_s5_reg <= m_pp_hl;
  end

  reg [35:0] m_s6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s5_reg <= 1'b0;
      valid_s6_reg <= 1'b0;
    end else begin
      valid_s5_reg <= prod_valid;
      valid_s6_reg <= valid_s5_reg;
    end
  end

  always @(posedge clk) begin
    m_s6_reg <= {
      m_pp_ll_s5_reg[35:HALF_W] + m_pp_lh_s5_reg + m_pp_hl_s5_reg, m_pp_ll_s5_reg[HALF_W-1:0]
    };
  end

  // m times q
  wire        mq_valid;
  // the low half of m q is known to cancel, see the sum below
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] mq;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mul36 #(
      .PP_SPLIT(MQ_SPLIT)
  ) u_mul_mq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s6_reg),
      .in_a     (m_s6_reg),
      .in_b     (q_mq),
      .out_valid(mq_valid),
      .out_p    (mq)
  );

  // upper half and its flag wait for m q
  localparam UP_DELAY = ST_MQ - ST_MLO + 1;

  reg [EXT_W*UP_DELAY-1:0] upper_line_reg;
  reg [UP_DELAY-1:0] nonzero_line_reg;

  always @(posedge clk) begin
    upper_line_reg   <= {upper_line_reg[EXT_W*(UP_DELAY-1)-1:0], upper_s5_reg};
    nonzero_line_reg <= {nonzero_line_reg[UP_DELAY-2:0], nonzero_s5_reg};
  end

  wire [EXT_W-1:0] upper_mq = upper_line_reg[EXT_W*(UP_DELAY-1)+:EXT_W];
  wire             nonzero_mq = nonzero_line_reg[UP_DELAY-1];

  // (a b + m q) / 2^36 below 5q
  // the low halves sum to 0 or exactly 2^36, so their carry is set when a b mod 2^36 is not zero
  reg              valid_sum_reg;
  reg  [     38:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= {1'b0, upper_mq} + {3'b000, mq[71:36]} + {38'd0, nonzero_mq};
  end

  // subtract q, 2q, 3q and 4q in parallel
  // only the borrow and the low 36 bits are kept, because the difference selected is below q
  /* verilator lint_off UNUSEDSIGNAL */
  wire [39:0] diff1 = {1'b0, sum_reg} - {4'd0, q_sum};
  wire [39:0] diff2 = {1'b0, sum_reg} - {3'd0, q_sum, 1'b0};
  wire [39:0] diff3 = {1'b0, sum_reg} - {2'd0, q3_sum};
  wire [39:0] diff4 = {1'b0, sum_reg} - {2'd0, q_sum, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */

  reg         valid_diff_reg;
  reg  [35:0] sum_d_reg;
  reg  [35:0] diff1_reg;
  reg  [35:0] diff2_reg;
  reg  [35:0] diff3_reg;
  reg  [35:0] diff4_reg;
  reg  [ 3:0] borrow_reg;

  always @(posedge clk) begin
    sum_d_reg  <= sum_reg[35:0];
    diff1_reg  <= diff1[35:0];
    diff2_reg  <= diff2[35:0];
    diff3_reg  <= diff3[35:0];
    diff4_reg  <= diff4[35:0];
    borrow_reg <= {diff4[39], diff3[39], diff2[39], diff1[39]};
  end

  // keep the largest non-negative difference
  reg        valid_out_reg;
  reg [35:0] result_reg;

  always @(posedge clk) begin
    if (!borrow_reg[3]) begin
      result_reg <= diff4_reg;
    end else if (!borrow_reg[2]) begin
      result_reg <= diff3_reg;
    end else if (!borrow_reg[1]) begin
      result_reg <= diff2_reg;
    end else if (!borrow_reg[0]) begin
      result_reg <= diff1_reg;
    end else begin
      result_reg <= sum_d_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_sum_reg  <= 1'b0;
      valid_diff_reg <= 1'b0;
      valid_out_reg  <= 1'b0;
    end else begin
      valid_sum_reg  <= mq_valid;
      valid_diff_reg <= valid_sum_reg;
      valid_out_reg  <= valid_diff_reg;
    end
  end

  // tag
  localparam TAIL = LAT - 1;

  reg [TAG_W*TAIL-1:0] tag_line_reg;

  always @(posedge clk) begin
    tag_line_reg <= {tag_line_reg[TAG_W*(TAIL-1)-1:0], tag_s1_reg};
  end

  assign out_valid = valid_out_reg;
  assign out_p     = result_reg;
  assign out_tag   = tag_line_reg[TAG_W*(TAIL-1)+:TAG_W];

endmodule
