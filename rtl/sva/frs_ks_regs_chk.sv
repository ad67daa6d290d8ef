`include "frs_ks_defs.vh"

module frs_ks_regs_chk (
    input                       clk,
    input                       rst_n,
    input                       s_axil_awvalid,
    input                       s_axil_awready,
    input [`FRS_KS_AXIL_AW-1:0] s_axil_awaddr,
    input                       s_axil_wvalid,
    input                       s_axil_wready,
    input [`FRS_KS_AXIL_DW-1:0] s_axil_wdata,
    input                       s_axil_bvalid,
    input                       s_axil_bready,
    input [                1:0] s_axil_bresp,
    input                       s_axil_arvalid,
    input                       s_axil_arready,
    input [`FRS_KS_AXIL_AW-1:0] s_axil_araddr,
    input                       s_axil_rvalid,
    input                       s_axil_rready,
    input [`FRS_KS_AXIL_DW-1:0] s_axil_rdata,
    input [                1:0] s_axil_rresp,
    input                       jq_push,
    input                       jq_full,
    input                       cq_pop,
    input                       cq_empty,
    input                       abort_valid,
    input                       irq_enable,
    input                       irq
);

  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  wire [`FRS_KS_AXIL_AW-1:0] aw_word = {s_axil_awaddr[`FRS_KS_AXIL_AW-1:2], 2'b00};
  wire refused = ((aw_word == `FRS_KS_REG_SUBMIT) && jq_full)
      || ((aw_word == `FRS_KS_REG_CPL_POP) && cq_empty);

  // transactions in flight and the response owed
  logic [1:0] writes_open;
  logic [1:0] reads_open;
  logic [1:0] bresp_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
      bresp_owed  <= RESP_OKAY;
    end else begin
      writes_open <= writes_open + 2'(aw_fire) - 2'(b_fire);
      reads_open  <= reads_open + 2'(ar_fire) - 2'(r_fire);
      if (aw_fire) begin
        bresp_owed <= refused ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  // master requests held until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("%m: AW dropped or changed before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("%m: W dropped or changed before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("%m: AR dropped or changed before arready");

  // slave outputs held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("%m: B dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("%m: R dropped or changed before rready");

  a_rresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY)
  else $error("%m: read response not OKAY");

  a_bresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == bresp_owed)
  else $error("%m: write response %0d, expected %0d", s_axil_bresp, bresp_owed);

  // one transaction at a time, writes first
  a_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awready || s_axil_wready |-> s_axil_awready && s_axil_wready && s_axil_awvalid
      && s_axil_wvalid)
  else $error("%m: AW and W not taken together");

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire || ar_fire |-> !(aw_fire && ar_fire) && (writes_open == 2'd0) && (reads_open == 2'd0))
  else $error("%m: transaction taken while another is open");

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |-> !(s_axil_awvalid && s_axil_wvalid))
  else $error("%m: read taken ahead of a complete write");

  a_idle_takes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (writes_open == 2'd0) && (reads_open == 2'd0) && !s_axil_bvalid && !s_axil_rvalid &&
      (s_axil_arvalid || (s_axil_awvalid && s_axil_wvalid)) |-> aw_fire || ar_fire)
  else $error("%m: idle port did not take a transaction");

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open == 2'd1)
  else $error("%m: write response without a write");

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 2'd1)
  else $error("%m: read data without a read");

  a_b_next :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |=> s_axil_bvalid)
  else $error("%m: write response late");

  // reset and the cycle it rises
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
      && !s_axil_rvalid && !irq)
  else $error("%m: port active in reset");

  a_reset_rise :
  assert property (@(posedge clk) rst_n && ($past(
      rst_n
  ) === 1'b0) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !irq)
  else $error("%m: port ready in the cycle reset rises");

  // side effects only in the cycle of a write, and only when allowed
  a_side_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
    jq_push || cq_pop || abort_valid |-> aw_fire && w_fire)
  else $error("%m: side effect outside a write");

  a_side_effect_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    (jq_push |-> aw_word == `FRS_KS_REG_SUBMIT) and (cq_pop |-> aw_word == `FRS_KS_REG_CPL_POP)
      and (abort_valid |-> aw_word == `FRS_KS_REG_ABORT))
  else $error("%m: side effect from a write to another offset");

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) jq_push |-> !jq_full)
  else $error("%m: job pushed to a full queue");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cq_pop |-> !cq_empty)
  else $error("%m: completion popped when empty");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      !cq_empty && irq_enable
  ))
  else $error("%m: irq differs from the registered status and enable");

endmodule

bind frs_ks_regs frs_ks_regs_chk u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .jq_push       (jq_push),
    .jq_full       (jq_full),
    .cq_pop        (cq_pop),
    .cq_empty      (cq_empty),
    .abort_valid   (abort_valid),
    .irq_enable    (irq_enable_reg),
    .irq           (irq)
);
