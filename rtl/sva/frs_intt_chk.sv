`include "frs_defs.vh"

module frs_intt_chk #(
    parameter LOG_N_MAX     = 16,
    parameter NUM_BF        = 8,
    parameter READ_TO_WRITE
) (
    input                   clk,
    input                   rst_n,
    input                   flush,
    input [`FRS_LOGN_W-1:0] log_n,
    input                   sb_start,
    input                   sb_sel,
    input                   sb_busy,
    input                   xf_start,
    input                   xf_sel,
    input                   xf_busy,
    input [            3:0] bf_issued,
    input                   ld_valid,
    input                   ld_half,
    input                   ul_start,
    input                   ul_busy,
    input [    LOG_N_MAX:0] ul_count,
    input                   ul_valid,
    input                   ul_ready,
    input [       4*36-1:0] ul_data,
    input                   half_reg,
    input                   sel_reg,
    input                   ul_rd_en,
    input                   ul_rd_half,
    input [     NUM_BF-1:0] lane_valid,
    input                   lane_write
);

  // every word a stage reads was written at least N / (4 NUM_BF) groups earlier, which must
  // reach the distance from a read to its write
  localparam int MIN_DISTANCE = (1 << 10) / (4 * NUM_BF);

  initial begin
    if (MIN_DISTANCE < READ_TO_WRITE) begin
      $error("intt: NUM_BF %0d is too large for back-to-back stages", NUM_BF);
    end
  end

  // starts
  a_xf_start :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |-> !xf_busy)
  else $error("intt: xf_start while busy");

  a_sb_start :
  assert property (@(posedge clk) disable iff (!rst_n) sb_start |-> !sb_busy)
  else $error("intt: sb_start while busy");

  a_ul_start :
  assert property (@(posedge clk) disable iff (!rst_n) ul_start |-> !ul_busy)
  else $error("intt: ul_start while busy");

  a_log_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> (log_n >= 5'd10 && log_n <= LOG_N_MAX))
  else $error("intt: log_n %0d out of range", log_n);

  a_log_n_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (xf_busy || ul_busy) |-> $stable(
      log_n
  ))
  else $error("intt: log_n changed during a transform or unload");

  // seed buffers
  logic build_sel;

  always_ff @(posedge clk) begin
    if (sb_start && !sb_busy) begin
      build_sel <= sb_sel;
    end
  end

  a_seed_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (xf_busy && sb_busy) |-> (build_sel != sel_reg))
  else $error("intt: transform reads the seed buffer being built");

  a_seed_start :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (xf_start && sb_busy) |-> (xf_sel != build_sel))
  else $error("intt: transform started on the seed buffer being built");

  // halves
  a_load_half :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (ld_valid && xf_busy) |-> (ld_half != half_reg))
  else $error("intt: load into the half being transformed");

  a_unload_half :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (ul_rd_en && xf_busy) |-> (ul_rd_half != half_reg))
  else $error("intt: unload reads the half being transformed");

  // unload stream
  a_ul_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (ul_valid && !ul_ready) |=> (flush || (ul_valid && $stable(
      ul_data
  ))))
  else $error("intt: unload beat dropped or changed before its transfer");

  a_ul_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (ul_busy && !ul_start) |=> (ul_count >= $past(
      ul_count
  )))
  else $error("intt: ul_count went down during an unload");

  // issue and lanes
  a_bf_issued :
  assert property (@(posedge clk) disable iff (!rst_n) (bf_issued == 4'd0) || (bf_issued == NUM_BF))
  else $error("intt: bf_issued %0d", bf_issued);

  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || flush) lane_write |-> (&lane_valid))
  else $error("intt: lane results out of step with the group line");

endmodule

bind frs_intt frs_intt_chk #(
    .LOG_N_MAX    (LOG_N_MAX),
    .NUM_BF       (NUM_BF),
    .READ_TO_WRITE(TAP_LANE_OUT - TAP_RD)
) u_intt_chk (
    .*,
    .lane_write(valid_line_reg[TAP_WR])
);
