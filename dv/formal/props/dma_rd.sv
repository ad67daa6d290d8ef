`include "frs_defs.vh"

module dma_rd_props #(
    parameter LOG_N_MAX = 10,
    parameter DRAIN     = 16
) (
    input                   clk,
    input                   rst_n,
    input                   m_axi_arready,
    input                   m_axi_rvalid,
    input [`FRS_AXI_DW-1:0] m_axi_rdata,
    input [            1:0] m_axi_rresp,
    input                   m_axi_rlast,
    input [            3:0] m_axi_rid,
    input                   cmd_valid,
    input [`FRS_AXI_AW-1:0] cmd_addr,
    input [           16:0] cmd_words,
    input [           35:0] cmd_q,
    input                   cmd_dest,
    input                   cmd_half,
    input [ `FRS_LVL_W-1:0] cmd_row,
    input [           16:0] load_limit,
    input                   stop
);

  wire m_axi_arvalid;
  wire m_axi_rready;
  wire cmd_ready;
  wire idle;

  frs_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arid   (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rid    (m_axi_rid),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_addr     (cmd_addr),
      .cmd_words    (cmd_words),
      .cmd_q        (cmd_q),
      .cmd_dest     (cmd_dest),
      .cmd_half     (cmd_half),
      .cmd_row      (cmd_row),
      .load_limit   (load_limit),
      .ld_valid     (),
      .ld_half      (),
      .ld_addr      (),
      .ld_data      (),
      .tw_valid     (),
      .tw_half      (),
      .tw_row       (),
      .tw_col       (),
      .tw_data      (),
      .tw_row_done  (),
      .seg_done     (),
      .seg_dest     (),
      .seg_half     (),
      .seg_row      (),
      .err_valid    (),
      .err_resp     (),
      .range_err    (),
      .stop         (stop),
      .idle         (idle)
  );

  wire       ar_fire = m_axi_arvalid && m_axi_arready;
  wire       r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire [4:0] inflight = u_rd.inflight_reg;

  reg        init = 1'b1;
  reg  [5:0] open_reg;
  reg  [4:0] stop_age_reg;
  reg        stop_prev_reg;
  reg  [4:0] inflight_prev_reg;

  // bursts accepted on AR and not ended by RLAST, and cycles of stop in a row
  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      open_reg      <= 6'd0;
      stop_age_reg  <= 5'd0;
      stop_prev_reg <= 1'b0;
    end else begin
      open_reg      <= open_reg + ar_fire - r_end;
      stop_prev_reg <= stop;
      if (!stop) begin
        stop_age_reg <= 5'd0;
      end else if (stop_age_reg != 5'd31) begin
        stop_age_reg <= stop_age_reg + 1'b1;
      end
    end
    inflight_prev_reg <= inflight;
  end

  // the sequencer sends whole beats of a valid size, and the slave answers only bursts it took
  always @* begin
    if (init) assume (!rst_n);
    assume (!cmd_valid || (cmd_words != 17'd0 && cmd_words[5:0] == 6'd0
      && cmd_words <= (17'd1 << LOG_N_MAX) && cmd_addr[4:0] == 5'd0));
    assume (!m_axi_rvalid || open_reg != 6'd0);
  end

  a_port_limit :
  assert property (@(posedge clk) !rst_n || open_reg <= 6'd16);

  a_inflight :
  assert property (@(posedge clk)
    !rst_n || (inflight <= 5'd16 && inflight == open_reg + m_axi_arvalid));

  a_stop_no_rise :
  assert property (@(posedge clk) !rst_n || !stop_prev_reg || inflight <= inflight_prev_reg);

  // once stopped and answered, the engine is idle within DRAIN cycles
  a_drain :
  assert property (@(posedge clk) !rst_n || stop_age_reg < DRAIN || inflight != 5'd0 || idle);

  // induction invariants: a stop clears the issue side at once, the beat pipeline within three
  // cycles and one return queue entry a cycle
  wire [4:0] track_level = u_rd.track_level;
  wire [4:0] track_left = (stop_age_reg >= 5'd16) ? 5'd0 : 5'd16 - stop_age_reg;

  a_track_level :
  assert property (@(posedge clk) !rst_n || track_level <= 5'd16);

  a_stop_clears :
  assert property (@(posedge clk)
    !rst_n || stop_age_reg == 5'd0 || (!u_rd.issue_busy_reg && !u_rd.burst_valid_reg
      && !u_rd.s1_valid_reg && (stop_age_reg < 5'd2 || !u_rd.s2_valid_reg)
      && (stop_age_reg < 5'd3 || !u_rd.s3_valid_reg) && track_level <= track_left));

  a_idle_empty :
  assert property (@(posedge clk) !rst_n || !idle || inflight == 5'd0);

  c_limit :
  cover property (@(posedge clk) rst_n && open_reg == 6'd16 && m_axi_rvalid);

  c_drained :
  cover property (@(posedge clk) rst_n && stop && stop_age_reg == DRAIN && idle && !$past(idle));

endmodule
