`include "frs_ntt_defs.vh"

module frs_ntt_axi_chk (
    input                         clk,
    input                         rst_n,
    input                         m_axi_arvalid,
    input                         m_axi_arready,
    input [  `FRS_NTT_AXI_AW-1:0] m_axi_araddr,
    input [                  7:0] m_axi_arlen,
    input [                  2:0] m_axi_arsize,
    input [                  1:0] m_axi_arburst,
    input [                  3:0] m_axi_arid,
    input [                  3:0] m_axi_arcache,
    input [                  2:0] m_axi_arprot,
    input                         m_axi_rvalid,
    input                         m_axi_rready,
    input                         m_axi_rlast,
    input                         m_axi_awvalid,
    input                         m_axi_awready,
    input [  `FRS_NTT_AXI_AW-1:0] m_axi_awaddr,
    input [                  7:0] m_axi_awlen,
    input [                  2:0] m_axi_awsize,
    input [                  1:0] m_axi_awburst,
    input [                  3:0] m_axi_awid,
    input [                  3:0] m_axi_awcache,
    input [                  2:0] m_axi_awprot,
    input                         m_axi_wvalid,
    input                         m_axi_wready,
    input [  `FRS_NTT_AXI_DW-1:0] m_axi_wdata,
    input [`FRS_NTT_AXI_DW/8-1:0] m_axi_wstrb,
    input                         m_axi_wlast,
    input                         m_axi_bvalid,
    input                         m_axi_bready
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam AW = `FRS_NTT_AXI_AW;
  localparam DW = `FRS_NTT_AXI_DW;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // last byte of a burst stays in the page of its first byte
  function automatic bit in_page(input logic [AW-1:0] addr, input logic [7:0] len);
    logic [12:0] last_byte;
    last_byte = {1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd32 - 13'd1;
    return last_byte[12] == 1'b0;
  endfunction

  // first cycle of each AR and AW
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

  // read bursts in flight with their lengths, and the position in the current one
  int ar_lens[$];
  int r_count;
  bit rlast_bad;
  bit r_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lens.delete();
      r_count   <= 0;
      rlast_bad <= 1'b0;
      r_orphan  <= 1'b0;
    end else begin
      rlast_bad <= 1'b0;
      r_orphan  <= 1'b0;
      if (ar_fire) ar_lens.push_back(int'(m_axi_arlen));
      if (r_fire) begin
        if (ar_lens.size() == 0) begin
          r_orphan <= 1'b1;
        end else begin
          if (m_axi_rlast != (r_count == ar_lens[0])) rlast_bad <= 1'b1;
          if (r_count == ar_lens[0]) begin
            void'(ar_lens.pop_front());
            r_count <= 0;
          end else begin
            r_count <= r_count + 1;
          end
        end
      end
    end
  end

  // write bursts: lengths by first AW cycle, W beats matched to them in order
  int aw_lens[$];
  int w_count;
  int wr_out;
  bit wlast_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_count   <= 0;
      wr_out    <= 0;
      wlast_bad <= 1'b0;
    end else begin
      wlast_bad <= 1'b0;
      if (aw_new) aw_lens.push_back(int'(m_axi_awlen));
      if (w_fire && aw_lens.size() > 0) begin
        if (m_axi_wlast != (w_count == aw_lens[0])) wlast_bad <= 1'b1;
        if (w_count == aw_lens[0]) begin
          void'(aw_lens.pop_front());
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      wr_out <= wr_out + int'(aw_fire) - int'(b_fire);
    end
  end

  // nothing valid or ready in reset and in the cycle it rises
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready)
  else begin
    fails++;
    $error("axi: transfer signal high during reset");
  end

  // held valid, stable payload
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen,
      m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arcache, m_axi_arprot}
  ))
  else begin
    fails++;
    $error("axi: AR dropped or changed before ARREADY");
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen,
      m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awcache, m_axi_awprot}
  ))
  else begin
    fails++;
    $error("axi: AW dropped or changed before AWREADY");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else begin
    fails++;
    $error("axi: W dropped or changed before WREADY");
  end

  // burst attributes
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen < 8'd16 && m_axi_arsize == 3'd5 &&
      m_axi_arburst == 2'b01 && m_axi_arid == 4'd0 && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'd0 && m_axi_araddr[4:0] == 5'd0)
  else begin
    fails++;
    $error("axi: AR attributes %h len %0d", $sampled(m_axi_araddr), $sampled(m_axi_arlen));
  end

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == 2'b01 && m_axi_awid == 4'd0 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && m_axi_awaddr[4:0] == 5'd0)
  else begin
    fails++;
    $error("axi: AW attributes %h len %0d", $sampled(m_axi_awaddr), $sampled(m_axi_awlen));
  end

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> in_page(
      m_axi_araddr, m_axi_arlen
  ))
  else begin
    fails++;
    $error("axi: read burst %h len %0d crosses 4 KiB", $sampled(m_axi_araddr), $sampled(
                                                                                   m_axi_arlen));
  end

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> in_page(
      m_axi_awaddr, m_axi_awlen
  ))
  else begin
    fails++;
    $error("axi: write burst %h len %0d crosses 4 KiB", $sampled(m_axi_awaddr), $sampled(
                                                                                    m_axi_awlen));
  end

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb == {(DW / 8) {1'b1}})
  else begin
    fails++;
    $error("axi: partial write strobes");
  end

  // W follows its AW, from the cycle the AW is first presented
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_lens.size() > 0 || aw_new)
  else begin
    fails++;
    $error("axi: W beat ahead of its AW");
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_bad)
  else begin
    fails++;
    $error("axi: WLAST does not match AWLEN");
  end

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) !rlast_bad && !r_orphan)
  else begin
    fails++;
    $error("axi: RLAST does not match ARLEN, or R beat with no burst");
  end

  // responses are taken whenever a burst awaits them
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) ar_lens.size() > 0 |-> m_axi_rready)
  else begin
    fails++;
    $error("axi: RREADY low with a read burst outstanding");
  end

  a_wr_out :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out >= 0)
  else begin
    fails++;
    $error("axi: B response with no write outstanding");
  end

endmodule

bind frs_ntt_top frs_ntt_axi_chk u_ntt_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
