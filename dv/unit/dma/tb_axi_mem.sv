`timescale 1ns / 1ps

module tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arid,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    output logic         rvalid,
    input  logic         rready,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic [  3:0] rid,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awid,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  1:0] bresp,
    output logic [  3:0] bid
);

  typedef struct {
    logic [39:0] addr;
    int          len;
    longint      due;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } resp_t;

  // stall and latency settings, percent of cycles low on each channel
  int             rd_lat = 200;
  int             b_lat = 30;
  int             ar_low = 25;
  int             r_low = 25;
  int             aw_low = 25;
  int             w_low = 25;
  int             b_low = 25;
  int             rd_limit = 16;
  int             wr_limit = 8;

  // contents and injected responses
  logic   [ 63:0] mem            [logic [36:0]];
  int             wcount         [logic [36:0]];
  logic   [  1:0] r_err          [logic [34:0]];
  logic   [  1:0] b_err          [logic [39:0]];

  // statistics
  int             errors = 0;
  int             ar_count = 0;
  int             r_beats = 0;
  int             aw_count = 0;
  int             w_beats = 0;
  int             w_bursts = 0;
  int             b_count = 0;
  int             rd_out = 0;
  int             wr_out = 0;
  int             rd_out_max = 0;
  int             wr_out_max = 0;

  burst_t         ar_q           [$];
  burst_t         aw_q           [$];
  wbeat_t         w_q            [$];
  resp_t          b_q            [$];
  int             r_beat;
  int             w_index;
  longint         cycle = 0;

  logic           rst_q = 1'b0;
  logic           ar_hold = 1'b0;
  logic           aw_hold = 1'b0;
  logic           w_hold = 1'b0;
  logic   [ 66:0] ar_payload;
  logic   [ 66:0] aw_payload;
  logic   [288:0] w_payload;

  initial begin
    int value;
    if ($value$plusargs("rd_lat=%d", value)) rd_lat = value;
    if ($value$plusargs("b_lat=%d", value)) b_lat = value;
    if ($value$plusargs("ready_low=%d", value)) begin
      ar_low = value;
      r_low  = value;
      aw_low = value;
      w_low  = value;
      b_low  = value;
    end
  end

  function automatic logic [63:0] fill_word(input logic [36:0] index);
    logic [63:0] z;
    z = {27'd0, index} + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // word at a byte address; unwritten words hold a hash of the address
  function automatic logic [63:0] peek(input logic [39:0] addr);
    if (mem.exists(addr[39:3])) return mem[addr[39:3]];
    return fill_word(addr[39:3]);
  endfunction

  function automatic void poke(input logic [39:0] addr, input logic [63:0] value);
    mem[addr[39:3]] = value;
  endfunction

  function automatic int writes_at(input logic [39:0] addr);
    if (wcount.exists(addr[39:3])) return wcount[addr[39:3]];
    return 0;
  endfunction

  function automatic void inject_r(input logic [39:0] beat_addr, input logic [1:0] resp);
    r_err[beat_addr[39:5]] = resp;
  endfunction

  function automatic void inject_b(input logic [39:0] burst_addr, input logic [1:0] resp);
    b_err[burst_addr] = resp;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("axi_mem: %s", text);
  endfunction

  function automatic void check_burst(input string chan, input logic [39:0] addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] id,
                                      input logic [3:0] cache, input logic [2:0] prot);
    logic [12:0] last_byte;
    last_byte = {1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd32 - 13'd1;
    if (len > 8'd15) fail($sformatf("%s length %0d beats", chan, len + 1));
    if (size != 3'd5) fail($sformatf("%s size %0d", chan, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", chan, burst));
    if (id != 4'd0) fail($sformatf("%s id %0d", chan, id));
    if (cache != 4'b0011) fail($sformatf("%s cache %b", chan, cache));
    if (prot != 3'd0) fail($sformatf("%s prot %b", chan, prot));
    if (addr[4:0] != 5'd0) fail($sformatf("%s address %h not beat aligned", chan, addr));
    if (last_byte[12]) fail($sformatf("%s burst %h + %0d beats crosses 4 KB", chan, addr, len + 1));
  endfunction

  always @(posedge clk) begin
    logic [39:0] beat_addr;
    logic [39:0] word_addr;
    cycle++;

    // master side quiet in the cycle after a reset sample
    if (!rst_q && (arvalid === 1'b1 || awvalid === 1'b1 || wvalid === 1'b1 || rready === 1'b1 ||
                   bready === 1'b1)) begin
      if (cycle > 1) fail("master signal high during reset");
    end
    rst_q <= rst_n;

    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_beat  = 0;
      w_index = 0;
      rd_out  = 0;
      wr_out  = 0;
      ar_hold <= 1'b0;
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= 2'd0;
      rid     <= 4'd0;
      bresp   <= 2'd0;
      bid     <= 4'd0;
    end else begin
      // valid held and payload stable until ready
      if (ar_hold && (!arvalid || ar_payload != {araddr, arlen, arsize, arburst, arid, arcache,
                                                 arprot, 3'd0})) begin
        fail("AR dropped or changed before ARREADY");
      end
      if (aw_hold && (!awvalid || aw_payload != {awaddr, awlen, awsize, awburst, awid, awcache,
                                                 awprot, 3'd0})) begin
        fail("AW dropped or changed before AWREADY");
      end
      if (w_hold && (!wvalid || w_payload != {wdata, wstrb, wlast})) begin
        fail("W dropped or changed before WREADY");
      end
      ar_hold    <= arvalid && !arready;
      aw_hold    <= awvalid && !awready;
      w_hold     <= wvalid && !wready;
      ar_payload <= {araddr, arlen, arsize, arburst, arid, arcache, arprot, 3'd0};
      aw_payload <= {awaddr, awlen, awsize, awburst, awid, awcache, awprot, 3'd0};
      w_payload  <= {wdata, wstrb, wlast};

      // read address
      if (arvalid && arready) begin
        check_burst("AR", araddr, arlen, arsize, arburst, arid, arcache, arprot);
        ar_q.push_back('{addr: araddr, len: int'(arlen), due: cycle + rd_lat});
        ar_count++;
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
        if (rd_out > rd_limit) fail($sformatf("%0d read bursts outstanding", rd_out));
      end

      // read data
      if (rvalid && rready) begin
        r_beats++;
        if (r_beat == ar_q[0].len) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          rd_out--;
        end else begin
          r_beat++;
        end
      end
      if (!(rvalid && !rready)) begin
        if (ar_q.size() > 0 && ar_q[0].due <= cycle && !chance(r_low)) begin
          beat_addr = ar_q[0].addr + 40'(r_beat) * 40'd32;
          for (int k = 0; k < 4; k++) begin
            word_addr = beat_addr + 40'(k * 8);
            rdata[64*k+:64] <= peek(word_addr);
          end
          rresp  <= r_err.exists(beat_addr[39:5]) ? r_err[beat_addr[39:5]] : 2'd0;
          rlast  <= (r_beat == ar_q[0].len);
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write address and data
      if (awvalid && awready) begin
        check_burst("AW", awaddr, awlen, awsize, awburst, awid, awcache, awprot);
        aw_q.push_back('{addr: awaddr, len: int'(awlen), due: 0});
        aw_count++;
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
        if (wr_out > wr_limit) fail($sformatf("%0d write bursts outstanding", wr_out));
      end
      if (wvalid && wready) begin
        w_q.push_back('{data: wdata, strb: wstrb, last: wlast});
        w_beats++;
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        wbeat_t beat;
        beat = w_q.pop_front();
        beat_addr = aw_q[0].addr + 40'(w_index) * 40'd32;
        if (beat.strb != 32'hFFFF_FFFF) fail($sformatf("W strobes %h at %h", beat.strb, beat_addr));
        if (beat.last != (w_index == aw_q[0].len)) begin
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst", beat.last, w_index, aw_q[0].len + 1));
        end
        for (int k = 0; k < 4; k++) begin
          word_addr = beat_addr + 40'(k * 8);
          mem[word_addr[39:3]] = beat.data[64*k+:64];
          if (wcount.exists(word_addr[39:3])) wcount[word_addr[39:3]]++;
          else wcount[word_addr[39:3]] = 1;
        end
        if (w_index == aw_q[0].len) begin
          b_q.push_back('{resp: b_err.exists(aw_q[0].addr) ? b_err[aw_q[0].addr] : 2'd0,
                        due: cycle + b_lat});
          void'(aw_q.pop_front());
          w_index = 0;
          w_bursts++;
        end else begin
          w_index++;
        end
      end

      // write response
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        b_count++;
        wr_out--;
      end
      if (!(bvalid && !bready)) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !chance(b_low)) begin
          bresp  <= b_q[0].resp;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end

      arready <= !chance(ar_low);
      awready <= !chance(aw_low);
      wready  <= !chance(w_low);
    end
  end

  // nothing pending on any channel
  function automatic bit quiet();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 &&
        !rvalid && !bvalid;
  endfunction

endmodule
