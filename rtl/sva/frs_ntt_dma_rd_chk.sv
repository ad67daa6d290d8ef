`include "frs_ntt_defs.vh"

module frs_ntt_dma_rd_chk #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16,
    parameter WINDOW_W  = 9,
    parameter TAG_CNT_W = 7
) (
    input                         clk,
    input                         rst_n,
    input                         m_axi_arvalid,
    input                         m_axi_arready,
    input [  `FRS_NTT_AXI_AW-1:0] m_axi_araddr,
    input [                  7:0] m_axi_arlen,
    input                         m_axi_rvalid,
    input                         m_axi_rready,
    input [  `FRS_NTT_AXI_DW-1:0] m_axi_rdata,
    input [                  1:0] m_axi_rresp,
    input                         m_axi_rlast,
    input                         rd_cmd_valid,
    input                         rd_cmd_ready,
    input [  `FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    input [                  1:0] rd_cmd_region,
    input [  (LOG_N_MAX+1)/2-1:0] rd_cmd_word,
    input [  `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    input [ `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input                         ld_valid,
    input [                  1:0] ld_region,
    input [  (LOG_N_MAX+1)/2-1:0] ld_word,
    input [                  1:0] ld_beat,
    input [  `FRS_NTT_AXI_DW-1:0] ld_data,
    input                         prm_cmd_valid,
    input                         prm_cmd_ready,
    input [  `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    input [                  5:0] prm_cmd_beats,
    input                         prm_valid,
    input [  `FRS_NTT_AXI_DW-1:0] prm_data,
    input [  `FRS_NTT_LIMB_W-1:0] q_limb,
    input [   `FRS_NTT_RES_W-1:0] q_value,
    input                         rd_err_valid,
    input [`FRS_NTT_STATUS_W-1:0] rd_err_status,
    input [                  1:0] rd_err_resp,
    input [  `FRS_NTT_LIMB_W-1:0] rd_err_limb,
    input [ `FRS_NTT_PHASE_W-1:0] rd_err_phase,
    input                         stop,
    input                         rd_idle,
    input                         tag_full,
    input                         tag_empty,
    input [        TAG_CNT_W-1:0] tag_level,
    input                         ar_load,
    input                         prm_busy_reg,
    input [         WINDOW_W-1:0] inflight_reg
);

  // failures seen, read by the testbench
  int fails = 0;

  // cycles after a stop with every beat returned and no AR presented, before rd_idle
  localparam DRAIN = 2;

  localparam WORD_W = (LOG_N_MAX + 1) / 2;
  localparam SEG_BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam WINDOW = `FRS_NTT_RD_WINDOW;
  localparam RES_W = `FRS_NTT_RES_W;

  wire  ar_fire = m_axi_arvalid && m_axi_arready;
  wire  r_fire = m_axi_rvalid && m_axi_rready;
  wire  seg_take = rd_cmd_valid && rd_cmd_ready;
  wire  prm_take = prm_cmd_valid && prm_cmd_ready;

  // a burst is requested in the first cycle its AR is presented
  logic ar_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
    end else begin
      ar_wait <= m_axi_arvalid && !m_axi_arready;
    end
  end
  wire ar_new = m_axi_arvalid && !ar_wait;

  // beats and bursts open on the port, from the first cycle of AR
  int  rd_beats;
  int  rd_bursts;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_beats  <= 0;
      rd_bursts <= 0;
    end else begin
      rd_beats  <= rd_beats + (ar_new ? int'(m_axi_arlen) + 1 : 0) - int'(r_fire);
      rd_bursts <= rd_bursts + int'(ar_new) - int'(r_fire && m_axi_rlast);
    end
  end

  // expected reads in request order: parameter flag, region, word, limb, phase, beats
  typedef struct packed {
    logic              param;
    logic [1:0]        region;
    logic [WORD_W-1:0] word;
    logic [5:0]        limb;
    logic [1:0]        phase;
    logic [5:0]        beats;
  } read_t;

  read_t expect_q[$];
  read_t head;
  int head_beat;
  int prm_left;

  // delivery pipeline model: beat accepted, then two stages to ld or prm
  logic [1:0] pipe_valid;
  read_t pipe_read[2];
  logic [1:0] pipe_beat[2];
  logic [255:0] pipe_data[2];
  logic [1:0] pipe_resp[2];
  logic pipe_range_bad;
  logic err_expect;
  logic [2:0] err_status_expect;
  logic [1:0] err_resp_expect;
  read_t err_read;
  logic q_bad;

  // range of the beat in the first stage against the q looked up for it
  always_comb begin
    pipe_range_bad = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (pipe_data[0][64*k+RES_W+:64-RES_W] != '0 || pipe_data[0][64*k+:RES_W] >= q_value) begin
        pipe_range_bad = 1'b1;
      end
    end
  end

  // the range verdict of stage one, carried to stage two
  logic pipe_range_bad_d;
  always_ff @(posedge clk) begin
    pipe_range_bad_d <= pipe_range_bad;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_q.delete();
      head_beat  <= 0;
      prm_left   <= 0;
      pipe_valid <= '0;
      err_expect <= 1'b0;
      q_bad      <= 1'b0;
    end else begin
      q_bad <= 1'b0;
      if (r_fire && expect_q.size() > 0) begin
        head = expect_q[0];
        if (!head.param && q_limb != head.limb) q_bad <= 1'b1;
        pipe_read[0] <= head;
        pipe_beat[0] <= 2'(head_beat);
        pipe_data[0] <= m_axi_rdata;
        pipe_resp[0] <= m_axi_rresp;
        if (head_beat + 1 == int'(head.beats)) begin
          void'(expect_q.pop_front());
          head_beat <= 0;
        end else begin
          head_beat <= head_beat + 1;
        end
      end
      pipe_valid[0] <= r_fire && !stop;
      pipe_valid[1] <= pipe_valid[0] && !stop;
      pipe_read[1] <= pipe_read[0];
      pipe_beat[1] <= pipe_beat[0];
      pipe_data[1] <= pipe_data[0];
      pipe_resp[1] <= pipe_resp[0];

      // expected error, a stage behind the delivery
      err_expect <= 1'b0;
      if (pipe_valid[1] && !stop) begin
        if (pipe_resp[1][1]) begin
          err_expect <= 1'b1;
          err_status_expect <= `FRS_NTT_ST_BUS_ERROR;
          err_resp_expect <= pipe_resp[1];
        end else if (!pipe_read[1].param && pipe_range_bad_d) begin
          err_expect <= 1'b1;
          err_status_expect <= `FRS_NTT_ST_INPUT_RANGE;
          err_resp_expect <= 2'd0;
        end
      end
      err_read <= pipe_read[1];

      // requests, where a segment taken with a parameter command is issued first
      if (seg_take) begin
        expect_q.push_back('{1'b0, rd_cmd_region, rd_cmd_word, rd_cmd_limb, rd_cmd_phase,
                           6'(SEG_BEATS)});
      end
      if (prm_take) begin
        expect_q.push_back('{1'b1, 2'd0, '0, 6'd0, `FRS_NTT_PH_PARAM, prm_cmd_beats});
      end

      // parameter beats still due to setup
      prm_left <= prm_left + (prm_take ? int'(prm_cmd_beats) : 0) - int'(prm_valid);

      // requests never issued are gone once the stop has drained
      if (stop && rd_idle) begin
        expect_q.delete();
        head_beat <= 0;
        prm_left  <= 0;
      end
    end
  end

  // cycles of stop in a row
  logic stop_prev;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_prev <= 1'b0;
    end else begin
      stop_prev <= stop;
    end
  end

  // command contract
  a_seg_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_cmd_valid |-> rd_cmd_addr % (8 * NUM_LANES) == 0 &&
      (rd_cmd_phase == `FRS_NTT_PH_PASS1 || rd_cmd_phase == `FRS_NTT_PH_PASS2))
  else begin
    fails++;
    $error("dma_rd: bad segment command at %h, phase %0d", $sampled(rd_cmd_addr),
           $sampled(rd_cmd_phase));
  end

  a_prm_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    prm_cmd_valid |-> prm_cmd_addr[4:0] == 5'd0 && prm_cmd_beats != 6'd0 &&
      prm_cmd_beats <= 6'd32)
  else begin
    fails++;
    $error("dma_rd: bad parameter command, %0d beats at %h", $sampled(prm_cmd_beats),
           $sampled(prm_cmd_addr));
  end

  // bursts: one segment each, parameter bursts of at most 16 beats
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16)
  else begin
    fails++;
    $error("dma_rd: burst of %0d beats", $sampled(m_axi_arlen + 1));
  end

  // window in beats, and the tag fifo against the port
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_reg) <= WINDOW)
  else begin
    fails++;
    $error("dma_rd: %0d beats in flight", $sampled(inflight_reg));
  end

  a_window_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(inflight_reg) == rd_beats + (ar_new ? int'(m_axi_arlen) + 1 : 0))
  else begin
    fails++;
    $error("dma_rd: %0d beats in flight, %0d open on the port", $sampled(inflight_reg),
           $sampled(rd_beats));
  end

  a_tag_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tag_level) == rd_bursts + int'(ar_new))
  else begin
    fails++;
    $error("dma_rd: %0d tags for %0d bursts open", $sampled(tag_level), $sampled(rd_bursts));
  end

  a_tag_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_load && tag_full))
  else begin
    fails++;
    $error("dma_rd: burst issued with the tag fifo full");
  end

  a_tag_under :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> !tag_empty)
  else begin
    fails++;
    $error("dma_rd: R beat with no burst outstanding");
  end

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_bursts > 0 |-> m_axi_rready)
  else begin
    fails++;
    $error("dma_rd: RREADY low with a burst outstanding");
  end

  // q lookup follows the beat at the head
  a_q_limb :
  assert property (@(posedge clk) disable iff (!rst_n) !q_bad)
  else begin
    fails++;
    $error("dma_rd: q looked up for the wrong limb");
  end

  // delivery two cycles after R, in request order
  a_ld :
  assert property (@(posedge clk) disable iff (!rst_n)
    ld_valid == (pipe_valid[1] && !stop && !pipe_read[1].param))
  else begin
    fails++;
    $error("dma_rd: ld_valid %0b, expected %0b", $sampled(ld_valid),
           $sampled(pipe_valid[1] && !pipe_read[1].param));
  end

  a_ld_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    ld_valid |-> ld_region == pipe_read[1].region && ld_word == pipe_read[1].word &&
      ld_beat == pipe_beat[1] && ld_data == pipe_data[1])
  else begin
    fails++;
    $error("dma_rd: beat to region %0d word %0d beat %0d, expected %0d %0d %0d",
           $sampled(ld_region), $sampled(ld_word), $sampled(ld_beat),
           $sampled(pipe_read[1].region), $sampled(pipe_read[1].word), $sampled(pipe_beat[1]));
  end

  a_prm :
  assert property (@(posedge clk) disable iff (!rst_n)
    prm_valid == (pipe_valid[1] && !stop && pipe_read[1].param))
  else begin
    fails++;
    $error("dma_rd: prm_valid %0b out of turn", $sampled(prm_valid));
  end

  a_prm_data :
  assert property (@(posedge clk) disable iff (!rst_n) prm_valid |-> prm_data == pipe_data[1])
  else begin
    fails++;
    $error("dma_rd: wrong parameter beat");
  end

  a_prm_count :
  assert property (@(posedge clk) disable iff (!rst_n) prm_left >= 0 && prm_left <= 32)
  else begin
    fails++;
    $error("dma_rd: %0d parameter beats due", $sampled(prm_left));
  end

  // errors: bus error first, then range, a cycle after the beat
  a_err :
  assert property (@(posedge clk) disable iff (!rst_n) rd_err_valid == (err_expect && !stop))
  else begin
    fails++;
    $error("dma_rd: rd_err_valid %0b, expected %0b", $sampled(rd_err_valid), $sampled(err_expect));
  end

  a_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_err_valid |-> rd_err_status == err_status_expect && rd_err_resp == err_resp_expect &&
      rd_err_limb == err_read.limb && rd_err_phase == err_read.phase)
  else begin
    fails++;
    $error("dma_rd: error %0d resp %0d limb %0d phase %0d, expected %0d %0d %0d %0d",
           $sampled(rd_err_status), $sampled(rd_err_resp), $sampled(rd_err_limb),
           $sampled(rd_err_phase), $sampled(err_status_expect), $sampled(err_resp_expect),
           $sampled(err_read.limb), $sampled(err_read.phase));
  end

  // stop: no new burst, no command, nothing delivered
  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !ar_new)
  else begin
    fails++;
    $error("dma_rd: burst requested while stopped");
  end

  a_stop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !rd_cmd_ready && !prm_cmd_ready)
  else begin
    fails++;
    $error("dma_rd: command taken while stopped");
  end

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop || stop_prev |-> !ld_valid && !prm_valid && !rd_err_valid)
  else begin
    fails++;
    $error("dma_rd: output while stopped");
  end

  // stopped cycles in a row with nothing open on the port
  int quiet;
  always_ff @(posedge clk) begin
    if (!rst_n || !stop) begin
      quiet <= 0;
    end else if (rd_beats == 0 && !m_axi_arvalid) begin
      quiet <= quiet + 1;
    end
  end

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) quiet >= DRAIN |-> rd_idle)
  else begin
    fails++;
    $error("dma_rd: not idle %0d cycles into a stop with every beat returned", DRAIN);
  end

  // idle means nothing held or in flight
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_idle |-> !m_axi_arvalid && rd_bursts == 0 && tag_empty && !prm_busy_reg)
  else begin
    fails++;
    $error("dma_rd: idle with %0d bursts outstanding", $sampled(rd_bursts));
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready && !rd_cmd_ready &&
      !prm_cmd_ready)
  else begin
    fails++;
    $error("dma_rd: active in reset");
  end

endmodule

bind frs_ntt_dma_rd frs_ntt_dma_rd_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .NUM_LANES(NUM_LANES),
    .WINDOW_W (WINDOW_W),
    .TAG_CNT_W(TAG_CNT_W)
) u_dma_rd_chk (.*);
