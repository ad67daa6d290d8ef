`include "frs_ks_defs.vh"

module frs_ks_dma_wr_chk #(
    parameter BUF_XFORM = 64,
    parameter BUF_BCONV = 64,
    parameter BUF_MAC   = 64
) (
    input                                         clk,
    input                                         rst_n,
    input                                         m_axi_awvalid,
    input                                         m_axi_awready,
    input [                   `FRS_KS_AXI_AW-1:0] m_axi_awaddr,
    input [                                  7:0] m_axi_awlen,
    input                                         m_axi_wvalid,
    input                                         m_axi_wready,
    input [                   `FRS_KS_AXI_DW-1:0] m_axi_wdata,
    input                                         m_axi_wlast,
    input                                         m_axi_bvalid,
    input                                         m_axi_bready,
    input [                                  1:0] m_axi_bresp,
    input [               `FRS_KS_WR_CLIENTS-1:0] cmd_valid,
    input [               `FRS_KS_WR_CLIENTS-1:0] cmd_ready,
    input [  `FRS_KS_WR_CLIENTS*`FRS_KS_WC_W-1:0] cmd,
    input [               `FRS_KS_WR_CLIENTS-1:0] wdata_valid,
    input [               `FRS_KS_WR_CLIENTS-1:0] wdata_ready,
    input [`FRS_KS_WR_CLIENTS*`FRS_KS_AXI_DW-1:0] wdata,
    input [                     `FRS_KS_WM_W-1:0] b_count_xform,
    input [                     `FRS_KS_WM_W-1:0] b_count_bconv,
    input [                     `FRS_KS_WM_W-1:0] b_count_mac,
    input                                         wr_err_valid,
    input [                                  1:0] wr_err_resp,
    input [                   `FRS_KS_AREA_W-1:0] wr_err_area,
    input [                   `FRS_KS_STEP_W-1:0] wr_err_step,
    input                                         job_start,
    input                                         stop,
    input                                         wr_idle,
    input                                         aw_load,
    input [               `FRS_KS_WR_CLIENTS-1:0] offered,
    input [                                  1:0] pick_index,
    input [                                  4:0] sel_len,
    input [                   `FRS_KS_AXI_AW-1:0] sel_addr,
    input                                         resp_full,
    input                                         data_full
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam CLIENTS = `FRS_KS_WR_CLIENTS;
  localparam WC_W = `FRS_KS_WC_W;
  localparam DW = `FRS_KS_AXI_DW;
  localparam BURSTS = `FRS_KS_WR_BURSTS;

  function automatic int depth_of(input int client);
    if (client == int'(`FRS_KS_WRC_XFORM)) return BUF_XFORM;
    if (client == int'(`FRS_KS_WRC_BCONV)) return BUF_BCONV;
    return BUF_MAC;
  endfunction

  typedef struct {
    logic [34:0] addr;
    int          left;
    logic [2:0]  area;
    logic [2:0]  step;
  } wcmd_t;

  typedef struct {
    int         client;
    logic [2:0] area;
    logic [2:0] step;
  } burst_t;

  typedef struct {
    logic [DW-1:0] data;
    bit            last;
  } beat_t;

  wire  aw_fire = m_axi_awvalid && m_axi_awready;
  wire  w_fire = m_axi_wvalid && m_axi_wready;
  wire  b_fire = m_axi_bvalid && m_axi_bready;

  logic aw_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
    end else begin
      aw_wait <= m_axi_awvalid && !m_axi_awready;
    end
  end
  wire aw_new = m_axi_awvalid && !aw_wait;

  // per client: commands, beats taken and not yet in a burst; per burst: client, W beats
  wcmd_t cmd_q[CLIENTS][$];
  logic [DW-1:0] held_q[CLIENTS][$];
  burst_t burst_q[$];
  beat_t w_q[$];
  int issued[CLIENTS];
  logic [23:0] count[CLIENTS];
  int open_bursts;
  int aw_beats;
  int w_beats;
  int err_pulses;
  bit err_expect;
  bit [1:0] err_late;
  logic [1:0] err_resp_expect;
  burst_t err_burst;
  bit err_seen;
  bit split_bad;
  bit held_bad;
  bit w_bad;
  bit b_orphan;
  string why;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        cmd_q[c].delete();
        held_q[c].delete();
        issued[c] = 0;
        count[c] <= '0;
      end
      burst_q.delete();
      w_q.delete();
      open_bursts <= 0;
      aw_beats    <= 0;
      w_beats     <= 0;
      err_pulses  <= 0;
      err_expect  <= 1'b0;
      err_late    <= 2'b00;
      err_seen    <= 1'b0;
      split_bad   <= 1'b0;
      held_bad    <= 1'b0;
      w_bad       <= 1'b0;
      b_orphan    <= 1'b0;
    end else begin
      split_bad   <= 1'b0;
      held_bad    <= 1'b0;
      w_bad       <= 1'b0;
      b_orphan    <= 1'b0;
      err_late    <= 2'b00;
      err_expect  <= err_late[1];
      err_late[1] <= err_late[0];

      // a burst against the head command of its client, with its beats held
      if (aw_load) begin
        int c;
        int len;
        c   = int'(pick_index);
        len = int'(sel_len);
        while (cmd_q[c].size() > 0 && cmd_q[c][0].left == 0) void'(cmd_q[c].pop_front());
        if (cmd_q[c].size() == 0) begin
          split_bad <= 1'b1;
          why = $sformatf("client %0d burst at %h with no command", c, sel_addr);
        end else begin
          if (sel_addr[39:5] != cmd_q[c][0].addr || sel_addr[4:0] != 5'd0 || len < 1 ||
              len > 16 || len > cmd_q[c][0].left || int'(sel_addr[8:5]) + len > 16) begin
            split_bad <= 1'b1;
            why = $sformatf(
                "client %0d burst %h+%0d, command at %h with %0d beats left",
                c,
                sel_addr,
                len,
                {
                  cmd_q[c][0].addr, 5'd0
                },
                cmd_q[c][0].left
            );
          end
          burst_q.push_back('{c, cmd_q[c][0].area, cmd_q[c][0].step});
          cmd_q[c][0].addr = cmd_q[c][0].addr + 35'(len);
          cmd_q[c][0].left = cmd_q[c][0].left - len;
          if (cmd_q[c][0].left <= 0) void'(cmd_q[c].pop_front());
        end
        if (held_q[c].size() < len) begin
          held_bad <= 1'b1;
          why = $sformatf("client %0d burst of %0d with %0d beats held", c, len, held_q[c].size());
        end
        for (int b = 0; b < len; b++) begin
          if (held_q[c].size() > 0) w_q.push_back('{held_q[c].pop_front(), b == len - 1});
        end
        issued[c]++;
      end

      // W beats in AW order with the data the client sent
      if (w_fire) begin
        if (w_q.size() == 0) begin
          w_bad <= 1'b1;
          why = "W beat with no burst issued";
        end else begin
          if (m_axi_wdata != w_q[0].data || m_axi_wlast != w_q[0].last) begin
            w_bad <= 1'b1;
            why = $sformatf("W beat data or WLAST %0d differs, expected last %0d", m_axi_wlast,
                            w_q[0].last);
          end
          void'(w_q.pop_front());
        end
      end

      // B responses counted for the client of their burst
      if (b_fire) begin
        if (burst_q.size() == 0) begin
          b_orphan <= 1'b1;
        end else begin
          burst_t b;
          b = burst_q.pop_front();
          if (!job_start) count[b.client] <= count[b.client] + 1'b1;
          if (m_axi_bresp[1] && !err_seen) begin
            err_late[0] <= 1'b1;
            err_resp_expect <= m_axi_bresp;
            err_burst <= b;
            err_seen <= 1'b1;
          end
        end
      end
      if (job_start) begin
        for (int c = 0; c < CLIENTS; c++) begin
          count[c] <= '0;
          issued[c] = 0;
        end
        err_seen <= 1'b0;
      end

      // client beats and commands
      for (int c = 0; c < CLIENTS; c++) begin
        if (wdata_valid[c] && wdata_ready[c] && !stop) begin
          held_q[c].push_back(wdata[c*DW+:DW]);
        end
        if (cmd_valid[c] && cmd_ready[c]) begin
          logic [WC_W-1:0] word;
          word = cmd[c*WC_W+:WC_W];
          cmd_q[c].push_back('{word[39:5], int'(word[`FRS_KS_WC_BEATS]), word[`FRS_KS_WC_AREA],
                             word[`FRS_KS_WC_STEP]});
        end
      end

      // a stop drops every burst whose AW is not issued
      if (stop) begin
        for (int c = 0; c < CLIENTS; c++) begin
          cmd_q[c].delete();
          held_q[c].delete();
        end
      end

      open_bursts <= open_bursts + int'(aw_new) - int'(b_fire);
      aw_beats    <= aw_beats + (aw_new ? int'(m_axi_awlen) + 1 : 0);
      w_beats     <= w_beats + int'(w_fire);
      err_pulses  <= job_start ? 0 : err_pulses + int'(wr_err_valid);
    end
  end

  a_split :
  assert property (@(posedge clk) disable iff (!rst_n) !split_bad)
  else begin
    fails++;
    $error("ks_dma_wr: %s", why);
  end

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) !held_bad)
  else begin
    fails++;
    $error("ks_dma_wr: AW without its beats held, %s", why);
  end

  a_w_data :
  assert property (@(posedge clk) disable iff (!rst_n) !w_bad)
  else begin
    fails++;
    $error("ks_dma_wr: %s", why);
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> w_beats < aw_beats + (aw_new ? int'(m_axi_awlen) + 1 : 0))
  else begin
    fails++;
    $error("ks_dma_wr: W beat %0d ahead of its AW", w_beats);
  end

  // outstanding bursts and the fifos of the issuing clients
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) open_bursts + int'(aw_new) <= BURSTS)
  else begin
    fails++;
    $error("ks_dma_wr: %0d bursts await B", open_bursts + int'(aw_new));
  end

  a_fifo_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_load && (resp_full || data_full)))
  else begin
    fails++;
    $error("ks_dma_wr: burst issued with a full fifo");
  end

  a_b_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) !b_orphan)
  else begin
    fails++;
    $error("ks_dma_wr: B response with no burst outstanding");
  end

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) open_bursts > 0 |-> m_axi_bready)
  else begin
    fails++;
    $error("ks_dma_wr: BREADY low with a burst outstanding");
  end

  // counts follow the B responses of each client, never past its bursts
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_count_xform == count[`FRS_KS_WRC_XFORM] && b_count_bconv == count[`FRS_KS_WRC_BCONV] &&
      b_count_mac == count[`FRS_KS_WRC_MAC])
  else begin
    fails++;
    $error("ks_dma_wr: counts %0d %0d %0d, expected %0d %0d %0d", b_count_xform, b_count_bconv,
           b_count_mac, count[0], count[1], count[2]);
  end

  a_counts_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(b_count_xform) <= issued[`FRS_KS_WRC_XFORM] &&
      int'(b_count_bconv) <= issued[`FRS_KS_WRC_BCONV] &&
      int'(b_count_mac) <= issued[`FRS_KS_WRC_MAC])
  else begin
    fails++;
    $error("ks_dma_wr: a count above the bursts issued");
  end

  // the first error response of the job, three cycles after it
  a_err :
  assert property (@(posedge clk) disable iff (!rst_n) wr_err_valid == err_expect)
  else begin
    fails++;
    $error("ks_dma_wr: wr_err_valid %0b, expected %0b", wr_err_valid, err_expect);
  end

  a_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_err_valid |-> wr_err_resp == err_resp_expect && wr_err_area == err_burst.area &&
      wr_err_step == err_burst.step)
  else begin
    fails++;
    $error("ks_dma_wr: error resp %0d area %0d step %0d, expected %0d %0d %0d", wr_err_resp,
           wr_err_area, wr_err_step, err_resp_expect, err_burst.area, err_burst.step);
  end

  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) err_pulses + int'(wr_err_valid) <= 1)
  else begin
    fails++;
    $error("ks_dma_wr: second error report in one job");
  end

  // round robin: a client offering a burst is passed over by fewer grants than there are clients
  int passed[CLIENTS];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) passed[c] <= 0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (!offered[c] || (aw_load && int'(pick_index) == c)) begin
          passed[c] <= 0;
        end else if (aw_load) begin
          passed[c] <= passed[c] + 1;
        end
      end
    end
  end

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(passed[0] >= CLIENTS || passed[1] >= CLIENTS || passed[2] >= CLIENTS))
  else begin
    fails++;
    $error("ks_dma_wr: a client offering a burst passed over by %0d grants", CLIENTS);
  end

  // stop: no new burst and no command taken
  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !aw_load ##1 !aw_new)
  else begin
    fails++;
    $error("ks_dma_wr: burst issued during stop");
  end

  a_stop_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !(|cmd_ready))
  else begin
    fails++;
    $error("ks_dma_wr: command taken during stop");
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_idle |-> !m_axi_awvalid && !m_axi_wvalid && open_bursts == 0)
  else begin
    fails++;
    $error("ks_dma_wr: idle with %0d bursts outstanding", open_bursts);
  end

  a_held_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held_q[0].size() <= depth_of(
      0
  ) && held_q[1].size() <= depth_of(
      1
  ) && held_q[2].size() <= depth_of(
      2
  ))
  else begin
    fails++;
    $error("ks_dma_wr: more beats held than a buffer takes");
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !(|cmd_ready) && !(|wdata_ready))
  else begin
    fails++;
    $error("ks_dma_wr: active in reset");
  end

endmodule

bind frs_ks_dma_wr frs_ks_dma_wr_chk #(
    .BUF_XFORM(BUF_XFORM),
    .BUF_BCONV(BUF_BCONV),
    .BUF_MAC  (BUF_MAC)
) u_ks_dma_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bresp  (m_axi_bresp),
    .cmd_valid    (cmd_valid_all),
    .cmd_ready    (cmd_ready_all),
    .cmd          (cmd_all),
    .wdata_valid  (wdata_valid_all),
    .wdata_ready  (wdata_ready_all),
    .wdata        (wdata_all),
    .b_count_xform(b_count_xform),
    .b_count_bconv(b_count_bconv),
    .b_count_mac  (b_count_mac),
    .wr_err_valid (wr_err_valid),
    .wr_err_resp  (wr_err_resp),
    .wr_err_area  (wr_err_area),
    .wr_err_step  (wr_err_step),
    .job_start    (job_start),
    .stop         (stop),
    .wr_idle      (wr_idle),
    .aw_load      (aw_load),
    .offered      (req),
    .pick_index   (pick_index),
    .sel_len      (sel_len),
    .sel_addr     (sel_addr),
    .resp_full    (resp_full),
    .data_full    (data_full)
);
