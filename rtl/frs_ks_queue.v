`include "frs_ks_defs.vh"

module frs_ks_queue (
    input                            clk,
    input                            rst_n,
    input                            jq_push,
    input  [       `FRS_KS_JD_W-1:0] jq_push_desc,
    output                           jq_full,
    output [`FRS_KS_QUEUE_CNT_W-1:0] jq_level,
    output                           job_valid,
    input                            job_pop,
    output [       `FRS_KS_JD_W-1:0] job_desc,
    input                            cpl_valid,
    output                           cpl_ready,
    input  [       `FRS_KS_CE_W-1:0] cpl_entry,
    input                            cq_pop,
    output                           cq_empty,
    output [       `FRS_KS_CE_W-1:0] cq_head,
    output [`FRS_KS_QUEUE_CNT_W-1:0] cq_level
);

  wire jq_empty;
  wire cq_full;
  wire cq_push;

  // job queue
  frs_fifo #(
      .WIDTH(`FRS_KS_JD_W),
      .DEPTH(`FRS_KS_QUEUE_DEPTH),
      .CNT_W(`FRS_KS_QUEUE_CNT_W)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jq_push),
      .push_data(jq_push_desc),
      .full     (jq_full),
      .pop      (job_pop),
      .pop_data (job_desc),
      .empty    (jq_empty),
      .level    (jq_level)
  );

  assign job_valid = !jq_empty;

  // completion queue, written only into a slot free at the start of the cycle
  assign cpl_ready = !cq_full;
  assign cq_push   = cpl_valid && cpl_ready;

  frs_fifo #(
      .WIDTH(`FRS_KS_CE_W),
      .DEPTH(`FRS_KS_QUEUE_DEPTH),
      .CNT_W(`FRS_KS_QUEUE_CNT_W)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push),
      .push_data(cpl_entry),
      .full     (cq_full),
      .pop      (cq_pop),
      .pop_data (cq_head),
      .empty    (cq_empty),
      .level    (cq_level)
  );

endmodule
