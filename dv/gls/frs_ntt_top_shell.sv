`include "frs_ntt_defs.vh"

// The netlist top has no parameters, so the testbench's frs_ntt_top resolves
// to this shell, which refuses any build other than the one synthesized.
module frs_ntt_top #(
    parameter int LOG_N_MAX = 13,
    parameter int NUM_LANES = 4
) (
    input clk,
    input rst_n,

    input                       s_axil_awvalid,
    output                      s_axil_awready,
    input  [  `FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input  [               2:0] s_axil_awprot,
    input                       s_axil_wvalid,
    output                      s_axil_wready,
    input  [  `FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input  [`FRS_NTT_AXIL_DW/8-1:0] s_axil_wstrb,
    output                      s_axil_bvalid,
    input                       s_axil_bready,
    output [               1:0] s_axil_bresp,
    input                       s_axil_arvalid,
    output                      s_axil_arready,
    input  [  `FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input  [               2:0] s_axil_arprot,
    output                      s_axil_rvalid,
    input                       s_axil_rready,
    output [  `FRS_NTT_AXIL_DW-1:0] s_axil_rdata,
    output [               1:0] s_axil_rresp,

    output                     m_axi_arvalid,
    input                      m_axi_arready,
    output [  `FRS_NTT_AXI_AW-1:0] m_axi_araddr,
    output [              7:0] m_axi_arlen,
    output [              2:0] m_axi_arsize,
    output [              1:0] m_axi_arburst,
    output [              3:0] m_axi_arid,
    output [              3:0] m_axi_arcache,
    output [              2:0] m_axi_arprot,
    input                      m_axi_rvalid,
    output                     m_axi_rready,
    input  [  `FRS_NTT_AXI_DW-1:0] m_axi_rdata,
    input  [              1:0] m_axi_rresp,
    input                      m_axi_rlast,
    input  [              3:0] m_axi_rid,
    output                     m_axi_awvalid,
    input                      m_axi_awready,
    output [  `FRS_NTT_AXI_AW-1:0] m_axi_awaddr,
    output [              7:0] m_axi_awlen,
    output [              2:0] m_axi_awsize,
    output [              1:0] m_axi_awburst,
    output [              3:0] m_axi_awid,
    output [              3:0] m_axi_awcache,
    output [              2:0] m_axi_awprot,
    output                     m_axi_wvalid,
    input                      m_axi_wready,
    output [  `FRS_NTT_AXI_DW-1:0] m_axi_wdata,
    output [`FRS_NTT_AXI_DW/8-1:0] m_axi_wstrb,
    output                     m_axi_wlast,
    input                      m_axi_bvalid,
    output                     m_axi_bready,
    input  [              1:0] m_axi_bresp,
    input  [              3:0] m_axi_bid,

    output irq
);

  initial
    if (LOG_N_MAX != 13 || NUM_LANES != 4)
      $fatal(1, "netlist is the build LOG_N_MAX 13, NUM_LANES 4, not %0d, %0d",
             LOG_N_MAX, NUM_LANES);

  frs_ntt_top_gates u_gates (.*);

endmodule
