`include "frs_defs.vh"

module frs_ram_1r1w #(
    parameter WIDTH  = 36,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input               clk,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data
);

`ifdef FRS_MACROS
  localparam BITS = WIDTH * DEPTH;
`else
  localparam BITS = 0;
`endif
  localparam SPAN = 1 << ADDR_W;
  localparam integer ADDR_LAST_INT = DEPTH - 1;
  localparam [ADDR_W-1:0] ADDR_LAST = ADDR_LAST_INT[ADDR_W-1:0];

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
      reg  [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      wire [WIDTH-1:0] mem_word    [ 0:SPAN-1];
      reg  [WIDTH-1:0] rd_data_reg;
      wire             wr_take;
      wire             rd_take;

      // zero words above DEPTH keep every read inside the array
      genvar index;
      for (index = 0; index < SPAN; index = index + 1) begin : g_word
        if (index < DEPTH) begin : g_used
          assign mem_word[index] = mem_reg[index];
        end else begin : g_past
          assign mem_word[index] = {WIDTH{1'b0}};
        end
      end

      // accesses past the depth are ignored, because simulators differ on a
      // write past the end of an array (one wraps the index)
      if (DEPTH < SPAN) begin : g_guard
        assign wr_take = wr_en && (wr_addr <= ADDR_LAST);
        assign rd_take = rd_en && (rd_addr <= ADDR_LAST);
      end else begin : g_full
        assign wr_take = wr_en;
        assign rd_take = rd_en;
      end

      always @(posedge clk) begin
        if (wr_take) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_take) begin
          rd_data_reg <= mem_word[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
