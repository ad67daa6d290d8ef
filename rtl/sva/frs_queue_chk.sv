`include "frs_defs.vh"

module frs_queue_chk (
    input                        clk,
    input                        rst_n,
    input                        jq_push,
    input                        jq_full,
    input [`FRS_QUEUE_CNT_W-1:0] jq_level,
    input                        jq_pop,
    input                        jq_empty,
    input                        cq_push,
    input                        cq_full,
    input                        cq_pop,
    input                        cq_empty,
    input [`FRS_QUEUE_CNT_W-1:0] cq_level
);

  localparam [`FRS_QUEUE_CNT_W-1:0] DEPTH = `FRS_QUEUE_DEPTH;

  // producers check the flags first, so even a push with a pop on a full queue is an error
  a_jq_push :
  assert property (@(posedge clk) disable iff (!rst_n) jq_push |-> !jq_full)
  else $error("%m: job pushed to a full queue");

  a_jq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) jq_pop |-> !jq_empty)
  else $error("%m: job popped from an empty queue");

  a_cq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> !cq_full)
  else $error("%m: entry pushed to a full completion queue");

  a_cq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cq_pop |-> !cq_empty)
  else $error("%m: entry popped from an empty completion queue");

  a_jq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (jq_level <= DEPTH) && (jq_full == (jq_level == DEPTH)) && (jq_empty == (jq_level == '0)))
  else $error("%m: job queue level %0d and flags disagree", jq_level);

  a_cq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cq_level <= DEPTH) && (cq_full == (cq_level == DEPTH)) && (cq_empty == (cq_level == '0)))
  else $error("%m: completion queue level %0d and flags disagree", cq_level);

endmodule

bind frs_queue frs_queue_chk u_queue_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .jq_push (jq_push),
    .jq_full (jq_full),
    .jq_level(jq_level),
    .jq_pop  (jq_pop),
    .jq_empty(jq_empty),
    .cq_push (cq_push),
    .cq_full (cq_full),
    .cq_pop  (cq_pop),
    .cq_empty(cq_empty),
    .cq_level(cq_level)
);
