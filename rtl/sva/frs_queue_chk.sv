`include "frs_defs.vh"

module frs_queue_order_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input                        clk,
    input                        rst_n,
    input                        push,
    input [           WIDTH-1:0] push_data,
    input                        pop,
    input [           WIDTH-1:0] head,
    input [`FRS_QUEUE_CNT_W-1:0] level
);

  localparam CNT_W = `FRS_QUEUE_CNT_W;

  // entries pushed and not popped, oldest first
  logic [WIDTH-1:0] model [DEPTH];
  logic [CNT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && i == int'(count) - int'(pop)) begin
          model[i] <= push_data;
        end else if (pop && i < DEPTH - 1) begin
          model[i] <= model[i+1];
        end
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && count != '0 |-> head == model[0])
  else $error("%m: head differs from the oldest entry pushed");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) level == count)
  else $error("%m: level %0d, %0d entries pushed and not popped", level, count);

endmodule

module frs_queue_chk #(
    parameter DEPTH = `FRS_QUEUE_DEPTH
) (
    input                        clk,
    input                        rst_n,
    input                        jq_push,
    input [     `FRS_DESC_W-1:0] jq_push_desc,
    input                        jq_full,
    input [`FRS_QUEUE_CNT_W-1:0] jq_level,
    input                        jq_pop,
    input                        jq_empty,
    input [     `FRS_DESC_W-1:0] jq_head,
    input                        cq_push,
    input [      `FRS_CPL_W-1:0] cq_push_entry,
    input                        cq_full,
    input                        cq_pop,
    input                        cq_empty,
    input [      `FRS_CPL_W-1:0] cq_head,
    input [`FRS_QUEUE_CNT_W-1:0] cq_level
);

  localparam [`FRS_QUEUE_CNT_W-1:0] DEPTH_CNT = DEPTH;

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
    (jq_level <= DEPTH_CNT) && (jq_full == (jq_level == DEPTH_CNT)) && (jq_empty == (jq_level == '0)))
  else $error("%m: job queue level %0d and flags disagree", jq_level);

  a_cq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cq_level <= DEPTH_CNT) && (cq_full == (cq_level == DEPTH_CNT)) && (cq_empty == (cq_level == '0)))
  else $error("%m: completion queue level %0d and flags disagree", cq_level);

  // order, and nothing lost or duplicated
  frs_queue_order_chk #(
      .WIDTH(`FRS_DESC_W),
      .DEPTH(DEPTH)
  ) u_jq_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jq_push && !jq_full),
      .push_data(jq_push_desc),
      .pop      (jq_pop && !jq_empty),
      .head     (jq_head),
      .level    (jq_level)
  );

  frs_queue_order_chk #(
      .WIDTH(`FRS_CPL_W),
      .DEPTH(DEPTH)
  ) u_cq_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push && !cq_full),
      .push_data(cq_push_entry),
      .pop      (cq_pop && !cq_empty),
      .head     (cq_head),
      .level    (cq_level)
  );

endmodule

bind frs_queue frs_queue_chk #(
    .DEPTH(DEPTH)
) u_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jq_push      (jq_push),
    .jq_push_desc (jq_push_desc),
    .jq_full      (jq_full),
    .jq_level     (jq_level),
    .jq_pop       (jq_pop),
    .jq_empty     (jq_empty),
    .jq_head      (jq_head),
    .cq_push      (cq_push),
    .cq_push_entry(cq_push_entry),
    .cq_full      (cq_full),
    .cq_pop       (cq_pop),
    .cq_empty     (cq_empty),
    .cq_head      (cq_head),
    .cq_level     (cq_level)
);
