`include "frs_defs.vh"

module frs_ram_1r1w #(
  parameter WIDTH  = 36,
  parameter DEPTH  = 256,
  parameter ADDR_W = 8
) (
  input               clk,
  input               wr_en,
  input  [ADDR_W-1:0] wr_addr,
  input  [WIDTH-1:0]  wr_data,
  input               rd_en,
  input  [ADDR_W-1:0] rd_addr,
  output [WIDTH-1:0]  rd_data
);

`ifdef FRS_MACROS
  localparam BITS = WIDTH * DEPTH;
`else
  localparam BITS = 0;
`endif

  generate
    if (BITS > 4096) begin : g_macro
      frs_ram_macro #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
      ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
