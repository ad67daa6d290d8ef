`timescale 1ns / 1ps

module tb_ks_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  1:0] bresp
);

  typedef struct {
    logic [39:0] addr;
    int          len;
    longint      due;
  } burst_t;

  typedef struct {
    logic [39:0] addr;
    int          len;
    logic [1:0]  resp;
    longint      due;
  } bresp_t;

  // latency ranges in cycles and percent of cycles each ready or valid is low
  int rd_lat_min = 20;
  int rd_lat_max = 300;
  int b_lat_min = 10;
  int b_lat_max = 400;
  int ar_low = 25;
  int r_low = 25;
  int aw_low = 25;
  int w_low = 25;
  int b_low = 25;

  // percent of write bursts answered with SLVERR or DECERR
  int b_err_percent = 0;

  // written words become visible when their B response is sent
  bit write_at_b = 1'b1;

  // contents, pending writes and injected responses
  logic [63:0] mem[logic [36:0]];
  logic [63:0] pend[logic [36:0]];
  logic [1:0] r_err[logic [34:0]];
  logic [1:0] b_err[logic [39:0]];

  // statistics
  int errors = 0;
  int ar_count = 0;
  int r_beats = 0;
  int aw_count = 0;
  int w_beats = 0;
  int b_count = 0;
  int rd_open = 0;
  int wr_open = 0;
  int rd_open_max = 0;
  int wr_open_max = 0;
  longint cycle = 0;

  burst_t ar_q[$];
  burst_t aw_q[$];
  logic [255:0] w_q[$];
  bresp_t b_q[$];
  longint r_last_due = 0;
  longint b_last_due = 0;
  int r_index = 0;
  int w_index = 0;

  initial begin
    int value;
    if ($value$plusargs("rd_lat_min=%d", value)) rd_lat_min = value;
    if ($value$plusargs("rd_lat_max=%d", value)) rd_lat_max = value;
    if ($value$plusargs("b_lat_min=%d", value)) b_lat_min = value;
    if ($value$plusargs("b_lat_max=%d", value)) b_lat_max = value;
    if ($value$plusargs("ready_low=%d", value)) begin
      ar_low = value;
      r_low  = value;
      aw_low = value;
      w_low  = value;
      b_low  = value;
    end
  end

  function automatic logic [63:0] hash_word(input logic [36:0] index);
    logic [63:0] z;
    z = {27'd0, index} * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    z = (z ^ (z >> 29)) * 64'hBF58_476D_1CE4_E5B9;
    return z ^ (z >> 32);
  endfunction

  function automatic logic [63:0] peek(input logic [39:0] addr);
    if (mem.exists(addr[39:3])) return mem[addr[39:3]];
    return hash_word(addr[39:3]);
  endfunction

  function automatic void poke(input logic [39:0] addr, input logic [63:0] value);
    mem[addr[39:3]] = value;
  endfunction

  function automatic void inject_r(input logic [39:0] beat_addr, input logic [1:0] resp);
    r_err[beat_addr[39:5]] = resp;
  endfunction

  function automatic void inject_b(input logic [39:0] burst_addr, input logic [1:0] resp);
    b_err[burst_addr] = resp;
  endfunction

  function automatic void clear_errors();
    r_err.delete();
    b_err.delete();
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint later(input longint last_due, input int lo, input int hi);
    longint due;
    due = cycle + longint'($urandom_range(hi, lo));
    return (due > last_due) ? due : last_due;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("ks_axi_mem: %s", text);
  endfunction

  function automatic void check_burst(input string chan, input logic [39:0] addr,
                                      input logic [7:0] len);
    if (len > 8'd15) fail($sformatf("%s of %0d beats", chan, len + 1));
    if (addr[4:0] != 5'd0) fail($sformatf("%s at %h off a beat", chan, addr));
    if (int'(addr[11:5]) + int'(len) >= 128) begin
      fail($sformatf("%s at %h of %0d beats crosses 4 KiB", chan, addr, len + 1));
    end
  endfunction

  always @(posedge clk) begin
    logic [39:0] beat_addr;
    cycle++;
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      pend.delete();
      r_index = 0;
      w_index = 0;
      rd_open = 0;
      wr_open = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= 2'd0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'd0;
    end else begin
      // read requests, each with its own latency, answered in order
      if (arvalid && arready) begin
        check_burst("AR", araddr, arlen);
        r_last_due = later(r_last_due, rd_lat_min, rd_lat_max);
        ar_q.push_back('{addr: araddr, len: int'(arlen), due: r_last_due});
        ar_count++;
        rd_open++;
        if (rd_open > rd_open_max) rd_open_max = rd_open;
      end
      if (rvalid && rready) begin
        r_beats++;
        if (r_index == ar_q[0].len) begin
          void'(ar_q.pop_front());
          r_index = 0;
          rd_open--;
        end else begin
          r_index++;
        end
      end
      if (!(rvalid && !rready)) begin
        if (ar_q.size() > 0 && ar_q[0].due <= cycle && !chance(r_low)) begin
          beat_addr = ar_q[0].addr + 40'(r_index) * 40'd32;
          for (int k = 0; k < 4; k++) rdata[64*k+:64] <= peek(beat_addr + 40'(8 * k));
          rresp  <= r_err.exists(beat_addr[39:5]) ? r_err[beat_addr[39:5]] : 2'd0;
          rlast  <= (r_index == ar_q[0].len);
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write requests and beats, matched in order
      if (awvalid && awready) begin
        check_burst("AW", awaddr, awlen);
        aw_q.push_back('{addr: awaddr, len: int'(awlen), due: 0});
        aw_count++;
        wr_open++;
        if (wr_open > wr_open_max) wr_open_max = wr_open;
      end
      if (wvalid && wready) begin
        w_q.push_back(wdata);
        w_beats++;
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        logic [255:0] beat;
        logic [  1:0] resp;
        beat = w_q.pop_front();
        beat_addr = aw_q[0].addr + 40'(w_index) * 40'd32;
        for (int k = 0; k < 4; k++) begin
          logic [39:0] word_addr;
          word_addr = beat_addr + 40'(8 * k);
          if (write_at_b) pend[word_addr[39:3]] = beat[64*k+:64];
          else mem[word_addr[39:3]] = beat[64*k+:64];
        end
        if (w_index == aw_q[0].len) begin
          b_last_due = later(b_last_due, b_lat_min, b_lat_max);
          resp = chance(b_err_percent) ? ($urandom_range(1) ? 2'd2 : 2'd3) : 2'd0;
          if (b_err.exists(aw_q[0].addr)) resp = b_err[aw_q[0].addr];
          b_q.push_back('{addr: aw_q[0].addr, len: aw_q[0].len, resp: resp, due: b_last_due});
          void'(aw_q.pop_front());
          w_index = 0;
        end else begin
          w_index++;
        end
      end

      // write responses, in order; the data lands as its response is sent
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        b_count++;
        wr_open--;
      end
      if (!(bvalid && !bready)) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !chance(b_low)) begin
          for (int w = 0; w < 4 * (b_q[0].len + 1); w++) begin
            logic [39:0] word_addr;
            word_addr = b_q[0].addr + 40'(8 * w);
            if (pend.exists(word_addr[39:3])) begin
              mem[word_addr[39:3]] = pend[word_addr[39:3]];
              pend.delete(word_addr[39:3]);
            end
          end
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
