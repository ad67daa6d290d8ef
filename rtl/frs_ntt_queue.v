`include "frs_ntt_defs.vh"

module frs_ntt_queue (
    input                             clk,
    input                             rst_n,
    input                             jq_push,
    input  [     `FRS_NTT_DESC_W-1:0] jq_push_desc,
    output                            jq_full,
    output [`FRS_NTT_QUEUE_CNT_W-1:0] jq_level,
    input                             jq_pop,
    output                            jq_empty,
    output [     `FRS_NTT_DESC_W-1:0] jq_head,
    input                             cq_push,
    input  [      `FRS_NTT_CPL_W-1:0] cq_push_entry,
    output                            cq_full,
    input                             cq_pop,
    output                            cq_empty,
    output [      `FRS_NTT_CPL_W-1:0] cq_head,
    output [`FRS_NTT_QUEUE_CNT_W-1:0] cq_level
);

  // job queue
  frs_fifo #(
      .WIDTH(`FRS_NTT_DESC_W),
      .DEPTH(`FRS_NTT_QUEUE_DEPTH),
      .CNT_W(`FRS_NTT_QUEUE_CNT_W)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jq_push),
      .push_data(jq_push_desc),
      .full     (jq_full),
      .pop      (jq_pop),
      .pop_data (jq_head),
      .empty    (jq_empty),
      .level    (jq_level)
  );

  // completion queue
  frs_fifo #(
      .WIDTH(`FRS_NTT_CPL_W),
      .DEPTH(`FRS_NTT_QUEUE_DEPTH),
      .CNT_W(`FRS_NTT_QUEUE_CNT_W)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push),
      .push_data(cq_push_entry),
      .full     (cq_full),
      .pop      (cq_pop),
      .pop_data (cq_head),
      .empty    (cq_empty),
      .level    (cq_level)
  );

endmodule
