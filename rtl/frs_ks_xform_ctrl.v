`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_xform_ctrl #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                                  clk,
    input                                  rst_n,
    input                                  stop,
    input                                  start,
    output                                 ready,
    input                                  start_inv,
    input                                  start_scale,
    input                                  start_half,
    input                                  start_buf,
    input  [           `FRS_KS_LOGN_W-1:0] start_log_n,
    input  [            `FRS_KS_RES_W-1:0] start_q,
    input  [            `FRS_KS_RES_W-1:0] start_qinv,
    input  [            `FRS_KS_RES_W-1:0] start_factor,
    input  [            `FRS_KS_RES_W-1:0] start_const,
    output                                 lane_busy,
    output                                 busy,
    output                                 tw_rd_en,
    output                                 tw_rd_buf,
    output [NUM_BF*`FRS_KS_TW_LO_BITS-1:0] tw_rd_lo,
    output [     NUM_BF*(LOG_N_MAX-8)-1:0] tw_rd_hi,
    output                                 tw_mul_en,
    output [            `FRS_KS_RES_W-1:0] tw_q,
    output [            `FRS_KS_RES_W-1:0] tw_qinv,
    output                                 tw_freed,
    output                                 xf_rd_en,
    output                                 xf_rd_half,
    output [       2*NUM_BF*LOG_N_MAX-1:0] xf_rd_addr,
    output [            `FRS_KS_RES_W-1:0] pre_q,
    output                                 mul_en,
    output                                 mul_gs,
    output                                 mul_last,
    output                                 mul_scale,
    output [            `FRS_KS_RES_W-1:0] mul_q,
    output [            `FRS_KS_RES_W-1:0] mul_qinv,
    output [            `FRS_KS_RES_W-1:0] mul_const,
    output [            `FRS_KS_RES_W-1:0] mul_factor,
    output [            `FRS_KS_RES_W-1:0] post_q,
    output                                 out_gs,
    output                                 out_scale,
    output                                 xf_wr_en,
    output                                 xf_wr_half,
    output [       2*NUM_BF*LOG_N_MAX-1:0] xf_wr_addr,
    output                                 done,
    output                                 done_half
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam LO_BITS = `FRS_KS_TW_LO_BITS;
  localparam MONT_LAT = `FRS_MONT_LAT;
  localparam LANE_LOG = $clog2(NUM_BF);
  localparam GROUP_W = LOG_N_MAX - 1 - LANE_LOG;
  localparam HI_W = LOG_N_MAX - 8;
  localparam EXP_W = LOG_N_MAX + 1;
  localparam PORTS = 2 * NUM_BF;
  localparam GAP_W = 4;

  // pipeline taps, in cycles after a group is issued
  localparam TAP_TW_MUL = 3;
  localparam TAP_FREED = 4;
  localparam TAP_READ = 9;
  localparam TAP_PRE = 13;
  localparam TAP_MUL = 15;
  localparam TAP_POST = 27;
  localparam TAP_WRITE = 29;
  localparam TAP_DONE = 30;
  localparam LINE = TAP_DONE - 1;

  localparam integer LOG_N_MAX_INT = LOG_N_MAX;
  localparam [LOGN_W-1:0] LOG_N_MAX_W = LOG_N_MAX_INT[LOGN_W-1:0];
  localparam [GAP_W-1:0] GAP = MONT_LAT;
  localparam [LOGN_W-1:0] TWO = 2;

  // transform constants, two sets so that the next transform can start while the pipeline
  // still holds the groups of the previous one
  reg set_inv_reg[0:1];
  reg set_scale_reg[0:1];
  reg set_half_reg[0:1];
  reg [RES_W-1:0] set_q_reg[0:1];
  reg [RES_W-1:0] set_qinv_reg[0:1];
  reg [RES_W-1:0] set_factor_reg[0:1];
  reg [RES_W-1:0] set_const_reg[0:1];

  // issue loop
  reg run_reg;
  reg par_reg;
  reg [LOGN_W-1:0] stage_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [GROUP_W-1:0] group_last_reg;
  reg [LOGN_W-1:0] final_stage_reg;
  reg [LOGN_W-1:0] tw_final_stage_reg;
  reg inv_reg;
  reg scale_reg;
  reg buf_reg;
  reg [LOGN_W-1:0] brv_shift_reg;
  reg [EXP_W-1:0] two_n_reg;
  reg [GAP_W-1:0] gap_reg;

  wire accept = start && ready;
  wire final_stage = (stage_reg == final_stage_reg);
  wire group_end = (group_reg == group_last_reg);
  wire last_inv = inv_reg && final_stage;
  wire issue_end = run_reg && group_end && final_stage;
  wire issue_tw_end = group_end && (inv_reg ? (stage_reg == tw_final_stage_reg) : final_stage);

  assign ready = !run_reg && (gap_reg == {GAP_W{1'b0}}) && !stop;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      run_reg   <= 1'b0;
      par_reg   <= 1'b0;
      stage_reg <= {LOGN_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
    end else if (accept) begin
      run_reg   <= 1'b1;
      par_reg   <= !par_reg;
      stage_reg <= start_inv ? {LOGN_W{1'b0}} : start_log_n - 1'b1;
      group_reg <= {GROUP_W{1'b0}};
    end else if (run_reg) begin
      if (group_end) begin
        group_reg <= {GROUP_W{1'b0}};
        if (final_stage) begin
          run_reg <= 1'b0;
        end else if (inv_reg) begin
          stage_reg <= stage_reg + 1'b1;
        end else begin
          stage_reg <= stage_reg - 1'b1;
        end
      end else begin
        group_reg <= group_reg + 1'b1;
      end
    end
  end

  // the twiddle multiplier of a scaled inverse's last stage takes U + V at TAP_MUL, so no
  // group of the next transform may use it for a twiddle until that stage has passed
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      gap_reg <= {GAP_W{1'b0}};
    end else if (issue_end && inv_reg && scale_reg) begin
      gap_reg <= GAP;
    end else if (gap_reg != {GAP_W{1'b0}}) begin
      gap_reg <= gap_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      group_last_reg     <= {GROUP_W{1'b1}} >> (LOG_N_MAX_W - start_log_n);
      final_stage_reg    <= start_inv ? start_log_n - 1'b1 : {LOGN_W{1'b0}};
      tw_final_stage_reg <= start_log_n - TWO;
      inv_reg            <= start_inv;
      scale_reg          <= start_scale;
      buf_reg            <= start_buf;
      brv_shift_reg      <= LOG_N_MAX_W - start_log_n;
      two_n_reg          <= {{(EXP_W - 1) {1'b0}}, 1'b1} << (start_log_n + 1'b1);
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      set_inv_reg[!par_reg]    <= start_inv;
      set_scale_reg[!par_reg]  <= start_scale;
      set_half_reg[!par_reg]   <= start_half;
      set_q_reg[!par_reg]      <= start_q;
      set_qinv_reg[!par_reg]   <= start_qinv;
      set_factor_reg[!par_reg] <= start_factor;
      set_const_reg[!par_reg]  <= start_const;
    end
  end

  // group line
  localparam F_END = 0;
  localparam F_TW_END = 1;
  localparam F_LAST_INV = 2;
  localparam F_PAR = 3;
  localparam F_GROUP = 4;
  localparam F_STAGE = F_GROUP + GROUP_W;
  localparam REC_W = F_STAGE + LOGN_W;

  wire [REC_W-1:0] issue_rec = {stage_reg, group_reg, par_reg, last_inv, issue_tw_end, issue_end};

  reg [LINE-1:0] valid_line_reg;
  reg [REC_W-1:0] rec_line_reg[0:LINE-1];

  integer pos;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      valid_line_reg <= {LINE{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[LINE-2:0], run_reg};
    end
  end

  always @(posedge clk) begin
    rec_line_reg[0] <= issue_rec;
    for (pos = 1; pos < LINE; pos = pos + 1) begin
      rec_line_reg[pos] <= rec_line_reg[pos-1];
    end
  end

  // twiddle exponent brv(b >> s) + 2^s forward and 2N - brv(b >> s) - 2^s inverse, for
  // butterfly b of stage s
  reg  [NUM_BF*LOG_N_MAX-1:0] x_reg;
  reg  [           EXP_W-1:0] base_reg;
  reg                         x_inv_reg;
  reg                         x_buf_reg;
  reg                         x_rd_reg;
  wire [NUM_BF*LOG_N_MAX-1:0] x_next;
  wire [           EXP_W-1:0] stage_bit = {{(EXP_W - 1) {1'b0}}, 1'b1} << stage_reg;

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

      assign x_next[lane*LOG_N_MAX+:LOG_N_MAX] = index_brv >> brv_shift_reg;
    end
  endgenerate

  always @(posedge clk) begin
    x_reg     <= x_next;
    base_reg  <= inv_reg ? two_n_reg - stage_bit : stage_bit;
    x_inv_reg <= inv_reg;
    x_buf_reg <= buf_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      x_rd_reg <= 1'b0;
    end else begin
      x_rd_reg <= run_reg && !last_inv;
    end
  end

  // table addresses
  reg [NUM_BF*LO_BITS-1:0] tw_lo_reg;
  reg [   NUM_BF*HI_W-1:0] tw_hi_reg;
  reg                      tw_buf_reg;
  reg                      tw_rd_reg;

  generate
    for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_table_addr
      wire [EXP_W-1:0] x = {1'b0, x_reg[lane*LOG_N_MAX+:LOG_N_MAX]};
      wire [EXP_W-1:0] exponent = x_inv_reg ? base_reg - x : base_reg | x;

      always @(posedge clk) begin
        tw_lo_reg[lane*LO_BITS+:LO_BITS] <= exponent[LO_BITS-1:0];
        tw_hi_reg[lane*HI_W+:HI_W]       <= exponent[EXP_W-1:LO_BITS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    tw_buf_reg <= x_buf_reg;
  end

  // twiddle products and table release
  reg              tw_mul_reg;
  reg  [RES_W-1:0] tw_q_reg;
  reg  [RES_W-1:0] tw_qinv_reg;
  reg              freed_reg;

  wire [REC_W-1:0] rec_tw = rec_line_reg[TAP_TW_MUL-2];
  wire [REC_W-1:0] rec_freed = rec_line_reg[TAP_FREED-2];

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      tw_rd_reg  <= 1'b0;
      tw_mul_reg <= 1'b0;
      freed_reg  <= 1'b0;
    end else begin
      tw_rd_reg  <= x_rd_reg;
      tw_mul_reg <= tw_rd_reg;
      freed_reg  <= valid_line_reg[TAP_FREED-2] && rec_freed[F_TW_END];
    end
  end

  always @(posedge clk) begin
    tw_q_reg    <= set_q_reg[rec_tw[F_PAR]];
    tw_qinv_reg <= set_qinv_reg[rec_tw[F_PAR]];
  end

  // buffer reads
  wire [REC_W-1:0] rec_rd = rec_line_reg[TAP_READ-2];
  wire [PORTS*LOG_N_MAX-1:0] rd_addr_next;

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_rd_agen (
      .stage(rec_rd[F_STAGE+:LOGN_W]),
      .group(rec_rd[F_GROUP+:GROUP_W]),
      .addr (rd_addr_next)
  );

  reg                       rd_en_reg;
  reg                       rd_half_reg;
  reg [PORTS*LOG_N_MAX-1:0] rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      rd_en_reg <= 1'b0;
    end else begin
      rd_en_reg <= valid_line_reg[TAP_READ-2];
    end
  end

  always @(posedge clk) begin
    rd_half_reg <= set_half_reg[rec_rd[F_PAR]];
    rd_addr_reg <= rd_addr_next;
  end

  // lane controls
  wire [REC_W-1:0] rec_pre = rec_line_reg[TAP_PRE-2];
  wire [REC_W-1:0] rec_mul = rec_line_reg[TAP_MUL-2];
  wire [REC_W-1:0] rec_post = rec_line_reg[TAP_POST-2];

  reg              mul_en_reg;
  reg              mul_gs_reg;
  reg              mul_last_reg;
  reg              mul_scale_reg;
  reg  [RES_W-1:0] pre_q_reg;
  reg  [RES_W-1:0] mul_q_reg;
  reg  [RES_W-1:0] mul_qinv_reg;
  reg  [RES_W-1:0] mul_const_reg;
  reg  [RES_W-1:0] mul_factor_reg;
  reg  [RES_W-1:0] post_q_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      mul_en_reg <= 1'b0;
    end else begin
      mul_en_reg <= valid_line_reg[TAP_MUL-2];
    end
  end

  always @(posedge clk) begin
    pre_q_reg      <= set_q_reg[rec_pre[F_PAR]];
    mul_gs_reg     <= set_inv_reg[rec_mul[F_PAR]];
    mul_last_reg   <= rec_mul[F_LAST_INV];
    mul_scale_reg  <= set_scale_reg[rec_mul[F_PAR]];
    mul_q_reg      <= set_q_reg[rec_mul[F_PAR]];
    mul_qinv_reg   <= set_qinv_reg[rec_mul[F_PAR]];
    mul_const_reg  <= set_const_reg[rec_mul[F_PAR]];
    mul_factor_reg <= set_factor_reg[rec_mul[F_PAR]];
    post_q_reg     <= set_q_reg[rec_post[F_PAR]];
  end

  // buffer writes
  wire [REC_W-1:0] rec_wr = rec_line_reg[TAP_WRITE-2];
  wire [REC_W-1:0] rec_done = rec_line_reg[TAP_DONE-2];
  wire [PORTS*LOG_N_MAX-1:0] wr_addr_next;

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_wr_agen (
      .stage(rec_wr[F_STAGE+:LOGN_W]),
      .group(rec_wr[F_GROUP+:GROUP_W]),
      .addr (wr_addr_next)
  );

  reg                       wr_en_reg;
  reg                       wr_half_reg;
  reg [PORTS*LOG_N_MAX-1:0] wr_addr_reg;
  reg                       out_gs_reg;
  reg                       out_scale_reg;
  reg                       done_reg;
  reg                       done_half_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      wr_en_reg <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      wr_en_reg <= valid_line_reg[TAP_WRITE-2];
      done_reg  <= valid_line_reg[TAP_DONE-2] && rec_done[F_END];
    end
  end

  always @(posedge clk) begin
    wr_half_reg   <= set_half_reg[rec_wr[F_PAR]];
    wr_addr_reg   <= wr_addr_next;
    out_gs_reg    <= set_inv_reg[rec_wr[F_PAR]];
    out_scale_reg <= rec_wr[F_LAST_INV] && set_scale_reg[rec_wr[F_PAR]];
    done_half_reg <= set_half_reg[rec_done[F_PAR]];
  end

  assign lane_busy  = run_reg;
  assign busy       = run_reg || (|valid_line_reg) || done_reg || freed_reg;
  assign tw_rd_en   = tw_rd_reg;
  assign tw_rd_buf  = tw_buf_reg;
  assign tw_rd_lo   = tw_lo_reg;
  assign tw_rd_hi   = tw_hi_reg;
  assign tw_mul_en  = tw_mul_reg;
  assign tw_q       = tw_q_reg;
  assign tw_qinv    = tw_qinv_reg;
  assign tw_freed   = freed_reg;
  assign xf_rd_en   = rd_en_reg;
  assign xf_rd_half = rd_half_reg;
  assign xf_rd_addr = rd_addr_reg;
  assign pre_q      = pre_q_reg;
  assign mul_en     = mul_en_reg;
  assign mul_gs     = mul_gs_reg;
  assign mul_last   = mul_last_reg;
  assign mul_scale  = mul_scale_reg;
  assign mul_q      = mul_q_reg;
  assign mul_qinv   = mul_qinv_reg;
  assign mul_const  = mul_const_reg;
  assign mul_factor = mul_factor_reg;
  assign post_q     = post_q_reg;
  assign out_gs     = out_gs_reg;
  assign out_scale  = out_scale_reg;
  assign xf_wr_en   = wr_en_reg;
  assign xf_wr_half = wr_half_reg;
  assign xf_wr_addr = wr_addr_reg;
  assign done       = done_reg;
  assign done_half  = done_half_reg;

endmodule
