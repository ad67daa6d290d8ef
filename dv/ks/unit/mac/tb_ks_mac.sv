`include "frs_ks_defs.vh"

module tb_ks_mac;

  parameter LOG_N_MAX = 12;

  localparam RES_W = `FRS_KS_RES_W;
  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam DW = `FRS_KS_AXI_DW;
  localparam MC_W = `FRS_KS_MC_W;
  localparam RC_W = `FRS_KS_RC_W;
  localparam WC_W = `FRS_KS_WC_W;
  localparam LR_W = `FRS_KS_LR_W;
  localparam CLIENTS = 3;
  localparam longint WATCHDOG = 1000000;
  localparam int QUIET_MIN = 500;
  localparam longint unsigned IN_BASE = 64'h10_0000_0000;
  localparam longint unsigned KEY_BASE = 64'h40_0000_0000;
  localparam longint unsigned OUT_BASE = 64'hC0_0000_0000;

  import "DPI-C" function longint unsigned mac_ref_qinv(input longint unsigned q);
  import "DPI-C" function longint unsigned mac_ref_mulr(
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned q
  );
  import "DPI-C" function longint unsigned mac_ref_combine(
    input longint unsigned acc,
    input longint unsigned z,
    input longint unsigned pinv,
    input longint unsigned q
  );
  import "DPI-C" function longint unsigned mac_ref_c1(
    input longint unsigned pinv,
    input longint unsigned q
  );
  import "DPI-C" function longint unsigned mac_ref_c2(
    input longint unsigned pinv,
    input longint unsigned q
  );
  import "DPI-C" function longint unsigned mac_ref_modulus(
    input int kind,
    input int unsigned seed
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_start = 1'b0;
  logic stop = 1'b0;
  logic [`FRS_KS_LOGN_W-1:0] job_log_n = 5'd10;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic [MC_W-1:0] cmd = '0;
  logic [`FRS_KS_LID_W-1:0] lt_lid;
  logic [LR_W-1:0] lt_table[32];
  wire [LR_W-1:0] lt_rec = lt_table[lt_lid];

  wire [CLIENTS-1:0] rd_valid;
  logic [CLIENTS-1:0] rd_ready = '0;
  wire [RC_W-1:0] rd_cmd[CLIENTS];
  logic [CLIENTS-1:0] rdata_valid = '0;
  wire [CLIENTS-1:0] rdata_ready;
  logic [DW-1:0] rdata[CLIENTS];

  logic out_wr_valid;
  logic out_wr_ready = 1'b0;
  logic [WC_W-1:0] out_wr_cmd;
  logic out_wdata_valid;
  logic out_wdata_ready = 1'b0;
  logic [DW-1:0] out_wdata;
  logic ul_valid = 1'b0;
  logic ul_ready;
  logic [QUAD_W-1:0] ul_data = '0;
  logic acc_valid;
  logic acc_ready = 1'b0;
  logic [QUAD_W-1:0] acc_data;
  logic mac_idle;

  frs_ks_mac #(
      .LOG_N_MAX(LOG_N_MAX)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .stop              (stop),
      .job_log_n         (job_log_n),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd               (cmd),
      .lt_lid            (lt_lid),
      .lt_rec            (lt_rec),
      .key0_rd_valid     (rd_valid[0]),
      .key0_rd_ready     (rd_ready[0]),
      .key0_rd_cmd       (rd_cmd[0]),
      .key0_rdata_valid  (rdata_valid[0]),
      .key0_rdata_ready  (rdata_ready[0]),
      .key0_rdata        (rdata[0]),
      .key1_rd_valid     (rd_valid[1]),
      .key1_rd_ready     (rd_ready[1]),
      .key1_rd_cmd       (rd_cmd[1]),
      .key1_rdata_valid  (rdata_valid[1]),
      .key1_rdata_ready  (rdata_ready[1]),
      .key1_rdata        (rdata[1]),
      .direct_rd_valid   (rd_valid[2]),
      .direct_rd_ready   (rd_ready[2]),
      .direct_rd_cmd     (rd_cmd[2]),
      .direct_rdata_valid(rdata_valid[2]),
      .direct_rdata_ready(rdata_ready[2]),
      .direct_rdata      (rdata[2]),
      .out_wr_valid      (out_wr_valid),
      .out_wr_ready      (out_wr_ready),
      .out_wr_cmd        (out_wr_cmd),
      .out_wdata_valid   (out_wdata_valid),
      .out_wdata_ready   (out_wdata_ready),
      .out_wdata         (out_wdata),
      .ul_valid          (ul_valid),
      .ul_ready          (ul_ready),
      .ul_data           (ul_data),
      .acc_valid         (acc_valid),
      .acc_ready         (acc_ready),
      .acc_data          (acc_data),
      .mac_idle          (mac_idle)
  );

  int errors = 0;
  int words_checked = 0;
  int beats_checked = 0;
  int cmds_checked = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%0d: %s", cycle, text);
  endtask

  // stall settings, in percent of cycles
  int cmd_pct = 90;
  int ul_pct = 75;
  int rd_ready_pct = 75;
  int rdata_pct = 75;
  int wr_pct = 75;
  int wdata_pct = 75;
  int acc_pct = 75;
  int acc_long_permille = 5;
  int rd_lat_min = 20;
  int rd_lat_max = 200;
  int edge_pct = 12;
  int garble_pct = 25;
  int bad_key_pct = 0;
  bit check_data = 1'b1;
  bit drop = 1'b0;

  // expected traffic of the running job
  logic [MC_W-1:0] cmd_q[$];
  logic [QUAD_W-1:0] ul_q[$];
  int ul_mark_q[$];
  logic [QUAD_W-1:0] acc_exp_q[$];
  int acc_mark_q[$];
  logic [RC_W-1:0] rd_exp_q[CLIENTS][$];
  int rd_mark_q[CLIENTS][$];
  logic [DW-1:0] beat_q[CLIENTS][$];
  longint beat_time_q[CLIENTS][$];
  int beat_mark_q[CLIENTS][$];
  logic [WC_W-1:0] wr_exp_q[$];
  logic [DW-1:0] wdata_exp_q[$];
  longint unsigned mem[longint unsigned];

  // hand-over times: first quad of each target taken, last quad of part 0 loaded
  longint first_take[int];
  longint part0_loaded[int];
  int prev_target[int];
  int handover_waits = 0;
  int wr_cmds_taken = 0;
  int beats_taken = 0;
  int acc_taken = 0;
  longint first_fire = -1;
  longint last_beat = -1;

  // targets of the job
  typedef struct {
    int lid;
    bit kind;
    longint unsigned q;
    longint unsigned pinv;
  } target_t;

  target_t targets[$];

  // commands in execution order, for the firing rules
  typedef struct {
    bit comb;
    bit first;
    bit direct;
  } exec_t;

  exec_t exec_q[$];
  int exec_fires = 0;
  longint exec_since = 0;
  longint comb_fired = -100;
  int fire_checks = 0;
  int after_comb_checks = 0;
  longint unsigned acc_ref[2][int][];
  int log_n = 10;
  int quads = 256;
  longint unsigned next_key = KEY_BASE;
  longint unsigned next_in = IN_BASE;
  longint unsigned next_out = OUT_BASE;
  int limb_count = 0;

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint unsigned rand_res(input longint unsigned q);
    int pick = $urandom_range(99);
    if (pick < edge_pct / 2) return q - 1;
    if (pick < edge_pct) return 0;
    return rand64() % q;
  endfunction

  function automatic longint unsigned r_mod(input longint unsigned q);
    return mac_ref_c2(1, q);
  endfunction

  // bits 63:36 are not part of the residue and may hold anything here
  function automatic longint unsigned garble(input longint unsigned value);
    if ($urandom_range(99) < garble_pct) return value | (rand64() << RES_W);
    return value;
  endfunction

  function automatic int make_target(input bit kind, input int lid);
    target_t t;
    longint unsigned c1;
    longint unsigned c2;
    logic [LR_W-1:0] rec;
    t.lid = lid;
    t.kind = kind;
    t.q = mac_ref_modulus($urandom_range(3), $urandom);
    t.pinv = rand64() % t.q;
    c1 = mac_ref_c1(t.pinv, t.q);
    c2 = mac_ref_c2(t.pinv, t.q);
    rec = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    rec[`FRS_KS_LR_Q] = t.q[RES_W-1:0];
    rec[`FRS_KS_LR_QINV] = mac_ref_qinv(t.q);
    if (kind == `FRS_KS_KIND_Q) begin
      rec[`FRS_KS_LR_C1] = c1[RES_W-1:0];
      rec[`FRS_KS_LR_C2] = c2[RES_W-1:0];
    end
    lt_table[lid] = rec;
    targets.push_back(t);
    acc_ref[0][targets.size()-1] = new[1 << log_n];
    acc_ref[1][targets.size()-1] = new[1 << log_n];
    return targets.size() - 1;
  endfunction

  function automatic logic [MC_W-1:0] make_cmd(
      input bit op, input bit src, input bit first, input bit last, input bit kind, input bit part,
      input int lid, input int step, input longint unsigned key0_addr,
      input longint unsigned key1_addr, input int key0_limb, input int key1_limb,
      input longint unsigned addr, input int limb);
    logic [MC_W-1:0] c = '0;
    c[`FRS_KS_MC_OP] = op;
    c[`FRS_KS_MC_SRC] = src;
    c[`FRS_KS_MC_FIRST] = first;
    c[`FRS_KS_MC_LAST] = last;
    c[`FRS_KS_MC_KIND] = kind;
    c[`FRS_KS_MC_PART] = part;
    c[`FRS_KS_MC_LID] = lid[`FRS_KS_LID_W-1:0];
    c[`FRS_KS_MC_STEP] = step[`FRS_KS_STEP_W-1:0];
    c[`FRS_KS_MC_KEY0_ADDR] = key0_addr[`FRS_KS_AXI_AW-1:0];
    c[`FRS_KS_MC_KEY1_ADDR] = key1_addr[`FRS_KS_AXI_AW-1:0];
    c[`FRS_KS_MC_KEY0_LIMB] = key0_limb[`FRS_KS_LIMB_W-1:0];
    c[`FRS_KS_MC_KEY1_LIMB] = key1_limb[`FRS_KS_LIMB_W-1:0];
    c[`FRS_KS_MC_ADDR] = addr[`FRS_KS_AXI_AW-1:0];
    c[`FRS_KS_MC_LIMB] = limb[`FRS_KS_LIMB_W-1:0];
    return c;
  endfunction

  function automatic logic [RC_W-1:0] read_cmd(input longint unsigned addr,
                                               input longint unsigned q, input logic [2:0] area,
                                               input int limb, input int step);
    logic [RC_W-1:0] c = '0;
    c[`FRS_KS_RC_ADDR] = addr[`FRS_KS_AXI_AW-1:0];
    c[`FRS_KS_RC_BEATS] = quads[`FRS_KS_BEATS_W-1:0];
    c[`FRS_KS_RC_Q] = q[RES_W-1:0];
    c[`FRS_KS_RC_AREA] = area;
    c[`FRS_KS_RC_LIMB] = limb[`FRS_KS_LIMB_W-1:0];
    c[`FRS_KS_RC_STEP] = step[`FRS_KS_STEP_W-1:0];
    return c;
  endfunction

  function automatic logic [QUAD_W-1:0] quad_of(input longint unsigned values[], input int w);
    logic [QUAD_W-1:0] quad;
    for (int m = 0; m < 4; m++) quad[RES_W*m+:RES_W] = values[4*w+m][RES_W-1:0];
    return quad;
  endfunction

  // one raised limb of target t: products into its pair, from the transform
  // unit or straight from memory
  function automatic void add_raised(input int t, input bit first, input bit last,
                                     input bit direct);
    int n = 1 << log_n;
    longint unsigned q = targets[t].q;
    longint unsigned x[] = new[n];
    longint unsigned key0_addr = next_key;
    longint unsigned key1_addr = next_key + 8 * n;
    longint unsigned in_addr = next_in;
    int key0_limb = limb_count;
    int key1_limb = limb_count + 1;
    int in_limb = $urandom_range(23);
    int step = (targets[t].kind == `FRS_KS_KIND_P) ? `FRS_KS_STEP_PTGT : `FRS_KS_STEP_QTGT;
    next_key += 16 * n;
    limb_count += 2;
    if (direct) next_in += 8 * n;

    for (int i = 0; i < n; i++) begin
      longint unsigned k0 = rand_res(q);
      longint unsigned k1 = rand_res(q);
      longint unsigned p0;
      longint unsigned p1;
      x[i] = rand_res(q);

      // with a key of R mod q the product is x itself, so x can place the
      // sum at q - 1, q or q + 1
      if (!first && $urandom_range(99) < edge_pct / 2) begin
        bit part = $urandom_range(1);
        longint unsigned near = (q - acc_ref[part][t][i] + q + $urandom_range(2) - 1) % q;
        x[i] = near;
        if (part) k1 = r_mod(q);
        else k0 = r_mod(q);
      end
      // a key word out of range, as a job that the read engine stops may
      // deliver before its stop; the data of such a job go unchecked
      if ($urandom_range(99) < bad_key_pct) k0 = q + rand64() % ((64'd1 << RES_W) - q);
      mem[key0_addr+8*i] = garble(k0);
      mem[key1_addr+8*i] = garble(k1);
      if (direct) mem[in_addr+8*i] = garble(x[i]);
      p0 = mac_ref_mulr(x[i], k0, q);
      p1 = mac_ref_mulr(x[i], k1, q);
      acc_ref[0][t][i] = first ? p0 : (acc_ref[0][t][i] + p0) % q;
      acc_ref[1][t][i] = first ? p1 : (acc_ref[1][t][i] + p1) % q;
    end

    if (!direct) begin
      for (int w = 0; w < quads; w++) begin
        ul_q.push_back(quad_of(x, w));
        ul_mark_q.push_back((first && w == 0) ? t : -1);
      end
    end

    exec_q.push_back('{comb: 1'b0, first: first, direct: direct});
    cmd_q.push_back(make_cmd(
                    `FRS_KS_MOP_RAISED,
                    direct,
                    first,
                    last,
                    targets[t].kind,
                    1'b0,
                    targets[t].lid,
                    step,
                    key0_addr,
                    key1_addr,
                    key0_limb,
                    key1_limb,
                    direct ? in_addr : rand64(),
                    in_limb
                    ));
    rd_exp_q[0].push_back(read_cmd(key0_addr, q, `FRS_KS_AREA_KEY, key0_limb, step));
    rd_mark_q[0].push_back(-1);
    rd_exp_q[1].push_back(read_cmd(key1_addr, q, `FRS_KS_AREA_KEY, key1_limb, step));
    rd_mark_q[1].push_back(-1);
    if (direct) begin
      rd_exp_q[2].push_back(read_cmd(in_addr, q, `FRS_KS_AREA_INPUT, in_limb, step));
      rd_mark_q[2].push_back(first ? t : -1);
    end

    // a P pair is loaded part 0 then part 1 once complete
    if (last && targets[t].kind == `FRS_KS_KIND_P) begin
      for (int w = 0; w < quads; w++) begin
        acc_exp_q.push_back(quad_of(acc_ref[0][t], w));
        acc_mark_q.push_back((w == quads - 1) ? t : -1);
      end
      for (int w = 0; w < quads; w++) begin
        acc_exp_q.push_back(quad_of(acc_ref[1][t], w));
        acc_mark_q.push_back(-1);
      end
    end
  endfunction

  // COMBINE part of a Q target: NTT(z) in, (acc R - z) P^-1 out
  function automatic void add_combine(input int t, input bit part);
    int n = 1 << log_n;
    longint unsigned q = targets[t].q;
    longint unsigned z[] = new[n];
    longint unsigned out_addr = next_out;
    logic [WC_W-1:0] wc = '0;
    next_out += 8 * n;

    // z at acc R + {-1, 0, 1} puts the difference of the products at the
    // borrow edge
    for (int i = 0; i < n; i++) begin
      if ($urandom_range(99) < edge_pct / 2) begin
        z[i] = (mac_ref_c2(acc_ref[part][t][i], q) + q + $urandom_range(2) - 1) % q;
      end else begin
        z[i] = rand_res(q);
      end
    end
    for (int w = 0; w < quads; w++) begin
      logic [DW-1:0] beat = '0;
      ul_q.push_back(quad_of(z, w));
      ul_mark_q.push_back(-1);
      for (int m = 0; m < 4; m++) begin
        beat[64*m+:64] = mac_ref_combine(acc_ref[part][t][4*w+m], z[4*w+m], targets[t].pinv, q);
      end
      wdata_exp_q.push_back(beat);
    end

    exec_q.push_back('{comb: 1'b1, first: 1'b0, direct: 1'b0});
    cmd_q.push_back(make_cmd(
                    `FRS_KS_MOP_COMBINE,
                    1'b0,
                    1'b0,
                    1'b0,
                    `FRS_KS_KIND_Q,
                    part,
                    targets[t].lid,
                    `FRS_KS_STEP_QTGT,
                    rand64(),
                    rand64(),
                    $urandom_range(
                        2047
                    ),
                    $urandom_range(
                        2047
                    ),
                    out_addr,
                    $urandom_range(
                        2047)
                    ));
    wc[`FRS_KS_WC_ADDR]  = out_addr[`FRS_KS_AXI_AW-1:0];
    wc[`FRS_KS_WC_BEATS] = quads[`FRS_KS_BEATS_W-1:0];
    wc[`FRS_KS_WC_AREA]  = `FRS_KS_AREA_OUTPUT;
    wc[`FRS_KS_WC_STEP]  = `FRS_KS_STEP_QTGT;
    wr_exp_q.push_back(wc);
  endfunction

  // the accumulator stream of steps 2 and 4 for k_count P targets and
  // l_count Q targets with dnum contributions each
  task automatic build_job(input int job_log, input int k_count, input int l_count, input int dnum);
    int p_first;
    int q_first;
    log_n = job_log;
    quads = 1 << (job_log - 2);
    targets.delete();
    acc_ref[0].delete();
    acc_ref[1].delete();
    first_take.delete();
    part0_loaded.delete();
    prev_target.delete();
    wr_cmds_taken = 0;
    beats_taken = 0;
    acc_taken = 0;
    first_fire = -1;
    last_beat = -1;

    @(negedge clk);
    job_log_n = job_log[`FRS_KS_LOGN_W-1:0];
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    p_first   = targets.size();
    for (int k = 0; k < k_count; k++) void'(make_target(`FRS_KS_KIND_P, 24 + k));
    q_first = targets.size();
    for (int i = 0; i < l_count; i++) void'(make_target(`FRS_KS_KIND_Q, i));
    for (int t = 1; t < targets.size(); t++) prev_target[t] = t - 1;

    for (int k = 0; k < k_count; k++) begin
      for (int j = 0; j < dnum; j++) add_raised(p_first + k, j == 0, j == dnum - 1, 1'b0);
    end
    for (int i = 0; i < l_count; i++) begin
      int t = q_first + i;
      if (i == 0) add_raised(t, 1'b1, dnum == 1, 1'b1);
      for (int j = 1; j < dnum; j++) add_raised(t, 1'b0, j == dnum - 1, 1'b0);
      add_combine(t, 1'b0);
      if (i < l_count - 1) add_raised(t + 1, 1'b1, dnum == 1, 1'b1);
      add_combine(t, 1'b1);
    end
    $display("%0d: job logN %0d, %0d P and %0d Q targets, dnum %0d, %0d commands", cycle, job_log,
             k_count, l_count, dnum, cmd_q.size());
  endtask

  function automatic bit traffic_left();
    int left = cmd_q.size() + ul_q.size() + acc_exp_q.size() + wr_exp_q.size() + wdata_exp_q.size();
    for (int c = 0; c < CLIENTS; c++) left += rd_exp_q[c].size() + beat_q[c].size();
    return left != 0;
  endfunction

  task automatic flush();
    cmd_q.delete();
    exec_q.delete();
    exec_fires = 0;
    exec_since = cycle;
    comb_fired = -100;
    ul_q.delete();
    ul_mark_q.delete();
    acc_exp_q.delete();
    acc_mark_q.delete();
    wr_exp_q.delete();
    wdata_exp_q.delete();
    for (int c = 0; c < CLIENTS; c++) begin
      rd_exp_q[c].delete();
      rd_mark_q[c].delete();
      beat_q[c].delete();
      beat_time_q[c].delete();
      beat_mark_q[c].delete();
    end
    mem.delete();
  endtask

  // last cycle with a transfer at any port
  longint last_move = 0;
  longint longest_quiet = 0;
  int quiet_cycles = -1;

  always @(posedge clk) begin
    if ((cmd_valid && cmd_ready) || (ul_valid && ul_ready) || (acc_valid && acc_ready)
        || (out_wr_valid && out_wr_ready) || (out_wdata_valid && out_wdata_ready)
        || |(rd_valid & rd_ready) || |(rdata_valid & rdata_ready))
      last_move <= cycle;
  end

  // drives until the expected traffic is gone, then checks the hand-over
  // order and that the unit stays idle
  task automatic finish_job(input string name, input longint limit);
    longint start = cycle;
    longint quiet = 0;
    int bound = (quiet_cycles >= 0) ? quiet_cycles : 2 * rd_lat_max + QUIET_MIN;
    while (traffic_left() || !mac_idle) begin
      @(negedge clk);
      quiet = cycle - ((last_move > start) ? last_move : start);
      if (quiet > longest_quiet) longest_quiet = quiet;
      if (bound != 0 && quiet > bound) begin
        fail($sformatf("%s: nothing moved at the ports for %0d cycles", name, bound));
        $display("TEST FAILED");
        $finish;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: not finished after %0d cycles, cmd %0d ul %0d acc %0d wr %0d beats %0d",
             name,
             limit,
             cmd_q.size(),
             ul_q.size(),
             acc_exp_q.size(),
             wr_exp_q.size(),
             wdata_exp_q.size()
             ));
        for (int c = 0; c < CLIENTS; c++)
        fail($sformatf(
             "%s: client %0d, %0d commands and %0d beats left",
             name,
             c,
             rd_exp_q[c].size(),
             beat_q[c].size()
             ));
        break;
      end
    end
    repeat (20) begin
      @(negedge clk);
      if (!mac_idle) fail($sformatf("%s: idle fell with nothing to do", name));
    end

    // a target's first product needs part 0 of the previous P pair loaded,
    // because three accumulators cannot hold two pairs and a spare
    foreach (prev_target[t]) begin
      int p = prev_target[t];
      if (targets[p].kind == `FRS_KS_KIND_P) begin
        if (!first_take.exists(t) || !part0_loaded.exists(p)) begin
          fail($sformatf("%s: hand-over of target %0d not seen", name, t));
        end else if (first_take[t] <= part0_loaded[p]) begin
          fail($sformatf(
               "%s: target %0d started at %0d before part 0 of target %0d was loaded at %0d",
               name,
               t,
               first_take[t],
               p,
               part0_loaded[p]
               ));
        end
      end
    end
    flush();
  endtask

  // command driver
  bit cmd_taken = 1'b0;

  always @(negedge clk) begin
    if (drop) begin
      cmd_valid = 1'b0;
    end else if (!cmd_valid || cmd_taken) begin
      cmd_taken = 1'b0;
      cmd_valid = (cmd_q.size() > 0) && ($urandom_range(99) < cmd_pct);
      if (cmd_valid) cmd = cmd_q[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      if (cmd_q.size() > 0) void'(cmd_q.pop_front());
      cmd_taken = 1'b1;
    end
  end

  // transform unit: raised and NTT(z) quads
  bit ul_taken = 1'b0;

  always @(negedge clk) begin
    if (drop) begin
      ul_valid = 1'b0;
    end else if (!ul_valid || ul_taken) begin
      ul_taken = 1'b0;
      ul_valid = (ul_q.size() > 0) && ($urandom_range(99) < ul_pct);
      if (ul_valid) ul_data = ul_q[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !stop && ul_valid && !ul_ready && ul_mark_q.size() > 0 && ul_mark_q[0] >= 0) begin
      handover_waits++;
    end
    if (rst_n && ul_valid && ul_ready) begin
      if (!stop && ul_q.size() > 0) begin
        automatic int mark = ul_mark_q.pop_front();
        void'(ul_q.pop_front());
        if (mark >= 0) first_take[mark] = cycle;
        if (first_fire < 0) first_fire = cycle;
      end
      ul_taken = 1'b1;
    end
  end

  // transform unit: accumulator loads
  int acc_stall = 0;

  always @(negedge clk) begin
    if (acc_stall > 0) begin
      acc_stall--;
      acc_ready = 1'b0;
    end else begin
      acc_ready = !drop && ($urandom_range(99) < acc_pct);
      if ($urandom_range(999) < acc_long_permille) acc_stall = $urandom_range(300, 20);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !stop && acc_valid && acc_ready) begin
      if (acc_exp_q.size() == 0) begin
        fail($sformatf("accumulator quad %0h not expected", acc_data));
      end else begin
        automatic logic [QUAD_W-1:0] want = acc_exp_q.pop_front();
        automatic int mark = acc_mark_q.pop_front();
        acc_taken++;
        if (check_data && acc_data !== want)
          fail($sformatf("accumulator quad %0h, expected %0h", acc_data, want));
        if (mark >= 0) part0_loaded[mark] = cycle;
        if (check_data) words_checked += 4;
      end
    end
  end

  // firing rules: a raised quad is taken in every cycle in which its source,
  // key0 and key1 beats are valid, except in the two cycles after a combine
  // quad is taken; a FIRST raised limb is left out because it also waits for
  // two free accumulators
  always @(posedge clk) begin
    if (rst_n && !stop && exec_q.size() > 0) begin
      automatic exec_t head = exec_q[0];
      automatic bit raised_take = rdata_valid[0] && rdata_ready[0];
      automatic bit comb_take = ul_valid && ul_ready && !rdata_ready[0];
      automatic bit src_valid = head.direct ? rdata_valid[2] : ul_valid;
      if (comb_take && !head.comb) fail("NTT(z) quad taken while a raised limb runs");
      if (raised_take && head.comb) fail("raised quad taken while a combine runs");
      if (raised_take && cycle - comb_fired <= 2)
        fail($sformatf("raised quad taken %0d cycles after a combine quad", cycle - comb_fired));
      if (!head.comb && !head.first && cycle > exec_since && cycle - comb_fired > 2 && src_valid
          && rdata_valid[0] && rdata_valid[1]) begin
        if (!raised_take) fail("raised quad not taken with its source and keys valid");
        fire_checks++;
        if (cycle - comb_fired == 3) after_comb_checks++;
      end
      if (comb_take) comb_fired = cycle;
      if (raised_take || comb_take) begin
        exec_fires++;
        if (exec_fires == quads) begin
          void'(exec_q.pop_front());
          exec_fires = 0;
          exec_since = cycle;
        end
      end
    end
  end

  // read engine: commands checked in order, beats after a random latency
  longint last_time[CLIENTS];
  bit rdata_taken[CLIENTS];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always @(negedge clk) begin
      rd_ready[c] = !drop && ($urandom_range(99) < rd_ready_pct);
      if (drop) begin
        rdata_valid[c] = 1'b0;
      end else if (!rdata_valid[c] || rdata_taken[c]) begin
        rdata_taken[c] = 1'b0;
        rdata_valid[c] = (beat_q[c].size() > 0) && (beat_time_q[c][0] <= cycle) &&
            ($urandom_range(99) < rdata_pct);
        if (rdata_valid[c]) rdata[c] = beat_q[c][0];
      end
    end

    always @(posedge clk) begin
      if (rst_n && !stop && rd_valid[c] && rd_ready[c]) begin
        automatic logic [RC_W-1:0] got = rd_cmd[c];
        automatic longint unsigned addr = got[`FRS_KS_RC_ADDR];
        automatic int beats = got[`FRS_KS_RC_BEATS];
        automatic int mark = -1;
        longint start;
        if (rd_exp_q[c].size() == 0) begin
          fail($sformatf("client %0d: read command %0h not expected", c, got));
        end else begin
          automatic logic [RC_W-1:0] want = rd_exp_q[c].pop_front();
          mark = rd_mark_q[c].pop_front();
          if (got !== want)
            fail($sformatf("client %0d: read command %0h, expected %0h", c, got, want));
          cmds_checked++;
        end
        start = cycle + $urandom_range(rd_lat_max, rd_lat_min);
        if (start <= last_time[c]) start = last_time[c] + 1;
        for (int b = 0; b < beats; b++) begin
          logic [DW-1:0] beat;
          for (int m = 0; m < 4; m++) begin
            automatic longint unsigned word_addr = addr + 32 * b + 8 * m;
            if (!mem.exists(word_addr)) begin
              fail($sformatf("client %0d: read of unwritten address %0h", c, word_addr));
              beat[64*m+:64] = '0;
            end else begin
              beat[64*m+:64] = mem[word_addr];
            end
          end
          beat_q[c].push_back(beat);
          beat_time_q[c].push_back(start + b);
          beat_mark_q[c].push_back((b == 0) ? mark : -1);
        end
        last_time[c] = start + beats - 1;
      end
      if (rst_n && rdata_valid[c] && rdata_ready[c]) begin
        if (!stop && beat_q[c].size() > 0) begin
          automatic int mark = beat_mark_q[c].pop_front();
          void'(beat_q[c].pop_front());
          void'(beat_time_q[c].pop_front());
          if (mark >= 0) first_take[mark] = cycle;
          if (first_fire < 0) first_fire = cycle;
        end
        rdata_taken[c] = 1'b1;
      end
    end
  end

  // write engine: commands and beats checked in order
  always @(negedge clk) begin
    out_wr_ready    = !drop && ($urandom_range(99) < wr_pct);
    out_wdata_ready = !drop && ($urandom_range(99) < wdata_pct);
  end

  always @(posedge clk) begin
    if (rst_n && !stop && out_wr_valid && out_wr_ready) begin
      if (wr_exp_q.size() == 0) begin
        fail($sformatf("write command %0h not expected", out_wr_cmd));
      end else begin
        automatic logic [WC_W-1:0] want = wr_exp_q.pop_front();
        if (out_wr_cmd !== want)
          fail($sformatf("write command %0h, expected %0h", out_wr_cmd, want));
        cmds_checked++;
      end
      wr_cmds_taken++;
    end
    if (rst_n && !stop && out_wdata_valid && out_wdata_ready) begin
      if (wdata_exp_q.size() == 0) begin
        fail($sformatf("output beat %0h not expected", out_wdata));
      end else begin
        automatic logic [DW-1:0] want = wdata_exp_q.pop_front();
        if (check_data && out_wdata !== want)
          fail($sformatf("output beat %0h, expected %0h", out_wdata, want));
        if (check_data) beats_checked++;
        if (check_data) words_checked += 4;
      end
      beats_taken++;
      last_beat = cycle;
      if (beats_taken > wr_cmds_taken * quads) fail("output beat ahead of its write command");
    end
  end

  // bus quiet during stop, after its first cycle
  logic stop_seen = 1'b0;

  always @(posedge clk) begin
    stop_seen <= stop;
    if (stop && stop_seen && (|rd_valid || out_wr_valid || out_wdata_valid || acc_valid)) begin
      fail("request offered during stop");
    end
  end

  task automatic set_stalls(input int pct);
    cmd_pct      = 100 - pct / 2;
    ul_pct       = 100 - pct;
    rd_ready_pct = 100 - pct;
    rdata_pct    = 100 - pct;
    wr_pct       = 100 - pct;
    wdata_pct    = 100 - pct;
    acc_pct      = 100 - pct;
  endtask

  function automatic longint job_limit(input int k_count, input int l_count, input int dnum);
    return longint'((k_count + l_count) * (dnum + 2)) * quads * 12 + 20000;
  endfunction

  task automatic run_job(input string name, input int job_log, input int k_count, input int l_count,
                         input int dnum);
    build_job(job_log, k_count, l_count, dnum);
    finish_job(name, job_limit(k_count, l_count, dnum));
  endtask

  function automatic int small_log();
    return (LOG_N_MAX < 12) ? $urandom_range(LOG_N_MAX, `FRS_KS_LOGN_MIN) :
        $urandom_range(12, `FRS_KS_LOGN_MIN);
  endfunction

  // stop at a random point of a job, then a checked job
  // stop points: anywhere, during part 1 of a load, inside a combine, or
  // while a first raised limb waits for two free accumulators
  localparam STOP_ANY = 0;
  localparam STOP_LOAD = 1;
  localparam STOP_COMBINE = 2;
  localparam STOP_WAIT = 3;

  function automatic bit stop_point(input int kind);
    case (kind)
      STOP_LOAD: return (acc_taken % (2 * quads)) > quads;
      STOP_COMBINE: return (beats_taken % quads) != 0;
      STOP_WAIT: return ul_valid && !ul_ready && ul_mark_q.size() > 0 && ul_mark_q[0] >= 0;
      default: return 1'b1;
    endcase
  endfunction

  task automatic stop_run(input int job_log, input int k_count, input int l_count, input int dnum,
                          input int kind, input longint at);
    build_job(job_log, k_count, l_count, dnum);
    bad_key_pct = 0;
    repeat (at) @(negedge clk);
    while (!stop_point(kind) && traffic_left()) @(negedge clk);
    $display("%0d: stop at point %0d", cycle, kind);
    stop = 1'b1;
    @(negedge clk);
    drop = 1'b1;
    flush();
    repeat (2) @(negedge clk);
    if (!mac_idle) fail("unit not idle two cycles after stop");
    repeat ($urandom_range(
        40, 3
    )) begin
      @(negedge clk);
      if (!mac_idle) fail("idle fell during stop");
    end
    stop = 1'b0;
    drop = 1'b0;
    check_data = 1'b1;
    for (int c = 0; c < CLIENTS; c++) last_time[c] = 0;
    run_job("after stop", job_log, $urandom_range(3, 1), $urandom_range(3, 1), $urandom_range(3, 1
            ));
  endtask

  initial begin
    string test;
    int jobs;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 4;
    void'($value$plusargs("quiet_cycles=%d", quiet_cycles));
    for (int c = 0; c < CLIENTS; c++) begin
      last_time[c]   = 0;
      rdata_taken[c] = 1'b0;
      rdata[c]       = '0;
    end
    for (int l = 0; l < 32; l++) lt_table[l] = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      // random geometry, every port stalled at random
      "basic": begin
        set_stalls(25);
        for (int n = 0; n < jobs; n++) begin
          run_job("basic", small_log(), $urandom_range(3, 1), $urandom_range(3, 1), $urandom_range(
                  3, 1));
        end
      end

      // P targets only: last raised of p_k, first of p_(k+1), then the loads,
      // with the loads held back now and then
      "step2": begin
        set_stalls(20);
        acc_long_permille = 20;
        run_job("step2 dnum 1", small_log(), 3, 0, 1);
        run_job("step2 dnum 2", small_log(), 2, 0, 2);
        acc_long_permille = 0;
        acc_pct = 30;
        run_job("step2 slow loads", small_log(), 3, 0, 3);
        if (handover_waits == 0) fail("no raised limb waited for a free accumulator");
      end

      // Q targets only: direct raised of q_(i+1) between the combines of q_i
      "step4": begin
        set_stalls(25);
        run_job("step4 dnum 1", small_log(), 0, 3, 1);
        run_job("step4 dnum 2", small_log(), 0, 3, 2);
        wdata_pct = 20;
        run_job("step4 slow writes", small_log(), 0, 2, 3);
      end

      // the largest and smallest moduli, most residues at 0 or q - 1
      "moduli": begin
        set_stalls(10);
        edge_pct = 70;
        for (int n = 0; n < jobs; n++) begin
          run_job("moduli", `FRS_KS_LOGN_MIN, $urandom_range(2, 1), $urandom_range(2, 1),
                  $urandom_range(2, 1));
        end
      end

      "stop": begin
        set_stalls(25);
        for (int n = 0; n < jobs; n++) begin
          automatic int k_count = $urandom_range(3, 1);
          automatic int l_count = $urandom_range(3, 1);
          automatic int dnum = $urandom_range(3, 1);
          automatic int job_log = `FRS_KS_LOGN_MIN;
          automatic
          longint
          span = longint'((k_count + l_count) * (dnum + 2)) * (1 << (job_log - 2));
          automatic int kind = n % 4;
          if (n % 5 == 4) begin
            bad_key_pct = 2;
            check_data  = 1'b0;
          end
          stop_run(job_log, k_count, l_count, dnum, kind, (kind == STOP_ANY) ? $urandom_range(
                   int'(span), 10) : $urandom_range(200));
        end
      end

      // no stalls: lane quads per cycle from the first input to the last beat
      "perf": begin
        real rate;
        int  lane_quads;
        set_stalls(0);
        rd_lat_min = 30;
        rd_lat_max = 30;
        acc_long_permille = 0;
        run_job("perf", `FRS_KS_LOGN_MIN, 0, 2, 3);
        lane_quads = 2 * (3 + 2) * quads;
        rate = real'(lane_quads) / real'(last_beat - first_fire + 1);
        $display("perf: %0d lane quads in %0d cycles, %0.3f a cycle", lane_quads,
                 last_beat - first_fire + 1, rate);
        if (rate < 0.93) fail($sformatf("lane rate %0.3f below 0.93", rate));
        if (after_comb_checks == 0) fail("no raised limb was ready as a combine ended");
      end

      // the largest ring of the build
      "big": begin
        set_stalls(25);
        run_job("big", LOG_N_MAX, 1, 1, 2);
      end

      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("mac bench %s, LOG_N_MAX %0d: %0d words, %0d beats, %0d commands checked, %0d waits",
             test, LOG_N_MAX, words_checked, beats_checked, cmds_checked, handover_waits);
    $display("firing rule checked in %0d cycles, %0d of them three cycles after a combine",
             fire_checks, after_comb_checks);
    $display("%0d cycles, longest quiet stretch %0d cycles", cycle, longest_quiet);
    if (errors == 0 && words_checked > 0 && cmds_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
