`include "frs_defs.vh"

module frs_garner #(
    parameter L_MAX = 24
) (
    input                                     clk,
    input                                     rst_n,
    input                                     flush,
    input                                     rc_start,
    input  [                  `FRS_LVL_W-1:0] rc_lvl,
    input  [                             8:0] rc_tiles,
    input  [                    L_MAX*36-1:0] job_q,
    input  [                    L_MAX*36-1:0] job_qinv,
    input  [              L_MAX*`FRS_K_W-1:0] job_k,
    input                                     tw_valid,
    input                                     tw_half,
    input  [                  `FRS_LVL_W-1:0] tw_row,
    // beats are four words, so the two low column bits are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                             7:0] tw_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [                        4*36-1:0] tw_data,
    input                                     tw_row_done,
    output                                    tb_release,
    output                                    tb_release_half,
    output                                    gc_rd_en,
    output [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] gc_rd_addr,
    // inverses sit in bits 35:0 of the constant word
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                `FRS_CONST_W-1:0] gc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                     dig_rd_en,
    input                                     dig_rd_half,
    // rows are below L_MAX, so only the low ROW_AW bits address the banks
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                  `FRS_LVL_W-1:0] dig_rd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [                             3:0] dig_rd_group,
    output [                       16*36-1:0] dig_rd_data,
    output [                             1:0] dig_full,
    input                                     dig_release,
    input                                     dig_release_half
);

  localparam LVL_W = `FRS_LVL_W;
  localparam K_W = `FRS_K_W;
  localparam LANES = `FRS_LANES;
  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam TILE_AW = $clog2(2 * L_MAX * `FRS_GROUPS);
  localparam DIG_AW = $clog2(L_MAX * `FRS_GROUPS);
  localparam ROW_AW = DIG_AW - 4;
  localparam integer HALF_WORDS = L_MAX * `FRS_GROUPS;
  localparam [TILE_AW-1:0] HALF_OFFSET = HALF_WORDS[TILE_AW-1:0];
  localparam integer INV_BASE_INT = `FRS_CR_INV_BASE(L_MAX);
  localparam [CA_W-1:0] INV_BASE = INV_BASE_INT[CA_W-1:0];
  localparam RES_DELAY = `FRS_MONT_LAT + `FRS_GARNER_MQ_SPLIT;
  // A result is written RES_DELAY + 3 cycles after the issue of its step and
  // can be read from the next cycle on. A step that reads it is issued at
  // least G_DIST cycles after it, which leaves G_SPARE cycles to spare.
  localparam integer G_DEPTH = RES_DELAY + 4;
  localparam integer G_SPARE = 2;
  localparam integer G_DIST = G_DEPTH + G_SPARE;
  localparam [4:0] DIST_SAT = 5'd31;
  localparam [4:0] G_DIST_5 = G_DIST[4:0];
  localparam INFO_W = 1 + LVL_W + 4 + 1 + 1;
  localparam [LVL_W-1:0] LVL_ONE = 1;
  localparam [LVL_W-1:0] LVL_ZERO = 0;

  // job
  reg [LVL_W-1:0] lvl_reg;
  reg [8:0] tiles_reg;
  reg [8:0] tile_cnt_reg;

  // row arrivals and digit halves
  reg [2*L_MAX-1:0] row_valid_reg;
  reg [2*L_MAX-1:0] row_valid_next;
  reg [1:0] dig_full_reg;
  reg [1:0] dig_full_next;

  // step being issued
  reg issuing_reg;
  reg [3:0] grp_reg;
  reg copy_reg;
  reg final_reg;
  reg [LVL_W-1:0] row_reg;
  reg [LVL_W-1:0] src_reg;
  reg half_reg;
  reg tb_last_reg;
  reg dig_last_reg;
  reg [K_W-1:0] k_reg;
  reg [35:0] q_reg;
  reg [35:0] qinv_reg;
  reg [35:0] inv_reg;

  // step to issue next
  reg nxt_copy_reg;
  reg [LVL_W-1:0] nxt_row_reg;
  reg [LVL_W-1:0] nxt_src_reg;

  // issue order: rows a and a + 1 of a pair alternate, and the last step of
  // the previous pair follows the first step of row a
  reg [LVL_W-1:0] pair_a_reg;
  reg tail_pend_reg;

  // cycles since the last issue, saturating
  reg [4:0] dist_cnt_reg;

  // inverse prefetch
  reg gc_rd_en_reg;
  reg [CA_W-1:0] gc_rd_addr_reg;
  reg [1:0] inv_pend_reg;
  reg inv_valid_reg;
  reg [35:0] inv_next_reg;

  // operand stage
  reg s1_valid_reg;
  reg s1_copy_reg;
  reg s1_from_tile_reg;
  reg s1_tb_last_reg;
  reg [K_W-1:0] s1_k_reg;
  reg [INFO_W-1:0] s1_info_reg;
  reg [35:0] s1_q_reg;
  reg [35:0] s1_qinv_reg;
  reg [35:0] s1_inv_reg;

  // add stage
  reg sum_valid_reg;
  reg sum_copy_reg;
  reg [INFO_W-1:0] sum_info_reg;
  reg [35:0] sum_q_reg;
  reg [35:0] sum_qinv_reg;
  reg [35:0] sum_inv_reg;

  // multiplier input stage
  reg s2_mul_reg;
  reg s2_copy_reg;
  reg [INFO_W-1:0] s2_info_reg;
  reg [35:0] s2_q_reg;
  reg [35:0] s2_qinv_reg;
  reg [35:0] s2_inv_reg;

  // operations in the multipliers
  reg [RES_DELAY-1:0] res_valid_pipe_reg;
  reg [RES_DELAY*INFO_W-1:0] res_info_pipe_reg;

  // next step selection
  wire [L_MAX-1:0] rows_half0 = row_valid_reg[L_MAX-1:0];
  wire [L_MAX-1:0] rows_half1 = row_valid_reg[2*L_MAX-1:L_MAX];
  wire new_half = tile_cnt_reg[0];
  wire row0_new = new_half ? rows_half1[0] : rows_half0[0];
  wire row1_new = new_half ? rows_half1[1] : rows_half0[1];
  wire [L_MAX-1:0] rows_cur = half_reg ? rows_half1 : rows_half0;
  wire [31:0] rows_cur_wide = {{(32 - L_MAX) {1'b0}}, rows_cur};
  wire [LVL_W-1:0] last_row = lvl_reg - LVL_ONE;

  wire tile_ready = (tile_cnt_reg != tiles_reg) && !dig_full_reg[new_half] && row0_new &&
      ((lvl_reg == LVL_ONE) || row1_new);
  wire step_ready = nxt_copy_reg ? tile_ready :
      (inv_valid_reg && ((nxt_src_reg != LVL_ZERO) || rows_cur_wide[nxt_row_reg]));
  wire slot_last = (grp_reg == 4'hf);

  // a step that reads the result of the step issued last waits for the distance
  wire nxt_dep = !nxt_copy_reg && !copy_reg &&
      ((nxt_row_reg == row_reg) || (final_reg && (nxt_src_reg == row_reg)));
  wire dist_ok = !nxt_dep || (dist_cnt_reg >= G_DIST_5);
  wire step_start = (!issuing_reg || slot_last) && step_ready && dist_ok;

  wire nxt_final = !nxt_copy_reg && (nxt_src_reg == nxt_row_reg - LVL_ONE);
  wire nxt_tile_end = nxt_copy_reg ? (lvl_reg == LVL_ONE) : (nxt_final && (nxt_row_reg == last_row));
  wire nxt_tb_last = nxt_copy_reg ? (lvl_reg == LVL_ONE) :
      ((nxt_src_reg == LVL_ZERO) && (nxt_row_reg == last_row));

  // first pair: rows 1 and 2 when L is odd, rows 0 and 1 (the copy and row 1)
  // when L is even; a pair of row 0 has no steps before its last one
  wire lvl_even = !lvl_reg[0];
  wire lvl_two = (lvl_reg == 5'd2);
  wire [LVL_W-1:0] first_a = lvl_even ? (lvl_two ? LVL_ZERO : 5'd2) : LVL_ONE;
  wire [LVL_W-1:0] first_row = first_a + {4'd0, lvl_two};
  wire [LVL_W-1:0] pair_b = pair_a_reg + LVL_ONE;
  wire nxt_is_a = (nxt_row_reg == pair_a_reg);
  wire nxt_is_tail = (nxt_row_reg == pair_a_reg - LVL_ONE);
  wire nxt_body_end = (nxt_src_reg + LVL_ONE == pair_a_reg);

  // the step after the next one, within the tile
  reg  [LVL_W-1:0] nn_row;
  reg  [LVL_W-1:0] nn_src;
  reg  [LVL_W-1:0] nn_a;
  reg              nn_tail_pend;

  always @(*) begin
    nn_row       = nxt_row_reg;
    nn_src       = nxt_src_reg;
    nn_a         = pair_a_reg;
    nn_tail_pend = tail_pend_reg;
    if (nxt_copy_reg) begin
      nn_row       = first_row;
      nn_src       = LVL_ZERO;
      nn_a         = first_a;
      nn_tail_pend = lvl_even && !lvl_two;
    end else if (nxt_is_a) begin
      if (tail_pend_reg && (nxt_src_reg == LVL_ZERO)) begin
        nn_row       = pair_a_reg - LVL_ONE;
        nn_src       = pair_a_reg - 5'd2;
        nn_tail_pend = 1'b0;
      end else begin
        nn_row = pair_b;
      end
    end else if (nxt_is_tail) begin
      nn_row = pair_b;
      nn_src = LVL_ZERO;
    end else if (!nxt_body_end) begin
      nn_row = pair_a_reg;
      nn_src = nxt_src_reg + LVL_ONE;
    end else if (pair_b == last_row) begin
      nn_src = pair_a_reg;
    end else begin
      nn_row       = pair_b + LVL_ONE;
      nn_src       = LVL_ZERO;
      nn_a         = pair_b + LVL_ONE;
      nn_tail_pend = 1'b1;
    end
  end

  // inverse of step (i, j) at INV_BASE + i (i - 1) / 2 + j
  function [CA_W-1:0] inv_addr;
    input [LVL_W-1:0] row;
    input [LVL_W-1:0] src;
    // the sum stays below the depth, so bits above CA_W are zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*LVL_W-1:0] tri_num;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      tri_num = ({{LVL_W{1'b0}}, row} * {{LVL_W{1'b0}}, row - LVL_ONE}) >> 1;
      inv_addr = INV_BASE + tri_num[CA_W-1:0] + {{(CA_W - LVL_W) {1'b0}}, src};
    end
  endfunction

  wire prefetch = step_start && !nxt_copy_reg && !(nxt_tile_end && (tile_cnt_reg == tiles_reg));
  wire [CA_W-1:0] first_addr = inv_addr(first_row, LVL_ZERO);
  wire [CA_W-1:0] prefetch_addr = nxt_tile_end ? first_addr : inv_addr(nn_row, nn_src);

  // issue control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lvl_reg        <= LVL_ONE;
      tiles_reg      <= 9'd0;
      tile_cnt_reg   <= 9'd0;
      issuing_reg    <= 1'b0;
      grp_reg        <= 4'd0;
      copy_reg       <= 1'b0;
      final_reg      <= 1'b0;
      row_reg        <= LVL_ZERO;
      src_reg        <= LVL_ZERO;
      half_reg       <= 1'b0;
      tb_last_reg    <= 1'b0;
      dig_last_reg   <= 1'b0;
      nxt_copy_reg   <= 1'b1;
      nxt_row_reg    <= LVL_ZERO;
      nxt_src_reg    <= LVL_ZERO;
      pair_a_reg     <= LVL_ZERO;
      tail_pend_reg  <= 1'b0;
      dist_cnt_reg   <= DIST_SAT;
      gc_rd_en_reg   <= 1'b0;
      gc_rd_addr_reg <= INV_BASE;
      inv_pend_reg   <= 2'b00;
      inv_valid_reg  <= 1'b0;
    end else if (rc_start) begin
      lvl_reg        <= rc_lvl;
      tiles_reg      <= rc_tiles;
      tile_cnt_reg   <= 9'd0;
      issuing_reg    <= 1'b0;
      nxt_copy_reg   <= 1'b1;
      nxt_row_reg    <= LVL_ZERO;
      nxt_src_reg    <= LVL_ZERO;
      pair_a_reg     <= LVL_ZERO;
      tail_pend_reg  <= 1'b0;
      dist_cnt_reg   <= DIST_SAT;
      gc_rd_en_reg   <= (rc_lvl != LVL_ONE);
      gc_rd_addr_reg <= INV_BASE + {{(CA_W - 1) {1'b0}}, !rc_lvl[0] && (rc_lvl != 5'd2)};
      inv_pend_reg   <= 2'b00;
      inv_valid_reg  <= 1'b0;
    end else begin
      if (step_start) begin
        issuing_reg  <= 1'b1;
        grp_reg      <= 4'd0;
        copy_reg     <= nxt_copy_reg;
        final_reg    <= nxt_final;
        row_reg      <= nxt_row_reg;
        src_reg      <= nxt_src_reg;
        tb_last_reg  <= nxt_tb_last;
        dig_last_reg <= nxt_tile_end;
        if (nxt_copy_reg) begin
          half_reg     <= new_half;
          tile_cnt_reg <= tile_cnt_reg + 9'd1;
        end
        if (nxt_tile_end) begin
          nxt_copy_reg <= 1'b1;
          nxt_row_reg  <= LVL_ZERO;
          nxt_src_reg  <= LVL_ZERO;
        end else begin
          nxt_copy_reg  <= 1'b0;
          nxt_row_reg   <= nn_row;
          nxt_src_reg   <= nn_src;
          pair_a_reg    <= nn_a;
          tail_pend_reg <= nn_tail_pend;
        end
      end else if (slot_last) begin
        issuing_reg <= 1'b0;
      end else if (issuing_reg) begin
        grp_reg <= grp_reg + 4'd1;
      end

      if (step_start) begin
        dist_cnt_reg <= 5'd1;
      end else if (dist_cnt_reg != DIST_SAT) begin
        dist_cnt_reg <= dist_cnt_reg + 5'd1;
      end

      gc_rd_en_reg <= prefetch;
      if (prefetch) begin
        gc_rd_addr_reg <= prefetch_addr;
      end
      inv_pend_reg <= {inv_pend_reg[0], gc_rd_en_reg};
      if (inv_pend_reg[1]) begin
        inv_valid_reg <= 1'b1;
      end else if (step_start && !nxt_copy_reg) begin
        inv_valid_reg <= 1'b0;
      end
    end
  end

  // step constants, from buses padded to 32 limbs so that no row index passes their end
  wire [32*K_W-1:0] job_k_wide = {{((32 - L_MAX) * K_W) {1'b0}}, job_k};
  wire [ 32*36-1:0] job_q_wide = {{((32 - L_MAX) * 36) {1'b0}}, job_q};
  wire [ 32*36-1:0] job_qinv_wide = {{((32 - L_MAX) * 36) {1'b0}}, job_qinv};

  always @(posedge clk) begin
    if (step_start) begin
      k_reg    <= nxt_copy_reg ? {K_W{1'b0}} : job_k_wide[K_W*nxt_row_reg+:K_W];
      q_reg    <= job_q_wide[36*nxt_row_reg+:36];
      qinv_reg <= job_qinv_wide[36*nxt_row_reg+:36];
      if (!nxt_copy_reg) begin
        inv_reg <= inv_next_reg;
      end
    end
    if (inv_pend_reg[1]) begin
      inv_next_reg <= gc_rd_data[35:0];
    end
  end

  // slot pipeline, shared by the lanes
  wire [INFO_W-1:0] slot_info = {final_reg, row_reg, grp_reg, half_reg, dig_last_reg && slot_last};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg       <= 1'b0;
      sum_valid_reg      <= 1'b0;
      s2_mul_reg         <= 1'b0;
      s2_copy_reg        <= 1'b0;
      res_valid_pipe_reg <= {RES_DELAY{1'b0}};
    end else begin
      s1_valid_reg       <= issuing_reg;
      sum_valid_reg      <= s1_valid_reg;
      s2_mul_reg         <= sum_valid_reg && !sum_copy_reg;
      s2_copy_reg        <= sum_valid_reg && sum_copy_reg;
      res_valid_pipe_reg <= {res_valid_pipe_reg[RES_DELAY-2:0], s2_mul_reg};
    end
  end

  always @(posedge clk) begin
    s1_copy_reg       <= copy_reg;
    s1_from_tile_reg  <= copy_reg || (src_reg == LVL_ZERO);
    s1_tb_last_reg    <= tb_last_reg && slot_last;
    s1_k_reg          <= k_reg;
    s1_info_reg       <= slot_info;
    s1_q_reg          <= q_reg;
    s1_qinv_reg       <= qinv_reg;
    s1_inv_reg        <= inv_reg;
    sum_copy_reg      <= s1_copy_reg;
    sum_info_reg      <= s1_info_reg;
    sum_q_reg         <= s1_q_reg;
    sum_qinv_reg      <= s1_qinv_reg;
    sum_inv_reg       <= s1_inv_reg;
    s2_info_reg       <= sum_info_reg;
    s2_q_reg          <= sum_q_reg;
    s2_qinv_reg       <= sum_qinv_reg;
    s2_inv_reg        <= sum_inv_reg;
    res_info_pipe_reg <= {res_info_pipe_reg[(RES_DELAY-1)*INFO_W-1:0], s2_info_reg};
  end

  wire              s2_dig_last = s2_info_reg[0];
  wire              s2_half = s2_info_reg[1];
  wire [       3:0] s2_grp = s2_info_reg[5:2];

  // result stage
  wire [INFO_W-1:0] res_info = res_info_pipe_reg[RES_DELAY*INFO_W-1-:INFO_W];
  wire              res_valid = res_valid_pipe_reg[RES_DELAY-1];
  wire              res_final = res_info[INFO_W-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ LVL_W-1:0] res_row = res_info[INFO_W-2-:LVL_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       3:0] res_grp = res_info[5:2];
  wire              res_half = res_info[1];
  wire              res_dig_last = res_info[0];
  wire              temp_wr_en = res_valid && !res_final;
  wire              res_wr_en = res_valid && res_final;
  wire [DIG_AW-1:0] res_wr_addr = {res_row[ROW_AW-1:0], res_grp};

  // row arrivals, cleared when garner hands the half back
  wire [ L_MAX-1:0] tw_row_mask = {{(L_MAX - 1) {1'b0}}, 1'b1} << tw_row;

  always @(*) begin
    row_valid_next = row_valid_reg;
    if (tb_release) begin
      if (tb_release_half) begin
        row_valid_next[2*L_MAX-1:L_MAX] = {L_MAX{1'b0}};
      end else begin
        row_valid_next[L_MAX-1:0] = {L_MAX{1'b0}};
      end
    end
    if (tw_valid && tw_row_done) begin
      if (tw_half) begin
        row_valid_next[2*L_MAX-1:L_MAX] = row_valid_next[2*L_MAX-1:L_MAX] | tw_row_mask;
      end else begin
        row_valid_next[L_MAX-1:0] = row_valid_next[L_MAX-1:0] | tw_row_mask;
      end
    end
  end

  // digit halves
  wire copy_done = s2_copy_reg && s2_dig_last;
  wire res_done = res_wr_en && res_dig_last;

  always @(*) begin
    dig_full_next = dig_full_reg;
    if (dig_release) begin
      dig_full_next[dig_release_half] = 1'b0;
    end
    if (copy_done) begin
      dig_full_next[s2_half] = 1'b1;
    end
    if (res_done) begin
      dig_full_next[res_half] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || rc_start) begin
      row_valid_reg <= {2 * L_MAX{1'b0}};
      dig_full_reg  <= 2'b00;
    end else begin
      row_valid_reg <= row_valid_next;
      dig_full_reg  <= dig_full_next;
    end
  end

  // buffer addresses
  wire [DIG_AW-1:0] slot_row_group = {row_reg[ROW_AW-1:0], grp_reg};
  wire [DIG_AW-1:0] slot_src_group = {src_reg[ROW_AW-1:0], grp_reg};
  wire [TILE_AW-1:0] tile_rd_addr = {{(TILE_AW - DIG_AW) {1'b0}}, slot_row_group} +
      (half_reg ? HALF_OFFSET : {TILE_AW{1'b0}});
  wire [DIG_AW-1:0] tw_row_group = {tw_row[ROW_AW-1:0], tw_col[7:4]};
  wire [TILE_AW-1:0] tile_wr_addr = {{(TILE_AW - DIG_AW) {1'b0}}, tw_row_group} +
      (tw_half ? HALF_OFFSET : {TILE_AW{1'b0}});
  wire [DIG_AW-1:0] rc_rd_addr = {dig_rd_row[ROW_AW-1:0], dig_rd_group};
  wire [DIG_AW-1:0] copy_wr_addr = {{ROW_AW{1'b0}}, s2_grp};

  wire [LANES*36-1:0] lane_copy_data;
  wire [LANES*36-1:0] lane_res_data;
  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lane_res_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // tile buffer, one word of four lanes per beat slot
  wire tile_rd_en = issuing_reg && (copy_reg || (src_reg == LVL_ZERO));
  wire [LANES*36-1:0] tile_rd_data;

  genvar slot;
  generate
    for (slot = 0; slot < LANES / 4; slot = slot + 1) begin : g_tile
      localparam integer BEAT_SLOT_INT = slot;
      localparam [1:0] BEAT_SLOT = BEAT_SLOT_INT[1:0];

      frs_ram_1r1w #(
          .WIDTH (4 * 36),
          .DEPTH (2 * HALF_WORDS),
          .ADDR_W(TILE_AW)
      ) u_tile (
          .clk    (clk),
          .wr_en  (tw_valid && (tw_col[3:2] == BEAT_SLOT)),
          .wr_addr(tile_wr_addr),
          .wr_data(tw_data),
          .rd_en  (tile_rd_en),
          .rd_addr(tile_rd_addr),
          .rd_data(tile_rd_data[4*36*slot+:4*36])
      );
    end
  endgenerate

  // digit buffer, one word of all lanes per group and one ram per half, so that
  // recon and garner read in parallel
  wire own_rd_en = issuing_reg && !copy_reg;
  wire [2*LANES*36-1:0] dig_word;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_dig
      wire copy_hit = s2_copy_reg && (s2_half == h);
      wire res_hit = res_wr_en && (res_half == h);
      wire rc_hit = dig_rd_en && (dig_rd_half == h);
      wire own_hit = own_rd_en && (half_reg == h);

      frs_ram_1r1w #(
          .WIDTH (LANES * 36),
          .DEPTH (HALF_WORDS),
          .ADDR_W(DIG_AW)
      ) u_dig (
          .clk    (clk),
          .wr_en  (copy_hit || res_hit),
          .wr_addr(copy_hit ? copy_wr_addr : res_wr_addr),
          .wr_data(copy_hit ? lane_copy_data : lane_res_data),
          .rd_en  (rc_hit || own_hit),
          .rd_addr(rc_hit ? rc_rd_addr : slot_src_group),
          .rd_data(dig_word[LANES*36*h+:LANES*36])
      );
    end
  endgenerate

  // running values, one word of all lanes
  wire [LANES*36-1:0] temp_rd_data;

  // a word for each group and row parity, because two rows are in flight
  frs_ram_1r1w #(
      .WIDTH (LANES * 36),
      .DEPTH (2 * `FRS_GROUPS),
      .ADDR_W(5)
  ) u_temp (
      .clk    (clk),
      .wr_en  (temp_wr_en),
      .wr_addr({res_row[0], res_grp}),
      .wr_data(lane_res_data),
      .rd_en  (own_rd_en && (src_reg != LVL_ZERO)),
      .rd_addr({row_reg[0], grp_reg}),
      .rd_data(temp_rd_data)
  );

  // Each lane keeps its own registers of these operands, because one joined
  // register would drive the multipliers of all 16 lanes.
  (* keep *)wire [35:0] lane_mul_b = s2_inv_reg;
  (* keep *)wire [35:0] lane_mul_q = s2_q_reg;
  (* keep *)wire [35:0] lane_mul_qinv = s2_qinv_reg;

  // lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      frs_garner_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .tile_rd_data (tile_rd_data[36*lane+:36]),
          .dig_rd_en    (own_rd_en),
          .dig_rd_half  (half_reg),
          .dig_rd_data  ({dig_word[LANES*36+36*lane+:36], dig_word[36*lane+:36]}),
          .temp_rd_data (temp_rd_data[36*lane+:36]),
          .add_en       (s1_valid_reg),
          .add_from_tile(s1_from_tile_reg),
          .add_sub_digit(!s1_copy_reg),
          .add_k        (s1_k_reg),
          .mul_valid    (s2_mul_reg),
          .mul_b        (lane_mul_b),
          .mul_q        (lane_mul_q),
          .mul_qinv     (lane_mul_qinv),
          .rc_rd_en     (dig_rd_en),
          .rc_rd_half   (dig_rd_half),
          .rc_rd_data   (dig_rd_data[36*lane+:36]),
          .copy_data    (lane_copy_data[36*lane+:36]),
          .res_valid    (lane_res_valid[lane]),
          .res_data     (lane_res_data[36*lane+:36])
      );
    end
  endgenerate

  assign tb_release      = s1_valid_reg && s1_tb_last_reg;
  assign tb_release_half = s1_info_reg[1];
  assign gc_rd_en        = gc_rd_en_reg;
  assign gc_rd_addr      = gc_rd_addr_reg;
  assign dig_full        = dig_full_reg;

endmodule
