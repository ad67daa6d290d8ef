`include "frs_ntt_defs.vh"

module frs_ntt_dma_wr_chk #(
    parameter NUM_LANES = 16,
    parameter PTR_W     = 7,
    parameter WINDOW_W  = 8,
    parameter SEG_CNT_W = 5,
    parameter TAG_CNT_W = 6
) (
    input                        clk,
    input                        rst_n,
    input                        m_axi_awvalid,
    input                        m_axi_awready,
    input [ `FRS_NTT_AXI_AW-1:0] m_axi_awaddr,
    input [                 7:0] m_axi_awlen,
    input                        m_axi_wvalid,
    input                        m_axi_wready,
    input [ `FRS_NTT_AXI_DW-1:0] m_axi_wdata,
    input                        m_axi_wlast,
    input                        m_axi_bvalid,
    input                        m_axi_bready,
    input [                 1:0] m_axi_bresp,
    input                        wr_valid,
    input                        wr_ready,
    input [ `FRS_NTT_AXI_DW-1:0] wr_data,
    input                        wr_last,
    input [ `FRS_NTT_AXI_AW-1:0] wr_addr,
    input [ `FRS_NTT_LIMB_W-1:0] wr_limb,
    input [`FRS_NTT_PHASE_W-1:0] wr_phase,
    input                        wr_err_valid,
    input [                 1:0] wr_err_resp,
    input [ `FRS_NTT_LIMB_W-1:0] wr_err_limb,
    input [`FRS_NTT_PHASE_W-1:0] wr_err_phase,
    input                        stop,
    input                        wr_idle,
    input                        aw_load,
    input                        seg_push,
    input                        seg_full,
    input                        tag_full,
    input                        tag_empty,
    input [       SEG_CNT_W-1:0] seg_level,
    input [       TAG_CNT_W-1:0] tag_level,
    input [           PTR_W-1:0] fill_ptr_reg,
    input [           PTR_W-1:0] issue_ptr_reg,
    input [           PTR_W-1:0] read_ptr_reg,
    input [        WINDOW_W-1:0] outstanding_reg
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam SEG_BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam WINDOW = `FRS_NTT_WR_WINDOW;

  // cycles after a stop with every burst answered and no AW presented, before wr_idle, which is
  // the drain of the segment fifo at one entry a cycle
  localparam DRAIN = 64 / SEG_BEATS;

  wire  aw_fire = m_axi_awvalid && m_axi_awready;
  wire  w_fire = m_axi_wvalid && m_axi_wready;
  wire  b_fire = m_axi_bvalid && m_axi_bready;
  wire  fill_beat = wr_valid && wr_ready && !stop;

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

  // segments pushed by the core, kept until their AW, then their beats until W
  typedef struct packed {
    logic [39:0] addr;
    logic [5:0]  limb;
    logic [1:0]  phase;
  } segment_t;

  logic [255:0] part_q[$];
  segment_t seg_q[$];
  logic [255:0] held_q[$];
  logic [255:0] w_q[$];
  segment_t b_q[$];

  int aw_bursts;
  int aw_beats;
  int w_beats;
  int w_bursts;
  logic seg_bad;
  logic aw_bad;
  logic w_bad;
  logic err_expect;
  logic [1:0] err_resp_expect;
  segment_t err_segment;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_q.delete();
      seg_q.delete();
      held_q.delete();
      w_q.delete();
      b_q.delete();
      aw_bursts  <= 0;
      aw_beats   <= 0;
      w_beats    <= 0;
      w_bursts   <= 0;
      seg_bad    <= 1'b0;
      aw_bad     <= 1'b0;
      w_bad      <= 1'b0;
      err_expect <= 1'b0;
    end else begin
      seg_bad <= 1'b0;
      aw_bad  <= 1'b0;
      w_bad   <= 1'b0;

      // a burst leaves the held segments on its first AW cycle
      if (aw_new) begin
        if (seg_q.size() == 0 || held_q.size() < SEG_BEATS) begin
          aw_bad <= 1'b1;
        end else begin
          if (m_axi_awaddr != seg_q[0].addr || int'(m_axi_awlen) != SEG_BEATS - 1) aw_bad <= 1'b1;
          b_q.push_back(seg_q.pop_front());
          for (int k = 0; k < SEG_BEATS; k++) w_q.push_back(held_q.pop_front());
        end
        aw_bursts <= aw_bursts + 1;
        aw_beats  <= aw_beats + int'(m_axi_awlen) + 1;
      end

      // W data in AW order
      if (w_fire) begin
        if (w_q.size() == 0 || m_axi_wdata != w_q[0]) begin
          w_bad <= 1'b1;
        end
        if (w_q.size() > 0) void'(w_q.pop_front());
        w_beats <= w_beats + 1;
        if (m_axi_wlast) w_bursts <= w_bursts + 1;
      end

      // B responses in AW order
      err_expect <= 1'b0;
      if (b_fire && b_q.size() > 0) begin
        err_segment <= b_q.pop_front();
        err_expect <= m_axi_bresp[1];
        err_resp_expect <= m_axi_bresp;
      end

      // core beats, a segment complete on wr_last
      if (fill_beat) begin
        part_q.push_back(wr_data);
        if (wr_last) begin
          if (part_q.size() != SEG_BEATS) seg_bad <= 1'b1;
          seg_q.push_back('{wr_addr, wr_limb, wr_phase});
          while (part_q.size() > 0) held_q.push_back(part_q.pop_front());
        end
      end

      // a stop drops every segment whose AW is not out
      if (stop) begin
        part_q.delete();
        seg_q.delete();
        held_q.delete();
      end
    end
  end

  // beats and bursts awaiting B, from the first cycle of AW
  int wr_beats;
  int wr_bursts;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_beats  <= 0;
      wr_bursts <= 0;
    end else begin
      wr_beats  <= wr_beats + (aw_new ? int'(m_axi_awlen) + 1 : 0) - (b_fire ? SEG_BEATS : 0);
      wr_bursts <= wr_bursts + int'(aw_new) - int'(b_fire);
    end
  end

  // command contract
  a_seg_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> wr_addr % (8 * NUM_LANES) == 0 &&
      (wr_phase == `FRS_NTT_PH_PASS1 || wr_phase == `FRS_NTT_PH_PASS2))
  else begin
    fails++;
    $error("dma_wr: bad segment at %h, phase %0d", $sampled(wr_addr), $sampled(wr_phase));
  end

  a_seg_len :
  assert property (@(posedge clk) disable iff (!rst_n) !seg_bad)
  else begin
    fails++;
    $error("dma_wr: wr_last not on beat %0d of a segment", SEG_BEATS - 1);
  end

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_beat && !wr_last |=> stop || !wr_valid || $stable(
      {wr_addr, wr_limb, wr_phase}
  ))
  else begin
    fails++;
    $error("dma_wr: segment fields changed within a segment");
  end

  // AW only with its beats held, and at the address of the oldest held segment
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_bad)
  else begin
    fails++;
    $error("dma_wr: AW issued without its segment held");
  end

  // W never ahead of its AW, in AW order, with the data pushed for it
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> w_beats < aw_beats + (aw_new ? int'(m_axi_awlen) + 1 : 0))
  else begin
    fails++;
    $error("dma_wr: W beat %0d ahead of its AW", $sampled(w_beats));
  end

  a_w_data :
  assert property (@(posedge clk) disable iff (!rst_n) !w_bad)
  else begin
    fails++;
    $error("dma_wr: W beat out of order or wrong");
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wlast == ((w_beats % SEG_BEATS) == SEG_BEATS - 1))
  else begin
    fails++;
    $error("dma_wr: WLAST on beat %0d", $sampled(w_beats % SEG_BEATS));
  end

  // window in beats, and the fifos against the port
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_reg) <= WINDOW)
  else begin
    fails++;
    $error("dma_wr: %0d beats awaiting B", $sampled(outstanding_reg));
  end

  a_window_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding_reg) == wr_beats + (aw_new ? int'(m_axi_awlen) + 1 : 0))
  else begin
    fails++;
    $error("dma_wr: %0d beats counted, %0d open on the port", $sampled(outstanding_reg),
           $sampled(wr_beats));
  end

  a_tag_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tag_level) == wr_bursts + int'(aw_new))
  else begin
    fails++;
    $error("dma_wr: %0d tags for %0d bursts open", $sampled(tag_level), $sampled(wr_bursts));
  end

  a_fifo_over :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(aw_load && tag_full) && !(seg_push && seg_full))
  else begin
    fails++;
    $error("dma_wr: push to a full fifo");
  end

  a_tag_under :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> !tag_empty)
  else begin
    fails++;
    $error("dma_wr: B response with no burst outstanding");
  end

  // the fifo drains a segment a cycle while stopped
  a_seg_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    !stop |-> int'(seg_level) == seg_q.size() - int'(aw_new))
  else begin
    fails++;
    $error("dma_wr: %0d segments queued, %0d expected", $sampled(seg_level), seg_q.size());
  end

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    PTR_W'(fill_ptr_reg - read_ptr_reg) <= PTR_W'(64) &&
      PTR_W'(issue_ptr_reg - read_ptr_reg) <= PTR_W'(fill_ptr_reg - read_ptr_reg))
  else begin
    fails++;
    $error("dma_wr: buffer pointers fill %0d issue %0d read %0d", $sampled(fill_ptr_reg),
           $sampled(issue_ptr_reg), $sampled(read_ptr_reg));
  end

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_bursts > 0 |-> m_axi_bready)
  else begin
    fails++;
    $error("dma_wr: BREADY low with a burst outstanding");
  end

  // error report a cycle after its response
  a_err :
  assert property (@(posedge clk) disable iff (!rst_n) wr_err_valid == err_expect)
  else begin
    fails++;
    $error("dma_wr: wr_err_valid %0b, expected %0b", $sampled(wr_err_valid), $sampled(err_expect));
  end

  a_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_err_valid |-> wr_err_resp == err_resp_expect && wr_err_limb == err_segment.limb &&
      wr_err_phase == err_segment.phase)
  else begin
    fails++;
    $error("dma_wr: error resp %0d limb %0d phase %0d, expected %0d %0d %0d",
           $sampled(wr_err_resp), $sampled(wr_err_limb), $sampled(wr_err_phase),
           $sampled(err_resp_expect), $sampled(err_segment.limb), $sampled(err_segment.phase));
  end

  // stop: the core is never held, and no new burst
  a_stop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> wr_ready)
  else begin
    fails++;
    $error("dma_wr: core held while stopped");
  end

  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !aw_new)
  else begin
    fails++;
    $error("dma_wr: burst issued while stopped");
  end

  // stopped cycles in a row with every burst answered
  int quiet;
  always_ff @(posedge clk) begin
    if (!rst_n || !stop) begin
      quiet <= 0;
    end else if (wr_bursts == 0 && !m_axi_awvalid) begin
      quiet <= quiet + 1;
    end
  end

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) quiet >= DRAIN |-> wr_idle)
  else begin
    fails++;
    $error("dma_wr: not idle %0d cycles into a stop with every burst answered", DRAIN);
  end

  // idle means nothing held or awaiting B
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_idle |-> !m_axi_awvalid && !m_axi_wvalid && wr_bursts == 0 && fill_ptr_reg == read_ptr_reg)
  else begin
    fails++;
    $error("dma_wr: idle with %0d bursts outstanding", $sampled(wr_bursts));
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !wr_ready)
  else begin
    fails++;
    $error("dma_wr: active in reset");
  end

endmodule

bind frs_ntt_dma_wr frs_ntt_dma_wr_chk #(
    .NUM_LANES(NUM_LANES),
    .PTR_W    (PTR_W),
    .WINDOW_W (WINDOW_W),
    .SEG_CNT_W(SEG_CNT_W),
    .TAG_CNT_W(TAG_CNT_W)
) u_dma_wr_chk (.*);
