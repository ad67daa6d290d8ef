`include "frs_defs.vh"

module frs_twiddle #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                                 clk,
    input                                 rst_n,
    input                                 flush,
    input                                 sb_start,
    input                                 sb_sel,
    input  [                        35:0] sb_q,
    input  [                        35:0] sb_qinv,
    input  [                        35:0] sb_one,
    input  [                        35:0] sb_psi_inv,
    input  [                        35:0] sb_psi_inv_hi,
    output                                sb_busy,
    input                                 rd_en,
    input                                 rd_sel,
    input  [NUM_BF*((LOG_N_MAX+1)/2)-1:0] rd_lo_addr,
    input  [    NUM_BF*(LOG_N_MAX/2)-1:0] rd_hi_addr,
    output [               NUM_BF*36-1:0] rd_lo_data,
    output [               NUM_BF*36-1:0] rd_hi_data
);

  localparam WORD_W = `FRS_RES_W;
  localparam LAT = `FRS_MONT_LAT;
  localparam LO_W = (LOG_N_MAX + 1) / 2;
  localparam HI_W = LOG_N_MAX / 2;
  localparam IDX_W = LO_W;
  localparam TAG_W = IDX_W + 1;
  localparam SPAN_W = 3;

  // stride 16 is longer than the multiplier latency plus the RAM write and read
  localparam [SPAN_W-1:0] CHAIN_SPAN = 3'd4;

  localparam [1:0] ST_ROUND = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  localparam [1:0] INIT_ONE = 2'd0;
  localparam [1:0] INIT_BASE = 2'd1;
  localparam [1:0] INIT_DONE = 2'd2;

  // job constants
  reg         busy_reg;
  reg         sel_reg;
  reg  [35:0] q_reg;
  reg  [35:0] qinv_reg;
  reg  [35:0] one_reg;
  reg  [35:0] base_lo_reg;
  reg  [35:0] base_hi_reg;
  reg  [ 1:0] init_reg;

  wire        start = sb_start && !busy_reg;

  always @(posedge clk) begin
    if (start) begin
      sel_reg     <= sb_sel;
      q_reg       <= sb_q;
      qinv_reg    <= sb_qinv;
      one_reg     <= sb_one;
      base_lo_reg <= sb_psi_inv;
      base_hi_reg <= sb_psi_inv_hi;
    end
  end

  // multiplier results still owed to this build
  reg  [    LAT-1:0] live_reg;
  reg                issue_valid_reg;
  reg                issue_part_reg;
  reg  [  IDX_W-1:0] issue_idx_reg;

  wire               mul_valid;
  wire [       35:0] mul_p;
  wire [  TAG_W-1:0] mul_tag;

  wire               accepted = mul_valid && live_reg[LAT-1];
  wire               out_part = mul_tag[IDX_W];
  wire [  IDX_W-1:0] out_idx = mul_tag[IDX_W-1:0];

  // per-part chain state
  wire [        1:0] req;
  wire [        1:0] grant;
  wire [        1:0] done;
  wire [   LO_W-1:0] step_lo;
  wire [   HI_W-1:0] step_hi;
  wire [2*IDX_W-1:0] entry;
  wire [       71:0] seed;
  wire [        1:0] part_wr_en;
  wire [   LO_W-1:0] wr_idx_lo;
  wire [   HI_W-1:0] wr_idx_hi;
  wire [       71:0] part_wr_data;

  wire               init_write = busy_reg && (init_reg != INIT_DONE);
  wire [  IDX_W-1:0] wr_idx = init_write ? {{(IDX_W - 1) {1'b0}}, init_reg == INIT_BASE} : out_idx;

  assign wr_idx_lo = wr_idx[LO_W-1:0];
  assign wr_idx_hi = wr_idx[HI_W-1:0];

  genvar part;

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      localparam integer SIZE_LOG = (part == 0) ? LO_W : HI_W;
      localparam [IDX_W:0] LAST_IDX = (1 << SIZE_LOG) - 1;

      reg [1:0] state_reg;
      reg [SPAN_W-1:0] span_reg;
      reg [IDX_W-1:0] step_reg;
      reg [35:0] seed_reg;

      wire [IDX_W:0] span_size = {{IDX_W{1'b0}}, 1'b1} << span_reg;
      wire [IDX_W:0] next_entry = span_size + {1'b0, step_reg};
      wire chain_round = (span_reg == CHAIN_SPAN);
      wire round_end = chain_round ? (next_entry == LAST_IDX) : ({1'b0, step_reg} == span_size);
      wire result_back = accepted && (out_part == part) && ({1'b0, out_idx} == (span_size << 1));

      assign req[part]  = busy_reg && (init_reg == INIT_DONE) && (state_reg == ST_ROUND);
      assign done[part] = (state_reg == ST_DONE);
      if (part == 0) begin : g_lo
        assign step_lo = step_reg;
      end else begin : g_hi
        assign step_hi = step_reg[HI_W-1:0];
      end
      assign entry[part*IDX_W+:IDX_W] = next_entry[IDX_W-1:0];
      assign seed[part*36+:36] = seed_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          state_reg <= ST_DONE;
          span_reg  <= {SPAN_W{1'b0}};
          step_reg  <= {IDX_W{1'b0}};
        end else if (start) begin
          state_reg <= ST_ROUND;
          span_reg  <= {SPAN_W{1'b0}};
          step_reg  <= {{(IDX_W - 1) {1'b0}}, 1'b1};
        end else begin
          case (state_reg)
            ST_ROUND: begin
              if (grant[part]) begin
                if (round_end) begin
                  state_reg <= chain_round ? ST_DONE : ST_WAIT;
                end else begin
                  step_reg <= step_reg + 1'b1;
                end
              end
            end
            ST_WAIT: begin
              if (result_back) begin
                state_reg <= ST_ROUND;
                span_reg  <= span_reg + 1'b1;
                step_reg  <= {{(IDX_W - 1) {1'b0}}, 1'b1};
              end
            end
            default: begin
              state_reg <= state_reg;
            end
          endcase
        end
      end

      // T[1] is the base, and every round's multiplier is the last entry of the round before
      always @(posedge clk) begin
        if (start) begin
          seed_reg <= (part == 0) ? sb_psi_inv : sb_psi_inv_hi;
        end else if (state_reg == ST_WAIT && result_back) begin
          seed_reg <= mul_p;
        end
      end

      // T[0] and T[1] first, then the multiplier results
      wire [35:0] init_data = (init_reg != INIT_BASE) ? one_reg
                            : ((part == 0) ? base_lo_reg : base_hi_reg);

      assign part_wr_en[part] = init_write || (accepted && out_part == part);
      assign part_wr_data[part*36+:36] = init_write ? init_data : mul_p;
    end
  endgenerate

  // one multiply a cycle, alternating when both tables ask
  reg prio_reg;

  assign grant[0] = req[0] && (!req[1] || !prio_reg);
  assign grant[1] = req[1] && (!req[0] || prio_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      prio_reg        <= 1'b0;
      issue_valid_reg <= 1'b0;
      live_reg        <= {LAT{1'b0}};
      init_reg        <= INIT_DONE;
      busy_reg        <= 1'b0;
    end else begin
      if (|grant) begin
        prio_reg <= grant[0];
      end
      issue_valid_reg <= |grant;
      live_reg        <= {live_reg[LAT-2:0], issue_valid_reg};
      if (start) begin
        init_reg <= INIT_ONE;
      end else if (init_reg != INIT_DONE) begin
        init_reg <= init_reg + 1'b1;
      end
      if (start) begin
        busy_reg <= 1'b1;
      end else if (&done && !issue_valid_reg && !(|live_reg)) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    issue_part_reg <= grant[1];
    issue_idx_reg  <= grant[1] ? entry[IDX_W+:IDX_W] : entry[0+:IDX_W];
  end

  // seed tables, one copy per lane and buffer
  localparam LO_DEPTH = 1 << LO_W;
  localparam HI_DEPTH = 1 << HI_W;

  wire [2*NUM_BF*WORD_W-1:0] lo_data;
  wire [2*NUM_BF*WORD_W-1:0] hi_data;

  genvar half;
  genvar lane;

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_buf
      for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_lane
        wire own = (lane == 0) && busy_reg && (sel_reg == half);
        wire lane_rd = rd_en && (rd_sel == half);
        wire write = busy_reg && (sel_reg == half);

        frs_ram_1r1w #(
            .WIDTH (WORD_W),
            .DEPTH (LO_DEPTH),
            .ADDR_W(LO_W)
        ) u_lo (
            .clk    (clk),
            .wr_en  (write && part_wr_en[0]),
            .wr_addr(wr_idx_lo),
            .wr_data(part_wr_data[0+:36]),
            .rd_en  (own ? grant[0] : lane_rd),
            .rd_addr(own ? step_lo : rd_lo_addr[lane*LO_W+:LO_W]),
            .rd_data(lo_data[(half*NUM_BF+lane)*WORD_W+:WORD_W])
        );

        frs_ram_1r1w #(
            .WIDTH (WORD_W),
            .DEPTH (HI_DEPTH),
            .ADDR_W(HI_W)
        ) u_hi (
            .clk    (clk),
            .wr_en  (write && part_wr_en[1]),
            .wr_addr(wr_idx_hi),
            .wr_data(part_wr_data[36+:36]),
            .rd_en  (own ? grant[1] : lane_rd),
            .rd_addr(own ? step_hi : rd_hi_addr[lane*HI_W+:HI_W]),
            .rd_data(hi_data[(half*NUM_BF+lane)*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  reg rd_sel_reg;

  always @(posedge clk) begin
    rd_sel_reg <= rd_sel;
  end

  assign rd_lo_data = rd_sel_reg ? lo_data[NUM_BF*WORD_W+:NUM_BF*WORD_W] : lo_data[0+:NUM_BF*WORD_W];
  assign rd_hi_data = rd_sel_reg ? hi_data[NUM_BF*WORD_W+:NUM_BF*WORD_W] : hi_data[0+:NUM_BF*WORD_W];

  // entry S + j is T[j] times T[S]
  wire [35:0] build_lo = lo_data[sel_reg*NUM_BF*WORD_W+:WORD_W];
  wire [35:0] build_hi = hi_data[sel_reg*NUM_BF*WORD_W+:WORD_W];

  frs_mont_mul #(
      .A_W  (36),
      .TAG_W(TAG_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid_reg),
      .in_a     (issue_part_reg ? build_hi : build_lo),
      .in_b     (issue_part_reg ? seed[36+:36] : seed[0+:36]),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   ({issue_part_reg, issue_idx_reg}),
      .out_valid(mul_valid),
      .out_p    (mul_p),
      .out_tag  (mul_tag)
  );

  assign sb_busy = busy_reg;

endmodule
