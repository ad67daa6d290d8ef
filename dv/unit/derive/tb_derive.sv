`include "frs_defs.vh"

module tb_derive;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam SLOTS = 4;
  localparam int COMMIT_BOUND = 50000;
  localparam int CASE_TIMEOUT = 200000;
  localparam longint WATCHDOG = 4000000;

  // fault kinds of the reference model
  localparam int F_NONE = 0;
  localparam int F_LOGN_LOW = 1;
  localparam int F_LOGN_HIGH = 2;
  localparam int F_LVL_ZERO = 3;
  localparam int F_LVL_HIGH = 4;
  localparam int F_Q_BIG = 5;
  localparam int F_Q_LOW = 6;
  localparam int F_Q_ONE = 7;
  localparam int F_CONG = 8;
  localparam int F_Q_EVEN = 9;
  localparam int F_PSI_GE = 10;
  localparam int F_PSI_BIG = 11;
  localparam int F_PSI_ORDER = 12;
  localparam int F_DUP = 13;
  localparam int F_COMPOSITE = 14;
  localparam int F_ROOT_AND_DUP = 15;
  localparam int F_DUP_THEN_RANGE = 16;
  localparam int F_WIDE = 17;
  localparam int F_KINDS = 18;

  import "DPI-C" function int dref_build(
    input int slot,
    input int seed,
    input int fault,
    input int logn,
    input int lvl,
    input int lmax,
    input int lognmax,
    input int f
  );
  import "DPI-C" function int dref_logn(input int slot);
  import "DPI-C" function int dref_lvl(input int slot);
  import "DPI-C" function void dref_shadow(
    input int slot,
    input int limb,
    output longint unsigned q,
    output int qbig,
    output longint unsigned psi,
    output int psibig
  );
  import "DPI-C" function int dref_code(input int slot);
  import "DPI-C" function int dref_limb(input int slot);
  import "DPI-C" function int dref_word(
    input int slot,
    input int addr,
    output longint unsigned value
  );
  import "DPI-C" function int dref_in_layout(
    input int lmax,
    input int lvl,
    input int addr
  );
  import "DPI-C" function int dref_depth(input int lmax);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                    dv_start = 1'b0;
  logic [ `FRS_SLOT_W-1:0] dv_slot = '0;
  logic [ `FRS_LOGN_W-1:0] dv_logn = '0;
  logic [  `FRS_LVL_W-1:0] dv_lvl = '0;
  logic                    dv_busy;
  logic                    dv_sh_rd_en;
  logic [  `FRS_LVL_W-1:0] dv_sh_rd_limb;
  logic [            35:0] dv_sh_q = '0;
  logic                    dv_sh_q_big = 1'b0;
  logic [            35:0] dv_sh_psi = '0;
  logic                    dv_sh_psi_big = 1'b0;
  logic                    dv_cw_en;
  logic [        CA_W-1:0] dv_cw_addr;
  logic [`FRS_CONST_W-1:0] dv_cw_data;
  logic                    dv_cr_en;
  logic [        CA_W-1:0] dv_cr_addr;
  logic [`FRS_CONST_W-1:0] dv_cr_data;
  logic                    dv_done;
  logic                    dv_ok;
  logic [ `FRS_FAIL_W-1:0] dv_fail_code;
  logic [  `FRS_LVL_W-1:0] dv_fail_limb;

  frs_derive #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) dut (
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

  // slot side: shadows and constant RAMs of the four slots
  logic   [            35:0] sh_q       [SLOTS] [L_MAX];
  logic                      sh_q_big   [SLOTS] [L_MAX];
  logic   [            35:0] sh_psi     [SLOTS] [L_MAX];
  logic                      sh_psi_big [SLOTS] [L_MAX];
  logic   [`FRS_CONST_W-1:0] cram       [SLOTS] [DEPTH];
  int                        wcount     [SLOTS] [DEPTH];
  logic   [`FRS_CONST_W-1:0] cr_pipe    [    2];

  longint                    cycle = 0;
  int                        checks = 0;
  int                        errors = 0;

  typedef struct {
    int     slot;
    int     logn;
    int     lvl;
    longint requested;
  } request_t;

  request_t                   pending           [    $];
  logic                       active = 1'b0;
  int                         run_slot = 0;
  longint                     run_requested = 0;
  bit                         finished          [SLOTS];
  longint                     latency           [SLOTS];
  logic                       got_ok            [SLOTS];
  logic     [`FRS_FAIL_W-1:0] got_code          [SLOTS];
  logic     [ `FRS_LVL_W-1:0] got_limb          [SLOTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // shadow reads, one cycle of latency
  always @(posedge clk) begin
    if (dv_sh_rd_en) begin
      if (dv_sh_rd_limb < L_MAX) begin
        dv_sh_q       <= sh_q[run_slot][dv_sh_rd_limb];
        dv_sh_q_big   <= sh_q_big[run_slot][dv_sh_rd_limb];
        dv_sh_psi     <= sh_psi[run_slot][dv_sh_rd_limb];
        dv_sh_psi_big <= sh_psi_big[run_slot][dv_sh_rd_limb];
      end else begin
        $error("shadow read of limb %0d at L_MAX %0d", dv_sh_rd_limb, L_MAX);
        errors++;
      end
    end
  end

  // constant RAM of the deriving slot, FRS_CONST_RD_LAT cycles on the read port
  always @(posedge clk) begin
    if (rst_n && dv_cw_en) begin
      if (!active || dv_cw_addr >= DEPTH) begin
        $error("constant write at %0d outside a derivation or the RAM", dv_cw_addr);
        errors++;
      end else begin
        cram[run_slot][dv_cw_addr] <= dv_cw_data;
        wcount[run_slot][dv_cw_addr]++;
      end
    end
    cr_pipe[0] <= (dv_cr_en && dv_cr_addr < DEPTH) ? cram[run_slot][dv_cr_addr] : 'x;
    cr_pipe[1] <= cr_pipe[0];
  end

  assign dv_cr_data = cr_pipe[1];

  // commits are started one at a time, in request order
  always @(posedge clk) begin
    dv_start <= 1'b0;
    if (rst_n && !active && !dv_busy && !dv_start && pending.size() > 0) begin
      request_t r;
      r = pending.pop_front();
      dv_start      <= 1'b1;
      dv_slot       <= r.slot[`FRS_SLOT_W-1:0];
      dv_logn       <= r.logn[`FRS_LOGN_W-1:0];
      dv_lvl        <= r.lvl[`FRS_LVL_W-1:0];
      run_slot      <= r.slot;
      run_requested <= r.requested;
      active        <= 1'b1;
    end
    if (rst_n && dv_done) begin
      if (!active) begin
        $error("dv_done without a derivation");
        errors++;
      end
      active             <= 1'b0;
      finished[run_slot] <= 1'b1;
      latency[run_slot]  <= cycle - run_requested;
      got_ok[run_slot]   <= dv_ok;
      got_code[run_slot] <= dv_fail_code;
      got_limb[run_slot] <= dv_fail_limb;
    end
  end

  task automatic load_case(input int slot, input int seed, input int fault, input int logn,
                           input int lvl, input int f, output int built);
    longint unsigned q, psi;
    int qbig, psibig;
    built = dref_build(slot, seed, fault, logn, lvl, L_MAX, LOG_N_MAX, f);
    for (int limb = 0; limb < L_MAX; limb++) begin
      dref_shadow(slot, limb, q, qbig, psi, psibig);
      sh_q[slot][limb]       = q[35:0];
      sh_q_big[slot][limb]   = qbig[0];
      sh_psi[slot][limb]     = psi[35:0];
      sh_psi_big[slot][limb] = psibig[0];
    end
    for (int a = 0; a < DEPTH; a++) begin
      wcount[slot][a] = 0;
      cram[slot][a]   = 'x;
    end
  endtask

  task automatic request(input int slot);
    request_t r;
    r.slot         = slot;
    r.logn         = dref_logn(slot);
    r.lvl          = dref_lvl(slot);
    r.requested    = cycle;
    finished[slot] = 1'b0;
    pending.push_back(r);
  endtask

  task automatic wait_done(input int slot);
    longint limit = cycle + CASE_TIMEOUT;
    while (!finished[slot] && cycle < limit) begin
      @(posedge clk);
    end
    if (!finished[slot]) begin
      $error("slot %0d: no dv_done within %0d cycles", slot, CASE_TIMEOUT);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // result code, limb and every constant word against the reference
  task automatic check_slot(input int slot, input string name, input int intended);
    int exp_code = dref_code(slot);
    int exp_limb = dref_limb(slot);
    int lvl = dref_lvl(slot);
    int bad_words = 0;
    int words = 0;
    longint unsigned value;

    if (intended >= 0 && exp_code != intended) begin
      $error("%s: the reference gives code %0d, the case was built for %0d", name, exp_code,
             intended);
      errors++;
    end
    checks++;
    if (got_ok[slot] !== (exp_code == 0) || got_code[slot] !== exp_code[`FRS_FAIL_W-1:0]
        || (exp_code != 0 && got_limb[slot] !== exp_limb[`FRS_LVL_W-1:0])) begin
      $error("%s: ok %0d code %0d limb %0d, expected code %0d limb %0d", name, got_ok[slot],
             got_code[slot], got_limb[slot], exp_code, exp_limb);
      errors++;
    end

    for (int a = 0; a < DEPTH; a++) begin
      if (exp_code == 0) begin
        if (dref_word(slot, a, value) != 0) begin
          words++;
          checks++;
          if (wcount[slot][a] != 1 || cram[slot][a] !== value[`FRS_CONST_W-1:0]) begin
            bad_words++;
            if (bad_words <= 8) begin
              $error("%s: word %0d written %0d times, %0h, expected %0h", name, a, wcount[slot][a],
                     cram[slot][a], value[`FRS_CONST_W-1:0]);
            end
          end
        end else if (wcount[slot][a] != 0) begin
          bad_words++;
          if (bad_words <= 8) begin
            $error("%s: word %0d is not in the layout but was written", name, a);
          end
        end
      end else if (wcount[slot][a] != 0 && (exp_code <= 2 || dref_in_layout(
              L_MAX, lvl, a
          ) == 0)) begin
        bad_words++;
        if (bad_words <= 8) begin
          $error("%s: failed commit wrote word %0d outside its limbs", name, a);
        end
      end
    end
    if (bad_words != 0) begin
      errors++;
    end
    $display("%s: logN %0d, L %0d, code %0d, limb %0d, %0d words, %0d cycles", name, dref_logn(slot
             ), lvl, got_code[slot], got_limb[slot], words, latency[slot]);
  endtask

  task automatic run_case(input string name, input int seed, input int fault, input int logn,
                          input int lvl, input int f, input int intended);
    int built;
    load_case(0, seed, fault, logn, lvl, f, built);
    if (built == 0) begin
      $error("%s: the reference could not build the case", name);
      errors++;
      return;
    end
    request(0);
    wait_done(0);
    check_slot(0, name, intended);
  endtask

  // every supported log N and L of the plan
  task automatic suite_ok(input int seed);
    int logns[3] = '{10, 12, 16};
    int lvls [4] = '{1, 2, 6, 24};
    for (int a = 0; a < 3; a++) begin
      for (int b = 0; b < 4; b++) begin
        int lvl = (lvls[b] > L_MAX) ? L_MAX : lvls[b];
        if (logns[a] > LOG_N_MAX || (b > 0 && lvls[b-1] >= L_MAX)) begin
          continue;
        end
        run_case($sformatf("ok_n%0d_l%0d", logns[a], lvl), seed + 16 * a + b, F_NONE, logns[a], lvl,
                 0, 0);
      end
    end
  endtask

  // one case per check, and two on precedence
  task automatic suite_fail(input int seed);
    int logn = (LOG_N_MAX < 12) ? LOG_N_MAX : 12;
    int lvl = (L_MAX < 6) ? L_MAX : 6;
    int f = lvl - 1;
    run_case("fail_logn_low", seed + 1, F_LOGN_LOW, logn, lvl, 0, 1);
    run_case("fail_logn_high", seed + 2, F_LOGN_HIGH, logn, lvl, 0, 1);
    run_case("fail_lvl_zero", seed + 3, F_LVL_ZERO, logn, lvl, 0, 2);
    run_case("fail_lvl_high", seed + 4, F_LVL_HIGH, logn, lvl, 0, 2);
    run_case("fail_q_big", seed + 5, F_Q_BIG, logn, lvl, f, 3);
    run_case("fail_q_2n", seed + 6, F_Q_LOW, logn, lvl, f, 3);
    run_case("fail_q_one", seed + 7, F_Q_ONE, logn, lvl, 0, 3);
    run_case("fail_congruence", seed + 8, F_CONG, logn, lvl, f, 4);
    run_case("fail_q_even", seed + 9, F_Q_EVEN, logn, lvl, 0, 4);
    run_case("fail_psi_ge_q", seed + 10, F_PSI_GE, logn, lvl, f, 5);
    run_case("fail_psi_big", seed + 11, F_PSI_BIG, logn, lvl, 0, 5);
    run_case("fail_psi_order", seed + 12, F_PSI_ORDER, logn, lvl, f, 5);
    run_case("fail_duplicate", seed + 13, F_DUP, logn, lvl, f, 6);
    run_case("fail_inverse", seed + 14, F_COMPOSITE, logn, lvl, f, 7);
    run_case("fail_root_before_dup", seed + 15, F_ROOT_AND_DUP, logn, lvl, f, 5);
    if (lvl >= 4) begin
      run_case("fail_lowest_limb", seed + 16, F_DUP_THEN_RANGE, logn, lvl, 1, 6);
    end
  endtask

  // one L_MAX commit alone, then four written back to back
  task automatic suite_latency(input int seed);
    int built;
    int order[4] = '{1, 2, 3, 0};
    longint alone;

    load_case(0, seed, F_WIDE, LOG_N_MAX, L_MAX, 0, built);
    request(0);
    wait_done(0);
    check_slot(0, "latency_alone", 0);
    alone = latency[0];
    checks++;
    $display("commit latency, L %0d alone: %0d cycles", L_MAX, alone);
    if (alone > COMMIT_BOUND / 4) begin
      $error("a commit takes %0d cycles, four back to back need at most %0d each", alone,
             COMMIT_BOUND / 4);
      errors++;
    end

    for (int k = 0; k < 4; k++) begin
      load_case(order[k], seed + 100 + k, F_WIDE, LOG_N_MAX, L_MAX, 0, built);
    end
    repeat (5) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      request(order[k]);
      repeat (3) @(posedge clk);
    end
    for (int k = 0; k < 4; k++) begin
      wait_done(order[k]);
    end
    for (int k = 0; k < 4; k++) begin
      check_slot(order[k], $sformatf("latency_b2b_%0d_slot%0d", k, order[k]), 0);
      checks++;
      $display("commit latency, back to back #%0d (slot %0d): %0d cycles from its request", k,
               order[k], latency[order[k]]);
      if (latency[order[k]] > COMMIT_BOUND) begin
        $error("commit %0d took %0d cycles, above %0d", k, latency[order[k]], COMMIT_BOUND);
        errors++;
      end
    end
  endtask

  // random sizes and faults
  task automatic suite_random(input int seed, input int count);
    for (int k = 0; k < count; k++) begin
      int logn = 10 + $urandom_range(LOG_N_MAX - 10);
      int lvl = 1 + $urandom_range(L_MAX - 1);
      int fault = $urandom_range(F_KINDS - 1);
      int f = (lvl > 1) ? 1 + $urandom_range(lvl - 2) : 0;
      if ((fault == F_DUP || fault == F_COMPOSITE || fault == F_ROOT_AND_DUP) && lvl < 2) begin
        fault = F_NONE;
      end
      if (fault == F_DUP_THEN_RANGE && (lvl < 4 || f + 2 >= lvl)) begin
        fault = F_DUP;
        if (lvl < 2) begin
          fault = F_NONE;
        end
      end
      if (fault == F_COMPOSITE && logn > 15) begin
        fault = F_PSI_ORDER;
      end
      run_case($sformatf("random_%0d_f%0d", k, fault), seed + 1000 + k, fault, logn, lvl, f, -1);
    end
  endtask

  initial begin
    string suite;
    int count;
    if (!$value$plusargs("suite=%s", suite)) begin
      suite = "ok";
    end
    if (!$value$plusargs("cases=%d", count)) begin
      count = 20;
    end
    for (int s = 0; s < SLOTS; s++) begin
      finished[s] = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        wcount[s][a] = 0;
      end
    end
    if (dref_depth(L_MAX) != DEPTH) begin
      $error("layout depth %0d, reference %0d", DEPTH, dref_depth(L_MAX));
      errors++;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (suite)
      "ok": suite_ok($urandom);
      "fail": suite_fail($urandom);
      "latency": suite_latency($urandom);
      "random": suite_random($urandom, count);
      default: begin
        $error("unknown suite %s", suite);
        errors++;
      end
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
