module frs_recon_chk #(
    parameter L_MAX = 24
) (
    input                clk,
    input                rst_n,
    input                flush,
    input [         4:0] lvl,
    input                is_signed,
    input [L_MAX*36-1:0] job_qbig,
    input [L_MAX*36-1:0] job_half,
    input                dig_rd_en,
    input                dig_rd_half,
    input [         1:0] dig_full,
    input                dig_release,
    input                pk_valid,
    input                pk_ready,
    input [L_MAX*36-1:0] pk_value,
    input                pk_neg,
    input                rc_done,
    input [         4:0] stage_cnt
);

  localparam VAL_W = L_MAX * 36;

  function automatic bit sign_filled(input logic [VAL_W-1:0] value, input logic neg,
                                     input int level);
    for (int m = level; m < L_MAX; m++) begin
      if (value[36*m+:36] != {36{neg}}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // X for a positive result, X - Q + 2^(36 L) for a negative one
  function automatic bit in_range(input logic [VAL_W-1:0] value, input logic neg, input int level,
                                  input logic signed_mode, input logic [VAL_W-1:0] qbig,
                                  input logic [VAL_W-1:0] half);
    logic [VAL_W:0] low;
    logic [VAL_W:0] top;
    logic [VAL_W:0] x;
    top = '0;
    top[36*level] = 1'b1;
    low = {1'b0, value} & (top - 1'b1);
    if (!neg) return signed_mode ? (low < half) : (low < qbig);
    x = low + qbig - top;
    return signed_mode && (x >= half) && (x < qbig);
  endfunction

  a_pk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pk_valid && !pk_ready |=> pk_valid && $stable(
      pk_value
  ) && $stable(
      pk_neg
  ))
  else $error("%m: coefficient changed or dropped while stalled");

  a_pk_sign_fill :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pk_valid |-> sign_filled(
      pk_value, pk_neg, lvl
  ))
  else $error("%m: limbs above L are not the sign");

  a_pk_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pk_valid |-> in_range(
      pk_value, pk_neg, lvl, is_signed, job_qbig, job_half
  ))
  else $error("%m: coefficient outside the output range");

  a_reads_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dig_rd_en |-> dig_full[dig_rd_half])
  else $error("%m: digit read of half %0d that is not full", dig_rd_half);

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dig_release |=> !dig_release)
  else $error("%m: digit release longer than a cycle");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rc_done |=> !rc_done)
  else $error("%m: rc_done longer than a cycle");

  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush) stage_cnt <= 5'd16)
  else $error("%m: staging holds %0d coefficients", stage_cnt);

endmodule

bind frs_recon frs_recon_chk #(
    .L_MAX(L_MAX)
) u_recon_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .lvl        (lvl_reg),
    .is_signed  (signed_reg),
    .job_qbig   (job_qbig),
    .job_half   (job_half),
    .dig_rd_en  (dig_rd_en),
    .dig_rd_half(dig_rd_half),
    .dig_full   (dig_full),
    .dig_release(dig_release),
    .pk_valid   (pk_valid),
    .pk_ready   (pk_ready),
    .pk_value   (pk_value),
    .pk_neg     (pk_neg),
    .rc_done    (rc_done),
    .stage_cnt  (stage_cnt_reg)
);
