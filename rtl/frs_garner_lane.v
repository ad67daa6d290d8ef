`include "frs_defs.vh"

module frs_garner_lane (
    input                 clk,
    input                 rst_n,
    input  [        35:0] tile_rd_data,
    input                 dig_rd_en,
    input                 dig_rd_half,
    input  [        71:0] dig_rd_data,
    input  [        35:0] temp_rd_data,
    input                 add_en,
    input                 add_from_tile,
    input                 add_sub_digit,
    input  [`FRS_K_W-1:0] add_k,
    input                 mul_valid,
    input  [        35:0] mul_b,
    input  [        35:0] mul_q,
    input  [        35:0] mul_qinv,
    input                 rc_rd_en,
    input                 rc_rd_half,
    output [        35:0] rc_rd_data,
    output [        35:0] copy_data,
    output                res_valid,
    output [        35:0] res_data
);

  localparam A_W = `FRS_GARNER_A_W;
  localparam K_W = `FRS_K_W;

  wire [   35:0] dig_rd_data0 = dig_rd_data[35:0];
  wire [   35:0] dig_rd_data1 = dig_rd_data[71:36];
  wire           mont_valid;
  wire [   35:0] mont_p;
  // the control pipeline carries every attribute of an operation
  /* verilator lint_off UNUSEDSIGNAL */
  wire           mont_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  reg            dig_half_d_reg;
  reg            rc_half_d_reg;
  reg            rc_en_d_reg;
  reg            add_en_d_reg;
  reg  [   35:0] t_reg;
  reg  [K_W-1:0] kv_reg;
  reg  [A_W-1:0] a_reg;
  reg  [   35:0] rc_data_reg;

  // read selects
  always @(posedge clk) begin
    if (!rst_n) begin
      dig_half_d_reg <= 1'b0;
      rc_half_d_reg  <= 1'b0;
      rc_en_d_reg    <= 1'b0;
      add_en_d_reg   <= 1'b0;
    end else begin
      if (dig_rd_en) begin
        dig_half_d_reg <= dig_rd_half;
      end
      if (rc_rd_en) begin
        rc_half_d_reg <= rc_rd_half;
      end
      rc_en_d_reg  <= rc_rd_en;
      add_en_d_reg <= add_en;
    end
  end

  // Operands are registered and added in the next cycle, because a read
  // through the row select of the macro leaves no time for the whole add.
  // K_i - v_j goes into the operand register, so the add stage adds two
  // operands only. K_i, a multiple of q_i of at least 2^36, keeps it positive.
  wire [   35:0] t_val = add_from_tile ? tile_rd_data : temp_rd_data;
  wire [   35:0] v_val = add_sub_digit ? (dig_half_d_reg ? dig_rd_data1 : dig_rd_data0) : 36'd0;
  wire [K_W-1:0] kv_val = add_k - {1'b0, v_val};

  always @(posedge clk) begin
    if (add_en) begin
      t_reg  <= t_val;
      kv_reg <= kv_val;
    end
  end

  // t + K_i - v_j, below 2^38
  wire [A_W-1:0] a_next = {2'b00, t_reg} + {1'b0, kv_reg};

  always @(posedge clk) begin
    if (add_en_d_reg) begin
      a_reg <= a_next;
    end
  end

  frs_mont_mul #(
      .A_W     (A_W),
      .TAG_W   (1),
      .MQ_SPLIT(`FRS_GARNER_MQ_SPLIT)
  ) u_mont (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .in_a     (a_reg),
      .in_b     (mul_b),
      .in_q     (mul_q),
      .in_qinv  (mul_qinv),
      .in_tag   (1'b0),
      .out_valid(mont_valid),
      .out_p    (mont_p),
      .out_tag  (mont_tag)
  );

  // recon read data
  always @(posedge clk) begin
    if (rc_en_d_reg) begin
      rc_data_reg <= rc_half_d_reg ? dig_rd_data1 : dig_rd_data0;
    end
  end

  assign rc_rd_data = rc_data_reg;
  assign copy_data  = a_reg[35:0];
  assign res_valid  = mont_valid;
  assign res_data   = mont_p;

endmodule
