`include "frs_defs.vh"

module frs_fifo #(
  parameter WIDTH = 8,
  parameter DEPTH = 16,
  parameter CNT_W = 5
) (
  input              clk,
  input              rst_n,
  input              push,
  input  [WIDTH-1:0] push_data,
  output             full,
  input              pop,
  output [WIDTH-1:0] pop_data,
  output             empty,
  output [CNT_W-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INT = DEPTH - 1;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH[CNT_W-1:0];
  localparam [PTR_W-1:0] LAST_PTR = LAST_INT[PTR_W-1:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] level_reg;

  wire do_push = push && (!full || pop);
  wire do_pop  = pop && !empty;

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == LAST_PTR) begin
        next_ptr = {PTR_W{1'b0}};
      end else begin
        next_ptr = ptr + 1'b1;
      end
    end
  endfunction

  // storage
  always @(posedge clk) begin
    if (do_push) begin
      mem_reg[wr_ptr_reg] <= push_data;
    end
  end

  // pointers and level
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (do_pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      if (do_push && !do_pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  assign pop_data = mem_reg[rd_ptr_reg];
  assign empty    = (level_reg == {CNT_W{1'b0}});
  assign full     = (level_reg == DEPTH_CNT);
  assign level    = level_reg;

endmodule
