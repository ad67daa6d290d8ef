module frs_ram_1r1w_chk #(
    parameter WIDTH  = 36,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input              clk,
    input              wr_en,
    input [ADDR_W-1:0] wr_addr,
    input              rd_en,
    input [ADDR_W-1:0] rd_addr
);

  // the wrapper has no reset, so the first edge is skipped and unknown enables count as low,
  // because enables come from registers that are undefined until reset is first sampled
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  wire wr_on = armed && (wr_en === 1'b1);
  wire rd_on = armed && (rd_en === 1'b1);

  a_read_during_write :
  assert property (@(posedge clk) wr_on && rd_on |-> rd_addr != wr_addr)
  else $error("%m: read of address %0d while it is written", rd_addr);

  a_write_range :
  assert property (@(posedge clk) wr_on |-> wr_addr < DEPTH)
  else $error("%m: write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_read_range :
  assert property (@(posedge clk) rd_on |-> rd_addr < DEPTH)
  else $error("%m: read address %0d beyond depth %0d", rd_addr, DEPTH);

endmodule

bind frs_ram_1r1w frs_ram_1r1w_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
