`include "frs_ks_defs.vh"

module tb_ks_seq;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;
  parameter K_MAX = 8;

  localparam longint TOP = 64'd1 << 40;
  localparam int WATCHDOG = 400000;
  localparam int JOB_GAP_BOUND = 6000;

  // faults a job is built with
  localparam int F_NONE = 0;
  localparam int F_LOGN_LO = 1;
  localparam int F_LOGN_HI = 2;
  localparam int F_L_ZERO = 3;
  localparam int F_KL_LOW = 4;
  localparam int F_KL_HI = 5;
  localparam int F_K_ZERO = 6;
  localparam int F_K_HI = 7;
  localparam int F_A_ZERO = 8;
  localparam int F_A_HI = 9;
  localparam int F_ALIGN = 10;
  localparam int F_TOP = 11;
  localparam int F_WRAP = 12;
  localparam int F_OVERLAP = 13;
  localparam int F_EDGE = 14;
  localparam int FAULTS = 15;

  // events injected into a running job
  localparam int E_NONE = 0;
  localparam int E_RANGE = 1;
  localparam int E_RBUS = 2;
  localparam int E_BBUS = 3;
  localparam int E_PARAM = 4;
  localparam int E_ABORT = 5;
  localparam int E_ABORT_POP = 6;
  localparam int E_ABORT_OTHER = 7;
  localparam int E_SAME_CYCLE = 8;
  localparam int EVENTS = 9;

  typedef struct {
    int tag;
    int logn;
    int l;
    int kl;
    int k;
    int a;
    longint base[5];
    int fault;
    int event_kind;
    int event_at;
  } job_t;

  // areas in the order of the descriptor
  localparam int A_IN = 0;
  localparam int A_KEY = 1;
  localparam int A_PRM = 2;
  localparam int A_SCR = 3;
  localparam int A_OUT = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                        job_valid = 1'b0;
  logic [    `FRS_KS_JD_W-1:0] job_desc = '0;
  logic                        job_pop;
  logic                        abort_valid = 1'b0;
  logic [   `FRS_KS_TAG_W-1:0] abort_tag = '0;
  logic                        cpl_valid;
  logic                        cpl_ready = 1'b1;
  logic [    `FRS_KS_CE_W-1:0] cpl_entry;
  logic                        running;
  logic [  `FRS_KS_STEP_W-1:0] job_step;
  logic                        job_start;
  logic                        stop;
  logic [  `FRS_KS_LOGN_W-1:0] job_log_n;
  logic [  `FRS_KS_LCNT_W-1:0] job_l;
  logic [  `FRS_KS_LCNT_W-1:0] job_kl;
  logic [  `FRS_KS_KCNT_W-1:0] job_k;
  logic [  `FRS_KS_KCNT_W-1:0] job_alpha;
  logic [  `FRS_KS_LCNT_W-1:0] job_dnum;
  logic [  `FRS_KS_AXI_AW-1:0] job_prm_addr;
  logic                        setup_done = 1'b0;
  logic                        setup_fail = 1'b0;
  logic [  `FRS_KS_LIMB_W-1:0] setup_fail_limb = '0;
  logic [ `FRS_KS_CHECK_W-1:0] setup_fail_check = '0;
  logic                        setup_idle = 1'b1;
  logic                        tb_valid;
  logic                        tb_ready = 1'b0;
  logic [   `FRS_KS_LID_W-1:0] tb_lid;
  logic                        xcmd_valid;
  logic                        xcmd_ready = 1'b0;
  logic [    `FRS_KS_XC_W-1:0] xcmd;
  logic                        mcmd_valid;
  logic                        mcmd_ready = 1'b0;
  logic [    `FRS_KS_MC_W-1:0] mcmd;
  logic                        bcmd_valid;
  logic                        bcmd_ready = 1'b0;
  logic [    `FRS_KS_BC_W-1:0] bcmd;
  logic                        xform_idle = 1'b1;
  logic                        mac_idle = 1'b1;
  logic                        bconv_idle = 1'b1;
  logic                        rd_idle = 1'b1;
  logic                        wr_idle = 1'b1;
  logic                        rd_err_valid = 1'b0;
  logic [`FRS_KS_STATUS_W-1:0] rd_err_status = '0;
  logic [  `FRS_KS_AREA_W-1:0] rd_err_area = '0;
  logic [  `FRS_KS_LIMB_W-1:0] rd_err_limb = '0;
  logic [  `FRS_KS_STEP_W-1:0] rd_err_step = '0;
  logic [                 1:0] rd_err_resp = '0;
  logic                        wr_err_valid = 1'b0;
  logic [                 1:0] wr_err_resp = '0;
  logic [  `FRS_KS_AREA_W-1:0] wr_err_area = '0;
  logic [  `FRS_KS_STEP_W-1:0] wr_err_step = '0;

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

  int errors = 0;
  int jobs_done = 0;
  int ready_pct = 60;
  int busy_max = 20;
  int cpl_stall_pct = 0;

  task automatic fail_msg(input string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // geometry of a job, from the specification
  function automatic int dnum_of(input job_t j);
    return (j.l + j.a - 1) / j.a;
  endfunction

  function automatic int cnt_of(input job_t j, input int d);
    int rest = j.l - d * j.a;
    return (rest < j.a) ? rest : j.a;
  endfunction

  function automatic longint size_of(input job_t j, input int area);
    longint n = longint'(1) << j.logn;
    int dn = dnum_of(j);
    case (area)
      A_IN: return 8 * n * j.l;
      A_KEY: return 16 * n * dn * (j.kl + j.k);
      A_PRM: return 32 * ((j.kl + j.k + 1) / 2);
      A_SCR: return 8 * n * (dn * (j.l + j.k) + 2 * j.k + 2 * j.l);
      default: return 16 * n * j.l;
    endcase
  endfunction

  function automatic bit fields_bad(input job_t j);
    return j.logn < 10 || j.logn > LOG_N_MAX || j.l == 0 || j.kl < j.l || j.kl > L_MAX || j.k == 0
        || j.k > K_MAX || j.a == 0 || j.a > j.k;
  endfunction

  function automatic bit bad_job(input job_t j);
    longint e[5];
    if (fields_bad(j)) return 1'b1;
    if (j.base[A_IN] % 4096 != 0 || j.base[A_KEY] % 4096 != 0 || j.base[A_SCR] % 4096 != 0
        || j.base[A_OUT] % 4096 != 0 || j.base[A_PRM] % 32 != 0) begin
      return 1'b1;
    end
    for (int x = 0; x < 5; x++) begin
      e[x] = j.base[x] + size_of(j, x);
      if (e[x] > TOP) return 1'b1;
    end
    for (int x = 0; x < 5; x++) begin
      for (int y = x + 1; y < 5; y++) begin
        if (j.base[x] < e[y] && j.base[y] < e[x]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [`FRS_KS_JD_W-1:0] pack_job(input job_t j);
    logic [`FRS_KS_JD_W-1:0] d = '0;
    logic [31:0] cfg = '0;
    cfg[`FRS_KS_CFG_LOGN] = j.logn;
    cfg[`FRS_KS_CFG_L] = j.l;
    cfg[`FRS_KS_CFG_KL] = j.kl;
    cfg[`FRS_KS_CFG_K] = j.k;
    cfg[`FRS_KS_CFG_ALPHA] = j.a;
    d[`FRS_KS_JD_TAG] = j.tag;
    d[`FRS_KS_JD_CFG] = cfg;
    d[`FRS_KS_JD_IN] = j.base[A_IN][39:0];
    d[`FRS_KS_JD_KEY] = j.base[A_KEY][39:0];
    d[`FRS_KS_JD_PRM] = j.base[A_PRM][39:0];
    d[`FRS_KS_JD_SCR] = j.base[A_SCR][39:0];
    d[`FRS_KS_JD_OUT] = j.base[A_OUT][39:0];
    return d;
  endfunction

  // a job whose areas are laid out in a random order with random gaps
  function automatic job_t make_job(input int tag, input int fault);
    job_t j;
    int order[5];
    longint at;
    longint span;
    j.tag = tag;
    j.fault = fault;
    j.event_kind = E_NONE;
    j.event_at = 0;
    j.logn = urange(10, LOG_N_MAX);
    j.l = urange(1, L_MAX);
    j.kl = urange(j.l, L_MAX);
    j.k = urange(1, K_MAX);
    j.a = urange(1, j.k);
    case (fault)
      F_LOGN_LO: j.logn = urange(0, 9);
      F_LOGN_HI: j.logn = urange(LOG_N_MAX + 1, 31);
      F_L_ZERO: j.l = 0;
      F_KL_LOW:
      if (j.l > 1) j.kl = urange(0, j.l - 1);
      else j.l = 2;
      F_KL_HI: j.kl = urange(L_MAX + 1, 31);
      F_K_ZERO: j.k = 0;
      F_K_HI: j.k = urange(K_MAX + 1, 15);
      F_A_ZERO: j.a = 0;
      F_A_HI: j.a = urange(j.k + 1, 15);
      default: ;
    endcase
    for (int x = 0; x < 5; x++) order[x] = x;
    order.shuffle();
    span = 0;
    for (int x = 0; x < 5; x++) begin
      if (!fields_bad(j)) span += size_of(j, x) + 64'h10000;
    end
    at = (span < TOP / 2) ? (longint'($urandom) << 8) % (TOP / 2 - span) : 0;
    at = at & ~longint'(4095);
    for (int x = 0; x < 5; x++) begin
      j.base[order[x]] = at;
      at += fields_bad(j) ? 64'h100000 : size_of(j, order[x]);
      if (($urandom % 2) == 0) at += longint'($urandom % 16) << 12;
      at = (at + 4095) & ~longint'(4095);
    end
    case (fault)
      F_ALIGN: begin
        int area = urange(0, 4);
        j.base[area] += (area == A_PRM) ? 16 : 4096 >> urange(1, 9);
      end
      F_TOP: begin
        // the area straddles 2^40
        int area = urange(0, 4);
        longint align = (area == A_PRM) ? 32 : 4096;
        longint room = size_of(j, area) / align - 1;
        if (room < 1) room = 1;
        j.base[area] = TOP - size_of(j, area) + align * (1 + longint'($urandom) % room);
        if (j.base[area] >= TOP) j.base[area] = TOP - align;
      end
      F_WRAP: begin
        int area = urange(0, 4);
        j.base[area] = TOP - 4096 * urange(1, 4);
        if (area == A_PRM) j.base[area] = TOP - 32;
      end
      F_OVERLAP: begin
        int x = urange(0, 4);
        int y = urange(0, 3);
        if (y >= x) y++;
        j.base[y] = (j.base[x] +
                     ((size_of(j, x) - 1) & ~longint'(4095)) * urange(0, 1)) & ~longint'(4095);
        if (y == A_PRM) j.base[y] = j.base[x] + ((size_of(j, x) - 32) & ~longint'(31));
      end
      F_EDGE: begin
        // the last area ends exactly at 2^40, and two areas touch
        int last = order[4];
        j.base[last] = TOP - size_of(j, last);
        if (last == A_PRM) j.base[last] = j.base[last] & ~longint'(31);
        else j.base[last] = j.base[last] & ~longint'(4095);
      end
      default: ;
    endcase
    return j;
  endfunction

  // the four command streams of a job, built from the specification's lists
  logic [ `FRS_KS_XC_W-1:0] exp_x[$];
  logic [ `FRS_KS_MC_W-1:0] exp_m[$];
  logic [ `FRS_KS_BC_W-1:0] exp_b[$];
  logic [`FRS_KS_LID_W-1:0] exp_t[$];

  function automatic longint limb_addr(input job_t j, input int area, input int limb);
    return j.base[area] + (longint'(limb) << (j.logn + 3));
  endfunction

  function automatic int scr_e(input job_t j, input int d, input int t, input bit is_p);
    int m = j.l + j.k - j.a;
    int lo = d * j.a;
    if (is_p) return j.l + d * m + t;
    return j.l + d * m + j.k + ((t < lo) ? t : t - cnt_of(j, d));
  endfunction

  function automatic int digit_of(input job_t j, input int i);
    return i / j.a;
  endfunction

  function automatic void push_x(input job_t j, input bit inv, input bit from_acc, input bit to_mac,
                                 input int lid, input int step, input int ld_area,
                                 input int ld_limb, input int wm, input int ul_limb);
    logic [`FRS_KS_XC_W-1:0] c = '0;
    c[`FRS_KS_XC_DIR] = inv;
    c[`FRS_KS_XC_SCALE_EN] = inv;
    c[`FRS_KS_XC_LD_SRC] = from_acc;
    c[`FRS_KS_XC_UL_DST] = to_mac;
    c[`FRS_KS_XC_LID] = lid;
    c[`FRS_KS_XC_STEP] = step;
    if (!from_acc) begin
      c[`FRS_KS_XC_LD_ADDR] = limb_addr(j, (ld_area == `FRS_KS_AREA_INPUT) ? A_IN : A_SCR, ld_limb);
      c[`FRS_KS_XC_LD_AREA] = ld_area;
      c[`FRS_KS_XC_LD_LIMB] = ld_limb;
    end
    if (wm >= 0) begin
      c[`FRS_KS_XC_LD_WM_EN] = 1'b1;
      c[`FRS_KS_XC_LD_WM_CLIENT] = `FRS_KS_WRC_BCONV;
      c[`FRS_KS_XC_LD_WM_COUNT] = wm;
    end
    if (!to_mac) begin
      c[`FRS_KS_XC_UL_ADDR] = limb_addr(j, A_SCR, ul_limb);
      c[`FRS_KS_XC_UL_AREA] = `FRS_KS_AREA_SCRATCH;
    end
    exp_x.push_back(c);
    exp_t.push_back(lid);
  endfunction

  function automatic void push_raised(input job_t j, input bit direct, input bit first,
                                      input bit last, input bit is_p, input int tgt, input int d);
    logic [`FRS_KS_MC_W-1:0] c = '0;
    int col = is_p ? j.kl + tgt : tgt;
    int k0 = (2 * d) * (j.kl + j.k) + col;
    int k1 = (2 * d + 1) * (j.kl + j.k) + col;
    c[`FRS_KS_MC_OP] = `FRS_KS_MOP_RAISED;
    c[`FRS_KS_MC_SRC] = direct;
    c[`FRS_KS_MC_FIRST] = first;
    c[`FRS_KS_MC_LAST] = last;
    c[`FRS_KS_MC_KIND] = is_p ? `FRS_KS_KIND_P : `FRS_KS_KIND_Q;
    c[`FRS_KS_MC_LID] = is_p ? 24 + tgt : tgt;
    c[`FRS_KS_MC_STEP] = is_p ? `FRS_KS_STEP_PTGT : `FRS_KS_STEP_QTGT;
    c[`FRS_KS_MC_KEY0_ADDR] = limb_addr(j, A_KEY, k0);
    c[`FRS_KS_MC_KEY1_ADDR] = limb_addr(j, A_KEY, k1);
    c[`FRS_KS_MC_KEY0_LIMB] = k0;
    c[`FRS_KS_MC_KEY1_LIMB] = k1;
    if (direct) begin
      c[`FRS_KS_MC_ADDR] = limb_addr(j, A_IN, tgt);
      c[`FRS_KS_MC_LIMB] = tgt;
    end
    exp_m.push_back(c);
  endfunction

  function automatic void push_combine(input job_t j, input int part, input int i);
    logic [`FRS_KS_MC_W-1:0] c = '0;
    c[`FRS_KS_MC_OP]   = `FRS_KS_MOP_COMBINE;
    c[`FRS_KS_MC_KIND] = `FRS_KS_KIND_Q;
    c[`FRS_KS_MC_PART] = part;
    c[`FRS_KS_MC_LID]  = i;
    c[`FRS_KS_MC_STEP] = `FRS_KS_STEP_QTGT;
    c[`FRS_KS_MC_ADDR] = limb_addr(j, A_OUT, part * j.l + i);
    c[`FRS_KS_MC_LIMB] = part * j.l + i;
    exp_m.push_back(c);
  endfunction

  function automatic void push_conv(input job_t j, input int s, input int t, input int src_lid,
                                    input int tgt_lid, input int skip_at, input int skip_len,
                                    input int src_limb, input int tgt_limb, input int mat,
                                    input int wm, input int step);
    logic [`FRS_KS_BC_W-1:0] c = '0;
    c[`FRS_KS_BC_S] = s;
    c[`FRS_KS_BC_T] = t;
    c[`FRS_KS_BC_SRC_LID] = src_lid;
    c[`FRS_KS_BC_TGT_LID] = tgt_lid;
    c[`FRS_KS_BC_SKIP_AT] = skip_at;
    c[`FRS_KS_BC_SKIP_LEN] = skip_len;
    c[`FRS_KS_BC_SRC_ADDR] = limb_addr(j, A_SCR, src_limb);
    c[`FRS_KS_BC_SRC_LIMB] = src_limb;
    c[`FRS_KS_BC_TGT_ADDR] = limb_addr(j, A_SCR, tgt_limb);
    c[`FRS_KS_BC_MAT_BASE] = mat;
    c[`FRS_KS_BC_WM_EN] = 1'b1;
    c[`FRS_KS_BC_WM_CLIENT] = `FRS_KS_WRC_XFORM;
    c[`FRS_KS_BC_WM_COUNT] = wm;
    c[`FRS_KS_BC_STEP] = step;
    exp_b.push_back(c);
  endfunction

  function automatic void build_streams(input job_t j);
    int dn = dnum_of(j);
    int bpl = (1 << j.logn) / 64;
    int base_w = dn * (j.l + j.k);
    int base_z = base_w + 2 * j.k;
    int p_end[$];
    int q_end[$];
    int md_end[2];
    int ends = 0;
    int mb[$];
    int md = 0;
    int first_q[$];
    exp_x.delete();
    exp_m.delete();
    exp_b.delete();
    exp_t.delete();

    // matrix blocks and the B counts of the conversion client
    for (int d = 0; d < dn; d++) begin
      mb.push_back(md);
      md += cnt_of(j, d) * (j.l + j.k - cnt_of(j, d));
    end
    for (int d = 0; d < dn; d++) begin
      ends += j.k * bpl;
      p_end.push_back(ends);
    end
    for (int d = 0; d < dn; d++) begin
      if (j.l - cnt_of(j, d) > 0) ends += (j.l - cnt_of(j, d)) * bpl;
      q_end.push_back(ends);
    end
    md_end[0] = ends + j.l * bpl;
    md_end[1] = ends + 2 * j.l * bpl;

    // conversions
    for (int d = 0; d < dn; d++) begin
      push_conv(j, cnt_of(j, d), j.k, d * j.a, 24, 0, 0, d * j.a, scr_e(j, d, 0, 1), mb[d],
                (d * j.a + cnt_of(j, d)) * bpl, 1);
    end
    for (int d = 0; d < dn; d++) begin
      if (j.l - cnt_of(j, d) > 0) begin
        push_conv(j, cnt_of(j, d), j.l - cnt_of(j, d), d * j.a, 0, d * j.a, cnt_of(j, d), d * j.a,
                  j.l + d * (j.l + j.k - j.a) + j.k, mb[d] + j.k * cnt_of(j, d), j.l * bpl, 2);
      end
    end
    for (int c = 0; c < 2; c++) begin
      push_conv(j, j.k, j.l, 24, 0, 0, 0, base_w + c * j.k, base_z + c * j.l, md,
                (j.l + 2 * j.k - 1 + c) * bpl, 3);
    end

    // transforms: Y, then each P target with the next target's first limb before its INTTs
    for (int i = 0; i < j.l; i++) begin
      push_x(j, 1, 0, 0, i, 1, `FRS_KS_AREA_INPUT, i, -1, i);
    end
    for (int d = 0; d < dn; d++) begin
      if (d != digit_of(j, 0)) first_q.push_back(d);
    end
    for (int k = 0; k < j.k; k++) begin
      for (int d = (k == 0) ? 0 : 1; d < dn; d++) begin
        push_x(j, 0, 0, 1, 24 + k, 2, `FRS_KS_AREA_SCRATCH, scr_e(j, d, k, 1), p_end[d], 0);
      end
      if (k + 1 < j.k) begin
        push_x(j, 0, 0, 1, 24 + k + 1, 2, `FRS_KS_AREA_SCRATCH, scr_e(j, 0, k + 1, 1), p_end[0], 0);
      end else if (first_q.size() > 0) begin
        push_x(j, 0, 0, 1, 0, 4, `FRS_KS_AREA_SCRATCH, scr_e(j, first_q[0], 0, 0),
               q_end[first_q[0]], 0);
      end
      for (int c = 0; c < 2; c++) begin
        push_x(j, 1, 1, 0, 24 + k, 2, 0, 0, -1, base_w + c * j.k + k);
      end
    end
    for (int i = 0; i < j.l; i++) begin
      for (int d = 0; d < dn; d++) begin
        if (d == digit_of(j, i)) continue;
        if (i == 0 && d == first_q[0]) continue;
        push_x(j, 0, 0, 1, i, 4, `FRS_KS_AREA_SCRATCH, scr_e(j, d, i, 0), q_end[d], 0);
      end
      for (int c = 0; c < 2; c++) begin
        push_x(j, 0, 0, 1, i, 4, `FRS_KS_AREA_SCRATCH, base_z + c * j.l + i, md_end[c], 0);
      end
    end

    // accumulator commands
    for (int k = 0; k < j.k; k++) begin
      for (int d = 0; d < dn; d++) begin
        push_raised(j, 0, d == 0, d == dn - 1, 1, k, d);
      end
    end
    for (int i = 0; i < j.l; i++) begin
      int foreign[$];
      for (int d = 0; d < dn; d++) begin
        if (d != digit_of(j, i)) foreign.push_back(d);
      end
      if (i == 0) push_raised(j, 1, 1, dn == 1, 0, 0, digit_of(j, 0));
      foreach (foreign[f]) begin
        push_raised(j, 0, 0, f == foreign.size() - 1, 0, i, foreign[f]);
      end
      push_combine(j, 0, i);
      if (i + 1 < j.l) push_raised(j, 1, 1, dn == 1, 0, i + 1, digit_of(j, i + 1));
      push_combine(j, 1, i);
    end
  endfunction

  // host side: up to eight jobs wait ahead of the sequencer
  job_t todo[$];
  job_t pending[$];
  job_t cur;
  bit job_open = 1'b0;
  bit started = 1'b0;
  bit failed = 1'b0;
  int fail_status;
  logic [`FRS_KS_DET_W-1:0] fail_detail;
  int age;
  int cycles;
  int taken_x;
  int taken_m;
  int taken_b;
  int taken_t;

  // stub units
  int setup_wait = 0;
  bit setup_armed = 1'b0;
  int busy_setup = 0;
  int busy_x = 0;
  int busy_m = 0;
  int busy_b = 0;
  int busy_rd = 0;
  int busy_wr = 0;

  // pulses for the next cycle
  bit fire_rd = 1'b0;
  bit fire_rd_bus = 1'b0;
  bit fire_wr = 1'b0;
  bit fire_abort = 1'b0;
  bit fire_param = 1'b0;
  bit fire_done = 1'b0;
  int abort_value;

  function automatic bit chance(input int pct);
    return int'($urandom % 100) < pct;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      while (todo.size() > 0 && pending.size() < 8) pending.push_back(todo.pop_front());
      job_valid        <= pending.size() > 0;
      job_desc         <= (pending.size() > 0) ? pack_job(pending[0]) : '0;

      tb_ready         <= chance(ready_pct);
      xcmd_ready       <= chance(ready_pct);
      mcmd_ready       <= chance(ready_pct);
      bcmd_ready       <= chance(ready_pct);
      cpl_ready        <= !chance(cpl_stall_pct);

      setup_idle       <= (busy_setup == 0) && !setup_armed;
      xform_idle       <= busy_x == 0;
      mac_idle         <= busy_m == 0;
      bconv_idle       <= busy_b == 0;
      rd_idle          <= busy_rd == 0;
      wr_idle          <= busy_wr == 0;

      setup_done       <= fire_done;
      setup_fail       <= fire_param;
      setup_fail_limb  <= fire_param ? 11'(urange(0, 2047)) : '0;
      setup_fail_check <= fire_param ? 3'(urange(1, 7)) : '0;

      rd_err_valid     <= fire_rd;
      rd_err_status    <= fire_rd_bus ? `FRS_KS_ST_BUS_ERROR : `FRS_KS_ST_INPUT_RANGE;
      rd_err_area      <= 3'(urange(0, 4));
      rd_err_limb      <= 11'(urange(0, 2047));
      rd_err_step      <= 3'(urange(0, 4));
      rd_err_resp      <= 2'(urange(2, 3));
      wr_err_valid     <= fire_wr;
      wr_err_resp      <= 2'(urange(2, 3));
      wr_err_area      <= 3'(urange(0, 4));
      wr_err_step      <= 3'(urange(0, 4));
      abort_valid      <= fire_abort;
      abort_tag        <= 16'(abort_value);

      // an abort that lands in the cycle the job leaves the queue
      if (!job_open && pending.size() > 0 && pending[0].event_kind == E_ABORT_POP) begin
        abort_valid <= 1'b1;
        abort_tag   <= 16'(pending[0].tag);
      end
    end
  end

  function automatic logic [`FRS_KS_DET_W-1:0] detail_of_rd();
    logic [`FRS_KS_DET_W-1:0] d = '0;
    d[`FRS_KS_DET_STEP] = rd_err_step;
    d[`FRS_KS_DET_AREA] = rd_err_area;
    if (rd_err_status == `FRS_KS_ST_INPUT_RANGE) d[`FRS_KS_DET_LIMB] = rd_err_limb;
    else d[`FRS_KS_DET_RESP] = rd_err_resp;
    return d;
  endfunction

  function automatic logic [`FRS_KS_DET_W-1:0] detail_of_wr();
    logic [`FRS_KS_DET_W-1:0] d = '0;
    d[`FRS_KS_DET_STEP] = wr_err_step;
    d[`FRS_KS_DET_AREA] = wr_err_area;
    d[`FRS_KS_DET_CHAN] = 1'b1;
    d[`FRS_KS_DET_RESP] = wr_err_resp;
    return d;
  endfunction

  function automatic logic [`FRS_KS_DET_W-1:0] detail_of_param();
    logic [`FRS_KS_DET_W-1:0] d = '0;
    d[`FRS_KS_DET_LIMB]  = setup_fail_limb;
    d[`FRS_KS_DET_CHECK] = setup_fail_check;
    return d;
  endfunction

  task automatic check_entry();
    int exp_status;
    logic [`FRS_KS_DET_W-1:0] exp_detail = '0;
    int got_status = int'(cpl_entry[`FRS_KS_CE_STATUS]);
    if (failed) begin
      exp_status = fail_status;
      exp_detail = fail_detail;
    end else if (bad_job(cur)) begin
      exp_status = `FRS_KS_ST_BAD_JOB;
    end else begin
      exp_status = `FRS_KS_ST_OK;
    end
    if (int'(cpl_entry[`FRS_KS_CE_TAG]) != cur.tag) begin
      fail_msg($sformatf("job %0d: completion tag %0d", cur.tag, cpl_entry[`FRS_KS_CE_TAG]));
    end
    if (got_status != exp_status || cpl_entry[`FRS_KS_CE_DETAIL] != exp_detail) begin
      fail_msg($sformatf(
               "job %0d (fault %0d, event %0d): status %0d detail %h, expected %0d %h",
               cur.tag,
               cur.fault,
               cur.event_kind,
               got_status,
               cpl_entry[`FRS_KS_CE_DETAIL],
               exp_status,
               exp_detail
               ));
      for (int x = 0; x < 5; x++) begin
        $display("  area %0d: %h + %h", x, cur.base[x], size_of(cur, x));
      end
      $display("  logN %0d L %0d KL %0d K %0d a %0d", cur.logn, cur.l, cur.kl, cur.k, cur.a);
    end
    if (int'(cpl_entry[`FRS_KS_CE_CYCLES]) != cycles) begin
      fail_msg(
          $sformatf(
          "job %0d: %0d cycles reported, %0d counted", cur.tag, cpl_entry[`FRS_KS_CE_CYCLES], cycles
          ));
    end
    if (exp_status ==
        `FRS_KS_ST_OK
        && (exp_x.size() + exp_m.size() + exp_b.size() + exp_t.size()) != 0) begin
      fail_msg($sformatf(
               "job %0d: OK with %0d %0d %0d %0d commands not issued",
               cur.tag,
               exp_x.size(),
               exp_m.size(),
               exp_b.size(),
               exp_t.size()
               ));
    end
    if (exp_status == `FRS_KS_ST_BAD_JOB && started) begin
      fail_msg($sformatf("job %0d: BAD_JOB after job_start", cur.tag));
    end
    status_hits[got_status%8]++;
    jobs_done++;
  endtask

  // command taken: it must be the next one of its stream
  task automatic take_cmd(input string name, input logic [255:0] got, input logic [255:0] want,
                          input bit empty, input int rank);
    if (empty) begin
      fail_msg($sformatf(
               "job %0d: %s command %0d beyond the end of its stream: %h", cur.tag, name, rank, got
               ));
    end else if (got != want) begin
      fail_msg($sformatf(
               "job %0d (L %0d KL %0d K %0d a %0d logN %0d): %s command %0d is %h, expected %h",
               cur.tag,
               cur.l,
               cur.kl,
               cur.k,
               cur.a,
               cur.logn,
               name,
               rank,
               got,
               want
               ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      fire_rd    <= 1'b0;
      fire_wr    <= 1'b0;
      fire_abort <= 1'b0;
      fire_param <= 1'b0;
      fire_done  <= 1'b0;
      if (busy_setup > 0) busy_setup <= busy_setup - 1;
      if (busy_x > 0) busy_x <= busy_x - 1;
      if (busy_m > 0) busy_m <= busy_m - 1;
      if (busy_b > 0) busy_b <= busy_b - 1;
      if (busy_rd > 0) busy_rd <= busy_rd - 1;
      if (busy_wr > 0) busy_wr <= busy_wr - 1;

      // first error of the running job, in the order of the specification
      if (job_open && !cpl_valid && !failed) begin
        if (rd_err_valid) begin
          failed = 1'b1;
          fail_status = int'(rd_err_status);
          fail_detail = detail_of_rd();
        end else if (wr_err_valid) begin
          failed = 1'b1;
          fail_status = `FRS_KS_ST_BUS_ERROR;
          fail_detail = detail_of_wr();
        end else if (setup_fail) begin
          failed = 1'b1;
          fail_status = `FRS_KS_ST_PARAM;
          fail_detail = detail_of_param();
        end else if (abort_valid && int'(abort_tag) == cur.tag) begin
          failed = 1'b1;
          fail_status = `FRS_KS_ST_ABORTED;
          fail_detail = '0;
        end
      end

      if (cpl_valid && cpl_ready) begin
        cycles++;
        check_entry();
        job_open = 1'b0;
        started  = 1'b0;
        setup_armed <= 1'b0;
      end else if (job_open) begin
        cycles++;
      end

      if (job_pop) begin
        cur      = pending.pop_front();
        job_open = 1'b1;
        started  = 1'b0;
        failed   = 1'b0;
        cycles   = 1;
        age      = 0;
        taken_x  = 0;
        taken_m  = 0;
        taken_b  = 0;
        taken_t  = 0;
        if (abort_valid && int'(abort_tag) == cur.tag) begin
          failed = 1'b1;
          fail_status = `FRS_KS_ST_ABORTED;
          fail_detail = '0;
        end
        if (!fields_bad(cur)) build_streams(cur);
        else begin
          exp_x.delete();
          exp_m.delete();
          exp_b.delete();
          exp_t.delete();
        end
      end else if (job_open) begin
        age++;
      end

      if (job_start) begin
        started = 1'b1;
        setup_armed <= 1'b1;
        setup_wait = urange(2, 60);
        if (job_dnum != 5'(dnum_of(
                cur
            )) || job_l != 5'(cur.l) || job_kl != 5'(cur.kl) || job_k != 4'(cur.k) ||
                job_alpha != 4'(cur.a) || job_log_n != 5'(cur.logn) ||
                job_prm_addr != cur.base[A_PRM][39:0]) begin
          fail_msg($sformatf(
                   "job %0d: job fields dnum %0d L %0d KL %0d K %0d a %0d logN %0d prm %h at job_start",
                   cur.tag,
                   job_dnum,
                   job_l,
                   job_kl,
                   job_k,
                   job_alpha,
                   job_log_n,
                   job_prm_addr
                   ));
        end
      end

      // setup stub: done or fail after a while, nothing under stop
      if (setup_armed && !job_start) begin
        if (stop) begin
          setup_armed <= 1'b0;
          busy_setup  <= urange(0, 6);
        end else if (setup_wait > 0) begin
          setup_wait--;
        end else if (!fire_done && !fire_param && !setup_done && !setup_fail) begin
          if (cur.event_kind == E_PARAM) fire_param <= 1'b1;
          else fire_done <= 1'b1;
          setup_armed <= 1'b0;
          busy_setup  <= 1;
        end
      end

      // events of the running job
      if (job_open && !cpl_valid && !stop && age >= cur.event_at) begin
        case (cur.event_kind)
          E_RANGE, E_RBUS: begin
            if (started && !failed) begin
              fire_rd <= 1'b1;
              fire_rd_bus = (cur.event_kind == E_RBUS);
              cur.event_kind = E_NONE;
            end
          end
          E_BBUS: begin
            if (started && !failed) begin
              fire_wr <= 1'b1;
              cur.event_kind = E_NONE;
            end
          end
          E_ABORT, E_ABORT_OTHER: begin
            fire_abort <= 1'b1;
            abort_value = (cur.event_kind == E_ABORT) ? cur.tag : cur.tag ^ 16'h5A5A;
            cur.event_kind = E_NONE;
          end
          E_SAME_CYCLE: begin
            if (started && !failed) begin
              fire_rd <= 1'b1;
              fire_wr <= 1'b1;
              fire_abort <= 1'b1;
              fire_rd_bus = chance(50);
              abort_value = cur.tag;
              cur.event_kind = E_NONE;
            end
          end
          default: ;
        endcase
      end

      // commands taken by the stub units
      if (tb_valid && tb_ready) begin
        take_cmd("table", 256'(tb_lid), 256'(exp_t.size() > 0 ? exp_t[0] : '0), exp_t.size() == 0,
                 taken_t);
        if (exp_t.size() > 0) void'(exp_t.pop_front());
        taken_t++;
        busy_setup <= urange(0, busy_max);
      end
      if (xcmd_valid && xcmd_ready) begin
        take_cmd("transform", 256'(xcmd), 256'(exp_x.size() > 0 ? exp_x[0] : '0), exp_x.size() == 0,
                 taken_x);
        if (exp_x.size() > 0) void'(exp_x.pop_front());
        taken_x++;
        busy_x  <= urange(1, busy_max);
        busy_rd <= urange(1, busy_max);
        busy_wr <= urange(1, busy_max);
      end
      if (mcmd_valid && mcmd_ready) begin
        take_cmd("accumulator", 256'(mcmd), 256'(exp_m.size() > 0 ? exp_m[0] : '0),
                 exp_m.size() == 0, taken_m);
        if (exp_m.size() > 0) void'(exp_m.pop_front());
        taken_m++;
        busy_m <= urange(1, busy_max);
      end
      if (bcmd_valid && bcmd_ready) begin
        take_cmd("conversion", 256'(bcmd), 256'(exp_b.size() > 0 ? exp_b[0] : '0),
                 exp_b.size() == 0, taken_b);
        if (exp_b.size() > 0) void'(exp_b.pop_front());
        taken_b++;
        busy_b  <= urange(1, busy_max);
        busy_wr <= urange(1, busy_max);
      end
    end
  end

  // job mix
  int njobs = 200;
  int bad_pct = 30;
  int event_pct = 30;
  int event_span = 300;
  int seed = 1;
  int hits[FAULTS];
  int status_hits[8];
  int event_hits[EVENTS];
  int run_cycles = 0;
  int longest_gap = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("jobs=%d", njobs));
    void'($value$plusargs("bad_pct=%d", bad_pct));
    void'($value$plusargs("event_pct=%d", event_pct));
    void'($value$plusargs("event_span=%d", event_span));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("busy_max=%d", busy_max));
    void'($value$plusargs("cpl_stall_pct=%d", cpl_stall_pct));
    void'($urandom(seed));

    for (int n = 0; n < njobs; n++) begin
      job_t j;
      int   fault;
      fault = chance(bad_pct) ? urange(1, FAULTS - 1) : F_NONE;
      j = make_job(n + 1, fault);
      if (chance(event_pct)) begin
        j.event_kind = urange(1, EVENTS - 1);
        j.event_at   = urange(0, event_span);
      end
      hits[fault]++;
      event_hits[j.event_kind]++;
      todo.push_back(j);
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;

    while (jobs_done < njobs) begin
      automatic int seen = jobs_done;
      automatic int gap = 0;
      while ((jobs_done == seen) && (gap <= JOB_GAP_BOUND)) begin
        @(posedge clk);
        gap++;
      end
      if (gap > longest_gap) longest_gap = gap;
      if (jobs_done == seen) begin
        $display("TEST FAILED: no job completed in %0d cycles, after %0d jobs", JOB_GAP_BOUND,
                 jobs_done);
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    $display("%0d cycles, at most %0d cycles between job completions", run_cycles, longest_gap);
    for (int f = 0; f < FAULTS; f++) $display("fault %0d: %0d jobs", f, hits[f]);
    for (int e = 0; e < EVENTS; e++) $display("event %0d: %0d jobs", e, event_hits[e]);
    for (int st = 0; st < 6; st++) $display("status %0d: %0d jobs", st, status_hits[st]);
    $display("%0d jobs checked, %0d errors", jobs_done, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    while (run_cycles < WATCHDOG) begin
      @(posedge clk);
      run_cycles++;
    end
    $display("TEST FAILED: watchdog after %0d jobs", jobs_done);
    $finish;
  end

endmodule
