`include "frs_ks_defs.vh"

module frs_ks_dma_rd_chk #(
    parameter BUF_SETUP  = 16,
    parameter BUF_XFORM  = 256,
    parameter BUF_KEY0   = 128,
    parameter BUF_KEY1   = 128,
    parameter BUF_DIRECT = 128,
    parameter BUF_BCONV  = 256
) (
    input                                       clk,
    input                                       rst_n,
    input                                       m_axi_arvalid,
    input                                       m_axi_arready,
    input [                 `FRS_KS_AXI_AW-1:0] m_axi_araddr,
    input [                                7:0] m_axi_arlen,
    input                                       m_axi_rvalid,
    input                                       m_axi_rready,
    input [             `FRS_KS_RD_CLIENTS-1:0] cmd_valid,
    input [             `FRS_KS_RD_CLIENTS-1:0] cmd_ready,
    input [`FRS_KS_RD_CLIENTS*`FRS_KS_RC_W-1:0] cmd,
    input [             `FRS_KS_RD_CLIENTS-1:0] rdata_valid,
    input [             `FRS_KS_RD_CLIENTS-1:0] rdata_ready,
    input [                   `FRS_KS_WM_W-1:0] b_count_xform,
    input [                   `FRS_KS_WM_W-1:0] b_count_bconv,
    input [                   `FRS_KS_WM_W-1:0] b_count_mac,
    input                                       rd_err_valid,
    input                                       job_start,
    input                                       stop,
    input                                       rd_idle,
    input                                       ar_load,
    input [             `FRS_KS_RD_CLIENTS-1:0] offered,
    input [                                2:0] pick_index,
    input [                                4:0] sel_len,
    input [                 `FRS_KS_AXI_AW-1:0] sel_addr,
    input                                       tag_full,
    input                                       tag_empty,
    input [                                4:0] tag_level,
    input [                                8:0] inflight_reg
);

  // failures seen, read by the testbench
  int fails = 0;

  localparam CLIENTS = `FRS_KS_RD_CLIENTS;
  localparam RC_W = `FRS_KS_RC_W;
  localparam WINDOW = `FRS_KS_RD_WINDOW;
  localparam BURSTS = `FRS_KS_RD_BURSTS;

  function automatic int depth_of(input int client);
    case (client)
      `FRS_KS_RDC_SETUP:  return BUF_SETUP;
      `FRS_KS_RDC_XFORM:  return BUF_XFORM;
      `FRS_KS_RDC_KEY0:   return BUF_KEY0;
      `FRS_KS_RDC_KEY1:   return BUF_KEY1;
      `FRS_KS_RDC_DIRECT: return BUF_DIRECT;
      default:            return BUF_BCONV;
    endcase
  endfunction

  typedef struct {
    logic [34:0] addr;
    int          left;
    bit          wm_en;
    logic [1:0]  wm_client;
    logic [23:0] wm_count;
  } rcmd_t;

  wire  ar_fire = m_axi_arvalid && m_axi_arready;
  wire  r_fire = m_axi_rvalid && m_axi_rready;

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

  function automatic logic [23:0] count_of(input logic [1:0] client);
    case (client)
      `FRS_KS_WRC_XFORM: return b_count_xform;
      `FRS_KS_WRC_BCONV: return b_count_bconv;
      `FRS_KS_WRC_MAC:   return b_count_mac;
      default:           return 24'd0;
    endcase
  endfunction

  // position within the oldest open burst, for its last beat
  int ar_lens[$];
  int r_count;
  int rd_bursts;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lens.delete();
      r_count   <= 0;
      rd_bursts <= 0;
    end else begin
      rd_bursts <= rd_bursts + int'(ar_new) -
          int'(r_fire && ar_lens.size() > 0 && r_count == ar_lens[0]);
      if (ar_new) ar_lens.push_back(int'(m_axi_arlen));
      if (r_fire && ar_lens.size() > 0) begin
        if (r_count == ar_lens[0]) begin
          void'(ar_lens.pop_front());
          r_count <= 0;
        end else begin
          r_count <= r_count + 1;
        end
      end
    end
  end

  // commands, reserved beats and open bursts, per client
  rcmd_t cmd_q[CLIENTS][$];
  int used[CLIENTS];
  int owed[CLIENTS];
  int rd_beats;
  int err_pulses;
  bit split_bad;
  bit room_bad;
  bit mark_bad;
  bit owed_bad;
  bit client_bad;
  string why;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        cmd_q[c].delete();
        used[c] = 0;
        owed[c] = 0;
      end
      rd_beats   <= 0;
      err_pulses <= 0;
      split_bad  <= 1'b0;
      room_bad   <= 1'b0;
      mark_bad   <= 1'b0;
      owed_bad   <= 1'b0;
      client_bad <= 1'b0;
    end else begin
      split_bad  <= 1'b0;
      room_bad   <= 1'b0;
      mark_bad   <= 1'b0;
      owed_bad   <= 1'b0;
      client_bad <= 1'b0;

      // a burst against the head command of its client
      if (ar_load) begin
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
          if (cmd_q[c][0].wm_en && count_of(cmd_q[c][0].wm_client) < cmd_q[c][0].wm_count) begin
            mark_bad <= 1'b1;
            why = $sformatf(
                "client %0d burst at %h with count %0d of client %0d below %0d",
                c,
                sel_addr,
                count_of(
                  cmd_q[c][0].wm_client
                ),
                cmd_q[c][0].wm_client,
                cmd_q[c][0].wm_count
            );
          end
          cmd_q[c][0].addr = cmd_q[c][0].addr + 35'(len);
          cmd_q[c][0].left = cmd_q[c][0].left - len;
          if (cmd_q[c][0].left <= 0) void'(cmd_q[c].pop_front());
        end
        if (used[c] + len > depth_of(c)) begin
          room_bad <= 1'b1;
          why = $sformatf("client %0d burst of %0d with %0d of %0d beats in use", c, len, used[c],
                          depth_of(c));
        end
        used[c] += len;
        owed[c] += len;
      end

      // beats given to the clients, never more than their bursts carry
      for (int c = 0; c < CLIENTS; c++) begin
        if (rdata_valid[c] && rdata_ready[c]) begin
          used[c]--;
          owed[c]--;
          if (owed[c] < 0) owed_bad <= 1'b1;
        end
      end

      // new commands queue behind the ones being split
      for (int c = 0; c < CLIENTS; c++) begin
        if (cmd_valid[c] && cmd_ready[c]) begin
          logic [RC_W-1:0] word;
          word = cmd[c*RC_W+:RC_W];
          cmd_q[c].push_back('{word[39:5], int'(word[`FRS_KS_RC_BEATS]), word[`FRS_KS_RC_WM_EN],
                             word[`FRS_KS_RC_WM_CLIENT], word[`FRS_KS_RC_WM_COUNT]});
          if (word[`FRS_KS_RC_WM_EN] && word[`FRS_KS_RC_WM_CLIENT] == 2'd3) client_bad <= 1'b1;
        end
      end

      // a stop drops every command and buffered beat
      if (stop) begin
        for (int c = 0; c < CLIENTS; c++) begin
          cmd_q[c].delete();
          used[c] = 0;
          owed[c] = 0;
        end
      end

      rd_beats   <= rd_beats + (ar_new ? int'(m_axi_arlen) + 1 : 0) - int'(r_fire);
      err_pulses <= job_start ? 0 : err_pulses + int'(rd_err_valid);
    end
  end

  // bursts follow their commands, with room and past their watermark
  a_split :
  assert property (@(posedge clk) disable iff (!rst_n) !split_bad)
  else begin
    fails++;
    $error("ks_dma_rd: %s", why);
  end

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) !room_bad)
  else begin
    fails++;
    $error("ks_dma_rd: read issued without room, %s", why);
  end

  a_watermark :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_bad)
  else begin
    fails++;
    $error("ks_dma_rd: read issued before its watermark, %s", why);
  end

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_bad)
  else begin
    fails++;
    $error("ks_dma_rd: beat given to a client that has none due");
  end

  a_mark_client :
  assert property (@(posedge clk) disable iff (!rst_n) !client_bad)
  else begin
    fails++;
    $error("ks_dma_rd: watermark on a write client that does not exist");
  end

  // window, bursts and the tag fifo
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(inflight_reg) <= WINDOW && int'(inflight_reg) == rd_beats +
      (ar_new ? int'(m_axi_arlen) + 1 : 0))
  else begin
    fails++;
    $error("ks_dma_rd: %0d beats counted in flight, %0d open on the port", inflight_reg, rd_beats);
  end

  a_tag_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(tag_level) <= BURSTS && int'(tag_level) == rd_bursts + int'(ar_new))
  else begin
    fails++;
    $error("ks_dma_rd: %0d tags for %0d bursts open", tag_level, rd_bursts);
  end

  a_tag_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_load && tag_full))
  else begin
    fails++;
    $error("ks_dma_rd: burst issued with the tag fifo full");
  end

  a_tag_under :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> !tag_empty)
  else begin
    fails++;
    $error("ks_dma_rd: R beat with no burst outstanding");
  end

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_bursts > 0 |-> m_axi_rready)
  else begin
    fails++;
    $error("ks_dma_rd: RREADY low with a burst outstanding");
  end

  // round robin: a client offering a burst is passed over by fewer grants than there are clients
  int passed[CLIENTS];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) passed[c] <= 0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (!offered[c] || (ar_load && int'(pick_index) == c)) begin
          passed[c] <= 0;
        end else if (ar_load) begin
          passed[c] <= passed[c] + 1;
        end
      end
    end
  end

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(passed[0] >= CLIENTS || passed[1] >= CLIENTS || passed[2] >= CLIENTS || passed[3] >= CLIENTS || passed[4] >= CLIENTS || passed[5] >= CLIENTS))
  else begin
    fails++;
    $error("ks_dma_rd: a client offering a burst passed over by %0d grants", CLIENTS);
  end

  // stop: no burst, no command taken, nothing delivered
  a_stop_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !ar_load ##1 !ar_new)
  else begin
    fails++;
    $error("ks_dma_rd: burst issued during stop");
  end

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !(|cmd_ready) && !(|rdata_valid))
  else begin
    fails++;
    $error("ks_dma_rd: client port active during stop");
  end

  // one error report a job
  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) err_pulses + int'(rd_err_valid) <= 1)
  else begin
    fails++;
    $error("ks_dma_rd: second error report in one job");
  end

  // idle means nothing outstanding or held
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_idle |-> !m_axi_arvalid && rd_bursts == 0 && tag_empty && !(|rdata_valid))
  else begin
    fails++;
    $error("ks_dma_rd: idle with %0d bursts outstanding", rd_bursts);
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready && !(|cmd_ready) &&
      !(|rdata_valid))
  else begin
    fails++;
    $error("ks_dma_rd: active in reset");
  end

endmodule

bind frs_ks_dma_rd frs_ks_dma_rd_chk #(
    .BUF_SETUP (BUF_SETUP),
    .BUF_XFORM (BUF_XFORM),
    .BUF_KEY0  (BUF_KEY0),
    .BUF_KEY1  (BUF_KEY1),
    .BUF_DIRECT(BUF_DIRECT),
    .BUF_BCONV (BUF_BCONV)
) u_ks_dma_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .cmd_valid    (cmd_valid_all),
    .cmd_ready    (cmd_ready_all),
    .cmd          (cmd_all),
    .rdata_valid  (rdata_valid_all),
    .rdata_ready  (rdata_ready_all),
    .b_count_xform(b_count_xform),
    .b_count_bconv(b_count_bconv),
    .b_count_mac  (b_count_mac),
    .rd_err_valid (rd_err_valid),
    .job_start    (job_start),
    .stop         (stop),
    .rd_idle      (rd_idle),
    .ar_load      (ar_load),
    .offered      (eligible),
    .pick_index   (pick_index),
    .sel_len      (sel_len),
    .sel_addr     (sel_addr),
    .tag_full     (tag_full),
    .tag_empty    (tag_empty),
    .tag_level    (tag_level),
    .inflight_reg (inflight_reg)
);
