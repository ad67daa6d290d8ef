`include "frs_defs.vh"

module frs_seq_chk #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24
) (
    input                   clk,
    input                   rst_n,
    input                   jq_empty,
    input                   jq_pop,
    input                   cq_push,
    input [ `FRS_CPL_W-1:0] cq_push_entry,
    input                   cq_full,
    input                   rel_valid,
    input [`FRS_SLOT_W-1:0] rel_slot,
    input                   run_busy,
    input                   rd_cmd_valid,
    input                   rd_cmd_ready,
    input [`FRS_AXI_AW-1:0] rd_cmd_addr,
    input [           16:0] rd_cmd_words,
    input [           35:0] rd_cmd_q,
    input                   rd_cmd_dest,
    input                   rd_cmd_half,
    input [ `FRS_LVL_W-1:0] rd_cmd_row,
    input [           16:0] rd_load_limit,
    input                   rd_idle,
    input                   wr_cmd_valid,
    input                   wr_cmd_ready,
    input [`FRS_AXI_AW-1:0] wr_cmd_addr,
    input [           17:0] wr_cmd_beats,
    input                   wr_cmd_src,
    input                   wr_idle,
    input                   dma_stop,
    input                   eng_flush,
    input                   sb_start,
    input                   sb_busy,
    input                   xf_start,
    input                   xf_half,
    input                   xf_busy,
    input                   ul_start,
    input                   ul_half,
    input                   ul_busy,
    input [    LOG_N_MAX:0] ul_count,
    input [`FRS_LOGN_W-1:0] log_n,
    input                   rc_start,
    input [ `FRS_LVL_W-1:0] rc_lvl
);

  localparam [16:0] N_MAX = 17'd1 << LOG_N_MAX;
  localparam [LOG_N_MAX:0] UL_ONE = 1;

  // failures are also counted, so a testbench can fold them into its verdict
  integer failures = 0;

  function automatic void fail(input string name);
    failures = failures + 1;
    $error("frs_seq_chk: %s failed", name);
  endfunction

  // queues and release
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jq_pop |-> !jq_empty && !run_busy)
  else fail("a_pop_idle");
  a_pop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) jq_pop |=> run_busy)
  else fail("a_pop_busy");
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> !cq_full && run_busy && !dma_stop)
  else fail("a_push_room");
  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |=> !cq_push && !run_busy)
  else fail("a_push_pulse");
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid == cq_push)
  else fail("a_release");
  a_release_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> rel_slot == cq_push_entry[`FRS_C_SLOT_LSB+:`FRS_SLOT_W])
  else fail("a_release_slot");
  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_push |-> cq_push_entry[`FRS_C_STATUS_LSB+:`FRS_STATUS_W] <= `FRS_ST_ABORTED)
  else fail("a_status_code");

  // command handshakes
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && !rd_cmd_ready |=> dma_stop || (rd_cmd_valid && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_words
  ) && $stable(
      rd_cmd_q
  ) && $stable(
      rd_cmd_dest
  ) && $stable(
      rd_cmd_half
  ) && $stable(
      rd_cmd_row
  )))
  else fail("a_rd_hold");
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && !wr_cmd_ready |=> dma_stop || (wr_cmd_valid && $stable(
      wr_cmd_addr
  ) && $stable(
      wr_cmd_beats
  ) && $stable(
      wr_cmd_src
  )))
  else fail("a_wr_hold");
  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> (rd_cmd_addr[4:0] == 5'd0) && (rd_cmd_words[5:0] == 6'd0) &&
      (rd_cmd_words != 17'd0) && (rd_cmd_words <= N_MAX))
  else fail("a_rd_shape");
  a_rd_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && (rd_cmd_dest == `FRS_DEST_TILE) |-> rd_cmd_words == `FRS_TILE)
  else fail("a_rd_tile");
  a_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> (wr_cmd_addr[4:0] == 5'd0) && (wr_cmd_beats != 18'd0))
  else fail("a_wr_shape");
  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_load_limit <= N_MAX)
  else fail("a_limit");

  // stop and drain
  a_flush_with_stop :
  assert property (@(posedge clk) disable iff (!rst_n) eng_flush == dma_stop)
  else fail("a_flush_with_stop");
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_stop |-> !rd_cmd_valid && !wr_cmd_valid && !sb_start && !xf_start && !ul_start && !rc_start)
  else fail("a_stop_quiet");
  a_stop_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      dma_stop
  ) |-> $past(
      rd_idle && wr_idle
  ))
  else fail("a_stop_drained");
  a_stop_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) dma_stop |-> run_busy)
  else fail("a_stop_in_job");
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run_busy |-> !rd_cmd_valid && !wr_cmd_valid && !sb_start && !xf_start && !ul_start && !rc_start)
  else fail("a_idle_quiet");

  // engine starts
  a_sb_start :
  assert property (@(posedge clk) disable iff (!rst_n) sb_start |-> !sb_busy)
  else fail("a_sb_start");
  a_xf_start :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |-> !xf_busy)
  else fail("a_xf_start");
  a_ul_start :
  assert property (@(posedge clk) disable iff (!rst_n) ul_start |-> !ul_busy)
  else fail("a_ul_start");
  a_sb_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb_start |=> !sb_start)
  else fail("a_sb_pulse");
  a_xf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |=> !xf_start)
  else fail("a_xf_pulse");
  a_ul_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ul_start |=> !ul_start)
  else fail("a_ul_pulse");
  a_rc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rc_start |=> !rc_start)
  else fail("a_rc_pulse");
  // The unload stays busy until its last beat is taken by the write engine,
  // so a transform may start in its half once every word has been read out.
  a_xf_not_unloading :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_start && ul_busy && (xf_half == ul_half) |-> ul_count == (UL_ONE << log_n))
  else fail("a_xf_not_unloading");
  a_rc_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_start |-> (rc_lvl != {`FRS_LVL_W{1'b0}}) && (rc_lvl <= L_MAX))
  else fail("a_rc_level");

  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(dma_stop));
  c_cq_hold :
  cover property (@(posedge clk) disable iff (!rst_n) run_busy && cq_full && !jq_empty);

