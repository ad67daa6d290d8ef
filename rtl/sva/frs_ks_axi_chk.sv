`include "frs_ks_defs.vh"

module frs_ks_axi_chk (
    input                        clk,
    input                        rst_n,
    input                        m_axi_arvalid,
    input                        m_axi_arready,
    input [  `FRS_KS_AXI_AW-1:0] m_axi_araddr,
    input [                 7:0] m_axi_arlen,
    input [                 2:0] m_axi_arsize,
    input [                 1:0] m_axi_arburst,
    input [                 3:0] m_axi_arid,
    input [                 3:0] m_axi_arcache,
    input [                 2:0] m_axi_arprot,
    input                        m_axi_rvalid,
    input                        m_axi_rready,
    input [  `FRS_KS_AXI_DW-1:0] m_axi_rdata,
    input [                 1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input [                 3:0] m_axi_rid,
    input                        m_axi_awvalid,
    input                        m_axi_awready,
    input [  `FRS_KS_AXI_AW-1:0] m_axi_awaddr,
    input [                 7:0] m_axi_awlen,
    input [                 2:0] m_axi_awsize,
    input [                 1:0] m_axi_awburst,
    input [                 3:0] m_axi_awid,
    input [                 3:0] m_axi_awcache,
    input [                 2:0] m_axi_awprot,
    input                        m_axi_wvalid,
    input                        m_axi_wready,
    input [  `FRS_KS_AXI_DW-1:0] m_axi_wdata,
    input [`FRS_KS_AXI_DW/8-1:0] m_axi_wstrb,
    input                        m_axi_wlast,
    input                        m_axi_bvalid,
    input                        m_axi_bready,
    input [                 1:0] m_axi_bresp,
    input [                 3:0] m_axi_bid
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam DW = `FRS_KS_AXI_DW;
  localparam RD_BURSTS = `FRS_KS_RD_BURSTS;
  localparam RD_BEATS = `FRS_KS_RD_WINDOW;
  localparam WR_BURSTS = `FRS_KS_WR_BURSTS;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // the burst stays inside the 4 KiB page of its first byte
  function automatic bit in_page(input logic [6:0] beat, input logic [7:0] len);
    return int'(beat) + int'(len) < 128;
  endfunction

  // and inside the 512-byte block of its first byte
  function automatic bit in_block(input logic [3:0] beat, input logic [7:0] len);
    return int'(beat) + int'(len) < 16;
  endfunction

  // requests count from the first cycle they are presented
  logic ar_wait;
  logic aw_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
      aw_wait <= 1'b0;
    end else begin
      ar_wait <= m_axi_arvalid && !m_axi_arready;
      aw_wait <= m_axi_awvalid && !m_axi_awready;
    end
  end
  wire ar_new = m_axi_arvalid && !ar_wait;
  wire aw_new = m_axi_awvalid && !aw_wait;

  // open read bursts and beats, and the beat within the oldest
  int ar_lens[$];
  int r_index;
  int rd_beats;
  bit rlast_bad;
  bit r_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lens.delete();
      r_index   <= 0;
      rd_beats  <= 0;
      rlast_bad <= 1'b0;
      r_orphan  <= 1'b0;
    end else begin
      rlast_bad <= 1'b0;
      r_orphan  <= 1'b0;
      if (ar_new) ar_lens.push_back(int'(m_axi_arlen));
      if (r_fire) begin
        if (ar_lens.size() == 0) begin
          r_orphan <= 1'b1;
        end else begin
          if (m_axi_rlast != (r_index == ar_lens[0])) rlast_bad <= 1'b1;
          if (r_index == ar_lens[0]) begin
            void'(ar_lens.pop_front());
            r_index <= 0;
          end else begin
            r_index <= r_index + 1;
          end
        end
      end
      rd_beats <= rd_beats + (ar_new ? int'(m_axi_arlen) + 1 : 0) - int'(r_fire);
    end
  end

  // write bursts awaiting W beats and awaiting B
  int aw_lens[$];
  int w_index;
  int wr_bursts;
  bit wlast_bad;
  bit w_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_index   <= 0;
      wr_bursts <= 0;
      wlast_bad <= 1'b0;
      w_orphan  <= 1'b0;
    end else begin
      wlast_bad <= 1'b0;
      w_orphan  <= 1'b0;
      if (aw_new) aw_lens.push_back(int'(m_axi_awlen));
      if (w_fire) begin
        if (aw_lens.size() == 0) begin
          w_orphan <= 1'b1;
        end else begin
          if (m_axi_wlast != (w_index == aw_lens[0])) wlast_bad <= 1'b1;
          if (w_index == aw_lens[0]) begin
            void'(aw_lens.pop_front());
            w_index <= 0;
          end else begin
            w_index <= w_index + 1;
          end
        end
      end
      wr_bursts <= wr_bursts + int'(aw_new) - int'(b_fire);
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready)
  else begin
    fails++;
    $error("ks_axi: master active during reset");
  end

  // handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arcache,
       m_axi_arprot}
  ))
  else begin
    fails++;
    $error("ks_axi: AR withdrawn or changed before ARREADY");
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awcache,
       m_axi_awprot}
  ))
  else begin
    fails++;
    $error("ks_axi: AW withdrawn or changed before AWREADY");
  end

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else begin
    fails++;
    $error("ks_axi: W withdrawn or changed before WREADY");
  end

  // burst rules
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_arid == 4'd0 && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 &&
      m_axi_araddr[4:0] == 5'd0)
  else begin
    fails++;
    $error("ks_axi: AR at %h with %0d beats breaks the burst rules", m_axi_araddr, m_axi_arlen + 1);
  end

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awid == 4'd0 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 &&
      m_axi_awaddr[4:0] == 5'd0)
  else begin
    fails++;
    $error("ks_axi: AW at %h with %0d beats breaks the burst rules", m_axi_awaddr, m_axi_awlen + 1);
  end

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> in_page(
      m_axi_araddr[11:5], m_axi_arlen
  ))
  else begin
    fails++;
    $error("ks_axi: read burst at %h of %0d beats crosses 4 KiB", m_axi_araddr, m_axi_arlen + 1);
  end

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> in_page(
      m_axi_awaddr[11:5], m_axi_awlen
  ))
  else begin
    fails++;
    $error("ks_axi: write burst at %h of %0d beats crosses 4 KiB", m_axi_awaddr, m_axi_awlen + 1);
  end

  a_ar_block :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> in_block(
      m_axi_araddr[8:5], m_axi_arlen
  ))
  else begin
    fails++;
    $error("ks_axi: read burst at %h of %0d beats crosses 512 bytes", m_axi_araddr,
           m_axi_arlen + 1);
  end

  a_aw_block :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> in_block(
      m_axi_awaddr[8:5], m_axi_awlen
  ))
  else begin
    fails++;
    $error("ks_axi: write burst at %h of %0d beats crosses 512 bytes", m_axi_awaddr,
           m_axi_awlen + 1);
  end

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb == {(DW / 8) {1'b1}})
  else begin
    fails++;
    $error("ks_axi: W beat without full strobes");
  end

  // W follows its AW, from the cycle the AW is first presented
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> aw_lens.size() > 0 || aw_new)
  else begin
    fails++;
    $error("ks_axi: W beat ahead of its AW");
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_bad && !w_orphan)
  else begin
    fails++;
    $error("ks_axi: WLAST does not match AWLEN");
  end

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) !rlast_bad && !r_orphan)
  else begin
    fails++;
    $error("ks_axi: R beat with no burst, or RLAST off the last beat");
  end

  // outstanding limits
  a_rd_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) ar_lens.size() + int'(ar_new) <= RD_BURSTS)
  else begin
    fails++;
    $error("ks_axi: %0d read bursts outstanding", ar_lens.size() + int'(ar_new));
  end

  a_rd_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_beats + (ar_new ? int'(m_axi_arlen) + 1 : 0) <= RD_BEATS)
  else begin
    fails++;
    $error("ks_axi: %0d read beats outstanding", rd_beats);
  end

  a_wr_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_bursts + int'(aw_new) <= WR_BURSTS && wr_bursts >= 0)
  else begin
    fails++;
    $error("ks_axi: %0d write bursts outstanding", wr_bursts + int'(aw_new));
  end

  // responses are taken whenever a burst awaits them
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) ar_lens.size() > 0 |-> m_axi_rready)
  else begin
    fails++;
    $error("ks_axi: RREADY low with a read burst outstanding");
  end

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_bursts > 0 |-> m_axi_bready)
  else begin
    fails++;
    $error("ks_axi: BREADY low with a write burst outstanding");
  end

  // payloads only the bus follower checks
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_r = ^{m_axi_rdata, m_axi_rresp, m_axi_rid, m_axi_bresp, m_axi_bid, ar_fire, aw_fire};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
