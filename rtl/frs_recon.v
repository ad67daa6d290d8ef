`include "frs_defs.vh"

module frs_recon #(
    parameter L_MAX = 24
) (
    input                   clk,
    input                   rst_n,
    input                   flush,
    input                   rc_start,
    input  [`FRS_LVL_W-1:0] rc_lvl,
    input  [           8:0] rc_tiles,
    input                   rc_signed,
    input  [  L_MAX*36-1:0] job_q,
    input  [  L_MAX*36-1:0] job_qbig,
    input  [  L_MAX*36-1:0] job_half,
    output                  dig_rd_en,
    output                  dig_rd_half,
    output [`FRS_LVL_W-1:0] dig_rd_row,
    output [           3:0] dig_rd_group,
    input  [     16*36-1:0] dig_rd_data,
    input  [           1:0] dig_full,
    output                  dig_release,
    output                  dig_release_half,
    output                  pk_valid,
    input                   pk_ready,
    output [  L_MAX*36-1:0] pk_value,
    output                  pk_neg,
    output                  rc_done
);

  localparam LVL_W = `FRS_LVL_W;
  localparam LANES = `FRS_LANES;
  localparam VAL_W = L_MAX * 36;
  localparam [LVL_W-1:0] LVL_ZERO = 0;
  localparam [LVL_W-1:0] LVL_ONE = 1;
  // a step reads limbs that the step before wrote five cycles after reading them,
  // and the captured carry digit of a step must live until its first sum
  localparam [LVL_W-1:0] STEP_MIN_LEN = 5;
  localparam [LVL_W-1:0] FINAL_MIN_LEN = 3;
  localparam ADD_DELAY = 1 + `FRS_MUL36_LAT;
  localparam [1:0] SRC_ACC = 2'd0;
  localparam [1:0] SRC_DIG = 2'd1;
  localparam [1:0] SRC_ZERO = 2'd2;

  // result buffer states
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_FILL = 3'd1;
  localparam [2:0] OUT_SIGN = 3'd2;
  localparam [2:0] OUT_SUB = 3'd3;
  localparam [2:0] OUT_SETTLE = 3'd4;
  localparam [2:0] OUT_HOLD = 3'd5;

  // job
  reg [LVL_W-1:0] lvl_reg;
  reg [8:0] tiles_reg;
  reg signed_reg;
  reg [L_MAX-1:0] limb_mask_reg;

  // step sequencer
  reg busy_reg;
  reg [LVL_W-1:0] step_reg;
  reg [LVL_W-1:0] cyc_reg;
  reg [3:0] grp_reg;
  reg [8:0] tile_reg;
  reg release_reg;
  reg release_half_reg;

  // command pipeline
  reg d1_valid_reg;
  reg d2_valid_reg;
  reg [1:0] d1_src_reg;
  reg [1:0] d2_src_reg;
  reg [LVL_W-1:0] d1_limb_reg;
  reg [LVL_W-1:0] d2_limb_reg;
  reg [35:0] d1_q_reg;
  reg [35:0] d2_q_reg;
  reg [2:0] d1_flags_reg;
  reg [2:0] d2_flags_reg;
  reg [35:0] d3_q_reg;
  reg [ADD_DELAY-1:0] a_valid_pipe_reg;
  reg [ADD_DELAY*LVL_W-1:0] a_limb_pipe_reg;
  reg [ADD_DELAY*3-1:0] a_flags_pipe_reg;
  reg [1:0] capture_pipe_reg;

  // result buffer
  reg [2:0] out_state_reg;
  reg [LVL_W-1:0] pass_cnt_reg;
  reg out_last_reg;
  reg pb_valid_reg;
  reg pb_sub_reg;
  reg pb_first_reg;
  reg pb_last_reg;
  reg [LVL_W-1:0] pb_limb_reg;
  reg [35:0] pb_const_reg;
  reg pc_valid_reg;
  reg pc_sub_reg;
  reg pc_first_reg;
  reg pc_last_reg;
  reg [LVL_W-1:0] pc_limb_reg;
  reg [35:0] pc_const_reg;

  // staging for the packer
  reg [LANES*VAL_W-1:0] stage_reg;
  reg [LANES-1:0] stage_neg_reg;
  reg [4:0] stage_cnt_reg;
  reg stage_last_reg;
  reg rc_done_reg;

  // limb constants, padded to 32 limbs so that no index passes their end
  wire [32*36-1:0] job_q_wide = {{((32 - L_MAX) * 36) {1'b0}}, job_q};
  wire [32*36-1:0] job_qbig_wide = {{((32 - L_MAX) * 36) {1'b0}}, job_qbig};
  wire [32*36-1:0] job_half_wide = {{((32 - L_MAX) * 36) {1'b0}}, job_half};

  // step shape
  wire [LVL_W-1:0] last_step = (lvl_reg == LVL_ONE) ? LVL_ONE : lvl_reg - LVL_ONE;
  wire cur_final = (step_reg == last_step);
  wire [LVL_W-1:0] min_len = cur_final ? FINAL_MIN_LEN : STEP_MIN_LEN;
  wire [LVL_W-1:0] cur_len = (step_reg < min_len) ? min_len : step_reg;
  wire cyc_end = (cyc_reg == cur_len - LVL_ONE);
  wire advance = !busy_reg || cyc_end;
  wire out_free = (out_state_reg == OUT_IDLE);

  // following step: next limb level, next group or next tile
  wire cand_new_group = busy_reg && cur_final;
  wire [LVL_W-1:0] cand_step = !busy_reg ? step_reg : (cur_final ? LVL_ONE : step_reg + LVL_ONE);
  wire [3:0] cand_grp = cand_new_group ? grp_reg + 4'd1 : grp_reg;
  wire [8:0] cand_tile = (cand_new_group && (grp_reg == 4'hf)) ? tile_reg + 9'd1 : tile_reg;
  wire cand_final = (cand_step == last_step);
  wire cand_tile_first = (cand_step == LVL_ONE) && (cand_grp == 4'd0);
  wire             cand_ok = (cand_tile != tiles_reg) &&
      (!cand_tile_first || dig_full[cand_tile[0]]) && (!cand_final || out_free);
  wire start_final = advance && cand_ok && cand_final;

  // commands and digit reads
  wire cmd_valid = busy_reg && (cyc_reg < step_reg);
  wire [1:0]       cmd_src = (lvl_reg == LVL_ONE) ? SRC_ZERO : ((step_reg == LVL_ONE) ? SRC_DIG : SRC_ACC);
  wire cmd_first = (cyc_reg == LVL_ZERO);
  wire cmd_last = (cyc_reg == step_reg - LVL_ONE);
  wire [LVL_W-1:0] q_index = (lvl_reg == LVL_ONE) ? LVL_ZERO : lvl_reg - LVL_ONE - step_reg;
  wire             rd_operand = busy_reg && (cyc_reg == LVL_ZERO) && (step_reg == LVL_ONE) &&
      (lvl_reg != LVL_ONE);
  wire rd_carry = busy_reg && (cyc_reg == LVL_ONE);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lvl_reg          <= LVL_ONE;
      tiles_reg        <= 9'd0;
      signed_reg       <= 1'b0;
      busy_reg         <= 1'b0;
      step_reg         <= LVL_ONE;
      cyc_reg          <= LVL_ZERO;
      grp_reg          <= 4'd0;
      tile_reg         <= 9'd0;
      release_reg      <= 1'b0;
      release_half_reg <= 1'b0;
    end else if (rc_start) begin
      lvl_reg     <= rc_lvl;
      tiles_reg   <= rc_tiles;
      signed_reg  <= rc_signed;
      busy_reg    <= 1'b0;
      step_reg    <= LVL_ONE;
      cyc_reg     <= LVL_ZERO;
      grp_reg     <= 4'd0;
      tile_reg    <= 9'd0;
      release_reg <= 1'b0;
    end else begin
      if (advance) begin
        step_reg <= cand_step;
        grp_reg  <= cand_grp;
        tile_reg <= cand_tile;
        busy_reg <= cand_ok;
        cyc_reg  <= LVL_ZERO;
      end else begin
        cyc_reg <= cyc_reg + LVL_ONE;
      end
      release_reg      <= rd_carry && cur_final && (grp_reg == 4'hf);
      release_half_reg <= tile_reg[0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      limb_mask_reg <= {L_MAX{1'b0}};
    end else if (rc_start) begin
      limb_mask_reg <= limb_mask(rc_lvl);
    end
  end

  function [L_MAX-1:0] limb_mask;
    input [LVL_W-1:0] lvl;
    integer i;
    begin
      for (i = 0; i < L_MAX; i = i + 1) begin
        limb_mask[i] = (i < lvl);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d1_valid_reg     <= 1'b0;
      d2_valid_reg     <= 1'b0;
      a_valid_pipe_reg <= {ADD_DELAY{1'b0}};
      capture_pipe_reg <= 2'b00;
    end else begin
      d1_valid_reg     <= cmd_valid;
      d2_valid_reg     <= d1_valid_reg;
      a_valid_pipe_reg <= {a_valid_pipe_reg[ADD_DELAY-2:0], d2_valid_reg};
      capture_pipe_reg <= {capture_pipe_reg[0], rd_carry};
    end
  end

  always @(posedge clk) begin
    d1_src_reg       <= cmd_src;
    d1_limb_reg      <= cyc_reg;
    d1_q_reg         <= job_q_wide[36*q_index+:36];
    d1_flags_reg     <= {cur_final, cmd_first, cmd_last};
    d2_src_reg       <= d1_src_reg;
    d2_limb_reg      <= d1_limb_reg;
    d2_q_reg         <= d1_q_reg;
    d2_flags_reg     <= d1_flags_reg;
    d3_q_reg         <= d2_q_reg;
    a_limb_pipe_reg  <= {a_limb_pipe_reg[(ADD_DELAY-1)*LVL_W-1:0], d2_limb_reg};
    a_flags_pipe_reg <= {a_flags_pipe_reg[(ADD_DELAY-1)*3-1:0], d2_flags_reg};
  end

  wire             add_valid = a_valid_pipe_reg[ADD_DELAY-1];
  wire [LVL_W-1:0] add_limb = a_limb_pipe_reg[ADD_DELAY*LVL_W-1-:LVL_W];
  wire             add_final = a_flags_pipe_reg[ADD_DELAY*3-1];
  wire             add_first = a_flags_pipe_reg[ADD_DELAY*3-2];
  wire             add_last = a_flags_pipe_reg[ADD_DELAY*3-3];

  // result buffer: fill, sign pass, subtract pass, then hand over to staging
  wire             stage_load = (out_state_reg == OUT_HOLD) && (stage_cnt_reg == 5'd0);
  wire             pass_on = (out_state_reg == OUT_SIGN) || (out_state_reg == OUT_SUB);
  wire             pass_end = (pass_cnt_reg == lvl_reg - LVL_ONE);

  always @(posedge clk) begin
    if (!rst_n || flush || rc_start) begin
      out_state_reg <= OUT_IDLE;
      pass_cnt_reg  <= LVL_ZERO;
      out_last_reg  <= 1'b0;
      pb_valid_reg  <= 1'b0;
      pc_valid_reg  <= 1'b0;
    end else begin
      pb_valid_reg <= pass_on;
      pc_valid_reg <= pb_valid_reg;
      case (out_state_reg)
        OUT_IDLE: begin
          if (start_final) begin
            out_state_reg <= OUT_FILL;
            out_last_reg  <= (cand_grp == 4'hf) && (cand_tile == tiles_reg - 9'd1);
          end
        end
        OUT_FILL: begin
          if (add_valid && add_final && add_last) begin
            out_state_reg <= OUT_SIGN;
            pass_cnt_reg  <= LVL_ZERO;
          end
        end
        OUT_SIGN: begin
          pass_cnt_reg <= pass_end ? LVL_ZERO : pass_cnt_reg + LVL_ONE;
          if (pass_end) begin
            out_state_reg <= OUT_SUB;
          end
        end
        OUT_SUB: begin
          pass_cnt_reg <= pass_end ? LVL_ZERO : pass_cnt_reg + LVL_ONE;
          if (pass_end) begin
            out_state_reg <= OUT_SETTLE;
          end
        end
        OUT_SETTLE: begin
          if (!pb_valid_reg) begin
            out_state_reg <= OUT_HOLD;
          end
        end
        OUT_HOLD: begin
          if (stage_load) begin
            out_state_reg <= OUT_IDLE;
          end
        end
        default: begin
          out_state_reg <= OUT_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    pb_sub_reg <= (out_state_reg == OUT_SUB);
    pb_first_reg <= (pass_cnt_reg == LVL_ZERO);
    pb_last_reg <= pass_end;
    pb_limb_reg <= pass_cnt_reg;
    pb_const_reg <= (out_state_reg == OUT_SUB) ? job_qbig_wide[36*pass_cnt_reg+:36] :
        job_half_wide[36*pass_cnt_reg+:36];
    pc_sub_reg <= pb_sub_reg;
    pc_first_reg <= pb_first_reg;
    pc_last_reg <= pb_last_reg;
    pc_limb_reg <= pb_limb_reg;
    pc_const_reg <= pb_const_reg;
  end

  // lanes
  wire [LANES*VAL_W-1:0] lane_value;
  wire [      LANES-1:0] lane_neg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      frs_recon_lane #(
          .L_MAX(L_MAX)
      ) u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .iss_valid  (d2_valid_reg),
          .iss_src    (d2_src_reg),
          .iss_limb   (d2_limb_reg),
          .mul_q      (d3_q_reg),
          .dig_data   (dig_rd_data[36*lane+:36]),
          .dig_capture(capture_pipe_reg[1]),
          .add_valid  (add_valid),
          .add_limb   (add_limb),
          .add_first  (add_first),
          .add_last   (add_last),
          .add_final  (add_final),
          .sel_limb   (pb_limb_reg),
          .pass_valid (pc_valid_reg),
          .pass_sub   (pc_sub_reg),
          .pass_first (pc_first_reg),
          .pass_last  (pc_last_reg),
          .pass_limb  (pc_limb_reg),
          .pass_const (pc_const_reg),
          .pass_signed(signed_reg),
          .out_value  (lane_value[VAL_W*lane+:VAL_W]),
          .out_neg    (lane_neg[lane])
      );
    end
  endgenerate

  // staging, limbs at and above L filled with the sign
  reg [LANES*VAL_W-1:0] stage_fill;
  integer l;
  integer m;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (m = 0; m < L_MAX; m = m + 1) begin
        stage_fill[VAL_W*l+36*m+:36] = limb_mask_reg[m] ? lane_value[VAL_W*l+36*m+:36] :
            {36{lane_neg[l]}};
      end
    end
  end

  wire pk_fire = pk_valid && pk_ready;

  always @(posedge clk) begin
    if (stage_load) begin
      stage_reg     <= stage_fill;
      stage_neg_reg <= lane_neg;
    end else if (pk_fire) begin
      stage_reg     <= {{VAL_W{1'b0}}, stage_reg[LANES*VAL_W-1:VAL_W]};
      stage_neg_reg <= {1'b0, stage_neg_reg[LANES-1:1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || rc_start) begin
      stage_cnt_reg  <= 5'd0;
      stage_last_reg <= 1'b0;
      rc_done_reg    <= 1'b0;
    end else begin
      if (stage_load) begin
        stage_cnt_reg  <= 5'd16;
        stage_last_reg <= out_last_reg;
      end else if (pk_fire) begin
        stage_cnt_reg <= stage_cnt_reg - 5'd1;
      end
      rc_done_reg <= pk_fire && (stage_cnt_reg == 5'd1) && stage_last_reg;
    end
  end

  assign dig_rd_en        = rd_operand || rd_carry;
  assign dig_rd_half      = tile_reg[0];
  assign dig_rd_row       = rd_operand ? lvl_reg - LVL_ONE : q_index;
  assign dig_rd_group     = grp_reg;
  assign dig_release      = release_reg;
  assign dig_release_half = release_half_reg;
  assign pk_valid         = (stage_cnt_reg != 5'd0);
  assign pk_value         = stage_reg[VAL_W-1:0];
  assign pk_neg           = stage_neg_reg[0];
  assign rc_done          = rc_done_reg;

endmodule
