`include "frs_ntt_defs.vh"

module frs_ntt_buf #(
    parameter WORD_W    = 9,
    parameter NUM_LANES = 16
) (
    input                                 clk,
    input                                 rst_n,
    input                                 ld_we,
    input  [                         1:0] ld_region,
    input  [                  WORD_W-1:0] ld_word,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] ld_data,
    input                                 xf_rd_en,
    input  [                         1:0] xf_rd_region,
    input  [                  WORD_W-2:0] xf_rd_addr0,
    input  [                  WORD_W-2:0] xf_rd_addr1,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] xf_rd_data0,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] xf_rd_data1,
    input                                 xf_wr_en,
    input  [                         1:0] xf_wr_region,
    input  [                  WORD_W-2:0] xf_wr_addr0,
    input  [                  WORD_W-2:0] xf_wr_addr1,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] xf_wr_data0,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] xf_wr_data1,
    input                                 ul_rd_en,
    input  [                         1:0] ul_rd_region,
    input  [                  WORD_W-1:0] ul_rd_word,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] ul_rd_data
);

  localparam DATA_W = `FRS_NTT_RES_W * NUM_LANES;
  localparam BANK_W = WORD_W - 1;
  localparam DEPTH = 1 << BANK_W;
  localparam REGIONS = 3;

  // a word sits in the bank of its address parity, at its address without bit 0
  wire              ld_bank = ^ld_word;
  wire [BANK_W-1:0] ld_addr = ld_word[WORD_W-1:1];
  wire              ul_bank = ^ul_rd_word;
  wire [BANK_W-1:0] ul_addr = ul_rd_word[WORD_W-1:1];

  wire [DATA_W-1:0] bank_rd_data                     [0:7];

  genvar region;
  genvar bank;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire              xf_wr = xf_wr_en && (xf_wr_region == region);
        wire              ld_wr = ld_we && (ld_region == region) && (ld_bank == bank);
        wire              xf_rd = xf_rd_en && (xf_rd_region == region);
        wire              ul_rd = ul_rd_en && (ul_rd_region == region) && (ul_bank == bank);
        wire [BANK_W-1:0] xf_wr_addr = (bank == 0) ? xf_wr_addr0 : xf_wr_addr1;
        wire [DATA_W-1:0] xf_wr_data = (bank == 0) ? xf_wr_data0 : xf_wr_data1;
        wire [BANK_W-1:0] xf_rd_addr = (bank == 0) ? xf_rd_addr0 : xf_rd_addr1;

        frs_ram_1r1w #(
            .WIDTH (DATA_W),
            .DEPTH (DEPTH),
            .ADDR_W(BANK_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (xf_wr || ld_wr),
            .wr_addr(xf_wr ? xf_wr_addr : ld_addr),
            .wr_data(xf_wr ? xf_wr_data : ld_data),
            .rd_en  (xf_rd || ul_rd),
            .rd_addr(xf_rd ? xf_rd_addr : ul_addr),
            .rd_data(bank_rd_data[2*region+bank])
        );
      end
    end
  endgenerate

  // region index 3 is never used, it reads zeros
  assign bank_rd_data[6] = {DATA_W{1'b0}};
  assign bank_rd_data[7] = {DATA_W{1'b0}};

  // read data select, one cycle after the read
  reg [1:0] xf_region_reg;
  reg [1:0] ul_region_reg;
  reg       ul_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xf_region_reg <= 2'd0;
      ul_region_reg <= 2'd0;
      ul_bank_reg   <= 1'b0;
    end else begin
      if (xf_rd_en) begin
        xf_region_reg <= xf_rd_region;
      end
      if (ul_rd_en) begin
        ul_region_reg <= ul_rd_region;
        ul_bank_reg   <= ul_bank;
      end
    end
  end

  assign xf_rd_data0 = bank_rd_data[2*xf_region_reg];
  assign xf_rd_data1 = bank_rd_data[2*xf_region_reg+1];
  assign ul_rd_data  = bank_rd_data[2*ul_region_reg+{1'b0, ul_bank_reg}];

endmodule
