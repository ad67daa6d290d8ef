`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_xform_lane #(
    parameter HI_W = 8
) (
    input                           clk,
    input                           rst_n,
    input                           tw_wr_en,
    input                           tw_wr_buf,
    input                           tw_wr_hi,
    input  [  `FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    input  [     `FRS_KS_RES_W-1:0] tw_wr_data,
    input                           tw_rd_en,
    input                           tw_rd_buf,
    input  [`FRS_KS_TW_LO_BITS-1:0] tw_rd_lo,
    input  [              HI_W-1:0] tw_rd_hi,
    input                           tw_mul_en,
    input  [     `FRS_KS_RES_W-1:0] tw_q,
    input  [     `FRS_KS_RES_W-1:0] tw_qinv,
    input  [     `FRS_KS_RES_W-1:0] in_u,
    input  [     `FRS_KS_RES_W-1:0] in_v,
    input  [     `FRS_KS_RES_W-1:0] pre_q,
    input                           mul_en,
    input                           mul_gs,
    input                           mul_last,
    input                           mul_scale,
    input  [     `FRS_KS_RES_W-1:0] mul_q,
    input  [     `FRS_KS_RES_W-1:0] mul_qinv,
    input  [     `FRS_KS_RES_W-1:0] mul_const,
    input  [     `FRS_KS_RES_W-1:0] mul_factor,
    input  [     `FRS_KS_RES_W-1:0] post_q,
    input                           out_gs,
    input                           out_scale,
    output [     `FRS_KS_RES_W-1:0] out_u,
    output [     `FRS_KS_RES_W-1:0] out_v
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam LO_BITS = `FRS_KS_TW_LO_BITS;
  localparam IDX_W = `FRS_KS_TW_IDX_W;
  localparam MONT_LAT = `FRS_MONT_LAT;
  localparam LO_DEPTH = 2 << LO_BITS;
  localparam HI_DEPTH = 2 << HI_W;

  // transform constants, from one register set of the control for every lane
  (* keep *)wire [RES_W-1:0] lane_tw_q = tw_q;
  (* keep *)wire [RES_W-1:0] lane_tw_qinv = tw_qinv;
  (* keep *)wire [RES_W-1:0] lane_pre_q = pre_q;
  (* keep *)wire [RES_W-1:0] lane_mul_q = mul_q;
  (* keep *)wire [RES_W-1:0] lane_mul_qinv = mul_qinv;
  (* keep *)wire [RES_W-1:0] lane_mul_const = mul_const;
  (* keep *)wire [RES_W-1:0] lane_mul_factor = mul_factor;
  (* keep *)wire [RES_W-1:0] lane_post_q = post_q;

  // table copy of this lane, both buffers
  wire             hi_fits = ((tw_wr_idx >> HI_W) == {IDX_W{1'b0}});
  wire [RES_W-1:0] tw_lo;
  wire [RES_W-1:0] tw_hi;

  frs_ram_1r1w #(
      .WIDTH (RES_W),
      .DEPTH (LO_DEPTH),
      .ADDR_W(LO_BITS + 1)
  ) u_lo (
      .clk    (clk),
      .wr_en  (tw_wr_en && !tw_wr_hi),
      .wr_addr({tw_wr_buf, tw_wr_idx[LO_BITS-1:0]}),
      .wr_data(tw_wr_data),
      .rd_en  (tw_rd_en),
      .rd_addr({tw_rd_buf, tw_rd_lo}),
      .rd_data(tw_lo)
  );

  frs_ram_1r1w #(
      .WIDTH (RES_W),
      .DEPTH (HI_DEPTH),
      .ADDR_W(HI_W + 1)
  ) u_hi (
      .clk    (clk),
      .wr_en  (tw_wr_en && tw_wr_hi && hi_fits),
      .wr_addr({tw_wr_buf, tw_wr_idx[HI_W-1:0]}),
      .wr_data(tw_wr_data),
      .rd_en  (tw_rd_en),
      .rd_addr({tw_rd_buf, tw_rd_hi}),
      .rd_data(tw_hi)
  );

  // operands
  reg [RES_W-1:0] u_reg;
  reg [RES_W-1:0] v_reg;

  always @(posedge clk) begin
    u_reg <= in_u;
    v_reg <= in_v;
  end

  // sum and difference ahead of the multiplier (Gentleman-Sande)
  wire [RES_W-1:0] pre_sum;
  wire [RES_W-1:0] pre_diff;

  frs_ntt_addsub u_pre (
      .clk     (clk),
      .in_a    (u_reg),
      .in_b    (v_reg),
      .in_q    (lane_pre_q),
      .out_sum (pre_sum),
      .out_diff(pre_diff)
  );

  reg [RES_W-1:0] u_line_reg[0:1];
  reg [RES_W-1:0] v_line_reg[0:1];

  always @(posedge clk) begin
    u_line_reg[0] <= u_reg;
    u_line_reg[1] <= u_line_reg[0];
    v_line_reg[0] <= v_reg;
    v_line_reg[1] <= v_line_reg[0];
  end

  // twiddle multiplier, T_hi T_lo or (U + V) times the scale in a scaled inverse's last stage
  // valid and tag are not used, because the controller's group line carries the timing
  wire             scale_sum = mul_en && mul_last && mul_scale;
  wire [RES_W-1:0] tw_prod;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             tw_prod_valid;
  wire             tw_prod_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_tw_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tw_mul_en || scale_sum),
      .in_a     (scale_sum ? pre_sum : tw_hi),
      .in_b     (scale_sum ? lane_mul_factor : tw_lo),
      .in_q     (scale_sum ? lane_mul_q : lane_tw_q),
      .in_qinv  (scale_sum ? lane_mul_qinv : lane_tw_qinv),
      .in_tag   (1'b0),
      .out_valid(tw_prod_valid),
      .out_p    (tw_prod),
      .out_tag  (tw_prod_tag)
  );

  // butterfly multiplier
  wire [RES_W-1:0] mul_a = mul_gs ? pre_diff : v_line_reg[1];
  wire [RES_W-1:0] mul_b = mul_last ? lane_mul_const : tw_prod;
  wire [RES_W-1:0] keep = mul_gs ? pre_sum : u_line_reg[1];
  wire [RES_W-1:0] prod;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             prod_valid;
  wire             prod_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_bf_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_en),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .in_q     (lane_mul_q),
      .in_qinv  (lane_mul_qinv),
      .in_tag   (1'b0),
      .out_valid(prod_valid),
      .out_p    (prod),
      .out_tag  (prod_tag)
  );

  // the other operand waits for the product
  reg [RES_W*MONT_LAT-1:0] keep_line_reg;

  always @(posedge clk) begin
    keep_line_reg <= {keep_line_reg[RES_W*(MONT_LAT-1)-1:0], keep};
  end

  wire [RES_W-1:0] kept = keep_line_reg[RES_W*(MONT_LAT-1)+:RES_W];

  // sum and difference after the multiplier (Cooley-Tukey)
  wire [RES_W-1:0] post_sum;
  wire [RES_W-1:0] post_diff;

  frs_ntt_addsub u_post (
      .clk     (clk),
      .in_a    (kept),
      .in_b    (prod),
      .in_q    (lane_post_q),
      .out_sum (post_sum),
      .out_diff(post_diff)
  );

  reg [RES_W-1:0] kept_line_reg  [0:1];
  reg [RES_W-1:0] prod_line_reg  [0:1];
  reg [RES_W-1:0] scaled_line_reg[0:1];

  always @(posedge clk) begin
    kept_line_reg[0]   <= kept;
    kept_line_reg[1]   <= kept_line_reg[0];
    prod_line_reg[0]   <= prod;
    prod_line_reg[1]   <= prod_line_reg[0];
    scaled_line_reg[0] <= tw_prod;
    scaled_line_reg[1] <= scaled_line_reg[0];
  end

  wire [RES_W-1:0] gs_u = out_scale ? scaled_line_reg[1] : kept_line_reg[1];

  assign out_u = out_gs ? gs_u : post_sum;
  assign out_v = out_gs ? prod_line_reg[1] : post_diff;

endmodule
