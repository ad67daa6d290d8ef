`include "frs_defs.vh"

module frs_dma_wr_chk (
    input                   clk,
    input                   rst_n,
    input                   m_axi_awvalid,
    input                   m_axi_awready,
    input [`FRS_AXI_AW-1:0] m_axi_awaddr,
    input [            7:0] m_axi_awlen,
    input                   m_axi_wvalid,
    input                   m_axi_wready,
    input                   m_axi_wlast,
    input                   m_axi_bvalid,
    input                   m_axi_bready,
    input [            1:0] m_axi_bresp,
    input                   cmd_valid,
    input                   cmd_ready,
    input [`FRS_AXI_AW-1:0] cmd_addr,
    input [           17:0] cmd_beats,
    input                   ul_valid,
    input                   ul_ready,
    input                   pk_valid,
    input                   pk_ready,
    input                   err_valid,
    input [            1:0] err_resp,
    input                   stop,
    input                   idle,
    input                   release_go,
    input                   w_len_full,
    input                   plan_full,
    input                   plan_push,
    input [            6:0] used_reg,
    input [            6:0] held_reg,
    input [            3:0] outstanding_reg,
    input [            3:0] w_len_level,
    input [            2:0] plan_level
);

  // failures seen, read by the testbench
  int   fails = 0;

  wire  aw_fire = m_axi_awvalid && m_axi_awready;
  wire  w_fire = m_axi_wvalid && m_axi_wready;
  wire  b_fire = m_axi_bvalid && m_axi_bready;
  wire  src_beat = ((ul_valid && ul_ready) || (pk_valid && pk_ready)) && !stop;

  // a burst is issued in the first cycle its AW is presented
  logic aw_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
    end else begin
      aw_wait <= m_axi_awvalid && !m_axi_awready;
    end
  end
  wire aw_new = m_axi_awvalid && !aw_wait;

  // beats taken from the sources against beats of issued bursts; a stop
  // drops every beat that no issued burst has claimed
  longint src_total;
  longint aw_total;
  int wr_out;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_total <= 0;
      aw_total  <= 0;
      wr_out    <= 0;
    end else begin
      if (stop) begin
        src_total <= aw_total + (aw_new ? longint'(m_axi_awlen) + 1 : 0);
      end else begin
        src_total <= src_total + longint'(src_beat);
      end
      aw_total <= aw_total + (aw_new ? longint'(m_axi_awlen) + 1 : 0);
      wr_out   <= wr_out + int'(aw_fire) - int'(b_fire);
    end
  end

  // bursts with every beat taken and not answered, and cycles of stop in a row
  int written;
  logic [4:0] stop_age;
  logic stop_prev;
  logic [3:0] outstanding_prev;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written   <= 0;
      stop_age  <= '0;
      stop_prev <= 1'b0;
    end else begin
      written   <= written + int'(w_fire && m_axi_wlast) - int'(b_fire);
      stop_prev <= stop;
      if (!stop) begin
        stop_age <= '0;
      end else if (stop_age != 5'd31) begin
        stop_age <= stop_age + 1'b1;
      end
    end
    outstanding_prev <= outstanding_reg;
  end

  // command contract
  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd_beats != 18'd0 && cmd_addr[4:0] == 5'd0)
  else begin
    fails++;
    $error("dma_wr: bad command, %0d beats at %h", cmd_beats, cmd_addr);
  end

  // an issued burst has every beat in the block
  a_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_new |-> aw_total + longint'(m_axi_awlen) + 1 <= src_total)
  else begin
    fails++;
    $error("dma_wr: AW issued before its beats were taken");
  end

  // once a burst starts on W it runs to WLAST without a gap
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !m_axi_wlast |=> m_axi_wvalid)
  else begin
    fails++;
    $error("dma_wr: gap inside a W burst");
  end

  // stop: sources drained, no new burst
  a_stop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> ul_ready && pk_ready && !cmd_ready)
  else begin
    fails++;
    $error("dma_wr: source stalled while stopped");
  end

  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !aw_new)
  else begin
    fails++;
    $error("dma_wr: burst issued while stopped");
  end

  // idle means nothing buffered or in flight
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !m_axi_awvalid && !m_axi_wvalid && wr_out == 0 && used_reg == 7'd0)
  else begin
    fails++;
    $error("dma_wr: idle with %0d bursts outstanding", wr_out);
  end

  // buffer and queue bounds
  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg <= 7'd64 && held_reg <= used_reg)
  else begin
    fails++;
    $error("dma_wr: buffer count %0d, unreleased %0d", used_reg, held_reg);
  end

  a_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_reg <= 4'd8 && int'(outstanding_reg) >= wr_out)
  else begin
    fails++;
    $error("dma_wr: %0d bursts in flight", outstanding_reg);
  end

  // bursts in flight: at most 8 on the port, counted from the first cycle of AW until B, and
  // each one in the length queue until its last beat is on W
  a_port_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out <= 8)
  else begin
    fails++;
    $error("dma_wr: %0d bursts open on the port", wr_out);
  end

  a_out_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding_reg) == wr_out + int'(m_axi_awvalid))
  else begin
    fails++;
    $error("dma_wr: %0d bursts in flight, %0d open and AW %0b", outstanding_reg, wr_out,
           m_axi_awvalid);
  end

  a_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding_reg) == int'(w_len_level) + int'(m_axi_wvalid && m_axi_wlast) + written)
  else begin
    fails++;
    $error("dma_wr: %0d bursts in flight, %0d queued for W, %0d written", outstanding_reg,
           w_len_level, written);
  end

  // drain: no rise while stopped, and idle 4 cycles into a stop once every burst is answered
  a_stop_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_prev |-> outstanding_reg <= outstanding_prev)
  else begin
    fails++;
    $error("dma_wr: in-flight count rose while stopped");
  end

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_age >= 5'd4 && outstanding_reg == 4'd0 |-> idle)
  else begin
    fails++;
    $error("dma_wr: not idle after the stop drained");
  end

  a_plan_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_level <= ((stop_age >= 5'd4) ? 3'd0 : 3'd4 - stop_age[2:0]))
  else begin
    fails++;
    $error("dma_wr: %0d planned bursts %0d cycles into a stop", plan_level, stop_age);
  end

  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(release_go && w_len_full) && !(plan_push && plan_full))
  else begin
    fails++;
    $error("dma_wr: push to a full queue");
  end

  a_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire && m_axi_bresp[1] |=> err_valid && err_resp == $past(
      m_axi_bresp
  ))
  else begin
    fails++;
    $error("dma_wr: error response not reported");
  end

  a_err_only :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(
      b_fire && m_axi_bresp[1]
  ))
  else begin
    fails++;
    $error("dma_wr: err_valid without an error response");
  end

endmodule

bind frs_dma_wr frs_dma_wr_chk u_dma_wr_chk (.*);

bind frs_dma_wr frs_axi_chk u_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(1'b0),
    .m_axi_arready(1'b0),
    .m_axi_araddr ({`FRS_AXI_AW{1'b0}}),
    .m_axi_arlen  (8'd0),
    .m_axi_arsize (3'd5),
    .m_axi_arburst(2'b01),
    .m_axi_arid   (4'd0),
    .m_axi_arcache(4'b0011),
    .m_axi_arprot (3'd0),
    .m_axi_rvalid (1'b0),
    .m_axi_rready (m_axi_bready),
    .m_axi_rlast  (1'b0),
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
