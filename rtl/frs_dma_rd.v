`include "frs_defs.vh"

module frs_dma_rd #(
    parameter LOG_N_MAX = 16
) (
    input                     clk,
    input                     rst_n,
    output                    m_axi_arvalid,
    input                     m_axi_arready,
    output [ `FRS_AXI_AW-1:0] m_axi_araddr,
    output [             7:0] m_axi_arlen,
    output [             2:0] m_axi_arsize,
    output [             1:0] m_axi_arburst,
    output [             3:0] m_axi_arid,
    output [             3:0] m_axi_arcache,
    output [             2:0] m_axi_arprot,
    input                     m_axi_rvalid,
    output                    m_axi_rready,
    input  [ `FRS_AXI_DW-1:0] m_axi_rdata,
    input  [             1:0] m_axi_rresp,
    input                     m_axi_rlast,
    input  [             3:0] m_axi_rid,
    input                     cmd_valid,
    output                    cmd_ready,
    input  [ `FRS_AXI_AW-1:0] cmd_addr,
    input  [            16:0] cmd_words,
    input  [            35:0] cmd_q,
    input                     cmd_dest,
    input                     cmd_half,
    input  [  `FRS_LVL_W-1:0] cmd_row,
    input  [            16:0] load_limit,
    output                    ld_valid,
    output                    ld_half,
    output [   LOG_N_MAX-1:0] ld_addr,
    output [4*`FRS_RES_W-1:0] ld_data,
    output                    tw_valid,
    output                    tw_half,
    output [  `FRS_LVL_W-1:0] tw_row,
    output [             7:0] tw_col,
    output [4*`FRS_RES_W-1:0] tw_data,
    output                    tw_row_done,
    output                    seg_done,
    output                    seg_dest,
    output                    seg_half,
    output [  `FRS_LVL_W-1:0] seg_row,
    output                    err_valid,
    output [             1:0] err_resp,
    output                    range_err,
    input                     stop,
    output                    idle
);

  localparam AW = `FRS_AXI_AW;
  localparam RES_W = `FRS_RES_W;
  localparam LVL_W = `FRS_LVL_W;
  localparam WORDS = `FRS_BEAT_WORDS;
  localparam HALF_W = RES_W / 2;
  localparam WORD_W = `FRS_WORD_W;
  localparam HIGH_W = WORD_W - RES_W;

  // 40-bit addresses are kept as a 4 KB page and a beat offset within it
  localparam PAGE_W = AW - 12;
  localparam OFFSET_W = 7;
  localparam BEAT_W = 15;
  localparam LEN_W = 5;
  localparam IDX_W = LOG_N_MAX - 2;

  localparam [LEN_W-1:0] BURST_MAX = `FRS_BURST_MAX;
  localparam [OFFSET_W:0] PAGE_BEATS = 8'd128;
  localparam [4:0] OUTSTANDING = `FRS_RD_OUTSTANDING;

  // return queue entry: q, last beat index, destination, half, row
  localparam TRACK_W = RES_W + BEAT_W + 2 + LVL_W;
  localparam TRACK_DEPTH = `FRS_RD_OUTSTANDING;

  // inputs the engine does not use: address bits below a beat, word count
  // bits below a beat, and RID, which is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] unused_addr = cmd_addr[4:0];
  wire [1:0] unused_words = cmd_words[1:0];
  wire [3:0] unused_rid = m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

  reg run_reg;

  // issue cursor of the command being split into bursts
  reg issue_busy_reg;
  reg issue_busy_next;
  reg [PAGE_W-1:0] issue_page_reg;
  reg [PAGE_W-1:0] issue_page_next;
  reg [OFFSET_W-1:0] issue_offset_reg;
  reg [OFFSET_W-1:0] issue_offset_next;
  reg [BEAT_W-1:0] issue_left_reg;
  reg [BEAT_W-1:0] issue_left_next;
  reg [BEAT_W-1:0] issue_beat_reg;
  reg [BEAT_W-1:0] issue_beat_next;
  reg issue_gated_reg;
  reg issue_gated_next;

  // burst waiting for the load gate
  reg burst_valid_reg;
  reg burst_valid_next;
  reg [PAGE_W-1:0] burst_page_reg;
  reg [OFFSET_W-1:0] burst_offset_reg;
  reg [3:0] burst_arlen_reg;
  reg [BEAT_W-1:0] burst_end_reg;
  reg burst_gated_reg;

  // read address channel
  reg arvalid_reg;
  reg arvalid_next;
  reg [AW-1:0] araddr_reg;
  reg [3:0] arlen_reg;
  reg [4:0] inflight_reg;
  reg [4:0] inflight_next;

  // return side
  reg [BEAT_W-1:0] r_beat_reg;
  reg [BEAT_W-1:0] r_beat_next;

  // beat pipeline: capture, compare, output
  reg s1_valid_reg;
  reg [`FRS_AXI_DW-1:0] s1_data_reg;
  reg [1:0] s1_resp_reg;
  reg [RES_W-1:0] s1_q_reg;
  reg [IDX_W-1:0] s1_beat_reg;
  reg s1_last_reg;
  reg s1_dest_reg;
  reg s1_half_reg;
  reg [LVL_W-1:0] s1_row_reg;

  reg s2_valid_reg;
  reg [WORDS*RES_W-1:0] s2_data_reg;
  reg [WORDS-1:0] s2_high_zero_reg;
  reg [WORDS-1:0] s2_hi_lt_reg;
  reg [WORDS-1:0] s2_hi_eq_reg;
  reg [WORDS-1:0] s2_lo_lt_reg;
  reg [1:0] s2_resp_reg;
  reg [IDX_W-1:0] s2_beat_reg;
  reg s2_last_reg;
  reg s2_dest_reg;
  reg s2_half_reg;
  reg [LVL_W-1:0] s2_row_reg;

  reg s3_valid_reg;
  reg s3_err_reg;
  reg s3_range_reg;
  reg [WORDS*RES_W-1:0] s3_data_reg;
  reg [1:0] s3_resp_reg;
  reg [IDX_W-1:0] s3_beat_reg;
  reg s3_last_reg;
  reg s3_dest_reg;
  reg s3_half_reg;
  reg [LVL_W-1:0] s3_row_reg;

  // command handshake, and the queue of commands whose beats are awaited
  wire track_full;
  wire track_empty;
  wire [TRACK_W-1:0] track_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] track_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [BEAT_W-1:0] cmd_beats = cmd_words[16:2];
  wire cmd_take = cmd_valid && cmd_ready;
  wire track_push = cmd_take && (cmd_beats != {BEAT_W{1'b0}});

  // load_limit applies to the command taken last, so the next command waits
  // until every burst of the current one has passed the gate
  assign cmd_ready = run_reg && !issue_busy_reg && !burst_valid_reg && !track_full && !stop;

  // next burst of the command: up to 16 beats, never past the 4 KB page
  wire [OFFSET_W:0] split_room = PAGE_BEATS - {1'b0, issue_offset_reg};
  wire [LEN_W-1:0] split_len_left = (issue_left_reg < {{(BEAT_W - LEN_W) {1'b0}}, BURST_MAX}) ?
      issue_left_reg[LEN_W-1:0] : BURST_MAX;
  wire split_room_short = (split_room < {3'd0, split_len_left});
  wire [LEN_W-1:0] split_len = split_room_short ? split_room[LEN_W-1:0] : split_len_left;
  wire [OFFSET_W:0] split_offset_sum = {1'b0, issue_offset_reg} + {3'd0, split_len};
  wire [BEAT_W-1:0] split_len_wide = {{(BEAT_W - LEN_W) {1'b0}}, split_len};

  // load gate and outstanding limit
  wire [16:0] burst_end_word = {burst_end_reg, 2'b00};
  wire burst_open = !burst_gated_reg || (burst_end_word <= load_limit);
  wire ar_free = !arvalid_reg || m_axi_arready;
  wire burst_take = burst_valid_reg && burst_open && ar_free && (inflight_reg < OUTSTANDING) &&
      !stop;
  wire split_take = issue_busy_reg && (!burst_valid_reg || burst_take) && !stop;

  // r channel
  wire r_take = m_axi_rvalid && run_reg;
  wire r_last_burst = r_take && m_axi_rlast;
  wire r_keep = r_take && !stop && !track_empty;

  wire [RES_W-1:0] head_q = track_head[TRACK_W-1-:RES_W];
  wire [BEAT_W-1:0] head_last = track_head[LVL_W+2+:BEAT_W];
  wire head_dest = track_head[LVL_W+1];
  wire head_half = track_head[LVL_W];
  wire [LVL_W-1:0] head_row = track_head[LVL_W-1:0];
  wire head_done = (r_beat_reg == head_last);

  // the queue is emptied while stopped, since the dropped beats never finish it
  wire track_pop = (r_keep && head_done) || (stop && !track_empty);

  frs_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH),
      .CNT_W(5)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (track_push),
      .push_data({cmd_q, cmd_beats - 1'b1, cmd_dest, cmd_half, cmd_row}),
      .full     (track_full),
      .pop      (track_pop),
      .pop_data (track_head),
      .empty    (track_empty),
      .level    (track_level)
  );

  // issue cursor
  always @(*) begin
    issue_busy_next   = issue_busy_reg;
    issue_page_next   = issue_page_reg;
    issue_offset_next = issue_offset_reg;
    issue_left_next   = issue_left_reg;
    issue_beat_next   = issue_beat_reg;
    issue_gated_next  = issue_gated_reg;

    if (stop) begin
      issue_busy_next = 1'b0;
    end else if (cmd_take) begin
      issue_busy_next   = (cmd_beats != {BEAT_W{1'b0}});
      issue_page_next   = cmd_addr[AW-1:12];
      issue_offset_next = cmd_addr[11:5];
      issue_left_next   = cmd_beats;
      issue_beat_next   = {BEAT_W{1'b0}};
      issue_gated_next  = (cmd_dest == `FRS_DEST_POLY);
    end else if (split_take) begin
      issue_busy_next   = (issue_left_reg != split_len_wide);
      issue_page_next   = split_offset_sum[OFFSET_W] ? issue_page_reg + 1'b1 : issue_page_reg;
      issue_offset_next = split_offset_sum[OFFSET_W-1:0];
      issue_left_next   = issue_left_reg - split_len_wide;
      issue_beat_next   = issue_beat_reg + split_len_wide;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_reg <= 1'b0;
    end else begin
      issue_busy_reg <= issue_busy_next;
    end
    issue_page_reg   <= issue_page_next;
    issue_offset_reg <= issue_offset_next;
    issue_left_reg   <= issue_left_next;
    issue_beat_reg   <= issue_beat_next;
    issue_gated_reg  <= issue_gated_next;
  end

  // burst stage
  always @(*) begin
    burst_valid_next = burst_valid_reg;
    if (stop) begin
      burst_valid_next = 1'b0;
    end else if (split_take) begin
      burst_valid_next = 1'b1;
    end else if (burst_take) begin
      burst_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= 1'b0;
    end else begin
      burst_valid_reg <= burst_valid_next;
    end
    if (split_take) begin
      burst_page_reg <= issue_page_reg;
      burst_offset_reg <= issue_offset_reg;
      burst_arlen_reg <= split_len[3:0] - 1'b1;
      burst_end_reg <= issue_beat_reg + split_len_wide;
      burst_gated_reg <= issue_gated_reg;
    end
  end

  // read address channel and bursts in flight
  always @(*) begin
    arvalid_next = arvalid_reg;
    if (burst_take) begin
      arvalid_next = 1'b1;
    end else if (m_axi_arready) begin
      arvalid_next = 1'b0;
    end

    inflight_next = inflight_reg;
    if (burst_take && !r_last_burst) begin
      inflight_next = inflight_reg + 1'b1;
    end else if (!burst_take && r_last_burst) begin
      inflight_next = inflight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg      <= 1'b0;
      arvalid_reg  <= 1'b0;
      inflight_reg <= 5'd0;
    end else begin
      run_reg      <= 1'b1;
      arvalid_reg  <= arvalid_next;
      inflight_reg <= inflight_next;
    end
    if (burst_take) begin
      araddr_reg <= {burst_page_reg, burst_offset_reg, 5'd0};
      arlen_reg  <= burst_arlen_reg;
    end
  end

  // beat position within the command
  always @(*) begin
    r_beat_next = r_beat_reg;
    if (stop) begin
      r_beat_next = {BEAT_W{1'b0}};
    end else if (r_keep) begin
      r_beat_next = head_done ? {BEAT_W{1'b0}} : r_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      r_beat_reg <= r_beat_next;
    end
  end

  // capture
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= r_keep;
    end
    if (r_keep) begin
      s1_data_reg <= m_axi_rdata;
      s1_resp_reg <= m_axi_rresp;
      s1_q_reg    <= head_q;
      s1_beat_reg <= r_beat_reg[IDX_W-1:0];
      s1_last_reg <= head_done;
      s1_dest_reg <= head_dest;
      s1_half_reg <= head_half;
      s1_row_reg  <= head_row;
    end
  end

  // range compare, split in halves of 18 bits to meet the cycle
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && !stop;
    end
    for (k = 0; k < WORDS; k = k + 1) begin
      s2_data_reg[RES_W*k+:RES_W] <= s1_data_reg[WORD_W*k+:RES_W];
      s2_high_zero_reg[k] <= (s1_data_reg[WORD_W*k+RES_W+:HIGH_W] == {HIGH_W{1'b0}});
      s2_hi_lt_reg[k] <= (s1_data_reg[WORD_W*k+HALF_W+:HALF_W] < s1_q_reg[RES_W-1:HALF_W]);
      s2_hi_eq_reg[k] <= (s1_data_reg[WORD_W*k+HALF_W+:HALF_W] == s1_q_reg[RES_W-1:HALF_W]);
      s2_lo_lt_reg[k] <= (s1_data_reg[WORD_W*k+:HALF_W] < s1_q_reg[HALF_W-1:0]);
    end
    s2_resp_reg <= s1_resp_reg;
    s2_beat_reg <= s1_beat_reg;
    s2_last_reg <= s1_last_reg;
    s2_dest_reg <= s1_dest_reg;
    s2_half_reg <= s1_half_reg;
    s2_row_reg  <= s1_row_reg;
  end

  wire [WORDS-1:0] s2_word_ok = s2_high_zero_reg & (s2_hi_lt_reg | (s2_hi_eq_reg & s2_lo_lt_reg));

  // output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_err_reg   <= 1'b0;
      s3_range_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg && !stop;
      s3_err_reg   <= s2_valid_reg && !stop && s2_resp_reg[1];
      s3_range_reg <= s2_valid_reg && !stop && !(&s2_word_ok);
    end
    s3_data_reg <= s2_data_reg;
    s3_resp_reg <= s2_resp_reg;
    s3_beat_reg <= s2_beat_reg;
    s3_last_reg <= s2_last_reg;
    s3_dest_reg <= s2_dest_reg;
    s3_half_reg <= s2_half_reg;
    s3_row_reg  <= s2_row_reg;
  end

  wire out_valid = s3_valid_reg && !stop;

  assign ld_valid = out_valid && (s3_dest_reg == `FRS_DEST_POLY);
  assign ld_half = s3_half_reg;
  assign ld_addr = {s3_beat_reg, 2'b00};
  assign ld_data = s3_data_reg;

  assign tw_valid = out_valid && (s3_dest_reg == `FRS_DEST_TILE);
  assign tw_half = s3_half_reg;
  assign tw_row = s3_row_reg;
  assign tw_col = {s3_beat_reg[5:0], 2'b00};
  assign tw_data = s3_data_reg;
  assign tw_row_done = tw_valid && s3_last_reg;

  assign seg_done = out_valid && s3_last_reg;
  assign seg_dest = s3_dest_reg;
  assign seg_half = s3_half_reg;
  assign seg_row = s3_row_reg;

  assign err_valid = s3_err_reg && !stop;
  assign err_resp = s3_resp_reg;
  assign range_err = s3_range_reg && !stop;

  assign idle = !issue_busy_reg && !burst_valid_reg && !arvalid_reg && (inflight_reg == 5'd0) &&
      track_empty && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg;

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
