`include "frs_ks_defs.vh"

module frs_ks_xform_ctrl_chk #(
    parameter LOG_N_MAX     = 16,
    parameter NUM_BF        = 8,
    parameter READ_TO_WRITE = 20
) (
    input                      clk,
    input                      rst_n,
    input                      stop,
    input                      start,
    input                      ready,
    input [`FRS_KS_LOGN_W-1:0] start_log_n,
    input                      run_reg,
    input                      xf_rd_en,
    input                      xf_wr_en,
    input                      mul_en,
    input                      done
);

  localparam LOGN_MAX_INT = LOG_N_MAX;

  // every word a stage reads was written by the stage before at least N / (4 NUM_BF) groups
  // earlier, which must exceed the cycles from a group's read request to its write request
  localparam int MIN_DISTANCE = (1 << `FRS_KS_LOGN_MIN) / (4 * NUM_BF);

  initial begin
    if (MIN_DISTANCE <= READ_TO_WRITE) begin
      $error("xform_ctrl: NUM_BF %0d is too large for back-to-back stages", NUM_BF);
    end
  end

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready)
  else $error("xform_ctrl: start while not ready");

  a_log_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    (start && ready) |-> (start_log_n >= `FRS_KS_LOGN_MIN && int'(start_log_n) <= LOGN_MAX_INT))
  else $error("xform_ctrl: log N %0d out of range", start_log_n);

  // every issued group reads, multiplies and writes exactly once
  int reads;
  int muls;
  int writes;
  int issued;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      reads  <= 0;
      muls   <= 0;
      writes <= 0;
      issued <= 0;
    end else begin
      issued <= issued + int'(run_reg);
      reads  <= reads + int'(xf_rd_en);
      muls   <= muls + int'(mul_en);
      writes <= writes + int'(xf_wr_en);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (writes <= muls) && (muls <= reads) && (reads <= issued))
  else $error("xform_ctrl: group line out of step");

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (done && !run_reg) |-> (writes == issued))
  else $error("xform_ctrl: done with groups still in flight");

endmodule

bind frs_ks_xform_ctrl frs_ks_xform_ctrl_chk #(
    .LOG_N_MAX    (LOG_N_MAX),
    .NUM_BF       (NUM_BF),
    .READ_TO_WRITE(TAP_WRITE - TAP_READ)
) u_xform_ctrl_chk (.*);
