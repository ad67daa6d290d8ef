`include "frs_defs.vh"

module frs_axi_chk (
    input                     clk,
    input                     rst_n,
    input                     m_axi_arvalid,
    input                     m_axi_arready,
    input [  `FRS_AXI_AW-1:0] m_axi_araddr,
    input [              7:0] m_axi_arlen,
    input [              2:0] m_axi_arsize,
    input [              1:0] m_axi_arburst,
    input [              3:0] m_axi_arid,
    input [              3:0] m_axi_arcache,
    input [              2:0] m_axi_arprot,
    input                     m_axi_rvalid,
    input                     m_axi_rready,
    input                     m_axi_rlast,
    input                     m_axi_awvalid,
    input                     m_axi_awready,
    input [  `FRS_AXI_AW-1:0] m_axi_awaddr,
    input [              7:0] m_axi_awlen,
    input [              2:0] m_axi_awsize,
    input [              1:0] m_axi_awburst,
    input [              3:0] m_axi_awid,
    input [              3:0] m_axi_awcache,
    input [              2:0] m_axi_awprot,
    input                     m_axi_wvalid,
    input                     m_axi_wready,
    input [  `FRS_AXI_DW-1:0] m_axi_wdata,
    input [`FRS_AXI_DW/8-1:0] m_axi_wstrb,
    input                     m_axi_wlast,
    input                     m_axi_bvalid,
    input                     m_axi_bready
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam AW = `FRS_AXI_AW;
  localparam DW = `FRS_AXI_DW;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // last byte of a burst stays in the page of its first byte
  function automatic bit in_page(input logic [AW-1:0] addr, input logic [7:0] len);
    logic [12:0] last_byte;
    last_byte = {1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd32 - 13'd1;
    return last_byte[12] == 1'b0;
  endfunction

  // bursts in flight
  int rd_out;
  int wr_out;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= 0;
      wr_out <= 0;
    end else begin
      rd_out <= rd_out + int'(ar_fire) - int'(r_end);
      wr_out <= wr_out + int'(aw_fire) - int'(b_fire);
    end
  end

  // wlast against awlen, with w beats allowed ahead of their aw
  int aw_lens[$];
  int w_lens[$];
  int w_count;
  bit wlast_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count   <= 0;
      wlast_bad <= 1'b0;
    end else begin
      wlast_bad <= 1'b0;
      if (w_fire) begin
        if (aw_lens.size() > 0 && (m_axi_wlast != (w_count == aw_lens[0]))) begin
          wlast_bad <= 1'b1;
        end
        if (m_axi_wlast) begin
          w_count <= 0;
          if (aw_lens.size() > 0) begin
            void'(aw_lens.pop_front());
          end else begin
            w_lens.push_back(w_count);
          end
        end else begin
          w_count <= w_count + 1;
        end
      end
      if (aw_fire) begin
        if (w_lens.size() > 0) begin
          if (w_lens.pop_front() != int'(m_axi_awlen)) wlast_bad <= 1'b1;
        end else begin
          aw_lens.push_back(int'(m_axi_awlen));
        end
      end
    end
  end

  // quiet in reset and in the cycle after it
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready)
  else begin
    fails++;
    $error("axi: transfer signal high during reset");
  end

  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> m_axi_rready && m_axi_bready)
  else begin
    fails++;
    $error("axi: RREADY or BREADY low out of reset");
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
    $error("axi: AR attributes %h len %0d", m_axi_araddr, m_axi_arlen);
  end

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == 2'b01 && m_axi_awid == 4'd0 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && m_axi_awaddr[4:0] == 5'd0)
  else begin
    fails++;
    $error("axi: AW attributes %h len %0d", m_axi_awaddr, m_axi_awlen);
  end

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> in_page(
      m_axi_araddr, m_axi_arlen
  ))
  else begin
    fails++;
    $error("axi: read burst %h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);
  end

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> in_page(
      m_axi_awaddr, m_axi_awlen
  ))
  else begin
    fails++;
    $error("axi: write burst %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);
  end

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb == {(DW / 8) {1'b1}})
  else begin
    fails++;
    $error("axi: partial write strobes");
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_bad)
  else begin
    fails++;
    $error("axi: WLAST does not match AWLEN");
  end

  // bursts in flight
  a_rd_out :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out <= `FRS_RD_OUTSTANDING && rd_out >= 0)
  else begin
    fails++;
    $error("axi: %0d read bursts outstanding", rd_out);
  end

  a_wr_out :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out <= `FRS_WR_OUTSTANDING && wr_out >= 0)
  else begin
    fails++;
    $error("axi: %0d write bursts outstanding", wr_out);
  end

endmodule
