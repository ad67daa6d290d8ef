`include "frs_defs.vh"

module tb_intt;

  parameter LOG_N_MAX = 12;
  parameter NUM_BF = 8;

  localparam WORD_W = 36;
  localparam MAX_LIMBS = 8;
  localparam BURST_WORDS = 64;
  localparam LO = (LOG_N_MAX + 1) / 2;

  import "DPI-C" function int frs_ref_limb(
    input int slot,
    input int log_n,
    input int log_n_max,
    input int bits,
    input int pattern,
    input int seed
  );
  import "DPI-C" function longint unsigned frs_ref_const(
    input int slot,
    input int which
  );
  import "DPI-C" function longint unsigned frs_ref_input(
    input int slot,
    input int index
  );
  import "DPI-C" function longint unsigned frs_ref_expect(
    input int slot,
    input int index
  );

  // constants as the sequencer reads them from the constant RAM
  localparam int C_Q = 0;
  localparam int C_QINV = 1;
  localparam int C_ONE = 2;
  localparam int C_PSI_INV = 3;
  localparam int C_PSI_INV_HI = 4;
  localparam int C_NINV = 5;
  localparam int C_LAST_TW = 6;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   flush = 1'b0;
  logic [`FRS_LOGN_W-1:0] log_n = 5'd10;
  logic                   sb_start = 1'b0;
  logic                   sb_sel = 1'b0;
  logic [           35:0] sb_q = '0;
  logic [           35:0] sb_qinv = '0;
  logic [           35:0] sb_one = '0;
  logic [           35:0] sb_psi_inv = '0;
  logic [           35:0] sb_psi_inv_hi = '0;
  logic                   sb_busy;
  logic                   xf_start = 1'b0;
  logic                   xf_half = 1'b0;
  logic                   xf_sel = 1'b0;
  logic [           35:0] xf_q = '0;
  logic [           35:0] xf_qinv = '0;
  logic [           35:0] xf_ninv = '0;
  logic [           35:0] xf_last_tw = '0;
  logic                   xf_busy;
  logic [            3:0] bf_issued;
  logic                   ld_valid = 1'b0;
  logic                   ld_half = 1'b0;
  logic [  LOG_N_MAX-1:0] ld_addr = '0;
  logic [       4*36-1:0] ld_data = '0;
  logic                   ul_start = 1'b0;
  logic                   ul_half = 1'b0;
  logic                   ul_busy;
  logic [    LOG_N_MAX:0] ul_count;
  logic                   ul_valid;
  logic                   ul_ready = 1'b0;
  logic [       4*36-1:0] ul_data;

  always #1 clk = ~clk;

  frs_intt #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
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

  // settings
  int     log_n_min = 10;
  int     log_n_top = 10;
  int     limbs = 4;
  int     bits = 36;
  int     pattern = 2;
  int     ready_pct = 75;
  int     load_gap_pct = 10;
  int     load_latency = 8;
  int     do_flush = 0;
  int     seed = 1;
  longint watchdog = 3000000;

  // job state
  int     n_words;
  bit     sb_done             [MAX_LIMBS];
  bit     ld_done             [MAX_LIMBS];
  bit     xf_done             [MAX_LIMBS];
  bit     ul_started          [MAX_LIMBS];
  bit     ul_done             [MAX_LIMBS];
  longint xf_begin            [MAX_LIMBS];
  longint xf_cycles           [MAX_LIMBS];
  longint sb_cycles           [MAX_LIMBS];

  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;
  int     expected_checks = 0;
  bit     unloading = 1'b0;
  bit     checking = 1'b1;

  // butterfly issue statistics: idle cycles between the first and the last issue of a
  // transform are stage boundary cycles, because a stage itself must issue every cycle
  longint bf_total = 0;
  longint issue_cycles = 0;
  longint idle_cycles = 0;
  longint idle_run = 0;
  bit     issuing = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush) begin
      if (xf_start && !xf_busy) begin
        issuing  = 1'b0;
        idle_run = 0;
      end
      if (bf_issued != 0) begin
        if (bf_issued != NUM_BF) begin
          $error("bf_issued %0d, expected 0 or %0d", bf_issued, NUM_BF);
          errors++;
        end
        if (issuing) begin
          idle_cycles += idle_run;
        end
        issuing  = 1'b1;
        idle_run = 0;
        issue_cycles++;
        bf_total += bf_issued;
      end else begin
        idle_run++;
      end
      if (ul_valid && !unloading && checking) begin
        $error("ul_valid without an unload");
        errors++;
      end
    end
  end

  function automatic bit [35:0] limb_const(int limb, int which);
    return frs_ref_const(limb, which);
  endfunction

  // the agents drive at the falling edge with blocking assignments, and read outputs there,
  // which is what the design will sample at the next rising edge

  // seed build of limb i, once the transform that last used its buffer has ended
  task automatic seed_agent();
    for (int i = 0; i < limbs; i++) begin
      longint begin_cycle;
      while (!((i < 2 || xf_done[i-2]) && !sb_busy)) @(negedge clk);
      sb_sel        = i[0];
      sb_q          = limb_const(i, C_Q);
      sb_qinv       = limb_const(i, C_QINV);
      sb_one        = limb_const(i, C_ONE);
      sb_psi_inv    = limb_const(i, C_PSI_INV);
      sb_psi_inv_hi = limb_const(i, C_PSI_INV_HI);
      sb_start      = 1'b1;
      @(negedge clk);
      sb_start    = 1'b0;
      begin_cycle = cycle;
      while (sb_busy) @(negedge clk);
      sb_cycles[i] = cycle - begin_cycle;
      sb_done[i]   = 1'b1;
    end
  endtask

  // input words in 64-word bursts, each requested only below the load limit
  function automatic int load_limit(int i);
    if (i >= 2 && !ul_done[i-2]) begin
      return ul_started[i-2] ? int'(ul_count) : 0;
    end
    return n_words;
  endfunction

  task automatic load_agent();
    for (int i = 0; i < limbs; i++) begin
      int base = 0;
      while (!(i < 2 || xf_done[i-2])) @(negedge clk);
      while (base < n_words) begin
        while (base + BURST_WORDS > load_limit(i)) @(negedge clk);
        repeat ($urandom_range(load_latency)) @(negedge clk);
        for (int beat = 0; beat < BURST_WORDS / 4; beat++) begin
          while ($urandom_range(
              99
          ) < load_gap_pct) begin
            ld_valid = 1'b0;
            @(negedge clk);
          end
          for (int w = 0; w < 4; w++) begin
            ld_data[36*w+:36] = frs_ref_input(i, base + 4 * beat + w);
          end
          ld_valid = 1'b1;
          ld_half  = i[0];
          ld_addr  = LOG_N_MAX'(base + 4 * beat);
          @(negedge clk);
        end
        ld_valid = 1'b0;
        ld_data  = 'x;
        base += BURST_WORDS;
      end
      ld_done[i] = 1'b1;
    end
  endtask

  task automatic transform_agent();
    for (int i = 0; i < limbs; i++) begin
      while (!(ld_done[i] && sb_done[i] && (i == 0 || xf_done[i-1]) && !xf_busy)) @(negedge clk);
      xf_half    = i[0];
      xf_sel     = i[0];
      xf_q       = limb_const(i, C_Q);
      xf_qinv    = limb_const(i, C_QINV);
      xf_ninv    = limb_const(i, C_NINV);
      xf_last_tw = limb_const(i, C_LAST_TW);
      xf_start   = 1'b1;
      @(negedge clk);
      xf_start = 1'b0;
      xf_begin[i] = cycle;
      while (xf_busy) @(negedge clk);
      xf_cycles[i] = cycle - xf_begin[i];
      xf_done[i]   = 1'b1;
    end
  endtask

  task automatic unload_agent();
    for (int i = 0; i < limbs; i++) begin
      int beat = 0;
      while (!(xf_done[i] && !ul_busy)) @(negedge clk);
      ul_half   = i[0];
      ul_start  = 1'b1;
      unloading = 1'b1;
      @(negedge clk);
      ul_start = 1'b0;
      ul_started[i] = 1'b1;
      while (beat < n_words / 4) begin
        ul_ready = ($urandom_range(99) < ready_pct);
        if (ul_valid && ul_ready) begin
          for (int w = 0; w < 4; w++) begin
            longint unsigned want = frs_ref_expect(i, 4 * beat + w);
            logic [35:0] got = ul_data[36*w+:36];
            checks++;
            if (got !== want[35:0]) begin
              errors++;
              if (errors < 20) begin
                $error("limb %0d word %0d: got %0h, expected %0h", i, 4 * beat + w, got, want);
              end
            end
          end
          beat++;
        end
        @(negedge clk);
      end
      ul_ready = 1'b0;
      while (ul_busy) @(negedge clk);
      unloading  = 1'b0;
      ul_done[i] = 1'b1;
    end
  endtask

  task automatic clear_job();
    for (int i = 0; i < MAX_LIMBS; i++) begin
      sb_done[i]    = 1'b0;
      ld_done[i]    = 1'b0;
      xf_done[i]    = 1'b0;
      ul_started[i] = 1'b0;
      ul_done[i]    = 1'b0;
    end
  endtask

  task automatic prepare_job(int ln, int job);
    log_n   = ln[4:0];
    n_words = 1 << ln;
    clear_job();
    for (int i = 0; i < limbs; i++) begin
      int limb_bits = (bits == 0) ? ((i % 2 == 0) ? 36 : 18) : bits;
      int limb_pattern = (pattern == 3) ? (i % 3) : pattern;
      if (frs_ref_limb(
              i, ln, LOG_N_MAX, limb_bits, limb_pattern, seed * 1000 + job * 16 + i
          ) != 0) begin
        $error("reference model failed for limb %0d", i);
        errors++;
      end
      $display("limb %0d: N = 2^%0d, q = %0h, pattern %0d", i, ln, limb_const(i, C_Q),
               limb_pattern);
    end
  endtask

  task automatic run_job(int ln, int job);
    longint job_begin;
    longint bf_before = bf_total;
    longint issue_before = issue_cycles;
    longint idle_before = idle_cycles;
    longint period_sum = 0;
    longint xf_sum = 0;
    longint sb_max = 0;

    prepare_job(ln, job);
    @(negedge clk);
    job_begin = cycle;
    fork
      seed_agent();
      load_agent();
      transform_agent();
      unload_agent();
    join
    expected_checks += limbs * n_words;

    for (int i = 0; i < limbs; i++) begin
      xf_sum += xf_cycles[i];
      if (sb_cycles[i] > sb_max) begin
        sb_max = sb_cycles[i];
      end
    end
    if (bf_total - bf_before != longint'(limbs) * ln * (n_words / 2)) begin
      $error("%0d butterflies issued, expected %0d", bf_total - bf_before,
             longint'(limbs) * ln * (n_words / 2));
      errors++;
    end
    if (issue_cycles - issue_before != longint'(limbs) * ln * (n_words / (2 * NUM_BF))) begin
      $error("butterflies issued over %0d cycles, expected %0d", issue_cycles - issue_before,
             longint'(limbs) * ln * (n_words / (2 * NUM_BF)));
      errors++;
    end
    for (int i = 1; i < limbs; i++) begin
      period_sum += xf_begin[i] - xf_begin[i-1];
    end
    $display(
        "N = 2^%0d, NUM_BF %0d, LOG_N_MAX %0d, %0d limbs: %0.2f butterflies a cycle within a stage, %0.1f idle cycles per stage boundary, %0d cycles per limb (transform), %0d cycles between limb starts, seed build %0d cycles, job %0d cycles",
        ln, NUM_BF, LOG_N_MAX, limbs,
        real'(bf_total - bf_before) / real'(issue_cycles - issue_before),
        real'(idle_cycles - idle_before) / real'(limbs * (ln - 1)), xf_sum / limbs,
        (limbs > 1) ? period_sum / (limbs - 1) : 0, sb_max, cycle - job_begin);
  endtask

  // flush in the middle of a job, then the engine must come back idle
  task automatic run_flush(int ln);
    limbs = 3;
    prepare_job(ln, 99);
    checking = 1'b0;
    fork
      begin
        fork
          seed_agent();
          load_agent();
          transform_agent();
          unload_agent();
        join
      end
      begin
        while (!xf_busy) @(negedge clk);
        repeat ($urandom_range(3 * n_words / (2 * NUM_BF))) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    sb_start = 1'b0;
    xf_start = 1'b0;
    ul_start = 1'b0;
    ld_valid = 1'b0;
    ul_ready = 1'b0;
    flush    = 1'b1;
    if (!xf_busy) begin
      $error("flush came after the transform had ended");
      errors++;
    end
    if (dut.valid_line_reg == 0) begin
      $error("no butterfly in flight when the flush came");
      errors++;
    end
    repeat (3) @(negedge clk);
    flush = 1'b0;

    // the lane multipliers drain what they hold, and none of it is written
    repeat (40) begin
      @(negedge clk);
      if (dut.u_poly_buf.xf_wr_en !== 1'b0) begin
        $error("transform write to the polynomial buffer after the flush");
        errors++;
      end
    end
    if (sb_busy || xf_busy || ul_busy || ul_valid || bf_issued != 0) begin
      $error("engine not idle after flush");
      errors++;
    end
    unloading = 1'b0;
    checking  = 1'b1;
    $display("flush during a transform left the engine idle at cycle %0d", cycle);
  endtask

  initial begin
    seed = int'($urandom_range(1000000));
    void'($value$plusargs("log_n_min=%d", log_n_min));
    void'($value$plusargs("log_n_max=%d", log_n_top));
    void'($value$plusargs("limbs=%d", limbs));
    void'($value$plusargs("bits=%d", bits));
    void'($value$plusargs("pattern=%d", pattern));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("load_gap_pct=%d", load_gap_pct));
    void'($value$plusargs("load_latency=%d", load_latency));
    void'($value$plusargs("flush=%d", do_flush));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (limbs > MAX_LIMBS) begin
      limbs = MAX_LIMBS;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (do_flush != 0) begin
      automatic int saved = limbs;
      run_flush(log_n_min);
      limbs = saved;
    end

    for (int ln = log_n_min; ln <= log_n_top; ln++) begin
      run_job(ln, ln);
    end

    repeat (8) @(posedge clk);
    if (errors == 0 && checks > 0 && checks == expected_checks) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors, %0d of %0d words checked", errors, checks, expected_checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #1;
    while (cycle < watchdog) @(posedge clk);
    $error("watchdog expired after %0d cycles", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
