`timescale 1ns / 1ps
`include "frs_ks_defs.vh"

module tb_ks_dma_wr;

  parameter BUF_XFORM = 64;
  parameter BUF_BCONV = 64;
  parameter BUF_MAC = 64;

  localparam int CLIENTS = `FRS_KS_WR_CLIENTS;
  localparam int WC_W = `FRS_KS_WC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // bus
  logic               awvalid;
  logic               awready;
  logic [       39:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awid;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic [      255:0] wdata;
  logic [       31:0] wstrb;
  logic               wlast;
  logic               bvalid;
  logic               bready;
  logic [        1:0] bresp;

  // clients, in client number order
  logic [CLIENTS-1:0] cmd_valid = '0;
  logic [CLIENTS-1:0] cmd_ready;
  logic [   WC_W-1:0] cmd_word         [CLIENTS];
  logic [CLIENTS-1:0] data_valid = '0;
  logic [CLIENTS-1:0] data_ready;
  logic [      255:0] data_word        [CLIENTS];

  logic [       23:0] count            [CLIENTS];
  logic               err_valid;
  logic [        1:0] err_resp;
  logic [        2:0] err_area;
  logic [        2:0] err_step;
  logic               job_start = 1'b0;
  logic               stop = 1'b0;
  logic               wr_idle;

  initial begin
    for (int c = 0; c < CLIENTS; c++) begin
      cmd_word[c]  = '0;
      data_word[c] = '0;
    end
  end

  frs_ks_dma_wr #(
      .BUF_XFORM(BUF_XFORM),
      .BUF_BCONV(BUF_BCONV),
      .BUF_MAC  (BUF_MAC)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awid     (awid),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bresp    (bresp),
      .m_axi_bid      (4'd0),
      .xf_wr_valid    (cmd_valid[0]),
      .xf_wr_ready    (cmd_ready[0]),
      .xf_wr_cmd      (cmd_word[0]),
      .xf_wdata_valid (data_valid[0]),
      .xf_wdata_ready (data_ready[0]),
      .xf_wdata       (data_word[0]),
      .bc_wr_valid    (cmd_valid[1]),
      .bc_wr_ready    (cmd_ready[1]),
      .bc_wr_cmd      (cmd_word[1]),
      .bc_wdata_valid (data_valid[1]),
      .bc_wdata_ready (data_ready[1]),
      .bc_wdata       (data_word[1]),
      .mac_wr_valid   (cmd_valid[2]),
      .mac_wr_ready   (cmd_ready[2]),
      .mac_wr_cmd     (cmd_word[2]),
      .mac_wdata_valid(data_valid[2]),
      .mac_wdata_ready(data_ready[2]),
      .mac_wdata      (data_word[2]),
      .b_count_xform  (count[0]),
      .b_count_bconv  (count[1]),
      .b_count_mac    (count[2]),
      .wr_err_valid   (err_valid),
      .wr_err_resp    (err_resp),
      .wr_err_area    (err_area),
      .wr_err_step    (err_step),
      .job_start      (job_start),
      .stop           (stop),
      .wr_idle        (wr_idle)
  );

  logic         arready_unused;
  logic         rvalid_unused;
  logic [255:0] rdata_unused;
  logic [  1:0] rresp_unused;
  logic         rlast_unused;

  tb_ks_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(1'b0),
      .arready(arready_unused),
      .araddr (40'd0),
      .arlen  (8'd0),
      .rvalid (rvalid_unused),
      .rready (1'b0),
      .rdata  (rdata_unused),
      .rresp  (rresp_unused),
      .rlast  (rlast_unused),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awlen  (awlen),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp)
  );

  frs_ks_axi_chk u_axi_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(1'b0),
      .m_axi_arready(1'b0),
      .m_axi_araddr (40'd0),
      .m_axi_arlen  (8'd0),
      .m_axi_arsize (3'd5),
      .m_axi_arburst(2'b01),
      .m_axi_arid   (4'd0),
      .m_axi_arcache(4'b0011),
      .m_axi_arprot (3'd0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (1'b0),
      .m_axi_rdata  (256'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rid    (4'd0),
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
      .m_axi_bid    (4'd0)
  );

  typedef struct {
    logic [39:0] addr;
    int          beats;
    logic [2:0]  area;
    logic [2:0]  step;
  } wcmd_t;

  typedef struct {
    int          client;
    logic [39:0] addr;
    int          len;
    logic [2:0]  area;
    logic [2:0]  step;
  } burst_t;

  // commands on offer and being split, the words sent, the bursts seen
  wcmd_t plan_q[CLIENTS][$];
  wcmd_t track_q[CLIENTS][$];
  logic [63:0] sent[logic [36:0]];
  burst_t b_order[$];
  burst_t written[$];
  int model_count[CLIENTS];
  int aw_per_client[CLIENTS];

  string test_name = "basic";
  int errors = 0;
  int checks = 0;
  int splits = 0;
  int min_splits = 0;
  int interleaves = 0;
  int jobs_with_error = 0;
  int stops_busy = 0;
  int words_dropped = 0;
  int last_b_client = -1;
  longint cycle = 0;
  longint watchdog = 500000;
  int longest_drain = 0;
  int longest_stop = 0;

  int gap_percent = 30;
  int max_beats = 200;
  bit aligned = 1'b0;
  bit running = 1'b0;
  bit stopping = 1'b0;
  logic [39:0] next_addr[CLIENTS];

  bit err_expected = 1'b0;
  burst_t err_burst;
  logic [1:0] err_resp_expected;
  bit err_reported = 1'b0;

  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // commands of a client: random spans, or limbs and tiles as the units write them
  function automatic wcmd_t make_command(input int c);
    wcmd_t wc;
    int beats;
    if (aligned) begin
      beats = chance(50) ? 64 : 256;
      next_addr[c] = (next_addr[c] + 40'h7FF) & ~40'h7FF;
    end else begin
      beats = chance(2) ? 0 : $urandom_range(max_beats, 1);
    end
    wc.addr = next_addr[c];
    wc.beats = beats;
    wc.area = 3'($urandom_range(4));
    wc.step = 3'($urandom_range(4));
    next_addr[c] = wc.addr + 40'(32 * (beats + (aligned ? 0 : $urandom_range(3))));
    return wc;
  endfunction

  task automatic send_commands(input int c);
    wcmd_t wc;
    foreach (plan_q[c][n]) begin
      if (stopping) break;
      wc = plan_q[c][n];
      @(negedge clk);
      while (chance(gap_percent) && !stopping) @(negedge clk);
      if (stopping) break;
      cmd_word[c] = '0;
      cmd_word[c][`FRS_KS_WC_ADDR] = wc.addr;
      cmd_word[c][`FRS_KS_WC_BEATS] = 16'(wc.beats);
      cmd_word[c][`FRS_KS_WC_AREA] = wc.area;
      cmd_word[c][`FRS_KS_WC_STEP] = wc.step;
      cmd_valid[c] = 1'b1;
      forever begin
        @(posedge clk);
        if (stopping) break;
        if (cmd_ready[c]) begin
          track_q[c].push_back(wc);
          break;
        end
      end
      @(negedge clk);
      cmd_valid[c] = 1'b0;
    end
    cmd_valid[c] = 1'b0;
  endtask

  // beats of the commands in order, back to back unless a gap is drawn
  task automatic send_data(input int c);
    logic [255:0] beat;
    foreach (plan_q[c][n]) begin
      for (int b = 0; b < plan_q[c][n].beats && !stopping; b++) begin
        @(negedge clk);
        data_valid[c] = 1'b0;
        while (chance(gap_percent) && !stopping) @(negedge clk);
        if (stopping) break;
        beat = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        data_word[c] = beat;
        data_valid[c] = 1'b1;
        forever begin
          @(posedge clk);
          if (stopping) break;
          if (data_ready[c]) begin
            for (int k = 0; k < 4; k++) begin
              logic [39:0] word_addr;
              word_addr = plan_q[c][n].addr + 40'(32 * b + 8 * k);
              sent[word_addr[39:3]] = beat[64*k+:64];
            end
            break;
          end
          @(negedge clk);
        end
      end
      if (stopping) break;
    end
    @(negedge clk);
    data_valid[c] = 1'b0;
  endtask

  task automatic run_client(input int c, input int commands);
    plan_q[c].delete();
    for (int n = 0; n < commands; n++) plan_q[c].push_back(make_command(c));
    fork
      send_commands(c);
      send_data(c);
    join
  endtask

  task automatic run_all(input int commands);
    fork
      run_client(0, commands);
      run_client(1, commands);
      run_client(2, commands);
    join
  endtask

  // bursts against the commands of their client
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      int c;
      c = int'(awaddr[39:36]) - 1;
      if (c < 0 || c >= CLIENTS) begin
        fail($sformatf("burst at %h outside every client's region", awaddr));
      end else begin
        while (track_q[c].size() > 0 && track_q[c][0].beats == 0) void'(track_q[c].pop_front());
        if (track_q[c].size() == 0) begin
          fail($sformatf("client %0d burst at %h with no command", c, awaddr));
        end else begin
          wcmd_t  h;
          burst_t b;
          h = track_q[c][0];
          checks++;
          if (awaddr != h.addr || int'(awlen) + 1 > h.beats) begin
            fail($sformatf(
                 "client %0d burst %h+%0d, expected %h with %0d beats left",
                 c,
                 awaddr,
                 awlen + 1,
                 h.addr,
                 h.beats
                 ));
          end
          if (aligned && awlen != 8'd15) fail($sformatf("burst of %0d beats in a limb", awlen + 1));
          if (int'(awlen) + 1 < h.beats && int'(awaddr[11:5]) + int'(awlen) == 127) splits++;
          b = '{c, awaddr, int'(awlen) + 1, h.area, h.step};
          b_order.push_back(b);
          written.push_back(b);
          aw_per_client[c]++;
          track_q[c][0].addr  = h.addr + 40'(32 * (int'(awlen) + 1));
          track_q[c][0].beats = h.beats - int'(awlen) - 1;
        end
      end
    end
  end

  // B responses: counts per client, the first error of the job, and no burst after a stop
  logic stop_prev = 1'b0;
  logic aw_wait = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      for (int c = 0; c < CLIENTS; c++) begin
        if (int'(count[c]) != model_count[c]) begin
          fail($sformatf("client %0d count %0d, expected %0d", c, count[c], model_count[c]));
        end
      end
      if (err_valid) begin
        if (err_reported) begin
          fail("second error report in one job");
        end else if (!err_expected) begin
          fail($sformatf(
               "error resp %0d area %0d step %0d with none expected", err_resp, err_area, err_step
               ));
        end else begin
          checks++;
          if ({err_resp, err_area, err_step} != {err_resp_expected, err_burst.area,
                                                  err_burst.step}) begin
            fail($sformatf(
                 "error resp %0d area %0d step %0d, expected %0d %0d %0d",
                 err_resp,
                 err_area,
                 err_step,
                 err_resp_expected,
                 err_burst.area,
                 err_burst.step
                 ));
          end
        end
        err_reported = 1'b1;
      end
      if (bvalid && bready) begin
        if (b_order.size() == 0) begin
          fail("B response with no burst");
        end else begin
          burst_t b;
          b = b_order.pop_front();
          if (last_b_client >= 0 && last_b_client != b.client) interleaves++;
          last_b_client = b.client;
          if (!job_start) model_count[b.client]++;
          if (bresp[1] && !err_expected) begin
            err_expected = 1'b1;
            err_burst = b;
            err_resp_expected = bresp;
          end
        end
      end
      if (job_start) begin
        for (int c = 0; c < CLIENTS; c++) model_count[c] = 0;
      end
      if (stop && stop_prev && awvalid && !aw_wait) fail("burst issued during stop");
      stop_prev <= stop;
      aw_wait   <= awvalid && !awready;
    end
  end

  task automatic begin_job();
    @(negedge clk);
    job_start = 1'b1;
    err_expected = 1'b0;
    err_reported = 1'b0;
    @(negedge clk);
    job_start = 1'b0;
    running   = 1'b1;
    checks++;
    for (int c = 0; c < CLIENTS; c++) begin
      if (count[c] != 24'd0) fail($sformatf("client %0d count %0d after job start", c, count[c]));
    end
  endtask

  // every word of every burst seen holds what its client sent, and none was lost
  task automatic check_memory(input bit complete);
    int words = 0;
    foreach (written[n]) begin
      for (int w = 0; w < 4 * written[n].len; w++) begin
        logic [39:0] word_addr;
        word_addr = written[n].addr + 40'(8 * w);
        words++;
        if (!sent.exists(word_addr[39:3])) begin
          fail($sformatf("word %h written but never sent", word_addr));
        end else if (u_mem.peek(word_addr) != sent[word_addr[39:3]]) begin
          fail($sformatf(
               "word %h holds %h, sent %h", word_addr, u_mem.peek(word_addr), sent[word_addr[39:3]]
               ));
        end
      end
    end
    checks += words;
    if (!complete) words_dropped += sent.size() - words;
    if (complete && words != sent.size()) begin
      fail($sformatf("%0d words sent, %0d written", sent.size(), words));
    end
    written.delete();
    sent.delete();
  endtask

  task automatic drain();
    int waited = 0;
    while ((!wr_idle || !u_mem.quiet()) && waited < 30000) begin
      @(negedge clk);
      waited++;
    end
    if (waited > longest_drain) longest_drain = waited;
    repeat (8) @(negedge clk);
    if (!wr_idle) fail("engine not idle after the drain");
    if (b_order.size() > 0) fail($sformatf("%0d bursts never answered", b_order.size()));
    if (err_expected && !err_reported) fail("expected error never reported");
    running = 1'b0;
  endtask

  // stop as the sequencer does, with the clients falling silent
  task automatic stop_job();
    int waited = 0;
    @(negedge clk);
    if (b_order.size() > 0) stops_busy++;
    stop = 1'b1;
    stopping = 1'b1;
    running = 1'b0;
    repeat (2) @(negedge clk);
    while (!wr_idle && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    if (waited > longest_stop) longest_stop = waited;
    checks++;
    if (!wr_idle) fail("engine not idle under stop");
    if (!u_mem.quiet()) fail("bursts outstanding with the engine idle");
    if (b_order.size() > 0) fail($sformatf("%0d bursts unanswered at idle", b_order.size()));
    if (err_expected && !err_reported) fail("expected error never reported before the stop");
    for (int c = 0; c < CLIENTS; c++) track_q[c].delete();
    repeat ($urandom_range(4)) @(negedge clk);
    stop = 1'b0;
    stopping = 1'b0;
  endtask

  task automatic error_job(input int commands);
    bit done = 1'b0;
    begin_job();
    fork
      begin
        run_all(commands);
        done = 1'b1;
      end
      begin
        while (!err_reported && !done) @(negedge clk);
        if (err_reported) begin
          repeat ($urandom_range(8)) @(negedge clk);
          stop_job();
          jobs_with_error++;
        end
      end
    join
    if (!err_reported) drain();
    check_memory(1'b0);
  endtask

  task automatic stop_round(input int commands);
    begin_job();
    fork
      run_all(commands);
      begin
        repeat ($urandom_range(3000, 50)) @(negedge clk);
        stop_job();
      end
    join
    check_memory(1'b0);
  endtask

  // one client streaming a limb
  task automatic measure(input int beats, input real floor);
    longint start;
    real rate;
    gap_percent = 0;
    aligned = 1'b1;
    begin_job();
    plan_q[0].delete();
    plan_q[0].push_back('{40'h10_0000_0000, beats, `FRS_KS_AREA_SCRATCH, `FRS_KS_STEP_MODUP});
    start = cycle;
    fork
      send_commands(0);
      send_data(0);
    join
    drain();
    rate = real'(beats) / real'(cycle - start - 8);
    $display(
        "MEASURE dma_wr single-client write rate %.4f beats/cycle (%0d beats in %0d cycles to the last B, B latency %0d to %0d)",
        rate, beats, cycle - start - 8, u_mem.b_lat_min, u_mem.b_lat_max);
    checks++;
    if (rate < floor) fail($sformatf("write rate %.4f below %.4f", rate, floor));
    check_memory(1'b1);
  endtask

  int  commands = 30;
  real floor = 0.9;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("floor=%f", floor));
    for (int c = 0; c < CLIENTS; c++) begin
      model_count[c] = 0;
      aw_per_client[c] = 0;
      next_addr[c] = {4'(c + 1), 36'($urandom_range(32'h00FF_FFFF)) << 12} +
          40'(32 * $urandom_range(127));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "basic": begin
        min_splits = 10;
        begin_job();
        run_all(commands);
        drain();
        check_memory(1'b1);
      end
      "limbs": begin
        int total[CLIENTS];
        aligned = 1'b1;
        begin_job();
        run_all(commands);
        drain();
        for (int c = 0; c < CLIENTS; c++) begin
          total[c] = 0;
          foreach (plan_q[c][n]) total[c] += plan_q[c][n].beats;
          checks++;
          if (int'(count[c]) != total[c] / 16) begin
            fail($sformatf("client %0d count %0d after %0d beats of limbs", c, count[c], total[c]));
          end
        end
        check_memory(1'b1);
      end
      "errors": begin
        u_mem.b_err_percent = 2;
        for (int j = 0; j < 8; j++) error_job(commands);
        if (jobs_with_error < 6) fail($sformatf("only %0d jobs with an error", jobs_with_error));
        u_mem.b_err_percent = 0;
        begin_job();
        run_all(commands / 2);
        drain();
        check_memory(1'b1);
      end
      "stop": begin
        for (int round = 0; round < 8; round++) stop_round(commands);
        $display("%0d of 8 stops with write bursts outstanding, %0d words sent and dropped",
                 stops_busy, words_dropped);
        if (stops_busy < 6 || words_dropped == 0) begin
          fail($sformatf("only %0d stops with bursts outstanding, %0d words dropped", stops_busy,
                         words_dropped));
        end
        begin_job();
        run_all(commands / 2);
        drain();
        check_memory(1'b1);
      end
      "perf":  measure(16384, floor);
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
    assert_fails = u_dut.u_ks_dma_wr_chk.fails + u_axi_chk.fails;
    if (splits < min_splits) fail($sformatf("only %0d commands split at 4 KiB", splits));
    $display("longest drain %0d cycles, longest stop %0d cycles", longest_drain, longest_stop);
    $display(
        "%s: %0d checks, %0d commands split at 4 KiB, bursts per client %0d %0d %0d, %0d changes of client between B responses, %0d cycles",
        test_name, checks, splits, aw_per_client[0], aw_per_client[1], aw_per_client[2],
        interleaves, cycle);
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
