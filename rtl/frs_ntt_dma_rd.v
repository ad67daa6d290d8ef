`include "frs_ntt_defs.vh"

module frs_ntt_dma_rd #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input                          clk,
    input                          rst_n,
    output                         m_axi_arvalid,
    input                          m_axi_arready,
    output [  `FRS_NTT_AXI_AW-1:0] m_axi_araddr,
    output [                  7:0] m_axi_arlen,
    output [                  2:0] m_axi_arsize,
    output [                  1:0] m_axi_arburst,
    output [                  3:0] m_axi_arid,
    output [                  3:0] m_axi_arcache,
    output [                  2:0] m_axi_arprot,
    input                          m_axi_rvalid,
    output                         m_axi_rready,
    input  [  `FRS_NTT_AXI_DW-1:0] m_axi_rdata,
    input  [                  1:0] m_axi_rresp,
    input                          m_axi_rlast,
    input  [                  3:0] m_axi_rid,
    input                          rd_cmd_valid,
    output                         rd_cmd_ready,
    input  [  `FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    input  [                  1:0] rd_cmd_region,
    input  [  (LOG_N_MAX+1)/2-1:0] rd_cmd_word,
    input  [  `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    input  [ `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    output                         ld_valid,
    output [                  1:0] ld_region,
    output [  (LOG_N_MAX+1)/2-1:0] ld_word,
    output [                  1:0] ld_beat,
    output [  `FRS_NTT_AXI_DW-1:0] ld_data,
    input                          prm_cmd_valid,
    output                         prm_cmd_ready,
    input  [  `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    input  [                  5:0] prm_cmd_beats,
    output                         prm_valid,
    output [  `FRS_NTT_AXI_DW-1:0] prm_data,
    output [  `FRS_NTT_LIMB_W-1:0] q_limb,
    input  [   `FRS_NTT_RES_W-1:0] q_value,
    output                         rd_err_valid,
    output [`FRS_NTT_STATUS_W-1:0] rd_err_status,
    output [                  1:0] rd_err_resp,
    output [  `FRS_NTT_LIMB_W-1:0] rd_err_limb,
    output [ `FRS_NTT_PHASE_W-1:0] rd_err_phase,
    input                          stop,
    output                         rd_idle
);

  localparam AW = `FRS_NTT_AXI_AW;
  localparam WORD_W = (LOG_N_MAX + 1) / 2;
  localparam DW = `FRS_NTT_AXI_DW;
  localparam RES_W = `FRS_NTT_RES_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam PHASE_W = `FRS_NTT_PHASE_W;
  localparam WORDS = `FRS_NTT_BEAT_WORDS;
  localparam HALF_W = RES_W / 2;
  localparam HIGH_W = 64 - RES_W;

  // 40-bit addresses are kept as a 4 KiB page and a beat offset within it
  localparam PAGE_W = AW - 12;
  localparam OFFSET_W = 7;
  localparam LEN_W = 5;
  localparam [OFFSET_W:0] PAGE_BEATS = 8'd128;
  localparam [LEN_W-1:0] PRM_BURST_MAX = `FRS_NTT_PRM_BURST_MAX;

  // window in beats, one burst a segment
  localparam SEG_BEATS = NUM_LANES / WORDS;
  localparam WINDOW = `FRS_NTT_RD_WINDOW;
  localparam WINDOW_W = $clog2(WINDOW) + 1;
  localparam integer SEG_LIMIT_INT = WINDOW - SEG_BEATS;
  localparam integer PRM_LIMIT_INT = WINDOW - `FRS_NTT_PRM_BURST_MAX;
  localparam [WINDOW_W-1:0] SEG_LIMIT = SEG_LIMIT_INT[WINDOW_W-1:0];
  localparam [WINDOW_W-1:0] PRM_LIMIT = PRM_LIMIT_INT[WINDOW_W-1:0];
  localparam integer SEG_LEN_INT = SEG_BEATS - 1;
  localparam [3:0] SEG_ARLEN = SEG_LEN_INT[3:0];
  localparam [WINDOW_W-1:0] SEG_BEATS_WIDE = SEG_BEATS[WINDOW_W-1:0];

  // burst tags: kind, region, word, limb, phase, last beat
  localparam TAG_W = 1 + 2 + WORD_W + LIMB_W + PHASE_W + 4;
  localparam CMD_W = AW - 5 + 2 + WORD_W + LIMB_W + PHASE_W;
  localparam TAG_DEPTH = WINDOW / SEG_BEATS;
  localparam TAG_CNT_W = $clog2(TAG_DEPTH) + 1;
  localparam TAG_AW = $clog2(TAG_DEPTH);
  localparam HEAD_W = LIMB_W + 4;
  localparam SIDE_W = TAG_W - HEAD_W;

  // inputs the engine does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] unused_addr = prm_cmd_addr[4:0];
  wire [4:0] unused_seg_addr = rd_cmd_addr[4:0];
  wire unused_rlast = m_axi_rlast;
  wire [3:0] unused_rid = m_axi_rid;
  wire [TAG_CNT_W-1:0] tag_level;
  wire [1:0] cmd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  reg run_reg;

  // parameter command being split into bursts
  reg prm_busy_reg;
  reg prm_busy_next;
  reg [PAGE_W-1:0] prm_page_reg;
  reg [PAGE_W-1:0] prm_page_next;
  reg [OFFSET_W-1:0] prm_offset_reg;
  reg [OFFSET_W-1:0] prm_offset_next;
  reg [5:0] prm_left_reg;
  reg [5:0] prm_left_next;

  // read address channel and beats in flight
  reg arvalid_reg;
  reg arvalid_next;
  reg [AW-1:0] araddr_reg;
  reg [3:0] arlen_reg;
  reg [WINDOW_W-1:0] inflight_reg;
  reg [WINDOW_W-1:0] inflight_next;

  reg [3:0] r_beat_reg;

  // beat pipeline: capture, compare
  reg s1_valid_reg;
  reg [DW-1:0] s1_data_reg;
  reg [1:0] s1_resp_reg;
  reg [1:0] s1_beat_reg;
  reg [LIMB_W-1:0] s1_limb_reg;

  reg s2_valid_reg;
  reg [DW-1:0] s2_data_reg;
  reg [WORDS-1:0] s2_high_zero_reg;
  reg [WORDS-1:0] s2_hi_lt_reg;
  reg [WORDS-1:0] s2_hi_eq_reg;
  reg [WORDS-1:0] s2_lo_lt_reg;
  reg [1:0] s2_resp_reg;
  reg s2_param_reg;
  reg [1:0] s2_region_reg;
  reg [WORD_W-1:0] s2_word_reg;
  reg [1:0] s2_beat_reg;
  reg [LIMB_W-1:0] s2_limb_reg;
  reg [PHASE_W-1:0] s2_phase_reg;

  reg err_valid_reg;
  reg [`FRS_NTT_STATUS_W-1:0] err_status_reg;
  reg [1:0] err_resp_reg;
  reg [LIMB_W-1:0] err_limb_reg;
  reg [PHASE_W-1:0] err_phase_reg;

  wire tag_full;
  wire tag_empty;
  wire [HEAD_W-1:0] tag_head;
  wire [SIDE_W-1:0] side_data;
  reg [TAG_AW-1:0] side_wr_ptr_reg;
  reg [TAG_AW-1:0] side_rd_ptr_reg;

  // next parameter burst: up to 16 beats, never past the 4 KiB page
  wire [OFFSET_W:0] split_room = PAGE_BEATS - {1'b0, prm_offset_reg};
  wire [LEN_W-1:0] split_len_left = (prm_left_reg < {1'b0, PRM_BURST_MAX}) ?
      prm_left_reg[LEN_W-1:0] : PRM_BURST_MAX;
  wire split_room_short = (split_room < {3'd0, split_len_left});
  wire [LEN_W-1:0] split_len = split_room_short ? split_room[LEN_W-1:0] : split_len_left;
  wire [OFFSET_W:0] split_offset_sum = {1'b0, prm_offset_reg} + {3'd0, split_len};
  wire [3:0] split_arlen = split_len[3:0] - 1'b1;

  // segment commands wait in a two-entry queue, which keeps ARREADY out of rd_cmd_ready
  wire cmd_full;
  wire cmd_empty;
  wire [CMD_W-1:0] cmd_head;
  wire cmd_take = rd_cmd_valid && rd_cmd_ready;
  wire prm_take = prm_cmd_valid && prm_cmd_ready;

  assign rd_cmd_ready  = run_reg && !stop && !prm_busy_reg && !cmd_full;
  assign prm_cmd_ready = run_reg && !stop && !prm_busy_reg;

  // issue: queued segments first, then the parameter read, so bursts keep command order
  wire ar_free = !arvalid_reg || m_axi_arready;
  wire issue_open = run_reg && !stop && ar_free && !tag_full;
  wire seg_issue = !cmd_empty && issue_open && (inflight_reg <= SEG_LIMIT);
  wire prm_issue = prm_busy_reg && cmd_empty && issue_open && (inflight_reg <= PRM_LIMIT);
  wire ar_load = prm_issue || seg_issue;
  wire cmd_pop = seg_issue || (stop && !cmd_empty);

  frs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_take),
      .push_data({rd_cmd_addr[AW-1:5], rd_cmd_region, rd_cmd_word, rd_cmd_limb, rd_cmd_phase}),
      .full     (cmd_full),
      .pop      (cmd_pop),
      .pop_data (cmd_head),
      .empty    (cmd_empty),
      .level    (cmd_level)
  );

  wire [TAG_W-1:0] seg_tag = {1'b0, cmd_head[CMD_W-AW+4:0], SEG_ARLEN};
  wire [TAG_W-1:0] prm_tag = {
    1'b1, 2'd0, {WORD_W{1'b0}}, {LIMB_W{1'b0}}, `FRS_NTT_PH_PARAM, split_arlen
  };
  // a load while the splitter waits on an empty queue is always a parameter burst
  wire [WINDOW_W-1:0] load_beats = (prm_busy_reg && cmd_empty) ?
      {{(WINDOW_W - LEN_W) {1'b0}}, split_len} : SEG_BEATS_WIDE;

  // r channel
  wire r_take = m_axi_rvalid && run_reg && !tag_empty;
  wire [LIMB_W-1:0] head_limb = tag_head[HEAD_W-1:4];
  wire [3:0] head_arlen = tag_head[3:0];
  wire head_done = (r_beat_reg == head_arlen);
  wire tag_pop = r_take && head_done;

  // Limb and length of a burst are needed with its beat and sit in a fifo. The
  // rest of the tag is read from a ring a cycle later, so that the fifo of a
  // 4-lane build stays under the flop-array limit of synthesis.
  wire [TAG_W-1:0] issue_tag = prm_issue ? prm_tag : seg_tag;

  frs_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(TAG_DEPTH),
      .CNT_W(TAG_CNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_load),
      .push_data({issue_tag[4+PHASE_W+:LIMB_W], issue_tag[3:0]}),
      .full     (tag_full),
      .pop      (tag_pop),
      .pop_data (tag_head),
      .empty    (tag_empty),
      .level    (tag_level)
  );

  frs_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (TAG_DEPTH),
      .ADDR_W(TAG_AW)
  ) u_tag_side (
      .clk    (clk),
      .wr_en  (ar_load),
      .wr_addr(side_wr_ptr_reg),
      .wr_data({issue_tag[TAG_W-1-:3+WORD_W], issue_tag[4+:PHASE_W]}),
      .rd_en  (r_take),
      .rd_addr(side_rd_ptr_reg),
      .rd_data(side_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      side_wr_ptr_reg <= {TAG_AW{1'b0}};
      side_rd_ptr_reg <= {TAG_AW{1'b0}};
    end else begin
      if (ar_load) begin
        side_wr_ptr_reg <= side_wr_ptr_reg + 1'b1;
      end
      if (tag_pop) begin
        side_rd_ptr_reg <= side_rd_ptr_reg + 1'b1;
      end
    end
  end

  wire s1_param = side_data[SIDE_W-1];
  wire [1:0] s1_region = side_data[SIDE_W-2-:2];
  wire [WORD_W-1:0] s1_word = side_data[PHASE_W+:WORD_W];
  wire [PHASE_W-1:0] s1_phase = side_data[PHASE_W-1:0];

  // parameter splitter
  always @(*) begin
    prm_busy_next   = prm_busy_reg;
    prm_page_next   = prm_page_reg;
    prm_offset_next = prm_offset_reg;
    prm_left_next   = prm_left_reg;
    if (stop) begin
      prm_busy_next = 1'b0;
    end else if (prm_take) begin
      prm_busy_next   = (prm_cmd_beats != 6'd0);
      prm_page_next   = prm_cmd_addr[AW-1:12];
      prm_offset_next = prm_cmd_addr[11:5];
      prm_left_next   = prm_cmd_beats;
    end else if (prm_issue) begin
      prm_busy_next   = (prm_left_reg != {1'b0, split_len});
      prm_page_next   = split_offset_sum[OFFSET_W] ? prm_page_reg + 1'b1 : prm_page_reg;
      prm_offset_next = split_offset_sum[OFFSET_W-1:0];
      prm_left_next   = prm_left_reg - {1'b0, split_len};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prm_busy_reg <= 1'b0;
    end else begin
      prm_busy_reg <= prm_busy_next;
    end
    prm_page_reg   <= prm_page_next;
    prm_offset_reg <= prm_offset_next;
    prm_left_reg   <= prm_left_next;
  end

  // read address channel and beats in flight, with the sums formed ahead of
  // ARREADY and RVALID, which only select one
  wire [WINDOW_W-1:0] inflight_load = inflight_reg + load_beats;
  wire [WINDOW_W-1:0] inflight_load_less = inflight_reg + load_beats - 1'b1;
  wire [WINDOW_W-1:0] inflight_less = inflight_reg - 1'b1;
  wire [1:0] inflight_step = {ar_load, r_take};

  always @(*) begin
    arvalid_next = arvalid_reg;
    if (ar_load) begin
      arvalid_next = 1'b1;
    end else if (m_axi_arready) begin
      arvalid_next = 1'b0;
    end

    case (inflight_step)
      2'b11:   inflight_next = inflight_load_less;
      2'b10:   inflight_next = inflight_load;
      2'b01:   inflight_next = inflight_less;
      default: inflight_next = inflight_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg      <= 1'b0;
      arvalid_reg  <= 1'b0;
      inflight_reg <= {WINDOW_W{1'b0}};
      r_beat_reg   <= 4'd0;
    end else begin
      run_reg      <= 1'b1;
      arvalid_reg  <= arvalid_next;
      inflight_reg <= inflight_next;
      if (r_take) begin
        r_beat_reg <= head_done ? 4'd0 : r_beat_reg + 1'b1;
      end
    end
    if (prm_issue) begin
      araddr_reg <= {prm_page_reg, prm_offset_reg, 5'd0};
      arlen_reg  <= split_arlen;
    end else if (seg_issue) begin
      araddr_reg <= {cmd_head[CMD_W-1-:AW-5], 5'd0};
      arlen_reg  <= SEG_ARLEN;
    end
  end

  // capture, with q of the head limb looked up in the same cycle
  assign q_limb = head_limb;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= r_take && !stop;
    end
    if (r_take) begin
      s1_data_reg <= m_axi_rdata;
      s1_resp_reg <= m_axi_rresp;
      s1_beat_reg <= r_beat_reg[1:0];
      s1_limb_reg <= head_limb;
    end
  end

  // range compare in 18-bit halves to meet the cycle
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && !stop;
    end
    for (k = 0; k < WORDS; k = k + 1) begin
      s2_high_zero_reg[k] <= (s1_data_reg[64*k+RES_W+:HIGH_W] == {HIGH_W{1'b0}});
      s2_hi_lt_reg[k] <= (s1_data_reg[64*k+HALF_W+:HALF_W] < q_value[RES_W-1:HALF_W]);
      s2_hi_eq_reg[k] <= (s1_data_reg[64*k+HALF_W+:HALF_W] == q_value[RES_W-1:HALF_W]);
      s2_lo_lt_reg[k] <= (s1_data_reg[64*k+:HALF_W] < q_value[HALF_W-1:0]);
    end
    s2_data_reg   <= s1_data_reg;
    s2_resp_reg   <= s1_resp_reg;
    s2_param_reg  <= s1_param;
    s2_region_reg <= s1_region;
    s2_word_reg   <= s1_word;
    s2_beat_reg   <= s1_beat_reg;
    s2_limb_reg   <= s1_limb_reg;
    s2_phase_reg  <= s1_phase;
  end

  // error report, without a range check of a beat with an error response
  wire [WORDS-1:0] s2_word_ok = s2_high_zero_reg & (s2_hi_lt_reg | (s2_hi_eq_reg & s2_lo_lt_reg));
  wire s2_bus_bad = s2_resp_reg[1];
  wire s2_range_bad = !s2_param_reg && !s2_bus_bad && !(&s2_word_ok);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= s2_valid_reg && !stop && (s2_bus_bad || s2_range_bad);
    end
    err_status_reg <= s2_bus_bad ? `FRS_NTT_ST_BUS_ERROR : `FRS_NTT_ST_INPUT_RANGE;
    err_resp_reg   <= s2_bus_bad ? s2_resp_reg : 2'd0;
    err_limb_reg   <= s2_limb_reg;
    err_phase_reg  <= s2_phase_reg;
  end

  // outputs
  wire out_valid = s2_valid_reg && !stop;

  assign ld_valid = out_valid && !s2_param_reg;
  assign ld_region = s2_region_reg;
  assign ld_word = s2_word_reg;
  assign ld_beat = s2_beat_reg;
  assign ld_data = s2_data_reg;

  assign prm_valid = out_valid && s2_param_reg;
  assign prm_data = s2_data_reg;

  assign rd_err_valid = err_valid_reg && !stop;
  assign rd_err_status = err_status_reg;
  assign rd_err_resp = err_resp_reg;
  assign rd_err_limb = err_limb_reg;
  assign rd_err_phase = err_phase_reg;

  assign rd_idle = !prm_busy_reg && cmd_empty && !arvalid_reg && (inflight_reg == {WINDOW_W{1'b0}}) &&
      !s1_valid_reg && !s2_valid_reg && !err_valid_reg;

  // axi constants
  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_araddr = araddr_reg;
  assign m_axi_arlen = {4'd0, arlen_reg};
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arid = 4'd0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;
  assign m_axi_rready = run_reg;

endmodule
