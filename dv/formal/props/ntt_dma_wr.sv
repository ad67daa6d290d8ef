`include "frs_ntt_defs.vh"

module ntt_dma_wr_props #(
    parameter NUM_LANES = 16,
    parameter DRAIN     = 16
) (
    input                          clk,
    input                          rst_n,
    input                          m_axi_awready,
    input                          m_axi_wready,
    input                          m_axi_bvalid,
    input  [                  1:0] m_axi_bresp,
    input  [                  3:0] m_axi_bid,
    input                          wr_valid,
    input  [  `FRS_NTT_AXI_DW-1:0] wr_data,
    input                          wr_last,
    input  [  `FRS_NTT_AXI_AW-1:0] wr_addr,
    input  [  `FRS_NTT_LIMB_W-1:0] wr_limb,
    input  [ `FRS_NTT_PHASE_W-1:0] wr_phase,
    input                          stop
);

  localparam SEG_BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam WINDOW = `FRS_NTT_WR_WINDOW;
  localparam BURSTS = WINDOW / SEG_BEATS;
  localparam SEG_DEPTH = 64 / SEG_BEATS;

  wire       m_axi_awvalid;
  wire [7:0] m_axi_awlen;
  wire       m_axi_wvalid;
  wire       m_axi_wlast;
  wire       m_axi_bready;
  wire       wr_ready;
  wire       wr_idle;

  frs_ntt_dma_wr #(
      .NUM_LANES(NUM_LANES)
  ) u_wr (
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
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_addr      (wr_addr),
      .wr_limb      (wr_limb),
      .wr_phase     (wr_phase),
      .wr_err_valid (),
      .wr_err_resp  (),
      .wr_err_limb  (),
      .wr_err_phase (),
      .stop         (stop),
      .wr_idle      (wr_idle)
  );

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire fill_beat = wr_valid && wr_ready && !stop;

  reg init = 1'b1;

  // bursts taken on AW and not answered, bursts whose W beats all went and are not answered,
  // the beat of the W burst, the beat of the core's segment, and the drain count
  reg [8:0] open_reg;
  reg signed [9:0] written_reg;
  reg [1:0] w_beat_reg;
  reg [1:0] seg_beat_reg;
  reg [7:0] quiet_reg;
  reg stop_prev_reg;
  reg idle_prev_reg;

  always @(posedge clk) begin
    init <= 1'b0;
    stop_prev_reg <= rst_n && stop;
    idle_prev_reg <= wr_idle;
    if (!rst_n) begin
      open_reg     <= 9'd0;
      written_reg  <= 10'sd0;
      w_beat_reg   <= 2'd0;
      seg_beat_reg <= 2'd0;
      quiet_reg    <= 8'd0;
    end else begin
      open_reg    <= open_reg + aw_fire - b_fire;
      written_reg <= written_reg + $signed({1'b0, w_fire && m_axi_wlast}) - $signed({1'b0, b_fire});
      if (w_fire) begin
        w_beat_reg <= m_axi_wlast ? 2'd0 : w_beat_reg + 1'b1;
      end
      if (stop) begin
        seg_beat_reg <= 2'd0;
      end else if (fill_beat) begin
        seg_beat_reg <= wr_last ? 2'd0 : seg_beat_reg + 1'b1;
      end
      if (!stop) begin
        quiet_reg <= 8'd0;
      end else if (open_reg == 9'd0 && !m_axi_awvalid && quiet_reg != 8'hff) begin
        quiet_reg <= quiet_reg + 1'b1;
      end
    end
  end

  // the core ends each segment on its last beat, the sequencer lowers stop only after the
  // engine was idle, and the slave answers a burst only after taking its address and its
  // last beat
  always @* begin
    if (init) assume (!rst_n);
    assume (!rst_n || !stop_prev_reg || stop || idle_prev_reg);
    assume (!wr_valid || wr_last == (seg_beat_reg == SEG_BEATS - 1));
    assume (!m_axi_bvalid || (open_reg != 9'd0 && written_reg > 0));
  end

  // bursts and beats against the window
  a_port_limit :
  assert property (@(posedge clk) !rst_n || open_reg + m_axi_awvalid <= BURSTS);

  a_window :
  assert property (@(posedge clk)
    !rst_n || (u_wr.outstanding_reg <= WINDOW
      && u_wr.outstanding_reg == SEG_BEATS * (open_reg + m_axi_awvalid)));

  // every burst has its beats, WLAST on the last, and no beat before its AW is presented
  a_awlen :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || m_axi_awlen == SEG_BEATS - 1);

  a_wlast :
  assert property (@(posedge clk)
    !rst_n || !m_axi_wvalid || m_axi_wlast == (w_beat_reg == SEG_BEATS - 1));

  a_w_after_aw :
  assert property (@(posedge clk)
    !rst_n || !m_axi_wvalid || $signed({1'b0, open_reg}) + $signed({1'b0, m_axi_awvalid})
      > written_reg);

  // one B a burst, always taken and counted
  a_b_taken :
  assert property (@(posedge clk) !rst_n || !m_axi_bvalid || (m_axi_bready && !u_wr.tag_empty));

  // idle only with nothing held or open
  a_idle :
  assert property (@(posedge clk)
    !rst_n || !wr_idle || (open_reg == 9'd0 && !m_axi_awvalid && !m_axi_wvalid
      && w_beat_reg == 2'd0 && u_wr.fill_ptr_reg == u_wr.read_ptr_reg));

  a_stop_no_aw :
  assert property (@(posedge clk) !rst_n || !stop || !u_wr.aw_load);

  // with stop high and every burst answered for DRAIN cycles, the engine is idle
  a_drain :
  assert property (@(posedge clk) !rst_n || quiet_reg < DRAIN || wr_idle);

  // induction invariants: tags, buffer pointers and beats owed on W
  localparam PTR_W = 7;
  wire [PTR_W-1:0] fill_ptr = u_wr.fill_ptr_reg;
  wire [PTR_W-1:0] issue_ptr = u_wr.issue_ptr_reg;
  wire [PTR_W-1:0] read_ptr = u_wr.read_ptr_reg;
  wire [PTR_W-1:0] seg_mask = SEG_BEATS - 1;
  wire [PTR_W-1:0] used = fill_ptr - read_ptr;
  wire [PTR_W-1:0] issued = issue_ptr - read_ptr;
  wire [PTR_W-1:0] held = fill_ptr - issue_ptr;
  wire [PTR_W-1:0] held_beats = SEG_BEATS * (stop_prev_reg ? 0 : u_wr.seg_level) + seg_beat_reg;
  wire signed [11:0] owed_beats = SEG_BEATS * ($signed({1'b0, open_reg})
      + $signed({1'b0, m_axi_awvalid}) - written_reg) - $signed({1'b0, w_beat_reg});

  a_tags :
  assert property (@(posedge clk)
    !rst_n || (u_wr.tag_level == open_reg + m_axi_awvalid && u_wr.seg_level <= SEG_DEPTH
      && written_reg >= 0
      && written_reg <= $signed({1'b0, open_reg}) + $signed({1'b0, m_axi_awvalid})));

  a_fill :
  assert property (@(posedge clk)
    !rst_n || (held == held_beats && (fill_ptr & seg_mask) == seg_beat_reg
      && (issue_ptr & seg_mask) == 0 && used <= 64 && issued <= used));

  a_owed :
  assert property (@(posedge clk)
    !rst_n || ($signed({5'd0, issued}) + $signed({1'b0, m_axi_wvalid}) == owed_beats
      && ((read_ptr - m_axi_wvalid) & seg_mask) == w_beat_reg));

  // a stop empties the segment fifo one entry a cycle
  wire [7:0] quiet_cap = (quiet_reg > SEG_DEPTH) ? SEG_DEPTH : quiet_reg;

  a_stop_drain :
  assert property (@(posedge clk)
    !rst_n || quiet_reg == 8'd0 || (stop_prev_reg && !u_wr.err_valid_reg && open_reg == 9'd0
      && !m_axi_awvalid
      && u_wr.seg_level + quiet_cap <= SEG_DEPTH));

  c_w_with_aw :
  cover property (@(posedge clk) rst_n && m_axi_wvalid && m_axi_wready && m_axi_awvalid
    && !m_axi_awready);

  c_stop_open :
  cover property (@(posedge clk) rst_n && stop && open_reg > 1 && m_axi_wvalid);

endmodule
