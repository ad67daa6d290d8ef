module frs_garner_chk #(
    parameter L_MAX = 24
) (
    input                clk,
    input                rst_n,
    input                flush,
    input [L_MAX*36-1:0] job_q,
    input                tw_valid,
    input                tw_half,
    input [         4:0] tw_row,
    input [         7:0] tw_col,
    input [    4*36-1:0] tw_data,
    input [ 2*L_MAX-1:0] row_valid,
    input [         1:0] dig_full,
    input                dig_rd_en,
    input                dig_rd_half,
    input                dig_release,
    input                dig_release_half,
    input                own_rd_en,
    input                own_rd_half,
    input                copy_wr_en,
    input                copy_wr_half,
    input [   16*36-1:0] copy_data,
    input                res_valid,
    input                res_wr_en,
    input                res_half,
    input [         4:0] res_row,
    input [        15:0] lane_res_valid,
    input [   16*36-1:0] lane_res_data,
    input                inv_capture,
    input                inv_valid
);

  function automatic bit below_modulus(input logic [16*36-1:0] data, input int words,
                                       input logic [35:0] q);
    for (int k = 0; k < words; k++) begin
      if (data[36*k+:36] >= q) return 1'b0;
    end
    return 1'b1;
  endfunction

  wire [35:0] res_q = job_q[36*res_row+:36];
  wire [35:0] q0 = job_q[35:0];
  wire        tw_arrived = row_valid[(tw_half?L_MAX : 0)+tw_row];

  // every digit is below its modulus
  a_digit_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush) res_wr_en |-> below_modulus(
      lane_res_data, 16, res_q
  ))
  else $error("%m: digit of row %0d not below q", res_row);

  // row 0 is the input itself, so a word of limb 0 not below q_0 must stop the
  // job (INPUT_RANGE) in the next cycle, which is before garner can copy it
  a_input_stops :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    tw_valid && (tw_row == 5'd0) && !below_modulus(
      {{(12 * 36) {1'b0}}, tw_data}, 4, q0
  ) |=> flush)
  else $error("%m: limb 0 word not below q_0 did not stop the job");

  a_digit0_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush) copy_wr_en |-> below_modulus(
      copy_data, 16, q0
  ))
  else $error("%m: digit of row 0 not below q_0");

  // after a flush the multipliers still drain operations the control has forgotten
  a_lanes_alike :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (lane_res_valid == 16'h0000) || (lane_res_valid == 16'hffff))
  else $error("%m: multiplier lanes %h out of step with each other", lane_res_valid);

  a_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    res_valid |-> (lane_res_valid == 16'hffff))
  else $error("%m: multiplier lanes %h behind the slot pipeline", lane_res_valid);

  a_recon_reads_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dig_rd_en |-> dig_full[dig_rd_half])
  else $error("%m: recon reads digit half %0d before it is full", dig_rd_half);

  a_own_reads_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    own_rd_en |-> !dig_full[own_rd_half])
  else $error("%m: garner reads digit half %0d while recon owns it", own_rd_half);

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    dig_release |-> dig_full[dig_release_half])
  else $error("%m: release of digit half %0d that is not full", dig_release_half);

  a_one_digit_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    !(copy_wr_en && res_wr_en && (copy_wr_half == res_half)))
  else $error("%m: two digit writes to half %0d in one cycle", res_half);

  a_tile_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tw_valid |-> !tw_arrived)
  else $error("%m: tile write to half %0d row %0d after the row arrived", tw_half, tw_row);

  a_tile_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    tw_valid |-> (tw_col[1:0] == 2'b00) && (tw_row < L_MAX))
  else $error("%m: tile beat at row %0d column %0d", tw_row, tw_col);

  a_inverse_consumed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) inv_capture |-> !inv_valid)
  else $error("%m: prefetched inverse overwritten before use");

endmodule

bind frs_garner frs_garner_chk #(
    .L_MAX(L_MAX)
) u_garner_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .job_q           (job_q),
    .tw_valid        (tw_valid),
    .tw_half         (tw_half),
    .tw_row          (tw_row),
    .tw_col          (tw_col),
    .tw_data         (tw_data),
    .row_valid       (row_valid_reg),
    .dig_full        (dig_full_reg),
    .dig_rd_en       (dig_rd_en),
    .dig_rd_half     (dig_rd_half),
    .dig_release     (dig_release),
    .dig_release_half(dig_release_half),
    .own_rd_en       (issuing_reg && !copy_reg),
    .own_rd_half     (half_reg),
    .copy_wr_en      (s2_copy_reg),
    .copy_wr_half    (s2_half),
    .copy_data       (lane_copy_data),
    .res_valid       (res_valid),
    .res_wr_en       (res_wr_en),
    .res_half        (res_half),
    .res_row         (res_row),
    .lane_res_valid  (lane_res_valid),
    .lane_res_data   (lane_res_data),
    .inv_capture     (inv_pend_reg[1]),
    .inv_valid       (inv_valid_reg)
);
