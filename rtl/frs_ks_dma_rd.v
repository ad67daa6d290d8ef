`include "frs_ks_defs.vh"

module frs_ks_dma_rd #(
    parameter BUF_SETUP  = 16,
    parameter BUF_XFORM  = 256,
    parameter BUF_KEY0   = 128,
    parameter BUF_KEY1   = 128,
    parameter BUF_DIRECT = 128,
    parameter BUF_BCONV  = 256
) (
    input                         clk,
    input                         rst_n,
    output                        m_axi_arvalid,
    input                         m_axi_arready,
    output [  `FRS_KS_AXI_AW-1:0] m_axi_araddr,
    output [                 7:0] m_axi_arlen,
    output [                 2:0] m_axi_arsize,
    output [                 1:0] m_axi_arburst,
    output [                 3:0] m_axi_arid,
    output [                 3:0] m_axi_arcache,
    output [                 2:0] m_axi_arprot,
    input                         m_axi_rvalid,
    output                        m_axi_rready,
    input  [  `FRS_KS_AXI_DW-1:0] m_axi_rdata,
    input  [                 1:0] m_axi_rresp,
    input                         m_axi_rlast,
    input  [                 3:0] m_axi_rid,
    input                         prm_rd_valid,
    output                        prm_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] prm_rd_cmd,
    output                        prm_rdata_valid,
    input                         prm_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] prm_rdata,
    input                         xf_rd_valid,
    output                        xf_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] xf_rd_cmd,
    output                        xf_rdata_valid,
    input                         xf_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] xf_rdata,
    input                         key0_rd_valid,
    output                        key0_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] key0_rd_cmd,
    output                        key0_rdata_valid,
    input                         key0_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] key0_rdata,
    input                         key1_rd_valid,
    output                        key1_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] key1_rd_cmd,
    output                        key1_rdata_valid,
    input                         key1_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] key1_rdata,
    input                         dir_rd_valid,
    output                        dir_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] dir_rd_cmd,
    output                        dir_rdata_valid,
    input                         dir_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] dir_rdata,
    input                         bc_rd_valid,
    output                        bc_rd_ready,
    input  [    `FRS_KS_RC_W-1:0] bc_rd_cmd,
    output                        bc_rdata_valid,
    input                         bc_rdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] bc_rdata,
    input  [    `FRS_KS_WM_W-1:0] b_count_xform,
    input  [    `FRS_KS_WM_W-1:0] b_count_bconv,
    input  [    `FRS_KS_WM_W-1:0] b_count_mac,
    output                        rd_err_valid,
    output [`FRS_KS_STATUS_W-1:0] rd_err_status,
    output [  `FRS_KS_AREA_W-1:0] rd_err_area,
    output [  `FRS_KS_LIMB_W-1:0] rd_err_limb,
    output [  `FRS_KS_STEP_W-1:0] rd_err_step,
    output [                 1:0] rd_err_resp,
    input                         job_start,
    input                         stop,
    output                        rd_idle
);

  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam RC_W = `FRS_KS_RC_W;
  localparam RES_W = `FRS_KS_RES_W;
  localparam AREA_W = `FRS_KS_AREA_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam STATUS_W = `FRS_KS_STATUS_W;
  localparam CLIENTS = `FRS_KS_RD_CLIENTS;
  localparam CLIENT_W = 3;
  localparam WORDS = `FRS_KS_BEAT_WORDS;
  localparam HALF_W = RES_W / 2;
  localparam HIGH_W = 64 - RES_W;

  // window in beats and bursts
  localparam WINDOW = `FRS_KS_RD_WINDOW;
  localparam WINDOW_W = $clog2(WINDOW) + 1;
  localparam [WINDOW_W-1:0] WINDOW_BEATS = WINDOW;
  localparam TAG_DEPTH = `FRS_KS_RD_BURSTS;
  localparam TAG_CNT_W = $clog2(TAG_DEPTH) + 1;

  // burst tag: client, length less one, check enable, modulus, area, limb, step
  localparam TAG_W = CLIENT_W + 4 + 1 + RES_W + AREA_W + LIMB_W + STEP_W;

  reg run_reg;

  // client ports, in client number order
  wire [CLIENTS-1:0] cmd_valid_all = {
    bc_rd_valid, dir_rd_valid, key1_rd_valid, key0_rd_valid, xf_rd_valid, prm_rd_valid
  };
  wire [CLIENTS*RC_W-1:0] cmd_all = {
    bc_rd_cmd, dir_rd_cmd, key1_rd_cmd, key0_rd_cmd, xf_rd_cmd, prm_rd_cmd
  };
  wire [CLIENTS-1:0] rdata_ready_all = {
    bc_rdata_ready,
    dir_rdata_ready,
    key1_rdata_ready,
    key0_rdata_ready,
    xf_rdata_ready,
    prm_rdata_ready
  };
  wire [CLIENTS-1:0] cmd_ready_all;
  wire [CLIENTS-1:0] rdata_valid_all;
  wire [CLIENTS*DW-1:0] rdata_all;

  wire [CLIENTS-1:0] req;
  wire [CLIENTS*5-1:0] req_len;
  wire [CLIENTS*AW-1:0] req_addr;
  wire [CLIENTS*RES_W-1:0] req_q;
  wire [CLIENTS*AREA_W-1:0] req_area;
  wire [CLIENTS*LIMB_W-1:0] req_limb;
  wire [CLIENTS*STEP_W-1:0] req_step;
  wire [CLIENTS-1:0] grant;
  wire [CLIENTS-1:0] beat_valid;
  wire [CLIENTS-1:0] port_idle;

  reg s1_valid_reg;
  reg [CLIENT_W-1:0] s1_client_reg;
  reg [DW-1:0] s1_data_reg;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_port
      localparam integer DEPTH_C = (c == `FRS_KS_RDC_SETUP) ? BUF_SETUP :
          (c == `FRS_KS_RDC_XFORM) ? BUF_XFORM : (c == `FRS_KS_RDC_KEY0) ? BUF_KEY0 :
          (c == `FRS_KS_RDC_KEY1) ? BUF_KEY1 : (c == `FRS_KS_RDC_DIRECT) ? BUF_DIRECT : BUF_BCONV;
      localparam [CLIENT_W-1:0] INDEX = c;

      frs_ks_dma_rd_port #(
          .DEPTH (DEPTH_C),
          .ADDR_W($clog2(DEPTH_C))
      ) u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .job_start    (job_start),
          .stop         (stop),
          .cmd_valid    (cmd_valid_all[c]),
          .cmd_ready    (cmd_ready_all[c]),
          .cmd          (cmd_all[c*RC_W+:RC_W]),
          .b_count_xform(b_count_xform),
          .b_count_bconv(b_count_bconv),
          .b_count_mac  (b_count_mac),
          .req          (req[c]),
          .req_len      (req_len[c*5+:5]),
          .req_addr     (req_addr[c*AW+:AW]),
          .req_q        (req_q[c*RES_W+:RES_W]),
          .req_area     (req_area[c*AREA_W+:AREA_W]),
          .req_limb     (req_limb[c*LIMB_W+:LIMB_W]),
          .req_step     (req_step[c*STEP_W+:STEP_W]),
          .grant        (grant[c]),
          .beat_valid   (beat_valid[c]),
          .beat_data    (s1_data_reg),
          .rdata_valid  (rdata_valid_all[c]),
          .rdata_ready  (rdata_ready_all[c]),
          .rdata        (rdata_all[c*DW+:DW]),
          .port_idle    (port_idle[c])
      );

      assign beat_valid[c] = s1_valid_reg && (s1_client_reg == INDEX);
    end
  endgenerate

  assign {bc_rd_ready, dir_rd_ready, key1_rd_ready, key0_rd_ready, xf_rd_ready, prm_rd_ready} =
      cmd_ready_all;
  assign {bc_rdata_valid, dir_rdata_valid, key1_rdata_valid, key0_rdata_valid, xf_rdata_valid,
          prm_rdata_valid} = rdata_valid_all;
  assign {bc_rdata, dir_rdata, key1_rdata, key0_rdata, xf_rdata, prm_rdata} = rdata_all;

  // bursts in flight
  reg arvalid_reg;
  reg [AW-1:0] araddr_reg;
  reg [3:0] arlen_reg;
  reg [WINDOW_W-1:0] inflight_reg;
  reg [WINDOW_W-1:0] inflight_next;
  reg [CLIENT_W-1:0] last_grant_reg;

  wire tag_full;
  wire tag_empty;
  wire [TAG_CNT_W-1:0] tag_level;
  wire [TAG_W-1:0] tag_head;

  // clients with a burst that fits the window
  wire [WINDOW_W-1:0] window_room = WINDOW_BEATS - inflight_reg;
  wire ar_free = !arvalid_reg || m_axi_arready;
  wire issue_open = run_reg && !stop && ar_free && !tag_full;
  reg [CLIENTS-1:0] eligible;
  integer e;
  always @(*) begin
    for (e = 0; e < CLIENTS; e = e + 1) begin
      eligible[e] = req[e] && ({{(WINDOW_W - 5) {1'b0}}, req_len[e*5+:5]} <= window_room);
    end
  end

  // round robin: the lowest client above the last one served, else the lowest
  reg [CLIENTS-1:0] pick;
  reg [CLIENT_W-1:0] pick_index;
  reg pick_found;
  integer r;
  always @(*) begin
    pick_found = |eligible;
    pick_index = {CLIENT_W{1'b0}};
    for (r = CLIENTS - 1; r >= 0; r = r - 1) begin
      if (eligible[r]) begin
        pick_index = r[CLIENT_W-1:0];
      end
    end
    for (r = CLIENTS - 1; r >= 0; r = r - 1) begin
      if (eligible[r] && (r[CLIENT_W-1:0] > last_grant_reg)) begin
        pick_index = r[CLIENT_W-1:0];
      end
    end
    for (r = 0; r < CLIENTS; r = r + 1) begin
      pick[r] = pick_found && (pick_index == r[CLIENT_W-1:0]);
    end
  end

  wire ar_load = issue_open && pick_found;
  assign grant = ar_load ? pick : {CLIENTS{1'b0}};

  // selected burst
  reg [4:0] sel_len;
  reg [AW-1:0] sel_addr;
  reg [RES_W-1:0] sel_q;
  reg [AREA_W-1:0] sel_area;
  reg [LIMB_W-1:0] sel_limb;
  reg [STEP_W-1:0] sel_step;
  integer m;
  always @(*) begin
    sel_len  = 5'd0;
    sel_addr = {AW{1'b0}};
    sel_q    = {RES_W{1'b0}};
    sel_area = {AREA_W{1'b0}};
    sel_limb = {LIMB_W{1'b0}};
    sel_step = {STEP_W{1'b0}};
    for (m = 0; m < CLIENTS; m = m + 1) begin
      if (pick[m]) begin
        sel_len  = sel_len | req_len[m*5+:5];
        sel_addr = sel_addr | req_addr[m*AW+:AW];
        sel_q    = sel_q | req_q[m*RES_W+:RES_W];
        sel_area = sel_area | req_area[m*AREA_W+:AREA_W];
        sel_limb = sel_limb | req_limb[m*LIMB_W+:LIMB_W];
        sel_step = sel_step | req_step[m*STEP_W+:STEP_W];
      end
    end
  end

  wire [3:0] sel_arlen = sel_len[3:0] - 1'b1;
  wire sel_check = (sel_q != {RES_W{1'b0}});
  wire [TAG_W-1:0] issue_tag = {
    pick_index, sel_arlen, sel_check, sel_q, sel_area, sel_limb, sel_step
  };

  // r channel: the oldest burst owns each beat
  reg [3:0] r_beat_reg;
  reg [TAG_CNT_W-1:0] drop_reg;
  reg [TAG_CNT_W-1:0] drop_next;

  wire r_take = m_axi_rvalid && run_reg && !tag_empty;
  wire [CLIENT_W-1:0] head_client = tag_head[TAG_W-1-:CLIENT_W];
  wire [3:0] head_arlen = tag_head[TAG_W-CLIENT_W-1-:4];
  wire head_check = tag_head[RES_W+AREA_W+LIMB_W+STEP_W];
  wire [RES_W-1:0] head_q = tag_head[AREA_W+LIMB_W+STEP_W+:RES_W];
  wire [AREA_W+LIMB_W+STEP_W-1:0] head_place = tag_head[AREA_W+LIMB_W+STEP_W-1:0];
  wire tag_pop = r_take && (r_beat_reg == head_arlen);
  wire r_keep = !stop && (drop_reg == {TAG_CNT_W{1'b0}});

  frs_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH),
      .CNT_W(TAG_CNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_load),
      .push_data(issue_tag),
      .full     (tag_full),
      .pop      (tag_pop),
      .pop_data (tag_head),
      .empty    (tag_empty),
      .level    (tag_level)
  );

  // bursts outstanding at a stop are dropped whole, even if the stop ends first
  always @(*) begin
    if (stop) begin
      drop_next = tag_level - {{(TAG_CNT_W - 1) {1'b0}}, tag_pop};
    end else if (tag_pop && (drop_reg != {TAG_CNT_W{1'b0}})) begin
      drop_next = drop_reg - 1'b1;
    end else begin
      drop_next = drop_reg;
    end
  end

  // read address channel and beats in flight
  always @(*) begin
    inflight_next = inflight_reg;
    if (ar_load) begin
      inflight_next = inflight_next + {{(WINDOW_W - 5) {1'b0}}, sel_len};
    end
    if (r_take) begin
      inflight_next = inflight_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      arvalid_reg    <= 1'b0;
      inflight_reg   <= {WINDOW_W{1'b0}};
      last_grant_reg <= {CLIENT_W{1'b0}};
      r_beat_reg     <= 4'd0;
      drop_reg       <= {TAG_CNT_W{1'b0}};
    end else begin
      run_reg      <= 1'b1;
      inflight_reg <= inflight_next;
      drop_reg     <= drop_next;
      if (ar_load) begin
        arvalid_reg    <= 1'b1;
        last_grant_reg <= pick_index;
      end else if (m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
      if (r_take) begin
        r_beat_reg <= (r_beat_reg == head_arlen) ? 4'd0 : r_beat_reg + 1'b1;
      end
    end
    if (ar_load) begin
      araddr_reg <= sel_addr;
      arlen_reg  <= sel_arlen;
    end
  end

  // capture
  reg [1:0] s1_resp_reg;
  reg s1_check_reg;
  reg [RES_W-1:0] s1_q_reg;
  reg [AREA_W+LIMB_W+STEP_W-1:0] s1_place_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= r_take && r_keep;
    end
    if (r_take) begin
      s1_client_reg <= head_client;
      s1_data_reg   <= m_axi_rdata;
      s1_resp_reg   <= m_axi_rresp;
      s1_check_reg  <= head_check;
      s1_q_reg      <= head_q;
      s1_place_reg  <= head_place;
    end
  end

  // range compare in 18-bit halves
  reg s2_valid_reg;
  reg [WORDS-1:0] s2_high_zero_reg;
  reg [WORDS-1:0] s2_hi_lt_reg;
  reg [WORDS-1:0] s2_hi_eq_reg;
  reg [WORDS-1:0] s2_lo_lt_reg;
  reg [1:0] s2_resp_reg;
  reg s2_check_reg;
  reg [AREA_W+LIMB_W+STEP_W-1:0] s2_place_reg;

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && !stop;
    end
    for (k = 0; k < WORDS; k = k + 1) begin
      s2_high_zero_reg[k] <= (s1_data_reg[64*k+RES_W+:HIGH_W] == {HIGH_W{1'b0}});
      s2_hi_lt_reg[k] <= (s1_data_reg[64*k+HALF_W+:HALF_W] < s1_q_reg[RES_W-1:HALF_W]);
      s2_hi_eq_reg[k] <= (s1_data_reg[64*k+HALF_W+:HALF_W] == s1_q_reg[RES_W-1:HALF_W]);
      s2_lo_lt_reg[k] <= (s1_data_reg[64*k+:HALF_W] < s1_q_reg[HALF_W-1:0]);
    end
    s2_resp_reg  <= s1_resp_reg;
    s2_check_reg <= s1_check_reg;
    s2_place_reg <= s1_place_reg;
  end

  // first error of the job, a bus error ahead of the range of the same beat
  reg err_valid_reg;
  reg err_seen_reg;
  reg [STATUS_W-1:0] err_status_reg;
  reg [1:0] err_resp_reg;
  reg [AREA_W+LIMB_W+STEP_W-1:0] err_place_reg;

  wire [WORDS-1:0] s2_word_ok = s2_high_zero_reg & (s2_hi_lt_reg | (s2_hi_eq_reg & s2_lo_lt_reg));
  wire s2_bus_bad = s2_resp_reg[1];
  wire s2_range_bad = s2_check_reg && !(&s2_word_ok);
  wire err_take = s2_valid_reg && !stop && !err_seen_reg && (s2_bus_bad || s2_range_bad);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_seen_reg  <= 1'b0;
    end else begin
      err_valid_reg <= err_take;
      if (job_start) begin
        err_seen_reg <= 1'b0;
      end else if (err_take) begin
        err_seen_reg <= 1'b1;
      end
    end
    if (err_take) begin
      err_status_reg <= s2_bus_bad ? `FRS_KS_ST_BUS_ERROR : `FRS_KS_ST_INPUT_RANGE;
      err_resp_reg   <= s2_bus_bad ? s2_resp_reg : 2'd0;
      err_place_reg  <= s2_place_reg;
    end
  end

  assign rd_err_valid = err_valid_reg;
  assign rd_err_status = err_status_reg;
  assign rd_err_resp = err_resp_reg;
  assign {rd_err_area, rd_err_limb, rd_err_step} = err_place_reg;

  assign rd_idle = (&port_idle) && !arvalid_reg && tag_empty && !s1_valid_reg && !s2_valid_reg &&
      !err_valid_reg;

  // beats are counted against the tag, so RLAST and RID are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rlast = m_axi_rlast;
  wire [3:0] unused_rid = m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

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
