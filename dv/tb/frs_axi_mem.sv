interface frs_axi_mem (
  input  logic         clk,
  input  logic         rst_n,

  input  logic         arvalid,
  output logic         arready,
  input  logic [39:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  input  logic [3:0]   arid,
  input  logic [3:0]   arcache,
  input  logic [2:0]   arprot,

  output logic         rvalid,
  input  logic         rready,
  output logic [255:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast,
  output logic [3:0]   rid,

  input  logic         awvalid,
  output logic         awready,
  input  logic [39:0]  awaddr,
  input  logic [7:0]   awlen,
  input  logic [2:0]   awsize,
  input  logic [1:0]   awburst,
  input  logic [3:0]   awid,
  input  logic [3:0]   awcache,
  input  logic [2:0]   awprot,

  input  logic         wvalid,
  output logic         wready,
  input  logic [255:0] wdata,
  input  logic [31:0]  wstrb,
  input  logic         wlast,

  output logic         bvalid,
  input  logic         bready,
  output logic [1:0]   bresp,
  output logic [3:0]   bid
);
  import frs_tb_pkg::*;

  // Bursts in flight that the master may have, and whether RREADY and BREADY
  // must stay high out of reset. A block without these limits raises the
  // limits and clears ready_always, and RREADY is then checked only while a
  // read burst is outstanding.
  int unsigned rd_limit = 16;
  int unsigned wr_limit = 8;
  bit ready_always = 1;

  // timing and backpressure, set by the test
  int unsigned rd_latency = 200;
  int unsigned b_latency = 100;
  int unsigned ar_low_pct = 25;
  int unsigned aw_low_pct = 25;
  int unsigned w_low_pct = 25;
  int unsigned r_gap_pct = 25;
  int unsigned b_gap_pct = 25;

  // error injection: the Nth R beat or B response after arming (1 is the next
  // one), or the first one whose beats cover the given address
  int unsigned inj_r_beat;
  bit inj_r_addr_en;
  longint unsigned inj_r_addr;
  logic [1:0] inj_r_resp = 2'd2;
  int unsigned inj_b_burst;
  bit inj_b_addr_en;
  longint unsigned inj_b_addr;
  logic [1:0] inj_b_resp = 2'd2;

  // access log
  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned r_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned rd_outstanding;
  int unsigned wr_outstanding;
  int unsigned rd_outstanding_max;
  int unsigned wr_outstanding_max;
  longint unsigned last_access_cycle;
  longint unsigned first_ar_cycle;
  longint unsigned first_ar_tracked_cycle;
  longint unsigned last_b_tracked_cycle;
  longint unsigned last_b_other_cycle;
  longint unsigned track_lo;
  longint unsigned track_hi;
  bit log_bursts;

  // address windows that accesses must stay in, when enabled
  localparam int WINDOWS = 256;

  bit windows_on;
  int rd_windows;
  int wr_windows;
  longint unsigned rd_lo[WINDOWS];
  longint unsigned rd_hi[WINDOWS];
  longint unsigned wr_lo[WINDOWS];
  longint unsigned wr_hi[WINDOWS];

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [63:0] due;
  } burst_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } beat_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [63:0] due;
    logic [1:0]  resp;
  } response_t;

  burst_t rd_queue[$];
  burst_t aw_queue[$];
  beat_t w_queue[$];
  response_t b_queue[$];
  int unsigned rd_beat;
  int unsigned r_presented;
  int unsigned b_presented;
  longint unsigned cycle;
  logic rst_q;
  logic [31:0] rng = 32'h1234_5678;

  function automatic void reseed(int unsigned seed);
    rng = seed == 0 ? 32'h1234_5678 : seed;
  endfunction

  initial
    reseed($urandom);

  // xorshift keeps the ready pattern reproducible across simulators and reseeds
  function automatic int unsigned percent();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng % 100;
  endfunction

  function automatic void set_backpressure(int unsigned pct);
    ar_low_pct = pct;
    aw_low_pct = pct;
    w_low_pct = pct;
    r_gap_pct = pct;
    b_gap_pct = pct;
  endfunction

  function automatic void clear_log();
    ar_count = 0;
    aw_count = 0;
    r_count = 0;
    w_count = 0;
    b_count = 0;
    rd_outstanding_max = 0;
    wr_outstanding_max = 0;
    first_ar_cycle = 0;
    first_ar_tracked_cycle = 0;
    last_b_tracked_cycle = 0;
    last_b_other_cycle = 0;
  endfunction

  // write responses inside this window are timed apart from the others
  function automatic void track(longint unsigned base, longint unsigned bytes);
    track_lo = base;
    track_hi = base + bytes;
  endfunction

  function automatic void clear_windows();
    rd_windows = 0;
    wr_windows = 0;
  endfunction

  // the oldest window is reused once all are taken
  function automatic void allow_read(longint unsigned base, longint unsigned bytes);
    rd_lo[rd_windows % WINDOWS] = base;
    rd_hi[rd_windows % WINDOWS] = base + bytes;
    rd_windows++;
  endfunction

  function automatic void allow_write(longint unsigned base, longint unsigned bytes);
    wr_lo[wr_windows % WINDOWS] = base;
    wr_hi[wr_windows % WINDOWS] = base + bytes;
    wr_windows++;
  endfunction

  function automatic bit inside_windows(longint unsigned lo, longint unsigned hi, bit is_write);
    int count = is_write ? wr_windows : rd_windows;
    if (count > WINDOWS)
      count = WINDOWS;
    for (int i = 0; i < count; i++) begin
      longint unsigned window_lo = is_write ? wr_lo[i] : rd_lo[i];
      longint unsigned window_hi = is_write ? wr_hi[i] : rd_hi[i];
      if (lo >= window_lo && hi <= window_hi)
        return 1;
    end
    return 0;
  endfunction

  function automatic void arm_r_error(int unsigned beat, logic [1:0] resp);
    inj_r_beat = beat;
    inj_r_addr_en = 0;
    inj_r_resp = resp;
    r_presented = 0;
  endfunction

  function automatic void arm_r_error_at(longint unsigned addr, logic [1:0] resp);
    inj_r_beat = 0;
    inj_r_addr_en = 1;
    inj_r_addr = addr;
    inj_r_resp = resp;
  endfunction

  function automatic void arm_b_error(int unsigned burst, logic [1:0] resp);
    inj_b_burst = burst;
    inj_b_addr_en = 0;
    inj_b_resp = resp;
    b_presented = 0;
  endfunction

  function automatic void arm_b_error_at(longint unsigned addr, logic [1:0] resp);
    inj_b_burst = 0;
    inj_b_addr_en = 1;
    inj_b_addr = addr;
    inj_b_resp = resp;
  endfunction

  // checks of one address handshake
  function automatic void check_burst(string channel, logic [39:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] id,
                                      logic [3:0] cache, logic [2:0] prot, bit is_write);
    longint unsigned lo = 64'(addr);
    longint unsigned hi = lo + 32 * (64'(len) + 1);
    if (len > 8'd15)
      tb_fail($sformatf("%s burst at %h has %0d beats, above 16", channel, addr, len + 1));
    if (size != 3'd5)
      tb_fail($sformatf("%s burst at %h has size %0d, not 5", channel, addr, size));
    if (burst != 2'd1)
      tb_fail($sformatf("%s burst at %h is not INCR (%0d)", channel, addr, burst));
    if (addr[4:0] != 5'd0)
      tb_fail($sformatf("%s burst address %h is not a multiple of 32", channel, addr));
    if ((lo >> 12) != ((hi - 1) >> 12))
      tb_fail($sformatf("%s burst at %h of %0d beats crosses a 4 KB boundary", channel, addr,
                        len + 1));
    if (id != 4'd0 || cache != 4'b0011 || prot != 3'd0)
      tb_fail($sformatf("%s burst at %h has id %0d cache %b prot %0d", channel, addr, id, cache,
                        prot));
    if (windows_on && !inside_windows(lo, hi, is_write))
      tb_fail($sformatf("%s burst [%h, %h) is outside the job's regions", channel, lo, hi));
    if (log_bursts)
      $display("%0d: %s %h len %0d", cycle, channel, addr, len + 1);
  endfunction

  // the memory is reset together with the block
  always @(posedge clk) begin : model
    burst_t burst;
    beat_t beat;
    response_t response;
    longint unsigned addr;
    longint unsigned w0, w1, w2, w3;
    logic [1:0] resp;
    bit hit;

    rst_q <= rst_n;
    cycle++;

    if (!rst_n) begin
      rd_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      rd_beat = 0;
      rd_outstanding = 0;
      wr_outstanding = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'd0;
      rid <= 4'd0;
      bresp <= 2'd0;
      bid <= 4'd0;
      rdata <= '0;
    end else begin
      if (!ready_always && rd_outstanding > 0 && rready !== 1'b1)
        tb_fail($sformatf("RREADY %b with %0d read bursts outstanding", rready, rd_outstanding));

      // read data taken
      if (rvalid && rready) begin
        r_count++;
        last_access_cycle = cycle;
        if (rd_beat == int'(rd_queue[0].len)) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
          rd_outstanding--;
        end else begin
          rd_beat++;
        end
      end

      // read address taken
      if (arvalid && arready) begin
        ar_count++;
        last_access_cycle = cycle;
        check_burst("AR", araddr, arlen, arsize, arburst, arid, arcache, arprot, 1'b0);
        if (rd_outstanding >= rd_limit)
          tb_fail($sformatf("AR at %h with %0d read bursts outstanding", araddr, rd_outstanding));
        if (64'(araddr) >= track_lo && 64'(araddr) < track_hi && first_ar_tracked_cycle == 0)
          first_ar_tracked_cycle = cycle;
        burst.addr = araddr;
        burst.len = arlen;
        burst.due = cycle + 64'(rd_latency);
        rd_queue.push_back(burst);
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max)
          rd_outstanding_max = rd_outstanding;
      end

      // first read request
      if (arvalid && first_ar_cycle == 0)
        first_ar_cycle = cycle;

      // write response taken
      if (bvalid && bready) begin
        b_count++;
        response = b_queue.pop_front();
        wr_outstanding--;
        if (64'(response.addr) >= track_lo && 64'(response.addr) < track_hi)
          last_b_tracked_cycle = cycle;
        else
          last_b_other_cycle = cycle;
      end

      // write address and data taken
      if (awvalid && awready) begin
        aw_count++;
        last_access_cycle = cycle;
        check_burst("AW", awaddr, awlen, awsize, awburst, awid, awcache, awprot, 1'b1);
        if (wr_outstanding >= wr_limit)
          tb_fail($sformatf("AW at %h with %0d write bursts outstanding", awaddr, wr_outstanding));
        burst.addr = awaddr;
        burst.len = awlen;
        burst.due = 64'd0;
        aw_queue.push_back(burst);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max)
          wr_outstanding_max = wr_outstanding;
      end
      if (wvalid && wready) begin
        w_count++;
        last_access_cycle = cycle;
        if (wstrb != '1)
          tb_fail($sformatf("W beat with strobes %h", wstrb));
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
        if (log_bursts)
          $display("%0d: W %h last %0d", cycle, wdata[63:0], wlast);
      end

      // a burst is written once its address and all its beats are in
      while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
        burst = aw_queue.pop_front();
        hit = 0;
        for (int k = 0; k <= int'(burst.len); k++) begin
          beat = w_queue.pop_front();
          addr = 64'(burst.addr) + 32 * longint'(k);
          if (beat.last != (k == int'(burst.len)))
            tb_fail($sformatf("WLAST %0d on beat %0d of the burst at %h of %0d beats", beat.last, k,
                              burst.addr, burst.len + 1));
          frs_mem_wr_beat(addr, beat.data[63:0], beat.data[127:64], beat.data[191:128],
                          beat.data[255:192], beat.strb);
          if (inj_b_addr_en && inj_b_addr >= addr && inj_b_addr < addr + 32)
            hit = 1;
        end
        response.addr = burst.addr;
        response.due = cycle + 64'(b_latency);
        response.resp = 2'd0;
        b_presented++;
        if ((inj_b_burst != 0 && b_presented == inj_b_burst) || hit) begin
          response.resp = inj_b_resp;
          inj_b_addr_en = 0;
          $display("%0d: memory answers the write burst at %h with response %0d", cycle,
                   burst.addr, inj_b_resp);
        end
        b_queue.push_back(response);
      end

      // next read beat, held while not taken
      if (!(rvalid && !rready)) begin
        if (rd_queue.size() > 0 && rd_queue[0].due <= cycle && percent() >= r_gap_pct) begin
          addr = 64'(rd_queue[0].addr) + 32 * longint'(rd_beat);
          resp = 2'd0;
          frs_mem_rd_beat(addr, w0, w1, w2, w3);
          r_presented++;
          if ((inj_r_beat != 0 && r_presented == inj_r_beat) ||
              (inj_r_addr_en && inj_r_addr >= addr && inj_r_addr < addr + 32)) begin
            resp = inj_r_resp;
            inj_r_beat = 0;
            inj_r_addr_en = 0;
            $display("%0d: memory answers the read beat at %h with response %0d", cycle, addr,
                     resp);
          end
          rvalid <= 1'b1;
          rdata <= {w3, w2, w1, w0};
          rresp <= resp;
          rlast <= rd_beat == int'(rd_queue[0].len);
          rid <= 4'd0;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      // next write response
      if (!(bvalid && !bready)) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && percent() >= b_gap_pct) begin
          bvalid <= 1'b1;
          bresp <= b_queue[0].resp;
          bid <= 4'd0;
        end else begin
          bvalid <= 1'b0;
        end
      end

      arready <= percent() >= ar_low_pct;
      awready <= percent() >= aw_low_pct;
      wready <= percent() >= w_low_pct;
    end
  end

  // Master outputs in reset and in the cycle it rises. Outputs are unknown
  // until the first clock edge in reset, so checking starts after it.
  bit reset_seen;

  always @(posedge clk) begin
    if (!rst_n)
      reset_seen <= 1'b1;
    if (!reset_seen) begin
    end else if (!rst_n || !rst_q) begin
      if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || rready !== 1'b0 ||
          bready !== 1'b0)
        tb_fail($sformatf("m_axi active in reset: arvalid %b awvalid %b wvalid %b rready %b bready %b",
                          arvalid, awvalid, wvalid, rready, bready));
    end else begin
      if ($isunknown({arvalid, awvalid, wvalid, rready, bready}))
        tb_fail("m_axi handshake signal unknown");
      if (ready_always && (rready !== 1'b1 || bready !== 1'b1))
        tb_fail($sformatf("RREADY %b or BREADY %b low out of reset", rready, bready));
      if (arvalid && $isunknown({araddr, arlen, arsize, arburst, arid, arcache, arprot}))
        tb_fail("AR payload unknown");
      if (awvalid && $isunknown({awaddr, awlen, awsize, awburst, awid, awcache, awprot}))
        tb_fail("AW payload unknown");
      if (wvalid && $isunknown({wdata, wstrb, wlast}))
        tb_fail("W payload unknown");
    end
  end

  // a valid is held until taken, with its payload unchanged
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable({araddr, arlen, arsize, arburst, arid, arcache, arprot}))
    else tb_fail("AR dropped or changed before AREADY");
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awaddr, awlen, awsize, awburst, awid, awcache, awprot}))
    else tb_fail("AW dropped or changed before AWREADY");
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else tb_fail("W dropped or changed before WREADY");

endinterface
