`timescale 1ns / 1ps
`include "frs_defs.vh"

module tb_dma_rd;

  parameter LOG_N_MAX = 16;

  localparam int N_MAX = 1 << LOG_N_MAX;
  localparam int AW = `FRS_AXI_AW;
  localparam int DW = `FRS_AXI_DW;
  localparam int LW = `FRS_LVL_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic                 arvalid;
  logic                 arready;
  logic [       AW-1:0] araddr;
  logic [          7:0] arlen;
  logic [          2:0] arsize;
  logic [          1:0] arburst;
  logic [          3:0] arid;
  logic [          3:0] arcache;
  logic [          2:0] arprot;
  logic                 rvalid;
  logic                 rready;
  logic [       DW-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;
  logic [          3:0] rid;

  logic                 cmd_valid = 1'b0;
  logic                 cmd_ready;
  logic [       AW-1:0] cmd_addr = '0;
  logic [         16:0] cmd_words = '0;
  logic [         35:0] cmd_q = '0;
  logic                 cmd_dest = 1'b0;
  logic                 cmd_half = 1'b0;
  logic [       LW-1:0] cmd_row = '0;
  logic [         16:0] load_limit;

  logic                 ld_valid;
  logic                 ld_half;
  logic [LOG_N_MAX-1:0] ld_addr;
  logic [     4*36-1:0] ld_data;
  logic                 tw_valid;
  logic                 tw_half;
  logic [       LW-1:0] tw_row;
  logic [          7:0] tw_col;
  logic [     4*36-1:0] tw_data;
  logic                 tw_row_done;
  logic                 seg_done;
  logic                 seg_dest;
  logic                 seg_half;
  logic [       LW-1:0] seg_row;
  logic                 err_valid;
  logic [          1:0] err_resp;
  logic                 range_err;
  logic                 stop = 1'b0;
  logic                 idle;

  frs_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arid   (arid),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rid    (rid),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_addr     (cmd_addr),
      .cmd_words    (cmd_words),
      .cmd_q        (cmd_q),
      .cmd_dest     (cmd_dest),
      .cmd_half     (cmd_half),
      .cmd_row      (cmd_row),
      .load_limit   (load_limit),
      .ld_valid     (ld_valid),
      .ld_half      (ld_half),
      .ld_addr      (ld_addr),
      .ld_data      (ld_data),
      .tw_valid     (tw_valid),
      .tw_half      (tw_half),
      .tw_row       (tw_row),
      .tw_col       (tw_col),
      .tw_data      (tw_data),
      .tw_row_done  (tw_row_done),
      .seg_done     (seg_done),
      .seg_dest     (seg_dest),
      .seg_half     (seg_half),
      .seg_row      (seg_row),
      .err_valid    (err_valid),
      .err_resp     (err_resp),
      .range_err    (range_err),
      .stop         (stop),
      .idle         (idle)
  );

  logic unused_awready;
  logic unused_wready;
  logic unused_bvalid;
  logic [1:0] unused_bresp;
  logic [3:0] unused_bid;

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arid   (arid),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rid    (rid),
      .awvalid(1'b0),
      .awready(unused_awready),
      .awaddr ('0),
      .awlen  ('0),
      .awsize (3'd5),
      .awburst(2'b01),
      .awid   ('0),
      .awcache(4'b0011),
      .awprot ('0),
      .wvalid (1'b0),
      .wready (unused_wready),
      .wdata  ('0),
      .wstrb  ('1),
      .wlast  (1'b0),
      .bvalid (unused_bvalid),
      .bready (1'b0),
      .bresp  (unused_bresp),
      .bid    (unused_bid)
  );

  typedef struct {
    logic [AW-1:0] addr;
    int            words;
    logic [35:0]   q;
    bit            dest;
    bit            half;
    logic [LW-1:0] row;
  } cmd_t;

  typedef struct {
    int cmd;
    int beat;
  } exp_t;

  string           test_name = "basic";
  int              checks = 0;
  int              errors = 0;
  longint          cycle = 0;
  longint          watchdog = 400000;

  cmd_t            sent                [$];
  exp_t            exp_q               [$];
  cmd_t            pending;
  int              current = -1;

  // statistics
  int              beats_out = 0;
  int              err_seen = 0;
  int              range_seen = 0;
  int              seg_seen = 0;
  int              bursts_seen = 0;
  longint          first_ar = -1;
  longint          first_beat = -1;
  longint          last_beat = -1;
  longint          max_end = 0;
  logic            ar_wait = 1'b0;
  logic            stop_q = 1'b0;

  logic   [AW-1:0] next_free;

  function automatic void fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [35:0] rand_q();
    logic [35:0] q;
    q = {1'b1, 35'(rand64())} | 36'd1;
    if (q > 36'hF_FFFF_FFF0) q = 36'hF_FFFF_FFF1;
    return q;
  endfunction

  function automatic logic [63:0] below(input logic [35:0] q);
    return rand64() % {28'd0, q};
  endfunction

  // regions never overlap; each starts a random distance past the last one
  function automatic logic [AW-1:0] place(input int words, input int gap);
    logic [AW-1:0] base;
    base = next_free + AW'($urandom_range(gap) * 32);
    next_free = base + AW'(words * 8);
    return base;
  endfunction

  function automatic void fill(input cmd_t c);
    for (int w = 0; w < c.words; w++) u_mem.poke(c.addr + AW'(w * 8), below(c.q));
  endfunction

  function automatic cmd_t make(input bit dest, input int words, input int gap);
    cmd_t c;
    c.dest  = dest;
    c.words = words;
    c.addr  = place(words, gap);
    c.q     = rand_q();
    c.half  = 1'($urandom);
    c.row   = LW'($urandom_range(23));
    fill(c);
    return c;
  endfunction

  // sequencer side of the command handshake
  task automatic send(input cmd_t c);
    @(negedge clk);
    pending   = c;
    cmd_valid = 1'b1;
    cmd_addr  = c.addr;
    cmd_words = 17'(c.words);
    cmd_q     = c.q;
    cmd_dest  = c.dest;
    cmd_half  = c.half;
    cmd_row   = c.row;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // checks of one delivered beat against memory
  function automatic void check_beat();
    exp_t e;
    cmd_t c;
    logic [AW-1:0] beat_addr;
    logic [63:0] word;
    logic [4*36-1:0] data;
    logic [1:0] resp;
    bit bad;
    bit last;

    if (exp_q.size() == 0) begin
      fail("beat delivered with no beat expected");
      return;
    end
    e = exp_q.pop_front();
    c = sent[e.cmd];
    beat_addr = c.addr + AW'(e.beat * 32);
    last = (e.beat == c.words / 4 - 1);
    bad = 1'b0;
    for (int k = 0; k < 4; k++) begin
      word = u_mem.peek(beat_addr + AW'(k * 8));
      data[36*k+:36] = word[35:0];
      if (word >= {28'd0, c.q}) bad = 1'b1;
    end
    resp = u_mem.r_err.exists(beat_addr[39:5]) ? u_mem.r_err[beat_addr[39:5]] : 2'd0;

    if (c.dest == `FRS_DEST_POLY) begin
      if (!ld_valid || tw_valid)
        fail($sformatf("command %0d beat %0d on the wrong port", e.cmd, e.beat));
      if (ld_half !== c.half) fail($sformatf("ld_half %0d, expected %0d", ld_half, c.half));
      if (int'(ld_addr) != e.beat * 4) begin
        fail($sformatf("ld_addr %0d, expected %0d", ld_addr, e.beat * 4));
      end
      if (ld_data !== data) begin
        fail($sformatf("command %0d beat %0d data %h, expected %h", e.cmd, e.beat, ld_data, data));
      end
      if (tw_row_done) fail("tw_row_done on a load beat");
    end else begin
      if (!tw_valid || ld_valid)
        fail($sformatf("command %0d beat %0d on the wrong port", e.cmd, e.beat));
      if (tw_half !== c.half) fail($sformatf("tw_half %0d, expected %0d", tw_half, c.half));
      if (tw_row !== c.row) fail($sformatf("tw_row %0d, expected %0d", tw_row, c.row));
      if (int'(tw_col) != e.beat * 4)
        fail($sformatf("tw_col %0d, expected %0d", tw_col, e.beat * 4));
      if (tw_data !== data) begin
        fail($sformatf("command %0d beat %0d data %h, expected %h", e.cmd, e.beat, tw_data, data));
      end
      if (tw_row_done !== last) fail($sformatf("tw_row_done %0d on beat %0d", tw_row_done, e.beat));
    end
    if (seg_done !== last)
      fail($sformatf("seg_done %0d on beat %0d of %0d", seg_done, e.beat, c.words / 4));
    if (last && (seg_dest !== c.dest || seg_half !== c.half ||
                 (c.dest == `FRS_DEST_TILE && seg_row !== c.row))) begin
      fail($sformatf("seg_done fields %0d %0d %0d", seg_dest, seg_half, seg_row));
    end
    if (err_valid !== resp[1]) fail($sformatf("err_valid %0d for response %0d", err_valid, resp));
    if (resp[1] && err_resp !== resp) fail($sformatf("err_resp %0d, expected %0d", err_resp, resp));
    if (range_err !== bad)
      fail($sformatf("range_err %0d, expected %0d at %h", range_err, bad, beat_addr));
    checks++;
  endfunction

  // monitor
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (ld_valid || tw_valid) begin
        if (stop) fail("beat delivered while stopped");
        check_beat();
        beats_out++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        if (err_valid) err_seen++;
        if (range_err) range_seen++;
        if (seg_done) seg_seen++;
      end else if (seg_done || err_valid || range_err || tw_row_done) begin
        fail("status pulse without a beat");
      end

      // every new burst lies in the last accepted command and under its limit
      if (arvalid && !ar_wait) begin
        cmd_t   c;
        longint rel_end;
        bursts_seen++;
        if (first_ar < 0) first_ar = cycle;
        if (stop && stop_q) fail("burst requested while stopped");
        if (current < 0) begin
          fail("burst requested before any command");
        end else begin
          c = sent[current];
          rel_end = longint'((araddr - c.addr) / 8) + (longint'(arlen) + 1) * 4;
          if (araddr < c.addr || rel_end > c.words) begin
            fail($sformatf("burst %h outside the last command at %h", araddr, c.addr));
          end
          if (c.dest == `FRS_DEST_POLY && rel_end > longint'(load_limit)) begin
            fail($sformatf("burst to word %0d past load limit %0d", rel_end, load_limit));
          end
          if (rel_end > max_end) max_end = rel_end;
        end
      end

      // new command, after the bursts presented before its handshake
      if (cmd_valid && cmd_ready) begin
        sent.push_back(pending);
        current = sent.size() - 1;
        max_end = 0;
        for (int b = 0; b < pending.words / 4; b++) exp_q.push_back('{cmd: current, beat: b});
      end
      ar_wait <= arvalid && !arready;
      stop_q  <= stop;
    end
  end

  initial begin
    #0;
    while (cycle < watchdog) @(posedge clk);
    fail("watchdog expired");
    finish_test();
  end

  task automatic finish_test();
    int assert_fails;
    assert_fails = u_dut.u_dma_rd_chk.fails + u_dut.u_axi_chk.fails;
    $display(
        "%s: %0d checks, %0d beats, %0d bursts, %0d err pulses, %0d range pulses, %0d segments",
        test_name, checks, beats_out, bursts_seen, err_seen, range_seen, seg_seen);
    if (errors == 0 && u_mem.errors == 0 && assert_fails == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d testbench errors, %0d memory model errors, %0d assertion failures", errors,
             u_mem.errors, assert_fails);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // all expected beats out and the engine idle
  task automatic drain(input int limit);
    int waited = 0;
    while ((exp_q.size() > 0 || !idle || !u_mem.quiet()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (exp_q.size() > 0) fail($sformatf("%0d beats never delivered", exp_q.size()));
    if (!idle) fail("engine not idle after its commands");
    if (!u_mem.quiet()) fail("bursts still open at the slave");
    checks++;
  endtask

  task automatic test_basic();
    cmd_t c;
    int   words;
    next_free = 40'h00_1234_5000;
    for (int i = 0; i < 40; i++) begin
      if (i == 12) next_free = 40'h00_FFFF_F000 - 40'd2048;
      if (i == 36) next_free = 40'hFF_FFFB_0000;
      if ($urandom_range(2) == 0) begin
        c = make(`FRS_DEST_TILE, `FRS_TILE, 160);
      end else begin
        words = 64 * $urandom_range(1, (N_MAX > 4096 ? 4096 : N_MAX) / 64);
        if (i % 13 == 0) words = N_MAX > 8192 ? 8192 : N_MAX;
        c = make(`FRS_DEST_POLY, words, 160);
      end
      send(c);
      if ($urandom_range(3) == 0) repeat ($urandom_range(300)) @(posedge clk);
    end
    drain(200000);
  endtask

  task automatic test_errors();
    cmd_t c;
    int   words;
    words = N_MAX > 4096 ? 4096 : N_MAX;
    next_free = 40'h03_0000_0000;

    // slave error on the last beat of a limb load
    c = make(`FRS_DEST_POLY, words, 0);
    u_mem.inject_r(c.addr + AW'((words - 4) * 8), `FRS_RESP_SLVERR);
    send(c);

    // decode error inside a gather
    c = make(`FRS_DEST_TILE, `FRS_TILE, 40);
    u_mem.inject_r(c.addr + AW'(10 * 32), `FRS_RESP_DECERR);
    u_mem.inject_r(c.addr + AW'(63 * 32), `FRS_RESP_SLVERR);
    send(c);

    // range errors: bit 36, value q, top bit, all low ones; q - 1 passes
    c = make(`FRS_DEST_POLY, 1024, 40);
    u_mem.poke(c.addr + AW'(5 * 8), 64'd1 << 36);
    u_mem.poke(c.addr + AW'(17 * 8), {28'd0, c.q});
    u_mem.poke(c.addr + AW'(33 * 8), {28'd0, c.q - 36'd1});
    u_mem.poke(c.addr + AW'(128 * 8), 64'h8000_0000_0000_0000 | {28'd0, c.q - 36'd2});
    u_mem.poke(c.addr + AW'(1023 * 8), 64'h0000_000F_FFFF_FFFF);
    u_mem.poke(c.addr + AW'(400 * 8), (64'd1 << 36) | {28'd0, c.q - 36'd5});
    u_mem.inject_r(c.addr + AW'(128 * 8), `FRS_RESP_SLVERR);
    send(c);

    c = make(`FRS_DEST_TILE, `FRS_TILE, 40);
    u_mem.poke(c.addr + AW'(255 * 8), {28'd0, c.q} + 64'd1);
    u_mem.poke(c.addr + AW'(0 * 8), {28'd0, c.q - 36'd1});
    send(c);

    // a clean one after the errors
    c = make(`FRS_DEST_POLY, 512, 40);
    send(c);
    drain(100000);

    if (err_seen != 4) fail($sformatf("%0d err pulses, expected 4", err_seen));
    if (range_seen != 6) fail($sformatf("%0d range pulses, expected 6", range_seen));
    checks++;
  endtask

  // unload of a half, as the sequencer sees it through ul_count
  int ul_count = 0;
  bit ul_run = 0;
  bit ul_hold = 0;
  int ul_pace = 6;

  always @(negedge clk) begin
    if (ul_run && !ul_hold && ul_count < N_MAX && $urandom_range(ul_pace - 1) == 0) begin
      ul_count = ul_count + 4;
    end
  end

  task automatic send_gated(input cmd_t c, input bit unload_pending);
    fork
      send(c);
      begin
        // the limit follows the new command from its handshake on
        @(posedge clk);
        while (!(cmd_valid && cmd_ready)) @(posedge clk);
        @(negedge clk);
        ul_run   = unload_pending;
        ul_count = 0;
      end
    join
  endtask

  assign load_limit = ul_run ? 17'(ul_count) : 17'(N_MAX);

  task automatic test_gate();
    cmd_t c;
    int   words;
    int   hold_at;
    words = N_MAX > 4096 ? 4096 : N_MAX;
    next_free = 40'h05_0000_0000;
    u_mem.r_low = 10;

    // limb 0: its half is free
    c = make(`FRS_DEST_POLY, words, 0);
    c.half = 0;
    send_gated(c, 0);

    // limb 1: the other half is still unloading, and the unload stalls once
    c = make(`FRS_DEST_POLY, words, 8);
    c.half = 1;
    send_gated(c, 1);
    hold_at = words / 4 + 36;
    while (ul_count < hold_at) @(posedge clk);
    ul_hold = 1;
    repeat (1500) @(posedge clk);
    if (max_end > hold_at || max_end <= hold_at - 64) begin
      fail($sformatf("requested up to word %0d with the limit held at %0d", max_end, ul_count));
    end
    checks++;
    ul_hold = 0;

    // limb 2 at an odd offset, then a gather that is never gated
    c = make(`FRS_DEST_POLY, words, 100);
    c.half = 0;
    send_gated(c, 1);
    ul_pace = 3;
    c = make(`FRS_DEST_TILE, `FRS_TILE, 50);
    send_gated(c, 0);
    drain(200000);
  endtask

  // stop at a random point with bursts in flight, then resume
  task automatic test_stop();
    cmd_t list[$];
    int words;
    int wait_cycles;
    int waited;
    next_free = 40'h07_0000_0000;
    for (int round = 0; round < 8; round++) begin
      list.delete();
      for (int i = 0; i < 6; i++) begin
        words = 64 * $urandom_range(4, (N_MAX > 4096 ? 4096 : N_MAX) / 64);
        if (round == 3 && i == 0) begin
          list.push_back(make(`FRS_DEST_POLY, (N_MAX > 4096 ? 4096 : N_MAX), 100));
        end else if ($urandom_range(1)) begin
          list.push_back(make(`FRS_DEST_TILE, `FRS_TILE, 100));
        end else begin
          list.push_back(make(`FRS_DEST_POLY, words, 100));
        end
      end
      wait_cycles = $urandom_range(20, 1200);
      fork
        begin
          foreach (list[i]) begin
            if (round == 3 && i == 0) send_gated(list[i], 1);
            else send(list[i]);
          end
        end
        begin
          if (round == 3) begin
            while (ul_count < 256) @(posedge clk);
            ul_hold = 1;
            repeat (400) @(posedge clk);
          end else if (round < 3) begin
            // while the first bursts of a command are still being issued
            while (bursts_seen == 0 || !(arvalid && !ar_wait)) @(posedge clk);
            repeat (round * 2 + 1) @(posedge clk);
          end else begin
            repeat (wait_cycles) @(posedge clk);
          end
        end
      join_any
      disable fork;

      // stop, as the sequencer raises it on an error
      @(negedge clk);
      cmd_valid = 1'b0;
      if (u_mem.rd_out == 0 && round != 3) $display("round %0d: stop with no burst open", round);
      stop = 1'b1;
      exp_q.delete();
      waited = 0;
      while (!idle && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (!idle) fail("engine not idle under stop");
      if (!u_mem.quiet()) fail("engine idle with bursts still open");
      checks++;
      repeat ($urandom_range(1, 20)) @(posedge clk);
      if (!idle) fail("idle dropped under stop");
      @(negedge clk);
      stop = 1'b0;
      ul_hold = 0;
      ul_run = 0;
      repeat ($urandom_range(1, 5)) @(posedge clk);
    end

    // a fresh batch after the last stop
    for (int i = 0; i < 4; i++) begin
      send(make(
           i % 2 ? `FRS_DEST_TILE : `FRS_DEST_POLY,
           (i % 2 ? `FRS_TILE : (N_MAX > 2048 ? 2048 : N_MAX)),
           70
           ));
    end
    drain(100000);
  endtask

  // read rate with the default latency and stalls
  task automatic test_perf();
    int  words;
    real rate;
    real rate_total;
    real floor_rate;
    words = N_MAX > 16384 ? 16384 : N_MAX;
    next_free = 40'h09_0000_0000;
    for (int i = 0; i < 2; i++) send(make(`FRS_DEST_POLY, words, 0));
    for (int i = 0; i < 16; i++) send(make(`FRS_DEST_TILE, `FRS_TILE, 0));
    for (int i = 0; i < 2; i++) send(make(`FRS_DEST_POLY, words, 0));
    drain(400000);
    rate = real'(beats_out) / real'(last_beat - first_beat + 1);
    rate_total = real'(beats_out) / real'(last_beat - first_ar + 1);
    floor_rate = 0.95 * (100 - u_mem.r_low) / 100.0;
    $display("read rate: %0d beats, %.3f beats/cycle streaming, %.3f from the first request",
             beats_out, rate, rate_total);
    $display("read latency %0d, R valid low %0d%%, AR ready low %0d%%, peak bursts open %0d",
             u_mem.rd_lat, u_mem.r_low, u_mem.ar_low, u_mem.rd_out_max);
    if (rate < floor_rate) fail($sformatf("read rate %.3f below %.3f", rate, floor_rate));
    checks++;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    case (test_name)
      "basic":  test_basic();
      "errors": test_errors();
      "gate":   test_gate();
      "stop":   test_stop();
      "perf":   test_perf();
      default:  fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
