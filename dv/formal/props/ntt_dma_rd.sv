`include "frs_ntt_defs.vh"

module ntt_dma_rd_props #(
    parameter LOG_N_MAX = 12,
    parameter NUM_LANES = 16,
    parameter DRAIN     = 2
) (
    input                            clk,
    input                            rst_n,
    input                            m_axi_arready,
    input                            m_axi_rvalid,
    input  [    `FRS_NTT_AXI_DW-1:0] m_axi_rdata,
    input  [                    1:0] m_axi_rresp,
    input                            m_axi_rlast,
    input  [                    3:0] m_axi_rid,
    input                            rd_cmd_valid,
    input  [    `FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    input  [                    1:0] rd_cmd_region,
    input  [    (LOG_N_MAX+1)/2-1:0] rd_cmd_word,
    input  [    `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    input  [   `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input                            prm_cmd_valid,
    input  [    `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    input  [                    5:0] prm_cmd_beats,
    input  [     `FRS_NTT_RES_W-1:0] q_value,
    input                            stop
);

  localparam WINDOW = `FRS_NTT_RD_WINDOW;
  localparam SEG_BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam TAG_DEPTH = WINDOW / SEG_BEATS;
  localparam TAG_AW = $clog2(TAG_DEPTH);

  wire       m_axi_arvalid;
  wire [7:0] m_axi_arlen;
  wire       m_axi_rready;
  wire       rd_idle;

  frs_ntt_dma_rd #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (),
      .m_axi_arlen  (m_axi_arlen),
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
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_region(rd_cmd_region),
      .rd_cmd_word  (rd_cmd_word),
      .rd_cmd_limb  (rd_cmd_limb),
      .rd_cmd_phase (rd_cmd_phase),
      .ld_valid     (),
      .ld_region    (),
      .ld_word      (),
      .ld_beat      (),
      .ld_data      (),
      .prm_cmd_valid(prm_cmd_valid),
      .prm_cmd_ready(),
      .prm_cmd_addr (prm_cmd_addr),
      .prm_cmd_beats(prm_cmd_beats),
      .prm_valid    (),
      .prm_data     (),
      .q_limb       (),
      .q_value      (q_value),
      .rd_err_valid (),
      .rd_err_status(),
      .rd_err_resp  (),
      .rd_err_limb  (),
      .rd_err_phase (),
      .stop         (stop),
      .rd_idle      (rd_idle)
  );

  wire       ar_fire = m_axi_arvalid && m_axi_arready;
  wire       r_fire = m_axi_rvalid && m_axi_rready;
  wire [8:0] ar_beats = m_axi_arvalid ? m_axi_arlen + 1'b1 : 9'd0;

  reg        init = 1'b1;
  reg  [9:0] open_beats_reg;
  reg  [7:0] quiet_reg;

  // beats of bursts taken on AR and not yet returned, and the drain count
  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      open_beats_reg <= 10'd0;
      quiet_reg      <= 8'd0;
    end else begin
      open_beats_reg <= open_beats_reg + (ar_fire ? m_axi_arlen + 1'b1 : 9'd0) - r_fire;
      if (!stop) begin
        quiet_reg <= 8'd0;
      end else if (open_beats_reg == 10'd0 && !m_axi_arvalid && quiet_reg != 8'hff) begin
        quiet_reg <= quiet_reg + 1'b1;
      end
    end
  end

  // setup asks for 1 to 32 aligned beats, and the slave returns only beats it owes
  always @* begin
    if (init) assume (!rst_n);
    assume (!prm_cmd_valid || (prm_cmd_beats != 6'd0 && prm_cmd_beats <= 6'd32
      && prm_cmd_addr[4:0] == 5'd0));
    assume (!m_axi_rvalid || open_beats_reg != 10'd0);
  end

  // the window, counted from the AR register load to the R beat
  a_window :
  assert property (@(posedge clk) !rst_n || u_rd.inflight_reg <= WINDOW);

  a_window_port :
  assert property (@(posedge clk)
    !rst_n || (open_beats_reg <= WINDOW && u_rd.inflight_reg == open_beats_reg + ar_beats));

  a_burst_len :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid || m_axi_arlen < 8'd16);

  // every beat the slave returns is taken and counted
  a_r_taken :
  assert property (@(posedge clk) !rst_n || !m_axi_rvalid || (m_axi_rready && !u_rd.tag_empty));

  a_idle :
  assert property (@(posedge clk)
    !rst_n || !rd_idle || (open_beats_reg == 10'd0 && !m_axi_arvalid));

  a_stop_no_ar :
  assert property (@(posedge clk) !rst_n || !stop || !u_rd.ar_load);

  // with stop high and every beat returned for DRAIN cycles, the engine is idle
  a_drain :
  assert property (@(posedge clk) !rst_n || quiet_reg < DRAIN || rd_idle);

  // induction invariant: the beats in flight are those of the tags still queued
  wire [TAG_AW-1:0] tag_rd_ptr = u_rd.u_tag_fifo.rd_ptr_reg;
  wire [TAG_AW-1:0] tag_wr_ptr = u_rd.u_tag_fifo.wr_ptr_reg;
  wire [TAG_AW:0] tag_level = u_rd.tag_level;
  wire [3:0] r_beat = u_rd.r_beat_reg;
  wire [3:0] head_len = u_rd.tag_head[3:0];

  // each stored tag is counted where it lies, so that no entry is read at a moving address
  reg [10:0] tag_beats;
  reg [TAG_AW-1:0] tag_offset;
  integer i;

  always @* begin
    tag_beats = 11'd0;
    for (i = 0; i < TAG_DEPTH; i = i + 1) begin
      tag_offset = i - tag_rd_ptr;
      if (tag_offset < tag_level) begin
        tag_beats = tag_beats + u_rd.u_tag_fifo.mem_reg[i][3:0] + 1'b1;
      end
    end
  end

  a_tags :
  assert property (@(posedge clk)
    !rst_n || ((u_rd.run_reg || u_rd.inflight_reg == 0) && u_rd.cmd_level <= 2
      && (!u_rd.prm_busy_reg || (u_rd.prm_left_reg != 6'd0 && u_rd.prm_left_reg <= 6'd32))
      && tag_level <= TAG_DEPTH && tag_wr_ptr == tag_rd_ptr + tag_level[TAG_AW-1:0]
      && (tag_level != 0 || r_beat == 4'd0) && (tag_level == 0 || r_beat <= head_len)
      && {1'b0, u_rd.inflight_reg} == tag_beats - r_beat));

  // induction invariant: a stop empties the beat pipeline and the parameter splitter at once and
  // the command queue one entry a cycle
  a_stop_clears :
  assert property (@(posedge clk)
    !rst_n || quiet_reg == 8'd0 || (!u_rd.prm_busy_reg && !u_rd.s1_valid_reg && !u_rd.s2_valid_reg
      && !u_rd.err_valid_reg && !m_axi_arvalid && u_rd.inflight_reg == 0
      && (quiet_reg == 8'd1 || u_rd.cmd_empty)));

  c_stop_open :
  cover property (@(posedge clk) rst_n && stop && open_beats_reg > 10'd4 && m_axi_rvalid);

  c_prm_split :
  cover property (@(posedge clk) rst_n && ar_fire && u_rd.prm_busy_reg && m_axi_arlen < 8'd15);

  c_drain :
  cover property (@(posedge clk) rst_n && quiet_reg == DRAIN - 1 && !rd_idle);

endmodule
