`include "frs_ks_defs.vh"

module frs_ks_dma_wr #(
    parameter BUF_XFORM = 64,
    parameter BUF_BCONV = 64,
    parameter BUF_MAC   = 64
) (
    input                         clk,
    input                         rst_n,
    output                        m_axi_awvalid,
    input                         m_axi_awready,
    output [  `FRS_KS_AXI_AW-1:0] m_axi_awaddr,
    output [                 7:0] m_axi_awlen,
    output [                 2:0] m_axi_awsize,
    output [                 1:0] m_axi_awburst,
    output [                 3:0] m_axi_awid,
    output [                 3:0] m_axi_awcache,
    output [                 2:0] m_axi_awprot,
    output                        m_axi_wvalid,
    input                         m_axi_wready,
    output [  `FRS_KS_AXI_DW-1:0] m_axi_wdata,
    output [`FRS_KS_AXI_DW/8-1:0] m_axi_wstrb,
    output                        m_axi_wlast,
    input                         m_axi_bvalid,
    output                        m_axi_bready,
    input  [                 1:0] m_axi_bresp,
    input  [                 3:0] m_axi_bid,
    input                         xf_wr_valid,
    output                        xf_wr_ready,
    input  [    `FRS_KS_WC_W-1:0] xf_wr_cmd,
    input                         xf_wdata_valid,
    output                        xf_wdata_ready,
    input  [  `FRS_KS_AXI_DW-1:0] xf_wdata,
    input                         bc_wr_valid,
    output                        bc_wr_ready,
    input  [    `FRS_KS_WC_W-1:0] bc_wr_cmd,
    input                         bc_wdata_valid,
    output                        bc_wdata_ready,
    input  [  `FRS_KS_AXI_DW-1:0] bc_wdata,
    input                         mac_wr_valid,
    output                        mac_wr_ready,
    input  [    `FRS_KS_WC_W-1:0] mac_wr_cmd,
    input                         mac_wdata_valid,
    output                        mac_wdata_ready,
    input  [  `FRS_KS_AXI_DW-1:0] mac_wdata,
    output [    `FRS_KS_WM_W-1:0] b_count_xform,
    output [    `FRS_KS_WM_W-1:0] b_count_bconv,
    output [    `FRS_KS_WM_W-1:0] b_count_mac,
    output                        wr_err_valid,
    output [                 1:0] wr_err_resp,
    output [  `FRS_KS_AREA_W-1:0] wr_err_area,
    output [  `FRS_KS_STEP_W-1:0] wr_err_step,
    input                         job_start,
    input                         stop,
    output                        wr_idle
);

  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam WC_W = `FRS_KS_WC_W;
  localparam AREA_W = `FRS_KS_AREA_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam WM_W = `FRS_KS_WM_W;
  localparam CLIENTS = `FRS_KS_WR_CLIENTS;
  localparam CLIENT_W = 2;

  // bursts awaiting B, and the bursts whose W beats are still to send
  localparam BURSTS = `FRS_KS_WR_BURSTS;
  localparam BURST_CNT_W = $clog2(BURSTS) + 1;
  localparam RESP_TAG_W = CLIENT_W + AREA_W + STEP_W;
  localparam DATA_TAG_W = CLIENT_W + 4;
  localparam OUT_DEPTH = 2;
  localparam OUT_CNT_W = 2;
  localparam ERR_DELAY = 3;

  reg run_reg;

  // client ports, in client number order
  wire [CLIENTS-1:0] cmd_valid_all = {mac_wr_valid, bc_wr_valid, xf_wr_valid};
  wire [CLIENTS*WC_W-1:0] cmd_all = {mac_wr_cmd, bc_wr_cmd, xf_wr_cmd};
  wire [CLIENTS-1:0] wdata_valid_all = {mac_wdata_valid, bc_wdata_valid, xf_wdata_valid};
  wire [CLIENTS*DW-1:0] wdata_all = {mac_wdata, bc_wdata, xf_wdata};
  wire [CLIENTS-1:0] cmd_ready_all;
  wire [CLIENTS-1:0] wdata_ready_all;

  wire [CLIENTS-1:0] req;
  wire [CLIENTS*5-1:0] req_len;
  wire [CLIENTS*AW-1:0] req_addr;
  wire [CLIENTS*AREA_W-1:0] req_area;
  wire [CLIENTS*STEP_W-1:0] req_step;
  wire [CLIENTS-1:0] grant;
  wire [CLIENTS-1:0] w_read;
  wire [CLIENTS*DW-1:0] w_data;
  wire [CLIENTS-1:0] port_idle;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_port
      localparam integer DEPTH_C = (c == `FRS_KS_WRC_XFORM) ? BUF_XFORM :
          (c == `FRS_KS_WRC_BCONV) ? BUF_BCONV : BUF_MAC;

      frs_ks_dma_wr_port #(
          .DEPTH (DEPTH_C),
          .ADDR_W($clog2(DEPTH_C))
      ) u_port (
          .clk        (clk),
          .rst_n      (rst_n),
          .stop       (stop),
          .cmd_valid  (cmd_valid_all[c]),
          .cmd_ready  (cmd_ready_all[c]),
          .cmd        (cmd_all[c*WC_W+:WC_W]),
          .wdata_valid(wdata_valid_all[c]),
          .wdata_ready(wdata_ready_all[c]),
          .wdata      (wdata_all[c*DW+:DW]),
          .req        (req[c]),
          .req_len    (req_len[c*5+:5]),
          .req_addr   (req_addr[c*AW+:AW]),
          .req_area   (req_area[c*AREA_W+:AREA_W]),
          .req_step   (req_step[c*STEP_W+:STEP_W]),
          .grant      (grant[c]),
          .w_read     (w_read[c]),
          .w_data     (w_data[c*DW+:DW]),
          .port_idle  (port_idle[c])
      );
    end
  endgenerate

  assign {mac_wr_ready, bc_wr_ready, xf_wr_ready} = cmd_ready_all;
  assign {mac_wdata_ready, bc_wdata_ready, xf_wdata_ready} = wdata_ready_all;

  // write address channel
  reg awvalid_reg;
  reg [AW-1:0] awaddr_reg;
  reg [3:0] awlen_reg;
  reg [CLIENT_W-1:0] last_grant_reg;

  wire resp_full;
  wire resp_empty;
  wire [BURST_CNT_W-1:0] resp_level;
  wire [RESP_TAG_W-1:0] resp_head;
  wire data_full;
  wire data_empty;
  wire [BURST_CNT_W-1:0] data_level;
  wire [DATA_TAG_W-1:0] data_head;

  wire aw_free = !awvalid_reg || m_axi_awready;
  wire issue_open = run_reg && !stop && aw_free && !resp_full && !data_full;

  // round robin: the lowest client above the last one served, else the lowest
  reg [CLIENTS-1:0] pick;
  reg [CLIENT_W-1:0] pick_index;
  reg pick_found;
  integer r;
  always @(*) begin
    pick_found = |req;
    pick_index = {CLIENT_W{1'b0}};
    for (r = CLIENTS - 1; r >= 0; r = r - 1) begin
      if (req[r]) begin
        pick_index = r[CLIENT_W-1:0];
      end
    end
    for (r = CLIENTS - 1; r >= 0; r = r - 1) begin
      if (req[r] && (r[CLIENT_W-1:0] > last_grant_reg)) begin
        pick_index = r[CLIENT_W-1:0];
      end
    end
    for (r = 0; r < CLIENTS; r = r + 1) begin
      pick[r] = pick_found && (pick_index == r[CLIENT_W-1:0]);
    end
  end

  wire aw_load = issue_open && pick_found;
  assign grant = aw_load ? pick : {CLIENTS{1'b0}};

  reg [4:0] sel_len;
  reg [AW-1:0] sel_addr;
  reg [AREA_W-1:0] sel_area;
  reg [STEP_W-1:0] sel_step;
  integer m;
  always @(*) begin
    sel_len  = 5'd0;
    sel_addr = {AW{1'b0}};
    sel_area = {AREA_W{1'b0}};
    sel_step = {STEP_W{1'b0}};
    for (m = 0; m < CLIENTS; m = m + 1) begin
      if (pick[m]) begin
        sel_len  = sel_len | req_len[m*5+:5];
        sel_addr = sel_addr | req_addr[m*AW+:AW];
        sel_area = sel_area | req_area[m*AREA_W+:AREA_W];
        sel_step = sel_step | req_step[m*STEP_W+:STEP_W];
      end
    end
  end

  wire [3:0] sel_awlen = sel_len[3:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      awvalid_reg    <= 1'b0;
      last_grant_reg <= {CLIENT_W{1'b0}};
    end else begin
      run_reg <= 1'b1;
      if (aw_load) begin
        awvalid_reg    <= 1'b1;
        last_grant_reg <= pick_index;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
    end
    if (aw_load) begin
      awaddr_reg <= sel_addr;
      awlen_reg  <= sel_awlen;
    end
  end

  // issuing client of every AW, in order, for the B counts and the W beats
  wire b_take = m_axi_bvalid && run_reg && !resp_empty;
  wire w_done;

  frs_fifo #(
      .WIDTH(RESP_TAG_W),
      .DEPTH(BURSTS),
      .CNT_W(BURST_CNT_W)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_load),
      .push_data({pick_index, sel_area, sel_step}),
      .full     (resp_full),
      .pop      (b_take),
      .pop_data (resp_head),
      .empty    (resp_empty),
      .level    (resp_level)
  );

  frs_fifo #(
      .WIDTH(DATA_TAG_W),
      .DEPTH(BURSTS),
      .CNT_W(BURST_CNT_W)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_load),
      .push_data({pick_index, sel_awlen}),
      .full     (data_full),
      .pop      (w_done),
      .pop_data (data_head),
      .empty    (data_empty),
      .level    (data_level)
  );

  // write data channel: beats of the oldest burst read back to back
  reg [3:0] w_beat_reg;
  reg pend_reg;
  reg pend_last_reg;
  reg [CLIENT_W-1:0] pend_client_reg;
  reg [DW-1:0] pend_data;

  wire out_empty;
  wire out_full;
  wire [OUT_CNT_W-1:0] out_level;
  wire [DW:0] out_head;

  wire [CLIENT_W-1:0] data_client = data_head[DATA_TAG_W-1-:CLIENT_W];
  wire [3:0] data_awlen = data_head[3:0];
  wire w_pop = !out_empty && m_axi_wready;
  wire [2:0] out_owed = {1'b0, out_level} + {2'd0, pend_reg};
  wire w_fetch = !data_empty && ((out_owed <= 3'd1) || ((out_owed == 3'd2) && w_pop));
  wire w_fetch_last = (w_beat_reg == data_awlen);
  assign w_done = w_fetch && w_fetch_last;

  genvar g;
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_read
      localparam [CLIENT_W-1:0] INDEX = g;
      assign w_read[g] = w_fetch && (data_client == INDEX);
    end
  endgenerate

  integer d;
  always @(*) begin
    pend_data = {DW{1'b0}};
    for (d = 0; d < CLIENTS; d = d + 1) begin
      if (pend_client_reg == d[CLIENT_W-1:0]) begin
        pend_data = w_data[d*DW+:DW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= 4'd0;
      pend_reg   <= 1'b0;
    end else begin
      pend_reg <= w_fetch;
      if (w_fetch) begin
        w_beat_reg <= w_fetch_last ? 4'd0 : w_beat_reg + 1'b1;
      end
    end
    if (w_fetch) begin
      pend_last_reg   <= w_fetch_last;
      pend_client_reg <= data_client;
    end
  end

  frs_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pend_reg),
      .push_data({pend_last_reg, pend_data}),
      .full     (out_full),
      .pop      (w_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .level    (out_level)
  );

  // B counts per client, and the first error response of the job
  wire [CLIENT_W-1:0] resp_client = resp_head[RESP_TAG_W-1-:CLIENT_W];
  wire b_bad = b_take && m_axi_bresp[1];

  reg [CLIENTS*WM_W-1:0] count_reg;
  reg [ERR_DELAY-1:0] err_pipe_reg;
  reg err_seen_reg;
  reg [1:0] err_resp_reg;
  reg [AREA_W+STEP_W-1:0] err_place_reg;

  integer n;
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(CLIENTS * WM_W) {1'b0}};
    end else begin
      for (n = 0; n < CLIENTS; n = n + 1) begin
        if (job_start) begin
          count_reg[n*WM_W+:WM_W] <= {WM_W{1'b0}};
        end else if (b_take && (resp_client == n[CLIENT_W-1:0])) begin
          count_reg[n*WM_W+:WM_W] <= count_reg[n*WM_W+:WM_W] + 1'b1;
        end
      end
    end
  end

  // the report leaves as many cycles after its response as a read error after its beat, so
  // errors of one bus cycle reach the sequencer together
  wire err_take = b_bad && !err_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_pipe_reg <= {ERR_DELAY{1'b0}};
      err_seen_reg <= 1'b0;
    end else begin
      err_pipe_reg <= {err_pipe_reg[ERR_DELAY-2:0], err_take};
      if (job_start) begin
        err_seen_reg <= 1'b0;
      end else if (err_take) begin
        err_seen_reg <= 1'b1;
      end
    end
    if (err_take) begin
      err_resp_reg  <= m_axi_bresp;
      err_place_reg <= resp_head[AREA_W+STEP_W-1:0];
    end
  end

  assign b_count_xform = count_reg[`FRS_KS_WRC_XFORM*WM_W+:WM_W];
  assign b_count_bconv = count_reg[`FRS_KS_WRC_BCONV*WM_W+:WM_W];
  assign b_count_mac = count_reg[`FRS_KS_WRC_MAC*WM_W+:WM_W];

  assign wr_err_valid = err_pipe_reg[ERR_DELAY-1];
  assign wr_err_resp = err_resp_reg;
  assign {wr_err_area, wr_err_step} = err_place_reg;

  assign wr_idle = (&port_idle) && !awvalid_reg && resp_empty && data_empty && !pend_reg &&
      out_empty && !(|err_pipe_reg);

  // fifo levels follow from the flags, and BID is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BURST_CNT_W-1:0] unused_resp_level = resp_level;
  wire [BURST_CNT_W-1:0] unused_data_level = data_level;
  wire unused_out_full = out_full;
  wire [3:0] unused_bid = m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // axi constants
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {4'd0, awlen_reg};
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awid = 4'd0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wvalid = !out_empty;
  assign m_axi_wdata = out_head[DW-1:0];
  assign m_axi_wstrb = {(DW / 8) {1'b1}};
  assign m_axi_wlast = out_head[DW];
  assign m_axi_bready = run_reg;

endmodule
