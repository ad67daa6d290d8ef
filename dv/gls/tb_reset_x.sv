`timescale 1ns / 1ps

module tb_reset_x;

  localparam int NUM_CTRL = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned reset_cycles = 1;
  int unsigned checks;
  int unsigned fails;

  always #5 clk = ~clk;

  // register port
  logic        s_axil_awvalid = 1'b0;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic        s_axil_wvalid = 1'b0;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1'b1;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid = 1'b0;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1'b1;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  // memory port, an idle slave
  logic         m_axi_arvalid;
  logic         m_axi_arready = 1'b1;
  logic [39:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic [3:0]   m_axi_arid;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axi_rready;
  logic [255:0] m_axi_rdata = '0;
  logic [1:0]   m_axi_rresp = 2'd0;
  logic         m_axi_rlast = 1'b0;
  logic [3:0]   m_axi_rid = 4'd0;
  logic         m_axi_awvalid;
  logic         m_axi_awready = 1'b1;
  logic [39:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic [3:0]   m_axi_awid;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready = 1'b1;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_bready;
  logic [1:0]   m_axi_bresp = 2'd0;
  logic [3:0]   m_axi_bid = 4'd0;
  logic         irq;

  // the block's file list names its top or netlist shell and its ID value, and every top has
  // these ports
  `RESET_X_TOP dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (3'd0),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (4'hF),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (3'd0),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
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

  // handshake outputs and irq, in this order
  wire [NUM_CTRL-1:0] ctrl = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
    m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq
  };
  localparam [NUM_CTRL-1:0] CTRL_RESET = 11'b000_0000_0000;
  localparam [NUM_CTRL-1:0] CTRL_IDLE = 11'b000_0001_0010;
  localparam [NUM_CTRL-1:0] CTRL_ARREADY = 11'b000_1000_0000;

  function automatic string ctrl_text(input logic [NUM_CTRL-1:0] value);
    return $sformatf({"awready %b wready %b bvalid %b arready %b rvalid %b arvalid %b ",
                      "rready %b awvalid %b wvalid %b bready %b irq %b"},
                     value[10], value[9], value[8], value[7], value[6], value[5], value[4],
                     value[3], value[2], value[1], value[0]);
  endfunction

  task automatic expect_ctrl(input logic [NUM_CTRL-1:0] want, input string when);
    checks++;
    if (ctrl !== want) begin
      fails++;
      $error("%0t %s: %s, expected %s", $time, when, ctrl_text(ctrl), ctrl_text(want));
    end
  endtask

  // Checks fall 1 ns before each rising edge, once every output has settled.
  task automatic before_edge();
    @(posedge clk);
    #9;
  endtask

  initial begin
    int unsigned cycle;
    if ($value$plusargs("reset_cycles=%d", reset_cycles) && reset_cycles == 0)
      $fatal(1, "reset_cycles must be at least 1");

    // in reset, from the first cycle on
    #4;
    expect_ctrl(CTRL_RESET, "first cycle of reset");
    for (cycle = 1; cycle < reset_cycles; cycle++) begin
      before_edge();
      expect_ctrl(CTRL_RESET, $sformatf("cycle %0d of reset", cycle));
    end

    // the cycle in which rst_n rises
    @(negedge clk);
    rst_n = 1'b1;
    #4;
    expect_ctrl(CTRL_RESET, "cycle in which rst_n rises");

    // first cycle after reset, nothing presented
    before_edge();
    expect_ctrl(CTRL_IDLE, "first cycle after reset");

    // a read of ID in the second cycle is taken at once
    @(negedge clk);
    s_axil_araddr = 12'h000;
    s_axil_arvalid = 1'b1;
    #4;
    expect_ctrl(CTRL_IDLE | CTRL_ARREADY, "ID read presented");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    for (cycle = 0; cycle < 8 && s_axil_rvalid !== 1'b1; cycle++)
      @(negedge clk);
    checks++;
    if (s_axil_rvalid !== 1'b1 || s_axil_rdata !== `RESET_X_ID || s_axil_rresp !== 2'd0) begin
      fails++;
      $error("ID read: rvalid %b rdata %h rresp %b", s_axil_rvalid, s_axil_rdata, s_axil_rresp);
    end

    // idle afterwards
    repeat (200) begin
      before_edge();
      expect_ctrl(CTRL_IDLE, "idle after reset");
    end

    $display("%0d checks, %0d failed, reset of %0d cycles", checks, fails, reset_cycles);
    if (fails == 0 && checks > 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED");
    $finish;
  end

endmodule
