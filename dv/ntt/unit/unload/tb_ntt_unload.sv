`include "frs_ntt_defs.vh"

module tb_ntt_unload;

  parameter LOG_N_MAX = 17;
  parameter NUM_LANES = 16;

  localparam RES_W = `FRS_NTT_RES_W;
  localparam EXP_W = `FRS_NTT_EXP_W;
  localparam GROUPS = NUM_LANES / 4;
  localparam LAT = `FRS_NTT_TW_LAT;
  localparam longint unsigned SCR_BASE = 64'h12_3456_7000;
  localparam longint unsigned DST_BASE = 64'h80_0000_0000 - (64'd8 << (LOG_N_MAX + 2));
  localparam longint WATCHDOG = 4000000;

  import "DPI-C" function longint unsigned frs_ntt_ref_prime(
    input int unsigned seed,
    input int log_n
  );
  import "DPI-C" function longint unsigned frs_ntt_ref_psi(
    input longint unsigned q,
    input int log_n,
    input int unsigned seed
  );
  import "DPI-C" function longint unsigned frs_ntt_ref_qinv(input longint unsigned q);
  import "DPI-C" function longint unsigned frs_ntt_ref_entry(
    input longint unsigned q,
    input longint unsigned psi,
    input int log_n,
    input int inverse,
    input int kind,
    input int unsigned index
  );
  import "DPI-C" function longint unsigned frs_ntt_ref_lookup(
    input longint unsigned q,
    input longint unsigned psi,
    input int log_n,
    input int inverse,
    input int factor,
    input longint unsigned exp
  );
  import "DPI-C" function longint unsigned frs_ntt_ref_scale(
    input longint unsigned q,
    input longint unsigned psi,
    input int log_n,
    input int inverse,
    input int unsigned column,
    input int unsigned row,
    input longint unsigned coef
  );

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   stop = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // twiddle unit
  logic [`FRS_NTT_LOGN_W-1:0] log_n = '0;
  logic tbl_we = 1'b0;
  logic tbl_buf = 1'b0;
  logic [1:0] tbl_kind = '0;
  logic [`FRS_NTT_TBL_IDX_W-1:0] tbl_index = '0;
  logic [RES_W-1:0] tbl_data = '0;
  logic tbl_ready = 1'b0;
  logic tbl_ready_buf = 1'b0;
  logic tbl_release = 1'b0;
  logic tbl_release_buf = 1'b0;
  logic [2*RES_W-1:0] buf_q;
  logic [2*RES_W-1:0] buf_qinv;
  logic tw_req_valid = 1'b0;
  logic tw_req_buf = 1'b0;
  logic [EXP_W-1:0] tw_req_exp = '0;
  logic tw_out_valid;
  logic [RES_W-1:0] tw_out;

  // the factor port is shared by the bench and the unload path
  logic tb_fac_valid = 1'b0;
  logic tb_fac_buf = 1'b0;
  logic [4*EXP_W-1:0] tb_fac_exp = '0;
  logic ul_fac_valid;
  logic ul_fac_buf;
  logic [4*EXP_W-1:0] ul_fac_exp;
  logic fac_out_valid;
  logic [4*RES_W-1:0] fac_out;
  logic [LAT-1:0] tb_fac_pipe = '0;

  always @(posedge clk) tb_fac_pipe <= {tb_fac_pipe[LAT-2:0], tb_fac_valid};

  frs_ntt_twiddle #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_twiddle (
      .clk            (clk),
      .rst_n          (rst_n),
      .log_n          (log_n),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (tbl_release),
      .tbl_release_buf(tbl_release_buf),
      .buf_q          (buf_q),
      .buf_qinv       (buf_qinv),
      .tw_req_valid   (tw_req_valid),
      .tw_req_buf     (tw_req_buf),
      .tw_req_exp     (tw_req_exp),
      .tw_out_valid   (tw_out_valid),
      .tw_out         (tw_out),
      .fac_req_valid  (tb_fac_valid || ul_fac_valid),
      .fac_req_buf    (tb_fac_valid ? tb_fac_buf : ul_fac_buf),
      .fac_req_exp    (tb_fac_valid ? tb_fac_exp : ul_fac_exp),
      .fac_out_valid  (fac_out_valid),
      .fac_out        (fac_out)
  );

  // unload path
  logic ul_valid = 1'b0;
  logic ul_ready;
  logic [RES_W*NUM_LANES-1:0] ul_word = '0;
  logic ul_first = 1'b0;
  logic ul_last = 1'b0;
  logic ul_inverse = 1'b0;
  logic ul_pass = 1'b0;
  logic [`FRS_NTT_LOGN_W-1:0] ul_log_n = '0;
  logic [`FRS_NTT_LIMB_W-1:0] ul_limb = '0;
  logic [7:0] ul_index = '0;
  logic [`FRS_NTT_AXI_AW-1:0] ul_wr_base = '0;
  logic wr_valid;
  logic wr_ready = 1'b0;
  logic [`FRS_NTT_AXI_DW-1:0] wr_data;
  logic wr_last;
  logic [`FRS_NTT_AXI_AW-1:0] wr_addr;
  logic [`FRS_NTT_LIMB_W-1:0] wr_limb;
  logic [`FRS_NTT_PHASE_W-1:0] wr_phase;
  logic ul_idle;

  frs_ntt_unload #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .ul_valid     (ul_valid),
      .ul_ready     (ul_ready),
      .ul_word      (ul_word),
      .ul_first     (ul_first),
      .ul_last      (ul_last),
      .ul_inverse   (ul_inverse),
      .ul_pass      (ul_pass),
      .ul_log_n     (ul_log_n),
      .ul_limb      (ul_limb),
      .ul_index     (ul_index),
      .ul_wr_base   (ul_wr_base),
      .fac_req_valid(ul_fac_valid),
      .fac_req_buf  (ul_fac_buf),
      .fac_req_exp  (ul_fac_exp),
      .fac_out_valid(fac_out_valid && !tb_fac_pipe[LAT-1]),
      .fac_out      (fac_out),
      .buf_q        (buf_q),
      .buf_qinv     (buf_qinv),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_addr      (wr_addr),
      .wr_limb      (wr_limb),
      .wr_phase     (wr_phase),
      .ul_idle      (ul_idle)
  );

  // contents of the two table buffers
  longint unsigned buf_q_ref[2];
  longint unsigned buf_psi_ref[2];
  int buf_log_ref[2];
  int buf_inv_ref[2];

  int errors = 0;
  int lookups = 0;
  int words_checked = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endtask

  // inputs change on the falling edge and are sampled on the rising one
  task automatic write_entry(input int buffer, input int kind, input int index,
                             input longint unsigned value);
    tbl_we    = 1'b1;
    tbl_buf   = buffer[0];
    tbl_kind  = kind[1:0];
    tbl_index = index[`FRS_NTT_TBL_IDX_W-1:0];
    tbl_data  = value[RES_W-1:0];
    @(negedge clk);
  endtask

  task automatic load_tables(input int buffer, input longint unsigned q, input longint unsigned psi,
                             input int job_log_n, input int inverse);
    int split = (job_log_n + 2) / 2;
    @(negedge clk);
    tbl_release     = 1'b1;
    tbl_release_buf = buffer[0];
    @(negedge clk);
    tbl_release = 1'b0;
    log_n       = job_log_n[`FRS_NTT_LOGN_W-1:0];
    for (int k = 0; k < (1 << split); k++) begin
      write_entry(buffer, `FRS_NTT_TBL_LO, k, frs_ntt_ref_entry(q, psi, job_log_n, inverse, 0, k));
    end
    for (int k = 0; k < (1 << (job_log_n + 1 - split)); k++) begin
      write_entry(buffer, `FRS_NTT_TBL_HI_TW, k, frs_ntt_ref_entry(q, psi, job_log_n, inverse, 1, k
                  ));
      write_entry(buffer, `FRS_NTT_TBL_HI_FAC, k, frs_ntt_ref_entry(q, psi, job_log_n, inverse, 2, k
                  ));
    end
    write_entry(buffer, `FRS_NTT_TBL_CONST, 0, q);
    write_entry(buffer, `FRS_NTT_TBL_CONST, 1, frs_ntt_ref_qinv(q));
    tbl_we        = 1'b0;
    tbl_ready     = 1'b1;
    tbl_ready_buf = buffer[0];
    @(negedge clk);
    tbl_ready = 1'b0;
    buf_q_ref[buffer] = q;
    buf_psi_ref[buffer] = psi;
    buf_log_ref[buffer] = job_log_n;
    buf_inv_ref[buffer] = inverse;
  endtask

  // lookup checks on both ports
  typedef struct {
    longint unsigned value[4];
    longint cycle;
  } lookup_t;

  lookup_t tw_pending [$];
  lookup_t fac_pending[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (tw_out_valid) begin
        if (tw_pending.size() == 0) begin
          fail("stage twiddle value without a request");
        end else begin
          automatic lookup_t entry = tw_pending.pop_front();
          if (cycle - entry.cycle != LAT)
            fail($sformatf("stage twiddle after %0d cycles", cycle - entry.cycle));
          if (tw_out !== entry.value[0][RES_W-1:0])
            fail($sformatf("stage twiddle %0h, expected %0h", tw_out, entry.value[0]));
          lookups++;
        end
      end
      if (fac_out_valid && tb_fac_pipe[LAT-1]) begin
        if (fac_pending.size() == 0) begin
          fail("factors without a request");
        end else begin
          automatic lookup_t entry = fac_pending.pop_front();
          if (cycle - entry.cycle != LAT)
            fail($sformatf("factors after %0d cycles", cycle - entry.cycle));
          for (int k = 0; k < 4; k++) begin
            if (fac_out[RES_W*k+:RES_W] !== entry.value[k][RES_W-1:0])
              fail($sformatf(
                   "factor %0d is %0h, expected %0h", k, fac_out[RES_W*k+:RES_W], entry.value[k]));
          end
          lookups++;
        end
      end
      if (tw_req_valid) begin
        automatic lookup_t entry;
        automatic int b = tw_req_buf;
        entry.cycle = cycle;
        entry.value[0] = frs_ntt_ref_lookup(buf_q_ref[b], buf_psi_ref[b], buf_log_ref[b],
                                            buf_inv_ref[b], 0, tw_req_exp);
        tw_pending.push_back(entry);
      end
      if (tb_fac_valid) begin
        automatic lookup_t entry;
        automatic int b = tb_fac_buf;
        entry.cycle = cycle;
        for (int k = 0; k < 4; k++) begin
          entry.value[k] = frs_ntt_ref_lookup(
            buf_q_ref[b],
            buf_psi_ref[b],
            buf_log_ref[b],
            buf_inv_ref[b],
            1,
            tb_fac_exp[EXP_W*k+:EXP_W]
          );
        end
        fac_pending.push_back(entry);
      end
    end
  end

  // exponents: the edges of the job's range and anything in 18 bits
  function automatic logic [EXP_W-1:0] pick_exp(input int job_log_n);
    longint unsigned two_n = 64'd2 << job_log_n;
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return two_n[EXP_W-1:0];
      2: return EXP_W'(two_n - 1);
      3: return EXP_W'(two_n / 2);
      default: return EXP_W'($urandom);
    endcase
  endfunction

  task automatic check_lookups(input int buffer, input int count);
    @(negedge clk);
    for (int k = 0; k < count; k++) begin
      tw_req_valid = ($urandom_range(3) != 0);
      tw_req_buf   = buffer[0];
      tw_req_exp   = pick_exp(buf_log_ref[buffer]);
      tb_fac_valid = ($urandom_range(3) != 0);
      tb_fac_buf   = buffer[0];
      for (int j = 0; j < 4; j++) tb_fac_exp[EXP_W*j+:EXP_W] = pick_exp(buf_log_ref[buffer]);
      @(negedge clk);
    end
    tw_req_valid = 1'b0;
    tb_fac_valid = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    if (tw_pending.size() != 0 || fac_pending.size() != 0)
      fail($sformatf("%0d lookups missing", tw_pending.size() + fac_pending.size()));
    tw_pending.delete();
    fac_pending.delete();
  endtask

  // write engine model: every word written once at its expected address
  typedef struct {
    longint unsigned value;
    int limb;
    int phase;
  } word_t;

  word_t expected[longint unsigned];
  int wr_ready_pct = 100;
  int beat_count = 0;
  longint unsigned segment_addr = 0;
  int segment_limb = 0;
  int segment_phase = 0;
  longint beats_seen = 0;
  longint first_beat = -1;
  longint last_beat = -1;

  always @(negedge clk) begin
    wr_ready = ($urandom_range(99) < wr_ready_pct);
  end

  // word handshake as seen on the last rising edge
  logic ul_took = 1'b0;

  always @(posedge clk) ul_took <= ul_valid && ul_ready;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      beat_count = 0;
    end else if (wr_valid && wr_ready) begin
      if (beat_count == 0) begin
        segment_addr  = wr_addr;
        segment_limb  = wr_limb;
        segment_phase = wr_phase;
        if (wr_addr % (8 * NUM_LANES) != 0) fail($sformatf("segment at %0h not aligned", wr_addr));
      end else if (wr_addr != segment_addr || wr_limb != segment_limb
                   || wr_phase != segment_phase) begin
        fail($sformatf("beat %0d of the segment at %0h names %0h", beat_count, segment_addr, wr_addr
             ));
      end
      if (wr_last != (beat_count == GROUPS - 1))
        fail($sformatf(
             "wr_last %0b on beat %0d of the segment at %0h", wr_last, beat_count, segment_addr));
      for (int k = 0; k < 4; k++) begin
        automatic longint unsigned addr = segment_addr + 8 * (4 * beat_count + k);
        automatic logic [63:0] value = wr_data[64*k+:64];
        if (!expected.exists(addr)) begin
          fail($sformatf("unexpected write of %0h at %0h", value, addr));
        end else begin
          automatic word_t want = expected[addr];
          if (value !== want.value || wr_limb != want.limb || wr_phase != want.phase)
            fail($sformatf(
                 "at %0h: %0h limb %0d phase %0d, expected %0h limb %0d phase %0d",
                 addr,
                 value,
                 wr_limb,
                 wr_phase,
                 want.value,
                 want.limb,
                 want.phase
                 ));
          expected.delete(addr);
          words_checked++;
        end
      end
      beat_count = (beat_count == GROUPS - 1) ? 0 : beat_count + 1;
      beats_seen++;
      if (first_beat < 0) first_beat = cycle;
      last_beat = cycle;
    end
  end

  // batch driver
  int gap_pct = 0;
  bit abort_batch = 1'b0;

  function automatic int log_rows(input int inverse, input int pass, input int job_log_n);
    int ceil_half = (job_log_n + 1) / 2;
    int floor_half = job_log_n / 2;
    if (pass == 0) return inverse ? floor_half : ceil_half;
    return inverse ? ceil_half : floor_half;
  endfunction

  task automatic send_batch(input int inverse, input int pass, input int job_log_n, input int limb,
                            input int index, input longint unsigned base);
    int rows = 1 << log_rows(inverse, pass, job_log_n);
    int cols = 1 << (job_log_n - log_rows(inverse, pass, job_log_n));
    int buffer = limb % 2;
    longint unsigned q = buf_q_ref[buffer];
    for (int r = 0; r < rows && !abort_batch; r++) begin
      logic [RES_W*NUM_LANES-1:0] word;
      for (int j = 0; j < NUM_LANES; j++) begin
        longint unsigned coef = {$urandom, $urandom} % q;
        int column = index * NUM_LANES + j;
        word_t want;
        longint unsigned addr;
        word[RES_W*j+:RES_W] = coef[RES_W-1:0];
        want.limb = limb;
        want.phase = pass + 1;
        if (pass == 0) begin
          addr = base + 8 * (longint'(column) * rows + r);
          want.value =
              frs_ntt_ref_scale(q, buf_psi_ref[buffer], job_log_n, inverse, column, r, coef);
        end else begin
          addr = base + 8 * (longint'(r) * cols + column);
          want.value = coef;
        end
        if (expected.exists(addr)) fail($sformatf("bench expects two words at %0h", addr));
        expected[addr] = want;
      end
      while (gap_pct > 0 && $urandom_range(
          99
      ) < gap_pct) begin
        ul_valid = 1'b0;
        ul_word  = 'x;
        @(negedge clk);
      end
      ul_valid   = 1'b1;
      ul_word    = word;
      ul_first   = (r == 0);
      ul_last    = (r == rows - 1);
      ul_inverse = inverse[0];
      ul_pass    = pass[0];
      ul_log_n   = job_log_n[`FRS_NTT_LOGN_W-1:0];
      ul_limb    = limb[`FRS_NTT_LIMB_W-1:0];
      ul_index   = index[7:0];
      ul_wr_base = base[`FRS_NTT_AXI_AW-1:0];
      @(negedge clk);
      while (!ul_took && !abort_batch) @(negedge clk);
    end
    ul_valid = 1'b0;
    ul_word  = 'x;
  endtask

  task automatic drain(input string what);
    longint start = cycle;
    while ((expected.size() != 0 || !ul_idle) && cycle - start < 200000) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%s: %0d words never written", what, expected.size()));
    if (!ul_idle) fail($sformatf("%s: unload not idle", what));
    expected.delete();
  endtask

  // one pass of a limb over the given batches
  task automatic run_pass(input int inverse, input int pass, input int job_log_n, input int limb,
                          input int first_index, input int last_index, input int stride);
    int batches = (1 << (job_log_n - log_rows(inverse, pass, job_log_n))) / NUM_LANES;
    longint unsigned base = (pass == 0) ? SCR_BASE : DST_BASE + (longint'(8) << job_log_n) * limb;
    for (int b = first_index; b <= last_index && b < batches; b += stride) begin
      send_batch(inverse, pass, job_log_n, limb, b, base);
    end
    drain(
        $sformatf(
        "logN %0d %s pass %0d limb %0d", job_log_n, inverse ? "inverse" : "forward", pass + 1, limb
        ));
    $display("%0d: logN %0d %s pass %0d limb %0d done, %0d words checked", cycle, job_log_n,
             inverse ? "inverse" : "forward", pass + 1, limb, words_checked);
  endtask

  function automatic int batch_count(input int inverse, input int pass, input int job_log_n);
    return (1 << (job_log_n - log_rows(inverse, pass, job_log_n))) / NUM_LANES;
  endfunction

  // full-rate pass 1: measured beats per cycle with no gap and no back pressure
  task automatic measure_rate(input int inverse, input int job_log_n, input int batches);
    real rate;
    gap_pct      = 0;
    wr_ready_pct = 100;
    beats_seen   = 0;
    first_beat   = -1;
    run_pass(inverse, 0, job_log_n, 0, 0, batches - 1, 1);
    rate = real'(beats_seen) / real'(last_beat - first_beat + 1);
    $display(
        "pass-1 unload rate at %0d lanes, logN %0d, %0d batches: %0d beats in %0d cycles (%.3f a cycle)",
        NUM_LANES, job_log_n, batches, beats_seen, last_beat - first_beat + 1, rate);
    if (rate < 0.95) fail($sformatf("pass-1 unload rate %.3f below 0.95 beats a cycle", rate));
  endtask

  // stop in the middle of a pass-1 batch
  task automatic stop_test(input int job_log_n);
    int wait_cycles = $urandom_range(400, 20);
    gap_pct      = 10;
    wr_ready_pct = 60;
    @(negedge clk);
    fork
      send_batch(0, 0, job_log_n, 0, 0, SCR_BASE);
      begin
        repeat (wait_cycles) @(negedge clk);
        abort_batch = 1'b1;
        stop = 1'b1;
        @(negedge clk);
        expected.delete();
        if (!ul_idle) fail("unload not idle one cycle after stop");
        repeat (3) begin
          if (wr_valid) fail("write beat offered while stopped");
          @(negedge clk);
        end
        stop = 1'b0;
      end
    join
    abort_batch = 1'b0;
    repeat (2 * LAT + 20) @(negedge clk);
    if (!ul_idle) fail("unload not idle after stop");
    run_pass(0, 0, job_log_n, 0, 0, 0, 1);
  endtask

  initial begin
    longint unsigned q_a;
    longint unsigned q_b;
    int small_log;
    int odd_log;

    small_log = `FRS_NTT_LOGN_MIN;
    odd_log = (LOG_N_MAX % 2 == 1) ? LOG_N_MAX : LOG_N_MAX - 1;

    q_a = frs_ntt_ref_prime(1, LOG_N_MAX);
    q_b = frs_ntt_ref_prime(2, LOG_N_MAX);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // forward job at the largest size, limbs 0 and 1
    load_tables(0, q_a, frs_ntt_ref_psi(q_a, LOG_N_MAX, 1), LOG_N_MAX, 0);
    load_tables(1, q_b, frs_ntt_ref_psi(q_b, LOG_N_MAX, 2), LOG_N_MAX, 0);
    check_lookups(0, 3000);
    check_lookups(1, 3000);
    measure_rate(0, LOG_N_MAX, 3);
    gap_pct      = 20;
    wr_ready_pct = 70;
    run_pass(0, 1, LOG_N_MAX, 0, 0, 1, 1);
    run_pass(0, 0, LOG_N_MAX, 1, batch_count(0, 0, LOG_N_MAX) - 2, 255, 1);
    run_pass(0, 1, LOG_N_MAX, 1, batch_count(0, 1, LOG_N_MAX) - 1, 255, 1);

    // inverse job at the largest size
    load_tables(0, q_b, frs_ntt_ref_psi(q_b, LOG_N_MAX, 3), LOG_N_MAX, 1);
    load_tables(1, q_a, frs_ntt_ref_psi(q_a, LOG_N_MAX, 4), LOG_N_MAX, 1);
    check_lookups(0, 2000);
    check_lookups(1, 2000);
    measure_rate(1, LOG_N_MAX, 2);
    gap_pct      = 30;
    wr_ready_pct = 50;
    run_pass(1, 0, LOG_N_MAX, 1, 1, 255, 7);
    run_pass(1, 1, LOG_N_MAX, 1, 0, 0, 1);

    // batches of both passes back to back, without waiting for the unit to
    // drain: pass 2 of limb 0 into pass 1 of limb 1 as the core sends them,
    // and a pass-2 batch right behind pass-1 tiles, which must wait for them
    gap_pct      = 0;
    wr_ready_pct = 75;
    send_batch(1, 1, LOG_N_MAX, 0, 1, DST_BASE);
    send_batch(1, 0, LOG_N_MAX, 1, 2, SCR_BASE);
    send_batch(1, 0, LOG_N_MAX, 1, 3, SCR_BASE);
    send_batch(1, 1, LOG_N_MAX, 1, 0, DST_BASE + (longint'(8) << LOG_N_MAX));
    drain("passes back to back");
    $display("%0d: passes back to back done, %0d words checked", cycle, words_checked);

    // inverse at logN 10 over the tables of logN LOG_N_MAX: every
    // exponent must be reduced mod 2N, as stale entries sit above the new tables
    load_tables(0, q_a, frs_ntt_ref_psi(q_a, small_log, 5), small_log, 1);
    check_lookups(0, 3000);
    gap_pct      = 10;
    wr_ready_pct = 80;
    run_pass(1, 0, small_log, 0, 0, 255, 1);
    run_pass(1, 1, small_log, 0, 0, 255, 1);

    // forward at an odd logN, whole passes
    load_tables(1, q_b, frs_ntt_ref_psi(q_b, odd_log, 6), odd_log, 0);
    check_lookups(1, 1000);
    gap_pct      = 5;
    wr_ready_pct = 90;
    run_pass(0, 0, odd_log, 1, 0, 255, 3);
    run_pass(0, 1, odd_log, 1, 0, 255, 5);

    // stop, then a clean batch
    load_tables(0, q_a, frs_ntt_ref_psi(q_a, small_log, 7), small_log, 0);
    stop_test(small_log);
    stop_test(small_log);

    $display("unload bench, LOG_N_MAX %0d, %0d lanes: %0d lookups, %0d words checked", LOG_N_MAX,
             NUM_LANES, lookups, words_checked);
    if (errors == 0 && lookups > 0 && words_checked > 0) begin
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
