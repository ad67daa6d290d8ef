`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_bconv #(
    parameter LOG_N_MAX = 16,
    parameter K_MAX     = 8
) (
    input                       clk,
    input                       rst_n,
    input                       job_start,
    input                       stop,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input                       cmd_valid,
    output                      cmd_ready,
    input  [  `FRS_KS_BC_W-1:0] cmd,
    output [ `FRS_KS_LID_W-1:0] lt_lid_s,
    input  [  `FRS_KS_LR_W-1:0] lt_rec_s,
    output [ `FRS_KS_LID_W-1:0] lt_lid_t,
    input  [  `FRS_KS_LR_W-1:0] lt_rec_t,
    output                      mat_rd_en,
    output [ `FRS_KS_MAT_W-1:0] mat_rd_addr,
    input  [ `FRS_KS_RES_W-1:0] mat_rd_data,
    output                      bc_rd_valid,
    input                       bc_rd_ready,
    output [  `FRS_KS_RC_W-1:0] bc_rd_cmd,
    input                       bc_rdata_valid,
    output                      bc_rdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] bc_rdata,
    output                      bc_wr_valid,
    input                       bc_wr_ready,
    output [  `FRS_KS_WC_W-1:0] bc_wr_cmd,
    output                      bc_wdata_valid,
    input                       bc_wdata_ready,
    output [`FRS_KS_AXI_DW-1:0] bc_wdata,
    output                      conv_busy,
    output                      bconv_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam LANES = `FRS_KS_BEAT_WORDS;
  localparam AW = `FRS_KS_AXI_AW;
  localparam TILE_W = LOG_N_MAX - 8;
  localparam WORD_W = 6;
  localparam TILE_AW = WORD_W + 1;
  localparam [WORD_W-1:0] WORD_LAST = {WORD_W{1'b1}};
  localparam RADIX_W = 40;
  localparam SUM_W = 2 * RES_W + 3;
  localparam MUL_LAT = `FRS_MUL36_LAT;

  // latencies from the tile read: RAM and operand registers, products and
  // sum tree, reduction with both of its products split over one more stage
  localparam FEED_LAT = 2;
  localparam LANE_LAT = MUL_LAT + 4;
  localparam RED_LAT = 2 * (MUL_LAT + 1) + 6;
  localparam SEL_LEN = FEED_LAT + LANE_LAT;
  localparam PIPE_LAT = SEL_LEN + RED_LAT;

  // the output queue stays at or under 4,096 bits of flops and covers the
  // pipeline at one beat a cycle
  localparam OUT_DEPTH = 28;
  localparam OUT_CNT_W = 5;
  localparam [OUT_CNT_W-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam WR_DEPTH = 4;
  localparam WR_CNT_W = 3;

  wire              clear = stop || job_start;
  wire              queue_rst_n = rst_n && !clear;

  // job sizes
  reg  [    AW-1:0] limb_bytes_reg;
  reg  [TILE_W-1:0] tile_last_reg;

  wire [    AW-1:0] limb_bytes = {{(AW - 1) {1'b0}}, 1'b1} << (job_log_n + 5'd3);
  // N/256 - 1, all ones in the bits below log N - 8
  wire [TILE_W-1:0] tile_top = ~({TILE_W{1'b1}} << (job_log_n - 5'd8));

  always @(posedge clk) begin
    if (!rst_n) begin
      limb_bytes_reg <= {AW{1'b0}};
      tile_last_reg  <= {TILE_W{1'b0}};
    end else begin
      limb_bytes_reg <= limb_bytes;
      tile_last_reg  <= tile_top;
    end
  end

  // commands go to the tile loads and to the target plan together
  wire fetch_free;
  wire plan_free;

  assign cmd_ready = fetch_free && plan_free && !clear;

  wire               cmd_take = cmd_valid && cmd_ready;

  // tile loads
  wire [        1:0] tile_full;
  wire               tile_release;
  wire [  K_MAX-1:0] tile_wr_en;
  wire [TILE_AW-1:0] tile_wr_addr;
  wire [ QUAD_W-1:0] tile_wr_data;
  wire               fetch_idle;
  reg                cur_half_reg;

  frs_ks_bconv_fetch #(
      .LOG_N_MAX(LOG_N_MAX),
      .K_MAX    (K_MAX)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .limb_bytes       (limb_bytes_reg),
      .tile_last        (tile_last_reg),
      .cmd_take         (cmd_take),
      .cmd              (cmd),
      .cmd_free         (fetch_free),
      .lt_lid_s         (lt_lid_s),
      .lt_rec_s         (lt_rec_s),
      .rd_valid         (bc_rd_valid),
      .rd_ready         (bc_rd_ready),
      .rd_cmd           (bc_rd_cmd),
      .rdata_valid      (bc_rdata_valid),
      .rdata_ready      (bc_rdata_ready),
      .rdata            (bc_rdata),
      .tile_release     (tile_release),
      .tile_release_half(cur_half_reg),
      .tile_full        (tile_full),
      .tile_wr_en       (tile_wr_en),
      .tile_wr_addr     (tile_wr_addr),
      .tile_wr_data     (tile_wr_data),
      .fetch_idle       (fetch_idle)
  );

  // target plan
  wire                    rec_valid;
  wire                    rec_take;
  wire [ K_MAX*RES_W-1:0] rec_m;
  wire [       K_MAX-1:0] rec_rows;
  wire [       RES_W-1:0] rec_q;
  wire [     RADIX_W-1:0] rec_qinv;
  wire                    rec_half;
  wire                    rec_tile_last;
  wire [`FRS_KS_WC_W-1:0] rec_wr_cmd;
  wire                    plan_idle;

  frs_ks_bconv_plan #(
      .LOG_N_MAX(LOG_N_MAX),
      .K_MAX    (K_MAX),
      .RADIX_W  (RADIX_W)
  ) u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .limb_bytes   (limb_bytes_reg),
      .tile_last    (tile_last_reg),
      .cmd_take     (cmd_take),
      .cmd          (cmd),
      .cmd_free     (plan_free),
      .lt_lid_t     (lt_lid_t),
      .lt_rec_t     (lt_rec_t),
      .mat_rd_en    (mat_rd_en),
      .mat_rd_addr  (mat_rd_addr),
      .mat_rd_data  (mat_rd_data),
      .rec_valid    (rec_valid),
      .rec_take     (rec_take),
      .rec_m        (rec_m),
      .rec_rows     (rec_rows),
      .rec_q        (rec_q),
      .rec_qinv     (rec_qinv),
      .rec_half     (rec_half),
      .rec_tile_last(rec_tile_last),
      .rec_wr_cmd   (rec_wr_cmd),
      .plan_idle    (plan_idle)
  );

  // output beats, 64 a target and tile, issued while the output queue has
  // room for every beat in flight
  reg cur_active_reg;
  reg [WORD_W-1:0] cur_word_reg;
  reg cur_tile_last_reg;
  reg par_reg;
  reg [OUT_CNT_W-1:0] occ_reg;

  wire wr_full;
  wire wr_empty;
  wire out_pop;

  wire issue = cur_active_reg && tile_full[cur_half_reg] && (occ_reg < OUT_LIMIT) && !clear;
  wire last_beat = issue && (cur_word_reg == WORD_LAST);
  wire swap = rec_valid && (!cur_active_reg || last_beat) && !wr_full && !clear;

  assign rec_take = swap;
  assign tile_release = last_beat && cur_tile_last_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_active_reg    <= 1'b0;
      cur_word_reg      <= {WORD_W{1'b0}};
      cur_half_reg      <= 1'b0;
      cur_tile_last_reg <= 1'b0;
      par_reg           <= 1'b0;
    end else begin
      if (issue) begin
        cur_word_reg <= cur_word_reg + 1'b1;
      end
      if (swap) begin
        cur_active_reg    <= 1'b1;
        cur_half_reg      <= rec_half;
        cur_tile_last_reg <= rec_tile_last;
        par_reg           <= !par_reg;
      end else if (last_beat) begin
        cur_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      occ_reg <= {OUT_CNT_W{1'b0}};
    end else if (issue && !out_pop) begin
      occ_reg <= occ_reg + 1'b1;
    end else if (out_pop && !issue) begin
      occ_reg <= occ_reg - 1'b1;
    end
  end

  // constants of the two targets in flight, picked by parity
  // a bank is written one cycle after the swap, to keep its wide enable off
  // the issue path; its old target has left the pipeline by then, because
  // every target issues 64 beats and PIPE_LAT is below that
  reg                   load_reg;
  reg [K_MAX*RES_W-1:0] m_bank0_reg;
  reg [K_MAX*RES_W-1:0] m_bank1_reg;
  reg [      K_MAX-1:0] rows_bank0_reg;
  reg [      K_MAX-1:0] rows_bank1_reg;
  reg [    2*RES_W-1:0] q_bank_reg;
  reg [  2*RADIX_W-1:0] qinv_bank_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= swap;
    end
  end

  always @(posedge clk) begin
    if (load_reg) begin
      if (par_reg) begin
        m_bank1_reg                     <= rec_m;
        rows_bank1_reg                  <= rec_rows;
        q_bank_reg[RES_W+:RES_W]        <= rec_q;
        qinv_bank_reg[RADIX_W+:RADIX_W] <= rec_qinv;
      end else begin
        m_bank0_reg               <= rec_m;
        rows_bank0_reg            <= rec_rows;
        q_bank_reg[0+:RES_W]      <= rec_q;
        qinv_bank_reg[0+:RADIX_W] <= rec_qinv;
      end
    end
  end

  // valid and parity of the beats in flight
  reg [PIPE_LAT-1:0] valid_line_reg;
  reg [ SEL_LEN-1:0] sel_line_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_line_reg <= {PIPE_LAT{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[PIPE_LAT-2:0], issue};
    end
  end

  always @(posedge clk) begin
    sel_line_reg <= {sel_line_reg[SEL_LEN-2:0], par_reg};
  end

  // tile buffer, one RAM a source row, each half 64 quads
  wire [QUAD_W-1:0] tile_rd_data[0:K_MAX-1];
  wire [TILE_AW-1:0] tile_rd_addr = {cur_half_reg, cur_word_reg};

  genvar row;
  generate
    for (row = 0; row < K_MAX; row = row + 1) begin : g_row
      frs_ram_1r1w #(
          .WIDTH (QUAD_W),
          .DEPTH (2 << WORD_W),
          .ADDR_W(TILE_AW)
      ) u_tile (
          .clk    (clk),
          .wr_en  (tile_wr_en[row]),
          .wr_addr(tile_wr_addr),
          .wr_data(tile_wr_data),
          .rd_en  (issue),
          .rd_addr(tile_rd_addr),
          .rd_data(tile_rd_data[row])
      );
    end
  endgenerate

  // operands: source words and matrix entries of the beat's target; rows
  // above S read as zero, because the RAM of an unused row may hold anything
  reg [QUAD_W-1:0] x_reg[0:K_MAX-1];
  reg [K_MAX*RES_W-1:0] m_reg;

  wire [K_MAX-1:0] rows = sel_line_reg[0] ? rows_bank1_reg : rows_bank0_reg;

  integer source;

  always @(posedge clk) begin
    for (source = 0; source < K_MAX; source = source + 1) begin
      x_reg[source] <= rows[source] ? tile_rd_data[source] : {QUAD_W{1'b0}};
    end
    m_reg <= sel_line_reg[0] ? m_bank1_reg : m_bank0_reg;
  end

  // four output lanes
  wire [LANES*RES_W-1:0] out_quad;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [  K_MAX*RES_W-1:0] lane_x;
      wire [      RADIX_W-1:0] lane_low;
      wire [SUM_W-RADIX_W-1:0] lane_high_a;
      wire [SUM_W-RADIX_W-1:0] lane_high_b;
      wire                     lane_carry;

      for (row = 0; row < K_MAX; row = row + 1) begin : g_source
        assign lane_x[RES_W*row+:RES_W] = x_reg[row][RES_W*lane+:RES_W];
      end

      frs_ks_bconv_lane #(
          .K_MAX  (K_MAX),
          .RADIX_W(RADIX_W)
      ) u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (valid_line_reg[FEED_LAT-1]),
          .in_x      (lane_x),
          .in_m      (m_reg),
          .out_low   (lane_low),
          .out_high_a(lane_high_a),
          .out_high_b(lane_high_b),
          .out_carry (lane_carry)
      );

      frs_ks_bconv_reduce #(
          .RADIX_W(RADIX_W)
      ) u_reduce (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_line_reg[SEL_LEN-1]),
          .in_low   (lane_low),
          .in_high_a(lane_high_a),
          .in_high_b(lane_high_b),
          .in_carry (lane_carry),
          .in_sel   (sel_line_reg[SEL_LEN-1]),
          .bank_q   (q_bank_reg),
          .bank_qinv(qinv_bank_reg),
          .out_res  (out_quad[RES_W*lane+:RES_W])
      );
    end
  endgenerate

  // output queue
  wire                 out_push = valid_line_reg[PIPE_LAT-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 out_full;
  wire [OUT_CNT_W-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 out_empty;
  wire [   QUAD_W-1:0] out_head;

  frs_fifo #(
      .WIDTH(QUAD_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (out_push),
      .push_data(out_quad),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .level    (out_level)
  );

  assign bc_wdata_valid = !out_empty && !clear;
  assign out_pop = bc_wdata_valid && bc_wdata_ready;

  genvar word;
  generate
    for (word = 0; word < LANES; word = word + 1) begin : g_word
      assign bc_wdata[64*word+:64] = {{(64 - RES_W) {1'b0}}, out_head[RES_W*word+:RES_W]};
    end
  endgenerate

  // write commands, one a target and tile, queued when the target starts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WR_CNT_W-1:0] wr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_fifo #(
      .WIDTH(`FRS_KS_WC_W),
      .DEPTH(WR_DEPTH),
      .CNT_W(WR_CNT_W)
  ) u_wr (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (load_reg && !clear),
      .push_data(rec_wr_cmd),
      .full     (wr_full),
      .pop      (bc_wr_valid && bc_wr_ready),
      .pop_data (bc_wr_cmd),
      .empty    (wr_empty),
      .level    (wr_level)
  );

  assign bc_wr_valid = !wr_empty && !clear;

  assign conv_busy = issue;
  assign bconv_idle = fetch_idle && plan_idle && !cur_active_reg && (occ_reg == 0) && wr_empty
                    && (tile_full == 2'b00);

endmodule
