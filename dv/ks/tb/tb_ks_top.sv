module tb_ks_top #(
  parameter int LOG_N_MAX = 16,
  parameter int L_MAX = 24,
  parameter int K_MAX = 8,
  parameter int NUM_BF = 8
);
  import frs_tb_pkg::*;
  import frs_ks_tests_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic irq;

  always #5 clk = ~clk;

  frs_tb_if tb (
    .clk(clk)
  );
  assign rst_n = tb.rst_n;
  assign tb.irq = irq;

  // register port
  frs_axil_if axil_bus (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // memory port
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [39:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic [3:0]   m_axi_arid;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [255:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;
  logic [3:0]   m_axi_rid;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [39:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic [3:0]   m_axi_awid;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [1:0]   m_axi_bresp;
  logic [3:0]   m_axi_bid;

  frs_ks_top #(
    .LOG_N_MAX(LOG_N_MAX),
    .L_MAX(L_MAX),
    .K_MAX(K_MAX),
    .NUM_BF(NUM_BF)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(axil_bus.awvalid),
    .s_axil_awready(axil_bus.awready),
    .s_axil_awaddr (axil_bus.awaddr),
    .s_axil_awprot (axil_bus.awprot),
    .s_axil_wvalid (axil_bus.wvalid),
    .s_axil_wready (axil_bus.wready),
    .s_axil_wdata  (axil_bus.wdata),
    .s_axil_wstrb  (axil_bus.wstrb),
    .s_axil_bvalid (axil_bus.bvalid),
    .s_axil_bready (axil_bus.bready),
    .s_axil_bresp  (axil_bus.bresp),
    .s_axil_arvalid(axil_bus.arvalid),
    .s_axil_arready(axil_bus.arready),
    .s_axil_araddr (axil_bus.araddr),
    .s_axil_arprot (axil_bus.arprot),
    .s_axil_rvalid (axil_bus.rvalid),
    .s_axil_rready (axil_bus.rready),
    .s_axil_rdata  (axil_bus.rdata),
    .s_axil_rresp  (axil_bus.rresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arid    (m_axi_arid),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rid     (m_axi_rid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bid     (m_axi_bid),
    .irq           (irq)
  );

  frs_axi_mem mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arid   (m_axi_arid),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rid    (m_axi_rid),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awid   (m_axi_awid),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bresp  (m_axi_bresp),
    .bid    (m_axi_bid)
  );

  frs_ks_mon mon (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bresp  (m_axi_bresp),
    .irq    (irq)
  );

  // per-burst B latency, drawn while each burst waits for its data
  always @(posedge clk)
    if (mon.b_lat_hi != 0)
      mem.b_latency = mon.b_lat_lo + $urandom_range(mon.b_lat_hi - mon.b_lat_lo);

  // cycles in each step of the sequencer, for the reports of the measured figures
  always @(posedge clk)
    if (rst_n && mon.step_count_on)
      mon.step_cycles[dut.u_seq.job_step]++;

  frs_ks_cover cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .irq          (irq)
  );

  // irq is low in reset and in the cycle it rises
  always @(posedge clk)
    if (axil_bus.reset_seen && (!rst_n || !axil_bus.rst_q) && irq !== 1'b0)
      tb_fail("irq high in reset");

  // irq rises only after a completion entry is written, so nothing of the
  // job may still be in flight then
  logic irq_q;

  always @(posedge clk) begin
    irq_q <= irq;
    if (rst_n && irq === 1'b1 && irq_q === 1'b0) begin
      tb.irq_rise_reads = mem.rd_outstanding;
      tb.irq_rise_writes = mem.wr_outstanding;
      tb.irq_rise_cycle = tb.cycle;
      if (mem.wr_outstanding != 0 || mem.rd_outstanding != 0)
        tb_fail($sformatf("irq rose with %0d read and %0d write bursts outstanding",
                          mem.rd_outstanding, mem.wr_outstanding));
    end
  end

  // The simulator prefixes the verdict of $error with the file name, and the
  // mutant runner reads only a line that begins with the verdict, so a failed
  // test also prints it plainly.
  function automatic void finish_report();
    tb_finish_report();
    if (tb_errors != 0 || tb_checks == 0)
      $display("TEST FAILED");
  endfunction

  // cycle watchdog
  always @(posedge clk)
    if (tb.cycle == tb.max_cycles) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", tb.cycle));
      finish_report();
      $finish;
    end

  initial begin
    frs_ks_tests test;
    string name;
    longint unsigned limit;
    int seed;
    if ($value$plusargs("max_cycles=%d", limit))
      tb.max_cycles = limit;
    if (!$value$plusargs("test=%s", name))
      name = "smoke";
    $display("test %s: LOG_N_MAX %0d L_MAX %0d K_MAX %0d NUM_BF %0d", name, LOG_N_MAX, L_MAX,
             K_MAX, NUM_BF);
    test = new(tb, axil_bus, mem, mon, cov, LOG_N_MAX, L_MAX, K_MAX, NUM_BF);
    if ($value$plusargs("job_seed=%d", seed))
      test.seed_base = seed;
    frs_mem_clear();
    test.mem_setup();

    // several tests separated by commas run one after another, each from reset
    begin
      string part;
      for (int i = 0; i <= name.len(); i++)
        if (i == name.len() || name[i] == ",") begin
          $display("%0d: running %s", tb.cycle, part);
          test.mon.clear();
          test.reset_dut(16);
          test.run(part);
          part = "";
        end else begin
          part = {part, string'(name[i])};
        end
    end
    finish_report();
    $finish;
  end

endmodule
