// register stub for the driver self-test: one access at a time, SLVERR at 0xFFC
module frs_axil_stub (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        awvalid,
  output logic        awready,
  input  logic [11:0] awaddr,
  input  logic        wvalid,
  output logic        wready,
  input  logic [31:0] wdata,
  output logic        bvalid,
  input  logic        bready,
  output logic [1:0]  bresp,
  input  logic        arvalid,
  output logic        arready,
  input  logic [11:0] araddr,
  output logic        rvalid,
  input  logic        rready,
  output logic [31:0] rdata,
  output logic [1:0]  rresp
);
  logic [31:0] regs [0:1023];
  logic write_taken;
  logic read_taken;

  assign write_taken = rst_n && awvalid && wvalid && !bvalid && !rvalid;
  assign read_taken = rst_n && arvalid && !write_taken && !bvalid && !rvalid;
  assign awready = write_taken;
  assign wready = write_taken;
  assign arready = read_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bresp <= 2'd0;
      rresp <= 2'd0;
      rdata <= '0;
    end else begin
      if (bvalid && bready)
        bvalid <= 1'b0;
      if (rvalid && rready)
        rvalid <= 1'b0;
      if (write_taken) begin
        bvalid <= 1'b1;
        bresp <= awaddr == 12'hFFC ? 2'd2 : 2'd0;
        regs[awaddr[11:2]] <= wdata;
      end else if (read_taken) begin
        rvalid <= 1'b1;
        rresp <= 2'd0;
        rdata <= regs[araddr[11:2]];
      end
    end
  end
endmodule

