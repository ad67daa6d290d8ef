`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_xform #(
    parameter NUM_LANES = 16,
    parameter WORD_W    = 9
) (
    input                                 clk,
    input                                 rst_n,
    input                                 stop,
    input                                 start,
    input  [                         1:0] start_region,
    input  [         `FRS_NTT_LOGN_W-1:0] start_log_n,
    input  [         `FRS_NTT_LOGN_W-1:0] start_len_log,
    input                                 start_inverse,
    input                                 start_nega,
    input                                 start_buf,
    input                                 start_release,
    output                                busy,
    output                                active,
    output                                done,
    output [                         1:0] done_region,
    output                                done_release,
    output                                done_buf,
    output                                lane_busy,
    output                                tw_req_valid,
    output                                tw_req_buf,
    output [          `FRS_NTT_EXP_W-1:0] tw_req_exp,
    input                                 tw_out_valid,
    input  [          `FRS_NTT_RES_W-1:0] tw_out,
    input  [        2*`FRS_NTT_RES_W-1:0] buf_q,
    input  [        2*`FRS_NTT_RES_W-1:0] buf_qinv,
    output                                rd_en,
    output [                         1:0] rd_region,
    output [                  WORD_W-2:0] rd_addr0,
    output [                  WORD_W-2:0] rd_addr1,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] rd_data0,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] rd_data1,
    output                                wr_en,
    output [                         1:0] wr_region,
    output [                  WORD_W-2:0] wr_addr0,
    output [                  WORD_W-2:0] wr_addr1,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] wr_data0,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] wr_data1
);

  localparam RES_W = `FRS_NTT_RES_W;
  localparam LOGN_W = `FRS_NTT_LOGN_W;
  localparam EXP_W = `FRS_NTT_EXP_W;
  localparam HALF_W = WORD_W - 1;
  localparam CNT_W = WORD_W + 4;
  localparam integer HALF_INT = HALF_W;
  localparam [LOGN_W-1:0] HALF_LOG = HALF_INT[LOGN_W-1:0];

  // pipeline cycles after the issue of a butterfly
  localparam FRONT = 2;
  localparam MUL_AT = FRONT + `FRS_NTT_TW_LAT;
  localparam RD_AT = MUL_AT - 4;
  localparam IN_AT = RD_AT + 1;
  localparam PRE_AT = RD_AT + 2;
  localparam POST_AT = MUL_AT + `FRS_MONT_LAT;
  localparam WR_AT = POST_AT + 2;
  localparam LINE = WR_AT - FRONT;

  // a word written at WR_AT can be read from WR_AT + 1, so a butterfly is
  // safe to depend on once it was issued SAFE_AGE cycles ago
  localparam SAFE_AGE = WR_AT - RD_AT;

  function [HALF_W-1:0] reverse;
    input [HALF_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < HALF_W; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[HALF_W-1-bit_index];
      end
    end
  endfunction

  // batch fields
  reg                 run_reg;
  reg  [         1:0] region_reg;
  reg  [  LOGN_W-1:0] log_n_reg;
  reg  [  LOGN_W-1:0] len_log_reg;
  reg                 gs_reg;
  reg                 nega_reg;
  reg                 buf_reg;
  reg                 release_reg;
  reg                 parity_reg;

  // stage k and butterfly c of the batch
  reg  [  LOGN_W-1:0] stage_reg;
  reg  [  HALF_W-1:0] count_reg;
  reg  [   CNT_W-1:0] base_reg;
  reg  [   CNT_W-1:0] retired_reg;
  reg  [SAFE_AGE-1:0] age_valid_reg;
  reg  [SAFE_AGE-1:0] age_parity_reg;

  wire [  LOGN_W-1:0] stage_last = len_log_reg - 1'b1;
  wire [  HALF_W-1:0] count_last = ~({HALF_W{1'b1}} << stage_last);

  // Cooley-Tukey stage s has half-span t = n 2^-(s+1), Gentleman-Sande runs
  // the stages backwards
  wire [  LOGN_W-1:0] stage_ct = gs_reg ? stage_last - stage_reg : stage_reg;
  wire [  LOGN_W-1:0] span_log = gs_reg ? stage_reg : stage_last - stage_reg;
  wire [  WORD_W-1:0] span = {{(WORD_W - 1) {1'b0}}, 1'b1} << span_log;
  wire [  HALF_W-1:0] low_mask = ~({HALF_W{1'b1}} << span_log);

  // butterfly c of stage k needs butterfly c + t of stage k-1
  // (c + t/2 for Gentleman-Sande) written first, so it waits until the
  // retired count reaches need_reg, which counts up from the stage's first
  // butterfly and stops at the end of the previous stage
  reg  [   CNT_W-1:0] need_reg;
  reg  [   CNT_W-1:0] need_cap_reg;
  reg                 first_reg;

  wire [   CNT_W-1:0] stage_size = {{(CNT_W - HALF_W) {1'b0}}, count_last} + 1'b1;
  wire [   CNT_W-1:0] base_next = first_reg ? {CNT_W{1'b0}} : base_reg + stage_size;
  wire [  WORD_W-1:0] reach_next = gs_reg ? span : span >> 1;
  wire [   CNT_W-1:0] need_next = base_next + {{(CNT_W - WORD_W) {1'b0}}, reach_next} + 1'b1;
  wire                safe = first_reg || (retired_reg >= need_reg);

  wire                issue = run_reg && safe;
  wire                stage_end = (count_reg == count_last);
  wire                batch_end = stage_end && (stage_reg == stage_last);

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      run_reg <= 1'b0;
    end else if (start && !run_reg) begin
      run_reg <= 1'b1;
    end else if (issue && batch_end) begin
      run_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      region_reg   <= 2'd0;
      log_n_reg    <= {LOGN_W{1'b0}};
      len_log_reg  <= {LOGN_W{1'b0}};
      gs_reg       <= 1'b0;
      nega_reg     <= 1'b0;
      buf_reg      <= 1'b0;
      release_reg  <= 1'b0;
      parity_reg   <= 1'b0;
      stage_reg    <= {LOGN_W{1'b0}};
      count_reg    <= {HALF_W{1'b0}};
      base_reg     <= {CNT_W{1'b0}};
      need_reg     <= {CNT_W{1'b0}};
      need_cap_reg <= {CNT_W{1'b0}};
      first_reg    <= 1'b1;
    end else if (start && !run_reg) begin
      region_reg  <= start_region;
      log_n_reg   <= start_log_n;
      len_log_reg <= start_len_log;
      gs_reg      <= start_inverse;
      nega_reg    <= start_nega;
      buf_reg     <= start_buf;
      release_reg <= start_release;
      parity_reg  <= !parity_reg;
      stage_reg   <= {LOGN_W{1'b0}};
      count_reg   <= {HALF_W{1'b0}};
      base_reg    <= {CNT_W{1'b0}};
      first_reg   <= 1'b1;
    end else if (issue) begin
      if (stage_end) begin
        count_reg    <= {HALF_W{1'b0}};
        stage_reg    <= stage_reg + 1'b1;
        first_reg    <= 1'b0;
        base_reg     <= base_next;
        need_reg     <= need_next;
        need_cap_reg <= base_next + stage_size;
      end else begin
        count_reg <= count_reg + 1'b1;
        if (need_reg != need_cap_reg) begin
          need_reg <= need_reg + 1'b1;
        end
      end
    end
  end

  // butterflies of this batch that are safe to depend on
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      age_valid_reg <= {SAFE_AGE{1'b0}};
    end else begin
      age_valid_reg <= {age_valid_reg[SAFE_AGE-2:0], issue};
    end
  end

  always @(posedge clk) begin
    age_parity_reg <= {age_parity_reg[SAFE_AGE-2:0], parity_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || (start && !run_reg)) begin
      retired_reg <= {CNT_W{1'b0}};
    end else if (age_valid_reg[SAFE_AGE-1] && (age_parity_reg[SAFE_AGE-1] == parity_reg)) begin
      retired_reg <= retired_reg + 1'b1;
    end
  end

  // operand addresses, c with a 0 or a 1 inserted at bit log t
  wire [WORD_W-1:0] addr_a = {count_reg & ~low_mask, 1'b0} | {1'b0, count_reg & low_mask};
  wire [HALF_W-1:0] addr_b = addr_a[WORD_W-1:1] | span[WORD_W-1:1];
  wire              swap = ^addr_a;

  // twiddle exponent 2^(logN-1-s) (2 brv_s(i) + nega), block i = c >> log t
  wire [HALF_W-1:0] block = count_reg >> span_log;
  wire [HALF_W-1:0] block_reversed = reverse(block) >> (HALF_LOG - stage_ct);

  reg               valid1_reg;
  reg  [HALF_W-1:0] block_reversed1_reg;
  reg  [LOGN_W-1:0] shift1_reg;
  reg  [LOGN_W-1:0] log_n1_reg;
  reg               nega1_reg;
  reg               gs1_reg;
  reg               buf1_reg;
  reg  [       1:0] region1_reg;
  reg               swap1_reg;
  reg  [HALF_W-1:0] addr0_1_reg;
  reg  [HALF_W-1:0] addr1_1_reg;
  reg               last1_reg;
  reg               release1_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= issue;
    end
  end

  always @(posedge clk) begin
    block_reversed1_reg <= block_reversed;
    shift1_reg          <= log_n_reg - 1'b1 - stage_ct;
    log_n1_reg          <= log_n_reg;
    nega1_reg           <= nega_reg;
    gs1_reg             <= gs_reg;
    buf1_reg            <= buf_reg;
    region1_reg         <= region_reg;
    swap1_reg           <= swap;
    addr0_1_reg         <= swap ? addr_b : addr_a[WORD_W-1:1];
    addr1_1_reg         <= swap ? addr_a[WORD_W-1:1] : addr_b;
    last1_reg           <= batch_end;
    release1_reg        <= release_reg;
  end

  // inverse exponents are negated modulo 2N
  wire [EXP_W-1:0] exp_base = {{(EXP_W - WORD_W) {1'b0}}, block_reversed1_reg, nega1_reg};
  wire [EXP_W-1:0] exp_fwd = exp_base << shift1_reg;
  wire [EXP_W-1:0] exp_mask = ~({EXP_W{1'b1}} << (log_n1_reg + 1'b1));
  wire [EXP_W-1:0] exp_signed = gs1_reg ? {EXP_W{1'b0}} - exp_fwd : exp_fwd;

  // control line from the twiddle request to the write
  localparam CTL_W = 8 + 2 * HALF_W;
  localparam C_VALID = 0;
  localparam C_GS = 1;
  localparam C_BUF = 2;
  localparam C_SWAP = 3;
  localparam C_LAST = 4;
  localparam C_RELEASE = 5;
  localparam C_REGION = 6;
  localparam C_ADDR0 = 8;
  localparam C_ADDR1 = 8 + HALF_W;

  reg             valid2_reg;
  reg [EXP_W-1:0] exp2_reg;
  reg [CTL_W-2:0] fields2_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    exp2_reg <= exp_signed & exp_mask;
    fields2_reg <= {
      addr1_1_reg, addr0_1_reg, region1_reg, release1_reg, last1_reg, swap1_reg, buf1_reg, gs1_reg
    };
  end

  assign tw_req_valid = valid2_reg;
  assign tw_req_buf   = fields2_reg[C_BUF-1];
  assign tw_req_exp   = exp2_reg;

  reg [LINE-1:0] line_valid_reg;
  reg [(CTL_W-1)*LINE-1:0] line_fields_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      line_valid_reg <= {LINE{1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[LINE-2:0], valid2_reg};
    end
  end

  always @(posedge clk) begin
    line_fields_reg <= {line_fields_reg[(CTL_W-1)*(LINE-1)-1:0], fields2_reg};
  end

  // stage taps, entry m of the line is cycle FRONT + 1 + m
  wire [CTL_W-1:0] tap[FRONT+1:WR_AT];

  genvar entry;
  generate
    for (entry = 0; entry < LINE; entry = entry + 1) begin : g_tap
      assign tap[FRONT+1+entry] = {
        line_fields_reg[(CTL_W-1)*entry+:CTL_W-1], line_valid_reg[entry]
      };
    end
  endgenerate

  wire [CTL_W-1:0] rd_ctl = tap[RD_AT];
  wire [CTL_W-1:0] wr_ctl = tap[WR_AT];

  // buffer read
  assign rd_en     = rd_ctl[C_VALID];
  assign rd_region = rd_ctl[C_REGION+:2];
  assign rd_addr0  = rd_ctl[C_ADDR0+:HALF_W];
  assign rd_addr1  = rd_ctl[C_ADDR1+:HALF_W];

  // q of the limb for each step of the lanes, registered once ahead of the
  // lanes because it fans out to all of them
  reg [RES_W-1:0] pre_q_reg;
  reg [RES_W-1:0] mul_q_reg;
  reg [RES_W-1:0] mul_qinv_reg;
  reg [RES_W-1:0] post_q_reg;

  wire pre_buf = tap[PRE_AT-1][C_BUF];
  wire mul_buf = tap[MUL_AT-1][C_BUF];
  wire post_buf = tap[POST_AT-1][C_BUF];

  always @(posedge clk) begin
    pre_q_reg    <= pre_buf ? buf_q[RES_W+:RES_W] : buf_q[0+:RES_W];
    mul_q_reg    <= mul_buf ? buf_q[RES_W+:RES_W] : buf_q[0+:RES_W];
    mul_qinv_reg <= mul_buf ? buf_qinv[RES_W+:RES_W] : buf_qinv[0+:RES_W];
    post_q_reg   <= post_buf ? buf_q[RES_W+:RES_W] : buf_q[0+:RES_W];
  end

  // each lane keeps its own input registers of the shared multiplier
  // operands, because one joined register would drive every lane
  (* keep *)wire [RES_W-1:0] lane_tw = tw_out;
  (* keep *)wire [RES_W-1:0] lane_q = mul_q_reg;
  (* keep *)wire [RES_W-1:0] lane_qinv = mul_qinv_reg;

  // lanes
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      frs_ntt_lane u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .rd_data0 (rd_data0[RES_W*lane+:RES_W]),
          .rd_data1 (rd_data1[RES_W*lane+:RES_W]),
          .in_swap  (tap[IN_AT][C_SWAP]),
          .pre_q    (pre_q_reg),
          .mul_valid(tap[MUL_AT][C_VALID]),
          .mul_gs   (tap[MUL_AT][C_GS]),
          .mul_tw   (lane_tw),
          .mul_q    (lane_q),
          .mul_qinv (lane_qinv),
          .post_q   (post_q_reg),
          .out_gs   (wr_ctl[C_GS]),
          .out_swap (wr_ctl[C_SWAP]),
          .wr_data0 (wr_data0[RES_W*lane+:RES_W]),
          .wr_data1 (wr_data1[RES_W*lane+:RES_W])
      );
    end
  endgenerate

  // buffer write
  assign wr_en        = wr_ctl[C_VALID];
  assign wr_region    = wr_ctl[C_REGION+:2];
  assign wr_addr0     = wr_ctl[C_ADDR0+:HALF_W];
  assign wr_addr1     = wr_ctl[C_ADDR1+:HALF_W];

  // the batch is transformed once its last butterfly is written
  assign done         = wr_ctl[C_VALID] && wr_ctl[C_LAST];
  assign done_region  = wr_ctl[C_REGION+:2];
  assign done_release = wr_ctl[C_RELEASE];
  assign done_buf     = wr_ctl[C_BUF];

  assign busy         = run_reg;
  assign active       = run_reg || valid1_reg || valid2_reg || (|line_valid_reg);
  assign lane_busy    = tap[MUL_AT][C_VALID];

  // the twiddle unit returns a value for every request, so its valid only
  // serves the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tw_valid = tw_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
