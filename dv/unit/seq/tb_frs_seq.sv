`include "frs_defs.vh"

module tb_frs_seq;

  parameter LOG_N_MAX = 12;
  parameter L_MAX = 6;
  parameter NUM_BF = 8;

  localparam DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam CA_W = $clog2(DEPTH);
  localparam PROD_BASE = `FRS_CR_PROD_BASE(L_MAX);
  localparam BW = L_MAX * 36;
  localparam KW = `FRS_K_W;

  // error plans
  localparam E_NONE = 0;
  localparam E_RD = 1;
  localparam E_RANGE = 2;
  localparam E_WR = 3;
  localparam E_ABORT = 4;
  localparam E_ABORT_MISS = 5;
  localparam E_MULTI = 6;
  localparam E_LATER = 7;
  localparam P_XF = 0;
  localparam P_RC = 1;
  localparam P_START = 2;
  localparam P_UL = 3;
  localparam M_ABORT = 1;
  localparam M_RD = 2;
  localparam M_WR = 4;
  localparam M_RANGE = 8;

  // half states of the transform engine model
  localparam H_IDLE = 0;
  localparam H_XF = 1;
  localparam H_OWED = 2;
  localparam H_UL = 3;

  typedef struct {
    int          tag;
    int          slot;
    int          logn;
    int          lvl;
    bit          coef;
    logic [39:0] in_a;
    logic [39:0] scr_a;
    logic [39:0] out_a;
    bit          admit;
    int          gen;
    int          exp_status;
    int          exp_chan;
    int          exp_resp;
    int          err_kind;
    int          err_phase;
    int          err_at;
    int          err_resp;
    int          err_mask;
  } job_t;

  typedef struct {
    bit dest;
    bit half;
    int row;
    int words;
    int limb;
  } rcmd_t;

  typedef struct {
    bit     dest;
    bit     half;
    int     row;
    int     a;
    int     limb;
    bit     last;
    longint due;
    int     beat;
  } chunk_t;

  typedef struct {
    bit src;
    int beats;
    int done;
  } wcmd_t;

  typedef struct {
    longint due;
    bit     xform;
  } bresp_t;

  // dut ports
  logic                   clk;
  logic                   rst_n;
  logic                   jq_empty;
  logic [`FRS_DESC_W-1:0] jq_head;
  logic                   jq_pop;
  logic                   cq_push;
  logic [ `FRS_CPL_W-1:0] cq_push_entry;
  logic                   cq_full;
  logic                   rel_valid;
  logic [            1:0] rel_slot;
  logic                   abort_valid;
  logic [           15:0] abort_tag;
  logic                   run_busy;
  logic [           19:0] slot_logn;
  logic [           19:0] slot_lvl;
  logic [            3:0] slot_signed;
  logic                   jr_en;
  logic [            1:0] jr_slot;
  logic [       CA_W-1:0] jr_addr;
  logic [           39:0] jr_data;
  logic                   rd_cmd_valid;
  logic                   rd_cmd_ready;
  logic [           39:0] rd_cmd_addr;
  logic [           16:0] rd_cmd_words;
  logic [           35:0] rd_cmd_q;
  logic                   rd_cmd_dest;
  logic                   rd_cmd_half;
  logic [            4:0] rd_cmd_row;
  logic [           16:0] rd_load_limit;
  logic                   rd_seg_done;
  logic                   rd_seg_dest;
  logic                   rd_seg_half;
  logic [            4:0] rd_seg_row;
  logic                   rd_err_valid;
  logic [            1:0] rd_err_resp;
  logic                   rd_range_err;
  logic                   rd_idle;
  logic                   wr_cmd_valid;
  logic                   wr_cmd_ready;
  logic [           39:0] wr_cmd_addr;
  logic [           17:0] wr_cmd_beats;
  logic                   wr_cmd_src;
  logic                   wr_err_valid;
  logic [            1:0] wr_err_resp;
  logic                   wr_idle;
  logic                   dma_stop;
  logic                   eng_flush;
  logic [            4:0] log_n;
  logic                   sb_start;
  logic                   sb_sel;
  logic [           35:0] sb_q;
  logic [           35:0] sb_qinv;
  logic [           35:0] sb_one;
  logic [           35:0] sb_psi_inv;
  logic [           35:0] sb_psi_inv_hi;
  logic                   sb_busy;
  logic                   xf_start;
  logic                   xf_half;
  logic                   xf_sel;
  logic [           35:0] xf_q;
  logic [           35:0] xf_qinv;
  logic [           35:0] xf_ninv;
  logic [           35:0] xf_last_tw;
  logic                   xf_busy;
  logic                   ul_start;
  logic                   ul_half;
  logic                   ul_busy;
  logic [    LOG_N_MAX:0] ul_count;
  logic [            3:0] bf_issued;
  logic                   rc_start;
  logic [            4:0] rc_lvl;
  logic [            8:0] rc_tiles;
  logic                   rc_signed;
  logic [            3:0] rc_words;
  logic [         BW-1:0] job_q;
  logic [         BW-1:0] job_qinv;
  logic [   L_MAX*KW-1:0] job_k;
  logic [         BW-1:0] job_qbig;
  logic [         BW-1:0] job_half;
  logic                   gc_rd_en;
  logic [       CA_W-1:0] gc_rd_addr;
  logic                   tb_release;
  logic                   tb_release_half;
  logic                   rc_done;
  logic [           31:0] perf_xform;
  logic [           31:0] perf_bfly;
  logic [           31:0] perf_recon;

  frs_seq #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .NUM_BF   (NUM_BF)
  ) dut (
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

  // scoreboard
  int     n_checks;
  int     n_errors;
  longint cyc;
  longint watchdog;
  string  test_name;

  function automatic void check(bit ok, string what);
    n_checks++;
    if (!ok) begin
      n_errors++;
      if (n_errors <= 40) begin
        $error("cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // traffic settings
  int            rd_cmd_pct;
  int            ar_pct;
  int            r_pct;
  int            rd_lat_min;
  int            rd_lat_max;
  int            wr_cmd_pct;
  int            w_pct;
  int            b_lat_min;
  int            b_lat_max;
  int            sb_len;
  int            xf_len;
  bit            xf_real;
  int            garner_len;
  bit            cq_force_full;

  // slots and constant RAM
  int            s_logn        [  4];
  int            s_lvl         [  4];
  bit            s_signed      [  4];
  int            s_gen         [  4];
  logic   [39:0] cram          [0:3] [0:DEPTH-1];

  // job queue, running job, completions
  job_t          jq            [  $];
  job_t          cur;
  bit            cur_valid;
  int            n_pushed;
  int            n_done;

  // per-job measurements
  longint        t_pop;
  longint        t_first_rd;
  longint        t_xf_idle;
  longint        t_rc_idle;
  longint        t_rc_start;
  longint        t_err;
  longint        t_later;
  longint        t_ul_first;
  longint        bf_sum;
  int            ld_cmds;
  int            g_cmds;
  int            ul_cmds;
  int            pk_cmds;
  int            sb_cnt;
  int            xf_cnt;
  int            xf_end_cnt;
  int            ul_started;
  int            xf_b_done;
  int            rc_b_done;
  int            rd_beats_ph   [  2];
  int            b_ph          [  2];
  bit            rc_started;
  bit            rc_done_seen;
  bit            err_seen;
  bit            stop_seen;
  bit            inject_done;
  bit            perf_due;
  job_t          perf_job;
  longint        perf_xf_lo;
  longint        perf_rc_lo;
  longint        perf_bf_exp;
  bit            perf_ok_job;

  // transform overlap figures
  longint        xf_t0         [ 32];
  longint        xf_t1         [ 32];
  bit            saw_ld        [ 32];
  bit            saw_ul        [ 32];

  // constant RAM read pipe
  logic          r1v;
  logic          r2v;
  logic   [39:0] r1d;
  logic   [39:0] r2d;
  assign jr_data = r2v ? r2d : 40'hx;

  // read engine model
  rcmd_t  rq           [$];
  int     rq_a;
  chunk_t chunks       [$];
  longint last_r_due;

  // transform engine model
  int     h_state      [2];
  int     h_limb       [2];
  int     ul_read      [2];
  int     ld_cnt       [2];
  int     ld_limb      [2];
  int     seed_limb    [2];
  bit     sb_run;
  int     sb_timer;
  int     sb_tsel;
  int     sb_tlimb;
  bit     xf_run;
  int     xf_timer;
  int     xf_tlimb;
  int     xf_thalf;
  int     xf_tsel;
  int     xf_step;
  bit     ul_run;
  int     ul_thalf;
  int     ul_fifo;

  // write engine model
  wcmd_t  wq           [$];
  bresp_t bq           [$];
  longint last_b_due;
  int     pk_avail;

  // garner and recon model
  bit     g_active;
  int     g_tile;
  int     g_rows       [2];
  int     tile_owner   [2];
  bit     g_proc;
  int     g_timer;
  int     g_done_timer;
  int     gc_pend_addr [$];
  longint gc_pend_due  [$];
  int     gc_data_addr [$];
  longint gc_data_due  [$];

  // tile overlap monitor
  bit     overlap_on;
  int     gather_slack;
  int     next_tile;
  int     released_tiles;
  int     overlap_checks;
  longint half_free_at [2];

  // helpers
  function automatic int n_of(int logn);
    return 1 << logn;
  endfunction

  function automatic int bitlen_of(logic [BW+35:0] v);
    int b;
    b = 0;
    for (int i = 0; i < BW + 36; i++) begin
      if (v[i]) b = i + 1;
    end
    return b;
  endfunction

  function automatic logic [BW+35:0] prod_q(int slot, int l);
    logic [BW+35:0] acc;
    acc = 1;
    for (int i = 0; i < l; i++) begin
      acc = acc * cram[slot][16*i][35:0];
    end
    return acc;
  endfunction

  function automatic int words_of(int slot, int l);
    return (bitlen_of(prod_q(slot, l)) + 63) / 64;
  endfunction

  function automatic int limb_of_q(int slot, logic [35:0] q);
    for (int i = 0; i < L_MAX; i++) begin
      if (cram[slot][16*i][35:0] == q) return i;
    end
    return -1;
  endfunction

  function automatic logic [35:0] cword(int slot, int limb, int word);
    return cram[slot][16*limb+word][35:0];
  endfunction

  function automatic logic [`FRS_DESC_W-1:0] pack_desc(job_t j);
    logic [`FRS_DESC_W-1:0] d;
    d = '0;
    d[`FRS_D_TAG_LSB+:16] = j.tag[15:0];
    d[`FRS_D_SLOT_LSB+:2] = j.slot[1:0];
    d[`FRS_D_LOGN_LSB+:5] = j.logn[4:0];
    d[`FRS_D_LVL_LSB+:5] = j.lvl[4:0];
    d[`FRS_D_COEF_BIT] = j.coef;
    d[`FRS_D_IN_LSB+:40] = j.in_a;
    d[`FRS_D_SCR_LSB+:40] = j.scr_a;
    d[`FRS_D_OUT_LSB+:40] = j.out_a;
    d[`FRS_D_ADMIT_BIT] = j.admit;
    d[`FRS_D_GEN_LSB+:16] = j.gen[15:0];
    return d;
  endfunction

  function automatic logic [39:0] rand_addr();
    logic [39:0] a;
    a = {8'($urandom_range(0, 8'hEF)), 32'($urandom())};
    a[4:0] = 5'd0;
    return a;
  endfunction

  // slot set-up: moduli are odd and distinct, the other words are random
  task automatic setup_slot(int s, int logn, int lvl, bit sgn, int gen);
    logic [35:0] q;
    logic [BW+35:0] qp;
    int b;
    bit dup;
    s_logn[s] = logn;
    s_lvl[s] = lvl;
    s_signed[s] = sgn;
    s_gen[s] = gen;
    for (int a = 0; a < DEPTH; a++) begin
      cram[s][a] = 40'({$urandom(), $urandom()});
    end
    for (int i = 0; i < L_MAX; i++) begin
      do begin
        b = $urandom_range(28, 36);
        q = {$urandom(), $urandom()} & ((36'd1 << b) - 1);
        q[b-1] = 1'b1;
        q[0] = 1'b1;
        dup = 0;
        for (int j = 0; j < i; j++) if (cram[s][16*j][35:0] == q) dup = 1;
      end while (dup);
      cram[s][16*i][35:0] = q;
      cram[s][16*i+8] = {3'($urandom_range(0, 7)), 37'(q) << (37 - b)};
    end
    for (int i = 0; i < L_MAX; i++) begin
      qp = prod_q(s, i + 1);
      cram[s][16*i+9] = {4'(s + 9), 36'(bitlen_of(qp))};
    end
    for (int l = 1; l <= L_MAX; l++) begin
      qp = prod_q(s, l);
      for (int k = 0; k < l; k++) begin
        cram[s][PROD_BASE+l*(l-1)/2+k] = {4'(k), qp[36*k+:36]};
      end
    end
    slot_logn[5*s+:5] = logn[4:0];
    slot_lvl[5*s+:5] = lvl[4:0];
    slot_signed[s] = sgn;
  endtask

  function automatic void expect_status(ref job_t j);
    j.exp_chan = 0;
    j.exp_resp = 0;
    if (!j.admit) begin
      j.exp_status = `FRS_ST_SLOT_INVALID;
    end else if (j.lvl == 0 || j.lvl > s_lvl[j.slot] || j.logn != s_logn[j.slot] ||
                 j.in_a[4:0] != 0 || j.scr_a[4:0] != 0 || j.out_a[4:0] != 0) begin
      j.exp_status = `FRS_ST_BAD_JOB;
    end else begin
      case (j.err_kind)
        E_RD: begin
          j.exp_status = `FRS_ST_BUS_ERROR;
          j.exp_chan   = 0;
          j.exp_resp   = j.err_resp;
        end
        E_RANGE: j.exp_status = `FRS_ST_INPUT_RANGE;
        E_WR: begin
          j.exp_status = `FRS_ST_BUS_ERROR;
          j.exp_chan   = 1;
          j.exp_resp   = j.err_resp;
        end
        E_ABORT: j.exp_status = `FRS_ST_ABORTED;
        E_MULTI: begin
          if (j.err_mask & M_ABORT) begin
            j.exp_status = `FRS_ST_ABORTED;
          end else if (j.err_mask & M_RD) begin
            j.exp_status = `FRS_ST_BUS_ERROR;
            j.exp_chan   = 0;
            j.exp_resp   = `FRS_RESP_SLVERR;
          end else if (j.err_mask & M_WR) begin
            j.exp_status = `FRS_ST_BUS_ERROR;
            j.exp_chan   = 1;
            j.exp_resp   = `FRS_RESP_DECERR;
          end else begin
            j.exp_status = `FRS_ST_INPUT_RANGE;
          end
        end
        E_LATER: begin
          j.exp_status = `FRS_ST_BUS_ERROR;
          j.exp_chan   = 0;
          j.exp_resp   = `FRS_RESP_SLVERR;
        end
        default: j.exp_status = `FRS_ST_OK;
      endcase
    end
  endfunction

  // job submission, applied between clock edges
  task automatic submit(int tag, int slot, int logn, int lvl, bit coef, bit admit = 1,
                        int kind = E_NONE, int phase = P_XF, int at = 0, int resp = 2, int mask = 0,
                        int in_off = 0, int scr_off = 0, int out_off = 0);
    job_t j;
    j.tag = tag;
    j.slot = slot;
    j.logn = logn;
    j.lvl = lvl;
    j.coef = coef;
    j.in_a = rand_addr() + 40'(in_off);
    j.scr_a = rand_addr() + 40'(scr_off);
    j.out_a = rand_addr() + 40'(out_off);
    j.admit = admit;
    j.gen = admit ? s_gen[slot] : ((s_gen[slot] + 7) & 16'hFFFF);
    j.err_kind = kind;
    j.err_phase = phase;
    j.err_at = at;
    j.err_resp = resp;
    j.err_mask = mask;
    expect_status(j);
    @(negedge clk);
    jq.push_back(j);
    n_pushed++;
    jq_empty = 1'b0;
    jq_head  = pack_desc(jq[0]);
  endtask

  task automatic wait_all(longint limit);
    longint t0;
    t0 = cyc;
    while (n_done < n_pushed && cyc - t0 < limit) @(posedge clk);
    check(n_done == n_pushed, $sformatf("%0d of %0d jobs completed", n_done, n_pushed));
    repeat (4) @(posedge clk);
  endtask

  // per-job state at the pop
  task automatic start_job();
    t_pop = cyc;
    t_first_rd = -1;
    t_xf_idle = -1;
    t_rc_idle = -1;
    t_rc_start = -1;
    t_err = -1;
    t_later = -1;
    t_ul_first = -1;
    bf_sum = 0;
    ld_cmds = 0;
    g_cmds = 0;
    ul_cmds = 0;
    pk_cmds = 0;
    sb_cnt = 0;
    xf_cnt = 0;
    xf_end_cnt = 0;
    ul_started = 0;
    xf_b_done = 0;
    rc_b_done = 0;
    rd_beats_ph[0] = 0;
    rd_beats_ph[1] = 0;
    b_ph[0] = 0;
    b_ph[1] = 0;
    rc_started = 0;
    rc_done_seen = 0;
    next_tile = 0;
    released_tiles = 0;
    overlap_checks = 0;
    err_seen = 0;
    stop_seen = 0;
    inject_done = 0;
    for (int i = 0; i < 32; i++) begin
      saw_ld[i] = 0;
      saw_ul[i] = 0;
      xf_t0[i]  = -1;
      xf_t1[i]  = -1;
    end
    check(
        !sb_run && !xf_run && !ul_run && rq.size() == 0 && chunks.size() == 0 && wq.size() == 0 &&
          bq.size() == 0,
        "engines busy at the start of a job");
    for (int h = 0; h < 2; h++) begin
      h_state[h] = H_IDLE;
      h_limb[h] = -1;
      ld_cnt[h] = 0;
      ld_limb[h] = -1;
      seed_limb[h] = -1;
      tile_owner[h] = -1;
      g_rows[h] = 0;
    end
  endtask

  // completion entry and per-job totals
  task automatic m_completion();
    int st;
    int n;
    int tiles;
    if (!cq_push) return;
    check(cur_valid, "completion with no job running");
    check(!cq_full, "completion pushed into a full queue");
    check(rel_valid && rel_slot == cur.slot[1:0], "release missing or for the wrong slot");
    st = cq_push_entry[`FRS_C_STATUS_LSB+:8];
    check(cq_push_entry[`FRS_C_TAG_LSB+:16] == cur.tag[15:0], "entry tag");
    check(st == cur.exp_status, $sformatf(
          "tag %0d status %0d, expected %0d", cur.tag, st, cur.exp_status));
    check(cq_push_entry[`FRS_C_CHAN_BIT] == cur.exp_chan[0], $sformatf("tag %0d channel", cur.tag));
    check(cq_push_entry[`FRS_C_RESP_LSB+:2] == cur.exp_resp[1:0], $sformatf(
          "tag %0d response", cur.tag));
    check(cq_push_entry[`FRS_C_GEN_LSB+:16] == cur.gen[15:0], "entry generation");
    check(cq_push_entry[`FRS_C_SLOT_LSB+:2] == cur.slot[1:0], "entry slot");
    check(
        cq_push_entry[`FRS_C_CYC_LSB+:32] == 32'(cyc - t_pop), $sformatf(
        "tag %0d cycles %0d, expected %0d", cur.tag, cq_push_entry[`FRS_C_CYC_LSB+:32], cyc - t_pop
        ));
    check(!dma_stop && !eng_flush, "stop still raised at the completion");
    n = n_of(cur.logn);
    tiles = n / 256;
    if (cur.exp_status == `FRS_ST_BAD_JOB || cur.exp_status == `FRS_ST_SLOT_INVALID) begin
      check(
          ld_cmds == 0 && g_cmds == 0 && ul_cmds == 0 && pk_cmds == 0 && sb_cnt == 0 && xf_cnt == 0 &&
            ul_started == 0 && !rc_started && !stop_seen,
          $sformatf("tag %0d issued a command", cur.tag));
    end else if (cur.exp_status == `FRS_ST_OK) begin
      check(ld_cmds == (cur.coef ? 0 : cur.lvl), $sformatf(
            "tag %0d load commands %0d", cur.tag, ld_cmds));
      check(ul_cmds == (cur.coef ? 0 : cur.lvl), $sformatf(
            "tag %0d unload commands %0d", cur.tag, ul_cmds));
      check(g_cmds == tiles * cur.lvl, $sformatf("tag %0d gather commands %0d", cur.tag, g_cmds));
      check(pk_cmds == 1 && rc_done_seen && !stop_seen, $sformatf(
            "tag %0d recon incomplete", cur.tag));
      check(rc_b_done == n * words_of(cur.slot, cur.lvl) / 64, "packer writes incomplete");
    end else begin
      check(err_seen && stop_seen, $sformatf("tag %0d ended in error without a drain", cur.tag));
    end
    check(rd_idle && wr_idle && rq.size() == 0 && chunks.size() == 0 && bq.size() == 0,
          "completion with memory traffic outstanding");
    perf_due = 1;
    perf_job = cur;
    perf_ok_job = (cur.exp_status == `FRS_ST_OK);
    perf_bf_exp = bf_sum;
    perf_xf_lo = (cur.coef || !perf_ok_job) ? 0 : (t_xf_idle - t_first_rd);
    perf_rc_lo = perf_ok_job ? (t_rc_idle - 1 - (cur.coef ? t_pop : t_xf_idle)) : 0;
    cur_valid = 0;
    n_done++;
  endtask

  task automatic m_perf();
    if (!perf_due) return;
    perf_due = 0;
    check(perf_bfly == 32'(perf_bf_exp), $sformatf(
          "perf_bfly %0d, expected %0d", perf_bfly, perf_bf_exp));
    if (perf_ok_job) begin
      check(perf_xform >= 32'(perf_xf_lo) && perf_xform <= 32'(perf_xf_lo + 2), $sformatf(
            "tag %0d perf_xform %0d, expected %0d", perf_job.tag, perf_xform, perf_xf_lo));
      check(perf_recon >= 32'(perf_rc_lo) && perf_recon <= 32'(perf_rc_lo + 3), $sformatf(
            "tag %0d perf_recon %0d, expected %0d", perf_job.tag, perf_recon, perf_rc_lo));
    end else if (perf_job.exp_status == `FRS_ST_BAD_JOB || perf_job.exp_status == `FRS_ST_SLOT_INVALID) begin
      check(perf_xform == 0 && perf_recon == 0 && perf_bfly == 0,
            "performance counters of a rejected job");
    end
  endtask

  // first error seen by the sequencer, and the drain after it
  task automatic m_error_watch();
    if (!cur_valid || (t_rc_idle >= 0 && cyc > t_rc_idle)) return;
    if (cur.exp_status == `FRS_ST_BAD_JOB || cur.exp_status == `FRS_ST_SLOT_INVALID) return;
    if (dma_stop) stop_seen = 1;
    if (err_seen) begin
      if (cyc == t_err + 1) begin
        check(dma_stop && eng_flush, "stop and flush not raised the cycle after the first error");
      end
      if (cyc > t_err) begin
        check(!(rd_cmd_valid && rd_cmd_ready) && !(wr_cmd_valid && wr_cmd_ready),
              "command after the first error");
        check(!sb_start && !xf_start && !ul_start && !rc_start,
              "engine start after the first error");
      end
    end else if ((abort_valid && abort_tag == cur.tag[15:0]) || rd_err_valid || wr_err_valid || rd_range_err) begin
      err_seen = 1;
      t_err = cyc;
    end
  endtask

  // read engine model
  task automatic m_rd();
    rcmd_t c;
    chunk_t k;
    int n;
    int base_lim;
    int w;
    int lat;
    n = cur_valid ? n_of(cur.logn) : 0;

    if (dma_stop) rq.delete();

    if (rd_cmd_valid && rd_cmd_ready) begin
      check(cur_valid, "read command with no job");
      if (t_first_rd < 0) t_first_rd = cyc;
      c.dest  = rd_cmd_dest;
      c.half  = rd_cmd_half;
      c.row   = rd_cmd_row;
      c.words = rd_cmd_words;
      if (rd_cmd_dest == `FRS_DEST_POLY) begin
        check(!cur.coef && !rc_started, "limb load outside the transform phase");
        check(rd_cmd_addr == cur.in_a + 40'(8 * n) * 40'(ld_cmds), $sformatf(
              "load %0d address %h", ld_cmds, rd_cmd_addr));
        check(rd_cmd_words == 17'(n), $sformatf("load %0d words %0d", ld_cmds, rd_cmd_words));
        check(rd_cmd_q == cword(cur.slot, ld_cmds, 0), $sformatf("load %0d modulus", ld_cmds));
        check(rd_cmd_half == ld_cmds[0], $sformatf("load %0d half", ld_cmds));
        check(ld_cmds < cur.lvl, "more loads than limbs");
        c.limb = ld_cmds;
        ld_cmds++;
      end else begin
        int t;
        int i;
        logic [39:0] base;
        t = g_cmds / cur.lvl;
        i = g_cmds % cur.lvl;
        base = cur.coef ? cur.in_a : cur.scr_a;
        check(rc_started, "gather before rc_start");
        check(cur.coef || xf_b_done == cur.lvl * n / 64,
              "gather before the transform writes returned");
        check(rd_cmd_addr == base + 40'(8 * n) * 40'(i) + 40'(2048 * t), $sformatf(
              "gather tile %0d limb %0d address %h", t, i, rd_cmd_addr));
        check(rd_cmd_words == 17'd256, "gather words");
        check(rd_cmd_q == cword(cur.slot, i, 0), $sformatf("gather tile %0d limb %0d modulus", t, i
              ));
        check(rd_cmd_half == t[0] && rd_cmd_row == 5'(i), $sformatf(
              "gather tile %0d limb %0d half or row", t, i));
        check(t < n / 256, "more gathers than tiles");
        if (i == 0) begin
          check(tile_owner[t%2] < 0, $sformatf("gather of tile %0d into a busy half", t));
          tile_owner[t%2] = t;
        end else begin
          check(tile_owner[t%2] == t, "gather into a half owned by another tile");
        end
        c.limb = i;
        g_cmds++;
      end
      rq.push_back(c);
    end

    // direct check of the load limit against the unload of that half
    if (rq.size() > 0 && rq[0].dest == `FRS_DEST_POLY && !dma_stop) begin
      w = rq[0].half;
      base_lim = (h_state[w] == H_UL) ? ul_read[w] : ((h_state[w] == H_IDLE) ? n : 0);
      check(rd_load_limit <= 17'(base_lim), $sformatf(
            "load limit %0d ahead of the unload (%0d)", rd_load_limit, base_lim));
    end

    // burst issue
    if (!dma_stop && rq.size() > 0 && chunks.size() < 16 && $urandom_range(0, 99) < ar_pct) begin
      c = rq[0];
      if (c.dest == `FRS_DEST_TILE || rq_a + 64 <= rd_load_limit) begin
        if (c.dest == `FRS_DEST_POLY) begin
          w = c.half;
          check(h_state[w] == H_IDLE || (h_state[w] == H_UL && rq_a + 64 <= ul_read[w]), $sformatf(
                "load burst at word %0d before the unload read it", rq_a));
          if (rq_a == 0) begin
            ld_cnt[w]  = 0;
            ld_limb[w] = c.limb;
          end
        end
        check(!(err_seen && cyc > t_err), "read burst after the first error");
        lat = $urandom_range(rd_lat_min, rd_lat_max);
        k.dest = c.dest;
        k.half = c.half;
        k.row = c.row;
        k.a = rq_a;
        k.limb = c.limb;
        k.beat = 0;
        k.due = cyc + lat;
        if (k.due <= last_r_due) k.due = last_r_due + 1;
        last_r_due = k.due;
        rq_a += 64;
        k.last = (rq_a == c.words);
        chunks.push_back(k);
        if (k.last) begin
          rq_a = 0;
          void'(rq.pop_front());
        end
      end
    end
    if (dma_stop && rq.size() == 0) rq_a = 0;

    // beats
    if (chunks.size() > 0 && chunks[0].due <= cyc && $urandom_range(0, 99) < r_pct) begin
      k = chunks[0];
      w = k.a + 4 * k.beat;
      if (!dma_stop && cur_valid) begin
        int ph;
        ph = (k.dest == `FRS_DEST_POLY) ? P_XF : P_RC;
        if ((cur.err_kind == E_RD || cur.err_kind == E_RANGE) && cur.err_phase == ph &&
            rd_beats_ph[ph] == cur.err_at) begin
          if (cur.err_kind == E_RD) begin
            rd_err_valid <= 1'b1;
            rd_err_resp  <= 2'(cur.err_resp);
          end else begin
            rd_range_err <= 1'b1;
          end
        end
        rd_beats_ph[ph]++;
        if (k.dest == `FRS_DEST_POLY) begin
          check(h_state[k.half] != H_XF, "load beat into the half being transformed");
          check(h_state[k.half] != H_OWED, "load beat into a half awaiting its unload");
          check(h_state[k.half] != H_UL || w + 4 <= ul_read[k.half], $sformatf(
                "load beat at word %0d overtakes the unload at %0d", w, ul_read[k.half]));
          ld_cnt[k.half] += 4;
          if (xf_run && xf_tlimb + 1 == k.limb) saw_ld[xf_tlimb] = 1;
        end else begin
          check(tile_owner[k.half] >= 0, "gather beat into a free tile half");
        end
      end
      k.beat++;
      if (k.beat == 16) begin
        if (k.last && !dma_stop) begin
          rd_seg_done <= 1'b1;
          rd_seg_dest <= k.dest;
          rd_seg_half <= k.half;
          rd_seg_row  <= 5'(k.row);
          if (k.dest == `FRS_DEST_TILE) begin
            check(k.row == g_rows[k.half], "gather rows out of limb order");
            g_rows[k.half]++;
          end
        end
        void'(chunks.pop_front());
      end else begin
        chunks[0] = k;
      end
    end

    rd_cmd_ready <= ($urandom_range(0, 99) < rd_cmd_pct);
    rd_idle <= (rq.size() == 0 && chunks.size() == 0 && !(rd_cmd_valid && rd_cmd_ready));
  endtask

  // transform engine model
  task automatic m_intt();
    int limb;
    int n;
    int per_stage;
    n = cur_valid ? n_of(cur.logn) : 0;
    bf_sum += bf_issued;

    if (eng_flush) begin
      sb_run  = 0;
      xf_run  = 0;
      ul_run  = 0;
      ul_fifo = 0;
      sb_busy   <= 1'b0;
      xf_busy   <= 1'b0;
      ul_busy   <= 1'b0;
      bf_issued <= 4'd0;
      for (int h = 0; h < 2; h++) begin
        h_state[h]   = H_IDLE;
        seed_limb[h] = -1;
      end
      return;
    end

    // seed build
    if (sb_start) begin
      limb = limb_of_q(cur.slot, sb_q);
      check(!sb_run, "seed build started while busy");
      check(limb == sb_cnt, $sformatf("seed build for limb %0d, expected %0d", limb, sb_cnt));
      check(sb_sel == limb[0], "seed buffer is not limb mod 2");
      check(sb_qinv == cword(cur.slot, limb, 1) && sb_one == cword(cur.slot, limb, 3
            ) && sb_psi_inv == cword(cur.slot, limb, 4) && sb_psi_inv_hi == cword(cur.slot, limb, 5
            ), $sformatf("seed constants of limb %0d", limb));
      check(xf_end_cnt >= limb - 1, $sformatf(
            "seed build of limb %0d before transform %0d ended", limb, limb - 2));
      check(!(xf_run && xf_tsel == sb_sel), "seed build into the buffer of the running transform");
      sb_cnt++;
      sb_run = 1;
      sb_timer = sb_len;
      sb_tsel = sb_sel;
      sb_tlimb = limb;
      seed_limb[sb_sel] = -1;
      sb_busy <= 1'b1;
    end else if (sb_run) begin
      sb_timer--;
      if (sb_timer <= 0) begin
        sb_run = 0;
        seed_limb[sb_tsel] = sb_tlimb;
        sb_busy <= 1'b0;
      end
    end

    // transform
    if (xf_start) begin
      limb = limb_of_q(cur.slot, xf_q);
      check(!xf_run, "transform started while busy");
      check(limb == xf_cnt, $sformatf("transform of limb %0d, expected %0d", limb, xf_cnt));
      check(xf_half == limb[0] && xf_sel == limb[0], "transform half or seed buffer");
      check(xf_qinv == cword(cur.slot, limb, 1) && xf_ninv == cword(cur.slot, limb, 6
            ) && xf_last_tw == cword(cur.slot, limb, 7), $sformatf(
            "transform constants of limb %0d", limb));
      check(seed_limb[xf_sel] == limb, $sformatf("transform of limb %0d before its seeds", limb));
      check(ld_limb[xf_half] == limb && ld_cnt[xf_half] == n, $sformatf(
            "transform of limb %0d before its load", limb));
      check(h_state[xf_half] == H_IDLE, "transform into a half not yet unloaded");
      xf_cnt++;
      xf_run = 1;
      xf_tlimb = limb;
      xf_thalf = xf_half;
      xf_tsel = xf_sel;
      xf_step = 0;
      h_state[xf_half] = H_XF;
      h_limb[xf_half] = limb;
      if (limb < 32) xf_t0[limb] = cyc;
      xf_timer = xf_real ? (n / 2 / NUM_BF + 13) * cur.logn : xf_len;
      xf_busy   <= 1'b1;
      bf_issued <= 4'd0;
    end else if (xf_run) begin
      per_stage = n / 2 / NUM_BF;
      if (xf_real) begin
        bf_issued <= (xf_step < per_stage) ? 4'(NUM_BF) : 4'd0;
        xf_step = (xf_step == per_stage + 12) ? 0 : xf_step + 1;
      end else begin
        bf_issued <= 4'($urandom_range(0, NUM_BF));
      end
      xf_timer--;
      if (xf_timer <= 0) begin
        xf_run = 0;
        h_state[xf_thalf] = H_OWED;
        xf_end_cnt++;
        if (xf_tlimb < 32) xf_t1[xf_tlimb] = cyc;
        xf_busy   <= 1'b0;
        bf_issued <= 4'd0;
      end
    end

    // unload
    if (ul_start) begin
      check(!ul_run, "unload started while busy");
      check(ul_half == ul_started[0], "unload half");
      check(h_state[ul_half] == H_OWED && h_limb[ul_half] == ul_started, $sformatf(
            "unload of limb %0d before its transform ended", ul_started));
      if (t_ul_first < 0) t_ul_first = cyc;
      ul_started++;
      ul_run = 1;
      ul_thalf = ul_half;
      ul_read[ul_half] = 0;
      h_state[ul_half] = H_UL;
      ul_busy  <= 1'b1;
      ul_count <= '0;
    end else if (ul_run) begin
      if (ul_read[ul_thalf] < n && ul_fifo < 4 && $urandom_range(0, 9) != 0) begin
        ul_read[ul_thalf] += 4;
        ul_fifo++;
        if (xf_run && xf_tlimb == h_limb[ul_thalf] + 1) saw_ul[xf_tlimb] = 1;
      end
      ul_count <= (LOG_N_MAX + 1)'(ul_read[ul_thalf]);
      if (ul_read[ul_thalf] == n && ul_fifo == 0) begin
        ul_run = 0;
        h_state[ul_thalf] = H_IDLE;
        ul_busy <= 1'b0;
      end
    end
  endtask

  // write engine model
  task automatic m_wr();
    wcmd_t c;
    bresp_t b;
    int n;
    n = cur_valid ? n_of(cur.logn) : 0;

    if (dma_stop) begin
      wq.delete();
      ul_fifo  = 0;
      pk_avail = 0;
    end

    if (wr_cmd_valid && wr_cmd_ready) begin
      check(cur_valid, "write command with no job");
      c.src   = wr_cmd_src;
      c.beats = wr_cmd_beats;
      c.done  = 0;
      if (wr_cmd_src == `FRS_SRC_UNLOAD) begin
        check(!cur.coef && !rc_started, "unload write outside the transform phase");
        check(xf_end_cnt > ul_cmds, $sformatf(
              "unload write of limb %0d before its transform ended", ul_cmds));
        check(wr_cmd_addr == cur.scr_a + 40'(8 * n) * 40'(ul_cmds), $sformatf(
              "unload %0d address %h", ul_cmds, wr_cmd_addr));
        check(wr_cmd_beats == 18'(n / 4), $sformatf("unload %0d beats %0d", ul_cmds, wr_cmd_beats));
        ul_cmds++;
      end else begin
        check(rc_started, "packer write before rc_start");
        check(pk_cmds == 0, "second packer write");
        check(wr_cmd_addr == cur.out_a, "packer write address");
        check(wr_cmd_beats == 18'(n * words_of(cur.slot, cur.lvl) / 4), $sformatf(
              "packer write beats %0d", wr_cmd_beats));
        pk_cmds++;
      end
      wq.push_back(c);
    end

    if (wq.size() > 0 && $urandom_range(0, 99) < w_pct) begin
      c = wq[0];
      if ((c.src == `FRS_SRC_UNLOAD && ul_fifo > 0) || (c.src == `FRS_SRC_PACKER && pk_avail > 0)) begin
        if (c.src == `FRS_SRC_UNLOAD) ul_fifo--;
        else pk_avail--;
        c.done++;
        if (c.done % 16 == 0 || c.done == c.beats) begin
          check(!(err_seen && cyc > t_err), "write burst after the first error");
          b.due = cyc + $urandom_range(b_lat_min, b_lat_max);
          if (b.due <= last_b_due) b.due = last_b_due + 1;
          last_b_due = b.due;
          b.xform = (c.src == `FRS_SRC_UNLOAD);
          bq.push_back(b);
        end
        if (c.done == c.beats) void'(wq.pop_front());
        else wq[0] = c;
      end
    end

    if (bq.size() > 0 && bq[0].due <= cyc) begin
      b = bq.pop_front();
      if (cur_valid) begin
        int ph;
        ph = b.xform ? P_XF : P_RC;
        if (cur.err_kind == E_WR && cur.err_phase == ph && b_ph[ph] == cur.err_at && !dma_stop) begin
          wr_err_valid <= 1'b1;
          wr_err_resp  <= 2'(cur.err_resp);
        end
        b_ph[ph]++;
        if (b.xform) xf_b_done++;
        else rc_b_done++;
      end
    end

    wr_cmd_ready <= ($urandom_range(0, 99) < wr_cmd_pct);
    wr_idle <= (wq.size() == 0 && bq.size() == 0 && !(wr_cmd_valid && wr_cmd_ready));
  endtask

  // garner and recon model
  task automatic m_garner();
    int n;
    int w;
    logic [BW+35:0] ql;
    logic [BW+35:0] hl;
    n = cur_valid ? n_of(cur.logn) : 0;

    // constant port handed to garner
    if (gc_pend_addr.size() > 0 && gc_pend_due[0] == cyc) begin
      check(jr_en && jr_addr == CA_W'(gc_pend_addr[0]), "constant port not with garner");
      gc_data_addr.push_back(gc_pend_addr[0]);
      gc_data_due.push_back(cyc + `FRS_CONST_RD_LAT);
      void'(gc_pend_addr.pop_front());
      void'(gc_pend_due.pop_front());
    end
    if (gc_data_addr.size() > 0 && gc_data_due[0] == cyc) begin
      check(cur_valid && jr_data === cram[cur.slot][gc_data_addr[0]], "garner constant read data");
      void'(gc_data_addr.pop_front());
      void'(gc_data_due.pop_front());
    end

    if (eng_flush) begin
      g_active = 0;
      g_proc = 0;
      g_done_timer = 0;
      gc_pend_addr.delete();
      gc_pend_due.delete();
      gc_data_addr.delete();
      gc_data_due.delete();
      tile_owner[0] = -1;
      tile_owner[1] = -1;
      g_rows[0] = 0;
      g_rows[1] = 0;
      return;
    end

    if (rc_start) begin
      check(cur_valid && !rc_started, "second rc_start");
      check(cur.coef || (xf_b_done == cur.lvl * n / 64 && ul_cmds == cur.lvl),
            "rc_start before the transform writes returned");
      rc_started = 1;
      t_rc_start = cyc;
      w = words_of(cur.slot, cur.lvl);
      ql = prod_q(cur.slot, cur.lvl);
      hl = (ql + 1) >> 1;
      check(rc_lvl == 5'(cur.lvl) && rc_tiles == 9'(n / 256) && rc_signed == s_signed[cur.slot],
            "rc_start level, tiles or sign");
      check(rc_words == 4'(w), $sformatf("rc_words %0d, expected %0d", rc_words, w));
      check(job_qbig == ql[BW-1:0] && ql[BW+35:BW] == 0, "job_qbig is not Q_L");
      check(job_half == hl[BW-1:0], "job_half is not (Q_L + 1) / 2");
      for (int i = 0; i < cur.lvl; i++) begin
        check(job_q[36*i+:36] == cword(cur.slot, i, 0), $sformatf("job_q[%0d]", i));
        check(job_qinv[36*i+:36] == cword(cur.slot, i, 1), $sformatf("job_qinv[%0d]", i));
        check(job_k[KW*i+:KW] == cram[cur.slot][16*i+8][KW-1:0], $sformatf("job_k[%0d]", i));
      end
      g_active = 1;
      g_tile = 0;
      g_proc = 0;
      g_done_timer = 0;
    end else if (g_active) begin
      if (!g_proc && g_tile < n / 256 && g_rows[g_tile%2] == cur.lvl) begin
        g_proc  = 1;
        g_timer = garner_len;
      end else if (g_proc) begin
        g_timer--;
        if (g_timer <= 0) begin
          tb_release <= 1'b1;
          tb_release_half <= g_tile[0];
          g_rows[g_tile%2] = 0;
          tile_owner[g_tile%2] = -1;
          pk_avail += 64 * words_of(cur.slot, cur.lvl);
          g_tile++;
          g_proc = 0;
          if (g_tile == n / 256) g_done_timer = ($urandom_range(0, 3) == 0) ? 400 : 6;
        end
      end
      if (g_done_timer > 0) begin
        g_done_timer--;
        if (g_done_timer == 0) begin
          rc_done <= 1'b1;
          g_active = 0;
        end
      end
      if (g_active && $urandom_range(0, 99) < 15) begin
        w = $urandom_range(0, DEPTH - 1);
        gc_rd_en   <= 1'b1;
        gc_rd_addr <= CA_W'(w);
        gc_pend_addr.push_back(w);
        gc_pend_due.push_back(cyc + 1);
      end
    end
    if (rc_done) rc_done_seen = 1;
  endtask

  // double buffering of the tile halves, judged from the tb_release pulses the
  // dut samples: a gather handshake and a release on the same edge count the
  // gather first, because the dut decided on that gather before the release
  task automatic m_overlap();
    int tiles;
    int h;
    if (!overlap_on || !cur_valid) return;
    tiles = n_of(cur.logn) / 256;

    if (rc_start) begin
      half_free_at[0] = cyc;
      half_free_at[1] = cyc;
    end

    // first gather of a tile
    if (rd_cmd_valid && rd_cmd_ready && rd_cmd_dest == `FRS_DEST_TILE && rd_cmd_row == 5'd0) begin
      h = next_tile % 2;
      check(rd_cmd_half == h[0], $sformatf("tile %0d gathered into half %0d", next_tile, rd_cmd_half));
      check(half_free_at[h] >= 0, $sformatf(
            "first gather of tile %0d while half %0d is not released", next_tile, h));
      half_free_at[h] = -1;
      next_tile++;
    end

    // the next tile must already be gathering when a long-held half is let go
    if (tb_release) begin
      h = (released_tiles + 1) % 2;
      if (released_tiles + 1 < tiles) begin
        if (next_tile > released_tiles + 1) begin
          overlap_checks++;
        end else if (half_free_at[h] >= 0 && cyc - half_free_at[h] >= gather_slack) begin
          overlap_checks++;
          check(0, $sformatf(
                "tile %0d not gathered before tile %0d was released, half %0d free since cycle %0d",
                released_tiles + 1, released_tiles, h, half_free_at[h]));
        end
      end
      half_free_at[tb_release_half] = cyc;
      released_tiles++;
    end

    // every tile boundary must have been judged
    if (cq_push && cur.exp_status == `FRS_ST_OK) begin
      check(released_tiles == tiles && overlap_checks == tiles - 1, $sformatf(
            "tag %0d overlap judged at %0d of %0d tile boundaries, %0d releases", cur.tag,
            overlap_checks, tiles - 1, released_tiles));
    end
  endtask

  // abort and same-cycle error injection
  task automatic m_inject();
    longint base;
    if (!cur_valid || inject_done) begin
      if (cur_valid && t_later == cyc) begin
        wr_err_valid <= 1'b1;
        wr_err_resp <= `FRS_RESP_DECERR;
        abort_valid <= 1'b1;
        abort_tag <= cur.tag[15:0];
      end
      return;
    end
    if (!(cur.err_kind inside {E_ABORT, E_ABORT_MISS, E_MULTI, E_LATER})) return;
    case (cur.err_phase)
      P_XF: base = t_first_rd;
      P_RC: base = t_rc_start;
      P_UL: base = t_ul_first;
      default: base = t_pop;
    endcase
    if (base < 0 || cyc != base + cur.err_at) return;
    inject_done = 1;
    case (cur.err_kind)
      E_ABORT: begin
        abort_valid <= 1'b1;
        abort_tag   <= cur.tag[15:0];
      end
      E_ABORT_MISS: begin
        abort_valid <= 1'b1;
        abort_tag   <= cur.tag[15:0] ^ 16'h0101;
      end
      E_MULTI: begin
        if (cur.err_mask & M_ABORT) begin
          abort_valid <= 1'b1;
          abort_tag   <= cur.tag[15:0];
        end
        if (cur.err_mask & M_RD) begin
          rd_err_valid <= 1'b1;
          rd_err_resp  <= `FRS_RESP_SLVERR;
        end
        if (cur.err_mask & M_WR) begin
          wr_err_valid <= 1'b1;
          wr_err_resp  <= `FRS_RESP_DECERR;
        end
        if (cur.err_mask & M_RANGE) rd_range_err <= 1'b1;
      end
      default: begin
        rd_err_valid <= 1'b1;
        rd_err_resp  <= `FRS_RESP_SLVERR;
        t_later = cyc + 2;
      end
    endcase
  endtask

  // measurement points for the performance counters
  task automatic m_phase_marks();
    int n;
    if (!cur_valid) return;
    n = n_of(cur.logn);
    if (!cur.coef && t_xf_idle < 0 && xf_b_done == cur.lvl * n / 64 && ul_cmds == cur.lvl && wr_idle) begin
      t_xf_idle = cyc;
    end
    if (t_rc_idle < 0 && rc_done_seen && pk_cmds == 1 && rc_b_done == n * words_of(
            cur.slot, cur.lvl
        ) / 64 && wr_idle) begin
      t_rc_idle = cyc;
    end
  endtask

  // all models, one process so their order inside a cycle is fixed
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      r1v <= 1'b0;
      r2v <= 1'b0;
      rd_cmd_ready <= 1'b0;
      rd_seg_done <= 1'b0;
      rd_err_valid <= 1'b0;
      rd_range_err <= 1'b0;
      rd_idle <= 1'b1;
      wr_cmd_ready <= 1'b0;
      wr_err_valid <= 1'b0;
      wr_idle <= 1'b1;
      sb_busy <= 1'b0;
      xf_busy <= 1'b0;
      ul_busy <= 1'b0;
      ul_count <= '0;
      bf_issued <= 4'd0;
      tb_release <= 1'b0;
      rc_done <= 1'b0;
      gc_rd_en <= 1'b0;
      abort_valid <= 1'b0;
      cq_full <= 1'b0;
    end else begin
      rd_seg_done <= 1'b0;
      rd_err_valid <= 1'b0;
      rd_range_err <= 1'b0;
      wr_err_valid <= 1'b0;
      tb_release <= 1'b0;
      rc_done <= 1'b0;
      abort_valid <= 1'b0;
      gc_rd_en <= 1'b0;

      // constant RAM, FRS_CONST_RD_LAT cycles
      r1v <= jr_en;
      if (jr_en) begin
        check(jr_addr < CA_W'(DEPTH), "constant read past the RAM");
        check(cur_valid && jr_slot == cur.slot[1:0],
              "constant read outside the job or from another slot");
        r1d <= cram[jr_slot][jr_addr];
      end
      r2v <= r1v;
      r2d <= r1d;

      m_perf();
      if (jq_pop) begin
        check(jq.size() > 0, "pop of an empty job queue");
        check(!cur_valid, "pop while a job runs");
        cur = jq.pop_front();
        cur_valid = 1;
        start_job();
        jq_empty <= (jq.size() == 0);
        jq_head  <= (jq.size() > 0) ? pack_desc(jq[0]) : '0;
      end
      m_error_watch();
      m_phase_marks();
      m_overlap();
      m_completion();
      m_rd();
      m_intt();
      m_wr();
      m_garner();
      m_inject();
      cq_full <= cq_force_full;
      if (cyc > watchdog) begin
        $error("watchdog expired at cycle %0d", cyc);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // traffic presets
  task automatic traffic(int kind);
    case (kind)
      0: begin
        rd_cmd_pct = 70;
        ar_pct = 80;
        r_pct = 85;
        rd_lat_min = 10;
        rd_lat_max = 60;
        wr_cmd_pct = 70;
        w_pct = 80;
        b_lat_min = 8;
        b_lat_max = 50;
      end
      1: begin
        rd_cmd_pct = 75;
        ar_pct = 75;
        r_pct = 75;
        rd_lat_min = 200;
        rd_lat_max = 200;
        wr_cmd_pct = 75;
        w_pct = 75;
        b_lat_min = 30;
        b_lat_max = 120;
      end
      default: begin
        rd_cmd_pct = 40;
        ar_pct = 50;
        r_pct = 60;
        rd_lat_min = 5;
        rd_lat_max = 150;
        wr_cmd_pct = 30;
        w_pct = 35;
        b_lat_min = 40;
        b_lat_max = 300;
      end
    endcase
  endtask

  // tests
  task automatic run_ntt(bit coef, int logn_a, int logn_b);
    setup_slot(0, logn_a, L_MAX, 1, 3);
    setup_slot(1, logn_b, L_MAX, 0, 12);
    // load-bound, slow memory, seed-bound and transform-bound passes
    for (int pass = 0; pass < 4; pass++) begin
      traffic(pass == 1 ? 2 : 0);
      sb_len = (pass == 2) ? 900 : 60;
      xf_len = (pass == 2) ? 400 : ((pass == 3) ? 2500 : 300);
      for (int k = 0; k < 3; k++) begin
        int l;
        l = (k == 0) ? 1 : ((k == 1) ? ((L_MAX < 3) ? L_MAX : 3) : ((L_MAX < 6) ? L_MAX : 6));
        submit(100 + pass * 10 + k, 0, logn_a, l, coef);
        submit(200 + pass * 10 + k, 1, logn_b, l, coef);
      end
      wait_all(400000);
    end
  endtask

  task automatic run_bad();
    int ls;
    int lm;
    traffic(0);
    ls = (L_MAX < 3) ? L_MAX : 3;
    lm = ls - 1;
    setup_slot(0, 10, ls, 0, 4);
    setup_slot(1, LOG_N_MAX, 2, 1, 8);
    submit(1, 0, 10, 0, 0);
    submit(2, 0, 10, ls + 1, 0);
    submit(3, 0, 11, lm, 0);
    submit(4, 0, 10, lm, 0, 1, E_NONE, P_XF, 0, 2, 0, 8, 0, 0);
    submit(5, 0, 10, lm, 0, 1, E_NONE, P_XF, 0, 2, 0, 0, 16, 0);
    submit(6, 0, 10, lm, 1, 1, E_NONE, P_XF, 0, 2, 0, 0, 4, 0);
    submit(7, 0, 10, lm, 0, 1, E_NONE, P_XF, 0, 2, 0, 0, 0, 1);
    submit(8, 1, LOG_N_MAX, 2, 0, 0);
    submit(9, 1, LOG_N_MAX, 0, 0, 0);
    submit(10, 1, LOG_N_MAX - 1, 2, 1, 1);
    submit(11, 0, 10, lm, 0);
    submit(12, 0, 10, ls, 1, 0, E_NONE, P_XF, 0, 2, 0, 0, 0, 8);
    submit(13, 0, 10, ls, 1);
    submit(14, 0, LOG_N_MAX + 1, lm, 0);
    submit(15, 0, 10, lm, 1);
    wait_all(200000);
  endtask

  task automatic run_err();
    int l;
    l = (L_MAX < 3) ? L_MAX : 3;
    setup_slot(0, 10, l, 1, 21);
    setup_slot(1, 10, 2, 0, 22);
    for (int pass = 0; pass < 2; pass++) begin
      traffic(pass == 0 ? 0 : 2);
      submit(31, 0, 10, l, 0, 1, E_RD, P_XF, 300, `FRS_RESP_SLVERR);
      submit(32, 0, 10, l, 0, 1, E_RD, P_RC, 40, `FRS_RESP_DECERR);
      submit(33, 0, 10, l, 0, 1, E_RANGE, P_XF, 5);
      submit(34, 0, 10, l, 1, 1, E_RANGE, P_RC, 70);
      submit(35, 0, 10, l, 0, 1, E_WR, P_XF, 3, `FRS_RESP_SLVERR);
      submit(36, 0, 10, l, 0, 1, E_WR, P_RC, 1, `FRS_RESP_DECERR);
      submit(37, 0, 10, l, 0, 1, E_ABORT, P_XF, 500);
      submit(38, 0, 10, l, 0, 1, E_ABORT, P_RC, 30);
      submit(39, 0, 10, l, 0, 1, E_ABORT_MISS, P_XF, 200);
      submit(40, 0, 10, l, 1, 1, E_ABORT_MISS, P_RC, 10);
      submit(41, 0, 10, l, 0, 1, E_MULTI, P_XF, 250, 2, M_ABORT | M_RD | M_WR | M_RANGE);
      submit(42, 0, 10, l, 0, 1, E_MULTI, P_XF, 400, 2, M_RD | M_WR | M_RANGE);
      submit(43, 0, 10, l, 1, 1, E_MULTI, P_RC, 20, 2, M_WR | M_RANGE);
      submit(44, 0, 10, l, 0, 1, E_MULTI, P_RC, 25, 2, M_RANGE);
      submit(45, 0, 10, l, 0, 1, E_LATER, P_XF, 100);
      submit(46, 1, 10, 2, 1, 1, E_ABORT, P_RC, 5);
      submit(47, 0, 10, l, 0, 1, E_RD, P_XF, 0, `FRS_RESP_DECERR);
      submit(49, 0, 10, l, 0, 1, E_ABORT, P_START, 0);
      submit(50, 0, 10, 0, 0, 1, E_ABORT, P_START, 0);
      submit(51, 0, 10, l, 1, 1, E_ABORT, P_START, 1);
      submit(52, 1, 10, 1, 0, 1, E_ABORT, P_UL, 120);
      submit(48, 0, 10, l, 0);
      wait_all(400000);
    end
  endtask

  task automatic run_cqfull();
    longint t0;
    int pops;
    traffic(0);
    setup_slot(2, 10, 2, 1, 77);
    cq_force_full = 1;
    submit(61, 2, 10, 2, 0);
    submit(62, 2, 10, 1, 1);
    while (!(cur_valid && cur.tag == 61 && rc_done_seen && t_rc_idle >= 0)) @(posedge clk);
    t0   = cyc;
    pops = n_done;
    repeat (300) begin
      @(posedge clk);
      check(!cq_push && !jq_pop && run_busy,
            "job left or next job started while the completion queue is full");
    end
    // an abort of the held job comes too late to change its status
    @(negedge clk);
    abort_valid = 1'b1;
    abort_tag   = 16'd61;
    repeat (20) @(posedge clk);
    check(n_done == pops && cur_valid && cur.tag == 61, "held job is still the running one");
    @(negedge clk);
    cq_force_full = 0;
    wait_all(100000);
    check(cyc - t0 > 300, "hold lasted");
  endtask

  task automatic run_util();
    int l;
    int logn;
    real util;
    longint gap;
    longint max_gap;
    traffic(1);
    xf_real = 1;
    sb_len = (1 << ((LOG_N_MAX + 1) / 2)) + (1 << (LOG_N_MAX / 2));
    logn = LOG_N_MAX;
    void'($value$plusargs("UTIL_LOGN=%d", logn));
    l = L_MAX;
    setup_slot(0, logn, l, 1, 1);
    submit(90, 0, logn, l, 0);
    while (!(cur_valid && cur.tag == 90 && t_xf_idle >= 0)) @(posedge clk);
    util = real'(bf_sum) / (real'(NUM_BF) * real'(t_xf_idle - t_first_rd));
    max_gap = 0;
    for (int i = 1; i < l && i < 32; i++) begin
      gap = xf_t0[i] - xf_t1[i-1];
      if (gap > max_gap) max_gap = gap;
    end
    $display("utilization %0.4f over %0d cycles, largest gap between transforms %0d cycles", util,
             t_xf_idle - t_first_rd, max_gap);
    check(util >= 0.85, $sformatf("utilization %0.4f below 0.85", util));
    check(max_gap <= 4, $sformatf("transform engine idle %0d cycles between limbs", max_gap));
    for (int i = 1; i + 1 < l && i < 32; i++) begin
      check(saw_ld[i] && saw_ul[i], $sformatf("load and unload did not overlap transform %0d", i));
    end
    wait_all(2000000);
  endtask

  task automatic run_big();
    traffic(0);
    setup_slot(0, 10, L_MAX, 1, 40);
    setup_slot(1, LOG_N_MAX, 2, 0, 41);
    setup_slot(3, 11, L_MAX / 2 + 1, 1, 42);
    submit(71, 0, 10, L_MAX, 0);
    submit(72, 0, 10, L_MAX, 1);
    submit(73, 0, 10, 2, 0);
    submit(74, 3, 11, L_MAX / 2 + 1, 1);
    submit(75, 1, LOG_N_MAX, 2, 0);
    submit(76, 3, 11, L_MAX / 2, 0, 1, E_ABORT, P_RC, 40);
    submit(77, 0, 10, L_MAX - 1, 0);
    wait_all(2000000);
  endtask

  task automatic run_overlap();
    int tag;
    int l;
    // garner holds every tile far longer than the read command channel needs
    // to take a gather, so a free half left unused for 200 cycles is a fault
    overlap_on = 1;
    gather_slack = 200;
    garner_len = 1500;
    setup_slot(0, 10, L_MAX, 1, 30);
    setup_slot(1, (LOG_N_MAX < 12) ? LOG_N_MAX : 12, L_MAX, 0, 31);
    tag = 300;

    // every level on the usual traffic
    traffic(0);
    for (int coef = 0; coef < 2; coef++) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int k = 0; k < 3; k++) begin
          l = (k == 0) ? 1 : ((k == 1) ? ((L_MAX < 3) ? L_MAX : 3) : L_MAX);
          submit(tag, slot, s_logn[slot], l, coef[0]);
          tag++;
        end
      end
    end
    wait_all(1000000);

    // slow read commands
    traffic(2);
    for (int coef = 0; coef < 2; coef++) begin
      for (int slot = 0; slot < 2; slot++) begin
        submit(tag, slot, s_logn[slot], L_MAX, coef[0]);
        tag++;
      end
    end
    wait_all(1000000);
  endtask

  task automatic run_tiny();
    traffic(2);
    setup_slot(0, 10, L_MAX, 1, 50);
    setup_slot(1, LOG_N_MAX, 1, 0, 51);
    submit(81, 0, 10, 1, 0);
    submit(82, 0, 10, L_MAX, 0);
    submit(83, 1, LOG_N_MAX, 1, 1);
    submit(84, 0, 10, L_MAX, 0, 1, E_WR, P_XF, 2, `FRS_RESP_SLVERR);
    submit(85, 0, 10, L_MAX, 1);
    submit(86, 0, 10, L_MAX + 1, 0);
    wait_all(400000);
  endtask

  initial begin
    n_checks = 0;
    n_errors = 0;
    cyc = 0;
    watchdog = 3000000;
    n_pushed = 0;
    n_done = 0;
    cur_valid = 0;
    perf_due = 0;
    cq_force_full = 0;
    sb_run = 0;
    xf_run = 0;
    ul_run = 0;
    ul_fifo = 0;
    pk_avail = 0;
    g_active = 0;
    g_proc = 0;
    rq_a = 0;
    last_r_due = 0;
    last_b_due = 0;
    xf_real = 0;
    xf_len = 300;
    sb_len = 60;
    garner_len = 40;
    overlap_on = 0;
    jq_empty = 1'b1;
    jq_head = '0;
    abort_tag = '0;
    rd_err_resp = '0;
    wr_err_resp = '0;
    rd_seg_dest = 1'b0;
    rd_seg_half = 1'b0;
    rd_seg_row = '0;
    tb_release_half = 1'b0;
    gc_rd_addr = '0;
    slot_logn = '0;
    slot_lvl = '0;
    slot_signed = '0;
    traffic(0);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ntt";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    for (int h = 0; h < 2; h++) begin
      h_state[h] = H_IDLE;
      seed_limb[h] = -1;
      ld_limb[h] = -1;
      tile_owner[h] = -1;
      g_rows[h] = 0;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "ntt": run_ntt(0, 10, (LOG_N_MAX < 12) ? LOG_N_MAX : 12);
      "coef": run_ntt(1, 10, (LOG_N_MAX < 12) ? LOG_N_MAX : 12);
      "bad": run_bad();
      "err": run_err();
      "cqfull": run_cqfull();
      "util": run_util();
      "big": run_big();
      "tiny": run_tiny();
      "overlap": run_overlap();
      default: check(0, {"unknown test ", test_name});
    endcase

    check(!run_busy && !dma_stop, "sequencer not idle at the end");
    check(dut.u_frs_seq_chk.failures == 0, $sformatf(
          "%0d assertion failures", dut.u_frs_seq_chk.failures));
    $display("%0d checks, %0d errors, %0d jobs, %0d cycles", n_checks, n_errors, n_done, cyc);
    if (n_errors == 0 && n_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", n_errors, n_checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