endmodule

bind frs_seq frs_seq_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .L_MAX    (L_MAX)
) u_frs_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jq_empty     (jq_empty),
    .jq_pop       (jq_pop),
    .cq_push      (cq_push),
    .cq_push_entry(cq_push_entry),
    .cq_full      (cq_full),
    .rel_valid    (rel_valid),
    .rel_slot     (rel_slot),
    .run_busy     (run_busy),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_ready (rd_cmd_ready),
    .rd_cmd_addr  (rd_cmd_addr),
    .rd_cmd_words (rd_cmd_words),
    .rd_cmd_q     (rd_cmd_q),
    .rd_cmd_dest  (rd_cmd_dest),
    .rd_cmd_half  (rd_cmd_half),
    .rd_cmd_row   (rd_cmd_row),
    .rd_load_limit(rd_load_limit),
    .rd_idle      (rd_idle),
    .wr_cmd_valid (wr_cmd_valid),
    .wr_cmd_ready (wr_cmd_ready),
    .wr_cmd_addr  (wr_cmd_addr),
    .wr_cmd_beats (wr_cmd_beats),
    .wr_cmd_src   (wr_cmd_src),
    .wr_idle      (wr_idle),
    .dma_stop     (dma_stop),
    .eng_flush    (eng_flush),
    .sb_start     (sb_start),
    .sb_busy      (sb_busy),
    .xf_start     (xf_start),
    .xf_half      (xf_half),
    .xf_busy      (xf_busy),
    .ul_start     (ul_start),
    .ul_half      (ul_half),
    .ul_busy      (ul_busy),
    .ul_count     (ul_count),
    .log_n        (log_n),
    .rc_start     (rc_start),
    .rc_lvl       (rc_lvl)
);
