`include "frs_ntt_defs.vh"

module frs_ntt_twiddle_chk #(
    parameter LOG_N_MAX = 17,
    parameter COPIES    = 5,
    parameter LO_W      = 9,
    parameter HI_W      = 9
) (
    input                          clk,
    input                          rst_n,
    input [   `FRS_NTT_LOGN_W-1:0] log_n,
    input                          tbl_we,
    input                          tbl_buf,
    input [                   1:0] tbl_kind,
    input [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    input                          tbl_ready,
    input                          tbl_ready_buf,
    input                          tbl_release,
    input                          tbl_release_buf,
    input                          tw_req_valid,
    input                          tw_req_buf,
    input                          tw_out_valid,
    input                          fac_req_valid,
    input                          fac_req_buf,
    input                          fac_out_valid,
    input [            COPIES-1:0] look_valid,
    input [       COPIES*LO_W-1:0] look_lo_index,
    input [       COPIES*HI_W-1:0] look_hi_index
);

  localparam LAT = `FRS_NTT_TW_LAT;

  // table sizes of the running job
  int lo_size;
  int hi_size;

  always_comb begin
    lo_size = 1 << ((int'(log_n) + 2) / 2);
    hi_size = (1 << (int'(log_n) + 1)) / lo_size;
  end

  // buffer readiness as far as this unit can see it
  logic [1:0] ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if ((tbl_we && tbl_buf == b) || (tbl_release && tbl_release_buf == b)) begin
          ready[b] <= 1'b0;
        end else if (tbl_ready && tbl_ready_buf == b) begin
          ready[b] <= 1'b1;
        end
      end
    end
  end

  // request pipelines
  logic [LAT-1:0] tw_pipe;
  logic [LAT-1:0] fac_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_pipe  <= '0;
      fac_pipe <= '0;
    end else begin
      tw_pipe  <= {tw_pipe[LAT-2:0], tw_req_valid};
      fac_pipe <= {fac_pipe[LAT-2:0], fac_req_valid};
    end
  end

  // lookups only into a complete buffer
  a_tw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tw_req_valid |-> ready[tw_req_buf])
  else $error("%m: stage twiddle request into buffer %0d, which is not ready", tw_req_buf);

  a_fac_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fac_req_valid |-> ready[fac_req_buf])
  else $error("%m: factor request into buffer %0d, which is not ready", fac_req_buf);

  // fixed latency
  a_tw_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tw_out_valid == tw_pipe[LAT-1])
  else $error("%m: stage twiddle value does not follow its request by %0d cycles", LAT);

  a_fac_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fac_out_valid == fac_pipe[LAT-1])
  else $error("%m: factors do not follow their request by %0d cycles", LAT);

  // every table index below the job's table size
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    a_lo_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      look_valid[c] |-> int'(look_lo_index[LO_W*c+:LO_W]) < lo_size)
    else
      $error(
          "%m: T_lo index %0d of copy %0d at logN %0d",
          $sampled(
              look_lo_index[LO_W*c+:LO_W]
          ),
          c,
          $sampled(
              log_n
          )
      );

    a_hi_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      look_valid[c] |-> int'(look_hi_index[HI_W*c+:HI_W]) < hi_size)
    else
      $error(
          "%m: T_hi index %0d of copy %0d at logN %0d",
          $sampled(
              look_hi_index[HI_W*c+:HI_W]
          ),
          c,
          $sampled(
              log_n
          )
      );
  end

  // table writes inside the largest table
  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_we |-> (tbl_kind == `FRS_NTT_TBL_LO && int'(tbl_index) < (1 << LO_W))
            || (tbl_kind != `FRS_NTT_TBL_LO && tbl_kind !=
  `FRS_NTT_TBL_CONST
  && int'(tbl_index) < (1 << HI_W)) ||
      (tbl_kind == `FRS_NTT_TBL_CONST && tbl_index <= `FRS_NTT_CONST_QINV))
  else $error("%m: table write of kind %0d at index %0d", tbl_kind, tbl_index);

endmodule

bind frs_ntt_twiddle frs_ntt_twiddle_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .COPIES   (COPIES),
    .LO_W     (LO_W),
    .HI_W     (HI_W)
) u_twiddle_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .log_n          (log_n),
    .tbl_we         (tbl_we),
    .tbl_buf        (tbl_buf),
    .tbl_kind       (tbl_kind),
    .tbl_index      (tbl_index),
    .tbl_ready      (tbl_ready),
    .tbl_ready_buf  (tbl_ready_buf),
    .tbl_release    (tbl_release),
    .tbl_release_buf(tbl_release_buf),
    .tw_req_valid   (tw_req_valid),
    .tw_req_buf     (tw_req_buf),
    .tw_out_valid   (tw_out_valid),
    .fac_req_valid  (fac_req_valid),
    .fac_req_buf    (fac_req_buf),
    .fac_out_valid  (fac_out_valid),
    .look_valid     (look_valid),
    .look_lo_index  (look_lo_index),
    .look_hi_index  (look_hi_index)
);
