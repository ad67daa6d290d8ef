interface frs_axil_if (
  input logic clk,
  input logic rst_n
);
  import frs_tb_pkg::tb_fail;

  logic        awvalid = 1'b0;
  logic        awready;
  logic [11:0] awaddr = '0;
  logic [2:0]  awprot = 3'd0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic [3:0]  wstrb = 4'hF;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [1:0]  bresp;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [11:0] araddr = '0;
  logic [2:0]  arprot = 3'd0;
  logic        rvalid;
  logic        rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0]  rresp;

  longint unsigned cycle;
  logic rst_q;
  bit reset_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst_n;
  end

  // Slave outputs in reset and in the cycle it rises. Outputs are unknown
  // until the first clock edge in reset, so checking starts after it.
  always @(posedge clk) begin
    if (!rst_n)
      reset_seen <= 1'b1;
    if (!reset_seen) begin
    end else if (!rst_n || !rst_q) begin
      if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || bvalid !== 1'b0 ||
          rvalid !== 1'b0)
        tb_fail($sformatf("s_axil active in reset: awready %b wready %b arready %b bvalid %b rvalid %b",
                          awready, wready, arready, bvalid, rvalid));
    end else if ($isunknown({awready, wready, arready, bvalid, rvalid})) begin
      tb_fail("s_axil handshake signal unknown");
    end
  end

  a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable(bresp))
    else tb_fail("BVALID dropped or BRESP changed before BREADY");
  a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
    else tb_fail("RVALID dropped or RDATA changed before RREADY");

endinterface
