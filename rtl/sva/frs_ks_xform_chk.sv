`include "frs_ks_defs.vh"

module frs_ks_xform_chk #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                            clk,
    input                            rst_n,
    input                            job_start,
    input                            stop,
    input [      `FRS_KS_LOGN_W-1:0] job_log_n,
    input                            cmd_valid,
    input                            cmd_ready,
    input [        `FRS_KS_XC_W-1:0] cmd,
    input                            rd_valid,
    input                            rd_ready,
    input [        `FRS_KS_RC_W-1:0] rd_cmd,
    input                            rdata_ready,
    input                            wr_valid,
    input                            wr_ready,
    input [        `FRS_KS_WC_W-1:0] wr_cmd,
    input                            wdata_valid,
    input                            wdata_ready,
    input [      `FRS_KS_AXI_DW-1:0] wdata,
    input                            acc_ready,
    input                            ul_valid,
    input                            ul_ready,
    input [      `FRS_KS_QUAD_W-1:0] ul_data,
    input                            tw_wr_en,
    input                            tw_wr_hi,
    input [    `FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    input                            tw_built,
    input                            tw_freed,
    input                            lane_busy,
    input                            xform_idle,
    input                            ld_buf_en,
    input                            ld_buf_half,
    input [           LOG_N_MAX-3:0] ld_buf_beat,
    input                            ld_done,
    input                            ld_done_half,
    input                            ul_buf_en,
    input                            ul_half,
    input [           LOG_N_MAX-3:0] ul_buf_beat,
    input                            ul_go,
    input                            xf_go,
    input                            xf_done,
    input                            xf_done_half,
    input                            xf_rd_en,
    input                            xf_rd_half,
    input                            xf_wr_en,
    input                            xf_wr_half,
    input                            tw_rd_en,
    input                            tw_rd_buf,
    input [NUM_BF*(LOG_N_MAX-8)-1:0] tw_rd_hi,
    input                            tw_mul_en,
    input                            mul_en,
    input                            mul_last,
    input                            mul_scale,
    input [                     1:0] tw_avail_reg
);

  localparam HI_W = LOG_N_MAX - 8;
  localparam BEATS = 1 << (LOG_N_MAX - 2);
  localparam STOP_BOUND = 2;

  // handshakes toward the bus engines and the accumulator unit
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (rd_valid && !rd_ready) |=> (stop || (rd_valid && $stable(
      rd_cmd
  ))))
  else $error("xform: read command dropped or changed before it was taken");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (wr_valid && !wr_ready) |=> (stop || (wr_valid && $stable(
      wr_cmd
  ))))
  else $error("xform: write command dropped or changed before it was taken");

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (wdata_valid && !wdata_ready) |=> (stop || (wdata_valid && $stable(
      wdata
  ))))
  else $error("xform: write beat dropped or changed before it was taken");

  a_ul_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (ul_valid && !ul_ready) |=> (stop || (ul_valid && $stable(
      ul_data
  ))))
  else $error("xform: raised quad dropped or changed before it was taken");

  // the sequencer's side of the command handshake, which may withdraw a command on stop
  logic stop_d1;
  logic stop_d2;

  always_ff @(posedge clk) begin
    stop_d1 <= rst_n && stop;
    stop_d2 <= stop_d1;
  end

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop || stop_d1 || stop_d2)
    (cmd_valid && !cmd_ready) |=> (stop || (cmd_valid && $stable(
      cmd
  ))))
  else $error("xform: command dropped or changed before it was taken");

  // stop
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (stop && $past(
      stop
  )) |-> !(rd_valid || wr_valid || wdata_valid || ul_valid || acc_ready || rdata_ready ||
           cmd_ready || tw_freed || lane_busy))
  else $error("xform: activity toward another unit while stopped");

  int stop_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !stop) begin
      stop_run <= 0;
    end else if (stop_run < STOP_BOUND) begin
      stop_run <= stop_run + 1;
    end
  end

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (stop && stop_run >= STOP_BOUND - 1) |->
                   xform_idle)
  else $error("xform: not idle in stop cycle %0d", STOP_BOUND);

  a_job_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> xform_idle)
  else $error("xform: job_start while a command is in the unit");

  // the transform never shares a half with the load or the unload
  a_load_half :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ld_buf_en |-> !(xf_rd_en && xf_rd_half == ld_buf_half) && !(xf_wr_en && xf_wr_half == ld_buf_half))
  else $error("xform: load into the half being transformed");

  a_unload_half :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ul_buf_en |-> !(xf_rd_en && xf_rd_half == ul_half) && !(xf_wr_en && xf_wr_half == ul_half))
  else $error("xform: unload of the half being transformed");

  // no load write reaches a word that the unload has not read
  bit unread[2][BEATS];
  int beats_of_job;

  always_comb beats_of_job = 1 << (job_log_n - 2);

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < BEATS; b++) unread[h][b] <= 1'b0;
      end
    end else begin
      if (xf_done) begin
        for (int b = 0; b < BEATS; b++) unread[xf_done_half][b] <= (b < beats_of_job);
      end
      if (ul_buf_en) unread[ul_half][ul_buf_beat] <= 1'b0;
    end
  end

  a_load_after_unload :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ld_buf_en |-> !unread[ld_buf_half][ld_buf_beat])
  else
    $error(
        "xform: load writes beat %0d of half %0d before the unload read it",
        ld_buf_beat,
        ld_buf_half
    );

  // every table index is below the job's table size
  function automatic bit table_fits(input logic [NUM_BF*HI_W-1:0] hi, input int log_n);
    for (int lane = 0; lane < NUM_BF; lane++) begin
      if (int'(hi[lane*HI_W+:HI_W]) >= (1 << (log_n - 8))) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_table_read :
  assert property (@(posedge clk) disable iff (!rst_n || stop) tw_rd_en |-> table_fits(
      tw_rd_hi, int'(job_log_n)
  ))
  else $error("xform: table index beyond 2N/512 entries at log N %0d", job_log_n);

  a_table_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tw_wr_en && tw_wr_hi) |-> (int'(tw_wr_idx) < (1 << (job_log_n - 8))))
  else $error("xform: table write to hi[%0d] beyond the job's table", tw_wr_idx);

  // one user of each lane's twiddle multiplier in a cycle
  a_twiddle_mul :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !(tw_mul_en && mul_en && mul_last && mul_scale))
  else $error("xform: twiddle product and scaled sum collide");

  // a transform starts only on a built table and frees each table once
  int built_count;
  int started_count;
  int freed_count;

  always_ff @(posedge clk) begin
    if (!rst_n || stop || job_start) begin
      built_count   <= 0;
      started_count <= 0;
      freed_count   <= 0;
    end else begin
      built_count   <= built_count + int'(tw_built);
      started_count <= started_count + int'(xf_go);
      freed_count   <= freed_count + int'(tw_freed);
    end
  end

  a_tw_avail :
  assert property (@(posedge clk) disable iff (!rst_n) tw_avail_reg <= 2'd2)
  else $error("xform: more than two built tables waiting");

  a_table_built :
  assert property (@(posedge clk) disable iff (!rst_n || stop || job_start)
    xf_go |-> (started_count < built_count))
  else $error("xform: transform %0d started before its table was built", started_count);

  // transform k reads buffer k mod 2 from its start until it frees it
  bit in_use[2];

  always_ff @(posedge clk) begin
    if (!rst_n || stop || job_start) begin
      in_use[0] <= 1'b0;
      in_use[1] <= 1'b0;
    end else begin
      if (tw_freed) in_use[freed_count[0]] <= 1'b0;
      if (xf_go) in_use[started_count[0]] <= 1'b1;
    end
  end

  a_table_live :
  assert property (@(posedge clk) disable iff (!rst_n || stop || job_start)
    tw_rd_en |-> in_use[tw_rd_buf])
  else $error("xform: table buffer %0d read after it was freed", tw_rd_buf);

  a_table_freed :
  assert property (@(posedge clk) disable iff (!rst_n || stop || job_start)
    tw_freed |-> (freed_count < started_count))
  else $error("xform: table freed by no running transform");

  // commands complete in order, with loads, transforms and unloads taking the halves in turn
  int loaded_count;
  int done_count;
  int unload_count;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      loaded_count <= 0;
      done_count   <= 0;
      unload_count <= 0;
    end else begin
      loaded_count <= loaded_count + int'(ld_done);
      done_count   <= done_count + int'(xf_done);
      unload_count <= unload_count + int'(ul_go);
    end
  end

  int xf_seq;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      xf_seq <= 0;
    end else begin
      xf_seq <= xf_seq + int'(xf_go);
    end
  end

  a_load_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ld_done |-> (ld_done_half == loaded_count[0]))
  else $error("xform: load %0d into the wrong half", loaded_count);

  a_xform_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop) xf_go |-> xf_seq < loaded_count)
  else
    $error(
        "xform: transform %0d started with %0d loads done", $sampled(xf_seq), $sampled(loaded_count)
    );

  // the transform reads and writes only a half that was loaded and is not yet done
  bit loaded_half[2];

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      loaded_half[0] <= 1'b0;
      loaded_half[1] <= 1'b0;
    end else begin
      if (xf_done) loaded_half[xf_done_half] <= 1'b0;
      if (ld_done) loaded_half[ld_done_half] <= 1'b1;
    end
  end

  a_xform_half :
  assert property (@(posedge clk) disable iff (!rst_n || stop) xf_rd_en |-> loaded_half[xf_rd_half])
  else
    $error("xform: transform reads half %0d, which holds no loaded operand", $sampled(xf_rd_half));

  a_xform_write_half :
  assert property (@(posedge clk) disable iff (!rst_n || stop) xf_wr_en |-> loaded_half[xf_wr_half])
  else
    $error("xform: transform writes half %0d, which holds no loaded operand", $sampled(xf_wr_half));

  a_xform_done_half :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_done |-> loaded_half[xf_done_half])
  else
    $error(
        "xform: transform ends on half %0d, which holds no loaded operand", $sampled(xf_done_half)
    );

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_done |-> ((xf_done_half == done_count[0]) && (done_count < xf_seq)))
  else $error("xform: transform %0d ended out of order", done_count);

  a_unload_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ul_go |-> unload_count < done_count)
  else
    $error(
        "xform: unload %0d started with %0d transforms done",
        $sampled(
            unload_count
        ),
        $sampled(
            done_count
        )
    );

  // every unload read takes a result beat that has not been read yet
  a_unload_result :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ul_buf_en |-> unread[ul_half][ul_buf_beat])
  else
    $error(
        "xform: unload reads beat %0d of half %0d, which holds no result",
        $sampled(
            ul_buf_beat
        ),
        $sampled(
            ul_half
        )
    );

  // lane_busy counts issued groups only
  a_busy_idle :
  assert property (@(posedge clk) disable iff (!rst_n) xform_idle |-> !lane_busy)
  else $error("xform: lanes busy while idle");

endmodule

bind frs_ks_xform frs_ks_xform_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .NUM_BF   (NUM_BF)
) u_xform_chk (.*);
