`include "frs_defs.vh"

module tb_derive_limb;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam QA_W = (L_MAX > 1) ? $clog2(L_MAX) : 1;
  localparam CW = `FRS_CONST_W;
  localparam DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam INV_BASE = `FRS_CR_INV_BASE(L_MAX);
  localparam PROD_BASE = `FRS_CR_PROD_BASE(L_MAX);
  localparam WQ_DEPTH = 8;
  localparam WQ_CNT_W = 4;
  localparam int CASE_TIMEOUT = 100000;
  localparam longint WATCHDOG = 3000000;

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
  import "DPI-C" function void dref_shadow(
    input int slot,
    input int limb,
    output longint unsigned q,
    output int qbig,
    output longint unsigned psi,
    output int psibig
  );
  import "DPI-C" function int dref_word(
    input int slot,
    input int addr,
    output longint unsigned value
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                   start = 1'b0;
  logic [`FRS_LOGN_W-1:0] log_n = '0;
  logic [ `FRS_LVL_W-1:0] lvl = '0;
  logic                   sh_rd_en;
  logic [ `FRS_LVL_W-1:0] sh_rd_limb;
  logic [           35:0] sh_q = '0;
  logic                   sh_q_big = 1'b0;
  logic [           35:0] sh_psi = '0;
  logic                   sh_psi_big = 1'b0;
  logic                   qram_wr_en;
  logic [       QA_W-1:0] qram_wr_addr;
  logic [           35:0] qram_wr_data;
  logic                   rec_valid;
  logic                   rec_ready = 1'b0;
  logic [ `FRS_LVL_W-1:0] rec_limb;
  logic [       CA_W-5:0] rec_row;
  logic [           35:0] rec_q;
  logic [           35:0] rec_qinv;
  logic [           35:0] rec_r2;
  logic [           35:0] rec_ninv;
  logic [           35:0] rec_psi;
  logic                   wq_push;
  logic [       CA_W-1:0] wq_addr;
  logic [         CW-1:0] wq_data;
  logic                   wq_full;
  logic                   wq_empty;
  logic                   wq_pop;
  logic [   WQ_CNT_W-1:0] wq_level;
  logic [    CA_W+CW-1:0] wq_head;
  logic                   fail_valid;
  logic [ `FRS_LVL_W-1:0] fail_limb;
  logic [`FRS_FAIL_W-1:0] fail_code;
  logic                   done;

  frs_derive_limb #(
      .L_MAX   (L_MAX),
      .CA_W    (CA_W),
      .QA_W    (QA_W),
      .WQ_DEPTH(WQ_DEPTH),
      .WQ_CNT_W(WQ_CNT_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .log_n       (log_n),
      .lvl         (lvl),
      .sh_rd_en    (sh_rd_en),
      .sh_rd_limb  (sh_rd_limb),
      .sh_q        (sh_q),
      .sh_q_big    (sh_q_big),
      .sh_psi      (sh_psi),
      .sh_psi_big  (sh_psi_big),
      .qram_wr_en  (qram_wr_en),
      .qram_wr_addr(qram_wr_addr),
      .qram_wr_data(qram_wr_data),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec_limb    (rec_limb),
      .rec_row     (rec_row),
      .rec_q       (rec_q),
      .rec_qinv    (rec_qinv),
      .rec_r2      (rec_r2),
      .rec_ninv    (rec_ninv),
      .rec_psi     (rec_psi),
      .wq_push     (wq_push),
      .wq_addr     (wq_addr),
      .wq_data     (wq_data),
      .wq_full     (wq_full),
      .wq_level    (wq_level),
      .fail_valid  (fail_valid),
      .fail_limb   (fail_limb),
      .fail_code   (fail_code),
      .done        (done)
  );

  // the write queue of frs_derive, drained by the constant RAM port
  frs_fifo #(
      .WIDTH(CA_W + CW),
      .DEPTH(WQ_DEPTH),
      .CNT_W(WQ_CNT_W)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_push),
      .push_data({wq_addr, wq_data}),
      .full     (wq_full),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .level    (wq_level)
  );

  logic   [  35:0] sh_q_mem              [L_MAX];
  logic            sh_q_big_mem          [L_MAX];
  logic   [  35:0] sh_psi_mem            [L_MAX];
  logic            sh_psi_big_mem        [L_MAX];
  int              wcount                [DEPTH];
  logic   [CW-1:0] cram                  [DEPTH];

  longint          cycle = 0;
  int              checks = 0;
  int              errors = 0;
  int              stall_max = 24;
  int              hold = 0;
  int              stall_left = 0;
  logic            stall;
  logic            running = 1'b0;
  int              next_rec = 0;
  int              peak_level = 0;
  logic            rec_valid_seen = 1'b0;
  logic            rec_writing = 1'b0;
  int              record_waits = 0;
  int              total_waits = 0;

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
    if (sh_rd_en) begin
      sh_q       <= sh_q_mem[sh_rd_limb];
      sh_q_big   <= sh_q_big_mem[sh_rd_limb];
      sh_psi     <= sh_psi_mem[sh_rd_limb];
      sh_psi_big <= sh_psi_big_mem[sh_rd_limb];
    end
  end

  // the queue drains only while the ring leaves the constant RAM port free, and the limb unit
  // must not overflow it however long that takes, so stalls of up to stall_max cycles are drawn
  // and one starts with each record, while that limb's product stream is issued
  // +hold=N fixes that stall at N cycles, so a long hold fills the queue before the next record
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_left <= 0;
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
    end else if (wq_push && wq_addr < INV_BASE && wq_addr[3:0] == `FRS_CR_Q) begin
      stall_left <= (hold > 0) ? hold : $urandom_range(stall_max);
    end else if ($urandom_range(15) == 0) begin
      stall_left <= $urandom_range(stall_max / 2);
    end
  end

  assign stall  = (stall_left > 0);
  assign wq_pop = !stall && !wq_empty;

  // words leaving the queue
  always @(posedge clk) begin
    if (rst_n && wq_pop) begin
      logic [CA_W-1:0] addr;
      addr = wq_head[CW+:CA_W];
      if (addr >= DEPTH) begin
        $error("queue word at %0d, outside the RAM", addr);
        errors++;
      end else begin
        cram[addr] <= wq_head[CW-1:0];
        wcount[addr]++;
      end
    end
    if (rst_n && wq_level > peak_level) begin
      peak_level <= wq_level;
    end
  end

  // a record is written from the rise of rec_valid to its K word
  wire record_start = rec_valid && !rec_valid_seen;
  wire record_k_push = wq_push && (wq_addr < INV_BASE) && (wq_addr[3:0] == `FRS_CR_K);

  always @(posedge clk) begin
    rec_valid_seen <= rec_valid;
    if (!rst_n) begin
      rec_writing <= 1'b0;
    end else if (record_k_push) begin
      rec_writing <= 1'b0;
    end else if (record_start) begin
      rec_writing <= 1'b1;
    end
    if (rst_n && wq_full && (rec_writing || record_start)) begin
      record_waits <= record_waits + 1;
    end
  end

  // the feed takes each record after a few cycles, in limb order
  always @(posedge clk) begin
    rec_ready <= running && ($urandom_range(3) == 0);
    if (rst_n && rec_valid && rec_ready) begin
      checks++;
      if (rec_limb != next_rec[`FRS_LVL_W-1:0] || rec_q !== sh_q_mem[next_rec]) begin
        $error("record of limb %0d with q %0h, expected limb %0d", rec_limb, rec_q, next_rec);
        errors++;
      end
      next_rec <= next_rec + 1;
    end
    if (rst_n && fail_valid) begin
      $error("failure %0d at limb %0d for valid moduli", fail_code, fail_limb);
      errors++;
    end
  end

  task automatic run_case(input string name, input int seed, input int logn_value,
                          input int lvl_value);
    longint unsigned q, psi, value;
    int qbig, psibig;
    int bad = 0;
    int words = 0;
    longint limit;

    if (dref_build(0, seed, 0, logn_value, lvl_value, L_MAX, LOG_N_MAX, 0) == 0) begin
      $error("%s: the reference could not build the case", name);
      errors++;
      return;
    end
    for (int limb = 0; limb < L_MAX; limb++) begin
      dref_shadow(0, limb, q, qbig, psi, psibig);
      sh_q_mem[limb]       = q[35:0];
      sh_q_big_mem[limb]   = qbig[0];
      sh_psi_mem[limb]     = psi[35:0];
      sh_psi_big_mem[limb] = psibig[0];
    end
    for (int a = 0; a < DEPTH; a++) begin
      wcount[a] = 0;
      cram[a]   = 'x;
    end
    peak_level   = 0;
    next_rec     = 0;
    record_waits = 0;

    @(posedge clk);
    log_n   <= logn_value[`FRS_LOGN_W-1:0];
    lvl     <= lvl_value[`FRS_LVL_W-1:0];
    start   <= 1'b1;
    running <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    limit = cycle + CASE_TIMEOUT;
    while (!(done && wq_empty && !rec_valid) && cycle < limit) begin
      @(posedge clk);
    end
    running <= 1'b0;
    if (!done) begin
      $error("%s: not done within %0d cycles", name, CASE_TIMEOUT);
      errors++;
      return;
    end
    repeat (2) @(posedge clk);

    // the limb unit owns words 0 to 3, 8 and 9 of each record and the prefix products
    for (int a = 0; a < DEPTH; a++) begin
      logic owned;
      owned = (a < INV_BASE) ? ((a % 16) <= 3 || (a % 16) == 8 || (a % 16) == 9) : (a >= PROD_BASE);
      if (owned && dref_word(0, a, value) != 0) begin
        words++;
        checks++;
        if (wcount[a] != 1 || cram[a] !== value[CW-1:0]) begin
          bad++;
          if (bad <= 8) begin
            $error("%s: word %0d written %0d times, %0h, expected %0h", name, a, wcount[a],
                   cram[a], value[CW-1:0]);
          end
        end
      end else if (wcount[a] != 0) begin
        bad++;
        if (bad <= 8) begin
          $error("%s: word %0d is not the limb unit's but was written", name, a);
        end
      end
    end
    checks++;
    if (next_rec != lvl_value) begin
      $error("%s: %0d records for %0d limbs", name, next_rec, lvl_value);
      errors++;
    end
    if (bad != 0) begin
      errors++;
    end
    total_waits += record_waits;
    $display("%s: logN %0d, L %0d, %0d words, queue level up to %0d, %0d record stall cycles",
             name, logn_value, lvl_value, words, peak_level, record_waits);
  endtask

  initial begin
    int count;
    if (!$value$plusargs("cases=%d", count)) begin
      count = 8;
    end
    void'($value$plusargs("stall=%d", stall_max));
    void'($value$plusargs("hold=%d", hold));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int k = 0; k < count; k++) begin
      automatic int logn_value = 10 + $urandom_range(LOG_N_MAX - 10);
      automatic int lvl_value = (k == 0) ? L_MAX : 1 + $urandom_range(L_MAX - 1);
      run_case($sformatf("pressure_%0d", k), $urandom, logn_value, lvl_value);
    end

    repeat (10) @(posedge clk);
    if (hold > 0) begin
      checks++;
      if (total_waits == 0) begin
        $error("the queue was never full while a record was written");
        errors++;
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
