`timescale 1ns / 1ps
`include "frs_ntt_defs.vh"

module tb_ntt_dma_wr;

  parameter NUM_LANES = 16;

  localparam int SEG_BEATS = NUM_LANES / 4;
  localparam int SEG_BYTES = 8 * NUM_LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic         awvalid;
  logic         awready;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;

  logic         wr_valid = 1'b0;
  logic         wr_ready;
  logic [255:0] wr_data = '0;
  logic         wr_last = 1'b0;
  logic [ 39:0] wr_addr = '0;
  logic [  5:0] wr_limb = '0;
  logic [  1:0] wr_phase = 2'd1;
  logic         wr_err_valid;
  logic [  1:0] wr_err_resp;
  logic [  5:0] wr_err_limb;
  logic [  1:0] wr_err_phase;
  logic         stop = 1'b0;
  logic         wr_idle;

  frs_ntt_dma_wr #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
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
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_addr      (wr_addr),
      .wr_limb      (wr_limb),
      .wr_phase     (wr_phase),
      .wr_err_valid (wr_err_valid),
      .wr_err_resp  (wr_err_resp),
      .wr_err_limb  (wr_err_limb),
      .wr_err_phase (wr_err_phase),
      .stop         (stop),
      .wr_idle      (wr_idle)
  );

  logic         unused_arready;
  logic         unused_rvalid;
  logic [255:0] unused_rdata;
  logic [  1:0] unused_rresp;
  logic         unused_rlast;
  logic [  3:0] unused_rid;

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(1'b0),
      .arready(unused_arready),
      .araddr (40'd0),
      .arlen  (8'd0),
      .arsize (3'd5),
      .arburst(2'b01),
      .arid   (4'd0),
      .arcache(4'b0011),
      .arprot (3'd0),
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
    logic [39:0]  addr;
    logic [5:0]   limb;
    logic [1:0]   phase;
    logic [1:0]   resp;
    logic [255:0] data[SEG_BEATS];
  } segment_t;

  typedef struct {
    logic [1:0] resp;
    logic [5:0] limb;
    logic [1:0] phase;
  } error_t;

  segment_t pushed[$];
  segment_t dropped[$];
  error_t err_q[$];
  bit issued[logic [39:0]];

  string test_name = "basic";
  int errors = 0;
  int checks = 0;
  int errors_seen = 0;
  int watchdog = 400000;
  longint cycle = 0;
  int resp_percent = 0;
  int min_peak = 0;
  real min_rate = 0.0;
  longint next_addr;

  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  // bursts seen on AW, for the stop test
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) issued[awaddr] = 1'b1;
  end

  // core side: segments pushed beat by beat with random gaps, taken on the falling edge
  task automatic push_segments(input int count, input int gap_percent);
    segment_t seg;
    int sent = 0;
    int beat = 0;
    bit taken = 1'b0;
    while (sent < count) begin
      @(negedge clk);
      if (taken) begin
        wr_valid = 1'b0;
        taken = 1'b0;
      end
      if (stop) begin
        // the core drops its segment, and the engine takes the beats still presented
        if (beat > 0) dropped.push_back(seg);
        beat = 0;
        wr_valid = 1'b0;
        continue;
      end
      if (!wr_valid) begin
        if ($urandom_range(99) < gap_percent) continue;
        if (beat == 0) begin
          seg.addr  = 40'(next_addr);
          seg.limb  = 6'($urandom_range(63));
          seg.phase = $urandom_range(1) ? `FRS_NTT_PH_PASS2 : `FRS_NTT_PH_PASS1;
          seg.resp  = 2'd0;
          if ($urandom_range(99) < resp_percent) begin
            seg.resp = $urandom_range(1) ? 2'd2 : 2'd3;
            u_mem.inject_b(seg.addr, seg.resp);
          end
          for (int b = 0; b < SEG_BEATS; b++) begin
            for (int k = 0; k < 8; k++) seg.data[b][32*k+:32] = $urandom;
          end
          next_addr = next_addr + SEG_BYTES * (1 + $urandom_range(2));
        end
        wr_addr  = seg.addr;
        wr_limb  = seg.limb;
        wr_phase = seg.phase;
        wr_data  = seg.data[beat];
        wr_last  = (beat == SEG_BEATS - 1);
        wr_valid = 1'b1;
      end
      if (wr_ready) begin
        taken = 1'b1;
        if (beat == SEG_BEATS - 1) begin
          pushed.push_back(seg);
          if (seg.resp[1]) err_q.push_back('{seg.resp, seg.limb, seg.phase});
          beat = 0;
          sent++;
        end else begin
          beat++;
        end
      end
    end
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  // error pulses in B order
  always @(negedge clk) begin
    if (rst_n && wr_err_valid) begin
      errors_seen++;
      if (err_q.size() == 0) begin
        fail(
            $sformatf(
            "error resp %0d limb %0d phase %0d not expected", wr_err_resp, wr_err_limb, wr_err_phase
            ));
      end else begin
        error_t e;
        e = err_q.pop_front();
        checks++;
        if (wr_err_resp != e.resp || wr_err_limb != e.limb || wr_err_phase != e.phase) begin
          fail($sformatf(
               "error resp %0d limb %0d phase %0d, expected %0d %0d %0d",
               wr_err_resp,
               wr_err_limb,
               wr_err_phase,
               e.resp,
               e.limb,
               e.phase
               ));
        end
      end
    end
  end

  task automatic wait_idle();
    int waited = 0;
    while ((!wr_idle || !u_mem.quiet()) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    checks++;
    if (!wr_idle) fail("engine not idle");
  endtask

  // every segment of the engine in memory exactly once, dropped ones nowhere
  task automatic check_memory();
    segment_t seg;
    logic [63:0] word;
    while (pushed.size() > 0) begin
      seg = pushed.pop_front();
      for (int b = 0; b < SEG_BEATS; b++) begin
        for (int k = 0; k < 4; k++) begin
          word = u_mem.peek(seg.addr + 40'(32 * b + 8 * k));
          checks++;
          if (word != seg.data[b][64*k+:64] || u_mem.writes_at(
                  seg.addr + 40'(32 * b + 8 * k)
              ) != 1) begin
            fail($sformatf(
                 "segment %h beat %0d word %0d: %h written %0d times, expected %h",
                 seg.addr,
                 b,
                 k,
                 word,
                 u_mem.writes_at(
                     seg.addr + 40'(32 * b + 8 * k)
                 ),
                 seg.data[b][64*k+:64]
                 ));
          end
        end
      end
    end
    while (dropped.size() > 0) begin
      seg = dropped.pop_front();
      checks++;
      for (int b = 0; b < SEG_BEATS; b++) begin
        if (u_mem.writes_at(seg.addr + 40'(32 * b)) != 0) begin
          fail($sformatf("dropped segment %h written", seg.addr));
        end
      end
    end
    if (err_q.size() > 0) fail($sformatf("%0d error pulses missing", err_q.size()));
  endtask

  // stop changes half way between the edges, so the drivers see it settled
  task automatic stop_now();
    segment_t seg;
    segment_t kept[$];
    @(posedge clk);
    #0.5;
    stop = 1'b1;
    wait_idle();

    // segments without an AW are gone, with their errors
    err_q.delete();
    while (pushed.size() > 0) begin
      seg = pushed.pop_front();
      if (issued.exists(seg.addr)) begin
        kept.push_back(seg);
      end else begin
        dropped.push_back(seg);
      end
    end
    pushed = kept;
    @(posedge clk);
    #0.5;
    stop = 1'b0;
  endtask

  task automatic measure(input int count);
    longint start;
    int peak = 0;
    real rate;
    start = cycle;
    fork
      push_segments(count, 0);
      begin
        while (!wr_idle || cycle < start + 8) begin
          @(negedge clk);
          if (int'(u_dut.outstanding_reg) > peak) peak = int'(u_dut.outstanding_reg);
        end
      end
    join
    wait_idle();
    rate = real'(count * SEG_BEATS) / real'(cycle - start);
    $display("write rate %.3f beats a cycle, %0d beats in %0d cycles, peak %0d beats awaiting B",
             rate, count * SEG_BEATS, cycle - start, peak);
    checks++;
    if (peak < min_peak) fail($sformatf("peak of %0d beats, below %0d", peak, min_peak));
    if (rate < min_rate) fail($sformatf("write rate %.3f, below %.3f", rate, min_rate));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("min_peak=%d", min_peak));
    void'($value$plusargs("min_rate=%f", min_rate));
    u_mem.rd_limit = 1 << 20;
    u_mem.wr_limit = 1 << 20;
    next_addr = 64'($urandom_range(0, 32'h07FF_FFFF)) << 12;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "basic": begin
        push_segments(400, 30);
        wait_idle();
      end
      "errors": begin
        resp_percent = 5;
        push_segments(400, 10);
        wait_idle();
      end
      "stop": begin
        resp_percent = 3;
        for (int round = 0; round < 8; round++) begin
          fork
            push_segments(150, 5);
            begin
              repeat ($urandom_range(10, 300)) @(negedge clk);
              stop_now();
            end
          join
          wait_idle();
        end
      end
      "perf":  measure(8 * `FRS_NTT_WR_WINDOW / SEG_BEATS);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    check_memory();
    finish_test();
  end

  initial begin
    #0;
    while (cycle < watchdog) @(posedge clk);
    fail("watchdog expired");
    finish_test();
  end

  task automatic finish_test();
    int assert_fails;
    assert_fails = u_dut.u_dma_wr_chk.fails;
    $display("%s: %0d checks, %0d error pulses", test_name, checks, errors_seen);
    if (errors == 0 && u_mem.errors == 0 && assert_fails == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d testbench errors, %0d memory model errors, %0d assertion failures", errors,
             u_mem.errors, assert_fails);
      $display("TEST FAILED");
    end
    $finish;
  endtask

endmodule
