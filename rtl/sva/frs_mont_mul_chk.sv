`include "frs_defs.vh"

module frs_mont_mul_chk #(
    parameter A_W   = 36,
    parameter TAG_W = 1,
    parameter MQ_SPLIT = 0
) (
    input             clk,
    input             rst_n,
    input             in_valid,
    input [  A_W-1:0] in_a,
    input [     35:0] in_b,
    input [     35:0] in_q,
    input [     35:0] in_qinv,
    input [TAG_W-1:0] in_tag,
    input             out_valid,
    input [     35:0] out_p,
    input [TAG_W-1:0] out_tag
);

  localparam LAT = `FRS_MONT_LAT + MQ_SPLIT;

  logic [LAT-1:0] valid_pipe;
  logic [35:0]    q_pipe[LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT-2:0], in_valid};
    end
    q_pipe[0] <= in_q;
    for (int k = 1; k < LAT; k++) begin
      q_pipe[k] <= q_pipe[k-1];
    end
  end

  // operand contract
  a_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_q[0] && in_q > 36'd2 && in_b < in_q))
  else $error("mont_mul: operand out of range, q %0h b %0h", in_q, in_b);

  // fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_pipe[LAT-1])
  else $error("mont_mul: out_valid does not follow in_valid by %0d cycles", LAT);

  // fully reduced result
  a_reduced :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_p < q_pipe[LAT-1])
  else $error("mont_mul: result %0h not below q %0h", out_p, q_pipe[LAT-1]);

endmodule

bind frs_mont_mul frs_mont_mul_chk #(
    .A_W  (A_W),
    .TAG_W(TAG_W),
    .MQ_SPLIT(MQ_SPLIT)
) u_mont_mul_chk (.*);
