`include "frs_defs.vh"

module frs_dma_wr (
    input                      clk,
    input                      rst_n,
    output                     m_axi_awvalid,
    input                      m_axi_awready,
    output [  `FRS_AXI_AW-1:0] m_axi_awaddr,
    output [              7:0] m_axi_awlen,
    output [              2:0] m_axi_awsize,
    output [              1:0] m_axi_awburst,
    output [              3:0] m_axi_awid,
    output [              3:0] m_axi_awcache,
    output [              2:0] m_axi_awprot,
    output                     m_axi_wvalid,
    input                      m_axi_wready,
    output [  `FRS_AXI_DW-1:0] m_axi_wdata,
    output [`FRS_AXI_DW/8-1:0] m_axi_wstrb,
    output                     m_axi_wlast,
    input                      m_axi_bvalid,
    output                     m_axi_bready,
    input  [              1:0] m_axi_bresp,
    input  [              3:0] m_axi_bid,
    input                      cmd_valid,
    output                     cmd_ready,
    input  [  `FRS_AXI_AW-1:0] cmd_addr,
    input  [             17:0] cmd_beats,
    input                      cmd_src,
    input                      ul_valid,
    output                     ul_ready,
    input  [ 4*`FRS_RES_W-1:0] ul_data,
    input                      pk_valid,
    output                     pk_ready,
    input  [  `FRS_AXI_DW-1:0] pk_data,
    output                     err_valid,
    output [              1:0] err_resp,
    input                      stop,
    output                     idle
);

  localparam AW = `FRS_AXI_AW;
  localparam DW = `FRS_AXI_DW;
  localparam RES_W = `FRS_RES_W;
  localparam WORD_W = `FRS_WORD_W;
  localparam WORDS = `FRS_BEAT_WORDS;

  // 40-bit addresses are kept as a 4 KB page and a beat offset within it
  localparam PAGE_W = AW - 12;
  localparam OFFSET_W = 7;
  localparam CNT_W = 18;
  localparam LEN_W = 5;

  localparam [LEN_W-1:0] BURST_MAX = `FRS_BURST_MAX;
  localparam [OFFSET_W:0] PAGE_BEATS = 8'd128;
  localparam [3:0] OUTSTANDING_MAX = `FRS_WR_OUTSTANDING;

  // beat buffer, four bursts deep
  localparam BUFFER_DEPTH = 64;
  localparam BUFFER_AW = 6;
  localparam BUFFER_CNT_W = 7;

  // planned bursts: page, offset, length - 1
  localparam PLAN_W = PAGE_W + OFFSET_W + 4;
  localparam PLAN_DEPTH = 4;
  localparam W_LEN_DEPTH = `FRS_WR_OUTSTANDING;

  // address bits below a beat are zero for every job, and BID is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] unused_addr = cmd_addr[4:0];
  wire [3:0] unused_bid = m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  reg run_reg;

  // source side of the command
  reg fill_busy_reg;
  reg fill_busy_next;
  reg fill_src_reg;
  reg fill_src_next;
  reg [CNT_W-1:0] fill_left_reg;
  reg [CNT_W-1:0] fill_left_next;

  // burst planner of the command
  reg plan_busy_reg;
  reg plan_busy_next;
  reg [PAGE_W-1:0] plan_page_reg;
  reg [PAGE_W-1:0] plan_page_next;
  reg [OFFSET_W-1:0] plan_offset_reg;
  reg [OFFSET_W-1:0] plan_offset_next;
  reg [CNT_W-1:0] plan_left_reg;
  reg [CNT_W-1:0] plan_left_next;

  // staged source beat
  reg stage_valid_reg;
  reg [DW-1:0] stage_data_reg;

  // buffer bookkeeping
  reg [BUFFER_AW-1:0] wr_ptr_reg;
  reg [BUFFER_AW-1:0] wr_ptr_next;
  reg [BUFFER_AW-1:0] rd_ptr_reg;
  reg [BUFFER_CNT_W-1:0] used_reg;
  reg [BUFFER_CNT_W-1:0] used_next;
  reg [BUFFER_CNT_W-1:0] held_reg;
  reg [BUFFER_CNT_W-1:0] held_next;

  // write address channel and bursts in flight
  reg awvalid_reg;
  reg awvalid_next;
  reg [AW-1:0] awaddr_reg;
  reg [3:0] awlen_reg;
  reg [3:0] outstanding_reg;
  reg [3:0] outstanding_next;

  // write data channel
  reg wvalid_reg;
  reg wvalid_next;
  reg wlast_reg;
  reg [3:0] w_beat_reg;

  reg err_valid_reg;
  reg [1:0] err_resp_reg;

  wire plan_full;
  wire plan_empty;
  wire [PLAN_W-1:0] plan_head;
  wire w_len_empty;
  wire [3:0] w_len_head;

  // the length queue holds one entry per burst in flight, so it is never full
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] plan_level;
  wire w_len_full;
  wire [3:0] w_len_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DW-1:0] buffer_data;

  // command handshake
  wire cmd_take = cmd_valid && cmd_ready;
  wire cmd_nonzero = (cmd_beats != {CNT_W{1'b0}});

  assign cmd_ready = run_reg && !fill_busy_reg && !plan_busy_reg && !stop;

  // source intake
  wire space_ok = !used_reg[BUFFER_CNT_W-1];
  wire src_valid = (fill_src_reg == `FRS_SRC_UNLOAD) ? ul_valid : pk_valid;
  wire src_take = fill_busy_reg && space_ok && src_valid && !stop;

  assign ul_ready = run_reg &&
      (stop || (fill_busy_reg && (fill_src_reg == `FRS_SRC_UNLOAD) && space_ok));
  assign pk_ready = run_reg &&
      (stop || (fill_busy_reg && (fill_src_reg == `FRS_SRC_PACKER) && space_ok));

  reg [DW-1:0] ul_wide;
  integer k;
  always @(*) begin
    for (k = 0; k < WORDS; k = k + 1) begin
      ul_wide[WORD_W*k+:WORD_W] = {{(WORD_W - RES_W) {1'b0}}, ul_data[RES_W*k+:RES_W]};
    end
  end

  always @(*) begin
    fill_busy_next = fill_busy_reg;
    fill_src_next  = fill_src_reg;
    fill_left_next = fill_left_reg;
    if (stop) begin
      fill_busy_next = 1'b0;
    end else if (cmd_take) begin
      fill_busy_next = cmd_nonzero;
      fill_src_next  = cmd_src;
      fill_left_next = cmd_beats;
    end else if (src_take) begin
      fill_busy_next = (fill_left_reg != {{(CNT_W - 1) {1'b0}}, 1'b1});
      fill_left_next = fill_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_busy_reg   <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      fill_busy_reg   <= fill_busy_next;
      stage_valid_reg <= src_take;
    end
    fill_src_reg  <= fill_src_next;
    fill_left_reg <= fill_left_next;
    if (src_take) begin
      stage_data_reg <= (fill_src_reg == `FRS_SRC_UNLOAD) ? ul_wide : pk_data;
    end
  end

  // burst planner: up to 16 beats, never past the 4 KB page
  wire [OFFSET_W:0] split_room = PAGE_BEATS - {1'b0, plan_offset_reg};
  wire [LEN_W-1:0] split_len_left = (plan_left_reg < {{(CNT_W - LEN_W) {1'b0}}, BURST_MAX}) ?
      plan_left_reg[LEN_W-1:0] : BURST_MAX;
  wire split_room_short = (split_room < {3'd0, split_len_left});
  wire [LEN_W-1:0] split_len = split_room_short ? split_room[LEN_W-1:0] : split_len_left;
  wire [OFFSET_W:0] split_offset_sum = {1'b0, plan_offset_reg} + {3'd0, split_len};
  wire [CNT_W-1:0] split_len_wide = {{(CNT_W - LEN_W) {1'b0}}, split_len};
  wire [3:0] split_awlen = split_len[3:0] - 1'b1;
  wire plan_push = plan_busy_reg && !plan_full && !stop;

  always @(*) begin
    plan_busy_next   = plan_busy_reg;
    plan_page_next   = plan_page_reg;
    plan_offset_next = plan_offset_reg;
    plan_left_next   = plan_left_reg;
    if (stop) begin
      plan_busy_next = 1'b0;
    end else if (cmd_take) begin
      plan_busy_next   = cmd_nonzero;
      plan_page_next   = cmd_addr[AW-1:12];
      plan_offset_next = cmd_addr[11:5];
      plan_left_next   = cmd_beats;
    end else if (plan_push) begin
      plan_busy_next   = (plan_left_reg != split_len_wide);
      plan_page_next   = split_offset_sum[OFFSET_W] ? plan_page_reg + 1'b1 : plan_page_reg;
      plan_offset_next = split_offset_sum[OFFSET_W-1:0];
      plan_left_next   = plan_left_reg - split_len_wide;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_busy_reg <= 1'b0;
    end else begin
      plan_busy_reg <= plan_busy_next;
    end
    plan_page_reg   <= plan_page_next;
    plan_offset_reg <= plan_offset_next;
    plan_left_reg   <= plan_left_next;
  end

  // release: a planned burst goes out once all its beats are buffered
  wire [3:0] head_awlen = plan_head[3:0];
  wire [BUFFER_CNT_W-1:0] head_len = {3'd0, head_awlen} + 1'b1;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire release_go = !plan_empty && (held_reg > {3'd0, head_awlen}) &&
      (outstanding_reg < OUTSTANDING_MAX) && aw_free && !stop;
  wire plan_pop = release_go || (stop && !plan_empty);

  frs_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(PLAN_DEPTH),
      .CNT_W(3)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (plan_push),
      .push_data({plan_page_reg, plan_offset_reg, split_awlen}),
      .full     (plan_full),
      .pop      (plan_pop),
      .pop_data (plan_head),
      .empty    (plan_empty),
      .level    (plan_level)
  );

  // w channel reads released beats back to back
  wire w_last_beat = (w_beat_reg == w_len_head);
  wire w_read = !w_len_empty && (!wvalid_reg || m_axi_wready);
  wire w_len_pop = w_read && w_last_beat;

  frs_fifo #(
      .WIDTH(4),
      .DEPTH(W_LEN_DEPTH),
      .CNT_W(4)
  ) u_w_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (release_go),
      .push_data(head_awlen),
      .full     (w_len_full),
      .pop      (w_len_pop),
      .pop_data (w_len_head),
      .empty    (w_len_empty),
      .level    (w_len_level)
  );

  // beat buffer
  wire buffer_write = stage_valid_reg && !stop;

  frs_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_AW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buffer_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(stage_data_reg),
      .rd_en  (w_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(buffer_data)
  );

  // on stop the beats not yet released are given back, staged one included
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    used_next   = used_reg;
    held_next   = held_reg;
    if (stop) begin
      wr_ptr_next = wr_ptr_reg - held_reg[BUFFER_AW-1:0];
      used_next   = used_reg - held_reg - {{(BUFFER_CNT_W - 1) {1'b0}}, stage_valid_reg} -
          {{(BUFFER_CNT_W - 1) {1'b0}}, w_read};
      held_next = {BUFFER_CNT_W{1'b0}};
    end else begin
      if (buffer_write) begin
        wr_ptr_next = wr_ptr_reg + 1'b1;
      end
      used_next = used_reg + {{(BUFFER_CNT_W - 1) {1'b0}}, src_take} -
          {{(BUFFER_CNT_W - 1) {1'b0}}, w_read};
      held_next = held_reg + {{(BUFFER_CNT_W - 1) {1'b0}}, buffer_write} -
          (release_go ? head_len : {BUFFER_CNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {BUFFER_AW{1'b0}};
      rd_ptr_reg <= {BUFFER_AW{1'b0}};
      used_reg   <= {BUFFER_CNT_W{1'b0}};
      held_reg   <= {BUFFER_CNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      used_reg   <= used_next;
      held_reg   <= held_next;
      if (w_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // write address channel and bursts in flight
  wire b_take = m_axi_bvalid && run_reg;

  always @(*) begin
    awvalid_next = awvalid_reg;
    if (release_go) begin
      awvalid_next = 1'b1;
    end else if (m_axi_awready) begin
      awvalid_next = 1'b0;
    end

    outstanding_next = outstanding_reg;
    if (release_go && !b_take) begin
      outstanding_next = outstanding_reg + 1'b1;
    end else if (!release_go && b_take) begin
      outstanding_next = outstanding_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg         <= 1'b0;
      awvalid_reg     <= 1'b0;
      outstanding_reg <= 4'd0;
    end else begin
      run_reg         <= 1'b1;
      awvalid_reg     <= awvalid_next;
      outstanding_reg <= outstanding_next;
    end
    if (release_go) begin
      awaddr_reg <= {plan_head[PLAN_W-1:4], 5'd0};
      awlen_reg  <= head_awlen;
    end
  end

  // write data channel
  always @(*) begin
    wvalid_next = wvalid_reg;
    if (w_read) begin
      wvalid_next = 1'b1;
    end else if (m_axi_wready) begin
      wvalid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg <= 1'b0;
      w_beat_reg <= 4'd0;
    end else begin
      wvalid_reg <= wvalid_next;
      if (w_read) begin
        w_beat_reg <= w_last_beat ? 4'd0 : w_beat_reg + 1'b1;
      end
    end
    if (w_read) begin
      wlast_reg <= w_last_beat;
    end
  end

  // write responses
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= b_take && m_axi_bresp[1];
    end
    err_resp_reg <= m_axi_bresp;
  end

  assign err_valid = err_valid_reg;
  assign err_resp = err_resp_reg;

  assign idle = !fill_busy_reg && !plan_busy_reg && plan_empty && !stage_valid_reg &&
      (held_reg == {BUFFER_CNT_W{1'b0}}) && (outstanding_reg == 4'd0) && !awvalid_reg &&
      w_len_empty && !wvalid_reg;

  // axi constants
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {4'd0, awlen_reg};
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awid = 4'd0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata = buffer_data;
  assign m_axi_wstrb = {(DW / 8) {1'b1}};
  assign m_axi_wlast = wlast_reg;
  assign m_axi_bready = run_reg;

endmodule
