`timescale 1ns / 1ps
`include "frs_ks_defs.vh"

module tb_ks_dma_rd;

  parameter BUF_SETUP = 16;
  parameter BUF_XFORM = 256;
  parameter BUF_KEY0 = 128;
  parameter BUF_KEY1 = 128;
  parameter BUF_DIRECT = 128;
  parameter BUF_BCONV = 256;

  localparam int CLIENTS = `FRS_KS_RD_CLIENTS;
  localparam int RC_W = `FRS_KS_RC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // bus
  logic               arvalid;
  logic               arready;
  logic [       39:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic [        3:0] arid;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic [      255:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;

  // clients, in client number order
  logic [CLIENTS-1:0] cmd_valid = '0;
  logic [CLIENTS-1:0] cmd_ready;
  logic [   RC_W-1:0] cmd_word         [CLIENTS];
  logic [CLIENTS-1:0] data_valid;
  logic [CLIENTS-1:0] data_ready = '0;
  logic [      255:0] data_word        [CLIENTS];

  logic [       23:0] count            [      3] = '{24'd0, 24'd0, 24'd0};
  logic               err_valid;
  logic [        2:0] err_status;
  logic [        2:0] err_area;
  logic [       10:0] err_limb;
  logic [        2:0] err_step;
  logic [        1:0] err_resp;
  logic               job_start = 1'b0;
  logic               stop = 1'b0;
  logic               rd_idle;

  initial begin
    for (int c = 0; c < CLIENTS; c++) cmd_word[c] = '0;
  end

  frs_ks_dma_rd #(
      .BUF_SETUP (BUF_SETUP),
      .BUF_XFORM (BUF_XFORM),
      .BUF_KEY0  (BUF_KEY0),
      .BUF_KEY1  (BUF_KEY1),
      .BUF_DIRECT(BUF_DIRECT),
      .BUF_BCONV (BUF_BCONV)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arid      (arid),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rid       (4'd0),
      .prm_rd_valid    (cmd_valid[0]),
      .prm_rd_ready    (cmd_ready[0]),
      .prm_rd_cmd      (cmd_word[0]),
      .prm_rdata_valid (data_valid[0]),
      .prm_rdata_ready (data_ready[0]),
      .prm_rdata       (data_word[0]),
      .xf_rd_valid     (cmd_valid[1]),
      .xf_rd_ready     (cmd_ready[1]),
      .xf_rd_cmd       (cmd_word[1]),
      .xf_rdata_valid  (data_valid[1]),
      .xf_rdata_ready  (data_ready[1]),
      .xf_rdata        (data_word[1]),
      .key0_rd_valid   (cmd_valid[2]),
      .key0_rd_ready   (cmd_ready[2]),
      .key0_rd_cmd     (cmd_word[2]),
      .key0_rdata_valid(data_valid[2]),
      .key0_rdata_ready(data_ready[2]),
      .key0_rdata      (data_word[2]),
      .key1_rd_valid   (cmd_valid[3]),
      .key1_rd_ready   (cmd_ready[3]),
      .key1_rd_cmd     (cmd_word[3]),
      .key1_rdata_valid(data_valid[3]),
      .key1_rdata_ready(data_ready[3]),
      .key1_rdata      (data_word[3]),
      .dir_rd_valid    (cmd_valid[4]),
      .dir_rd_ready    (cmd_ready[4]),
      .dir_rd_cmd      (cmd_word[4]),
      .dir_rdata_valid (data_valid[4]),
      .dir_rdata_ready (data_ready[4]),
      .dir_rdata       (data_word[4]),
      .bc_rd_valid     (cmd_valid[5]),
      .bc_rd_ready     (cmd_ready[5]),
      .bc_rd_cmd       (cmd_word[5]),
      .bc_rdata_valid  (data_valid[5]),
      .bc_rdata_ready  (data_ready[5]),
      .bc_rdata        (data_word[5]),
      .b_count_xform   (count[0]),
      .b_count_bconv   (count[1]),
      .b_count_mac     (count[2]),
      .rd_err_valid    (err_valid),
      .rd_err_status   (err_status),
      .rd_err_area     (err_area),
      .rd_err_limb     (err_limb),
      .rd_err_step     (err_step),
      .rd_err_resp     (err_resp),
      .job_start       (job_start),
      .stop            (stop),
      .rd_idle         (rd_idle)
  );

  logic       awready_unused;
  logic       wready_unused;
  logic       bvalid_unused;
  logic [1:0] bresp_unused;

  tb_ks_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arlen  (arlen),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .awvalid(1'b0),
      .awready(awready_unused),
      .awaddr (40'd0),
      .awlen  (8'd0),
      .wvalid (1'b0),
      .wready (wready_unused),
      .wdata  (256'd0),
      .wlast  (1'b0),
      .bvalid (bvalid_unused),
      .bready (1'b0),
      .bresp  (bresp_unused)
  );

  frs_ks_axi_chk u_axi_chk (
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
      .m_axi_rid    (4'd0),
      .m_axi_awvalid(1'b0),
      .m_axi_awready(1'b0),
      .m_axi_awaddr (40'd0),
      .m_axi_awlen  (8'd0),
      .m_axi_awsize (3'd5),
      .m_axi_awburst(2'b01),
      .m_axi_awid   (4'd0),
      .m_axi_awcache(4'b0011),
      .m_axi_awprot (3'd0),
      .m_axi_wvalid (1'b0),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (256'd0),
      .m_axi_wstrb  (32'hFFFF_FFFF),
      .m_axi_wlast  (1'b0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (1'b0),
      .m_axi_bresp  (2'd0),
      .m_axi_bid    (4'd0)
  );

  typedef struct {
    logic [39:0] addr;
    int          left;
    logic [35:0] q;
    logic [2:0]  area;
    logic [10:0] limb;
    logic [2:0]  step;
    bit          wm_en;
    logic [1:0]  wm_client;
    logic [23:0] wm_count;
  } rcmd_t;

  typedef struct {
    int          client;
    logic [39:0] addr;
    int          len;
    logic [35:0] q;
    logic [2:0]  area;
    logic [10:0] limb;
    logic [2:0]  step;
  } burst_t;

  typedef struct {
    logic [2:0]  status;
    logic [2:0]  area;
    logic [10:0] limb;
    logic [2:0]  step;
    logic [1:0]  resp;
  } error_t;

  // expectations: beats per client, commands being split, bursts on the bus
  logic [255:0] exp_q[CLIENTS][$];
  rcmd_t track_q[CLIENTS][$];
  burst_t burst_q[$];
  int r_index = 0;

  string test_name = "basic";
  int errors = 0;
  int checks = 0;
  int beats_in[CLIENTS];
  int cmds_in[CLIENTS];
  int splits = 0;
  int min_splits = 0;
  int mark_holds = 0;
  int mark_waits = 0;
  int jobs_with_error = 0;
  int stops_busy = 0;
  longint cycle = 0;
  longint watchdog = 500000;
  int longest_drain = 0;
  int longest_stop = 0;

  // traffic settings
  int bad_percent = 0;
  int resp_percent = 0;
  int mark_percent = 0;
  int mark_ahead = 40;
  int count_percent = 10;
  int busy_percent = 25;
  int gap_percent = 20;
  int max_beats = 300;
  bit running = 1'b0;
  logic [39:0] next_addr[CLIENTS];
  logic [35:0] q_table[8];

  // error expected from the bus, and the report seen
  bit err_expected = 1'b0;
  error_t err_first;
  bit err_reported = 1'b0;

  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] good_word(input logic [35:0] q);
    case ($urandom_range(
        4
    ))
      0: return 64'(q - 36'd1);
      1: return 64'd0;
      2: begin
        if (q[17:0] != 18'd0) return {28'd0, q[35:18], 18'($urandom_range(32'(q[17:0]) - 1))};
        return 64'(q - 36'd1);
      end
      default: return 64'({$urandom, $urandom} % 64'(q));
    endcase
  endfunction

  function automatic logic [63:0] bad_word(input logic [35:0] q);
    case ($urandom_range(
        4
    ))
      0: return 64'(q);
      1: return {28'd0, q[35:18], 18'h3FFFF};
      2: return 64'(q - 36'd1) | (64'd1 << $urandom_range(63, 36));
      3: return 64'h0000_000F_FFFF_FFFF;
      default: return 64'(q) + 64'($urandom_range(1000));
    endcase
  endfunction

  function automatic bit word_bad(input logic [63:0] word, input logic [35:0] q);
    return word[63:36] != 28'd0 || word[35:0] >= q;
  endfunction

  // fills the words of a command and returns the command word
  task automatic make_command(input int c, output rcmd_t rc, output logic [RC_W-1:0] word);
    int beats;
    logic [63:0] value;
    beats = chance(2) ? 0 : $urandom_range(max_beats, 1);
    rc.addr = next_addr[c];
    rc.left = beats;
    rc.q = (c == `FRS_KS_RDC_SETUP || chance(5)) ? 36'd0 : q_table[$urandom_range(7)];
    rc.area = 3'($urandom_range(4));
    rc.limb = 11'($urandom);
    rc.step = 3'($urandom_range(4));
    rc.wm_en = chance(mark_percent);
    rc.wm_client = 2'($urandom_range(2));
    rc.wm_count = count[rc.wm_client] + 24'($urandom_range(mark_ahead));
    if (rc.q != 36'd0) begin
      for (int w = 0; w < 4 * beats; w++) begin
        value = chance(bad_percent) ? bad_word(rc.q) : good_word(rc.q);
        u_mem.poke(rc.addr + 40'(8 * w), value);
      end
    end
    // half of the failing responses carry an out-of-range word as well
    for (int b = 0; b < beats; b++) begin
      if (chance(resp_percent)) begin
        u_mem.inject_r(rc.addr + 40'(32 * b), $urandom_range(1) ? 2'd2 : 2'd3);
        if (rc.q != 36'd0 && chance(50)) begin
          u_mem.poke(rc.addr + 40'(32 * b + 8 * $urandom_range(3)), bad_word(rc.q));
        end
      end
    end
    next_addr[c] = rc.addr + 40'(32 * (beats + $urandom_range(3)));
    word = '0;
    word[`FRS_KS_RC_ADDR] = rc.addr;
    word[`FRS_KS_RC_BEATS] = 16'(beats);
    word[`FRS_KS_RC_Q] = rc.q;
    word[`FRS_KS_RC_AREA] = rc.area;
    word[`FRS_KS_RC_LIMB] = rc.limb;
    word[`FRS_KS_RC_STEP] = rc.step;
    word[`FRS_KS_RC_WM_EN] = rc.wm_en;
    word[`FRS_KS_RC_WM_CLIENT] = rc.wm_client;
    word[`FRS_KS_RC_WM_COUNT] = rc.wm_count;
  endtask

  // one client's command stream; a stop withdraws the command on offer
  task automatic run_client(input int c, input int commands);
    rcmd_t rc;
    logic [RC_W-1:0] word;
    for (int n = 0; n < commands && !stop; n++) begin
      @(negedge clk);
      while (chance(gap_percent) && !stop) @(negedge clk);
      if (stop) break;
      make_command(c, rc, word);
      cmd_word[c]  = word;
      cmd_valid[c] = 1'b1;
      forever begin
        @(posedge clk);
        if (stop) break;
        if (cmd_ready[c]) begin
          accept(c, rc);
          break;
        end
      end
      @(negedge clk);
      cmd_valid[c] = 1'b0;
    end
    cmd_valid[c] = 1'b0;
  endtask

  // a command taken: its beats are due in address order
  function automatic void accept(input int c, input rcmd_t rc);
    logic [255:0] beat;
    cmds_in[c]++;
    if (rc.wm_en && rc.wm_count > count[rc.wm_client]) mark_holds++;
    for (int b = 0; b < rc.left; b++) begin
      for (int k = 0; k < 4; k++) beat[64*k+:64] = u_mem.peek(rc.addr + 40'(32 * b + 8 * k));
      exp_q[c].push_back(beat);
    end
    track_q[c].push_back(rc);
  endfunction

  // bursts against the commands of their client, with their watermarks met
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      int c;
      c = int'(araddr[39:36]) - 1;
      if (c < 0 || c >= CLIENTS) begin
        fail($sformatf("burst at %h outside every client's region", araddr));
      end else begin
        while (track_q[c].size() > 0 && track_q[c][0].left == 0) void'(track_q[c].pop_front());
        if (track_q[c].size() == 0) begin
          fail($sformatf("client %0d burst at %h with no command", c, araddr));
        end else begin
          rcmd_t h;
          h = track_q[c][0];
          checks++;
          if (araddr != h.addr || int'(arlen) + 1 > h.left) begin
            fail($sformatf(
                 "client %0d burst %h+%0d, expected %h with %0d beats left",
                 c,
                 araddr,
                 arlen + 1,
                 h.addr,
                 h.left
                 ));
          end
          if (h.wm_en && count[h.wm_client] < h.wm_count) begin
            fail($sformatf(
                 "client %0d burst at %h before count %0d of client %0d",
                 c,
                 araddr,
                 h.wm_count,
                 h.wm_client
                 ));
          end
          if (h.wm_en && h.wm_count > 0 && count[h.wm_client] == h.wm_count) mark_waits++;
          if (int'(arlen) + 1 < h.left && int'(araddr[11:5]) + int'(arlen) == 127) splits++;
          burst_q.push_back('{c, araddr, int'(arlen) + 1, h.q, h.area, h.limb, h.step});
          track_q[c][0].addr = h.addr + 40'(32 * (int'(arlen) + 1));
          track_q[c][0].left = h.left - int'(arlen) - 1;
        end
      end
    end
  end

  // R beats in burst order: the first failing one of the job is the expected report
  always @(posedge clk) begin
    if (rst_n && rvalid && rready && burst_q.size() > 0) begin
      burst_t h;
      logic [39:0] beat_addr;
      bit range_bad;
      h = burst_q[0];
      beat_addr = h.addr + 40'(32 * r_index);
      range_bad = 1'b0;
      if (h.q != 36'd0) begin
        for (int k = 0; k < 4; k++) range_bad |= word_bad(rdata[64*k+:64], h.q);
      end
      if (!stop && running && !err_expected && (rresp[1] || range_bad)) begin
        err_expected = 1'b1;
        err_first = '{
            rresp[1] ? `FRS_KS_ST_BUS_ERROR : `FRS_KS_ST_INPUT_RANGE,
            h.area,
            h.limb,
            h.step,
            rresp[1] ? rresp : 2'd0
        };
      end
      if (r_index + 1 == h.len) begin
        void'(burst_q.pop_front());
        r_index = 0;
      end else begin
        r_index++;
      end
    end
  end

  // beats to the clients, in order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (data_valid[c] && data_ready[c]) begin
          beats_in[c]++;
          if (exp_q[c].size() == 0) begin
            fail($sformatf("client %0d got a beat with none due", c));
          end else begin
            logic [255:0] e;
            e = exp_q[c].pop_front();
            checks++;
            if (data_word[c] != e) begin
              fail($sformatf("client %0d beat %h, expected %h", c, data_word[c], e));
            end
          end
        end
      end
      if (err_valid) begin
        if (err_reported) begin
          fail("second error report in one job");
        end else if (!err_expected) begin
          fail($sformatf(
               "error %0d area %0d limb %0d step %0d with none expected",
               err_status,
               err_area,
               err_limb,
               err_step
               ));
        end else begin
          checks++;
          if ({err_status, err_area, err_limb, err_step, err_resp} != {err_first.status,
               err_first.area, err_first.limb, err_first.step, err_first.resp}) begin
            fail($sformatf(
                 "error %0d area %0d limb %0d step %0d resp %0d, expected %0d %0d %0d %0d %0d",
                 err_status,
                 err_area,
                 err_limb,
                 err_step,
                 err_resp,
                 err_first.status,
                 err_first.area,
                 err_first.limb,
                 err_first.step,
                 err_first.resp
                 ));
          end
        end
        err_reported = 1'b1;
      end
    end
  end

  // clients take beats at random, and the write counts grow at random
  always @(negedge clk) begin
    for (int c = 0; c < CLIENTS; c++) data_ready[c] = !chance(busy_percent);
    if (job_start) begin
      for (int w = 0; w < 3; w++) count[w] = '0;
    end else if (running) begin
      for (int w = 0; w < 3; w++) if (chance(count_percent)) count[w] = count[w] + 1'b1;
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
  endtask

  // waits until every beat is delivered and the engine is idle
  task automatic drain();
    int waited = 0;
    bit pending;
    forever begin
      pending = !rd_idle || !u_mem.quiet();
      for (int c = 0; c < CLIENTS; c++) pending |= exp_q[c].size() > 0;
      if (!pending || waited > 30000) break;
      @(negedge clk);
      waited++;
    end
    if (waited > longest_drain) longest_drain = waited;
    repeat (8) @(negedge clk);
    for (int c = 0; c < CLIENTS; c++) begin
      if (exp_q[c].size() > 0)
        fail($sformatf("client %0d: %0d beats never delivered", c, exp_q[c].size()));
    end
    if (!rd_idle) fail("engine not idle after the drain");
    if (err_expected && !err_reported) fail("expected error never reported");
    running = 1'b0;
  endtask

  // stop as the sequencer does: hold it until the engine is idle, then release
  task automatic stop_job();
    int waited = 0;
    @(negedge clk);
    if (u_mem.rd_open > 0) stops_busy++;
    stop = 1'b1;
    running = 1'b0;
    for (int c = 0; c < CLIENTS; c++) exp_q[c].delete();
    repeat (2) @(negedge clk);
    while (!rd_idle && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    if (waited > longest_stop) longest_stop = waited;
    checks++;
    if (!rd_idle) fail("engine not idle under stop");
    if (!u_mem.quiet()) fail("bursts outstanding with the engine idle");
    if (burst_q.size() > 0) fail($sformatf("%0d bursts unanswered at idle", burst_q.size()));
    if (err_expected && !err_reported) fail("expected error never reported before the stop");
    for (int c = 0; c < CLIENTS; c++) track_q[c].delete();
    repeat ($urandom_range(4)) @(negedge clk);
    stop = 1'b0;
  endtask

  task automatic run_all(input int commands);
    fork
      run_client(0, commands / 4);
      run_client(1, commands);
      run_client(2, commands);
      run_client(3, commands);
      run_client(4, commands);
      run_client(5, commands);
    join
  endtask

  // a job that stops at its first error report, or drains when none comes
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
  endtask

  // single client at the full window, every ready high
  task automatic measure(input int beats, input real floor);
    rcmd_t rc;
    logic [RC_W-1:0] word;
    longint start;
    real rate;
    busy_percent = 0;
    begin_job();
    rc = '{
        40'h20_0000_0000,
        beats,
        q_table[0],
        `FRS_KS_AREA_INPUT,
        11'd5,
        `FRS_KS_STEP_MODUP,
        1'b0,
        2'd0,
        24'd0
    };
    for (int w = 0; w < 4 * beats; w++) u_mem.poke(rc.addr + 40'(8 * w), good_word(rc.q));
    word = '0;
    word[`FRS_KS_RC_ADDR] = rc.addr;
    word[`FRS_KS_RC_BEATS] = 16'(beats);
    word[`FRS_KS_RC_Q] = rc.q;
    word[`FRS_KS_RC_AREA] = rc.area;
    word[`FRS_KS_RC_LIMB] = rc.limb;
    word[`FRS_KS_RC_STEP] = rc.step;
    @(negedge clk);
    cmd_word[1]  = word;
    cmd_valid[1] = 1'b1;
    do @(posedge clk); while (!cmd_ready[1]);
    accept(1, rc);
    start = cycle;
    @(negedge clk);
    cmd_valid[1] = 1'b0;
    while (exp_q[1].size() > 0) @(negedge clk);
    rate = real'(beats) / real'(cycle - start);
    $display(
        "MEASURE dma_rd single-client read rate %.4f beats/cycle (%0d beats in %0d cycles, read latency %0d to %0d)",
        rate, beats, cycle - start, u_mem.rd_lat_min, u_mem.rd_lat_max);
    checks++;
    if (rate < floor) fail($sformatf("read rate %.4f below %.4f", rate, floor));
    drain();
  endtask

  int  commands = 40;
  real floor = 0.98;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("floor=%f", floor));
    for (int c = 0; c < CLIENTS; c++) begin
      beats_in[c] = 0;
      cmds_in[c] = 0;
      next_addr[c] = {4'(c + 1), 36'($urandom_range(32'h00FF_FFFF)) << 12} +
          40'(32 * $urandom_range(127));
    end
    q_table = '{
        36'hF_FFFF_FFFB,
        36'hF_FFFC_0001,
        36'h8_0000_0001,
        36'd3,
        36'd12289,
        36'h0_0004_0001,
        36'h7_FFFF_C001,
        36'h1_2345_6789
    };
    for (int i = 0; i < 8; i++) begin
      if (i >= 4) q_table[i] = {4'($urandom_range(15, 1)), 32'($urandom)} | 36'd1;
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
      end
      "watermark": begin
        mark_percent  = 60;
        mark_ahead    = 100;
        count_percent = 1;
        begin_job();
        run_all(commands);
        drain();
        $display("watermarks: %0d commands held, %0d bursts issued on the count reached",
                 mark_holds, mark_waits);
        if (mark_holds < 20 || mark_waits < 10) begin
          fail($sformatf(
               "only %0d commands held by a watermark, %0d released by it", mark_holds, mark_waits
               ));
        end
      end
      "range": begin
        bad_percent = 1;
        for (int j = 0; j < 8; j++) error_job(commands);
        if (jobs_with_error < 6) fail($sformatf("only %0d jobs with an error", jobs_with_error));
        bad_percent = 0;
        begin_job();
        run_all(commands / 2);
        drain();
      end
      "buserr": begin
        resp_percent = 1;
        bad_percent  = 1;
        for (int j = 0; j < 8; j++) error_job(commands);
        if (jobs_with_error < 6) fail($sformatf("only %0d jobs with an error", jobs_with_error));
        resp_percent = 0;
        bad_percent  = 0;
        u_mem.clear_errors();
        begin_job();
        run_all(commands / 2);
        drain();
      end
      "stop": begin
        mark_percent = 20;
        for (int round = 0; round < 8; round++) stop_round(commands);
        $display("%0d of 8 stops with read bursts outstanding", stops_busy);
        if (stops_busy < 6) fail($sformatf("only %0d stops with bursts outstanding", stops_busy));
        begin_job();
        run_all(commands / 2);
        drain();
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
    assert_fails = u_dut.u_ks_dma_rd_chk.fails + u_axi_chk.fails;
    if (splits < min_splits) fail($sformatf("only %0d commands split at 4 KiB", splits));
    $display("longest drain %0d cycles, longest stop %0d cycles", longest_drain, longest_stop);
    $display(
        "%s: %0d checks, %0d commands split at 4 KiB, beats per client %0d %0d %0d %0d %0d %0d, %0d cycles",
        test_name, checks, splits, beats_in[0], beats_in[1], beats_in[2], beats_in[3], beats_in[4],
        beats_in[5], cycle);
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
