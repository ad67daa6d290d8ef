`include "frs_ks_defs.vh"

module frs_ks_queue_chk (
    input                           clk,
    input                           rst_n,
    input                           jq_push,
    input [       `FRS_KS_JD_W-1:0] jq_push_desc,
    input                           jq_full,
    input [`FRS_KS_QUEUE_CNT_W-1:0] jq_level,
    input                           job_valid,
    input                           job_pop,
    input [       `FRS_KS_JD_W-1:0] job_desc,
    input                           cpl_valid,
    input                           cpl_ready,
    input [       `FRS_KS_CE_W-1:0] cpl_entry,
    input                           cq_pop,
    input                           cq_empty,
    input [       `FRS_KS_CE_W-1:0] cq_head,
    input [`FRS_KS_QUEUE_CNT_W-1:0] cq_level
);

  localparam CNT_W = `FRS_KS_QUEUE_CNT_W;
  localparam [CNT_W-1:0] DEPTH = `FRS_KS_QUEUE_DEPTH;

  wire cq_push = cpl_valid && cpl_ready;

  // reference contents of both queues
  logic [`FRS_KS_JD_W-1:0] jq_model[$];
  logic [`FRS_KS_CE_W-1:0] cq_model[$];
  logic jq_bad;
  logic cq_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jq_model.delete();
      cq_model.delete();
      jq_bad <= 1'b0;
      cq_bad <= 1'b0;
    end else begin
      jq_bad <= job_pop && (jq_model.size() == 0 || job_desc != jq_model[0]);
      cq_bad <= cq_pop && (cq_model.size() == 0 || cq_head != cq_model[0]);
      if (job_pop && jq_model.size() > 0) void'(jq_model.pop_front());
      if (cq_pop && cq_model.size() > 0) void'(cq_model.pop_front());
      if (jq_push) jq_model.push_back(jq_push_desc);
      if (cq_push) cq_model.push_back(cpl_entry);
    end
  end

  a_jq_order :
  assert property (@(posedge clk) disable iff (!rst_n) !jq_bad)
  else $error("%m: job queue head out of order");

  a_cq_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cq_bad)
  else $error("%m: completion queue head out of order");

  a_jq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(jq_level) == jq_model.size() && jq_level <= DEPTH)
  else $error("%m: job queue level %0d, expected %0d", jq_level, jq_model.size());

  a_cq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(cq_level) == cq_model.size() && cq_level <= DEPTH)
  else $error("%m: completion queue level %0d, expected %0d", cq_level, cq_model.size());

  // flags follow the level at the start of the cycle
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid == (jq_level != '0) && jq_full == (jq_level == DEPTH) && cpl_ready == (cq_level !=
      DEPTH) && cq_empty == (cq_level == '0))
  else $error("%m: queue flags differ from the levels");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) jq_push |-> !jq_full)
  else $error("%m: job pushed into a full queue");

  a_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (job_pop |-> job_valid) and (cq_pop |-> !cq_empty))
  else $error("%m: pop of an empty queue");

  a_reset_empty :
  assert property (@(posedge clk) rst_n && ($past(
      rst_n
  ) === 1'b0) |-> jq_level == '0 && cq_level == '0)
  else $error("%m: queue not empty after reset");

  c_jq_full :
  cover property (@(posedge clk) disable iff (!rst_n) jq_full);

  c_cq_full :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready);

endmodule

bind frs_ks_queue frs_ks_queue_chk u_queue_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .jq_push     (jq_push),
    .jq_push_desc(jq_push_desc),
    .jq_full     (jq_full),
    .jq_level    (jq_level),
    .job_valid   (job_valid),
    .job_pop     (job_pop),
    .job_desc    (job_desc),
    .cpl_valid   (cpl_valid),
    .cpl_ready   (cpl_ready),
    .cpl_entry   (cpl_entry),
    .cq_pop      (cq_pop),
    .cq_empty    (cq_empty),
    .cq_head     (cq_head),
    .cq_level    (cq_level)
);
