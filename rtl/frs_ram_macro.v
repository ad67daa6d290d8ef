`include "frs_defs.vh"

module frs_ram_macro #(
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

  // macro choice by depth; above 64 words a row of 128-deep macros replaces
  // two rows of 64-deep ones, in fewer macros and less area
  localparam MACRO_DEPTH = (DEPTH > 64) ? 128 : ((DEPTH == 64) ? 64 : 32);
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  localparam ROW_SPAN = 1 << ROW_W;
  localparam integer ADDR_LAST_INT = DEPTH - 1;
  localparam [ADDR_W-1:0] ADDR_LAST = ADDR_LAST_INT[ADDR_W-1:0];

  wire [PAD_W-1:0] wr_data_pad;
  wire [ROWS*PAD_W-1:0] row_data;
  // padding columns of the last macro are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_take;
  wire rd_take;

  wire [ROW_W-1:0] wr_row;
  wire [ROW_W-1:0] rd_row;
  wire [MACRO_AW-1:0] wr_index;
  wire [MACRO_AW-1:0] rd_index;

  // an array of under 32 words has fewer address bits than the macro
  generate
    if (ADDR_W < MACRO_AW) begin : g_index_pad
      assign wr_index = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
      assign rd_index = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
    end else begin : g_index
      assign wr_index = wr_addr[MACRO_AW-1:0];
      assign rd_index = rd_addr[MACRO_AW-1:0];
    end
  endgenerate

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
    end
  endgenerate

  // accesses past the depth are ignored, as in the flop array, because they
  // would otherwise reach spare macro words or alias through dropped address bits
  generate
    if (DEPTH < (1 << ADDR_W)) begin : g_guard
      assign wr_take = wr_en && (wr_addr <= ADDR_LAST);
      assign rd_take = rd_en && (rd_addr <= ADDR_LAST);
    end else begin : g_full
      assign wr_take = wr_en;
      assign rd_take = rd_en;
    end
  endgenerate

  generate
    if (ROWS > 1) begin : g_rows
      reg [ROW_W-1:0] rd_row_reg;
      wire [PAD_W-1:0] row_word[0:ROW_SPAN-1];

      assign wr_row = wr_addr[MACRO_AW+ROW_W-1:MACRO_AW];
      assign rd_row = rd_addr[MACRO_AW+ROW_W-1:MACRO_AW];

      // row select follows the registered read
      always @(posedge clk) begin
        if (rd_take) begin
          rd_row_reg <= rd_row;
        end
      end

      // zero rows above ROWS keep the row select inside row_data
      genvar index;
      for (index = 0; index < ROW_SPAN; index = index + 1) begin : g_word
        if (index < ROWS) begin : g_used
          assign row_word[index] = row_data[index*PAD_W+:PAD_W];
        end else begin : g_past
          assign row_word[index] = {PAD_W{1'b0}};
        end
      end

      assign rd_data_pad = row_word[rd_row_reg];
    end else begin : g_one_row
      assign wr_row = 1'b0;
      assign rd_row = 1'b0;
      assign rd_data_pad = row_data;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_wr_en = wr_take && (wr_row == row);
      wire row_rd_en = rd_take && (rd_row == row);
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_data_pad[col*64+:64]),
              .wmask_in ({64{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(row_data[row*PAD_W+col*64+:64])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_data_pad[col*64+:64]),
              .wmask_in ({64{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(row_data[row*PAD_W+col*64+:64])
          );
        end else begin : g_32
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_data_pad[col*46+:46]),
              .wmask_in ({46{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(row_data[row*PAD_W+col*46+:46])
          );
        end
      end
    end
  endgenerate

  assign rd_data = rd_data_pad[WIDTH-1:0];

endmodule
