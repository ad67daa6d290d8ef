`include "frs_ks_defs.vh"

module frs_ks_top_chk (
    input                           clk,
    input                           rst_n,
    input                           s_axil_awready,
    input                           s_axil_wready,
    input                           s_axil_arready,
    input                           s_axil_bvalid,
    input                           s_axil_rvalid,
    input                           m_axi_arvalid,
    input                           m_axi_arready,
    input [     `FRS_KS_AXI_AW-1:0] m_axi_araddr,
    input [                    7:0] m_axi_arlen,
    input                           m_axi_rvalid,
    input                           m_axi_rready,
    input                           m_axi_rlast,
    input                           m_axi_awvalid,
    input                           m_axi_awready,
    input [     `FRS_KS_AXI_AW-1:0] m_axi_awaddr,
    input [                    7:0] m_axi_awlen,
    input                           m_axi_wvalid,
    input                           m_axi_bvalid,
    input                           m_axi_bready,
    input                           irq,
    input                           jq_push,
    input                           job_pop,
    input [       `FRS_KS_JD_W-1:0] job_desc,
    input [`FRS_KS_QUEUE_CNT_W-1:0] jq_level,
    input                           cpl_valid,
    input                           cpl_ready,
    input                           running,
    input                           stop,
    input                           job_start,
    input                           setup_done,
    input                           setup_fail,
    input [     `FRS_KS_LOGN_W-1:0] job_log_n,
    input [     `FRS_KS_LCNT_W-1:0] job_l,
    input [     `FRS_KS_KCNT_W-1:0] job_k,
    input [     `FRS_KS_LCNT_W-1:0] job_dnum
);

  localparam CNT_W = `FRS_KS_QUEUE_CNT_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam BLOCK_LSB = 9;

  wire cpl_fire = cpl_valid && cpl_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire r_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // jobs accepted and not completed, the running one, and its setup outcome
  logic [CNT_W:0] jobs_owed;
  logic job_open;
  logic setup_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_owed    <= '0;
      job_open     <= 1'b0;
      setup_passed <= 1'b0;
    end else begin
      jobs_owed <= jobs_owed + (CNT_W + 1)'(jq_push) - (CNT_W + 1)'(cpl_fire);
      if (job_pop) begin
        job_open <= 1'b1;
      end else if (cpl_fire) begin
        job_open <= 1'b0;
      end
      if (setup_done && !setup_fail && !stop) begin
        setup_passed <= 1'b1;
      end else if (cpl_fire) begin
        setup_passed <= 1'b0;
      end
    end
  end

  // every accepted job completes once
  a_jobs_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobs_owed == {1'b0, jq_level} + (CNT_W + 1)'(job_open))
  else
    $error(
        "%m: %0d jobs owed a completion, %0d queued and %0d running", jobs_owed, jq_level, job_open
    );

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> job_open && !job_pop)
  else $error("%m: completion without a running job");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) running == (job_open || job_pop))
  else $error("%m: running flag differs from the job");

  // memory traffic only inside a job, writes only after its parameter checks passed
  a_read_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> job_open)
  else $error("%m: read request outside a job");

  a_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid || m_axi_wvalid |-> job_open && setup_passed)
  else $error("%m: write outside a job or before its parameter checks passed");

  // no transfer in reset or in the cycle it rises
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n || ($past(
      rst_n
  ) === 1'b0) |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq)
  else $error("%m: port active in reset or in the cycle it rises");

  // no burst is first presented after the cycle in which stop rose
  logic ar_held;
  logic aw_held;
  int   reads_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held    <= 1'b0;
      aw_held    <= 1'b0;
      reads_open <= 0;
    end else begin
      ar_held    <= m_axi_arvalid && !m_axi_arready;
      aw_held    <= m_axi_awvalid && !m_axi_awready;
      reads_open <= reads_open + int'(ar_fire) - int'(r_last);
    end
  end

  a_no_read_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !ar_held |-> !$past(stop))
  else $error("%m: read burst presented during stop");

  a_no_write_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !aw_held |-> !$past(stop))
  else $error("%m: write burst presented during stop");

  // R beats are never held back, so no client can block another
  a_rready_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open > 0 |-> m_axi_rready)
  else $error("%m: rready low with %0d read bursts outstanding", reads_open);

  // Scratch blocks of 512 bytes whose write has its B response. A read of scratch must find
  // every block it touches answered, because every scratch word a job reads was written by
  // the same job.
  logic [AW-1:0] scr_base;
  logic [AW:0] scr_end;
  bit answered[longint unsigned];
  logic [AW-1:0] aw_addr_q[$];
  logic [7:0] aw_len_q[$];
  logic early_read;
  logic [AW-1:0] early_addr;

  function automatic longint unsigned block_of(input logic [AW:0] addr);
    return longint'(addr >> BLOCK_LSB);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered.delete();
      aw_addr_q.delete();
      aw_len_q.delete();
      scr_base   <= '0;
      scr_end    <= '0;
      early_read <= 1'b0;
      early_addr <= '0;
    end else begin
      early_read <= 1'b0;
      if (job_pop) begin
        scr_base <= job_desc[`FRS_KS_JD_SCR];
      end
      if (job_start) begin
        answered.delete();
        scr_end <= {1'b0, scr_base} + ((AW + 1)'(int'(job_dnum) * (int'(job_l) + int'(job_k))
            + 2 * int'(job_k) + 2 * int'(job_l)) << (job_log_n + 3));
      end
      if (aw_fire) begin
        aw_addr_q.push_back(m_axi_awaddr);
        aw_len_q.push_back(m_axi_awlen);
      end
      if (b_fire && aw_addr_q.size() > 0) begin
        answered[block_of({1'b0, aw_addr_q[0]})] = 1'b1;
        answered[block_of({1'b0, aw_addr_q[0]}+(AW+1)'((int'(aw_len_q[0])+1)*32-1))] = 1'b1;
        void'(aw_addr_q.pop_front());
        void'(aw_len_q.pop_front());
      end
      if (ar_fire && ({1'b0, m_axi_araddr} >= {1'b0, scr_base}) && ({1'b0, m_axi_araddr} < scr_end))
          begin
        if (!answered.exists(
                block_of({1'b0, m_axi_araddr})
            ) || !answered.exists(
                block_of({1'b0, m_axi_araddr} + (AW + 1)'((int'(m_axi_arlen) + 1) * 32 - 1))
            )) begin
          early_read <= 1'b1;
          early_addr <= m_axi_araddr;
        end
      end
    end
  end

  a_scratch_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) !early_read)
  else $error("%m: scratch read at %h before the write of its data was answered", early_addr);

  c_scratch_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_fire && ({1'b0, m_axi_araddr} >= {1'b0, scr_base}) && ({1'b0, m_axi_araddr} < scr_end));

  c_stop_read :
  cover property (@(posedge clk) disable iff (!rst_n) stop && reads_open > 0);

endmodule

bind frs_ks_top frs_ks_top_chk u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq),
    .jq_push       (jq_push),
    .job_pop       (job_pop),
    .job_desc      (job_desc),
    .jq_level      (jq_level),
    .cpl_valid     (cpl_valid),
    .cpl_ready     (cpl_ready),
    .running       (running),
    .stop          (stop),
    .job_start     (job_start),
    .setup_done    (setup_done),
    .setup_fail    (setup_fail),
    .job_log_n     (job_log_n),
    .job_l         (job_l),
    .job_k         (job_k),
    .job_dnum      (job_dnum)
);

bind frs_ks_top frs_ks_axi_chk u_axi_chk (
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
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rid    (m_axi_rid),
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
    .m_axi_bready (m_axi_bready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bid    (m_axi_bid)
);