module tb_selftest;
  import frs_tb_pkg::*;
  import frs_env_pkg::frs_axil_driver;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle;

  always #5 clk = ~clk;

  always @(posedge clk)
    cycle <= cycle + 1;

  logic         arvalid = 1'b0;
  logic         arready;
  logic [39:0]  araddr = '0;
  logic [7:0]   arlen = '0;
  logic [2:0]   arsize = 3'd5;
  logic         rvalid;
  logic         rready;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic [3:0]   rid;
  logic         awvalid = 1'b0;
  logic         awready;
  logic [39:0]  awaddr = '0;
  logic [7:0]   awlen = '0;
  logic         wvalid = 1'b0;
  logic         wready;
  logic [255:0] wdata = '0;
  logic         wlast = 1'b0;
  logic         bvalid;
  logic         bready;
  logic         ready_q;

  // readies as the block drives them: low in reset and in the cycle it rises
  always @(posedge clk)
    ready_q <= rst_n;
  assign rready = rst_n && ready_q;
  assign bready = rst_n && ready_q;
  logic [1:0]   bresp;
  logic [3:0]   bid;

  frs_axi_mem mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(arvalid),
    .arready(arready),
    .araddr (araddr),
    .arlen  (arlen),
    .arsize (arsize),
    .arburst(2'd1),
    .arid   (4'd0),
    .arcache(4'b0011),
    .arprot (3'd0),
    .rvalid (rvalid),
    .rready (rready),
    .rdata  (rdata),
    .rresp  (rresp),
    .rlast  (rlast),
    .rid    (rid),
    .awvalid(awvalid),
    .awready(awready),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (3'd5),
    .awburst(2'd1),
    .awid   (4'd0),
    .awcache(4'b0011),
    .awprot (3'd0),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (32'hFFFF_FFFF),
    .wlast  (wlast),
    .bvalid (bvalid),
    .bready (bready),
    .bresp  (bresp),
    .bid    (bid)
  );

  frs_axil_if axil_bus (
    .clk  (clk),
    .rst_n(rst_n)
  );
  frs_axil_driver axil = new(axil_bus);

  frs_axil_stub stub (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(axil_bus.awvalid),
    .awready(axil_bus.awready),
    .awaddr (axil_bus.awaddr),
    .wvalid (axil_bus.wvalid),
    .wready (axil_bus.wready),
    .wdata  (axil_bus.wdata),
    .bvalid (axil_bus.bvalid),
    .bready (axil_bus.bready),
    .bresp  (axil_bus.bresp),
    .arvalid(axil_bus.arvalid),
    .arready(axil_bus.arready),
    .araddr (axil_bus.araddr),
    .rvalid (axil_bus.rvalid),
    .rready (axil_bus.rready),
    .rdata  (axil_bus.rdata),
    .rresp  (axil_bus.rresp)
  );

  // bursts of the test, with the data written
  longint unsigned burst_addr[$];
  int unsigned burst_len[$];
  logic [255:0] expected [longint unsigned];
  int unsigned responses_seen;
  int unsigned error_beats_seen;
  longint unsigned first_beat_cycle;

  function automatic logic [255:0] pattern(longint unsigned addr);
    return {4{addr[31:0] ^ 32'h5EED_0000, ~addr[31:0]}};
  endfunction

  // driven at the falling edge, sampled at the rising edge
  task automatic write_burst(longint unsigned addr, int unsigned len);
    @(negedge clk);
    fork
      begin
        awvalid = 1'b1;
        awaddr = addr[39:0];
        awlen = 8'(len - 1);
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        for (int k = 0; k < int'(len); k++) begin
          wvalid = 1'b1;
          wdata = pattern(addr + 32 * longint'(k));
          wlast = k == int'(len) - 1;
          expected[addr + 32 * longint'(k)] = pattern(addr + 32 * longint'(k));
          do @(posedge clk); while (!wready);
          @(negedge clk);
        end
        wvalid = 1'b0;
        wlast = 1'b0;
      end
    join
  endtask

  task automatic issue_read(longint unsigned addr, int unsigned len);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr[39:0];
    arlen = 8'(len - 1);
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  // collects R beats in order against the bursts issued
  task automatic collect_reads(int unsigned bursts, logic [1:0] want_error, int unsigned error_beat);
    int unsigned beat_index = 0;
    for (int b = 0; b < int'(bursts); b++) begin
      longint unsigned addr = burst_addr[b];
      int unsigned len = burst_len[b];
      for (int k = 0; k < int'(len); k++) begin
        do @(posedge clk); while (!(rvalid && rready));
        beat_index++;
        if (first_beat_cycle == 0)
          first_beat_cycle = cycle;
        tb_check(rdata == expected[addr + 32 * longint'(k)],
                 $sformatf("read data at %h", addr + 32 * longint'(k)));
        tb_check(rlast == (k == int'(len) - 1), $sformatf("RLAST at beat %0d of %h", k, addr));
        if (beat_index == error_beat) begin
          tb_check(rresp == want_error, $sformatf("injected response on beat %0d: %0d", beat_index,
                                                  rresp));
          error_beats_seen++;
        end else begin
          tb_check(rresp == 2'd0, $sformatf("response %0d on beat %0d", rresp, beat_index));
        end
      end
    end
  endtask

  task automatic memory_tests();
    longint unsigned base = 64'h12_0000_0F80;
    longint unsigned start;
    logic [255:0] written;
    int unsigned bursts = 0;

    // writes of every length, split at 4 KB like the block does
    mem.log_bursts = $test$plusargs("log");
    mem.rd_latency = 40;
    mem.b_latency = 30;
    for (int len = 1; len <= 16; len++) begin
      longint unsigned addr = base;
      if ((addr >> 12) != ((addr + 32 * len - 1) >> 12))
        addr = (addr + 4095) & ~64'd4095;
      write_burst(addr, len);
      burst_addr.push_back(addr);
      burst_len.push_back(len);
      base = addr + 32 * len + 96;
      bursts++;
    end
    start = cycle;
    while (mem.b_count < bursts && cycle - start < 10000)
      @(posedge clk);
    tb_check(mem.b_count == bursts, $sformatf("%0d write responses for %0d bursts", mem.b_count,
                                              bursts));
    tb_check(mem.wr_outstanding == 0, "writes still outstanding");
    written = pattern(burst_addr[3]);
    tb_check(frs_mem_rd64(burst_addr[3] + 8) == written[127:64], "backdoor read of a written word");

    // reads with 16 in flight and an error on beat 5
    mem.arm_r_error(5, 2'd3);
    first_beat_cycle = 0;
    start = cycle;
    fork
      for (int b = 0; b < int'(bursts); b++)
        issue_read(burst_addr[b], burst_len[b]);
      collect_reads(bursts, 2'd3, 5);
    join
    tb_check(first_beat_cycle - start >= 40, $sformatf("first read beat after %0d cycles",
                                                      first_beat_cycle - start));
    tb_check(error_beats_seen == 1, "injected read error seen once");
    tb_check(mem.rd_outstanding_max == bursts, $sformatf("%0d reads in flight",
                                                         mem.rd_outstanding_max));

    // DECERR on the write burst that covers an address
    mem.arm_b_error_at(64'h12_0000_2008, 2'd3);
    responses_seen = 0;
    fork
      begin
        write_burst(64'h12_0000_1FE0, 1);
        write_burst(64'h12_0000_2000, 2);
        write_burst(64'h12_0000_2040, 1);
      end
      begin
        for (int b = 0; b < 3; b++) begin
          do @(posedge clk); while (!(bvalid && bready));
          tb_check(bresp == (b == 1 ? 2'd3 : 2'd0), $sformatf("response %0d of burst %0d", bresp, b));
          responses_seen++;
        end
      end
    join
    tb_check(responses_seen == 3, "three write responses");

    // the checks of the model catch a 4 KB crossing and a wrong size
    tb_expected_fails = 2;
    issue_read(64'h12_0000_3FE0, 2);
    arsize = 3'd4;
    issue_read(64'h12_0000_5000, 1);
    arsize = 3'd5;
    repeat (300) @(posedge clk);
    tb_check(tb_expected_fails == 0, "memory checks did not flag the bad bursts");
    tb_expected_fails = 0;

    // reset drops what is in flight
    issue_read(64'h12_0000_6000, 4);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    mem.clear_log();
    repeat (100) @(posedge clk);
    tb_check(mem.r_count == 0 && mem.rd_outstanding == 0, "read beats after reset");
  endtask

  task automatic driver_tests();
    int unsigned data;
    logic [1:0] resp;
    for (int i = 0; i < 16; i++)
      axil.write(32'h100 + 4 * i, 32'hC0DE_0000 + i, resp);
    axil.ready_low_pct = 30;
    for (int i = 0; i < 16; i++) begin
      axil.read(32'h100 + 4 * i, data);
      tb_check(data == 32'hC0DE_0000 + i, $sformatf("register %0d reads %h", i, data));
    end
    axil.write(32'hFFC, 1, resp);
    tb_check(resp == 2'd2, "SLVERR from the stub");
    axil.write(32'h0, 1, resp);
    tb_check(resp == 2'd0, "OKAY after SLVERR");
  endtask

  initial begin
    frs_mem_clear();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    driver_tests();
    memory_tests();
    tb_finish_report();
    $finish;
  end

  initial begin
    #2_000_000;
    tb_fail("watchdog");
    tb_finish_report();
    $finish;
  end

endmodule
