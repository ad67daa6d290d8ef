`timescale 1ns / 1ps
`include "frs_ntt_defs.vh"

module tb_ntt_dma_rd;

  parameter LOG_N_MAX = 17;
  parameter NUM_LANES = 16;

  localparam int WORD_W = (LOG_N_MAX + 1) / 2;
  localparam int SEG_BEATS = NUM_LANES / 4;
  localparam int SEG_BYTES = 8 * NUM_LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic              arvalid;
  logic              arready;
  logic [      39:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic [       3:0] arid;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic              rvalid;
  logic              rready;
  logic [     255:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic [       3:0] rid;

  logic              rd_cmd_valid = 1'b0;
  logic              rd_cmd_ready;
  logic [      39:0] rd_cmd_addr = '0;
  logic [       1:0] rd_cmd_region = '0;
  logic [WORD_W-1:0] rd_cmd_word = '0;
  logic [       5:0] rd_cmd_limb = '0;
  logic [       1:0] rd_cmd_phase = 2'd1;
  logic              ld_valid;
  logic [       1:0] ld_region;
  logic [WORD_W-1:0] ld_word;
  logic [       1:0] ld_beat;
  logic [     255:0] ld_data;
  logic              prm_cmd_valid = 1'b0;
  logic              prm_cmd_ready;
  logic [      39:0] prm_cmd_addr = '0;
  logic [       5:0] prm_cmd_beats = '0;
  logic              prm_valid;
  logic [     255:0] prm_data;
  logic [       5:0] q_limb;
  logic [      35:0] q_value;
  logic              rd_err_valid;
  logic [       2:0] rd_err_status;
  logic [       1:0] rd_err_resp;
  logic [       5:0] rd_err_limb;
  logic [       1:0] rd_err_phase;
  logic              stop = 1'b0;
  logic              rd_idle;

  frs_ntt_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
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
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_region(rd_cmd_region),
      .rd_cmd_word  (rd_cmd_word),
      .rd_cmd_limb  (rd_cmd_limb),
      .rd_cmd_phase (rd_cmd_phase),
      .ld_valid     (ld_valid),
      .ld_region    (ld_region),
      .ld_word      (ld_word),
      .ld_beat      (ld_beat),
      .ld_data      (ld_data),
      .prm_cmd_valid(prm_cmd_valid),
      .prm_cmd_ready(prm_cmd_ready),
      .prm_cmd_addr (prm_cmd_addr),
      .prm_cmd_beats(prm_cmd_beats),
      .prm_valid    (prm_valid),
      .prm_data     (prm_data),
      .q_limb       (q_limb),
      .q_value      (q_value),
      .rd_err_valid (rd_err_valid),
      .rd_err_status(rd_err_status),
      .rd_err_resp  (rd_err_resp),
      .rd_err_limb  (rd_err_limb),
      .rd_err_phase (rd_err_phase),
      .stop         (stop),
      .rd_idle      (rd_idle)
  );

  logic       unused_awready;
  logic       unused_wready;
  logic       unused_bvalid;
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
      .awaddr (40'd0),
      .awlen  (8'd0),
      .awsize (3'd5),
      .awburst(2'b01),
      .awid   (4'd0),
      .awcache(4'b0011),
      .awprot (3'd0),
      .wvalid (1'b0),
      .wready (unused_wready),
      .wdata  (256'd0),
      .wstrb  (32'd0),
      .wlast  (1'b0),
      .bvalid (unused_bvalid),
      .bready (1'b0),
      .bresp  (unused_bresp),
      .bid    (unused_bid)
  );

  // registered q lookup, as setup provides it
  logic [35:0] q_table[64];
  always @(posedge clk) q_value <= q_table[q_limb];

  typedef struct {
    bit                param;
    logic [1:0]        region;
    logic [WORD_W-1:0] word;
    int                beat;
    logic [255:0]      data;
  } beat_t;

  typedef struct {
    logic [2:0] status;
    logic [1:0] resp;
    logic [5:0] limb;
    logic [1:0] phase;
  } error_t;

  beat_t exp_q[$];
  error_t err_q[$];

  string test_name = "basic";
  int errors = 0;
  int checks = 0;
  int beats_out = 0;
  int errors_seen = 0;
  int watchdog = 400000;
  longint cycle = 0;
  int bad_percent = 0;
  int resp_percent = 0;
  longint next_addr;
  longint prm_addr;
  int min_peak = 0;
  real min_rate = 0.0;

  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  // a residue below q, often close to it to exercise both halves of the compare
  function automatic logic [63:0] good_word(input logic [35:0] q);
    case ($urandom_range(
        3
    ))
      0: return 64'(q - 36'd1);
      1: return {28'd0, q[35:18], 18'($urandom_range(0, 32'(q[17:0]) - 1))};
      default: return 64'({$urandom, $urandom} % 64'(q));
    endcase
  endfunction

  function automatic logic [63:0] bad_word(input logic [35:0] q);
    case ($urandom_range(
        3
    ))
      0: return 64'(q);
      1: return {28'd0, q[35:18] + 18'd0, 18'h3FFFF} | 64'(q);
      2: return 64'(q) | (64'd1 << $urandom_range(36, 63));
      default: return 64'h0000_000F_FFFF_FFFF;
    endcase
  endfunction

  // fills one segment in memory and queues its expected beats and errors
  task automatic plan_segment(input logic [39:0] addr, input logic [1:0] region,
                              input logic [WORD_W-1:0] word, input logic [5:0] limb,
                              input logic [1:0] phase);
    logic [35:0] q;
    logic [63:0] value;
    logic [1:0] resp;
    beat_t beat;
    bit range_bad;
    q = q_table[limb];
    for (int b = 0; b < SEG_BEATS; b++) begin
      range_bad = 1'b0;
      beat = '{param: 1'b0, region: region, word: word, beat: b, data: '0};
      for (int k = 0; k < 4; k++) begin
        if ($urandom_range(99) < bad_percent) begin
          value = bad_word(q);
          range_bad = range_bad || (value[63:36] != 0) || (value[35:0] >= q);
        end else begin
          value = good_word(q);
        end
        u_mem.poke(addr + 40'(32 * b + 8 * k), value);
        beat.data[64*k+:64] = value;
      end
      resp = 2'd0;
      if ($urandom_range(99) < resp_percent) begin
        resp = $urandom_range(1) ? 2'd2 : 2'd3;
        u_mem.inject_r(addr + 40'(32 * b), resp);
      end
      exp_q.push_back(beat);
      if (resp[1]) begin
        err_q.push_back('{`FRS_NTT_ST_BUS_ERROR, resp, limb, phase});
      end else if (range_bad) begin
        err_q.push_back('{`FRS_NTT_ST_INPUT_RANGE, 2'd0, limb, phase});
      end
    end
  endtask

  task automatic plan_param(input logic [39:0] addr, input int beats);
    logic [1:0] resp;
    beat_t beat;
    for (int b = 0; b < beats; b++) begin
      beat = '{param: 1'b1, region: '0, word: '0, beat: b, data: '0};
      for (int k = 0; k < 4; k++) begin
        beat.data[64*k+:64] = u_mem.peek(addr + 40'(32 * b + 8 * k));
      end
      resp = 2'd0;
      if ($urandom_range(99) < resp_percent) begin
        resp = $urandom_range(1) ? 2'd2 : 2'd3;
        u_mem.inject_r(addr + 40'(32 * b), resp);
      end
      exp_q.push_back(beat);
      if (resp[1]) err_q.push_back('{`FRS_NTT_ST_BUS_ERROR, resp, 6'd0, `FRS_NTT_PH_PARAM});
    end
  endtask

  // core and setup side: commands driven and taken on the falling edge
  task automatic send_param(input logic [39:0] addr, input int beats);
    @(negedge clk);
    prm_cmd_addr  = addr;
    prm_cmd_beats = 6'(beats);
    prm_cmd_valid = 1'b1;
    while (!prm_cmd_ready) @(negedge clk);
    #0.1;
    plan_param(addr, beats);
    @(negedge clk);
    prm_cmd_valid = 1'b0;
  endtask

  // commands go back to back, and a segment taken with the parameter command is planned
  // first because the engine issues it first
  task automatic send_segments(input int count, input int gap_percent);
    int sent = 0;
    bit taken = 1'b0;
    while (sent < count) begin
      @(negedge clk);
      if (taken) begin
        rd_cmd_valid = 1'b0;
        taken = 1'b0;
      end
      if (stop) begin
        rd_cmd_valid = 1'b0;
        continue;
      end
      if (!rd_cmd_valid) begin
        if ($urandom_range(99) < gap_percent) continue;
        rd_cmd_addr   = 40'(next_addr);
        rd_cmd_region = 2'($urandom_range(3));
        rd_cmd_word   = WORD_W'($urandom);
        rd_cmd_limb   = 6'($urandom_range(63));
        rd_cmd_phase  = $urandom_range(1) ? `FRS_NTT_PH_PASS2 : `FRS_NTT_PH_PASS1;
        rd_cmd_valid  = 1'b1;
      end
      if (rd_cmd_ready) begin
        plan_segment(rd_cmd_addr, rd_cmd_region, rd_cmd_word, rd_cmd_limb, rd_cmd_phase);
        next_addr = next_addr + SEG_BYTES * (1 + $urandom_range(2));
        sent++;
        taken = 1'b1;
      end
    end
    @(negedge clk);
    rd_cmd_valid = 1'b0;
  endtask

  // deliveries and error pulses, compared in order
  always @(negedge clk) begin
    if (rst_n) begin
      if (stop && (ld_valid || prm_valid || rd_err_valid)) fail("output while stopped");
      if (ld_valid || prm_valid) begin
        beats_out++;
        if (exp_q.size() == 0) begin
          fail("beat delivered with none expected");
        end else begin
          beat_t e;
          e = exp_q.pop_front();
          checks++;
          if (prm_valid != e.param || (ld_valid && prm_valid)) begin
            fail($sformatf("beat on the wrong port, parameter %0d", e.param));
          end else if (prm_valid && prm_data != e.data) begin
            fail($sformatf("parameter beat %0d data %h, expected %h", e.beat, prm_data, e.data));
          end else if (ld_valid && (ld_region != e.region || ld_word != e.word ||
                                    int'(ld_beat) != e.beat || ld_data != e.data)) begin
            fail($sformatf(
                 "beat %0d:%0d:%0d, expected %0d:%0d:%0d or data %h",
                 ld_region,
                 ld_word,
                 ld_beat,
                 e.region,
                 e.word,
                 e.beat,
                 e.data
                 ));
          end
        end
      end
      if (rd_err_valid) begin
        errors_seen++;
        if (err_q.size() == 0) begin
          fail($sformatf(
               "error %0d limb %0d phase %0d not expected", rd_err_status, rd_err_limb, rd_err_phase
               ));
        end else begin
          error_t e;
          e = err_q.pop_front();
          checks++;
          if (rd_err_status != e.status || rd_err_resp != e.resp || rd_err_limb != e.limb ||
              rd_err_phase != e.phase) begin
            fail($sformatf(
                 "error %0d resp %0d limb %0d phase %0d, expected %0d %0d %0d %0d",
                 rd_err_status,
                 rd_err_resp,
                 rd_err_limb,
                 rd_err_phase,
                 e.status,
                 e.resp,
                 e.limb,
                 e.phase
                 ));
          end
        end
      end
    end
  end

  // rd_idle under stop: from the third stop cycle on it is high exactly when no burst is
  // presented on AR and every beat of the issued bursts has been accepted
  int stop_cycles = 0;
  int beats_owed = 0;
  int idle_after_beat = 0;
  bit beat_in_stop = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      beats_owed = 0;
    end else begin
      stop_cycles = stop ? stop_cycles + 1 : 0;
      if (stop_cycles == 1) beat_in_stop = 1'b0;
      if (stop_cycles >= 3) begin
        bit expect_idle;
        expect_idle = !arvalid && (beats_owed == 0);
        if (rd_idle != expect_idle) begin
          fail($sformatf("rd_idle %0d in stop cycle %0d with %0d beats owed and arvalid %0d",
                         rd_idle, stop_cycles, beats_owed, arvalid));
        end else if (rd_idle && beat_in_stop) begin
          idle_after_beat++;
          checks++;
          beat_in_stop = 1'b0;
        end
      end
      if (arvalid && arready) beats_owed += int'(arlen) + 1;
      if (rvalid && rready) begin
        beats_owed--;
        if (stop_cycles >= 2) beat_in_stop = 1'b1;
      end
    end
  end

  // waits for every expected beat and for the engine to go idle
  task automatic drain();
    int waited = 0;
    while ((exp_q.size() > 0 || err_q.size() > 0 || !rd_idle || !u_mem.quiet()) &&
           waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    if (exp_q.size() > 0 || err_q.size() > 0) begin
      fail($sformatf("%0d beats and %0d errors never delivered", exp_q.size(), err_q.size()));
    end
    if (!rd_idle) fail("engine not idle after the drain");
  endtask

  // stop in the middle of traffic, after which nothing of it may come out
  // stop changes half way between the edges, so the drivers see it settled
  task automatic stop_now();
    int waited = 0;
    @(posedge clk);
    #0.5;
    stop = 1'b1;
    exp_q.delete();
    err_q.delete();
    repeat ($urandom_range(1, 3)) @(negedge clk);
    while (!rd_idle && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!rd_idle) fail("engine not idle under stop");
    if (!u_mem.quiet()) fail("memory busy with the engine idle");
    @(posedge clk);
    #0.5;
    stop = 1'b0;
  endtask

  task automatic measure(input int count);
    longint start;
    longint last;
    int beats;
    int peak = 0;
    real rate;
    start = cycle;
    fork
      send_segments(count, 0);
      begin
        while (exp_q.size() > 0 || cycle < start + 8) begin
          @(negedge clk);
          if (int'(u_dut.inflight_reg) > peak) peak = int'(u_dut.inflight_reg);
        end
      end
    join
    drain();
    last  = cycle;
    beats = count * SEG_BEATS;
    rate  = real'(beats) / real'(last - start);
    $display("read rate %.3f beats a cycle, %0d beats in %0d cycles, window peak %0d beats", rate,
             beats, last - start, peak);
    checks++;
    if (peak < min_peak) fail($sformatf("window peak of %0d beats, below %0d", peak, min_peak));
    if (rate < min_rate) fail($sformatf("read rate %.3f, below %.3f", rate, min_rate));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("min_peak=%d", min_peak));
    void'($value$plusargs("min_rate=%f", min_rate));
    u_mem.rd_limit = 1 << 20;
    u_mem.wr_limit = 1 << 20;
    for (int l = 0; l < 64; l++) begin
      case (l % 4)
        0: q_table[l] = 36'hF_FFFF_FFFB;
        1: q_table[l] = {18'($urandom), 18'h00001};
        2: q_table[l] = 36'($urandom_range(3, 1000)) | 36'd1;
        default: q_table[l] = {4'($urandom_range(1, 15)), 32'($urandom)} | 36'd1;
      endcase
    end
    next_addr = 64'($urandom_range(0, 32'h07FF_FFFF)) << 12;
    prm_addr  = 64'h80_0000_0000 + (64'($urandom_range(0, 32'h07FF_FFFF)) << 12);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "basic": begin
        send_param(40'(prm_addr - 32 * 5), 32);
        drain();
        send_segments(300, 30);
        drain();
      end
      "range": begin
        bad_percent = 3;
        send_segments(400, 10);
        drain();
      end
      "errors": begin
        resp_percent = 4;
        bad_percent  = 2;
        send_param(40'(prm_addr - 32 * 9), 17);
        send_segments(300, 10);
        drain();
      end
      "stop": begin
        for (int round = 0; round < 6; round++) begin
          fork
            send_param(40'(prm_addr + 4096 * round - 32 * $urandom_range(1, 31)), $urandom_range(
                       1, 32));
            send_segments(200, 5);
            begin
              repeat ($urandom_range(10, 400)) @(negedge clk);
              stop_now();
            end
          join
          drain();
          next_addr = next_addr + 8192;
        end
        send_segments(100, 5);
        drain();
      end
      "stop_idle": begin
        for (int round = 0; round < 24; round++) begin
          fork
            send_segments(60, 20);
            begin
              repeat ($urandom_range(5, 120)) @(negedge clk);
              stop_now();
            end
          join
          drain();
          next_addr = next_addr + 8192;
        end
        $display("rd_idle rose after a beat taken under stop in %0d of 24 stops", idle_after_beat);
        if (idle_after_beat < 12) begin
          fail($sformatf("only %0d stops ended with a beat taken under stop", idle_after_beat));
        end
      end
      "perf":  measure(8 * `FRS_NTT_RD_WINDOW / SEG_BEATS);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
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
    assert_fails = u_dut.u_dma_rd_chk.fails;
    $display("%s: %0d checks, %0d beats, %0d error pulses", test_name, checks, beats_out,
             errors_seen);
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
