`include "frs_ntt_defs.vh"

module tb_ntt_setup;

  parameter LOG_N_MAX = 17;

  localparam int RW = 36;
  localparam longint unsigned MASK36 = (64'd1 << RW) - 1;
  localparam int TABLE_MAX = 512;
  localparam longint WATCHDOG = 5000000;
  localparam int PHASE_TIMEOUT = 200000;

  // faults of the reference model
  localparam int F_NONE = 0;
  localparam int F_Q_BIG = 1;
  localparam int F_PSI_MINUS_ONE = 10;
  localparam int F_COMPOSITE = 11;
  localparam int F_Q_HALF_MOD = 13;

  import "DPI-C" function int sref_job(
    input int seed,
    input int logn,
    input int limbs
  );
  import "DPI-C" function int sref_fault(
    input int fault,
    input int limb
  );
  import "DPI-C" function void sref_param(
    input int limb,
    output longint unsigned q,
    output longint unsigned psi
  );
  import "DPI-C" function int sref_expect(
    output int limb,
    output int check
  );
  import "DPI-C" function int sref_table_size(
    input int logn,
    input int kind
  );
  import "DPI-C" function longint unsigned sref_entry(
    input int limb,
    input int kind,
    input int index,
    input int inverse
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                          setup_start = 1'b0;
  logic                          setup_inverse = 1'b0;
  logic [   `FRS_NTT_LOGN_W-1:0] setup_log_n = 5'd10;
  logic [      `FRS_NTT_L_W-1:0] setup_l = 7'd1;
  logic [   `FRS_NTT_AXI_AW-1:0] setup_prm_addr = '0;
  logic                          setup_done;
  logic                          setup_fail;
  logic [   `FRS_NTT_LIMB_W-1:0] setup_limb;
  logic [  `FRS_NTT_CHECK_W-1:0] setup_check;
  logic                          setup_idle;
  logic                          stop = 1'b0;
  logic                          prm_cmd_valid;
  logic                          prm_cmd_ready = 1'b0;
  logic [   `FRS_NTT_AXI_AW-1:0] prm_cmd_addr;
  logic [                   5:0] prm_cmd_beats;
  logic                          prm_valid = 1'b0;
  logic [   `FRS_NTT_AXI_DW-1:0] prm_data = '0;
  logic [   `FRS_NTT_LIMB_W-1:0] q_limb = '0;
  logic [                RW-1:0] q_value;
  logic                          tbl_we;
  logic                          tbl_buf;
  logic [                   1:0] tbl_kind;
  logic [`FRS_NTT_TBL_IDX_W-1:0] tbl_index;
  logic [                RW-1:0] tbl_data;
  logic                          tbl_ready;
  logic                          tbl_ready_buf;
  logic                          tbl_release = 1'b0;
  logic                          tbl_release_buf = 1'b0;

  frs_ntt_setup #(
      .LOG_N_MAX(LOG_N_MAX)
  ) dut (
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

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail_msg(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // job as the bench sees it
  int job_logn = 10;
  int job_limbs = 1;
  int job_inverse = 0;
  bit params_loaded = 1'b0;
  int seed_base = 1;
  int cmd_count = 0;

  // parameter read engine: one command, then ceil(L/2) beats after a delay, with gaps
  logic [`FRS_NTT_AXI_DW-1:0] beat_queue[$];
  int beat_delay = 0;
  int prm_latency = 40;
  bit prm_gaps = 1'b1;

  function automatic logic [`FRS_NTT_AXI_DW-1:0] make_beat(input int beat);
    logic [`FRS_NTT_AXI_DW-1:0] data;
    longint unsigned q;
    longint unsigned psi;
    data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int half = 0; half < 2; half++) begin
      if (2 * beat + half < job_limbs) begin
        sref_param(2 * beat + half, q, psi);
        data[128*half+:64]    = q;
        data[128*half+64+:64] = psi;
      end
    end
    return data;
  endfunction

  always @(posedge clk) begin
    prm_valid <= 1'b0;
    if (!rst_n) begin
      prm_cmd_ready <= 1'b0;
      beat_queue.delete();
    end else begin
      prm_cmd_ready <= !prm_gaps || ($urandom_range(0, 3) != 0);
      if (prm_cmd_valid && prm_cmd_ready) begin
        cmd_count++;
        if (prm_cmd_addr != setup_prm_addr) begin
          fail_msg($sformatf("parameter address %h, expected %h", prm_cmd_addr, setup_prm_addr));
        end
        if (prm_cmd_beats != (job_limbs + 1) / 2) begin
          fail_msg($sformatf(
                   "parameter command of %0d beats for %0d limbs", prm_cmd_beats, job_limbs));
        end
        for (int beat = 0; beat < prm_cmd_beats; beat++) begin
          beat_queue.push_back(make_beat(beat));
        end
        beat_delay = prm_latency;
      end
      if (beat_delay > 0) begin
        beat_delay--;
      end else if ((beat_queue.size() != 0) && (!prm_gaps || ($urandom_range(0, 3) != 0))) begin
        prm_valid <= 1'b1;
        prm_data  <= beat_queue.pop_front();
      end
    end
  end

  // q lookup of the read engine
  logic [`FRS_NTT_LIMB_W-1:0] q_limb_last;
  bit lookup_armed = 1'b0;

  always @(posedge clk) begin
    longint unsigned q;
    longint unsigned psi;
    q_limb_last  <= q_limb;
    q_limb       <= $urandom_range(0, job_limbs - 1);
    lookup_armed <= params_loaded;
    if (lookup_armed && params_loaded) begin
      sref_param(q_limb_last, q, psi);
      if (q_value != (q & MASK36)) begin
        fail_msg($sformatf("q_value %h for limb %0d, expected %h", q_value, q_limb_last, q & MASK36
                 ));
      end
    end
  end

  // core side of the table buffers
  logic [RW-1:0] table_value[2][4][TABLE_MAX];
  bit table_written[2][4][TABLE_MAX];
  bit core_holds[2];
  int ready_count = 0;
  longint done_cycle = 0;
  longint last_ready_cycle = 0;
  longint last_build_end = 0;
  longint release_cycle[2];
  int released_count = 0;
  int hold_min = 0;
  int hold_max = 200;
  longint hold_until = 0;
  longint ready_cycle[$];

  function automatic void clear_buffer(input int buffer);
    for (int kind = 0; kind < 4; kind++) begin
      for (int index = 0; index < TABLE_MAX; index++) begin
        table_written[buffer][kind][index] = 1'b0;
      end
    end
  endfunction

  task automatic verify_buffer(input int buffer, input int limb);
    int wrong = 0;
    for (int kind = 0; kind < 4; kind++) begin
      int size = sref_table_size(job_logn, kind);
      for (int index = 0; index < size; index++) begin
        longint unsigned expected = sref_entry(limb, kind, index, job_inverse);
        if (!table_written[buffer][kind][index]) begin
          if (wrong < 5) begin
            fail_msg($sformatf("limb %0d kind %0d index %0d never written", limb, kind, index));
          end
          wrong++;
        end else if (table_value[buffer][kind][index] != expected[RW-1:0]) begin
          if (wrong < 5) begin
            fail_msg($sformatf(
                     "limb %0d kind %0d index %0d is %h, expected %h",
                     limb,
                     kind,
                     index,
                     table_value[buffer][kind][index],
                     expected
                     ));
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      fail_msg($sformatf("limb %0d: %0d wrong table entries", limb, wrong));
    end
  endtask

  always @(posedge clk) begin
    tbl_release <= 1'b0;
    if (rst_n && tbl_we) begin
      if (core_holds[tbl_buf]) begin
        fail_msg($sformatf("table write into buffer %0d held by the core", tbl_buf));
      end
      table_value[tbl_buf][tbl_kind][tbl_index]   = tbl_data;
      table_written[tbl_buf][tbl_kind][tbl_index] = 1'b1;
    end
    if (rst_n && tbl_ready) begin
      if (tbl_ready_buf != ready_count[0]) begin
        fail_msg($sformatf("limb %0d ready in buffer %0d", ready_count, tbl_ready_buf));
      end
      if (ready_count >= job_limbs) begin
        fail_msg("tbl_ready after the last limb");
      end
      verify_buffer(tbl_ready_buf, ready_count);
      if (ready_count == 0) begin
        $display("first table ready %0d cycles after setup_done", cycle - done_cycle);
      end else begin
        $display("table of limb %0d ready %0d cycles after the previous one", ready_count,
                 cycle - last_ready_cycle);
      end
      last_ready_cycle = cycle;
      if ((ready_count >= 2) && (release_cycle[tbl_ready_buf] > last_build_end)) begin
        $display("table of limb %0d ready %0d cycles after the release of its buffer", ready_count,
                 cycle - release_cycle[tbl_ready_buf]);
      end
      last_build_end = cycle;
      core_holds[tbl_ready_buf] = 1'b1;
      ready_cycle.push_back(cycle);
      ready_count++;
    end

    // a table made ready in the first stop cycle is checked before the core drops it
    if (setup_start || stop) begin
      core_holds[0] = 1'b0;
      core_holds[1] = 1'b0;
      ready_cycle.delete();
      clear_buffer(0);
      clear_buffer(1);
    end

    // the core uses the limbs in order and holds each for a while
    if (rst_n && !stop && (ready_cycle.size() != 0)) begin
      if (hold_until == 0) begin
        hold_until = cycle + $urandom_range(hold_min, hold_max);
      end else if (cycle >= hold_until) begin
        tbl_release     <= 1'b1;
        tbl_release_buf <= released_count[0];
        core_holds[released_count[0]] = 1'b0;
        release_cycle[released_count[0]] = cycle;
        clear_buffer(released_count[0]);
        void'(ready_cycle.pop_front());
        released_count++;
        hold_until = 0;
      end
    end
  end

  // jobs
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic prepare(input int logn, input int limbs, input int inverse);
    params_loaded = 1'b0;
    job_logn    = logn;
    job_limbs   = limbs;
    job_inverse = inverse;
    seed_base++;
    if (sref_job(seed_base, logn, limbs) != 0) begin
      fail_msg("reference could not build a parameter array");
    end
  endtask

  task automatic start_job();
    @(posedge clk);
    ready_count    = 0;
    released_count = 0;
    hold_until     = 0;
    cmd_count      = 0;
    setup_inverse  <= job_inverse[0];
    setup_log_n    <= job_logn[4:0];
    setup_l        <= job_limbs[6:0];
    setup_prm_addr <= {$urandom_range(0, 255), $urandom} & 40'hFF_FFFF_FFE0;
    setup_start    <= 1'b1;
    @(posedge clk);
    setup_start <= 1'b0;
  endtask

  task automatic finish_job();
    int expect_fail;
    int expect_limb;
    int expect_check;
    longint start_cycle = cycle;
    longint wait_start;
    expect_fail = sref_expect(expect_limb, expect_check);
    while (!setup_done) begin
      @(posedge clk);
      if (cycle - start_cycle > PHASE_TIMEOUT) begin
        fail_msg("no setup_done");
        return;
      end
    end
    params_loaded = 1'b1;
    done_cycle = cycle;
    $display("check phase: logN %0d, %0d limbs, %0d cycles", job_logn, job_limbs,
             cycle - start_cycle);
    if ((setup_fail != expect_fail) || (setup_fail && ((setup_limb != expect_limb)
        || (setup_check != expect_check)))) begin
      fail_msg($sformatf(
               "check phase result fail %0d limb %0d check %0d, expected %0d %0d %0d",
               setup_fail,
               setup_limb,
               setup_check,
               expect_fail,
               expect_limb,
               expect_check
               ));
    end
    @(posedge clk);
    if (setup_done) begin
      fail_msg("setup_done longer than a cycle");
    end
    wait_start = cycle;
    if (expect_fail) begin
      wait_cycles(100);
      if (ready_count != 0) begin
        fail_msg("tables built after a failed check phase");
      end
    end else begin
      while (ready_count < job_limbs) begin
        @(posedge clk);
        if (cycle - wait_start > PHASE_TIMEOUT) begin
          fail_msg($sformatf("only %0d of %0d tables ready", ready_count, job_limbs));
          return;
        end
      end
      $display("tables: %0d limbs in %0d cycles", job_limbs, cycle - wait_start);
    end
    wait_start = cycle;
    while (!setup_idle || (ready_cycle.size() != 0)) begin
      @(posedge clk);
      if (cycle - wait_start > PHASE_TIMEOUT) begin
        fail_msg("setup does not go idle");
        return;
      end
    end
    if (cmd_count != 1) begin
      fail_msg($sformatf("%0d parameter commands", cmd_count));
    end
  endtask

  task automatic run_job(input int logn, input int limbs, input int inverse, input int fault,
                         input int fault_limb);
    prepare(logn, limbs, inverse);
    if ((fault != F_NONE) && (sref_fault(fault, fault_limb) != 0)) begin
      fail_msg($sformatf("reference could not apply fault %0d", fault));
    end
    start_job();
    finish_job();
  endtask

  // stop after a given number of cycles from setup_start, hold it until setup is idle and
  // the parameter beats have drained, and check that nothing moves meanwhile
  task automatic stop_job(input int logn, input int limbs, input int after);
    longint wait_start;
    prepare(logn, limbs, 1);
    start_job();
    wait_cycles(after);
    stop <= 1'b1;
    @(posedge clk);
    wait_start = cycle;
    while (!setup_idle || (beat_queue.size() != 0) || prm_valid) begin
      @(posedge clk);
      if (cycle - wait_start > 1000) begin
        fail_msg("setup does not go idle under stop");
        break;
      end
    end
    wait_cycles($urandom_range(0, 5));
    stop <= 1'b0;
    wait_start = cycle;
    while (cycle - wait_start < 3000) begin
      @(posedge clk);
      if (tbl_we || tbl_ready || prm_cmd_valid || setup_done || !setup_idle) begin
        fail_msg("activity after a stop");
        break;
      end
    end
    $display("stop after %0d cycles: %0d tables were ready", after, ready_count);
  endtask

  // A job is stopped in a given phase and a new one starts in the first cycle that the new
  // rule allows, with stop low and setup_idle high. The parameter engine answers at once, so
  // the new job loads its slots as early as it can, while results of the stopped job could
  // still leave the multipliers. The phases are found from the state of both units.
  localparam int CHK_CMD = 1;
  localparam int CHK_BEATS = 2;
  localparam int CHK_LOAD = 3;
  localparam int CHK_RUN = 4;
  localparam int CHK_DRAIN = 5;
  localparam int TBL_FETCH = 1;
  localparam int TBL_LATCH = 2;
  localparam int TBL_WAIT = 3;
  localparam int TBL_CONST = 4;
  localparam int TBL_RUN = 5;
  localparam int TBL_FLUSH = 6;
  localparam int REV_CONVERT = 8;

  typedef enum int {
    P_CMD,
    P_BEATS,
    P_LOAD,
    P_RUN,
    P_DRAIN,
    P_TBL_STATE,
    P_TBL_RUN,
    P_TBL_PENDING
  } phase_e;

  int stop_cycles = 1;

  function automatic bit in_phase(input phase_e phase, input int a, input int b, input int c);
    case (phase)
      P_CMD: return dut.u_check.state_reg == CHK_CMD;
      P_BEATS: return dut.u_check.state_reg == CHK_BEATS;
      P_LOAD: return (dut.u_check.state_reg == CHK_LOAD) && (dut.u_check.load_reg == a);
      P_RUN:
      return (dut.u_check.state_reg == CHK_RUN) && (dut.u_check.rev_reg == a)
          && (dut.u_check.slot_reg == b);
      P_DRAIN: return dut.u_check.state_reg == CHK_DRAIN;
      P_TBL_STATE: return (dut.u_table.state_reg == a) && (dut.u_table.limb_reg == b);
      P_TBL_RUN:
      return (dut.u_table.state_reg == TBL_RUN) && (dut.u_table.limb_reg == a)
          && (dut.u_table.run_reg == b) && (dut.u_table.count_reg == c);
      P_TBL_PENDING: return dut.u_table.pending_reg && (dut.u_table.limb_reg == a);
      default: return 1'b0;
    endcase
  endfunction

  task automatic restart_job(input string name, input int old_limbs, input phase_e phase,
                             input int a, input int b, input int c);
    longint wait_start;
    longint stop_cycle;
    prepare(job_logn, old_limbs, 0);
    start_job();

    // run the first job to the phase, then stop it
    wait_start = cycle;
    @(negedge clk);
    while (!in_phase(phase, a, b, c)) begin
      @(negedge clk);
      if (cycle - wait_start > PHASE_TIMEOUT) begin
        fail_msg($sformatf("phase %s never reached", name));
        return;
      end
    end
    stop = 1'b1;
    stop_cycle = cycle;
    repeat (stop_cycles) @(negedge clk);
    stop = 1'b0;
    beat_queue.delete();

    // the next job as soon as setup is idle
    while (!setup_idle) begin
      @(negedge clk);
      if (cycle - stop_cycle > 1000) begin
        fail_msg($sformatf("setup does not go idle after a stop in %s", name));
        return;
      end
    end
    prepare(job_logn, 2, 1 - job_inverse);
    ready_count    = 0;
    released_count = 0;
    hold_until     = 0;
    cmd_count      = 0;
    setup_inverse  = job_inverse[0];
    setup_log_n    = job_logn[4:0];
    setup_l        = job_limbs[6:0];
    setup_prm_addr = {$urandom_range(0, 255), $urandom} & 40'hFF_FFFF_FFE0;
    setup_start    = 1'b1;
    $display("stop in %s: next job starts %0d cycles after the first stop cycle", name,
             cycle - stop_cycle);
    @(negedge clk);
    setup_start = 1'b0;
    finish_job();
  endtask

  task automatic restart_suite();
    int store_rev = REV_CONVERT + 1 + job_logn;
    prm_gaps    = 1'b0;
    prm_latency = 0;

    // check unit
    restart_job("parameter command", 16, P_CMD, 0, 0, 0);
    restart_job("parameter beats", 16, P_BEATS, 0, 0, 0);
    restart_job("slot load", 16, P_LOAD, 4, 0, 0);
    restart_job("first newton step", 16, P_RUN, 0, 5, 0);
    restart_job("middle newton step", 16, P_RUN, 3, 9, 0);
    restart_job("last newton step", 16, P_RUN, 7, 15, 0);
    for (int slot = 0; slot < 16; slot++) begin
      restart_job($sformatf("psi conversion, slot %0d", slot), 16, P_RUN, REV_CONVERT, slot, 0);
    end
    restart_job("first squaring", 16, P_RUN, REV_CONVERT + 1, 3, 0);
    restart_job("middle squaring", 16, P_RUN, REV_CONVERT + 1 + job_logn / 2, 11, 0);
    restart_job("last squaring", 16, P_RUN, store_rev - 1, 15, 0);
    restart_job("store, first slot", 16, P_RUN, store_rev, 0, 0);
    restart_job("store, last slot", 16, P_RUN, store_rev, 15, 0);
    restart_job("drain", 16, P_DRAIN, 0, 0, 0);

    // table unit
    restart_job("table fetch", 3, P_TBL_STATE, TBL_FETCH, 0, 0);
    restart_job("table latch", 3, P_TBL_STATE, TBL_LATCH, 1, 0);
    restart_job("table wait for a buffer", 3, P_TBL_STATE, TBL_WAIT, 2, 0);
    restart_job("table constants", 3, P_TBL_STATE, TBL_CONST, 0, 0);
    restart_job("LO run", 3, P_TBL_RUN, 0, 0, 3);
    restart_job("HI_TW run", 3, P_TBL_RUN, 1, 1, 20);
    restart_job("HI_FAC run", 3, P_TBL_RUN, 2, 2, 0);
    restart_job("table flush", 3, P_TBL_STATE, TBL_FLUSH, 1, 0);
    restart_job("tbl_ready pending", 3, P_TBL_PENDING, 1, 0, 0);
  endtask

  initial begin
    string suite;
    int logn;
    int limbs;
    int inverse;
    int fault;
    if (!$value$plusargs("suite=%s", suite)) suite = "good";
    if (!$value$plusargs("logn=%d", logn)) logn = 10;
    if (!$value$plusargs("limbs=%d", limbs)) limbs = 3;
    if (!$value$plusargs("inverse=%d", inverse)) inverse = 0;
    if (!$value$plusargs("seed=%d", seed_base)) seed_base = 1;
    void'($value$plusargs("hold_min=%d", hold_min));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("latency=%d", prm_latency));
    void'($value$plusargs("stop_cycles=%d", stop_cycles));

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);
    if (!setup_idle) fail_msg("not idle after reset");

    case (suite)
      "good": begin
        run_job(logn, limbs, inverse, F_NONE, 0);
        run_job(logn, limbs, 1 - inverse, F_NONE, 0);
      end
      "fail": begin
        for (fault = F_Q_BIG; fault <= F_Q_HALF_MOD; fault++) begin
          if (fault == F_COMPOSITE) continue;
          run_job(logn, limbs, inverse, fault, 0);
          run_job(logn, limbs, inverse, fault, limbs - 1);
        end
        // the lowest failing limb wins over a lower check of a later limb
        prepare(logn, limbs, inverse);
        void'(sref_fault(F_PSI_MINUS_ONE, limbs / 2));
        void'(sref_fault(F_Q_BIG, limbs - 1));
        start_job();
        finish_job();
        // a good job afterwards
        run_job(logn, limbs, inverse, F_NONE, 0);
      end
      "composite": begin
        run_job(logn, limbs, inverse, F_COMPOSITE, limbs - 1);
        run_job(logn, limbs, 1 - inverse, F_COMPOSITE, 0);
      end
      "stop": begin
        stop_job(logn, limbs, 5);
        stop_job(logn, limbs, 60);
        stop_job(logn, limbs, 3000);
        stop_job(logn, limbs, 6000);
        stop_job(logn, limbs, 9000);
        run_job(logn, limbs, inverse, F_NONE, 0);
      end
      "restart": begin
        job_logn = logn;
        restart_suite();
      end
      default: fail_msg({"unknown suite ", suite});
    endcase

    wait_cycles(10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
