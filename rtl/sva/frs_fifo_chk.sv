module frs_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter CNT_W = 5
) (
    input             clk,
    input             rst_n,
    input             push,
    input             full,
    input             pop,
    input             empty,
    input [CNT_W-1:0] level
);

  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH[CNT_W-1:0];

  logic [CNT_W-1:0] model_level;

  wire do_push = push && (!full || pop);
  wire do_pop = pop && !empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_level <= '0;
    end else begin
      model_level <= model_level + CNT_W'(do_push) - CNT_W'(do_pop);
    end
  end

  // handshake
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("%m: push to a full fifo without a pop");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("%m: pop of an empty fifo");

  // occupancy
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == model_level)
  else $error("%m: level %0d, expected %0d", level, model_level);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH_CNT)
  else $error("%m: level %0d above depth", level);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (empty == (level == '0)) && (full == (level == DEPTH_CNT)))
  else $error("%m: flags disagree with level %0d", level);

endmodule

bind frs_fifo frs_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .level(level)
);
