`include "frs_ks_defs.vh"

module frs_ks_top #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8,
    parameter NUM_BF    = 8
) (
    input clk,
    input rst_n,

    input                          s_axil_awvalid,
    output                         s_axil_awready,
    input  [  `FRS_KS_AXIL_AW-1:0] s_axil_awaddr,
    input  [                  2:0] s_axil_awprot,
    input                          s_axil_wvalid,
    output                         s_axil_wready,
    input  [  `FRS_KS_AXIL_DW-1:0] s_axil_wdata,
    input  [`FRS_KS_AXIL_DW/8-1:0] s_axil_wstrb,
    output                         s_axil_bvalid,
    input                          s_axil_bready,
    output [                  1:0] s_axil_bresp,
    input                          s_axil_arvalid,
    output                         s_axil_arready,
    input  [  `FRS_KS_AXIL_AW-1:0] s_axil_araddr,
    input  [                  2:0] s_axil_arprot,
    output                         s_axil_rvalid,
    input                          s_axil_rready,
    output [  `FRS_KS_AXIL_DW-1:0] s_axil_rdata,
    output [                  1:0] s_axil_rresp,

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

    output irq
);

  // the memory port opens in the first cycle after reset is sampled high
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  wire live = rst_n && live_reg;

  // memory handshakes as the engines see them
  wire m_axi_arvalid_unit;
  wire m_axi_rready_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_bready_unit;
  wire m_axi_arready_unit = m_axi_arready && live;
  wire m_axi_rvalid_unit = m_axi_rvalid && live;
  wire m_axi_awready_unit = m_axi_awready && live;
  wire m_axi_wready_unit = m_axi_wready && live;
  wire m_axi_bvalid_unit = m_axi_bvalid && live;

  // queues
  wire jq_push;
  wire [`FRS_KS_JD_W-1:0] jq_push_desc;
  wire jq_full;
  wire [`FRS_KS_QUEUE_CNT_W-1:0] jq_level;
  wire job_valid;
  wire job_pop;
  wire [`FRS_KS_JD_W-1:0] job_desc;
  wire cpl_valid;
  wire cpl_ready;
  wire [`FRS_KS_CE_W-1:0] cpl_entry;
  wire cq_pop;
  wire cq_empty;
  wire [`FRS_KS_CE_W-1:0] cq_head;
  wire [`FRS_KS_QUEUE_CNT_W-1:0] cq_level;

  // job control
  wire running;
  wire abort_valid;
  wire [`FRS_KS_TAG_W-1:0] abort_tag;

  // read by the checkers and the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FRS_KS_STEP_W-1:0] job_step;
  /* verilator lint_on UNUSEDSIGNAL */

  wire job_start;
  wire stop;
  wire [`FRS_KS_LOGN_W-1:0] job_log_n;
  wire [`FRS_KS_LCNT_W-1:0] job_l;
  wire [`FRS_KS_LCNT_W-1:0] job_kl;
  wire [`FRS_KS_KCNT_W-1:0] job_k;
  wire [`FRS_KS_KCNT_W-1:0] job_alpha;
  wire [`FRS_KS_LCNT_W-1:0] job_dnum;
  wire [`FRS_KS_AXI_AW-1:0] job_prm_addr;

  // setup
  wire setup_done;
  wire setup_fail;
  wire [`FRS_KS_LIMB_W-1:0] setup_fail_limb;
  wire [`FRS_KS_CHECK_W-1:0] setup_fail_check;
  wire setup_idle;
  wire [`FRS_KS_LID_W-1:0] lt_lid_x;
  wire [`FRS_KS_LR_W-1:0] lt_rec_x;
  wire [`FRS_KS_LID_W-1:0] lt_lid_m;
  wire [`FRS_KS_LR_W-1:0] lt_rec_m;
  wire [`FRS_KS_LID_W-1:0] lt_lid_s;
  wire [`FRS_KS_LR_W-1:0] lt_rec_s;
  wire [`FRS_KS_LID_W-1:0] lt_lid_t;
  wire [`FRS_KS_LR_W-1:0] lt_rec_t;
  wire mat_rd_en;
  wire [`FRS_KS_MAT_W-1:0] mat_rd_addr;
  wire [`FRS_KS_RES_W-1:0] mat_rd_data;

  // table stream and tables
  wire tb_valid;
  wire tb_ready;
  wire [`FRS_KS_LID_W-1:0] tb_lid;
  wire tw_wr_en;
  wire tw_wr_buf;
  wire tw_wr_hi;
  wire [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx;
  wire [`FRS_KS_RES_W-1:0] tw_wr_data;
  wire tw_built;
  wire tw_freed;

  // command streams
  wire xcmd_valid;
  wire xcmd_ready;
  wire [`FRS_KS_XC_W-1:0] xcmd;
  wire mcmd_valid;
  wire mcmd_ready;
  wire [`FRS_KS_MC_W-1:0] mcmd;
  wire bcmd_valid;
  wire bcmd_ready;
  wire [`FRS_KS_BC_W-1:0] bcmd;

  // transform and accumulator exchange
  wire acc_valid;
  wire acc_ready;
  wire [`FRS_KS_QUAD_W-1:0] acc_data;
  wire ul_valid;
  wire ul_ready;
  wire [`FRS_KS_QUAD_W-1:0] ul_data;

  // read clients
  wire prm_rd_valid;
  wire prm_rd_ready;
  wire [`FRS_KS_RC_W-1:0] prm_rd_cmd;
  wire prm_rdata_valid;
  wire prm_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] prm_rdata;
  wire xf_rd_valid;
  wire xf_rd_ready;
  wire [`FRS_KS_RC_W-1:0] xf_rd_cmd;
  wire xf_rdata_valid;
  wire xf_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] xf_rdata;
  wire key0_rd_valid;
  wire key0_rd_ready;
  wire [`FRS_KS_RC_W-1:0] key0_rd_cmd;
  wire key0_rdata_valid;
  wire key0_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] key0_rdata;
  wire key1_rd_valid;
  wire key1_rd_ready;
  wire [`FRS_KS_RC_W-1:0] key1_rd_cmd;
  wire key1_rdata_valid;
  wire key1_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] key1_rdata;
  wire dir_rd_valid;
  wire dir_rd_ready;
  wire [`FRS_KS_RC_W-1:0] dir_rd_cmd;
  wire dir_rdata_valid;
  wire dir_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] dir_rdata;
  wire bc_rd_valid;
  wire bc_rd_ready;
  wire [`FRS_KS_RC_W-1:0] bc_rd_cmd;
  wire bc_rdata_valid;
  wire bc_rdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] bc_rdata;

  // write clients
  wire xf_wr_valid;
  wire xf_wr_ready;
  wire [`FRS_KS_WC_W-1:0] xf_wr_cmd;
  wire xf_wdata_valid;
  wire xf_wdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] xf_wdata;
  wire bc_wr_valid;
  wire bc_wr_ready;
  wire [`FRS_KS_WC_W-1:0] bc_wr_cmd;
  wire bc_wdata_valid;
  wire bc_wdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] bc_wdata;
  wire mac_wr_valid;
  wire mac_wr_ready;
  wire [`FRS_KS_WC_W-1:0] mac_wr_cmd;
  wire mac_wdata_valid;
  wire mac_wdata_ready;
  wire [`FRS_KS_AXI_DW-1:0] mac_wdata;

  // write counts for the watermarks
  wire [`FRS_KS_WM_W-1:0] b_count_xform;
  wire [`FRS_KS_WM_W-1:0] b_count_bconv;
  wire [`FRS_KS_WM_W-1:0] b_count_mac;

  // errors and idle
  wire rd_err_valid;
  wire [`FRS_KS_STATUS_W-1:0] rd_err_status;
  wire [`FRS_KS_AREA_W-1:0] rd_err_area;
  wire [`FRS_KS_LIMB_W-1:0] rd_err_limb;
  wire [`FRS_KS_STEP_W-1:0] rd_err_step;
  wire [1:0] rd_err_resp;
  wire wr_err_valid;
  wire [1:0] wr_err_resp;
  wire [`FRS_KS_AREA_W-1:0] wr_err_area;
  wire [`FRS_KS_STEP_W-1:0] wr_err_step;
  wire rd_idle;
  wire wr_idle;
  wire xform_idle;
  wire mac_idle;
  wire bconv_idle;

  // performance inputs, counted at the port
  wire lane_busy;
  wire conv_busy;
  wire perf_rd_beat = m_axi_rvalid && m_axi_rready;
  wire perf_wr_beat = m_axi_wvalid && m_axi_wready;

  frs_ks_regs #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX),
      .NUM_BF   (NUM_BF)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .jq_push       (jq_push),
      .jq_push_desc  (jq_push_desc),
      .jq_full       (jq_full),
      .jq_level      (jq_level),
      .cq_pop        (cq_pop),
      .cq_empty      (cq_empty),
      .cq_head       (cq_head),
      .cq_level      (cq_level),
      .running       (running),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .perf_rd_beat  (perf_rd_beat),
      .perf_wr_beat  (perf_wr_beat),
      .perf_lane_busy(lane_busy),
      .perf_conv_busy(conv_busy),
      .irq           (irq)
  );

  frs_ks_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .jq_push     (jq_push),
      .jq_push_desc(jq_push_desc),
      .jq_full     (jq_full),
      .jq_level    (jq_level),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_desc    (job_desc),
      .cpl_valid   (cpl_valid),
      .cpl_ready   (cpl_ready),
      .cpl_entry   (cpl_entry),
      .cq_pop      (cq_pop),
      .cq_empty    (cq_empty),
      .cq_head     (cq_head),
      .cq_level    (cq_level)
  );

  frs_ks_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_desc        (job_desc),
      .job_pop         (job_pop),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_entry       (cpl_entry),
      .running         (running),
      .job_step        (job_step),
      .job_start       (job_start),
      .stop            (stop),
      .job_log_n       (job_log_n),
      .job_l           (job_l),
      .job_kl          (job_kl),
      .job_k           (job_k),
      .job_alpha       (job_alpha),
      .job_dnum        (job_dnum),
      .job_prm_addr    (job_prm_addr),
      .setup_done      (setup_done),
      .setup_fail      (setup_fail),
      .setup_fail_limb (setup_fail_limb),
      .setup_fail_check(setup_fail_check),
      .setup_idle      (setup_idle),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_lid          (tb_lid),
      .xcmd_valid      (xcmd_valid),
      .xcmd_ready      (xcmd_ready),
      .xcmd            (xcmd),
      .mcmd_valid      (mcmd_valid),
      .mcmd_ready      (mcmd_ready),
      .mcmd            (mcmd),
      .bcmd_valid      (bcmd_valid),
      .bcmd_ready      (bcmd_ready),
      .bcmd            (bcmd),
      .xform_idle      (xform_idle),
      .mac_idle        (mac_idle),
      .bconv_idle      (bconv_idle),
      .rd_idle         (rd_idle),
      .wr_idle         (wr_idle),
      .rd_err_valid    (rd_err_valid),
      .rd_err_status   (rd_err_status),
      .rd_err_area     (rd_err_area),
      .rd_err_limb     (rd_err_limb),
      .rd_err_step     (rd_err_step),
      .rd_err_resp     (rd_err_resp),
      .wr_err_valid    (wr_err_valid),
      .wr_err_resp     (wr_err_resp),
      .wr_err_area     (wr_err_area),
      .wr_err_step     (wr_err_step)
  );

  frs_ks_setup #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .stop            (stop),
      .job_log_n       (job_log_n),
      .job_l           (job_l),
      .job_kl          (job_kl),
      .job_k           (job_k),
      .job_alpha       (job_alpha),
      .job_dnum        (job_dnum),
      .job_prm_addr    (job_prm_addr),
      .setup_done      (setup_done),
      .setup_fail      (setup_fail),
      .setup_fail_limb (setup_fail_limb),
      .setup_fail_check(setup_fail_check),
      .prm_rd_valid    (prm_rd_valid),
      .prm_rd_ready    (prm_rd_ready),
      .prm_rd_cmd      (prm_rd_cmd),
      .prm_rdata_valid (prm_rdata_valid),
      .prm_rdata_ready (prm_rdata_ready),
      .prm_rdata       (prm_rdata),
      .lt_lid_x        (lt_lid_x),
      .lt_rec_x        (lt_rec_x),
      .lt_lid_m        (lt_lid_m),
      .lt_rec_m        (lt_rec_m),
      .lt_lid_s        (lt_lid_s),
      .lt_rec_s        (lt_rec_s),
      .lt_lid_t        (lt_lid_t),
      .lt_rec_t        (lt_rec_t),
      .mat_rd_en       (mat_rd_en),
      .mat_rd_addr     (mat_rd_addr),
      .mat_rd_data     (mat_rd_data),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_lid          (tb_lid),
      .tw_wr_en        (tw_wr_en),
      .tw_wr_buf       (tw_wr_buf),
      .tw_wr_hi        (tw_wr_hi),
      .tw_wr_idx       (tw_wr_idx),
      .tw_wr_data      (tw_wr_data),
      .tw_built        (tw_built),
      .tw_freed        (tw_freed),
      .setup_idle      (setup_idle)
  );

  frs_ks_dma_rd u_dma_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arvalid   (m_axi_arvalid_unit),
      .m_axi_arready   (m_axi_arready_unit),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (m_axi_rvalid_unit),
      .m_axi_rready    (m_axi_rready_unit),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rid       (m_axi_rid),
      .prm_rd_valid    (prm_rd_valid),
      .prm_rd_ready    (prm_rd_ready),
      .prm_rd_cmd      (prm_rd_cmd),
      .prm_rdata_valid (prm_rdata_valid),
      .prm_rdata_ready (prm_rdata_ready),
      .prm_rdata       (prm_rdata),
      .xf_rd_valid     (xf_rd_valid),
      .xf_rd_ready     (xf_rd_ready),
      .xf_rd_cmd       (xf_rd_cmd),
      .xf_rdata_valid  (xf_rdata_valid),
      .xf_rdata_ready  (xf_rdata_ready),
      .xf_rdata        (xf_rdata),
      .key0_rd_valid   (key0_rd_valid),
      .key0_rd_ready   (key0_rd_ready),
      .key0_rd_cmd     (key0_rd_cmd),
      .key0_rdata_valid(key0_rdata_valid),
      .key0_rdata_ready(key0_rdata_ready),
      .key0_rdata      (key0_rdata),
      .key1_rd_valid   (key1_rd_valid),
      .key1_rd_ready   (key1_rd_ready),
      .key1_rd_cmd     (key1_rd_cmd),
      .key1_rdata_valid(key1_rdata_valid),
      .key1_rdata_ready(key1_rdata_ready),
      .key1_rdata      (key1_rdata),
      .dir_rd_valid    (dir_rd_valid),
      .dir_rd_ready    (dir_rd_ready),
      .dir_rd_cmd      (dir_rd_cmd),
      .dir_rdata_valid (dir_rdata_valid),
      .dir_rdata_ready (dir_rdata_ready),
      .dir_rdata       (dir_rdata),
      .bc_rd_valid     (bc_rd_valid),
      .bc_rd_ready     (bc_rd_ready),
      .bc_rd_cmd       (bc_rd_cmd),
      .bc_rdata_valid  (bc_rdata_valid),
      .bc_rdata_ready  (bc_rdata_ready),
      .bc_rdata        (bc_rdata),
      .b_count_xform   (b_count_xform),
      .b_count_bconv   (b_count_bconv),
      .b_count_mac     (b_count_mac),
      .rd_err_valid    (rd_err_valid),
      .rd_err_status   (rd_err_status),
      .rd_err_area     (rd_err_area),
      .rd_err_limb     (rd_err_limb),
      .rd_err_step     (rd_err_step),
      .rd_err_resp     (rd_err_resp),
      .job_start       (job_start),
      .stop            (stop),
      .rd_idle         (rd_idle)
  );

  frs_ks_dma_wr u_dma_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awvalid  (m_axi_awvalid_unit),
      .m_axi_awready  (m_axi_awready_unit),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid_unit),
      .m_axi_wready   (m_axi_wready_unit),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid_unit),
      .m_axi_bready   (m_axi_bready_unit),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bid      (m_axi_bid),
      .xf_wr_valid    (xf_wr_valid),
      .xf_wr_ready    (xf_wr_ready),
      .xf_wr_cmd      (xf_wr_cmd),
      .xf_wdata_valid (xf_wdata_valid),
      .xf_wdata_ready (xf_wdata_ready),
      .xf_wdata       (xf_wdata),
      .bc_wr_valid    (bc_wr_valid),
      .bc_wr_ready    (bc_wr_ready),
      .bc_wr_cmd      (bc_wr_cmd),
      .bc_wdata_valid (bc_wdata_valid),
      .bc_wdata_ready (bc_wdata_ready),
      .bc_wdata       (bc_wdata),
      .mac_wr_valid   (mac_wr_valid),
      .mac_wr_ready   (mac_wr_ready),
      .mac_wr_cmd     (mac_wr_cmd),
      .mac_wdata_valid(mac_wdata_valid),
      .mac_wdata_ready(mac_wdata_ready),
      .mac_wdata      (mac_wdata),
      .b_count_xform  (b_count_xform),
      .b_count_bconv  (b_count_bconv),
      .b_count_mac    (b_count_mac),
      .wr_err_valid   (wr_err_valid),
      .wr_err_resp    (wr_err_resp),
      .wr_err_area    (wr_err_area),
      .wr_err_step    (wr_err_step),
      .job_start      (job_start),
      .stop           (stop),
      .wr_idle        (wr_idle)
  );

  frs_ks_xform #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_xform (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job_start),
      .stop       (stop),
      .job_log_n  (job_log_n),
      .cmd_valid  (xcmd_valid),
      .cmd_ready  (xcmd_ready),
      .cmd        (xcmd),
      .lt_lid     (lt_lid_x),
      .lt_rec     (lt_rec_x),
      .tw_wr_en   (tw_wr_en),
      .tw_wr_buf  (tw_wr_buf),
      .tw_wr_hi   (tw_wr_hi),
      .tw_wr_idx  (tw_wr_idx),
      .tw_wr_data (tw_wr_data),
      .tw_built   (tw_built),
      .tw_freed   (tw_freed),
      .rd_valid   (xf_rd_valid),
      .rd_ready   (xf_rd_ready),
      .rd_cmd     (xf_rd_cmd),
      .rdata_valid(xf_rdata_valid),
      .rdata_ready(xf_rdata_ready),
      .rdata      (xf_rdata),
      .wr_valid   (xf_wr_valid),
      .wr_ready   (xf_wr_ready),
      .wr_cmd     (xf_wr_cmd),
      .wdata_valid(xf_wdata_valid),
      .wdata_ready(xf_wdata_ready),
      .wdata      (xf_wdata),
      .acc_valid  (acc_valid),
      .acc_ready  (acc_ready),
      .acc_data   (acc_data),
      .ul_valid   (ul_valid),
      .ul_ready   (ul_ready),
      .ul_data    (ul_data),
      .lane_busy  (lane_busy),
      .xform_idle (xform_idle)
  );

  frs_ks_mac #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_mac (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .stop              (stop),
      .job_log_n         (job_log_n),
      .cmd_valid         (mcmd_valid),
      .cmd_ready         (mcmd_ready),
      .cmd               (mcmd),
      .lt_lid            (lt_lid_m),
      .lt_rec            (lt_rec_m),
      .key0_rd_valid     (key0_rd_valid),
      .key0_rd_ready     (key0_rd_ready),
      .key0_rd_cmd       (key0_rd_cmd),
      .key0_rdata_valid  (key0_rdata_valid),
      .key0_rdata_ready  (key0_rdata_ready),
      .key0_rdata        (key0_rdata),
      .key1_rd_valid     (key1_rd_valid),
      .key1_rd_ready     (key1_rd_ready),
      .key1_rd_cmd       (key1_rd_cmd),
      .key1_rdata_valid  (key1_rdata_valid),
      .key1_rdata_ready  (key1_rdata_ready),
      .key1_rdata        (key1_rdata),
      .direct_rd_valid   (dir_rd_valid),
      .direct_rd_ready   (dir_rd_ready),
      .direct_rd_cmd     (dir_rd_cmd),
      .direct_rdata_valid(dir_rdata_valid),
      .direct_rdata_ready(dir_rdata_ready),
      .direct_rdata      (dir_rdata),
      .out_wr_valid      (mac_wr_valid),
      .out_wr_ready      (mac_wr_ready),
      .out_wr_cmd        (mac_wr_cmd),
      .out_wdata_valid   (mac_wdata_valid),
      .out_wdata_ready   (mac_wdata_ready),
      .out_wdata         (mac_wdata),
      .ul_valid          (ul_valid),
      .ul_ready          (ul_ready),
      .ul_data           (ul_data),
      .acc_valid         (acc_valid),
      .acc_ready         (acc_ready),
      .acc_data          (acc_data),
      .mac_idle          (mac_idle)
  );

  frs_ks_bconv #(
      .LOG_N_MAX(LOG_N_MAX),
      .K_MAX    (K_MAX)
  ) u_bconv (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .stop          (stop),
      .job_log_n     (job_log_n),
      .cmd_valid     (bcmd_valid),
      .cmd_ready     (bcmd_ready),
      .cmd           (bcmd),
      .lt_lid_s      (lt_lid_s),
      .lt_rec_s      (lt_rec_s),
      .lt_lid_t      (lt_lid_t),
      .lt_rec_t      (lt_rec_t),
      .mat_rd_en     (mat_rd_en),
      .mat_rd_addr   (mat_rd_addr),
      .mat_rd_data   (mat_rd_data),
      .bc_rd_valid   (bc_rd_valid),
      .bc_rd_ready   (bc_rd_ready),
      .bc_rd_cmd     (bc_rd_cmd),
      .bc_rdata_valid(bc_rdata_valid),
      .bc_rdata_ready(bc_rdata_ready),
      .bc_rdata      (bc_rdata),
      .bc_wr_valid   (bc_wr_valid),
      .bc_wr_ready   (bc_wr_ready),
      .bc_wr_cmd     (bc_wr_cmd),
      .bc_wdata_valid(bc_wdata_valid),
      .bc_wdata_ready(bc_wdata_ready),
      .bc_wdata      (bc_wdata),
      .conv_busy     (conv_busy),
      .bconv_idle    (bconv_idle)
  );

  // no transfer in reset or in the cycle it rises
  assign m_axi_arvalid = m_axi_arvalid_unit && live;
  assign m_axi_rready  = m_axi_rready_unit && live;
  assign m_axi_awvalid = m_axi_awvalid_unit && live;
  assign m_axi_wvalid  = m_axi_wvalid_unit && live;
  assign m_axi_bready  = m_axi_bready_unit && live;

endmodule
