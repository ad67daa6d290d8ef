`timescale 1ns / 1ps
`include "frs_defs.vh"

module tb_dma_wr;

  localparam int AW = `FRS_AXI_AW;
  localparam int DW = `FRS_AXI_DW;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic            awvalid;
  logic            awready;
  logic [  AW-1:0] awaddr;
  logic [     7:0] awlen;
  logic [     2:0] awsize;
  logic [     1:0] awburst;
  logic [     3:0] awid;
  logic [     3:0] awcache;
  logic [     2:0] awprot;
  logic            wvalid;
  logic            wready;
  logic [  DW-1:0] wdata;
  logic [DW/8-1:0] wstrb;
  logic            wlast;
  logic            bvalid;
  logic            bready;
  logic [     1:0] bresp;
  logic [     3:0] bid;

  logic            cmd_valid = 1'b0;
  logic            cmd_ready;
  logic [  AW-1:0] cmd_addr = '0;
  logic [    17:0] cmd_beats = '0;
  logic            cmd_src = 1'b0;
  logic            ul_valid = 1'b0;
  logic            ul_ready;
  logic [4*36-1:0] ul_data = '0;
  logic            pk_valid = 1'b0;
  logic            pk_ready;
  logic [  DW-1:0] pk_data = '0;
  logic            err_valid;
  logic [     1:0] err_resp;
  logic            stop = 1'b0;
  logic            idle;

  frs_dma_wr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awid   (awid),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bresp  (bresp),
      .m_axi_bid    (bid),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_addr     (cmd_addr),
      .cmd_beats    (cmd_beats),
      .cmd_src      (cmd_src),
      .ul_valid     (ul_valid),
      .ul_ready     (ul_ready),
      .ul_data      (ul_data),
      .pk_valid     (pk_valid),
      .pk_ready     (pk_ready),
      .pk_data      (pk_data),
      .err_valid    (err_valid),
      .err_resp     (err_resp),
      .stop         (stop),
      .idle         (idle)
  );

  logic          unused_arready;
  logic          unused_rvalid;
  logic [DW-1:0] unused_rdata;
  logic [   1:0] unused_rresp;
  logic          unused_rlast;
  logic [   3:0] unused_rid;

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(1'b0),
      .arready(unused_arready),
      .araddr ('0),
      .arlen  ('0),
      .arsize (3'd5),
      .arburst(2'b01),
      .arid   ('0),
      .arcache(4'b0011),
      .arprot ('0),
      .rvalid (unused_rvalid),
      .rready (1'b0),
      .rdata  (unused_rdata),
      .rresp  (unused_rresp),
      .rlast  (unused_rlast),
      .rid    (unused_rid),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awid   (awid),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .bid    (bid)
  );

  typedef struct {
    logic [AW-1:0] addr;
    int            beats;
    bit            src;
  } cmd_t;

  string           test_name = "basic";
  int              checks = 0;
  int              errors = 0;
  longint          cycle = 0;
  longint          watchdog = 400000;

  cmd_t            pending;
  cmd_t            fill_q              [$];
  int              fill_index = 0;
  logic   [  63:0] expect_mem          [logic [36:0]];

  // source budgets in beats, and how often each source idles
  int              ul_budget = 0;
  int              pk_budget = 0;
  int              ul_gap = 20;
  int              pk_gap = 20;
  bit              src_hold = 0;

  // transfers seen at the last edge
  logic            ul_ready_q = 1'b0;
  logic            pk_ready_q = 1'b0;

  // statistics
  int              src_beats = 0;
  int              dropped = 0;
  int              w_seen = 0;
  int              err_seen = 0;
  longint          first_w = -1;
  longint          last_w = -1;
  logic            aw_wait = 1'b0;
  logic            stop_q = 1'b0;
  logic   [   1:0] err_pending         [$];

  logic   [AW-1:0] next_free;

  function automatic void fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic logic [DW-1:0] rand_beat();
    logic [DW-1:0] value;
    for (int k = 0; k < DW / 32; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [AW-1:0] place(input int beats, input int gap);
    logic [AW-1:0] base;
    base = next_free + AW'($urandom_range(gap) * 32);
    next_free = base + AW'(beats * 32);
    return base;
  endfunction

  function automatic cmd_t make(input bit src, input int beats, input int gap);
    cmd_t c;
    c.src   = src;
    c.beats = beats;
    c.addr  = place(beats, gap);
    return c;
  endfunction

  // sequencer side of the command handshake; the source gets its beats at once
  task automatic send(input cmd_t c);
    @(negedge clk);
    if (c.src == `FRS_SRC_UNLOAD) ul_budget += c.beats;
    else pk_budget += c.beats;
    pending   = c;
    cmd_valid = 1'b1;
    cmd_addr  = c.addr;
    cmd_beats = 18'(c.beats);
    cmd_src   = c.src;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // sources: new beat after each transfer, random idle cycles, data held while waiting
  always @(negedge clk) begin
    if (rst_n) begin
      if (!ul_valid || ul_ready_q) begin
        if (ul_budget > 0 && !src_hold && $urandom_range(99) >= ul_gap) begin
          ul_valid = 1'b1;
          for (int k = 0; k < 4; k++) ul_data[36*k+:36] = {$urandom, $urandom};
          ul_budget--;
        end else begin
          ul_valid = 1'b0;
        end
      end
      if (!pk_valid || pk_ready_q) begin
        if (pk_budget > 0 && !src_hold && $urandom_range(99) >= pk_gap) begin
          pk_valid = 1'b1;
          pk_data  = rand_beat();
          pk_budget--;
        end else begin
          pk_valid = 1'b0;
        end
      end
    end
  end

  // the beat a source transfer carries, as written to memory
  function automatic void take_beat(input bit src, input logic [DW-1:0] data);
    cmd_t c;
    logic [AW-1:0] addr;
    if (fill_q.size() == 0) begin
      fail("source beat taken with no command");
      return;
    end
    c = fill_q[0];
    if (c.src != src)
      fail($sformatf("beat taken from source %0d for a source %0d command", src, c.src));
    addr = c.addr + AW'(fill_index * 32);
    for (int k = 0; k < 4; k++) expect_mem[(addr+AW'(8*k))>>3] = data[64*k+:64];
    fill_index++;
    if (fill_index == c.beats) begin
      void'(fill_q.pop_front());
      fill_index = 0;
    end
  endfunction

  function automatic logic [DW-1:0] widen(input logic [4*36-1:0] data);
    logic [DW-1:0] value;
    for (int k = 0; k < 4; k++) value[64*k+:64] = {28'd0, data[36*k+:36]};
    return value;
  endfunction

  // monitor
  always @(posedge clk) begin
    cycle++;
    ul_ready_q <= ul_valid && ul_ready;
    pk_ready_q <= pk_valid && pk_ready;
    if (rst_n) begin
      if (cmd_valid && cmd_ready) begin
        fill_q.push_back(pending);
      end
      if (stop) begin
        if (!ul_ready || !pk_ready) fail("source stalled while stopped");
        if (ul_valid) dropped++;
        if (pk_valid) dropped++;
      end else begin
        if (ul_valid && ul_ready) begin
          take_beat(`FRS_SRC_UNLOAD, widen(ul_data));
          src_beats++;
        end
        if (pk_valid && pk_ready) begin
          take_beat(`FRS_SRC_PACKER, pk_data);
          src_beats++;
        end
      end

      if (wvalid && wready) begin
        w_seen++;
        if (first_w < 0) first_w = cycle;
        last_w = cycle;
      end
      if (awvalid && !aw_wait && stop && stop_q) fail("burst issued while stopped");

      // every error response is reported once, in order
      if (err_valid) begin
        err_seen++;
        if (err_pending.size() == 0) begin
          fail("err_valid with no error response");
        end else if (err_pending.pop_front() != err_resp) begin
          fail($sformatf("err_resp %0d does not match the response", err_resp));
        end
      end
      if (bvalid && bready && bresp[1]) err_pending.push_back(bresp);
      aw_wait <= awvalid && !awready;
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
    assert_fails = u_dut.u_dma_wr_chk.fails + u_dut.u_axi_chk.fails;
    $display(
        "%s: %0d checks, %0d source beats, %0d dropped, %0d W beats, %0d bursts, %0d errors reported",
        test_name, checks, src_beats, dropped, w_seen, u_mem.aw_count, err_seen);
    if (errors == 0 && u_mem.errors == 0 && assert_fails == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d testbench errors, %0d memory model errors, %0d assertion failures", errors,
             u_mem.errors, assert_fails);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while ((!idle || !u_mem.quiet() || cmd_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) fail("engine not idle");
    if (!u_mem.quiet()) fail("bursts still open at the slave");
    if (u_mem.aw_count != u_mem.w_bursts || u_mem.aw_count != u_mem.b_count) begin
      fail($sformatf("%0d AW, %0d W bursts, %0d B", u_mem.aw_count, u_mem.w_bursts, u_mem.b_count));
    end
    checks++;
  endtask

  // memory against every beat taken; all_taken asks that every one was written
  task automatic compare_memory(input bit all_taken);
    int missing = 0;
    int written = 0;
    foreach (expect_mem[index]) begin
      if (u_mem.writes_at({index, 3'd0}) == 0) begin
        missing++;
      end else begin
        written++;
        if (u_mem.writes_at({index, 3'd0}) != 1)
          fail($sformatf("word %h written more than once", {index, 3'd0}));
        if (u_mem.peek({index, 3'd0}) !== expect_mem[index]) begin
          fail($sformatf(
               "word %h holds %h, expected %h",
               {
                 index, 3'd0
               },
               u_mem.peek(
                   {index, 3'd0}
               ),
               expect_mem[index]
               ));
        end
      end
      checks++;
    end
    if (all_taken && missing != 0) fail($sformatf("%0d words never written", missing));
    if (u_mem.wcount.num() != written) begin
      fail($sformatf("%0d words written outside the commands", u_mem.wcount.num() - written));
    end
    $display("memory: %0d words expected, %0d written", expect_mem.num(), written);
  endtask

  task automatic test_basic();
    int beats;
    int stall_at;
    next_free = 40'h00_2000_0000;
    for (int i = 0; i < 40; i++) begin
      if (i == 12) next_free = 40'h00_FFFF_F000 - 40'd1024;
      if (i == 36) next_free = 40'hFF_FFF8_0000;
      beats = $urandom_range(3) == 0 ? $urandom_range(1, 40) : $urandom_range(40, 1200);
      if (i == 20) beats = 3000;
      send(make(1'($urandom), beats, 140));
      if (i == 20) begin
        // sources stall mid-command: every burst already issued must still finish
        repeat (50) @(posedge clk);
        src_hold = 1;
        repeat (800) @(posedge clk);
        if (u_mem.aw_count != u_mem.w_bursts || u_mem.aw_count != u_mem.b_count) begin
          fail($sformatf(
               "sources stalled: %0d AW, %0d W bursts, %0d B",
               u_mem.aw_count,
               u_mem.w_bursts,
               u_mem.b_count
               ));
        end
        if (idle) fail("idle with a command still filling");
        checks++;
        src_hold = 0;
      end
      if ($urandom_range(3) == 0) repeat ($urandom_range(200)) @(posedge clk);
    end
    wait_idle(200000);
    compare_memory(1);
  endtask

  task automatic test_errors();
    cmd_t c;
    next_free = 40'h04_0000_0000;
    send(make(`FRS_SRC_UNLOAD, 256, 0));
    c = make(`FRS_SRC_PACKER, 100, 20);
    u_mem.inject_b(c.addr, `FRS_RESP_DECERR);
    send(c);
    send(make(`FRS_SRC_UNLOAD, 64, 20));
    c = make(`FRS_SRC_UNLOAD, 33, 20);
    u_mem.inject_b(c.addr, `FRS_RESP_SLVERR);
    send(c);
    send(make(`FRS_SRC_PACKER, 300, 20));
    wait_idle(100000);
    repeat (5) @(posedge clk);
    if (err_seen != 2 || err_pending.size() != 0) begin
      fail($sformatf("%0d errors reported, expected 2", err_seen));
    end
    checks++;
    compare_memory(1);
  endtask

  // stop at a random point, then resume
  task automatic test_stop();
    int wait_cycles;
    int waited;
    int aw_before;
    next_free = 40'h06_0000_0000;
    for (int round = 0; round < 8; round++) begin
      wait_cycles = $urandom_range(10, 900);
      if (round == 5) u_mem.b_lat = 300;
      fork
        begin
          for (int i = 0; i < 5; i++) send(make(1'($urandom), $urandom_range(20, 700), 100));
        end
        repeat (wait_cycles) @(posedge clk);
      join_any
      disable fork;

      @(negedge clk);
      cmd_valid = 1'b0;
      aw_before = u_mem.aw_count;
      stop = 1'b1;
      repeat (30) @(posedge clk);
      ul_budget = 0;
      pk_budget = 0;
      waited = 0;
      while (!idle && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (!idle) fail("engine not idle under stop");
      if (!u_mem.quiet()) fail("engine idle with bursts open");
      if (u_mem.aw_count != u_mem.w_bursts || u_mem.aw_count != u_mem.b_count) begin
        fail(
            $sformatf(
            "after stop: %0d AW, %0d W bursts, %0d B", u_mem.aw_count, u_mem.w_bursts, u_mem.b_count
            ));
      end
      if (u_mem.aw_count > aw_before + 1) fail("bursts issued after stop");
      checks++;
      repeat ($urandom_range(1, 20)) @(posedge clk);
      @(negedge clk);
      ul_valid = 1'b0;
      pk_valid = 1'b0;
      fill_q.delete();
      fill_index = 0;
      stop = 1'b0;
      u_mem.b_lat = 30;
      repeat ($urandom_range(1, 5)) @(posedge clk);
    end
    compare_memory(0);

    // a clean batch after the stops
    expect_mem.delete();
    u_mem.wcount.delete();
    for (int i = 0; i < 4; i++) send(make(i % 2, 200 + 37 * i, 50));
    wait_idle(100000);
    compare_memory(1);
  endtask

  // write rate with a source that never idles
  task automatic test_perf();
    real rate;
    real floor_rate;
    ul_gap = 0;
    pk_gap = 0;
    next_free = 40'h08_0000_0000;
    send(make(`FRS_SRC_UNLOAD, 4096, 0));
    send(make(`FRS_SRC_PACKER, 16384, 0));
    send(make(`FRS_SRC_UNLOAD, 4096, 0));
    wait_idle(200000);
    rate = real'(w_seen) / real'(last_w - first_w + 1);
    floor_rate = 0.95 * (100 - u_mem.w_low) / 100.0;
    void'($value$plusargs("rate_floor=%f", floor_rate));
    $display("write rate: %0d beats, %.3f beats/cycle, WREADY low %0d%%, peak bursts open %0d",
             w_seen, rate, u_mem.w_low, u_mem.wr_out_max);
    if (rate < floor_rate) fail($sformatf("write rate %.3f below %.3f", rate, floor_rate));
    checks++;
    compare_memory(1);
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
      "stop":   test_stop();
      "perf":   test_perf();
      default:  fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
