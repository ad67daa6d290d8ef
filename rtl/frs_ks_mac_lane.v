`include "frs_ks_defs.vh"

module frs_ks_mac_lane (
    input                      clk,
    input                      rst_n,
    input                      in_valid,
    input                      in_comb,
    input  [`FRS_KS_RES_W-1:0] in_x,
    input  [`FRS_KS_RES_W-1:0] in_k0,
    input  [`FRS_KS_RES_W-1:0] in_k1,
    input  [`FRS_KS_RES_W-1:0] in_acc,
    input  [`FRS_KS_RES_W-1:0] in_z,
    input  [`FRS_KS_RES_W-1:0] in_c1,
    input  [`FRS_KS_RES_W-1:0] in_c2,
    input  [`FRS_KS_RES_W-1:0] in_q,
    input  [`FRS_KS_RES_W-1:0] in_qinv,
    input                      mid_comb,
    input                      mid_first,
    input  [`FRS_KS_RES_W-1:0] mid_q,
    input  [`FRS_KS_RES_W-1:0] mid_acc0,
    input  [`FRS_KS_RES_W-1:0] mid_acc1,
    output [`FRS_KS_RES_W-1:0] out_r0,
    output [`FRS_KS_RES_W-1:0] out_r1
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam EXT_W = RES_W + 2;

  // a key word at or above q only reaches the lane in a job that the read
  // engine is stopping, and is zeroed to keep the multiplier contract
  wire [RES_W-1:0] k0_safe = (in_k0 < in_q) ? in_k0 : {RES_W{1'b0}};
  wire [RES_W-1:0] k1_safe = (in_k1 < in_q) ? in_k1 : {RES_W{1'b0}};

  // operands
  wire [RES_W-1:0] mul0_a = in_comb ? in_acc : in_x;
  wire [RES_W-1:0] mul0_b = in_comb ? in_c1 : k0_safe;
  wire [RES_W-1:0] mul1_a = in_comb ? in_z : in_x;
  wire [RES_W-1:0] mul1_b = in_comb ? in_c2 : k1_safe;

  // the unit keeps its own control line, which stop clears, so the valid
  // and tag of the multipliers are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire             p0_valid;
  wire             p0_tag;
  wire             p1_valid;
  wire             p1_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_W-1:0] p0;
  wire [RES_W-1:0] p1;

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_mul0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (mul0_a),
      .in_b     (mul0_b),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_tag   (1'b0),
      .out_valid(p0_valid),
      .out_p    (p0),
      .out_tag  (p0_tag)
  );

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_mul1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (mul1_a),
      .in_b     (mul1_b),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_tag   (1'b0),
      .out_valid(p1_valid),
      .out_p    (p1),
      .out_tag  (p1_tag)
  );

  // both candidates of each result, so that the last stage only selects
  // raised: acc + p and acc + p - q; combine: p0 - p1 and p0 - p1 + q
  wire [RES_W-1:0] acc0 = mid_first ? {RES_W{1'b0}} : mid_acc0;
  wire [RES_W-1:0] acc1 = mid_first ? {RES_W{1'b0}} : mid_acc1;
  wire [EXT_W-1:0] acc0_ext = {2'b00, acc0};
  wire [EXT_W-1:0] acc1_ext = {2'b00, acc1};
  wire [EXT_W-1:0] p0_ext = {2'b00, p0};
  wire [EXT_W-1:0] p1_ext = {2'b00, p1};
  wire [EXT_W-1:0] q_ext = {2'b00, mid_q};

  wire [EXT_W-1:0] sum0 = acc0_ext + p0_ext;
  wire [EXT_W-1:0] sum0_sub = acc0_ext + p0_ext - q_ext;
  wire [RES_W-1:0] sum1 = acc1 + p1;
  wire [EXT_W-1:0] sum1_sub = acc1_ext + p1_ext - q_ext;
  wire [EXT_W-1:0] diff = p0_ext - p1_ext;
  wire [EXT_W-1:0] diff_add = p0_ext - p1_ext + q_ext;

  reg [EXT_W-1:0] e1_x0_reg;
  reg [EXT_W-1:0] e1_y0_reg;
  reg [RES_W-1:0] e1_x1_reg;
  reg [EXT_W-1:0] e1_y1_reg;
  reg e1_comb_reg;

  always @(posedge clk) begin
    e1_x0_reg   <= mid_comb ? diff : sum0;
    e1_y0_reg   <= mid_comb ? diff_add : sum0_sub;
    e1_x1_reg   <= sum1;
    e1_y1_reg   <= sum1_sub;
    e1_comb_reg <= mid_comb;
  end

  // selection by sign
  wire x0_neg = e1_x0_reg[EXT_W-1];
  wire y0_neg = e1_y0_reg[EXT_W-1];
  wire y1_neg = e1_y1_reg[EXT_W-1];

  reg [RES_W-1:0] r0_reg;
  reg [RES_W-1:0] r1_reg;

  always @(posedge clk) begin
    if (e1_comb_reg) begin
      r0_reg <= x0_neg ? e1_y0_reg[RES_W-1:0] : e1_x0_reg[RES_W-1:0];
    end else begin
      r0_reg <= y0_neg ? e1_x0_reg[RES_W-1:0] : e1_y0_reg[RES_W-1:0];
    end
    r1_reg <= y1_neg ? e1_x1_reg : e1_y1_reg[RES_W-1:0];
  end

  assign out_r0 = r0_reg;
  assign out_r1 = r1_reg;

endmodule
