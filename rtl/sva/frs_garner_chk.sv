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
    input                inv_valid,
    input                rc_start,
    input [         4:0] rc_lvl,
    input                issuing,
    input                iss_copy,
    input                iss_final,
    input                iss_half,
    input [         4:0] iss_row,
    input [         4:0] iss_src,
    input [         3:0] iss_grp,
    input                temp_wr_en,
    input [         3:0] res_grp,
    input [         3:0] copy_wr_grp
);

  // Issue order and distance. A step (i, j) reads the running value that
  // step (i, j - 1) wrote (j > 0) and digit v_j; the copy writes digit v_0.
  // Every word a step reads must have been written at least SPARE cycles
  // before the cycle after the write, so at least SPARE cycles are spare.
  localparam int SPARE = 2;
  localparam int DIG_WORDS = 16 * L_MAX;

  typedef struct packed {
    bit copy;
    int row;
    int src;
  } step_t;

  step_t    order[$];
  int       order_pos = 0;
  longint   cyc = 0;
  // word state: 0 not written in this tile, 1 write pending, 2 written at *_wr
  int       dig_st[2][DIG_WORDS];
  longint   dig_wr[2][DIG_WORDS];
  int       tmp_st[32];
  longint   tmp_wr[32];
  int       tmp_row[32];
  int       min_spare = 1 << 30;

  // rows a and a + 1 of a pair alternate, the pairs end at row L - 1, and the
  // last step of a pair follows the first step of the next pair
  function automatic void build_order(input int lvl);
    step_t body[$];
    step_t tail;
    bit    tail_pend = 1'b0;
    order.delete();
    order.push_back('{copy: 1'b1, row: 0, src: 0});
    for (int a = (lvl % 2 == 1) ? 1 : 0; a < lvl - 1; a += 2) begin
      body.delete();
      for (int j = 0; j < a; j++) begin
        body.push_back('{copy: 1'b0, row: a, src: j});
        body.push_back('{copy: 1'b0, row: a + 1, src: j});
      end
      if (tail_pend) body.insert(1, tail);
      foreach (body[k]) order.push_back(body[k]);
      tail = '{copy: 1'b0, row: a + 1, src: a};
      tail_pend = 1'b1;
    end
    if (tail_pend) order.push_back(tail);
  endfunction

  function automatic void check_read(input string what, input int st, input longint wr,
                                     input int row);
    if (st != 2) begin
      $error("%m: step (%0d, %0d) group %0d reads %s before it is written (state %0d)", row,
             iss_src, iss_grp, what, st);
    end else begin
      if (int'(cyc - wr - 1) < min_spare) min_spare = int'(cyc - wr - 1);
      if (cyc - wr - 1 < SPARE) begin
        $error("%m: step (%0d, %0d) group %0d reads %s %0d cycles after its write, %0d spare needed",
               row, iss_src, iss_grp, what, cyc - wr, SPARE);
      end
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      order_pos = 0;
      for (int w = 0; w < 32; w++) tmp_st[w] = 0;
      for (int h = 0; h < 2; h++) for (int w = 0; w < DIG_WORDS; w++) dig_st[h][w] = 0;
      if (!rst_n) build_order(1);
    end else begin
      if (rc_start) begin
        build_order(int'(rc_lvl));
        order_pos = 0;
      end
      // the issue of a step, in the order above
      if (issuing && (iss_grp == 4'd0)) begin
        if (order_pos == order.size()) order_pos = 0;
        if (iss_copy != order[order_pos].copy ||
            (!iss_copy && (int'(iss_row) != order[order_pos].row ||
                           int'(iss_src) != order[order_pos].src))) begin
          $error("%m: step %0d of the tile is copy %0d (%0d, %0d), expected copy %0d (%0d, %0d)",
                 order_pos, iss_copy, iss_row, iss_src, order[order_pos].copy,
                 order[order_pos].row, order[order_pos].src);
        end
        order_pos++;
        if (iss_copy) begin
          for (int w = 0; w < DIG_WORDS; w++) dig_st[iss_half][w] = 0;
        end
      end
      // reads of the issue cycle, then the writes the step will make
      if (issuing && !iss_copy) begin
        check_read("its digit", dig_st[iss_half][16*iss_src+iss_grp],
                   dig_wr[iss_half][16*iss_src+iss_grp], int'(iss_row));
        if (iss_src != 5'd0) begin
          check_read("its running value", tmp_st[{iss_row[0], iss_grp}],
                     tmp_wr[{iss_row[0], iss_grp}], int'(iss_row));
          if (tmp_row[{iss_row[0], iss_grp}] != int'(iss_row)) begin
            $error("%m: step (%0d, %0d) group %0d reads the running value of row %0d", iss_row,
                   iss_src, iss_grp, tmp_row[{iss_row[0], iss_grp}]);
          end
        end
        if (iss_final) begin
          dig_st[iss_half][16*iss_row+iss_grp] = 1;
        end else begin
          tmp_st[{iss_row[0], iss_grp}]  = 1;
          tmp_row[{iss_row[0], iss_grp}] = int'(iss_row);
        end
      end
      if (issuing && iss_copy) begin
        dig_st[iss_half][iss_grp] = 1;
      end
      // writes
      if (temp_wr_en) begin
        tmp_st[{res_row[0], res_grp}] = 2;
        tmp_wr[{res_row[0], res_grp}] = cyc;
      end
      if (res_wr_en) begin
        dig_st[res_half][16*res_row+res_grp] = 2;
        dig_wr[res_half][16*res_row+res_grp] = cyc;
      end
      if (copy_wr_en) begin
        dig_st[copy_wr_half][copy_wr_grp] = 2;
        dig_wr[copy_wr_half][copy_wr_grp] = cyc;
      end
    end
  end

  final begin
    if (min_spare != (1 << 30)) begin
      $display("frs_garner_chk %m: fewest spare cycles between a result and its read: %0d",
               min_spare);
    end
  end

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
    .inv_valid       (inv_valid_reg),
    .rc_start        (rc_start),
    .rc_lvl          (rc_lvl),
    .issuing         (issuing_reg),
    .iss_copy        (copy_reg),
    .iss_final       (final_reg),
    .iss_half        (half_reg),
    .iss_row         (row_reg),
    .iss_src         (src_reg),
    .iss_grp         (grp_reg),
    .temp_wr_en      (temp_wr_en),
    .res_grp         (res_grp),
    .copy_wr_grp     (s2_grp)
);
