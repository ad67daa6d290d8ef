`include "frs_defs.vh"

module frs_intt #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                    clk,
    input                    rst_n,
    input                    flush,
    input  [`FRS_LOGN_W-1:0] log_n,
    input                    sb_start,
    input                    sb_sel,
    input  [           35:0] sb_q,
    input  [           35:0] sb_qinv,
    input  [           35:0] sb_one,
    input  [           35:0] sb_psi_inv,
    input  [           35:0] sb_psi_inv_hi,
    output                   sb_busy,
    input                    xf_start,
    input                    xf_half,
    input                    xf_sel,
    input  [           35:0] xf_q,
    input  [           35:0] xf_qinv,
    input  [           35:0] xf_ninv,
    input  [           35:0] xf_last_tw,
    output                   xf_busy,
    output [            3:0] bf_issued,
    input                    ld_valid,
    input                    ld_half,
    input  [  LOG_N_MAX-1:0] ld_addr,
    input  [       4*36-1:0] ld_data,
    input                    ul_start,
    input                    ul_half,
    output                   ul_busy,
    output [    LOG_N_MAX:0] ul_count,
    output                   ul_valid,
    input                    ul_ready,
    output [       4*36-1:0] ul_data
);

  localparam WORD_W = `FRS_RES_W;
  localparam LOGN_W = `FRS_LOGN_W;
  localparam LAT = `FRS_MONT_LAT;
  localparam LANE_LOG = $clog2(NUM_BF);
  localparam PORTS = 2 * NUM_BF;
  localparam GROUP_W = LOG_N_MAX - 1 - LANE_LOG;
  localparam LO_W = (LOG_N_MAX + 1) / 2;
  localparam HI_W = LOG_N_MAX / 2;
  localparam PB_RD_LAT = 3;
  localparam BF_ADD_LAT = 2;

  // pipeline taps, in cycles after a group of butterflies is issued
  localparam TAP_TW = 2;
  localparam TAP_BF = TAP_TW + LAT;
  localparam TAP_LANE_IN = TAP_BF - BF_ADD_LAT;
  localparam TAP_RD = TAP_LANE_IN - PB_RD_LAT - 1;
  localparam TAP_LANE_OUT = TAP_BF + LAT;
  localparam TAP_WR = TAP_LANE_OUT - 1;
  localparam LINE = TAP_LANE_OUT + 1;

  // Stages follow each other without a gap. Every word a stage reads was written by the stage
  // before at least N / (4 NUM_BF) groups earlier, which is 32 or more and so longer than the
  // TAP_LANE_OUT - TAP_RD cycles from a read to its write.

  localparam [3:0] LANES = NUM_BF[3:0];

  // transform controller
  reg                run_reg;
  reg  [ LOGN_W-1:0] stage_reg;
  reg  [GROUP_W-1:0] group_reg;
  reg  [GROUP_W-1:0] group_last_reg;
  reg  [ LOGN_W-1:0] stage_last_reg;
  reg  [ LOGN_W-1:0] brv_shift_reg;
  reg                half_reg;
  reg                sel_reg;
  reg  [ WORD_W-1:0] q_reg;
  reg  [ WORD_W-1:0] qinv_reg;
  reg  [ WORD_W-1:0] ninv_reg;
  reg  [ WORD_W-1:0] last_tw_reg;
  reg  [   LINE-1:0] valid_line_reg;

  wire               busy = run_reg || (|valid_line_reg);
  wire               start = xf_start && !busy;
  wire               issue = run_reg;
  wire               issue_last = (stage_reg == stage_last_reg);
  wire               stage_end = issue && (group_reg == group_last_reg);

  localparam [LOGN_W-1:0] LOG_N_MAX_W = LOG_N_MAX[LOGN_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_reg   <= 1'b0;
      stage_reg <= {LOGN_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
    end else if (start) begin
      run_reg   <= 1'b1;
      stage_reg <= {LOGN_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
    end else if (run_reg) begin
      if (stage_end) begin
        group_reg <= {GROUP_W{1'b0}};
        if (issue_last) begin
          run_reg <= 1'b0;
        end else begin
          stage_reg <= stage_reg + 1'b1;
        end
      end else begin
        group_reg <= group_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      group_last_reg <= {GROUP_W{1'b1}} >> (LOG_N_MAX_W - log_n);
      stage_last_reg <= log_n - 1'b1;
      brv_shift_reg  <= LOG_N_MAX_W - log_n;
      half_reg       <= xf_half;
      sel_reg        <= xf_sel;
      q_reg          <= xf_q;
      qinv_reg       <= xf_qinv;
      ninv_reg       <= xf_ninv;
      last_tw_reg    <= xf_last_tw;
    end
  end

  // group line
  localparam INFO_W = 1 + LOGN_W + GROUP_W;

  reg [INFO_W*TAP_WR-1:0] info_line_reg;

  wire [INFO_W-1:0] info = {issue_last, stage_reg, group_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_line_reg <= {LINE{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[LINE-2:0], issue};
    end
  end

  always @(posedge clk) begin
    info_line_reg <= {info_line_reg[INFO_W*(TAP_WR-1)-1:0], info};
  end

  localparam PLACE_W = LOGN_W + GROUP_W;

  wire [         PLACE_W-1:0] place_rd = info_line_reg[INFO_W*(TAP_RD-1)+:PLACE_W];
  wire [         PLACE_W-1:0] place_wr = info_line_reg[INFO_W*(TAP_WR-1)+:PLACE_W];
  wire                        last_lane = info_line_reg[INFO_W*TAP_LANE_IN-1];

  // twiddle exponents psi^-brv(h + i), h = N / 2^(s+1), i = b / 2^s
  reg                         tw_rd_reg;
  reg                         tw_valid_reg;
  reg  [     NUM_BF*LO_W-1:0] tw_lo_addr_reg;
  reg  [     NUM_BF*HI_W-1:0] tw_hi_addr_reg;

  wire [NUM_BF*LOG_N_MAX-1:0] exponent;

  genvar lane;

  generate
    for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_exp
      localparam [LANE_LOG-1:0] LANE_ID = lane;

      wire [LOG_N_MAX-1:0] index = {1'b0, group_reg, LANE_ID} >> stage_reg;
      reg [LOG_N_MAX-1:0] index_brv;

      integer bit_pos;

      always @* begin
        for (bit_pos = 0; bit_pos < LOG_N_MAX; bit_pos = bit_pos + 1) begin
          index_brv[LOG_N_MAX-1-bit_pos] = index[bit_pos];
        end
      end

      assign exponent[lane*LOG_N_MAX+:LOG_N_MAX] = (index_brv >> brv_shift_reg)
                                                 | ({{(LOG_N_MAX - 1) {1'b0}}, 1'b1} << stage_reg);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tw_rd_reg    <= 1'b0;
      tw_valid_reg <= 1'b0;
    end else begin
      tw_rd_reg    <= issue && !issue_last;
      tw_valid_reg <= tw_rd_reg;
    end
  end

  integer lane_idx;

  always @(posedge clk) begin
    for (lane_idx = 0; lane_idx < NUM_BF; lane_idx = lane_idx + 1) begin
      tw_lo_addr_reg[lane_idx*LO_W+:LO_W] <= exponent[lane_idx*LOG_N_MAX+:LO_W];
      tw_hi_addr_reg[lane_idx*HI_W+:HI_W] <= exponent[lane_idx*LOG_N_MAX+LO_W+:HI_W];
    end
  end

  wire [NUM_BF*WORD_W-1:0] tw_lo_data;
  wire [NUM_BF*WORD_W-1:0] tw_hi_data;

  frs_twiddle #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_twiddle (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .sb_start     (sb_start),
      .sb_sel       (sb_sel),
      .sb_q         (sb_q),
      .sb_qinv      (sb_qinv),
      .sb_one       (sb_one),
      .sb_psi_inv   (sb_psi_inv),
      .sb_psi_inv_hi(sb_psi_inv_hi),
      .sb_busy      (sb_busy),
      .rd_en        (tw_rd_reg),
      .rd_sel       (sel_reg),
      .rd_lo_addr   (tw_lo_addr_reg),
      .rd_hi_addr   (tw_hi_addr_reg),
      .rd_lo_data   (tw_lo_data),
      .rd_hi_data   (tw_hi_data)
  );

  // word addresses of each group, at the read and at the write
  wire [PORTS*LOG_N_MAX-1:0] rd_addr;
  wire [PORTS*LOG_N_MAX-1:0] wr_addr;

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_agen_rd (
      .stage(place_rd[GROUP_W+:LOGN_W]),
      .group(place_rd[0+:GROUP_W]),
      .addr (rd_addr)
  );

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_agen_wr (
      .stage(place_wr[GROUP_W+:LOGN_W]),
      .group(place_wr[0+:GROUP_W]),
      .addr (wr_addr)
  );

  reg [PORTS*LOG_N_MAX-1:0] rd_addr_reg;
  reg [PORTS*LOG_N_MAX-1:0] wr_addr_reg;

  always @(posedge clk) begin
    rd_addr_reg <= rd_addr;
    wr_addr_reg <= wr_addr;
  end

  // butterfly lanes
  wire [PORTS*WORD_W-1:0] rd_data;
  wire [PORTS*WORD_W-1:0] wr_data;

  // the writes follow the group line, and the bound checker compares the lanes against it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_BF-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_lane
      frs_intt_bf u_bf (
          .clk      (clk),
          .rst_n    (rst_n),
          .q        (q_reg),
          .qinv     (qinv_reg),
          .ninv     (ninv_reg),
          .last_tw  (last_tw_reg),
          .tw_valid (tw_valid_reg),
          .tw_hi    (tw_hi_data[lane*WORD_W+:WORD_W]),
          .tw_lo    (tw_lo_data[lane*WORD_W+:WORD_W]),
          .in_valid (valid_line_reg[TAP_LANE_IN-1]),
          .in_last  (last_lane),
          .in_u     (rd_data[(2*lane)*WORD_W+:WORD_W]),
          .in_v     (rd_data[(2*lane+1)*WORD_W+:WORD_W]),
          .out_valid(lane_valid[lane]),
          .out_upper(wr_data[(2*lane)*WORD_W+:WORD_W]),
          .out_lower(wr_data[(2*lane+1)*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // unload
  wire                 ul_rd_en;
  wire                 ul_rd_half;
  wire [LOG_N_MAX-1:0] ul_rd_addr;
  wire                 ul_rd_valid;
  wire [ 4*WORD_W-1:0] ul_rd_data;

  frs_intt_unload #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_unload (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .log_n   (log_n),
      .ul_start(ul_start),
      .ul_half (ul_half),
      .ul_busy (ul_busy),
      .ul_count(ul_count),
      .ul_valid(ul_valid),
      .ul_ready(ul_ready),
      .ul_data (ul_data),
      .rd_en   (ul_rd_en),
      .rd_half (ul_rd_half),
      .rd_addr (ul_rd_addr),
      .rd_valid(ul_rd_valid),
      .rd_data (ul_rd_data)
  );

  // polynomial buffer
  frs_poly_buf #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_poly_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .xf_half    (half_reg),
      .xf_rd_en   (valid_line_reg[TAP_RD]),
      .xf_rd_addr (rd_addr_reg),
      .xf_rd_data (rd_data),
      .xf_wr_en   (valid_line_reg[TAP_WR]),
      .xf_wr_addr (wr_addr_reg),
      .xf_wr_data (wr_data),
      .ld_valid   (ld_valid),
      .ld_half    (ld_half),
      .ld_addr    (ld_addr),
      .ld_data    (ld_data),
      .ul_rd_en   (ul_rd_en),
      .ul_half    (ul_rd_half),
      .ul_rd_addr (ul_rd_addr),
      .ul_rd_valid(ul_rd_valid),
      .ul_rd_data (ul_rd_data)
  );

  assign xf_busy   = busy;
  assign bf_issued = issue ? LANES : 4'd0;

endmodule
