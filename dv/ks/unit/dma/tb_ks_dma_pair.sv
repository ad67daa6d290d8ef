`timescale 1ns / 1ps
`include "frs_ks_defs.vh"

module tb_ks_dma_pair;

  localparam int RD_CLIENTS = `FRS_KS_RD_CLIENTS;
  localparam int WR_CLIENTS = `FRS_KS_WR_CLIENTS;
  localparam int RC_W = `FRS_KS_RC_W;
  localparam int WC_W = `FRS_KS_WC_W;
  localparam logic [35:0] MODULUS = 36'hF_FFFF_FFFB;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // bus
  logic                  arvalid;
  logic                  arready;
  logic [          39:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arid;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [         255:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  awvalid;
  logic                  awready;
  logic [          39:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awid;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [         255:0] wdata;
  logic [          31:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;

  // read clients
  logic [RD_CLIENTS-1:0] rc_valid = '0;
  logic [RD_CLIENTS-1:0] rc_ready;
  logic [      RC_W-1:0] rc_word          [RD_CLIENTS];
  logic [RD_CLIENTS-1:0] rd_valid;
  logic [RD_CLIENTS-1:0] rd_ready = '0;
  logic [         255:0] rd_word          [RD_CLIENTS];

  // write clients
  logic [WR_CLIENTS-1:0] wc_valid = '0;
  logic [WR_CLIENTS-1:0] wc_ready;
  logic [      WC_W-1:0] wc_word          [WR_CLIENTS];
  logic [WR_CLIENTS-1:0] wd_valid = '0;
  logic [WR_CLIENTS-1:0] wd_ready;
  logic [         255:0] wd_word          [WR_CLIENTS];

  logic [          23:0] count            [WR_CLIENTS];
  logic                  rd_err_valid;
  logic [           2:0] rd_err_status;
  logic [           2:0] rd_err_area;
  logic [          10:0] rd_err_limb;
  logic [           2:0] rd_err_step;
  logic [           1:0] rd_err_resp;
  logic                  wr_err_valid;
  logic [           1:0] wr_err_resp;
  logic [           2:0] wr_err_area;
  logic [           2:0] wr_err_step;
  logic                  job_start = 1'b0;
  logic                  stop = 1'b0;
  logic                  rd_idle;
  logic                  wr_idle;

  initial begin
    for (int c = 0; c < RD_CLIENTS; c++) rc_word[c] = '0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wc_word[c] = '0;
      wd_word[c] = '0;
    end
  end

  frs_ks_dma_rd u_rd (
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
      .prm_rd_valid    (rc_valid[0]),
      .prm_rd_ready    (rc_ready[0]),
      .prm_rd_cmd      (rc_word[0]),
      .prm_rdata_valid (rd_valid[0]),
      .prm_rdata_ready (rd_ready[0]),
      .prm_rdata       (rd_word[0]),
      .xf_rd_valid     (rc_valid[1]),
      .xf_rd_ready     (rc_ready[1]),
      .xf_rd_cmd       (rc_word[1]),
      .xf_rdata_valid  (rd_valid[1]),
      .xf_rdata_ready  (rd_ready[1]),
      .xf_rdata        (rd_word[1]),
      .key0_rd_valid   (rc_valid[2]),
      .key0_rd_ready   (rc_ready[2]),
      .key0_rd_cmd     (rc_word[2]),
      .key0_rdata_valid(rd_valid[2]),
      .key0_rdata_ready(rd_ready[2]),
      .key0_rdata      (rd_word[2]),
      .key1_rd_valid   (rc_valid[3]),
      .key1_rd_ready   (rc_ready[3]),
      .key1_rd_cmd     (rc_word[3]),
      .key1_rdata_valid(rd_valid[3]),
      .key1_rdata_ready(rd_ready[3]),
      .key1_rdata      (rd_word[3]),
      .dir_rd_valid    (rc_valid[4]),
      .dir_rd_ready    (rc_ready[4]),
      .dir_rd_cmd      (rc_word[4]),
      .dir_rdata_valid (rd_valid[4]),
      .dir_rdata_ready (rd_ready[4]),
      .dir_rdata       (rd_word[4]),
      .bc_rd_valid     (rc_valid[5]),
      .bc_rd_ready     (rc_ready[5]),
      .bc_rd_cmd       (rc_word[5]),
      .bc_rdata_valid  (rd_valid[5]),
      .bc_rdata_ready  (rd_ready[5]),
      .bc_rdata        (rd_word[5]),
      .b_count_xform   (count[0]),
      .b_count_bconv   (count[1]),
      .b_count_mac     (count[2]),
      .rd_err_valid    (rd_err_valid),
      .rd_err_status   (rd_err_status),
      .rd_err_area     (rd_err_area),
      .rd_err_limb     (rd_err_limb),
      .rd_err_step     (rd_err_step),
      .rd_err_resp     (rd_err_resp),
      .job_start       (job_start),
      .stop            (stop),
      .rd_idle         (rd_idle)
  );

  frs_ks_dma_wr u_wr (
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
      .xf_wr_valid    (wc_valid[0]),
      .xf_wr_ready    (wc_ready[0]),
      .xf_wr_cmd      (wc_word[0]),
      .xf_wdata_valid (wd_valid[0]),
      .xf_wdata_ready (wd_ready[0]),
      .xf_wdata       (wd_word[0]),
      .bc_wr_valid    (wc_valid[1]),
      .bc_wr_ready    (wc_ready[1]),
      .bc_wr_cmd      (wc_word[1]),
      .bc_wdata_valid (wd_valid[1]),
      .bc_wdata_ready (wd_ready[1]),
      .bc_wdata       (wd_word[1]),
      .mac_wr_valid   (wc_valid[2]),
      .mac_wr_ready   (wc_ready[2]),
      .mac_wr_cmd     (wc_word[2]),
      .mac_wdata_valid(wd_valid[2]),
      .mac_wdata_ready(wd_ready[2]),
      .mac_wdata      (wd_word[2]),
      .b_count_xform  (count[0]),
      .b_count_bconv  (count[1]),
      .b_count_mac    (count[2]),
      .wr_err_valid   (wr_err_valid),
      .wr_err_resp    (wr_err_resp),
      .wr_err_area    (wr_err_area),
      .wr_err_step    (wr_err_step),
      .job_start      (job_start),
      .stop           (stop),
      .wr_idle        (wr_idle)
  );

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

  // beat addresses each read client is owed, and the words the writers sent
  logic [39:0] due_q[RD_CLIENTS][$];
  logic [63:0] sent[logic [36:0]];

  string test_name = "chain";
  int errors = 0;
  int checks = 0;
  int limbs = 24;
  int beats_in[RD_CLIENTS];
  int early = 0;
  longint cycle = 0;
  longint watchdog = 500000;

  // writer w fills limbs at its base; reader READER[w] reads them back behind the watermark
  int reader[WR_CLIENTS] = '{1, 5, 4};
  logic [39:0] wr_base[WR_CLIENTS];
  logic [39:0] plain_base[2];

  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] residue();
    return 64'({$urandom, $urandom} % 64'(MODULUS));
  endfunction

  // a limb is 64 beats on a 2 KiB boundary, so four bursts of the writer's count
  task automatic write_limbs(input int w);
    logic [255:0] beat;
    logic [ 39:0] addr;
    fork
      for (int n = 0; n < limbs; n++) begin
        @(negedge clk);
        wc_word[w] = '0;
        wc_word[w][`FRS_KS_WC_ADDR] = wr_base[w] + 40'(2048 * n);
        wc_word[w][`FRS_KS_WC_BEATS] = 16'd64;
        wc_word[w][`FRS_KS_WC_AREA] = `FRS_KS_AREA_SCRATCH;
        wc_word[w][`FRS_KS_WC_STEP] = 3'(w + 1);
        wc_valid[w] = 1'b1;
        do @(posedge clk); while (!wc_ready[w]);
        @(negedge clk);
        wc_valid[w] = 1'b0;
      end
      for (int n = 0; n < limbs; n++) begin
        for (int b = 0; b < 64; b++) begin
          @(negedge clk);
          wd_valid[w] = 1'b0;
          while (chance(30)) @(negedge clk);
          addr = wr_base[w] + 40'(2048 * n + 32 * b);
          for (int k = 0; k < 4; k++) beat[64*k+:64] = residue();
          wd_word[w]  = beat;
          wd_valid[w] = 1'b1;
          forever begin
            @(posedge clk);
            if (wd_ready[w]) break;
            @(negedge clk);
          end
          for (int k = 0; k < 4; k++) begin
            logic [39:0] word_addr;
            word_addr = addr + 40'(8 * k);
            sent[word_addr[39:3]] = beat[64*k+:64];
          end
        end
      end
    join
    @(negedge clk);
    wd_valid[w] = 1'b0;
  endtask

  task automatic send_read(input int c, input logic [39:0] addr, input int beats, input bit wm_en,
                           input logic [1:0] wm_client, input int wm_count);
    @(negedge clk);
    rc_word[c] = '0;
    rc_word[c][`FRS_KS_RC_ADDR] = addr;
    rc_word[c][`FRS_KS_RC_BEATS] = 16'(beats);
    rc_word[c][`FRS_KS_RC_Q] = MODULUS;
    rc_word[c][`FRS_KS_RC_AREA] = `FRS_KS_AREA_SCRATCH;
    rc_word[c][`FRS_KS_RC_LIMB] = 11'(c);
    rc_word[c][`FRS_KS_RC_STEP] = 3'd2;
    rc_word[c][`FRS_KS_RC_WM_EN] = wm_en;
    rc_word[c][`FRS_KS_RC_WM_CLIENT] = wm_client;
    rc_word[c][`FRS_KS_RC_WM_COUNT] = 24'(wm_count);
    rc_valid[c] = 1'b1;
    do @(posedge clk); while (!rc_ready[c]);
    for (int b = 0; b < beats; b++) due_q[c].push_back(addr + 40'(32 * b));
    @(negedge clk);
    rc_valid[c] = 1'b0;
  endtask

  // limb n of writer w is complete once its count reaches 4(n + 1)
  task automatic read_limbs(input int w);
    for (int n = 0; n < limbs; n++) begin
      send_read(reader[w], wr_base[w] + 40'(2048 * n), 64, 1'b1, 2'(w), 4 * (n + 1));
    end
  endtask

  // background reads of data that is never written, with no watermark
  task automatic read_plain(input int c);
    for (int n = 0; n < limbs; n++) begin
      send_read(c, plain_base[c-2] + 40'(32 * $urandom_range(200)), $urandom_range(100, 1), 1'b0,
                2'd0, 0);
    end
  endtask

  // every beat read back holds what the writer sent, never the older contents
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_valid[c] && rd_ready[c]) begin
          beats_in[c]++;
          if (due_q[c].size() == 0) begin
            fail($sformatf("client %0d got a beat with none due", c));
          end else begin
            logic [39:0] addr;
            addr = due_q[c].pop_front();
            for (int k = 0; k < 4; k++) begin
              logic [39:0] word_addr;
              word_addr = addr + 40'(8 * k);
              checks++;
              if (c >= 2 && c <= 3) begin
                if (rd_word[c][64*k+:64] != u_mem.peek(word_addr)) begin
                  fail($sformatf("client %0d word %h wrong", c, word_addr));
                end
              end else if (!sent.exists(
                      word_addr[39:3]
                  ) || rd_word[c][64*k+:64] != sent[word_addr[39:3]]) begin
                early++;
                fail($sformatf(
                     "client %0d word %h read %h before its write landed",
                     c,
                     word_addr,
                     rd_word[c][64*k+:64]
                     ));
              end
            end
          end
        end
      end
      if (rd_err_valid) fail($sformatf("read error %0d limb %0d", rd_err_status, rd_err_limb));
      if (wr_err_valid) fail("write error");
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < RD_CLIENTS; c++) rd_ready[c] = !chance(25);
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("limbs=%d", limbs));
    for (int c = 0; c < RD_CLIENTS; c++) beats_in[c] = 0;
    for (int w = 0; w < WR_CLIENTS; w++) begin
      wr_base[w] = {4'(w + 1), 36'($urandom_range(32'h00FF_FFFF)) << 12};
    end
    for (int p = 0; p < 2; p++) begin
      plain_base[p] = {4'(p + 8), 36'($urandom_range(32'h00FF_FFFF)) << 12};
      for (int w = 0; w < 4 * 2000; w++) u_mem.poke(plain_base[p] + 40'(8 * w), residue());
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    if (test_name != "chain") fail($sformatf("unknown test %s", test_name));
    fork
      write_limbs(0);
      write_limbs(1);
      write_limbs(2);
      read_limbs(0);
      read_limbs(1);
      read_limbs(2);
      read_plain(2);
      read_plain(3);
    join
    begin
      int waited = 0;
      bit pending;
      forever begin
        pending = !rd_idle || !wr_idle || !u_mem.quiet();
        for (int c = 0; c < RD_CLIENTS; c++) pending |= due_q[c].size() > 0;
        if (!pending || waited > 30000) break;
        @(negedge clk);
        waited++;
      end
      $display("drain %0d cycles", waited);
    end
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (due_q[c].size() > 0)
        fail($sformatf("client %0d: %0d beats never delivered", c, due_q[c].size()));
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      checks++;
      if (int'(count[w]) != 4 * limbs) fail($sformatf("writer %0d count %0d", w, count[w]));
    end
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
    assert_fails = u_rd.u_ks_dma_rd_chk.fails + u_wr.u_ks_dma_wr_chk.fails + u_axi_chk.fails;
    $display("%s: %0d checks, beats read back %0d %0d %0d, background %0d %0d, %0d cycles",
             test_name, checks, beats_in[1], beats_in[5], beats_in[4], beats_in[2], beats_in[3],
             cycle);
    if (errors == 0 && u_mem.errors == 0 && assert_fails == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error(
          "%0d testbench errors (%0d words read early), %0d memory model errors, %0d assertion failures",
          errors, early, u_mem.errors, assert_fails);
      $display("TEST FAILED");
    end
    $finish;
  endtask

endmodule
