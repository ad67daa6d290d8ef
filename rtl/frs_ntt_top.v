`include "frs_ntt_defs.vh"

module frs_ntt_top #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input clk,
    input rst_n,

    input                           s_axil_awvalid,
    output                          s_axil_awready,
    input  [  `FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input  [                   2:0] s_axil_awprot,
    input                           s_axil_wvalid,
    output                          s_axil_wready,
    input  [  `FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input  [`FRS_NTT_AXIL_DW/8-1:0] s_axil_wstrb,
    output                          s_axil_bvalid,
    input                           s_axil_bready,
    output [                   1:0] s_axil_bresp,
    input                           s_axil_arvalid,
    output                          s_axil_arready,
    input  [  `FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input  [                   2:0] s_axil_arprot,
    output                          s_axil_rvalid,
    input                           s_axil_rready,
    output [  `FRS_NTT_AXIL_DW-1:0] s_axil_rdata,
    output [                   1:0] s_axil_rresp,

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

    output irq
);

  localparam WORD_W = (LOG_N_MAX + 1) / 2;

  // the memory port opens in the first cycle after reset is sampled high
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  wire                            live = rst_n && live_reg;

  // memory handshakes as the engines see them
  wire                            m_axi_arvalid_unit;
  wire                            m_axi_rready_unit;
  wire                            m_axi_awvalid_unit;
  wire                            m_axi_wvalid_unit;
  wire                            m_axi_bready_unit;
  wire                            m_axi_arready_unit = m_axi_arready && live;
  wire                            m_axi_rvalid_unit = m_axi_rvalid && live;
  wire                            m_axi_awready_unit = m_axi_awready && live;
  wire                            m_axi_wready_unit = m_axi_wready && live;
  wire                            m_axi_bvalid_unit = m_axi_bvalid && live;

  // queues
  wire                            jq_push;
  wire [     `FRS_NTT_DESC_W-1:0] jq_push_desc;
  wire                            jq_full;
  wire [`FRS_NTT_QUEUE_CNT_W-1:0] jq_level;
  wire                            jq_pop;
  wire                            jq_empty;
  wire [     `FRS_NTT_DESC_W-1:0] jq_head;
  wire                            cq_push;
  wire [      `FRS_NTT_CPL_W-1:0] cq_push_entry;
  wire                            cq_full;
  wire                            cq_pop;
  wire                            cq_empty;
  wire [      `FRS_NTT_CPL_W-1:0] cq_head;
  wire [`FRS_NTT_QUEUE_CNT_W-1:0] cq_level;

  // job control
  wire                            run_busy;
  wire                            abort_valid;
  wire [      `FRS_NTT_TAG_W-1:0] abort_tag;
  wire                            stop;

  // check phase and tables
  wire                            setup_start;
  wire                            setup_inverse;
  wire [     `FRS_NTT_LOGN_W-1:0] setup_log_n;
  wire [        `FRS_NTT_L_W-1:0] setup_l;
  wire [     `FRS_NTT_AXI_AW-1:0] setup_prm_addr;
  wire                            setup_done;
  wire                            setup_fail;
  wire [     `FRS_NTT_LIMB_W-1:0] setup_limb;
  wire [    `FRS_NTT_CHECK_W-1:0] setup_check;
  wire                            setup_idle;
  wire                            tbl_we;
  wire                            tbl_buf;
  wire [                     1:0] tbl_kind;
  wire [  `FRS_NTT_TBL_IDX_W-1:0] tbl_index;
  wire [      `FRS_NTT_RES_W-1:0] tbl_data;
  wire                            tbl_ready;
  wire                            tbl_ready_buf;
  wire                            tbl_release;
  wire                            tbl_release_buf;

  // batch commands
  wire                            bat_valid;
  wire                            bat_ready;
  wire                            bat_inverse;
  wire                            bat_pass;
  wire [     `FRS_NTT_LOGN_W-1:0] bat_log_n;
  wire [     `FRS_NTT_LIMB_W-1:0] bat_limb;
  wire [                     7:0] bat_index;
  wire                            bat_last;
  wire [     `FRS_NTT_AXI_AW-1:0] bat_rd_base;
  wire [     `FRS_NTT_AXI_AW-1:0] bat_wr_base;
  wire                            core_idle;
  wire                            lane_busy;

  // parameter reads
  wire                            prm_cmd_valid;
  wire                            prm_cmd_ready;
  wire [     `FRS_NTT_AXI_AW-1:0] prm_cmd_addr;
  wire [                     5:0] prm_cmd_beats;
  wire                            prm_valid;
  wire [     `FRS_NTT_AXI_DW-1:0] prm_data;
  wire [     `FRS_NTT_LIMB_W-1:0] q_limb;
  wire [      `FRS_NTT_RES_W-1:0] q_value;

  // segment reads
  wire                            rd_cmd_valid;
  wire                            rd_cmd_ready;
  wire [     `FRS_NTT_AXI_AW-1:0] rd_cmd_addr;
  wire [                     1:0] rd_cmd_region;
  wire [              WORD_W-1:0] rd_cmd_word;
  wire [     `FRS_NTT_LIMB_W-1:0] rd_cmd_limb;
  wire [    `FRS_NTT_PHASE_W-1:0] rd_cmd_phase;
  wire                            ld_valid;
  wire [                     1:0] ld_region;
  wire [              WORD_W-1:0] ld_word;
  wire [                     1:0] ld_beat;
  wire [     `FRS_NTT_AXI_DW-1:0] ld_data;

  // segment writes
  wire                            wr_valid;
  wire                            wr_ready;
  wire [     `FRS_NTT_AXI_DW-1:0] wr_data;
  wire                            wr_last;
  wire [     `FRS_NTT_AXI_AW-1:0] wr_addr;
  wire [     `FRS_NTT_LIMB_W-1:0] wr_limb;
  wire [    `FRS_NTT_PHASE_W-1:0] wr_phase;

  // errors and idle
  wire                            rd_err_valid;
  wire [   `FRS_NTT_STATUS_W-1:0] rd_err_status;
  wire [                     1:0] rd_err_resp;
  wire [     `FRS_NTT_LIMB_W-1:0] rd_err_limb;
  wire [    `FRS_NTT_PHASE_W-1:0] rd_err_phase;
  wire                            wr_err_valid;
  wire [                     1:0] wr_err_resp;
  wire [     `FRS_NTT_LIMB_W-1:0] wr_err_limb;
  wire [    `FRS_NTT_PHASE_W-1:0] wr_err_phase;
  wire                            rd_idle;
  wire                            wr_idle;

  // performance inputs, counted at the port
  wire                            perf_rd_beat = m_axi_rvalid && m_axi_rready;
  wire                            perf_wr_beat = m_axi_wvalid && m_axi_wready;

  frs_ntt_regs #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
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
      .run_busy      (run_busy),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .perf_rd_beat  (perf_rd_beat),
      .perf_wr_beat  (perf_wr_beat),
      .perf_lane_busy(lane_busy),
      .irq           (irq)
  );

  frs_ntt_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .jq_push      (jq_push),
      .jq_push_desc (jq_push_desc),
      .jq_full      (jq_full),
      .jq_level     (jq_level),
      .jq_pop       (jq_pop),
      .jq_empty     (jq_empty),
      .jq_head      (jq_head),
      .cq_push      (cq_push),
      .cq_push_entry(cq_push_entry),
      .cq_full      (cq_full),
      .cq_pop       (cq_pop),
      .cq_empty     (cq_empty),
      .cq_head      (cq_head),
      .cq_level     (cq_level)
  );

  frs_ntt_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .jq_empty      (jq_empty),
      .jq_head       (jq_head),
      .jq_pop        (jq_pop),
      .cq_push       (cq_push),
      .cq_push_entry (cq_push_entry),
      .cq_full       (cq_full),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .run_busy      (run_busy),
      .setup_start   (setup_start),
      .setup_inverse (setup_inverse),
      .setup_log_n   (setup_log_n),
      .setup_l       (setup_l),
      .setup_prm_addr(setup_prm_addr),
      .setup_done    (setup_done),
      .setup_fail    (setup_fail),
      .setup_limb    (setup_limb),
      .setup_check   (setup_check),
      .setup_idle    (setup_idle),
      .stop          (stop),
      .bat_valid     (bat_valid),
      .bat_ready     (bat_ready),
      .bat_inverse   (bat_inverse),
      .bat_pass      (bat_pass),
      .bat_log_n     (bat_log_n),
      .bat_limb      (bat_limb),
      .bat_index     (bat_index),
      .bat_last      (bat_last),
      .bat_rd_base   (bat_rd_base),
      .bat_wr_base   (bat_wr_base),
      .core_idle     (core_idle),
      .rd_err_valid  (rd_err_valid),
      .rd_err_status (rd_err_status),
      .rd_err_resp   (rd_err_resp),
      .rd_err_limb   (rd_err_limb),
      .rd_err_phase  (rd_err_phase),
      .wr_err_valid  (wr_err_valid),
      .wr_err_resp   (wr_err_resp),
      .wr_err_limb   (wr_err_limb),
      .wr_err_phase  (wr_err_phase),
      .rd_idle       (rd_idle),
      .wr_idle       (wr_idle)
  );

  frs_ntt_setup #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup_start    (setup_start),
      .setup_inverse  (setup_inverse),
      .setup_log_n    (setup_log_n),
      .setup_l        (setup_l),
      .setup_prm_addr (setup_prm_addr),
      .setup_done     (setup_done),
      .setup_fail     (setup_fail),
      .setup_limb     (setup_limb),
      .setup_check    (setup_check),
      .setup_idle     (setup_idle),
      .stop           (stop),
      .prm_cmd_valid  (prm_cmd_valid),
      .prm_cmd_ready  (prm_cmd_ready),
      .prm_cmd_addr   (prm_cmd_addr),
      .prm_cmd_beats  (prm_cmd_beats),
      .prm_valid      (prm_valid),
      .prm_data       (prm_data),
      .q_limb         (q_limb),
      .q_value        (q_value),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (tbl_release),
      .tbl_release_buf(tbl_release_buf)
  );

  frs_ntt_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(m_axi_arvalid_unit),
      .m_axi_arready(m_axi_arready_unit),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid_unit),
      .m_axi_rready (m_axi_rready_unit),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rid    (m_axi_rid),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_region(rd_cmd_region),
      .rd_cmd_word  (rd_cmd_word),
      .rd_cmd_limb  (rd_cmd_limb),
      .rd_cmd_phase (rd_cmd_phase),
      .ld_valid     (ld_valid),
      .ld_region    (ld_region),
      .ld_word      (ld_word),
      .ld_beat      (ld_beat),
      .ld_data      (ld_data),
      .prm_cmd_valid(prm_cmd_valid),
      .prm_cmd_ready(prm_cmd_ready),
      .prm_cmd_addr (prm_cmd_addr),
      .prm_cmd_beats(prm_cmd_beats),
      .prm_valid    (prm_valid),
      .prm_data     (prm_data),
      .q_limb       (q_limb),
      .q_value      (q_value),
      .rd_err_valid (rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_resp  (rd_err_resp),
      .rd_err_limb  (rd_err_limb),
      .rd_err_phase (rd_err_phase),
      .rd_idle      (rd_idle),
      .stop         (stop)
  );

  frs_ntt_dma_wr #(
      .NUM_LANES(NUM_LANES)
  ) u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid_unit),
      .m_axi_awready(m_axi_awready_unit),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid_unit),
      .m_axi_wready (m_axi_wready_unit),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid_unit),
      .m_axi_bready (m_axi_bready_unit),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_addr      (wr_addr),
      .wr_limb      (wr_limb),
      .wr_phase     (wr_phase),
      .wr_err_valid (wr_err_valid),
      .wr_err_resp  (wr_err_resp),
      .wr_err_limb  (wr_err_limb),
      .wr_err_phase (wr_err_phase),
      .wr_idle      (wr_idle),
      .stop         (stop)
  );

  frs_ntt_core #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .bat_valid      (bat_valid),
      .bat_ready      (bat_ready),
      .bat_inverse    (bat_inverse),
      .bat_pass       (bat_pass),
      .bat_log_n      (bat_log_n),
      .bat_limb       (bat_limb),
      .bat_index      (bat_index),
      .bat_last       (bat_last),
      .bat_rd_base    (bat_rd_base),
      .bat_wr_base    (bat_wr_base),
      .core_idle      (core_idle),
      .lane_busy      (lane_busy),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_region  (rd_cmd_region),
      .rd_cmd_word    (rd_cmd_word),
      .rd_cmd_limb    (rd_cmd_limb),
      .rd_cmd_phase   (rd_cmd_phase),
      .ld_valid       (ld_valid),
      .ld_region      (ld_region),
      .ld_word        (ld_word),
      .ld_beat        (ld_beat),
      .ld_data        (ld_data),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (tbl_release),
      .tbl_release_buf(tbl_release_buf),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_data        (wr_data),
      .wr_last        (wr_last),
      .wr_addr        (wr_addr),
      .wr_limb        (wr_limb),
      .wr_phase       (wr_phase)
  );

  // no transfer in reset or in the cycle it rises
  assign m_axi_arvalid = m_axi_arvalid_unit && live;
  assign m_axi_rready  = m_axi_rready_unit && live;
  assign m_axi_awvalid = m_axi_awvalid_unit && live;
  assign m_axi_wvalid  = m_axi_wvalid_unit && live;
  assign m_axi_bready  = m_axi_bready_unit && live;

endmodule
