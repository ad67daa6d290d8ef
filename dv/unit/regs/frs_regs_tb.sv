`include "frs_defs.vh"

module frs_regs_tb;

  import frs_regs_pkg::*;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;
  parameter NUM_BF = 8;

  localparam CR_DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam CA_W = $clog2(CR_DEPTH);
  localparam DESC_W = `FRS_DESC_W;
  localparam CPL_W = `FRS_CPL_W;
  localparam QUEUE_DEPTH = `FRS_QUEUE_DEPTH;
  localparam MAX_CYCLES = 1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // register port
  logic                    s_axil_awvalid = 1'b0;
  logic [            11:0] s_axil_awaddr = '0;
  logic                    s_axil_wvalid = 1'b0;
  logic [            31:0] s_axil_wdata = '0;
  logic                    s_axil_bready = 1'b0;
  logic                    s_axil_arvalid = 1'b0;
  logic [            11:0] s_axil_araddr = '0;
  logic                    s_axil_rready = 1'b0;
  wire                     s_axil_awready;
  wire                     s_axil_wready;
  wire                     s_axil_bvalid;
  wire  [             1:0] s_axil_bresp;
  wire                     s_axil_arready;
  wire                     s_axil_rvalid;
  wire  [            31:0] s_axil_rdata;
  wire  [             1:0] s_axil_rresp;

  // queues
  wire                     jq_push;
  wire  [      DESC_W-1:0] jq_push_desc;
  wire                     jq_full;
  wire  [             4:0] jq_level;
  logic                    jq_pop = 1'b0;
  wire                     jq_empty;
  wire  [      DESC_W-1:0] jq_head;
  logic                    cq_push = 1'b0;
  logic [       CPL_W-1:0] cq_push_entry = '0;
  wire                     cq_full;
  wire                     cq_pop;
  wire                     cq_empty;
  wire  [       CPL_W-1:0] cq_head;
  wire  [             4:0] cq_level;

  // sequencer side
  logic                    run_busy = 1'b0;
  logic                    rel_valid = 1'b0;
  logic [             1:0] rel_slot = '0;
  logic [            31:0] perf_xform = '0;
  logic [            31:0] perf_bfly = '0;
  logic [            31:0] perf_recon = '0;
  wire                     abort_valid;
  wire  [            15:0] abort_tag;
  wire                     irq;

  // regs to slots
  wire                     adm_valid;
  wire  [             1:0] adm_slot;
  wire  [             7:0] slot_state;
  wire  [            63:0] slot_gen;
  wire  [            19:0] slot_lock;
  wire  [            15:0] slot_fail_code;
  wire  [            19:0] slot_fail_limb;
  wire  [            19:0] slot_logn;
  wire  [            19:0] slot_lvl;
  wire  [             3:0] slot_signed;
  wire                     sh_wr_en;
  wire  [             1:0] sh_wr_slot;
  wire  [             6:0] sh_wr_index;
  wire  [            31:0] sh_wr_data;
  wire                     sh_wr_ok;
  wire                     sh_rd_en;
  wire  [             1:0] sh_rd_slot;
  wire  [             6:0] sh_rd_index;
  wire                     sh_rd_valid;
  wire  [            31:0] sh_rd_data;
  wire                     cm_en;
  wire  [             1:0] cm_slot;
  wire                     cm_ok;
  wire                     commit_done;

  // derivation engine stand-in
  wire                     dv_start;
  wire  [             1:0] dv_slot;
  wire  [             4:0] dv_logn;
  wire  [             4:0] dv_lvl;
  logic                    dv_busy;
  logic                    dv_sh_rd_en = 1'b0;
  logic [             4:0] dv_sh_rd_limb = '0;
  wire  [            35:0] dv_sh_q;
  wire                     dv_sh_q_big;
  wire  [            35:0] dv_sh_psi;
  wire                     dv_sh_psi_big;
  wire  [`FRS_CONST_W-1:0] dv_cr_data;
  logic                    dv_done = 1'b0;
  logic                    dv_ok = 1'b0;
  logic [             3:0] dv_fail_code = '0;
  logic [             4:0] dv_fail_limb = '0;
  wire  [`FRS_CONST_W-1:0] jr_data;

  frs_regs #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .NUM_BF   (NUM_BF)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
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
      .irq           (irq)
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
      .dv_cw_en      (1'b0),
      .dv_cw_addr    ({CA_W{1'b0}}),
      .dv_cw_data    ({`FRS_CONST_W{1'b0}}),
      .dv_cr_en      (1'b0),
      .dv_cr_addr    ({CA_W{1'b0}}),
      .dv_cr_data    (dv_cr_data),
      .dv_done       (dv_done),
      .dv_ok         (dv_ok),
      .dv_fail_code  (dv_fail_code),
      .dv_fail_limb  (dv_fail_limb),
      .jr_en         (1'b0),
      .jr_slot       (2'd0),
      .jr_addr       ({CA_W{1'b0}}),
      .jr_data       (jr_data)
  );

  // check bookkeeping, the message is formatted only when the check fails
  int checks = 0;
  int errors = 0;

  `define TB_CHECK(cond, msg) \
  begin \
    checks++; \
    if (!(cond)) begin \
      errors++; \
      $error msg; \
    end \
  end

  // reference model
  logic [       1:0] m_job_slot;
  logic [       4:0] m_job_logn;
  logic [       4:0] m_job_lvl;
  logic              m_job_coef;
  logic [      15:0] m_job_tag;
  logic [      39:0] m_job_in;
  logic [      39:0] m_job_scr;
  logic [      39:0] m_job_out;

  int                m_state                      [4];
  logic [      15:0] m_gen                        [4];
  int                m_lock                       [4];
  logic [       3:0] m_fail_code                  [4];
  logic [       4:0] m_fail_limb                  [4];
  logic [       4:0] m_logn                       [4];
  logic [       4:0] m_lvl                        [4];
  logic              m_signed                     [4];
  logic [       4:0] m_sh_logn                    [4];
  logic [       4:0] m_sh_lvl                     [4];
  logic              m_sh_signed                  [4];
  logic [      31:0] m_q_lo                       [4] [L_MAX];
  logic [       4:0] m_q_hi                       [4] [L_MAX];
  logic [      31:0] m_psi_lo                     [4] [L_MAX];
  logic [       4:0] m_psi_hi                     [4] [L_MAX];
  int                m_last;
  int                m_deriving;
  logic [       4:0] m_copy_logn;
  logic [       4:0] m_copy_lvl;
  logic              m_copy_signed;

  logic [DESC_W-1:0] m_jq                         [$];
  logic [ CPL_W-1:0] m_cq                         [$];
  logic              m_commit_irq;
  logic [       1:0] m_irq_en;

  // open transactions
  bit                exp_b_open;
  logic [       1:0] exp_bresp;
  bit                rd_open;
  logic [      11:0] rd_open_addr;
  logic [      31:0] rd_accept                    [$];

  // events seen by the monitor
  int                pick_now;
  int                pick_before;
  int                idle_wait;
  bit                dvsh_check;
  bit                dvsh_match;
  bit                start_match;
  logic [      35:0] dvsh_q;
  logic              dvsh_q_big;
  logic [      35:0] dvsh_psi;
  logic              dvsh_psi_big;
  bit                done_seen;
  int                start_log                    [$];
  int                same_cycle_admit_release = 0;
  int                writes_seen = 0;
  int                reads_seen = 0;
  int                dvsh_compares = 0;
  int                shadow_waits = 0;
  int                cycle = 0;
  int                last_response_cycle = -2;
  int                back_to_back = 0;

  function automatic bit busy_state(input int state);
    return (state == FRS_SLOT_PENDING) || (state == FRS_SLOT_DERIVING);
  endfunction

  function automatic int rr_pick();
    for (int k = 1; k <= 4; k++) begin
      int cand;
      cand = (m_last + k) % 4;
      if (m_state[cand] == FRS_SLOT_PENDING) return cand;
    end
    return -1;
  endfunction

  function automatic logic [31:0] model_shadow_word(input int slot, input int index);
    int limb;
    if (index == 0) return FRS_SHADOW_CFG_VALUE(m_sh_logn[slot], m_sh_lvl[slot], m_sh_signed[slot]);
    if (index < 32) return 32'd0;
    limb = (index - 32) / 4;
    if (limb >= L_MAX) return 32'd0;
    case (index % 4)
      0: return m_q_lo[slot][limb];
      1: return {27'd0, m_q_hi[slot][limb]};
      2: return m_psi_lo[slot][limb];
      default: return {27'd0, m_psi_hi[slot][limb]};
    endcase
  endfunction

  function automatic void model_shadow_write(input int slot, input int index,
                                             input logic [31:0] data);
    int limb;
    logic [4:0] hi;
    hi = {|data[31:4], data[3:0]};
    if (index == 0) begin
      m_sh_logn[slot]   = data[4:0];
      m_sh_lvl[slot]    = data[12:8];
      m_sh_signed[slot] = data[16];
      return;
    end
    if (index < 32) return;
    limb = (index - 32) / 4;
    if (limb >= L_MAX) return;
    case (index % 4)
      0: m_q_lo[slot][limb] = data;
      1: m_q_hi[slot][limb] = hi;
      2: m_psi_lo[slot][limb] = data;
      default: m_psi_hi[slot][limb] = hi;
    endcase
  endfunction

  function automatic logic [DESC_W-1:0] model_descriptor();
    logic [DESC_W-1:0] desc;
    desc = '0;
    desc[`FRS_D_TAG_LSB+:16] = m_job_tag;
    desc[`FRS_D_SLOT_LSB+:2] = m_job_slot;
    desc[`FRS_D_LOGN_LSB+:5] = m_job_logn;
    desc[`FRS_D_LVL_LSB+:5] = m_job_lvl;
    desc[`FRS_D_COEF_BIT] = m_job_coef;
    desc[`FRS_D_IN_LSB+:40] = m_job_in;
    desc[`FRS_D_SCR_LSB+:40] = m_job_scr;
    desc[`FRS_D_OUT_LSB+:40] = m_job_out;
    desc[`FRS_D_ADMIT_BIT] = (m_state[m_job_slot] == FRS_SLOT_VALID);
    desc[`FRS_D_GEN_LSB+:16] = m_gen[m_job_slot];
    return desc;
  endfunction

  function automatic logic [31:0] build_value();
    return 32'(LOG_N_MAX) | (32'(L_MAX) << 8) | (32'(NUM_BF) << 16);
  endfunction

  function automatic logic [31:0] expected_read(input logic [11:0] addr);
    logic [CPL_W-1:0] head;
    if (addr[11]) return model_shadow_word(addr[10:9], addr[8:2]);
    for (int s = 0; s < 4; s++) begin
      if (addr == FRS_SLOT_STATUS(s))
        return 32'(m_state[s]) | (32'(m_lock[s]) << 4) | (32'(m_gen[s]) << 16);
      if (addr == FRS_SLOT_FAIL(s)) return 32'(m_fail_code[s]) | (32'(m_fail_limb[s]) << 8);
      if (addr == FRS_SLOT_INFO(s))
        return 32'(m_logn[s]) | (32'(m_lvl[s]) << 8) | (32'(m_signed[s]) << 16);
    end
    head = (m_cq.size() > 0) ? m_cq[0] : '0;
    case (addr)
      FRS_ID: return FRS_ID_VALUE;
      FRS_VERSION: return FRS_VERSION_VALUE;
      FRS_BUILD: return build_value();
      FRS_JOB_CFG: return FRS_JOB_CFG_VALUE(m_job_slot, m_job_logn, m_job_lvl, m_job_coef);
      FRS_JOB_TAG: return 32'(m_job_tag);
      FRS_JOB_IN_LO: return m_job_in[31:0];
      FRS_JOB_IN_HI: return 32'(m_job_in[39:32]);
      FRS_JOB_SCR_LO: return m_job_scr[31:0];
      FRS_JOB_SCR_HI: return 32'(m_job_scr[39:32]);
      FRS_JOB_OUT_LO: return m_job_out[31:0];
      FRS_JOB_OUT_HI: return 32'(m_job_out[39:32]);
      FRS_QUEUE_STATUS: return 32'(m_jq.size()) | (32'(m_cq.size()) << 8) | (32'(run_busy) << 16);
      FRS_CPL_INFO: begin
        if (m_cq.size() == 0) return 32'd0;
        return 32'(head[`FRS_C_TAG_LSB+:16]) | (32'(head[`FRS_C_STATUS_LSB+:8]) << 16)
            | (32'(head[`FRS_C_CHAN_BIT]) << 24) | (32'(head[`FRS_C_RESP_LSB+:2]) << 25)
            | 32'h8000_0000;
      end
      FRS_CPL_GEN: begin
        if (m_cq.size() == 0) return 32'd0;
        return 32'(head[`FRS_C_GEN_LSB+:16]) | (32'(head[`FRS_C_SLOT_LSB+:2]) << 16);
      end
      FRS_CPL_CYCLES: return (m_cq.size() == 0) ? 32'd0 : head[`FRS_C_CYC_LSB+:32];
      FRS_IRQ_STATUS: return 32'(m_cq.size() > 0) | (32'(m_commit_irq) << 1);
      FRS_IRQ_ENABLE: return 32'(m_irq_en);
      FRS_PERF_XFORM: return perf_xform;
      FRS_PERF_BFLY: return perf_bfly;
      FRS_PERF_RECON: return perf_recon;
      default: return 32'd0;
    endcase
  endfunction

  function automatic void model_reset();
    m_job_slot = '0;
    m_job_logn = '0;
    m_job_lvl  = '0;
    m_job_coef = 1'b0;
    m_job_tag  = '0;
    m_job_in   = '0;
    m_job_scr  = '0;
    m_job_out  = '0;
    for (int s = 0; s < 4; s++) begin
      m_state[s] = FRS_SLOT_INVALID;
      m_gen[s] = '0;
      m_lock[s] = 0;
      m_fail_code[s] = '0;
      m_fail_limb[s] = '0;
      m_logn[s] = '0;
      m_lvl[s] = '0;
      m_signed[s] = 1'b0;
      m_sh_logn[s] = '0;
      m_sh_lvl[s] = '0;
      m_sh_signed[s] = 1'b0;
      for (int i = 0; i < L_MAX; i++) begin
        m_q_lo[s][i]   = '0;
        m_q_hi[s][i]   = '0;
        m_psi_lo[s][i] = '0;
        m_psi_hi[s][i] = '0;
      end
    end
    m_last = 3;
    m_deriving = -1;
    m_jq.delete();
    m_cq.delete();
    m_commit_irq = 1'b0;
    m_irq_en = '0;
    exp_b_open = 1'b0;
    rd_open = 1'b0;
    rd_accept.delete();
    pick_before = -1;
    idle_wait   = 0;
    dvsh_check  = 1'b0;
  endfunction

  // model step for a write taken at this edge
  function automatic void model_write(input logic [11:0] addr_in, input logic [31:0] data);
    logic [11:0] addr;
    logic [1:0] resp;
    bit exp_push;
    bit exp_abort;
    bit exp_pop;
    bit exp_commit;
    bit exp_shadow;
    addr = {addr_in[11:2], 2'b00};
    resp = RESP_OKAY;
    exp_push = 1'b0;
    exp_abort = 1'b0;
    exp_pop = 1'b0;
    exp_commit = 1'b0;
    exp_shadow = 1'b0;
    if (addr[11]) begin
      int slot;
      int index;
      slot  = addr[10:9];
      index = addr[8:2];
      if (index == 0 || index >= 32) begin
        exp_shadow = 1'b1;
        if (busy_state(m_state[slot])) resp = RESP_SLVERR;
        else model_shadow_write(slot, index, data);
      end
    end else begin
      case (addr)
        FRS_JOB_CFG: begin
          m_job_slot = data[1:0];
          m_job_logn = data[8:4];
          m_job_lvl  = data[16:12];
          m_job_coef = data[20];
        end
        FRS_JOB_TAG: m_job_tag = data[15:0];
        FRS_JOB_IN_LO: m_job_in[31:0] = data;
        FRS_JOB_IN_HI: m_job_in[39:32] = data[7:0];
        FRS_JOB_SCR_LO: m_job_scr[31:0] = data;
        FRS_JOB_SCR_HI: m_job_scr[39:32] = data[7:0];
        FRS_JOB_OUT_LO: m_job_out[31:0] = data;
        FRS_JOB_OUT_HI: m_job_out[39:32] = data[7:0];
        FRS_SUBMIT: begin
          if (m_jq.size() >= QUEUE_DEPTH) begin
            resp = RESP_SLVERR;
          end else begin
            logic [DESC_W-1:0] desc;
            desc = model_descriptor();
            `TB_CHECK(jq_push_desc == desc, ("descriptor %h, expected %h", jq_push_desc, desc))
            `TB_CHECK(adm_slot == m_job_slot, ("admission slot %0d", adm_slot))
            m_jq.push_back(desc);
            m_lock[m_job_slot]++;
            exp_push = 1'b1;
          end
        end
        FRS_ABORT: begin
          exp_abort = 1'b1;
          `TB_CHECK(abort_tag == data[15:0], ("abort tag %h, expected %h", abort_tag, data[15:0]))
        end
        FRS_CPL_POP: begin
          if (m_cq.size() == 0) begin
            resp = RESP_SLVERR;
          end else begin
            void'(m_cq.pop_front());
            exp_pop = 1'b1;
          end
        end
        FRS_IRQ_STATUS: if (data[1]) m_commit_irq = 1'b0;
        FRS_IRQ_ENABLE: m_irq_en = data[1:0];
        FRS_COMMIT: begin
          int slot;
          slot = data[1:0];
          exp_commit = 1'b1;
          if (m_lock[slot] != 0 || busy_state(m_state[slot])) resp = RESP_SLVERR;
          else m_state[slot] = FRS_SLOT_PENDING;
        end
        default: ;
      endcase
    end
    `TB_CHECK(
        jq_push == exp_push && adm_valid == exp_push,
        ("job push %0d admission %0d, expected %0d at %h", jq_push, adm_valid, exp_push, addr))
    `TB_CHECK(abort_valid == exp_abort, ("abort_valid %0d at %h", abort_valid, addr))
    `TB_CHECK(cq_pop == exp_pop, ("completion pop %0d, expected %0d", cq_pop, exp_pop))
    `TB_CHECK(cm_en == exp_commit, ("cm_en %0d at %h", cm_en, addr))
    `TB_CHECK(sh_wr_en == exp_shadow, ("sh_wr_en %0d at %h", sh_wr_en, addr))
    exp_bresp  = resp;
    exp_b_open = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit aw_fire;
      bit ar_fire;
      aw_fire  = s_axil_awvalid && s_axil_awready;
      ar_fire  = s_axil_arvalid && s_axil_arready;
      pick_now = rr_pick();
      cycle++;
      if ((aw_fire || ar_fire) && last_response_cycle == cycle - 1) back_to_back++;
      if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        last_response_cycle = cycle;
      end

      // state visible every cycle
      `TB_CHECK(
          irq == |({m_commit_irq, m_cq.size() > 0} & m_irq_en),
          ("irq %0d with status %0d%0d enable %b", irq, m_commit_irq, m_cq.size() > 0, m_irq_en))
      `TB_CHECK(
          jq_level == m_jq.size() && cq_level == m_cq.size(),
          ("queue levels %0d/%0d, expected %0d/%0d", jq_level, cq_level, m_jq.size(), m_cq.size()))
      for (int s = 0; s < 4; s++) begin
        `TB_CHECK(
            slot_state[s*2+:2] == m_state[s] && slot_lock[s*5+:5] == m_lock[s]
                  && slot_gen[s*16+:16] == m_gen[s],
            ("slot %0d state/lock/generation %0d/%0d/%0d, expected %0d/%0d/%0d", s,
                   slot_state[s*2+:2], slot_lock[s*5+:5], slot_gen[s*16+:16], m_state[s],
                   m_lock[s], m_gen[s]))
      end

      // reads: the data may come from any cycle the read was open
      if (rd_open) rd_accept.push_back(expected_read(rd_open_addr));
      if (s_axil_rvalid && s_axil_rready) begin
        bit match;
        match = 1'b0;
        foreach (rd_accept[i]) if (rd_accept[i] == s_axil_rdata) match = 1'b1;
        `TB_CHECK(rd_open && match,
                  ("read of %h returned %h, expected %h", rd_open_addr, s_axil_rdata, rd_accept[0]))
        `TB_CHECK(s_axil_rresp == RESP_OKAY, ("read response %0d", s_axil_rresp))
        rd_open = 1'b0;
        rd_accept.delete();
        reads_seen++;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        `TB_CHECK(exp_b_open && s_axil_bresp == exp_bresp,
                  ("write response %0d, expected %0d", s_axil_bresp, exp_bresp))
        exp_b_open = 1'b0;
        writes_seen++;
      end
      if (ar_fire) begin
        `TB_CHECK(!(s_axil_awvalid && s_axil_wvalid), ("read taken ahead of a presented write"))
        `TB_CHECK(!rd_open && !exp_b_open, ("read taken with a transaction open"))
        rd_open = 1'b1;
        rd_open_addr = s_axil_araddr;
        rd_accept.delete();
        rd_accept.push_back(expected_read(s_axil_araddr));
      end

      // engine shadow reads from the previous cycle
      if (dvsh_check) begin
        dvsh_match = {dv_sh_q_big, dv_sh_q, dv_sh_psi_big, dv_sh_psi}
            == {dvsh_q_big, dvsh_q, dvsh_psi_big, dvsh_psi};
        `TB_CHECK(dvsh_match, ("engine shadow read q %h, expected %h", dv_sh_q, dvsh_q))
        dvsh_compares++;
      end
      dvsh_check = 1'b0;
      if (sh_rd_en && dv_sh_rd_en) shadow_waits++;

      // writes
      if (aw_fire) begin
        `TB_CHECK(s_axil_wready && s_axil_wvalid, ("AW taken without W"))
        `TB_CHECK(!rd_open && !exp_b_open, ("write taken with a transaction open"))
        model_write(s_axil_awaddr, s_axil_wdata);
      end else begin
        `TB_CHECK(!s_axil_wready, ("W taken without AW"))
        `TB_CHECK(!jq_push && !adm_valid && !abort_valid && !cq_pop && !cm_en && !sh_wr_en,
                  ("side effect without a write"))
      end

      // sequencer side
      if (jq_pop) begin
        `TB_CHECK(m_jq.size() > 0 && jq_head == m_jq[0],
                  ("job queue head %h, expected %h", jq_head, m_jq.size() ? m_jq[0] : 'x))
        if (m_jq.size() > 0) void'(m_jq.pop_front());
      end
      if (cq_push) m_cq.push_back(cq_push_entry);
      if (rel_valid) begin
        if (adm_valid && adm_slot == rel_slot) same_cycle_admit_release++;
        m_lock[rel_slot]--;
      end

      // derivation
      done_seen = dv_done;
      if (dv_done && m_deriving >= 0) begin
        m_logn[m_deriving]   = m_copy_logn;
        m_lvl[m_deriving]    = m_copy_lvl;
        m_signed[m_deriving] = m_copy_signed;
        if (dv_ok) begin
          m_state[m_deriving]     = FRS_SLOT_VALID;
          m_gen[m_deriving]       = m_gen[m_deriving] + 16'd1;
          m_fail_code[m_deriving] = '0;
          m_fail_limb[m_deriving] = '0;
        end else begin
          m_state[m_deriving]     = FRS_SLOT_INVALID;
          m_fail_code[m_deriving] = dv_fail_code;
          m_fail_limb[m_deriving] = dv_fail_limb;
        end
        m_commit_irq = 1'b1;
        m_deriving   = -1;
      end
      if (dv_start) begin
        `TB_CHECK(m_deriving < 0 && !dv_busy, ("derivation started while the engine was busy"))
        `TB_CHECK(dv_slot == pick_now || dv_slot == pick_before,
                  ("derivation started on slot %0d, expected %0d", dv_slot, pick_now))
        start_match = {dv_logn, dv_lvl} == {m_sh_logn[dv_slot], m_sh_lvl[dv_slot]};
        `TB_CHECK(start_match, ("derivation parameters differ from the shadow"))
        m_state[dv_slot] = FRS_SLOT_DERIVING;
        m_deriving       = dv_slot;
        m_last           = dv_slot;
        m_copy_logn      = dv_logn;
        m_copy_lvl       = dv_lvl;
        m_copy_signed    = m_sh_signed[dv_slot];
        start_log.push_back(dv_slot);
      end
      if (dv_sh_rd_en && m_deriving >= 0) begin
        dvsh_check = 1'b1;
        if (dv_sh_rd_limb < L_MAX) begin
          dvsh_q = {m_q_hi[m_deriving][dv_sh_rd_limb][3:0], m_q_lo[m_deriving][dv_sh_rd_limb]};
          dvsh_q_big = m_q_hi[m_deriving][dv_sh_rd_limb][4];
          dvsh_psi = {
            m_psi_hi[m_deriving][dv_sh_rd_limb][3:0], m_psi_lo[m_deriving][dv_sh_rd_limb]
          };
          dvsh_psi_big = m_psi_hi[m_deriving][dv_sh_rd_limb][4];
        end else begin
          dvsh_q       = '0;
          dvsh_q_big   = 1'b0;
          dvsh_psi     = '0;
          dvsh_psi_big = 1'b0;
        end
      end
      pick_before = pick_now;

      // a pending slot is taken soon once the engine is free
      if (!dv_start && !dv_busy && m_deriving < 0 && rr_pick() >= 0) begin
        idle_wait++;
        `TB_CHECK(idle_wait <= 3, ("pending slot not started"))
      end else begin
        idle_wait = 0;
      end
    end
  end

  // reset as the design saw it at the last rising edge
  logic rst_seen_n = 1'b0;

  always @(posedge clk) rst_seen_n <= rst_n;

  // behavioural derivation engine
  typedef enum {
    E_IDLE,
    E_BEGIN,
    E_SHADOW,
    E_DELAY,
    E_HOLD,
    E_DONE,
    E_END
  } engine_state_e;

  engine_state_e       eng_state = E_IDLE;
  int                  eng_slot;
  int                  eng_count;
  bit                  eng_busy = 1'b0;
  bit                  eng_hold = 1'b0;
  int                  eng_gap = 1;
  int                  eng_delay = 6;
  bit                  plan_ok            [4] = '{1'b1, 1'b1, 1'b1, 1'b1};
  logic          [3:0] plan_code          [4] = '{4'd0, 4'd0, 4'd0, 4'd0};
  logic          [4:0] plan_limb          [4] = '{5'd0, 5'd0, 5'd0, 5'd0};
  bit                  tb_done = 1'b0;

  assign dv_busy = eng_busy;

  always @(negedge clk) begin
    dv_sh_rd_en = 1'b0;
    if (!tb_done) dv_done = 1'b0;
    if (!rst_seen_n) begin
      eng_state = E_IDLE;
      eng_busy  = 1'b0;
    end else begin
      case (eng_state)
        E_IDLE: begin
          if (dv_start) begin
            eng_slot  = dv_slot;
            eng_state = E_BEGIN;
          end
        end
        E_BEGIN: begin
          eng_busy  = 1'b1;
          eng_count = 0;
          eng_state = E_SHADOW;
        end
        E_SHADOW: begin
          if (eng_count < L_MAX) begin
            if (eng_gap == 0 || $urandom_range(eng_gap) == 0) begin
              dv_sh_rd_en   = 1'b1;
              dv_sh_rd_limb = eng_count[4:0];
              eng_count++;
            end
          end else begin
            eng_count = 0;
            eng_state = E_DELAY;
          end
        end
        E_DELAY: begin
          if (eng_count < eng_delay) eng_count++;
          else eng_state = eng_hold ? E_HOLD : E_DONE;
        end
        E_HOLD: begin
          // the test drives dv_done itself and the monitor reports when it was taken
          if (done_seen) eng_state = E_END;
        end
        E_DONE: begin
          dv_done      = 1'b1;
          dv_ok        = plan_ok[eng_slot];
          dv_fail_code = plan_ok[eng_slot] ? 4'd0 : plan_code[eng_slot];
          dv_fail_limb = plan_ok[eng_slot] ? 5'd0 : plan_limb[eng_slot];
          eng_state    = E_END;
        end
        default: begin
          eng_busy  = 1'b0;
          eng_state = E_IDLE;
        end
      endcase
    end
  end

  // behavioural sequencer: pops jobs and completes them after a while
  typedef enum {
    S_IDLE,
    S_RUN,
    S_DONE
  } seq_state_e;

  seq_state_e              seq_state = S_IDLE;
  bit                      seq_auto = 1'b0;
  int                      seq_pop_percent = 40;
  int                      seq_run_max = 12;
  int                      seq_count;
  logic       [DESC_W-1:0] seq_desc;
  int                      jobs_completed = 0;

  function automatic logic [CPL_W-1:0] make_entry(input logic [DESC_W-1:0] desc);
    logic [CPL_W-1:0] entry;
    entry = '0;
    entry[`FRS_C_TAG_LSB+:16] = desc[`FRS_D_TAG_LSB+:16];
    entry[`FRS_C_STATUS_LSB+:8] = desc[`FRS_D_ADMIT_BIT] ? 8'($urandom_range(5)) :
        `FRS_ST_SLOT_INVALID;
    if (entry[`FRS_C_STATUS_LSB+:8] == `FRS_ST_BUS_ERROR) begin
      entry[`FRS_C_CHAN_BIT] = 1'($urandom);
      entry[`FRS_C_RESP_LSB+:2] = 2'($urandom_range(2, 3));
    end
    entry[`FRS_C_GEN_LSB+:16] = desc[`FRS_D_GEN_LSB+:16];
    entry[`FRS_C_SLOT_LSB+:2] = desc[`FRS_D_SLOT_LSB+:2];
    entry[`FRS_C_CYC_LSB+:32] = $urandom;
    return entry;
  endfunction

  always @(negedge clk) begin
    if (!rst_seen_n) begin
      seq_state = S_IDLE;
      if (seq_auto) begin
        jq_pop    = 1'b0;
        cq_push   = 1'b0;
        rel_valid = 1'b0;
        run_busy  = 1'b0;
      end
    end else if (seq_auto) begin
      jq_pop    = 1'b0;
      cq_push   = 1'b0;
      rel_valid = 1'b0;
      case (seq_state)
        S_IDLE: begin
          run_busy = 1'b0;
          if (!jq_empty && $urandom_range(99) < seq_pop_percent) begin
            jq_pop    = 1'b1;
            seq_desc  = jq_head;
            seq_count = $urandom_range(seq_run_max);
            run_busy  = 1'b1;
            seq_state = S_RUN;
          end
        end
        S_RUN: begin
          if (seq_count > 0) seq_count--;
          else seq_state = S_DONE;
        end
        default: begin
          if (!cq_full) begin
            cq_push       = 1'b1;
            cq_push_entry = make_entry(seq_desc);
            rel_valid     = 1'b1;
            rel_slot      = seq_desc[`FRS_D_SLOT_LSB+:2];
            seq_state     = S_IDLE;
            jobs_completed++;
          end
        end
      endcase
      if ($urandom_range(15) == 0) begin
        perf_xform = $urandom;
        perf_bfly  = $urandom;
        perf_recon = $urandom;
      end
    end
  end

  // register port master
  bit abandon = 1'b0;
  int masters = 0;
  int write_mode = -1;
  int bready_percent = 100;
  int rready_percent = 100;

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int mode;
    int lead;
    masters++;
    mode = (write_mode < 0) ? $urandom_range(2) : write_mode;
    lead = $urandom_range(1, 3);
    resp = 2'bxx;
    s_axil_awaddr = addr;
    s_axil_wdata = data;
    if (mode == 1) s_axil_awvalid = 1'b1;
    if (mode == 2) s_axil_wvalid = 1'b1;
    if (mode != 0) begin
      repeat (lead) begin
        #1;
        if (abandon) break;
        `TB_CHECK(!s_axil_awready && !s_axil_wready, ("half a write was taken"))
        @(negedge clk);
      end
    end
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    forever begin
      #1;
      if (abandon || s_axil_awready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    forever begin
      if (abandon) break;
      s_axil_bready = ($urandom_range(99) < bready_percent);
      #1;
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_bready = 1'b0;
    masters--;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data);
    data = 'x;
    masters++;
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    forever begin
      #1;
      if (abandon || s_axil_arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    forever begin
      if (abandon) break;
      s_axil_rready = ($urandom_range(99) < rready_percent);
      #1;
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_rready = 1'b0;
    masters--;
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    `TB_CHECK(resp === expected,
              ("write of %h to %h answered %0d, expected %0d", data, addr, resp, expected))
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    axi_read(addr, data);
    `TB_CHECK(data === expected, ("read of %h returned %h, expected %h", addr, data, expected))
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    axi_read(addr, data);
  endtask

  // reset with every request held up, then a write and a read right after it
  task automatic reset_block(input int cycles, input bit access = 1'b1);
    logic [31:0] data;
    abandon = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    while (masters > 0) @(negedge clk);
    if (!access) begin
      repeat (cycles) @(negedge clk);
      abandon = 1'b0;
      rst_n   = 1'b1;
      @(negedge clk);
      return;
    end
    s_axil_awaddr  = FRS_JOB_TAG;
    s_axil_wdata   = 32'h0000_5A5A;
    s_axil_araddr  = FRS_JOB_TAG;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    repeat (cycles) begin
      #1;
      `TB_CHECK(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
                && !s_axil_rvalid && !irq,
          ("register port active in reset"))
      @(negedge clk);
    end
    abandon = 1'b0;
    rst_n   = 1'b1;
    #1;
    `TB_CHECK(!s_axil_awready && !s_axil_wready && !s_axil_arready,
              ("register port ready in the cycle reset rises"))
    @(negedge clk);
    #1;
    `TB_CHECK(s_axil_awready && s_axil_wready && !s_axil_arready,
              ("write not taken in the first cycle after reset"))
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    `TB_CHECK(data == 32'h0000_5A5A, ("read after reset returned %h", data))
    @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
  endtask

  // helpers at the register level
  task automatic stage_job(input int slot, input int logn, input int lvl, input int tag);
    write_expect(FRS_JOB_CFG, FRS_JOB_CFG_VALUE(slot, logn, lvl, 0), RESP_OKAY);
    write_expect(FRS_JOB_TAG, 32'(tag), RESP_OKAY);
  endtask

  task automatic load_shadow(input int slot, input int logn, input int lvl, input int signed_flag);
    write_expect(FRS_SHADOW_CFG(slot), FRS_SHADOW_CFG_VALUE(logn, lvl, signed_flag), RESP_OKAY);
    for (int i = 0; i < lvl && i < L_MAX; i++) begin
      write_expect(FRS_SHADOW_Q_LO(slot, i), $urandom, RESP_OKAY);
      write_expect(FRS_SHADOW_Q_HI(slot, i), $urandom_range(15), RESP_OKAY);
      write_expect(FRS_SHADOW_PSI_LO(slot, i), $urandom, RESP_OKAY);
      write_expect(FRS_SHADOW_PSI_HI(slot, i), $urandom_range(15), RESP_OKAY);
    end
  endtask

  task automatic slot_status(input int slot, output int state, output int lock, output int gen);
    logic [31:0] data;
    read_value(FRS_SLOT_STATUS(slot), data);
    state = data[1:0];
    lock  = data[8:4];
    gen   = data[31:16];
  endtask

  task automatic wait_slot_settled(input int slot);
    int state;
    int lock;
    int gen;
    int polls = 0;
    do begin
      slot_status(slot, state, lock, gen);
      polls++;
    end while (busy_state(
        state
    ) && polls < 2000);
    `TB_CHECK(polls < 2000, ("slot %0d never settled", slot))
  endtask

  task automatic commit_slot(input int slot, input bit expect_ok);
    write_expect(FRS_COMMIT, 32'(slot), expect_ok ? RESP_OKAY : RESP_SLVERR);
  endtask

  task automatic pop_job(output logic [DESC_W-1:0] desc);
    while (jq_empty) @(negedge clk);
    jq_pop   = 1'b1;
    desc     = jq_head;
    run_busy = 1'b1;
    @(negedge clk);
    jq_pop = 1'b0;
  endtask

  task automatic complete_job(input logic [DESC_W-1:0] desc, input logic [7:0] status,
                              input logic [31:0] cycles);
    logic [CPL_W-1:0] entry;
    entry = make_entry(desc);
    entry[`FRS_C_STATUS_LSB+:8] = status;
    entry[`FRS_C_CHAN_BIT] = 1'b0;
    entry[`FRS_C_RESP_LSB+:2] = 2'd0;
    entry[`FRS_C_CYC_LSB+:32] = cycles;
    while (cq_full) @(negedge clk);
    cq_push       = 1'b1;
    cq_push_entry = entry;
    rel_valid     = 1'b1;
    rel_slot      = desc[`FRS_D_SLOT_LSB+:2];
    @(negedge clk);
    cq_push   = 1'b0;
    rel_valid = 1'b0;
    run_busy  = 1'b0;
  endtask

  // every register at reset and after writes of all ones and all zeros
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset_value;
    logic [31:0] ones_value;
  } reg_entry_t;

  task automatic test_reset_values();
    reg_entry_t map[$];
    logic [11:0] unused[$];
    logic [31:0] build;
    build = 32'(LOG_N_MAX) | (32'(L_MAX) << 8) | (32'(NUM_BF) << 16);

    // values after a write of all ones, given a quiet block
    map.push_back('{FRS_ID, FRS_ID_VALUE, FRS_ID_VALUE});
    map.push_back('{FRS_VERSION, FRS_VERSION_VALUE, FRS_VERSION_VALUE});
    map.push_back('{FRS_BUILD, build, build});
    map.push_back('{FRS_JOB_CFG, 32'd0, 32'h0011_F1F3});
    map.push_back('{FRS_JOB_TAG, 32'd0, 32'h0000_FFFF});
    map.push_back('{FRS_JOB_IN_LO, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{FRS_JOB_IN_HI, 32'd0, 32'h0000_00FF});
    map.push_back('{FRS_JOB_SCR_LO, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{FRS_JOB_SCR_HI, 32'd0, 32'h0000_00FF});
    map.push_back('{FRS_JOB_OUT_LO, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{FRS_JOB_OUT_HI, 32'd0, 32'h0000_00FF});
    map.push_back('{FRS_QUEUE_STATUS, 32'd0, 32'd0});
    map.push_back('{FRS_CPL_INFO, 32'd0, 32'd0});
    map.push_back('{FRS_CPL_GEN, 32'd0, 32'd0});
    map.push_back('{FRS_CPL_CYCLES, 32'd0, 32'd0});
    map.push_back('{FRS_IRQ_STATUS, 32'd0, 32'd0});
    map.push_back('{FRS_IRQ_ENABLE, 32'd0, 32'h0000_0003});
    map.push_back('{FRS_PERF_XFORM, 32'd0, 32'd0});
    map.push_back('{FRS_PERF_BFLY, 32'd0, 32'd0});
    map.push_back('{FRS_PERF_RECON, 32'd0, 32'd0});
    for (int s = 0; s < 4; s++) begin
      map.push_back('{FRS_SLOT_STATUS(s), 32'd0, 32'd0});
      map.push_back('{FRS_SLOT_FAIL(s), 32'd0, 32'd0});
      map.push_back('{FRS_SLOT_INFO(s), 32'd0, 32'd0});
      map.push_back('{FRS_SHADOW_CFG(s), 32'd0, 32'h0001_1F1F});
      for (int i = 0; i < 24; i++) begin
        logic [31:0] lo = (i < L_MAX) ? 32'hFFFF_FFFF : 32'd0;
        logic [31:0] hi = (i < L_MAX) ? 32'h0000_001F : 32'd0;
        map.push_back('{FRS_SHADOW_Q_LO(s, i), 32'd0, lo});
        map.push_back('{FRS_SHADOW_Q_HI(s, i), 32'd0, hi});
        map.push_back('{FRS_SHADOW_PSI_LO(s, i), 32'd0, lo});
        map.push_back('{FRS_SHADOW_PSI_HI(s, i), 32'd0, hi});
      end
    end

    // offsets that hold no register
    unused = '{
        12'h00C,
        12'h01C,
        12'h04C,
        12'h068,
        12'h06C,
        12'h07C,
        12'h08C,
        12'h0BC,
        12'h0C4,
        12'h100,
        12'h7FC,
        12'h804,
        12'h87C,
        12'hA04
    };

    reset_block(2, 1'b0);
    foreach (map[i]) read_expect(map[i].addr, map[i].reset_value);
    foreach (unused[i]) read_expect(unused[i], 32'd0);
    read_expect(FRS_SUBMIT, 32'd0);
    read_expect(FRS_ABORT, 32'd0);
    read_expect(FRS_CPL_POP, 32'd0);
    read_expect(FRS_COMMIT, 32'd0);

    // all ones
    foreach (map[i]) write_expect(map[i].addr, 32'hFFFF_FFFF, RESP_OKAY);
    foreach (unused[i]) write_expect(unused[i], 32'hFFFF_FFFF, RESP_OKAY);
    foreach (map[i]) read_expect(map[i].addr, map[i].ones_value);
    foreach (unused[i]) read_expect(unused[i], 32'd0);

    // all zeros
    foreach (map[i]) write_expect(map[i].addr, 32'd0, RESP_OKAY);
    foreach (map[i]) read_expect(map[i].addr, map[i].reset_value);

    // reset clears what was written
    foreach (map[i]) write_expect(map[i].addr, 32'hA5A5_5A5A, RESP_OKAY);
    reset_block(3, 1'b0);
    foreach (map[i]) read_expect(map[i].addr, map[i].reset_value);
  endtask

  // write and read handshakes
  task automatic test_protocol();
    logic [31:0] data;
    logic [ 1:0] resp;

    // each write form with ready held high, then with stalls
    for (int pass = 0; pass < 2; pass++) begin
      bready_percent = pass ? 40 : 100;
      rready_percent = pass ? 40 : 100;
      for (int mode = 0; mode < 3; mode++) begin
        write_mode = mode;
        for (int i = 0; i < 8; i++) begin
          logic [31:0] value = $urandom;
          write_expect(FRS_JOB_IN_LO, value, RESP_OKAY);
          read_expect(FRS_JOB_IN_LO, value);
          write_expect(FRS_SHADOW_PSI_LO(i % 4, i % L_MAX), value, RESP_OKAY);
          read_expect(FRS_SHADOW_PSI_LO(i % 4, i % L_MAX), value);
        end
      end
    end
    write_mode = -1;

    // read and write presented together: the write goes first
    for (int i = 0; i < 16; i++) begin
      logic [31:0] value = $urandom;
      logic [11:0] addr = (i % 2) ? FRS_JOB_SCR_LO : FRS_SHADOW_Q_LO(i % 4, 0);
      write_mode = 0;
      fork
        write_expect(addr, value, RESP_OKAY);
        read_expect(addr, value);
      join
    end

    // a write presented while a read waits for rready is held off
    bready_percent = 100;
    rready_percent = 0;
    fork
      read_value(FRS_JOB_SCR_LO, data);
      begin
        repeat (2) @(negedge clk);
        rready_percent = 100;
        write_expect(FRS_JOB_SCR_LO, 32'h1357_9BDF, RESP_OKAY);
      end
    join
    read_expect(FRS_JOB_SCR_LO, 32'h1357_9BDF);

    // back-to-back writes and reads with random stalls
    bready_percent = 70;
    rready_percent = 70;
    write_mode = -1;
    for (int i = 0; i < 200; i++) begin
      logic [31:0] value = $urandom;
      case ($urandom_range(
          3
      ))
        0: write_expect(FRS_JOB_OUT_LO, value, RESP_OKAY);
        1:
        write_expect(FRS_SHADOW_Q_LO($urandom_range(3), $urandom_range(L_MAX - 1)), value,
                     RESP_OKAY);
        2: read_value(FRS_SHADOW_Q_LO($urandom_range(3), $urandom_range(L_MAX - 1)), data);
        default: read_value(FRS_JOB_OUT_LO, data);
      endcase
    end
    bready_percent = 100;
    rready_percent = 100;
    `TB_CHECK(writes_seen > 200 && reads_seen > 150, ("too few transactions seen"))

    // each transaction is taken in the cycle after the previous response
    write_mode = 0;
    write_expect(FRS_JOB_TAG, 32'd0, RESP_OKAY);
    back_to_back = 0;
    for (int i = 1; i < 8; i++) write_expect(FRS_JOB_TAG, 32'(i), RESP_OKAY);
    for (int i = 0; i < 4; i++) begin
      write_expect(FRS_ABORT, $urandom, RESP_OKAY);
      read_expect(FRS_JOB_TAG, 32'd7);
    end
    `TB_CHECK(back_to_back == 15, ("%0d of 15 transactions taken back to back", back_to_back))
    write_mode = -1;
  endtask

  // every refused write
  task automatic test_slverr();
    logic [DESC_W-1:0] desc;
    int state;
    int lock;
    int gen;

    // completion pop on an empty queue
    write_expect(FRS_CPL_POP, 32'd0, RESP_SLVERR);

    // submit to a full queue, then the queue and lock are unchanged
    stage_job(1, 12, 1, 16'h0100);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      write_expect(FRS_JOB_TAG, 32'(16'h0100 + i), RESP_OKAY);
      write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    end
    read_expect(FRS_QUEUE_STATUS, 32'd16);
    write_expect(FRS_SUBMIT, 32'd0, RESP_SLVERR);
    write_expect(FRS_SUBMIT, 32'hFFFF_FFFF, RESP_SLVERR);
    read_expect(FRS_QUEUE_STATUS, 32'd16);
    slot_status(1, state, lock, gen);
    `TB_CHECK(lock == QUEUE_DEPTH, ("lock %0d after a refused submit", lock))

    // commit of a locked INVALID slot
    commit_slot(1, 1'b0);

    // one job running and sixteen queued lock the slot 17 times
    pop_job(desc);
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    slot_status(1, state, lock, gen);
    `TB_CHECK(lock == QUEUE_DEPTH + 1, ("lock %0d with a full queue and a running job", lock))
    read_expect(FRS_QUEUE_STATUS, 32'h0001_0010);
    complete_job(desc, `FRS_ST_SLOT_INVALID, 32'd40);
    for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
      pop_job(desc);
      complete_job(desc, `FRS_ST_SLOT_INVALID, 32'(i));
    end
    read_expect(FRS_QUEUE_STATUS, 32'h0000_1001);
    read_expect(FRS_CPL_INFO, 32'h8002_0100);
    read_expect(FRS_CPL_CYCLES, 32'd40);

    // the completion queue empties, then pop is refused again
    for (int i = 0; i < QUEUE_DEPTH; i++) write_expect(FRS_CPL_POP, 32'd0, RESP_OKAY);
    read_expect(FRS_CPL_INFO, 32'd0);
    read_expect(FRS_CPL_GEN, 32'd0);
    read_expect(FRS_CPL_CYCLES, 32'd0);
    write_expect(FRS_CPL_POP, 32'd0, RESP_SLVERR);
    pop_job(desc);
    complete_job(desc, `FRS_ST_SLOT_INVALID, 32'd7);
    read_expect(FRS_QUEUE_STATUS, 32'h0000_0100);
    write_expect(FRS_CPL_POP, 32'd0, RESP_OKAY);
    write_expect(FRS_CPL_POP, 32'd0, RESP_SLVERR);

    // commit and shadow writes while PENDING and DERIVING, slot 3 holds the engine
    load_shadow(2, 12, 3, 1);
    eng_hold  = 1'b1;
    eng_delay = 2;
    commit_slot(3, 1'b1);
    while (!(slot_state[7:6] == FRS_SLOT_DERIVING && eng_state == E_HOLD)) @(negedge clk);
    commit_slot(2, 1'b1);
    for (int phase = 0; phase < 2; phase++) begin
      int expected_state = phase ? FRS_SLOT_DERIVING : FRS_SLOT_PENDING;
      slot_status(2, state, lock, gen);
      `TB_CHECK(state == expected_state,
                ("slot 2 in state %0d, expected %0d", state, expected_state))
      commit_slot(2, 1'b0);
      write_expect(FRS_SHADOW_CFG(2), 32'd0, RESP_SLVERR);
      write_expect(FRS_SHADOW_Q_LO(2, 0), 32'd1, RESP_SLVERR);
      write_expect(FRS_SHADOW_Q_HI(2, 0), 32'd1, RESP_SLVERR);
      write_expect(FRS_SHADOW_PSI_LO(2, 1), 32'd1, RESP_SLVERR);
      write_expect(FRS_SHADOW_PSI_HI(2, L_MAX - 1), 32'd1, RESP_SLVERR);
      write_expect(FRS_SHADOW_PSI_HI(2, 23), 32'd1, RESP_SLVERR);
      write_expect(FRS_SHADOW_CFG(1), 32'd0, RESP_OKAY);
      write_expect(FRS_SHADOW_CFG(2) + 12'h004, 32'd1, RESP_OKAY);
      read_expect(FRS_SHADOW_CFG(2), 32'h0001_030C);
      write_expect(FRS_ABORT, 32'h0000_1234, RESP_OKAY);

      // end the derivation of slot 3 so that slot 2 is taken
      if (phase == 0) begin
        dv_ok   = 1'b1;
        tb_done = 1'b1;
        dv_done = 1'b1;
        @(negedge clk);
        dv_done = 1'b0;
        tb_done = 1'b0;
        while (!(slot_state[5:4] == FRS_SLOT_DERIVING && eng_state == E_HOLD)) @(negedge clk);
      end
    end
    eng_hold = 1'b0;
    dv_ok = 1'b1;
    tb_done = 1'b1;
    dv_done = 1'b1;
    @(negedge clk);
    dv_done = 1'b0;
    tb_done = 1'b0;
    wait_slot_settled(2);
    read_expect(FRS_SLOT_STATUS(2), 32'h0001_0003);
    read_expect(FRS_SLOT_INFO(2), 32'h0001_030C);
    read_expect(FRS_SLOT_STATUS(3), 32'h0001_0003);

    // commit of a locked VALID slot
    stage_job(2, 12, 3, 16'h0200);
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    commit_slot(2, 1'b0);
    read_expect(FRS_SLOT_STATUS(2), 32'h0001_0013);
    pop_job(desc);
    `TB_CHECK(desc[`FRS_D_ADMIT_BIT] && desc[`FRS_D_GEN_LSB+:16] == 1, ("admission record"))
    complete_job(desc, `FRS_ST_OK, 32'd99);
    commit_slot(2, 1'b1);
    wait_slot_settled(2);
    read_expect(FRS_SLOT_STATUS(2), 32'h0002_0003);
  endtask

  // commit and submit on one slot in both orders, and admission with release
  task automatic test_race();
    logic [DESC_W-1:0] desc;
    logic [DESC_W-1:0] running;
    logic [1:0] resp;
    int state;
    int lock;
    int gen;

    load_shadow(0, 13, 2, 0);
    commit_slot(0, 1'b1);
    wait_slot_settled(0);
    stage_job(0, 13, 2, 16'hA001);
    write_mode = 0;

    // submit first: the commit is refused and the job keeps generation 1
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    write_expect(FRS_COMMIT, 32'd0, RESP_SLVERR);
    pop_job(desc);
    `TB_CHECK(desc[`FRS_D_ADMIT_BIT] == 1'b1 && desc[`FRS_D_GEN_LSB+:16] == 16'd1,
              ("job submitted before the commit was not admitted on generation 1"))
    complete_job(desc, `FRS_ST_OK, 32'd10);

    // commit first: the job is admitted with the slot not VALID
    eng_delay = 30;
    write_expect(FRS_COMMIT, 32'd0, RESP_OKAY);
    write_expect(FRS_JOB_TAG, 32'h0000_A002, RESP_OKAY);
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    slot_status(0, state, lock, gen);
    `TB_CHECK(busy_state(state) && lock == 1 && gen == 1, ("slot after commit then submit"))
    pop_job(desc);
    `TB_CHECK(desc[`FRS_D_ADMIT_BIT] == 1'b0,
              ("job submitted after the commit was admitted as VALID"))
    wait_slot_settled(0);
    slot_status(0, state, lock, gen);
    `TB_CHECK(state == FRS_SLOT_VALID && lock == 1 && gen == 2, ("slot after the second commit"))
    complete_job(desc, `FRS_ST_SLOT_INVALID, 32'd3);
    eng_delay = 6;

    // a running job releases its slot in the cycle a new job on that slot is admitted
    write_expect(FRS_JOB_TAG, 32'h0000_A003, RESP_OKAY);
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    pop_job(running);
    write_expect(FRS_JOB_TAG, 32'h0000_A004, RESP_OKAY);
    s_axil_awaddr  = FRS_SUBMIT;
    s_axil_wdata   = 32'd0;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    cq_push        = 1'b1;
    cq_push_entry  = make_entry(running);
    rel_valid      = 1'b1;
    rel_slot       = 2'd0;
    #1;
    `TB_CHECK(s_axil_awready, ("submit not taken in the cycle it was presented"))
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    cq_push        = 1'b0;
    rel_valid      = 1'b0;
    run_busy       = 1'b0;
    s_axil_bready  = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
    `TB_CHECK(resp == RESP_OKAY, ("submit with a release in its cycle answered %0d", resp))
    `TB_CHECK(same_cycle_admit_release == 1, ("admission and release did not meet"))
    slot_status(0, state, lock, gen);
    `TB_CHECK(lock == 1, ("lock %0d after an admission and a release in one cycle", lock))

    // a release in the cycle of a commit: the lock of that cycle refuses it
    pop_job(running);
    s_axil_awaddr  = FRS_COMMIT;
    s_axil_wdata   = 32'd0;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    cq_push        = 1'b1;
    cq_push_entry  = make_entry(running);
    rel_valid      = 1'b1;
    rel_slot       = 2'd0;
    #1;
    `TB_CHECK(s_axil_awready, ("commit not taken in the cycle it was presented"))
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    cq_push        = 1'b0;
    rel_valid      = 1'b0;
    run_busy       = 1'b0;
    s_axil_bready  = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
    `TB_CHECK(resp == RESP_SLVERR, ("commit in the cycle of the last release answered %0d", resp))
    commit_slot(0, 1'b1);
    wait_slot_settled(0);
    read_expect(FRS_SLOT_STATUS(0), 32'h0003_0003);

    // the shadow of a locked slot can be rewritten without touching the committed state
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    write_expect(FRS_SHADOW_CFG(0), FRS_SHADOW_CFG_VALUE(11, 7, 1), RESP_OKAY);
    write_expect(FRS_SHADOW_Q_LO(0, 0), 32'h0BAD_0BAD, RESP_OKAY);
    read_expect(FRS_SLOT_INFO(0), 32'h0000_020D);
    read_expect(FRS_SHADOW_CFG(0), 32'h0001_070B);
    pop_job(desc);
    `TB_CHECK(desc[`FRS_D_ADMIT_BIT] && desc[`FRS_D_GEN_LSB+:16] == 16'd3, ("admission record"))
    complete_job(desc, `FRS_ST_OK, 32'd5);
    while (!cq_empty) write_expect(FRS_CPL_POP, 32'd0, RESP_OKAY);
    write_mode = -1;
  endtask

  // interrupt causes and enables
  task automatic test_irq();
    logic [DESC_W-1:0] desc;

    `TB_CHECK(!irq, ("irq after reset"))
    load_shadow(1, 10, 1, 0);
    commit_slot(1, 1'b1);
    wait_slot_settled(1);
    read_expect(FRS_IRQ_STATUS, FRS_IRQ_COMMIT);
    `TB_CHECK(!irq, ("irq raised with both causes disabled"))
    write_expect(FRS_IRQ_ENABLE, FRS_IRQ_COMMIT, RESP_OKAY);
    `TB_CHECK(irq, ("irq low with COMMIT status and enable"))
    write_expect(FRS_IRQ_STATUS, FRS_IRQ_CPL, RESP_OKAY);
    `TB_CHECK(irq, ("writing 1 to the CPL bit cleared COMMIT"))
    write_expect(FRS_IRQ_STATUS, FRS_IRQ_COMMIT, RESP_OKAY);
    `TB_CHECK(!irq, ("irq still high after clearing COMMIT"))
    read_expect(FRS_IRQ_STATUS, 32'd0);

    // a failed commit sets the status too
    plan_ok[1]   = 1'b0;
    plan_code[1] = `FRS_FAIL_DUPLICATE;
    plan_limb[1] = 5'd0;
    commit_slot(1, 1'b1);
    wait_slot_settled(1);
    `TB_CHECK(irq, ("failed commit did not raise irq"))
    read_expect(FRS_SLOT_FAIL(1), 32'd6);
    read_expect(FRS_SLOT_STATUS(1), 32'h0001_0000);
    write_expect(FRS_IRQ_STATUS, 32'hFFFF_FFFF, RESP_OKAY);
    `TB_CHECK(!irq, ("irq after clearing"))
    plan_ok[1] = 1'b1;

    // completion cause follows the queue
    write_expect(FRS_IRQ_ENABLE, FRS_IRQ_CPL, RESP_OKAY);
    stage_job(1, 10, 1, 16'h00C1);
    write_expect(FRS_SUBMIT, 32'd0, RESP_OKAY);
    pop_job(desc);
    `TB_CHECK(!irq, ("irq with an empty completion queue"))
    complete_job(desc, `FRS_ST_SLOT_INVALID, 32'd17);
    `TB_CHECK(irq, ("irq low with an entry in the completion queue"))
    read_expect(FRS_IRQ_STATUS, FRS_IRQ_CPL);
    write_expect(FRS_IRQ_STATUS, FRS_IRQ_CPL, RESP_OKAY);
    `TB_CHECK(irq, ("the CPL status bit was cleared by a write"))
    read_expect(FRS_CPL_INFO, 32'h8002_00C1);
    read_expect(FRS_CPL_GEN, 32'h0001_0001);
    read_expect(FRS_CPL_CYCLES, 32'd17);
    write_expect(FRS_CPL_POP, 32'd0, RESP_OKAY);
    `TB_CHECK(!irq, ("irq after the last pop"))
    write_expect(FRS_IRQ_ENABLE, 32'd0, RESP_OKAY);

    // commit end in the cycle of a clear: the new status wins
    write_expect(FRS_IRQ_ENABLE, FRS_IRQ_COMMIT, RESP_OKAY);
    eng_hold = 1'b1;
    commit_slot(1, 1'b1);
    while (!(eng_state == E_HOLD)) @(negedge clk);
    write_mode = 0;
    s_axil_awaddr = FRS_IRQ_STATUS;
    s_axil_wdata = FRS_IRQ_COMMIT;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    dv_ok = 1'b1;
    tb_done = 1'b1;
    dv_done = 1'b1;
    #1;
    `TB_CHECK(s_axil_awready, ("clear not taken in the cycle it was presented"))
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    dv_done = 1'b0;
    tb_done = 1'b0;
    eng_hold = 1'b0;
    s_axil_bready = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
    s_axil_bready = 1'b0;
    `TB_CHECK(irq, ("commit end lost to a clear in the same cycle"))
    read_expect(FRS_IRQ_STATUS, FRS_IRQ_COMMIT);
    write_mode = -1;

    // irq drops in reset
    reset_block(2);
    `TB_CHECK(!irq, ("irq after reset"))
  endtask

  // random traffic against the model
  task automatic test_random(input int steps);
    logic [31:0] data;
    logic [ 1:0] resp;
    seq_auto = 1'b1;
    bready_percent = 75;
    rready_percent = 75;
    for (int s = 0; s < 4; s++) load_shadow(s, 10 + s, 1 + s, s % 2);
    for (int step = 0; step < steps; step++) begin
      int slot;
      int pick;
      slot = $urandom_range(3);
      pick = $urandom_range(99);
      eng_delay = $urandom_range(40);
      eng_gap = $urandom_range(3);
      plan_ok[slot] = $urandom_range(3) != 0;
      plan_code[slot] = 4'($urandom_range(1, 7));
      plan_limb[slot] = 5'($urandom_range(L_MAX - 1));
      seq_pop_percent = (step / 500) % 2 ? 5 : 60;
      if (pick < 10) begin
        axi_write(FRS_COMMIT, 32'(slot), resp);
      end else if (pick < 25) begin
        if ($urandom_range(1)) axi_write(FRS_JOB_CFG, $urandom, resp);
        axi_write(FRS_SUBMIT, $urandom, resp);
      end else if (pick < 32) begin
        axi_write(FRS_CPL_POP, 32'd0, resp);
      end else if (pick < 45) begin
        int index = $urandom_range(1) ? 0 : $urandom_range(32, 127);
        axi_write(12'h800 + 12'(slot * 512 + index * 4), $urandom, resp);
      end else if (pick < 52) begin
        axi_write(12'(4 * $urandom_range(63)), $urandom, resp);
      end else if (pick < 60) begin
        axi_write($urandom_range(1) ? FRS_IRQ_ENABLE : FRS_IRQ_STATUS, $urandom, resp);
      end else if (pick < 70) begin
        read_value(12'h800 + 12'(slot * 512 + 4 * $urandom_range(127)), data);
      end else if (pick < 99) begin
        read_value(12'(4 * $urandom_range(63)), data);
      end else begin
        // reset with a transaction in flight
        fork
          if ($urandom_range(1)) axi_write(FRS_JOB_OUT_LO, $urandom, resp);
          else read_value(FRS_SHADOW_Q_LO(slot, 0), data);
          begin
            repeat ($urandom_range(4)) @(negedge clk);
            reset_block($urandom_range(1, 4));
          end
        join
      end
    end
    seq_auto = 1'b0;
    @(negedge clk);
    jq_pop = 1'b0;
    cq_push = 1'b0;
    rel_valid = 1'b0;
    bready_percent = 100;
    rready_percent = 100;
    `TB_CHECK(jobs_completed > 50, ("only %0d jobs completed", jobs_completed))
    `TB_CHECK(dvsh_compares > 50, ("only %0d engine shadow reads compared", dvsh_compares))
    `TB_CHECK(shadow_waits > 0, ("no register read waited for the engine"))
  endtask

  // watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", MAX_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name;
    int steps;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("steps=%d", steps)) steps = 4000;
    @(negedge clk);
    reset_block(4);
    case (test_name)
      "reset_values": test_reset_values();
      "protocol": test_protocol();
      "slverr": test_slverr();
      "race": test_race();
      "irq": test_irq();
      "random": test_random(steps);
      default: `TB_CHECK(1'b0, ("unknown test %s", test_name))
    endcase
    repeat (5) @(negedge clk);
    `TB_CHECK(!exp_b_open && !rd_open, ("transaction left open"))
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  `undef TB_CHECK

endmodule
