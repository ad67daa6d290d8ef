`include "frs_ntt_defs.vh"

module frs_ntt_dma_wr #(
    parameter NUM_LANES = 16
) (
    input                          clk,
    input                          rst_n,
    output                         m_axi_awvalid,
    input                          m_axi_awready,
    output [  `FRS_NTT_AXI_AW-1:0] m_axi_awaddr,
    output [                  7:0] m_axi_awlen,
    output [                  2:0] m_axi_awsize,
    output [                  1:0] m_axi_awburst,
    output [                  3:0] m_axi_awid,
    output [                  3:0] m_axi_awcache,
    output [                  2:0] m_axi_awprot,
    output                         m_axi_wvalid,
    input                          m_axi_wready,
    output [  `FRS_NTT_AXI_DW-1:0] m_axi_wdata,
    output [`FRS_NTT_AXI_DW/8-1:0] m_axi_wstrb,
    output                         m_axi_wlast,
    input                          m_axi_bvalid,
    output                         m_axi_bready,
    input  [                  1:0] m_axi_bresp,
    input  [                  3:0] m_axi_bid,
    input                          wr_valid,
    output                         wr_ready,
    input  [  `FRS_NTT_AXI_DW-1:0] wr_data,
    input                          wr_last,
    input  [  `FRS_NTT_AXI_AW-1:0] wr_addr,
    input  [  `FRS_NTT_LIMB_W-1:0] wr_limb,
    input  [ `FRS_NTT_PHASE_W-1:0] wr_phase,
    output                         wr_err_valid,
    output [                  1:0] wr_err_resp,
    output [  `FRS_NTT_LIMB_W-1:0] wr_err_limb,
    output [ `FRS_NTT_PHASE_W-1:0] wr_err_phase,
    input                          stop,
    output                         wr_idle
);

  localparam AW = `FRS_NTT_AXI_AW;
  localparam DW = `FRS_NTT_AXI_DW;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam PHASE_W = `FRS_NTT_PHASE_W;
  localparam SEG_BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam integer SEG_LEN_INT = SEG_BEATS - 1;
  localparam [3:0] SEG_AWLEN = SEG_LEN_INT[3:0];

  // beat buffer of 64 beats at every build, pointers with a wrap bit
  localparam BUFFER_DEPTH = 64;
  localparam BUFFER_AW = 6;
  localparam PTR_W = BUFFER_AW + 1;
  localparam [PTR_W-1:0] BUFFER_FULL = BUFFER_DEPTH;
  localparam [PTR_W-1:0] SEG_STEP = SEG_BEATS[PTR_W-1:0];

  // complete segments waiting for AW: beat address, limb, phase
  localparam SEG_W = AW - 5 + LIMB_W + PHASE_W;
  localparam SEG_DEPTH = BUFFER_DEPTH / SEG_BEATS;
  localparam SEG_CNT_W = $clog2(SEG_DEPTH) + 1;

  // beats awaiting B, and a tag of limb and phase per burst
  localparam WINDOW = `FRS_NTT_WR_WINDOW;
  localparam WINDOW_W = $clog2(WINDOW) + 1;
  localparam integer WINDOW_LIMIT_INT = WINDOW - SEG_BEATS;
  localparam [WINDOW_W-1:0] WINDOW_LIMIT = WINDOW_LIMIT_INT[WINDOW_W-1:0];
  localparam [WINDOW_W-1:0] SEG_BEATS_WIDE = SEG_BEATS[WINDOW_W-1:0];
  localparam TAG_W = LIMB_W + PHASE_W;
  localparam TAG_DEPTH = WINDOW / SEG_BEATS;
  localparam TAG_CNT_W = $clog2(TAG_DEPTH) + 1;

  // segments are aligned, and BID is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] unused_addr = wr_addr[4:0];
  wire [3:0] unused_bid = m_axi_bid;
  wire [SEG_CNT_W-1:0] seg_level;
  wire [TAG_CNT_W-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */

  reg run_reg;

  // buffer pointers: written, issued on AW, read for W
  reg [PTR_W-1:0] fill_ptr_reg;
  reg [PTR_W-1:0] issue_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;

  // write address channel and beats awaiting B
  reg awvalid_reg;
  reg awvalid_next;
  reg [AW-1:0] awaddr_reg;
  reg [WINDOW_W-1:0] outstanding_reg;
  reg [WINDOW_W-1:0] outstanding_next;

  reg wvalid_reg;
  reg wvalid_next;
  reg wlast_reg;

  reg err_valid_reg;
  reg [1:0] err_resp_reg;
  reg [LIMB_W-1:0] err_limb_reg;
  reg [PHASE_W-1:0] err_phase_reg;

  wire seg_full;
  wire seg_empty;
  wire seg_pop;
  wire [SEG_W-1:0] seg_head;
  wire tag_full;
  wire tag_empty;
  wire [TAG_W-1:0] tag_head;
  wire [DW-1:0] buffer_data;

  // intake, which takes and drops every beat while stopped
  wire [PTR_W-1:0] used = fill_ptr_reg - read_ptr_reg;
  wire space_ok = (used != BUFFER_FULL) && !seg_full;
  wire fill_take = wr_valid && run_reg && space_ok && !stop;
  wire seg_push = fill_take && wr_last;

  assign wr_ready = run_reg && (stop || space_ok);

  frs_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(SEG_DEPTH),
      .CNT_W(SEG_CNT_W)
  ) u_seg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (seg_push),
      .push_data({wr_addr[AW-1:5], wr_limb, wr_phase}),
      .full     (seg_full),
      .pop      (seg_pop),
      .pop_data (seg_head),
      .empty    (seg_empty),
      .level    (seg_level)
  );

  // aw issue once the whole segment is held, and a drain of the rest on stop
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire aw_load = !seg_empty && aw_free && !tag_full && (outstanding_reg <= WINDOW_LIMIT) && !stop;
  assign seg_pop = aw_load || (stop && !seg_empty);

  // w channel reads the beats of issued bursts back to back
  wire w_read = (read_ptr_reg != issue_ptr_reg) && (!wvalid_reg || m_axi_wready);
  wire w_read_last = ((read_ptr_reg + 1'b1) & (SEG_STEP - 1'b1)) == {PTR_W{1'b0}};

  frs_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_AW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (fill_take),
      .wr_addr(fill_ptr_reg[BUFFER_AW-1:0]),
      .wr_data(wr_data),
      .rd_en  (w_read),
      .rd_addr(read_ptr_reg[BUFFER_AW-1:0]),
      .rd_data(buffer_data)
  );

  // buffer pointers, where a stop gives back the beats of unissued segments
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr_reg  <= {PTR_W{1'b0}};
      issue_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (stop) begin
        fill_ptr_reg <= issue_ptr_reg;
      end else if (fill_take) begin
        fill_ptr_reg <= fill_ptr_reg + 1'b1;
      end
      if (aw_load) begin
        issue_ptr_reg <= issue_ptr_reg + SEG_STEP;
      end
      if (w_read) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
    end
  end

  // b tags
  wire b_take = m_axi_bvalid && run_reg && !tag_empty;

  frs_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH),
      .CNT_W(TAG_CNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_load),
      .push_data(seg_head[TAG_W-1:0]),
      .full     (tag_full),
      .pop      (b_take),
      .pop_data (tag_head),
      .empty    (tag_empty),
      .level    (tag_level)
  );

  // write address channel and beats awaiting B
  always @(*) begin
    awvalid_next = awvalid_reg;
    if (aw_load) begin
      awvalid_next = 1'b1;
    end else if (m_axi_awready) begin
      awvalid_next = 1'b0;
    end

    outstanding_next = outstanding_reg;
    if (aw_load) begin
      outstanding_next = outstanding_next + SEG_BEATS_WIDE;
    end
    if (b_take) begin
      outstanding_next = outstanding_next - SEG_BEATS_WIDE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg         <= 1'b0;
      awvalid_reg     <= 1'b0;
      outstanding_reg <= {WINDOW_W{1'b0}};
    end else begin
      run_reg         <= 1'b1;
      awvalid_reg     <= awvalid_next;
      outstanding_reg <= outstanding_next;
    end
    if (aw_load) begin
      awaddr_reg <= {seg_head[SEG_W-1:TAG_W], 5'd0};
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
    end else begin
      wvalid_reg <= wvalid_next;
    end
    if (w_read) begin
      wlast_reg <= w_read_last;
    end
  end

  // write responses
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= b_take && m_axi_bresp[1];
    end
    err_resp_reg  <= m_axi_bresp;
    err_limb_reg  <= tag_head[TAG_W-1:PHASE_W];
    err_phase_reg <= tag_head[PHASE_W-1:0];
  end

  assign wr_err_valid = err_valid_reg;
  assign wr_err_resp = err_resp_reg;
  assign wr_err_limb = err_limb_reg;
  assign wr_err_phase = err_phase_reg;

  assign wr_idle = (fill_ptr_reg == read_ptr_reg) && seg_empty && !awvalid_reg && !wvalid_reg &&
      (outstanding_reg == {WINDOW_W{1'b0}}) && !err_valid_reg;

  // axi constants
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {4'd0, SEG_AWLEN};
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
