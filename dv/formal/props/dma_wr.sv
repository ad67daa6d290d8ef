`include "frs_defs.vh"

module dma_wr_props #(
    parameter DRAIN = 4
) (
    input                    clk,
    input                    rst_n,
    input                    m_axi_awready,
    input                    m_axi_wready,
    input                    m_axi_bvalid,
    input [             1:0] m_axi_bresp,
    input [             3:0] m_axi_bid,
    input                    cmd_valid,
    input [ `FRS_AXI_AW-1:0] cmd_addr,
    input [            17:0] cmd_beats,
    input                    cmd_src,
    input                    ul_valid,
    input [4*`FRS_RES_W-1:0] ul_data,
    input                    pk_valid,
    input [ `FRS_AXI_DW-1:0] pk_data,
    input                    stop
);

  wire       m_axi_awvalid;
  wire [7:0] m_axi_awlen;
  wire       m_axi_wvalid;
  wire       m_axi_wlast;
  wire       m_axi_bready;
  wire       idle;

  frs_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awid   (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (),
      .cmd_addr     (cmd_addr),
      .cmd_beats    (cmd_beats),
      .cmd_src      (cmd_src),
      .ul_valid     (ul_valid),
      .ul_ready     (),
      .ul_data      (ul_data),
      .pk_valid     (pk_valid),
      .pk_ready     (),
      .pk_data      (pk_data),
      .err_valid    (),
      .err_resp     (),
      .stop         (stop),
      .idle         (idle)
  );

  wire       aw_fire = m_axi_awvalid && m_axi_awready;
  wire       w_fire = m_axi_wvalid && m_axi_wready;
  wire       b_fire = m_axi_bvalid && m_axi_bready;
  wire [3:0] outstanding = u_wr.outstanding_reg;

  reg        init = 1'b1;
  reg  [4:0] open_reg;
  reg  [4:0] written_reg;
  reg  [4:0] stop_age_reg;
  reg        stop_prev_reg;
  reg  [3:0] outstanding_prev_reg;

  // bursts accepted on AW and not answered on B, bursts with every beat taken and not answered,
  // and cycles of stop in a row
  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      open_reg      <= 5'd0;
      written_reg   <= 5'd0;
      stop_age_reg  <= 5'd0;
      stop_prev_reg <= 1'b0;
    end else begin
      open_reg      <= open_reg + aw_fire - b_fire;
      written_reg   <= written_reg + (w_fire && m_axi_wlast) - b_fire;
      stop_prev_reg <= stop;
      if (!stop) begin
        stop_age_reg <= 5'd0;
      end else if (stop_age_reg != 5'd31) begin
        stop_age_reg <= stop_age_reg + 1'b1;
      end
    end
    outstanding_prev_reg <= outstanding;
  end

  // the sequencer sends non-empty commands on whole beats, and the slave answers a burst only
  // after it has taken its address and its last beat
  always @* begin
    if (init) assume (!rst_n);
    assume (!cmd_valid || (cmd_beats != 18'd0 && cmd_addr[4:0] == 5'd0));
    assume (!m_axi_bvalid || (open_reg != 5'd0 && written_reg != 5'd0));
  end

  a_port_limit :
  assert property (@(posedge clk) !rst_n || open_reg <= 5'd8);

  a_outstanding :
  assert property (@(posedge clk)
    !rst_n || (outstanding <= 4'd8 && outstanding == open_reg + m_axi_awvalid));

  a_stop_no_rise :
  assert property (@(posedge clk) !rst_n || !stop_prev_reg || outstanding <= outstanding_prev_reg);

  // once stopped and answered, the engine is idle within DRAIN cycles
  a_drain :
  assert property (@(posedge clk) !rst_n || stop_age_reg < DRAIN || outstanding != 4'd0 || idle);

  // induction invariants: a stop clears the source side at once and one planned burst a cycle,
  // and a released burst stays in the length queue until its last beat is on W
  wire [2:0] plan_level = u_wr.plan_level;
  wire [2:0] plan_left = (stop_age_reg >= 5'd4) ? 3'd0 : 3'd4 - stop_age_reg[2:0];
  wire [3:0] len_level = u_wr.w_len_level;
  wire [2:0] len_rd_ptr = u_wr.u_w_len_fifo.rd_ptr_reg;
  wire [2:0] len_wr_ptr = u_wr.u_w_len_fifo.wr_ptr_reg;
  wire [3:0] len_head = u_wr.w_len_head;

  a_plan_level :
  assert property (@(posedge clk) !rst_n || plan_level <= 3'd4);

  a_stop_clears :
  assert property (@(posedge clk)
    !rst_n || stop_age_reg == 5'd0 || (!u_wr.fill_busy_reg && !u_wr.plan_busy_reg
      && !u_wr.stage_valid_reg && u_wr.held_reg == 7'd0 && plan_level <= plan_left));

  a_len_queue :
  assert property (@(posedge clk)
    !rst_n || (len_level <= 4'd8 && len_wr_ptr == len_rd_ptr + len_level[2:0]
      && (len_level != 4'd0 || u_wr.w_beat_reg == 4'd0)
      && (len_level == 4'd0 || u_wr.w_beat_reg <= len_head)
      && (!m_axi_wvalid || m_axi_wlast || len_level != 4'd0)));

  a_released :
  assert property (@(posedge clk)
    !rst_n || (written_reg <= 5'd8
      && {2'd0, outstanding} == {2'd0, len_level} + (m_axi_wvalid && m_axi_wlast) + written_reg));


  a_idle_empty :
  assert property (@(posedge clk) !rst_n || !idle || outstanding == 4'd0);

  c_limit :
  cover property (@(posedge clk) rst_n && open_reg == 5'd8 && m_axi_bvalid);

  c_drained :
  cover property (@(posedge clk) rst_n && stop && stop_age_reg == DRAIN && idle && !$past(idle));

endmodule
