`include "frs_defs.vh"

module frs_top #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter NUM_BF    = 8
) (
    input clk,
    input rst_n,

    input                       s_axil_awvalid,
    output                      s_axil_awready,
    input  [  `FRS_AXIL_AW-1:0] s_axil_awaddr,
    input  [               2:0] s_axil_awprot,
    input                       s_axil_wvalid,
    output                      s_axil_wready,
    input  [  `FRS_AXIL_DW-1:0] s_axil_wdata,
    input  [`FRS_AXIL_DW/8-1:0] s_axil_wstrb,
    output                      s_axil_bvalid,
    input                       s_axil_bready,
    output [               1:0] s_axil_bresp,
    input                       s_axil_arvalid,
    output                      s_axil_arready,
    input  [  `FRS_AXIL_AW-1:0] s_axil_araddr,
    input  [               2:0] s_axil_arprot,
    output                      s_axil_rvalid,
    input                       s_axil_rready,
    output [  `FRS_AXIL_DW-1:0] s_axil_rdata,
    output [               1:0] s_axil_rresp,

    output                     m_axi_arvalid,
    input                      m_axi_arready,
    output [  `FRS_AXI_AW-1:0] m_axi_araddr,
    output [              7:0] m_axi_arlen,
    output [              2:0] m_axi_arsize,
    output [              1:0] m_axi_arburst,
    output [              3:0] m_axi_arid,
    output [              3:0] m_axi_arcache,
    output [              2:0] m_axi_arprot,
    input                      m_axi_rvalid,
    output                     m_axi_rready,
    input  [  `FRS_AXI_DW-1:0] m_axi_rdata,
    input  [              1:0] m_axi_rresp,
    input                      m_axi_rlast,
    input  [              3:0] m_axi_rid,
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

    output irq
);

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));

  // handshakes held low while in reset
  wire                        s_axil_awready_unit;
  wire                        s_axil_wready_unit;
  wire                        s_axil_bvalid_unit;
  wire                        s_axil_arready_unit;
  wire                        s_axil_rvalid_unit;
  wire                        m_axi_arvalid_unit;
  wire                        m_axi_rready_unit;
  wire                        m_axi_awvalid_unit;
  wire                        m_axi_wvalid_unit;
  wire                        m_axi_bready_unit;
  wire                        irq_unit;

  // queues
  wire                        jq_push;
  wire [     `FRS_DESC_W-1:0] jq_push_desc;
  wire                        jq_full;
  wire [`FRS_QUEUE_CNT_W-1:0] jq_level;
  wire                        jq_pop;
  wire                        jq_empty;
  wire [     `FRS_DESC_W-1:0] jq_head;
  wire                        cq_push;
  wire [      `FRS_CPL_W-1:0] cq_push_entry;
  wire                        cq_full;
  wire                        cq_pop;
  wire                        cq_empty;
  wire [      `FRS_CPL_W-1:0] cq_head;
  wire [`FRS_QUEUE_CNT_W-1:0] cq_level;

  // job control
  wire                        run_busy;
  wire                        abort_valid;
  wire [      `FRS_TAG_W-1:0] abort_tag;
  wire                        adm_valid;
  wire [     `FRS_SLOT_W-1:0] adm_slot;
  wire                        rel_valid;
  wire [     `FRS_SLOT_W-1:0] rel_slot;

  // slot state
  wire [             4*2-1:0] slot_state;
  wire [    4*`FRS_GEN_W-1:0] slot_gen;
  wire [   4*`FRS_LOCK_W-1:0] slot_lock;
  wire [   4*`FRS_FAIL_W-1:0] slot_fail_code;
  wire [    4*`FRS_LVL_W-1:0] slot_fail_limb;
  wire [   4*`FRS_LOGN_W-1:0] slot_logn;
  wire [    4*`FRS_LVL_W-1:0] slot_lvl;
  wire [                 3:0] slot_signed;

  // shadow and commit
  wire                        sh_wr_en;
  wire [     `FRS_SLOT_W-1:0] sh_wr_slot;
  wire [                 6:0] sh_wr_index;
  wire [                31:0] sh_wr_data;
  wire                        sh_wr_ok;
  wire                        sh_rd_en;
  wire [     `FRS_SLOT_W-1:0] sh_rd_slot;
  wire [                 6:0] sh_rd_index;
  wire                        sh_rd_valid;
  wire [                31:0] sh_rd_data;
  wire                        cm_en;
  wire [     `FRS_SLOT_W-1:0] cm_slot;
  wire                        cm_ok;
  wire                        commit_done;

  // derivation engine
  wire                        dv_start;
  wire [     `FRS_SLOT_W-1:0] dv_slot;
  wire [     `FRS_LOGN_W-1:0] dv_logn;
  wire [      `FRS_LVL_W-1:0] dv_lvl;
  wire                        dv_busy;
  wire                        dv_sh_rd_en;
  wire [      `FRS_LVL_W-1:0] dv_sh_rd_limb;
  wire [                35:0] dv_sh_q;
  wire                        dv_sh_q_big;
  wire [                35:0] dv_sh_psi;
  wire                        dv_sh_psi_big;
  wire                        dv_cw_en;
  wire [            CA_W-1:0] dv_cw_addr;
  wire [    `FRS_CONST_W-1:0] dv_cw_data;
  wire                        dv_cr_en;
  wire [            CA_W-1:0] dv_cr_addr;
  wire [    `FRS_CONST_W-1:0] dv_cr_data;
  wire                        dv_done;
  wire                        dv_ok;
  wire [     `FRS_FAIL_W-1:0] dv_fail_code;
  wire [      `FRS_LVL_W-1:0] dv_fail_limb;

  // job constant port
  wire                        jr_en;
  wire [     `FRS_SLOT_W-1:0] jr_slot;
  wire [            CA_W-1:0] jr_addr;
  wire [    `FRS_CONST_W-1:0] jr_data;

  // read engine
  wire                        rd_cmd_valid;
  wire                        rd_cmd_ready;
  wire [     `FRS_AXI_AW-1:0] rd_cmd_addr;
  wire [                16:0] rd_cmd_words;
  wire [                35:0] rd_cmd_q;
  wire                        rd_cmd_dest;
  wire                        rd_cmd_half;
  wire [      `FRS_LVL_W-1:0] rd_cmd_row;
  wire [                16:0] rd_load_limit;
  wire                        rd_seg_done;
  wire                        rd_seg_dest;
  wire                        rd_seg_half;
  wire [      `FRS_LVL_W-1:0] rd_seg_row;
  wire                        rd_err_valid;
  wire [                 1:0] rd_err_resp;
  wire                        rd_range_err;
  wire                        rd_idle;
  wire                        ld_valid;
  wire                        ld_half;
  wire [       LOG_N_MAX-1:0] ld_addr;
  wire [            4*36-1:0] ld_data;
  wire                        tw_valid;
  wire                        tw_half;
  wire [      `FRS_LVL_W-1:0] tw_row;
  wire [                 7:0] tw_col;
  wire [            4*36-1:0] tw_data;
  wire                        tw_row_done;

  // write engine
  wire                        wr_cmd_valid;
  wire                        wr_cmd_ready;
  wire [     `FRS_AXI_AW-1:0] wr_cmd_addr;
  wire [                17:0] wr_cmd_beats;
  wire                        wr_cmd_src;
  wire                        wr_err_valid;
  wire [                 1:0] wr_err_resp;
  wire                        wr_idle;
  wire                        dma_stop;
  wire                        eng_flush;

  // transform engine
  wire [     `FRS_LOGN_W-1:0] log_n;
  wire                        sb_start;
  wire                        sb_sel;
  wire [                35:0] sb_q;
  wire [                35:0] sb_qinv;
  wire [                35:0] sb_one;
  wire [                35:0] sb_psi_inv;
  wire [                35:0] sb_psi_inv_hi;
  wire                        sb_busy;
  wire                        xf_start;
  wire                        xf_half;
  wire                        xf_sel;
  wire [                35:0] xf_q;
  wire [                35:0] xf_qinv;
  wire [                35:0] xf_ninv;
  wire [                35:0] xf_last_tw;
  wire                        xf_busy;
  wire [                 3:0] bf_issued;
  wire                        ul_start;
  wire                        ul_half;
  wire                        ul_busy;
  wire [         LOG_N_MAX:0] ul_count;
  wire                        ul_valid;
  wire                        ul_ready;
  wire [            4*36-1:0] ul_data;

  // reconstruction
  wire                        rc_start;
  wire [      `FRS_LVL_W-1:0] rc_lvl;
  wire [                 8:0] rc_tiles;
  wire                        rc_signed;
  wire [    `FRS_WORDS_W-1:0] rc_words;
  wire [        L_MAX*36-1:0] job_q;
  wire [        L_MAX*36-1:0] job_qinv;
  wire [  L_MAX*`FRS_K_W-1:0] job_k;
  wire [        L_MAX*36-1:0] job_qbig;
  wire [        L_MAX*36-1:0] job_half;
  wire                        gc_rd_en;
  wire [            CA_W-1:0] gc_rd_addr;
  wire                        tb_release;
  wire                        tb_release_half;
  wire                        rc_done;
  wire                        dig_rd_en;
  wire                        dig_rd_half;
  wire [      `FRS_LVL_W-1:0] dig_rd_row;
  wire [                 3:0] dig_rd_group;
  wire [           16*36-1:0] dig_rd_data;
  wire [                 1:0] dig_full;
  wire                        dig_release;
  wire                        dig_release_half;
  wire                        pk_valid;
  wire                        pk_ready;
  wire [        L_MAX*36-1:0] pk_value;
  wire                        pk_neg;
  wire                        po_valid;
  wire                        po_ready;
  wire [     `FRS_AXI_DW-1:0] po_data;

  // performance counters
  wire [                31:0] perf_xform;
  wire [                31:0] perf_bfly;
  wire [                31:0] perf_recon;

  frs_regs #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .NUM_BF   (NUM_BF)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready_unit),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready_unit),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid_unit),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready_unit),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid_unit),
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
      .adm_valid     (adm_valid),
      .adm_slot      (adm_slot),
      .slot_state    (slot_state),
      .slot_gen      (slot_gen),
      .slot_lock     (slot_lock),
      .slot_fail_code(slot_fail_code),
      .slot_fail_limb(slot_fail_limb),
      .slot_logn     (slot_logn),
      .slot_lvl      (slot_lvl),
      .slot_signed   (slot_signed),
      .sh_wr_en      (sh_wr_en),
      .sh_wr_slot    (sh_wr_slot),
      .sh_wr_index   (sh_wr_index),
      .sh_wr_data    (sh_wr_data),
      .sh_wr_ok      (sh_wr_ok),
      .sh_rd_en      (sh_rd_en),
      .sh_rd_slot    (sh_rd_slot),
      .sh_rd_index   (sh_rd_index),
      .sh_rd_valid   (sh_rd_valid),
      .sh_rd_data    (sh_rd_data),
      .cm_en         (cm_en),
      .cm_slot       (cm_slot),
      .cm_ok         (cm_ok),
      .commit_done   (commit_done),
      .perf_xform    (perf_xform),
      .perf_bfly     (perf_bfly),
      .perf_recon    (perf_recon),
      .irq           (irq_unit)
  );

  frs_queue u_queue (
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

  frs_slots #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .sh_wr_en      (sh_wr_en),
      .sh_wr_slot    (sh_wr_slot),
      .sh_wr_index   (sh_wr_index),
      .sh_wr_data    (sh_wr_data),
      .sh_wr_ok      (sh_wr_ok),
      .sh_rd_en      (sh_rd_en),
      .sh_rd_slot    (sh_rd_slot),
      .sh_rd_index   (sh_rd_index),
      .sh_rd_valid   (sh_rd_valid),
      .sh_rd_data    (sh_rd_data),
      .cm_en         (cm_en),
      .cm_slot       (cm_slot),
      .cm_ok         (cm_ok),
      .commit_done   (commit_done),
      .adm_valid     (adm_valid),
      .adm_slot      (adm_slot),
      .rel_valid     (rel_valid),
      .rel_slot      (rel_slot),
      .slot_state    (slot_state),
      .slot_gen      (slot_gen),
      .slot_lock     (slot_lock),
      .slot_fail_code(slot_fail_code),
      .slot_fail_limb(slot_fail_limb),
      .slot_logn     (slot_logn),
      .slot_lvl      (slot_lvl),
      .slot_signed   (slot_signed),
      .dv_start      (dv_start),
      .dv_slot       (dv_slot),
      .dv_logn       (dv_logn),
      .dv_lvl        (dv_lvl),
      .dv_busy       (dv_busy),
      .dv_sh_rd_en   (dv_sh_rd_en),
      .dv_sh_rd_limb (dv_sh_rd_limb),
      .dv_sh_q       (dv_sh_q),
      .dv_sh_q_big   (dv_sh_q_big),
      .dv_sh_psi     (dv_sh_psi),
      .dv_sh_psi_big (dv_sh_psi_big),
      .dv_cw_en      (dv_cw_en),
      .dv_cw_addr    (dv_cw_addr),
      .dv_cw_data    (dv_cw_data),
      .dv_cr_en      (dv_cr_en),
      .dv_cr_addr    (dv_cr_addr),
      .dv_cr_data    (dv_cr_data),
      .dv_done       (dv_done),
      .dv_ok         (dv_ok),
      .dv_fail_code  (dv_fail_code),
      .dv_fail_limb  (dv_fail_limb),
      .jr_en         (jr_en),
      .jr_slot       (jr_slot),
      .jr_addr       (jr_addr),
      .jr_data       (jr_data)
  );

  frs_derive #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) u_derive (
      .clk          (clk),
      .rst_n        (rst_n),
      .dv_start     (dv_start),
      .dv_slot      (dv_slot),
      .dv_logn      (dv_logn),
      .dv_lvl       (dv_lvl),
      .dv_busy      (dv_busy),
      .dv_sh_rd_en  (dv_sh_rd_en),
      .dv_sh_rd_limb(dv_sh_rd_limb),
      .dv_sh_q      (dv_sh_q),
      .dv_sh_q_big  (dv_sh_q_big),
      .dv_sh_psi    (dv_sh_psi),
      .dv_sh_psi_big(dv_sh_psi_big),
      .dv_cw_en     (dv_cw_en),
      .dv_cw_addr   (dv_cw_addr),
      .dv_cw_data   (dv_cw_data),
      .dv_cr_en     (dv_cr_en),
      .dv_cr_addr   (dv_cr_addr),
      .dv_cr_data   (dv_cr_data),
      .dv_done      (dv_done),
      .dv_ok        (dv_ok),
      .dv_fail_code (dv_fail_code),
      .dv_fail_limb (dv_fail_limb)
  );

  frs_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .NUM_BF   (NUM_BF)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .jq_empty       (jq_empty),
      .jq_head        (jq_head),
      .jq_pop         (jq_pop),
      .cq_push        (cq_push),
      .cq_push_entry  (cq_push_entry),
      .cq_full        (cq_full),
      .rel_valid      (rel_valid),
      .rel_slot       (rel_slot),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .run_busy       (run_busy),
      .slot_logn      (slot_logn),
      .slot_lvl       (slot_lvl),
      .slot_signed    (slot_signed),
      .jr_en          (jr_en),
      .jr_slot        (jr_slot),
      .jr_addr        (jr_addr),
      .jr_data        (jr_data),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_words   (rd_cmd_words),
      .rd_cmd_q       (rd_cmd_q),
      .rd_cmd_dest    (rd_cmd_dest),
      .rd_cmd_half    (rd_cmd_half),
      .rd_cmd_row     (rd_cmd_row),
      .rd_load_limit  (rd_load_limit),
      .rd_seg_done    (rd_seg_done),
      .rd_seg_dest    (rd_seg_dest),
      .rd_seg_half    (rd_seg_half),
      .rd_seg_row     (rd_seg_row),
      .rd_err_valid   (rd_err_valid),
      .rd_err_resp    (rd_err_resp),
      .rd_range_err   (rd_range_err),
      .rd_idle        (rd_idle),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd_addr    (wr_cmd_addr),
      .wr_cmd_beats   (wr_cmd_beats),
      .wr_cmd_src     (wr_cmd_src),
      .wr_err_valid   (wr_err_valid),
      .wr_err_resp    (wr_err_resp),
      .wr_idle        (wr_idle),
      .dma_stop       (dma_stop),
      .eng_flush      (eng_flush),
      .log_n          (log_n),
      .sb_start       (sb_start),
      .sb_sel         (sb_sel),
      .sb_q           (sb_q),
      .sb_qinv        (sb_qinv),
      .sb_one         (sb_one),
      .sb_psi_inv     (sb_psi_inv),
      .sb_psi_inv_hi  (sb_psi_inv_hi),
      .sb_busy        (sb_busy),
      .xf_start       (xf_start),
      .xf_half        (xf_half),
      .xf_sel         (xf_sel),
      .xf_q           (xf_q),
      .xf_qinv        (xf_qinv),
      .xf_ninv        (xf_ninv),
      .xf_last_tw     (xf_last_tw),
      .xf_busy        (xf_busy),
      .ul_start       (ul_start),
      .ul_half        (ul_half),
      .ul_busy        (ul_busy),
      .ul_count       (ul_count),
      .bf_issued      (bf_issued),
      .rc_start       (rc_start),
      .rc_lvl         (rc_lvl),
      .rc_tiles       (rc_tiles),
      .rc_signed      (rc_signed),
      .rc_words       (rc_words),
      .job_q          (job_q),
      .job_qinv       (job_qinv),
      .job_k          (job_k),
      .job_qbig       (job_qbig),
      .job_half       (job_half),
      .gc_rd_en       (gc_rd_en),
      .gc_rd_addr     (gc_rd_addr),
      .tb_release     (tb_release),
      .tb_release_half(tb_release_half),
      .rc_done        (rc_done),
      .perf_xform     (perf_xform),
      .perf_bfly      (perf_bfly),
      .perf_recon     (perf_recon)
  );

  frs_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(m_axi_arvalid_unit),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_unit),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rid    (m_axi_rid),
      .cmd_valid    (rd_cmd_valid),
      .cmd_ready    (rd_cmd_ready),
      .cmd_addr     (rd_cmd_addr),
      .cmd_words    (rd_cmd_words),
      .cmd_q        (rd_cmd_q),
      .cmd_dest     (rd_cmd_dest),
      .cmd_half     (rd_cmd_half),
      .cmd_row      (rd_cmd_row),
      .load_limit   (rd_load_limit),
      .ld_valid     (ld_valid),
      .ld_half      (ld_half),
      .ld_addr      (ld_addr),
      .ld_data      (ld_data),
      .tw_valid     (tw_valid),
      .tw_half      (tw_half),
      .tw_row       (tw_row),
      .tw_col       (tw_col),
      .tw_data      (tw_data),
      .tw_row_done  (tw_row_done),
      .seg_done     (rd_seg_done),
      .seg_dest     (rd_seg_dest),
      .seg_half     (rd_seg_half),
      .seg_row      (rd_seg_row),
      .err_valid    (rd_err_valid),
      .err_resp     (rd_err_resp),
      .range_err    (rd_range_err),
      .stop         (dma_stop),
      .idle         (rd_idle)
  );

  frs_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid_unit),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid_unit),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready_unit),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .cmd_valid    (wr_cmd_valid),
      .cmd_ready    (wr_cmd_ready),
      .cmd_addr     (wr_cmd_addr),
      .cmd_beats    (wr_cmd_beats),
      .cmd_src      (wr_cmd_src),
      .ul_valid     (ul_valid),
      .ul_ready     (ul_ready),
      .ul_data      (ul_data),
      .pk_valid     (po_valid),
      .pk_ready     (po_ready),
      .pk_data      (po_data),
      .err_valid    (wr_err_valid),
      .err_resp     (wr_err_resp),
      .stop         (dma_stop),
      .idle         (wr_idle)
  );

  frs_intt #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_intt (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (eng_flush),
      .log_n        (log_n),
      .sb_start     (sb_start),
      .sb_sel       (sb_sel),
      .sb_q         (sb_q),
      .sb_qinv      (sb_qinv),
      .sb_one       (sb_one),
      .sb_psi_inv   (sb_psi_inv),
      .sb_psi_inv_hi(sb_psi_inv_hi),
      .sb_busy      (sb_busy),
      .xf_start     (xf_start),
      .xf_half      (xf_half),
      .xf_sel       (xf_sel),
      .xf_q         (xf_q),
      .xf_qinv      (xf_qinv),
      .xf_ninv      (xf_ninv),
      .xf_last_tw   (xf_last_tw),
      .xf_busy      (xf_busy),
      .bf_issued    (bf_issued),
      .ld_valid     (ld_valid),
      .ld_half      (ld_half),
      .ld_addr      (ld_addr),
      .ld_data      (ld_data),
      .ul_start     (ul_start),
      .ul_half      (ul_half),
      .ul_busy      (ul_busy),
      .ul_count     (ul_count),
      .ul_valid     (ul_valid),
      .ul_ready     (ul_ready),
      .ul_data      (ul_data)
  );

  frs_garner #(
      .L_MAX(L_MAX)
  ) u_garner (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (eng_flush),
      .rc_start        (rc_start),
      .rc_lvl          (rc_lvl),
      .rc_tiles        (rc_tiles),
      .job_q           (job_q),
      .job_qinv        (job_qinv),
      .job_k           (job_k),
      .tw_valid        (tw_valid),
      .tw_half         (tw_half),
      .tw_row          (tw_row),
      .tw_col          (tw_col),
      .tw_data         (tw_data),
      .tw_row_done     (tw_row_done),
      .tb_release      (tb_release),
      .tb_release_half (tb_release_half),
      .gc_rd_en        (gc_rd_en),
      .gc_rd_addr      (gc_rd_addr),
      .gc_rd_data      (jr_data),
      .dig_rd_en       (dig_rd_en),
      .dig_rd_half     (dig_rd_half),
      .dig_rd_row      (dig_rd_row),
      .dig_rd_group    (dig_rd_group),
      .dig_rd_data     (dig_rd_data),
      .dig_full        (dig_full),
      .dig_release     (dig_release),
      .dig_release_half(dig_release_half)
  );

  frs_recon #(
      .L_MAX(L_MAX)
  ) u_recon (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (eng_flush),
      .rc_start        (rc_start),
      .rc_lvl          (rc_lvl),
      .rc_tiles        (rc_tiles),
      .rc_signed       (rc_signed),
      .job_q           (job_q),
      .job_qbig        (job_qbig),
      .job_half        (job_half),
      .dig_rd_en       (dig_rd_en),
      .dig_rd_half     (dig_rd_half),
      .dig_rd_row      (dig_rd_row),
      .dig_rd_group    (dig_rd_group),
      .dig_rd_data     (dig_rd_data),
      .dig_full        (dig_full),
      .dig_release     (dig_release),
      .dig_release_half(dig_release_half),
      .pk_valid        (pk_valid),
      .pk_ready        (pk_ready),
      .pk_value        (pk_value),
      .pk_neg          (pk_neg),
      .rc_done         (rc_done)
  );

  frs_packer #(
      .L_MAX(L_MAX)
  ) u_packer (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (eng_flush),
      .rc_words(rc_words),
      .pk_valid(pk_valid),
      .pk_ready(pk_ready),
      .pk_value(pk_value),
      .pk_neg  (pk_neg),
      .po_valid(po_valid),
      .po_ready(po_ready),
      .po_data (po_data)
  );

  // no port takes or offers a transfer while rst_n is low, including the first
  // cycle of reset, before the registers behind the handshakes have cleared
  assign s_axil_awready = s_axil_awready_unit && rst_n;
  assign s_axil_wready = s_axil_wready_unit && rst_n;
  assign s_axil_bvalid = s_axil_bvalid_unit && rst_n;
  assign s_axil_arready = s_axil_arready_unit && rst_n;
  assign s_axil_rvalid = s_axil_rvalid_unit && rst_n;
  assign m_axi_arvalid = m_axi_arvalid_unit && rst_n;
  assign m_axi_rready = m_axi_rready_unit && rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit && rst_n;
  assign m_axi_wvalid = m_axi_wvalid_unit && rst_n;
  assign m_axi_bready = m_axi_bready_unit && rst_n;
  assign irq = irq_unit && rst_n;

endmodule
