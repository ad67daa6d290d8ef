`include "frs_defs.vh"

module frs_dma_rd_chk #(
    parameter LOG_N_MAX = 16
) (
    input                   clk,
    input                   rst_n,
    input                   m_axi_arvalid,
    input                   m_axi_arready,
    input [`FRS_AXI_AW-1:0] m_axi_araddr,
    input [            7:0] m_axi_arlen,
    input                   m_axi_rvalid,
    input                   m_axi_rready,
    input                   m_axi_rlast,
    input                   cmd_valid,
    input                   cmd_ready,
    input [`FRS_AXI_AW-1:0] cmd_addr,
    input [           16:0] cmd_words,
    input                   cmd_dest,
    input [           16:0] load_limit,
    input                   ld_valid,
    input                   tw_valid,
    input                   tw_row_done,
    input                   seg_done,
    input                   err_valid,
    input [            1:0] err_resp,
    input                   range_err,
    input                   stop,
    input                   idle,
    input                   track_full,
    input                   track_empty,
    input [            4:0] inflight_reg,
    input [            4:0] track_level
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam AW = `FRS_AXI_AW;

  wire  cmd_take = cmd_valid && cmd_ready;
  wire  ar_fire = m_axi_arvalid && m_axi_arready;
  wire  any_beat = ld_valid || tw_valid;

  // a burst is requested in the first cycle its AR is presented
  logic ar_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
    end else begin
      ar_wait <= m_axi_arvalid && !m_axi_arready;
    end
  end
  wire           ar_new = m_axi_arvalid && !ar_wait;

  // position of each burst within the command being issued
  logic [AW-1:0] cmd_base;
  logic [  17:0] cmd_len;
  logic          cmd_gated;
  logic [  AW:0] burst_end;
  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_base  <= cmd_addr;
      cmd_len   <= {1'b0, cmd_words};
      cmd_gated <= (cmd_dest == `FRS_DEST_POLY);
    end
  end
  assign burst_end = ({1'b0, m_axi_araddr} - {1'b0, cmd_base}) / 8 +
      ({33'd0, m_axi_arlen} + 41'd1) * 4;

  // bursts in flight by the port
  int rd_out;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= 0;
    end else begin
      rd_out <= rd_out + int'(ar_fire) - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // cycles of stop in a row
  logic [4:0] stop_age;
  logic       stop_prev;
  logic [4:0] inflight_prev;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_age  <= '0;
      stop_prev <= 1'b0;
    end else begin
      stop_prev <= stop;
      if (!stop) begin
        stop_age <= '0;
      end else if (stop_age != 5'd31) begin
        stop_age <= stop_age + 1'b1;
      end
    end
    inflight_prev <= inflight_reg;
  end

  // command contract
  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd_words != 17'd0 && cmd_words[5:0] == 6'd0 &&
      cmd_words <= (17'd1 << LOG_N_MAX) && cmd_addr[4:0] == 5'd0)
  else begin
    fails++;
    $error("dma_rd: bad command, %0d words at %h", cmd_words, cmd_addr);
  end

  // bursts stay inside the command being issued
  a_burst_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_new |-> m_axi_araddr >= cmd_base && burst_end <= cmd_len)
  else begin
    fails++;
    $error("dma_rd: burst %h outside command at %h", m_axi_araddr, cmd_base);
  end

  // load gate
  a_load_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_new && cmd_gated |-> burst_end <= load_limit)
  else begin
    fails++;
    $error("dma_rd: burst to word %0d requested at load limit %0d", burst_end, load_limit);
  end

  // stop: no new burst, no data, no command
  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !ar_new)
  else begin
    fails++;
    $error("dma_rd: burst requested while stopped");
  end

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |-> !any_beat && !seg_done && !err_valid && !range_err && !cmd_ready)
  else begin
    fails++;
    $error("dma_rd: output while stopped");
  end

  // idle means nothing in flight
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !m_axi_arvalid && rd_out == 0 && track_empty)
  else begin
    fails++;
    $error("dma_rd: idle with %0d bursts outstanding", rd_out);
  end

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_reg <= 5'd16 && int'(inflight_reg) >= rd_out)
  else begin
    fails++;
    $error("dma_rd: in-flight count %0d against %0d on the port", inflight_reg, rd_out);
  end

  // bursts in flight: at most 16 on the port, counted from the first cycle of AR
  a_port_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out <= 16)
  else begin
    fails++;
    $error("dma_rd: %0d bursts open on the port", rd_out);
  end

  a_inflight_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(inflight_reg) == rd_out + int'(m_axi_arvalid))
  else begin
    fails++;
    $error("dma_rd: in-flight count %0d, %0d bursts open and AR %0b", inflight_reg, rd_out,
           m_axi_arvalid);
  end

  // drain: no rise while stopped, and idle 16 cycles into a stop once every burst is answered
  a_stop_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n) stop_prev |-> inflight_reg <= inflight_prev)
  else begin
    fails++;
    $error("dma_rd: in-flight count rose while stopped");
  end

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_age >= 5'd16 && inflight_reg == 5'd0 |-> idle)
  else begin
    fails++;
    $error("dma_rd: not idle after the stop drained");
  end

  a_track_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_level <= ((stop_age >= 5'd16) ? 5'd0 : 5'd16 - stop_age))
  else begin
    fails++;
    $error("dma_rd: return queue holds %0d commands %0d cycles into a stop", track_level, stop_age);
  end

  // pulses ride on a beat
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld_valid && tw_valid))
  else begin
    fails++;
    $error("dma_rd: load and tile ports valid together");
  end

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seg_done || err_valid || range_err) |-> any_beat)
  else begin
    fails++;
    $error("dma_rd: status pulse without a beat");
  end

  a_row_done :
  assert property (@(posedge clk) disable iff (!rst_n) tw_row_done |-> tw_valid && seg_done)
  else begin
    fails++;
    $error("dma_rd: tw_row_done without the last tile beat");
  end

  a_err_resp :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_resp[1])
  else begin
    fails++;
    $error("dma_rd: err_valid with response %0d", err_resp);
  end

  // every beat belongs to an accepted command
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready && !stop |-> !track_empty)
  else begin
    fails++;
    $error("dma_rd: R beat with no command");
  end

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !track_full)
  else begin
    fails++;
    $error("dma_rd: command taken with the return queue full");
  end

endmodule

bind frs_dma_rd frs_dma_rd_chk #(.LOG_N_MAX(LOG_N_MAX)) u_dma_rd_chk (.*);

bind frs_dma_rd frs_axi_chk u_axi_chk (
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
    .m_axi_awvalid(1'b0),
    .m_axi_awready(1'b0),
    .m_axi_awaddr ({`FRS_AXI_AW{1'b0}}),
    .m_axi_awlen  (8'd0),
    .m_axi_awsize (3'd5),
    .m_axi_awburst(2'b01),
    .m_axi_awid   (4'd0),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'd0),
    .m_axi_wvalid (1'b0),
    .m_axi_wready (1'b0),
    .m_axi_wdata  ({`FRS_AXI_DW{1'b0}}),
    .m_axi_wstrb  ({(`FRS_AXI_DW / 8) {1'b1}}),
    .m_axi_wlast  (1'b0),
    .m_axi_bvalid (1'b0),
    .m_axi_bready (m_axi_rready)
);
