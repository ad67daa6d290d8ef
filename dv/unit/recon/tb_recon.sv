`include "frs_defs.vh"

module tb_recon;

  parameter int L_MAX = 24;

  localparam int VAL_W = L_MAX * 36;
  localparam int K_W = `FRS_K_W;
  localparam int CR_DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam int CA_W = $clog2(CR_DEPTH);
  localparam int INV_BASE = `FRS_CR_INV_BASE(L_MAX);

  import "DPI-C" function int rm_build(
    input int seed,
    input int level,
    input int level_max,
    input int tile_count,
    input int is_signed,
    input int mix,
    input int target
  );
  import "DPI-C" function longint unsigned rm_q(input int i);
  import "DPI-C" function longint unsigned rm_qinv(input int i);
  import "DPI-C" function longint unsigned rm_k(input int i);
  import "DPI-C" function longint unsigned rm_qbig(input int m);
  import "DPI-C" function longint unsigned rm_half(input int m);
  import "DPI-C" function longint unsigned rm_const(input int addr);
  import "DPI-C" function longint unsigned rm_res(
    input int c,
    input int i
  );
  import "DPI-C" function longint unsigned rm_word(
    input int c,
    input int w
  );
  import "DPI-C" function int rm_qbits();
  import "DPI-C" function int rm_neg_count();
  import "DPI-C" function int rm_small_count();

  // moduli mixes of the model
  localparam int MIX_LARGE = 0;
  localparam int MIX_MIXED = 1;
  localparam int MIX_SMALL = 2;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 flush = 1'b0;
  logic                 rc_start = 1'b0;
  logic [          4:0] rc_lvl = 5'd1;
  logic [          8:0] rc_tiles = 9'd0;
  logic                 rc_signed = 1'b0;
  logic [          3:0] rc_words = 4'd1;
  logic [ L_MAX*36-1:0] job_q = '0;
  logic [ L_MAX*36-1:0] job_qinv = '0;
  logic [L_MAX*K_W-1:0] job_k = '0;
  logic [ L_MAX*36-1:0] job_qbig = '0;
  logic [ L_MAX*36-1:0] job_half = '0;
  logic                 tw_valid = 1'b0;
  logic                 tw_half = 1'b0;
  logic [          4:0] tw_row = '0;
  logic [          7:0] tw_col = '0;
  logic [     4*36-1:0] tw_data = '0;
  logic                 tw_row_done = 1'b0;
  logic                 po_ready = 1'b0;
  wire                  tb_release;
  wire                  tb_release_half;
  wire                  gc_rd_en;
  wire  [     CA_W-1:0] gc_rd_addr;
  logic [         39:0] gc_rd_data;
  wire                  dig_rd_en;
  wire                  dig_rd_half;
  wire  [          4:0] dig_rd_row;
  wire  [          3:0] dig_rd_group;
  wire  [    16*36-1:0] dig_rd_data;
  wire  [          1:0] dig_full;
  wire                  dig_release;
  wire                  dig_release_half;
  wire                  pk_valid;
  wire                  pk_ready;
  wire  [    VAL_W-1:0] pk_value;
  wire                  pk_neg;
  wire                  rc_done;
  wire                  po_valid;
  wire  [        255:0] po_data;

  always #1 clk = ~clk;

  frs_garner #(
      .L_MAX(L_MAX)
  ) u_garner (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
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
      .gc_rd_data      (gc_rd_data),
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
      .flush           (flush),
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
      .flush   (flush),
      .rc_words(rc_words),
      .pk_valid(pk_valid),
      .pk_ready(pk_ready),
      .pk_value(pk_value),
      .pk_neg  (pk_neg),
      .po_valid(po_valid),
      .po_ready(po_ready),
      .po_data (po_data)
  );

  // slot constant RAM, unknown data outside the read slot
  logic [39:0] cram[CR_DEPTH];
  logic [39:0] cram_d1_reg;
  logic [39:0] cram_d2_reg;

  always @(posedge clk) begin
    cram_d1_reg <= gc_rd_en ? cram[gc_rd_addr] : 'x;
    cram_d2_reg <= cram_d1_reg;
  end

  assign gc_rd_data = cram_d2_reg;

  // bookkeeping
  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;
  int     job_index = 0;
  int     model_seed = 1;
  bit     job_active = 1'b0;
  bit     abort = 1'b0;
  int     cur_lvl = 1;
  int     cur_tiles = 0;
  int     cur_words = 1;
  int     beats_expected = 0;
  int     beats_seen = 0;
  int     pk_seen = 0;
  int     done_seen = 0;
  int     tb_rel_seen = 0;
  int     dig_rel_seen = 0;
  longint last_beat_cycle = 0;
  bit     half_free           [2];
  longint free_cycle          [2];
  int     ready_pct = 100;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) po_ready <= ($urandom_range(99) < ready_pct);

  // output scoreboard and protocol counters
  always @(posedge clk) begin
    if (rst_n && job_active && !flush) begin
      if (po_valid && po_ready) begin
        if (beats_seen >= beats_expected) begin
          fail($sformatf("beat %0d beyond the %0d expected", beats_seen, beats_expected));
        end else begin
          for (int k = 0; k < 4; k++) begin
            automatic int index = 4 * beats_seen + k;
            automatic int coef = index / cur_words;
            automatic int word = index % cur_words;
            automatic longint unsigned expected = rm_word(coef, word);
            checks++;
            if (po_data[64*k+:64] !== expected) begin
              fail($sformatf(
                   "L=%0d coefficient %0d word %0d: got %016h expected %016h",
                   cur_lvl,
                   coef,
                   word,
                   po_data[64*k+:64],
                   expected
                   ));
            end
          end
        end
        beats_seen++;
        last_beat_cycle = cycle;
      end
      if (pk_valid && pk_ready) begin
        pk_seen++;
      end
      if (rc_done) begin
        done_seen++;
        checks++;
        if (pk_seen != cur_tiles * 256) begin
          fail($sformatf("rc_done after %0d of %0d coefficients", pk_seen, cur_tiles * 256));
        end
      end
      if (tb_release) begin
        checks++;
        if (tb_release_half !== tb_rel_seen[0]) begin
          fail($sformatf("tile release %0d names half %0d", tb_rel_seen, tb_release_half));
        end
        half_free[tb_release_half]  = 1'b1;
        free_cycle[tb_release_half] = cycle;
        tb_rel_seen++;
      end
      if (dig_release) begin
        dig_rel_seen++;
      end
      if (gc_rd_en) begin
        checks++;
        if (gc_rd_addr < INV_BASE || gc_rd_addr >= INV_BASE + cur_lvl * (cur_lvl - 1) / 2) begin
          fail($sformatf("constant read at %0d outside the inverses", gc_rd_addr));
        end
      end
    end
  end

  // read engine: each tile into its half once free, rows in order, four words a beat
  task automatic gather(input int tiles, input int lvl, input int gap_pct, input int lat);
    longint issue = 0;
    logic [4*36-1:0] beat;
    for (int t = 0; t < tiles; t++) begin
      int h = t % 2;
      while (!half_free[h] && !abort) @(posedge clk);
      if (abort) return;
      half_free[h] = 1'b0;
      if (free_cycle[h] > issue) issue = free_cycle[h];
      while (cycle < issue + lat && !abort) @(posedge clk);
      for (int r = 0; r < lvl; r++) begin
        for (int b = 0; b < 64; b++) begin
          @(posedge clk);
          while ($urandom_range(
              99
          ) < gap_pct && !abort) begin
            tw_valid <= 1'b0;
            tw_row_done <= 1'b0;
            @(posedge clk);
          end
          if (abort) begin
            tw_valid <= 1'b0;
            tw_row_done <= 1'b0;
            return;
          end
          tw_valid <= 1'b1;
          tw_half <= h[0];
          tw_row <= r[4:0];
          tw_col <= 8'(4 * b);
          tw_row_done <= (b == 63);
          for (int k = 0; k < 4; k++) begin
            beat[36*k+:36] = 36'(rm_res(256 * t + 4 * b + k, r));
          end
          tw_data <= beat;
        end
      end
      @(posedge clk);
      tw_valid <= 1'b0;
      tw_row_done <= 1'b0;
    end
  endtask

  task automatic load_job(input int lvl, input int tiles, input bit sgn, input int words);
    for (int i = 0; i < L_MAX; i++) begin
      job_q[36*i+:36]    = 36'(rm_q(i));
      job_qinv[36*i+:36] = 36'(rm_qinv(i));
      job_k[K_W*i+:K_W]  = K_W'(rm_k(i));
      job_qbig[36*i+:36] = 36'(rm_qbig(i));
      job_half[36*i+:36] = 36'(rm_half(i));
    end
    for (int a = 0; a < CR_DEPTH; a++) begin
      cram[a] = 40'(rm_const(a));
    end
    rc_lvl = 5'(lvl);
    rc_tiles = 9'(tiles);
    rc_signed = sgn;
    rc_words = 4'(words);
    cur_lvl = lvl;
    cur_tiles = tiles;
    cur_words = words;
    beats_expected = tiles * 256 * words / 4;
    beats_seen = 0;
    pk_seen = 0;
    done_seen = 0;
    tb_rel_seen = 0;
    dig_rel_seen = 0;
    half_free[0] = 1'b1;
    half_free[1] = 1'b1;
    free_cycle[0] = 0;
    free_cycle[1] = 0;
  endtask

  // one job from rc_start to its last beat; returns the cycles taken, or 0 on failure
  task automatic run_job(input int lvl, input int tiles, input bit sgn, input int mix,
                         input int target, input int gap_pct, input int rdy_pct, input int lat,
                         output longint cycles);
    int words;
    longint start;
    longint limit;
    bit timed_out;
    cycles = 0;
    job_index++;
    words = rm_build(model_seed * 1000 + job_index, lvl, L_MAX, tiles, sgn, mix, target);
    if (words < 0) begin
      fail($sformatf("model cannot build L=%0d target=%0d", lvl, target));
      return;
    end
    load_job(lvl, tiles, sgn, words);
    ready_pct = rdy_pct;
    @(posedge clk);
    rc_start <= 1'b1;
    job_active = 1'b1;
    @(posedge clk);
    rc_start <= 1'b0;
    start = cycle;
    limit = longint'(tiles) * 256 * (lvl * lvl + 64) + 4 * lat + 20000;
    timed_out = 1'b0;
    fork
      gather(tiles, lvl, gap_pct, lat);
      begin
        while ((beats_seen < beats_expected || done_seen == 0) && cycle - start < limit) begin
          @(posedge clk);
        end
        timed_out = (cycle - start >= limit);
        abort = timed_out;
      end
    join
    if (timed_out) begin
      fail($sformatf("L=%0d job stalled after %0d of %0d beats", lvl, beats_seen, beats_expected));
      $display("TEST FAILED");
      $finish;
    end
    cycles = last_beat_cycle - start + 1;
    repeat (40) @(posedge clk);
    job_active = 1'b0;
    checks += 4;
    if (done_seen != 1) fail($sformatf("rc_done pulsed %0d times", done_seen));
    if (tb_rel_seen != tiles)
      fail($sformatf("%0d tile releases for %0d tiles", tb_rel_seen, tiles));
    if (dig_rel_seen != tiles)
      fail($sformatf("%0d digit releases for %0d tiles", dig_rel_seen, tiles));
    if (beats_seen != beats_expected)
      fail($sformatf("%0d beats, %0d expected", beats_seen, beats_expected));
    $display(
        "job %0d: L=%0d tiles=%0d %s Q bits=%0d W=%0d small moduli=%0d negative=%0d cycles=%0d (%0.2f per coefficient)",
        job_index, lvl, tiles, sgn ? "signed" : "unsigned", rm_qbits(), words, rm_small_count(),
        rm_neg_count(), cycles, real'(cycles) / (tiles * 256));
  endtask

  // Horner steps and digit releases, timed from the digit reads of recon. The
  // carry digit of step s is read from row L - 1 - s in the second cycle of
  // the step, and step 1 reads the operand from row L - 1 in its first.
  int     carry_row = -1;
  int     carry_group = 0;
  longint carry_cycle = 0;
  bit     read_last = 1'b0;
  bit     read_last_half = 1'b0;
  int     read_last_row = 0;
  int     read_last_group = 0;
  int     steps_timed = 0;
  int     max_lvl_read = 0;

  function automatic int step_length(input int step, input bit last);
    return last ? ((step > 3) ? step : 3) : ((step > 5) ? step : 5);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush || rc_start) begin
      carry_row = -1;
      read_last = 1'b0;
    end else begin
      if (dig_release) begin
        checks++;
        if (!(read_last && read_last_half == dig_release_half && read_last_row == 0 &&
              read_last_group == 15)) begin
          fail($sformatf("digit half %0d released other than in the cycle after its last read",
                         dig_release_half));
        end
      end
      if (dig_rd_en && cur_lvl > max_lvl_read) max_lvl_read = cur_lvl;
      if (dig_rd_en && (cur_lvl == 1 || dig_rd_row != cur_lvl - 1)) begin
        if (carry_row > 0 && dig_rd_row == carry_row - 1 && dig_rd_group == carry_group) begin
          automatic int step = cur_lvl - 1 - carry_row;
          automatic int expected = step_length(step, 1'b0);
          automatic longint gap = cycle - carry_cycle;
          checks++;
          steps_timed++;
          if (dig_rd_row == 0 ? gap < expected : gap != expected) begin
            fail($sformatf("L=%0d Horner step %0d took %0d cycles, %0d expected", cur_lvl, step,
                           gap, expected));
          end
        end else if (carry_row == 0) begin
          automatic int expected = step_length(cur_lvl - 1, 1'b1);
          automatic longint gap = cycle - carry_cycle;
          checks++;
          if (gap < expected) begin
            fail($sformatf("L=%0d last Horner step took %0d cycles, at least %0d expected",
                           cur_lvl, gap, expected));
          end
        end
        carry_row   = dig_rd_row;
        carry_group = dig_rd_group;
        carry_cycle = cycle;
      end else if (dig_rd_en && carry_row == 0) begin
        automatic int expected = step_length(cur_lvl - 1, 1'b1) - 1;
        automatic longint gap = cycle - carry_cycle;
        checks++;
        if (gap < expected) begin
          fail($sformatf("L=%0d last Horner step took %0d cycles, at least %0d expected", cur_lvl,
                         gap + 1, expected + 1));
        end
        carry_row = -1;
      end
      read_last       = dig_rd_en;
      read_last_half  = dig_rd_half;
      read_last_row   = dig_rd_row;
      read_last_group = dig_rd_group;
    end
  end

  int flush_drained = 0;

  // a job cut short by flush, then a normal job
  task automatic run_flushed(input int lvl, input int tiles, input int flush_after);
    int words;
    job_index++;
    words = rm_build(model_seed * 1000 + job_index, lvl, L_MAX, tiles, 1, MIX_MIXED, 0);
    load_job(lvl, tiles, 1'b1, words);
    ready_pct = 60;
    @(posedge clk);
    rc_start <= 1'b1;
    job_active = 1'b1;
    @(posedge clk);
    rc_start <= 1'b0;
    abort = 1'b0;
    fork
      gather(tiles, lvl, 20, 10);
      begin
        repeat (flush_after) @(posedge clk);
        abort = 1'b1;
        flush <= 1'b1;
        repeat (3) @(posedge clk);
        flush <= 1'b0;
      end
      // the lane multipliers drain what they hold, and none of it is written
      begin
        int drained = 0;
        repeat (flush_after + 1) @(posedge clk);
        repeat (40) begin
          @(posedge clk);
          drained += (u_garner.lane_res_valid != 0);
          flush_drained += (u_garner.lane_res_valid != 0);
          checks++;
          if (u_garner.u_temp.wr_en || u_garner.g_dig[0].u_dig.wr_en || u_garner.g_dig[1].u_dig.wr_en) begin
            fail("garner buffer written after the flush");
          end
        end
        $display("job %0d: %0d lane results after the flush, none written", job_index, drained);
      end
    join
    checks++;
    if (pk_valid || po_valid || tb_release || dig_release || gc_rd_en || dig_full != 2'b00) begin
      fail("outputs still active after flush");
    end
    $display("job %0d: L=%0d flushed after %0d cycles with %0d of %0d beats out", job_index, lvl,
             flush_after, beats_seen, beats_expected);
    repeat (20) @(posedge clk);
    job_active = 1'b0;
    abort = 1'b0;
  endtask

  task automatic run_suite(input string suite);
    longint cycles;
    case (suite)
      "l1": begin
        run_job(1, 2, 1, MIX_LARGE, 0, 30, 70, 20, cycles);
        run_job(1, 2, 0, MIX_LARGE, 0, 10, 90, 0, cycles);
        run_job(1, 2, 1, MIX_SMALL, 0, 40, 50, 5, cycles);
        run_job(1, 1, 1, MIX_LARGE, 35, 0, 100, 0, cycles);
      end
      "l2l3": begin
        run_job(2, 3, 1, MIX_MIXED, 0, 25, 75, 30, cycles);
        run_job(2, 2, 0, MIX_MIXED, 0, 0, 100, 0, cycles);
        run_job(2, 2, 1, MIX_MIXED, 63, 40, 60, 10, cycles);
        run_job(2, 2, 1, MIX_MIXED, 65, 10, 80, 10, cycles);
        run_job(3, 2, 1, MIX_MIXED, 0, 25, 75, 30, cycles);
        run_job(3, 2, 0, MIX_MIXED, 65, 25, 75, 30, cycles);
        run_job(3, 2, 1, MIX_SMALL, 63, 0, 50, 0, cycles);
      end
      "l6": begin
        run_job(6, 3, 1, MIX_MIXED, 0, 25, 75, 60, cycles);
        run_job(6, 2, 1, MIX_MIXED, 191, 30, 60, 0, cycles);
        run_job(6, 2, 0, MIX_MIXED, 193, 0, 100, 0, cycles);
        run_job(6, 2, 1, MIX_SMALL, 0, 50, 40, 20, cycles);
        run_job(6, 2, 0, MIX_LARGE, 0, 10, 90, 0, cycles);
      end
      "l12": begin
        run_job(12, 2, 1, MIX_MIXED, 0, 25, 75, 50, cycles);
        run_job(12, 2, 1, MIX_MIXED, 383, 25, 50, 0, cycles);
        run_job(12, 2, 0, MIX_MIXED, 385, 0, 100, 0, cycles);
      end
      "l24": begin
        run_job(24, 2, 1, MIX_MIXED, 0, 25, 75, 100, cycles);
        run_job(24, 2, 1, MIX_MIXED, 831, 10, 60, 0, cycles);
      end
      "l24u": begin
        run_job(24, 2, 0, MIX_LARGE, 833, 25, 75, 0, cycles);
        run_job(24, 1, 1, MIX_LARGE, 0, 0, 100, 0, cycles);
      end
      "flush": begin
        run_flushed(6, 4, 900);
        run_job(6, 2, 1, MIX_MIXED, 0, 25, 75, 20, cycles);
        run_flushed(2, 4, 300);
        run_job(2, 2, 1, MIX_MIXED, 0, 25, 75, 20, cycles);
        checks++;
        if (flush_drained == 0) begin
          fail("no flush came with lane results in flight");
        end
      end
      "random": begin
        int count = 40;
        void'($value$plusargs("jobs=%d", count));
        for (int n = 0; n < count; n++) begin
          run_job($urandom_range(L_MAX, 1), $urandom_range(4, 1), 1'($urandom_range(1)),
                  $urandom_range(MIX_SMALL), 0, $urandom_range(60), $urandom_range(100, 20),
                  $urandom_range(80), cycles);
        end
      end
      "small_build": begin
        for (int lvl = 1; lvl <= L_MAX; lvl++) begin
          run_job(lvl, 2, 1, MIX_MIXED, 0, 25, 75, 20, cycles);
          run_job(lvl, 1, 0, MIX_LARGE, 0, 0, 100, 0, cycles);
        end
      end
      default: begin
        if (suite == "perf") begin
          int lo = 2;
          int hi = L_MAX;
          int tiles = 4;
          void'($value$plusargs("perf_lo=%d", lo));
          void'($value$plusargs("perf_hi=%d", hi));
          void'($value$plusargs("perf_tiles=%d", tiles));
          for (int lvl = lo; lvl <= hi; lvl++) begin
            run_job(lvl, tiles, 1, MIX_MIXED, 0, 25, 75, 200, cycles);
            checks++;
            $display(
                "perf L=%0d: %0d cycles for %0d coefficients, %0.2f per coefficient (limit %0d)",
                lvl, cycles, tiles * 256, real'(cycles) / (tiles * 256), lvl);
            if (cycles == 0 || cycles > longint'(lvl) * tiles * 256) begin
              fail($sformatf("L=%0d takes %0d cycles, above %0d", lvl, cycles, lvl * tiles * 256));
            end
          end
        end else begin
          fail($sformatf("unknown suite '%s'", suite));
        end
      end
    endcase
  endtask

  // watchdog over the whole run
  initial begin
    automatic int limit = 2000000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    fail($sformatf("watchdog expired after %0d cycles", limit));
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string suite;
    if (!$value$plusargs("suite=%s", suite)) suite = "l6";
    model_seed = $urandom_range(1, 1000000);
    void'($value$plusargs("model_seed=%d", model_seed));
    half_free[0]  = 1'b1;
    half_free[1]  = 1'b1;
    free_cycle[0] = 0;
    free_cycle[1] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    run_suite(suite);
    // a read order that the step timer no longer follows must not pass silently
    if (max_lvl_read >= 3 && steps_timed == 0) fail("no Horner step was timed");
    if (errors == 0 && checks > 0) begin
      $display("%0d checks, %0d Horner steps timed, %0d digit halves released", checks, steps_timed,
               dig_rel_seen);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
