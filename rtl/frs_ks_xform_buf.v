`include "frs_ks_defs.vh"

module frs_ks_xform_buf #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                               clk,
    input                               rst_n,
    input                               stop,
    input                               xf_rd_en,
    input                               xf_rd_half,
    input  [    2*NUM_BF*LOG_N_MAX-1:0] xf_rd_addr,
    output [2*NUM_BF*`FRS_KS_RES_W-1:0] xf_rd_data,
    input                               xf_wr_en,
    input                               xf_wr_half,
    input  [    2*NUM_BF*LOG_N_MAX-1:0] xf_wr_addr,
    input  [2*NUM_BF*`FRS_KS_RES_W-1:0] xf_wr_data,
    input                               ld_en,
    input                               ld_half,
    input  [             LOG_N_MAX-3:0] ld_beat,
    input  [        `FRS_KS_QUAD_W-1:0] ld_data,
    input                               ul_en,
    input                               ul_half,
    input  [             LOG_N_MAX-3:0] ul_beat,
    output [        `FRS_KS_QUAD_W-1:0] ul_data
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam BEAT = `FRS_KS_BEAT_WORDS;
  localparam PORTS = 2 * NUM_BF;
  localparam LANE_LOG = $clog2(NUM_BF);
  localparam BANK_W = LANE_LOG + 2;
  localparam BANKS = 4 * NUM_BF;
  localparam ROW_W = LOG_N_MAX - BANK_W;
  localparam DEPTH = 1 << ROW_W;

  // bank mapping
  // bit LANE_LOG of the bank is flipped by the parity of the row, which keeps the two words of
  // every butterfly apart in the stages whose distance is a row bit
  function [BANK_W-1:0] bank_of;
    input [LOG_N_MAX-1:0] addr;
    begin
      bank_of = addr[BANK_W-1:0] ^ ({{(BANK_W - 1) {1'b0}}, ^addr[LOG_N_MAX-1:BANK_W]} << LANE_LOG);
    end
  endfunction

  // bank and row of every port
  wire [PORTS*BANK_W-1:0] xf_rd_bank;
  wire [ PORTS*ROW_W-1:0] xf_rd_row;
  wire [PORTS*BANK_W-1:0] xf_wr_bank;
  wire [ PORTS*ROW_W-1:0] xf_wr_row;
  wire [ BEAT*BANK_W-1:0] ld_bank;
  wire [ BEAT*BANK_W-1:0] ul_bank;
  wire [       ROW_W-1:0] ld_row = ld_beat[LOG_N_MAX-3:BANK_W-2];
  wire [       ROW_W-1:0] ul_row = ul_beat[LOG_N_MAX-3:BANK_W-2];

  genvar port;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      assign xf_rd_bank[port*BANK_W+:BANK_W] = bank_of(xf_rd_addr[port*LOG_N_MAX+:LOG_N_MAX]);
      assign xf_rd_row[port*ROW_W+:ROW_W]    = xf_rd_addr[port*LOG_N_MAX+BANK_W+:ROW_W];
      assign xf_wr_bank[port*BANK_W+:BANK_W] = bank_of(xf_wr_addr[port*LOG_N_MAX+:LOG_N_MAX]);
      assign xf_wr_row[port*ROW_W+:ROW_W]    = xf_wr_addr[port*LOG_N_MAX+BANK_W+:ROW_W];
    end

    for (port = 0; port < BEAT; port = port + 1) begin : g_beat
      localparam [1:0] WORD = port;
      assign ld_bank[port*BANK_W+:BANK_W] = bank_of({ld_beat, WORD});
      assign ul_bank[port*BANK_W+:BANK_W] = bank_of({ul_beat, WORD});
    end
  endgenerate

  // requests routed to banks
  reg     [      BANKS-1:0] xf_rd_hit;
  reg     [BANKS*ROW_W-1:0] xf_rd_bank_row;
  reg     [      BANKS-1:0] xf_wr_hit;
  reg     [BANKS*ROW_W-1:0] xf_wr_bank_row;
  reg     [BANKS*RES_W-1:0] xf_wr_bank_data;
  reg     [      BANKS-1:0] ld_hit;
  reg     [BANKS*RES_W-1:0] ld_bank_data;
  reg     [      BANKS-1:0] ul_hit;

  integer                   bank;
  integer                   index;

  always @* begin
    xf_rd_hit       = {BANKS{1'b0}};
    xf_rd_bank_row  = {(BANKS * ROW_W) {1'b0}};
    xf_wr_hit       = {BANKS{1'b0}};
    xf_wr_bank_row  = {(BANKS * ROW_W) {1'b0}};
    xf_wr_bank_data = {(BANKS * RES_W) {1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (index = 0; index < PORTS; index = index + 1) begin
        if (xf_rd_en && xf_rd_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          xf_rd_hit[bank] = 1'b1;
          xf_rd_bank_row[bank*ROW_W+:ROW_W] = xf_rd_bank_row[bank*ROW_W+:ROW_W]
                                            | xf_rd_row[index*ROW_W+:ROW_W];
        end
        if (xf_wr_en && xf_wr_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          xf_wr_hit[bank] = 1'b1;
          xf_wr_bank_row[bank*ROW_W+:ROW_W] = xf_wr_bank_row[bank*ROW_W+:ROW_W]
                                            | xf_wr_row[index*ROW_W+:ROW_W];
          xf_wr_bank_data[bank*RES_W+:RES_W] = xf_wr_bank_data[bank*RES_W+:RES_W]
                                             | xf_wr_data[index*RES_W+:RES_W];
        end
      end
    end
  end

  always @* begin
    ld_hit       = {BANKS{1'b0}};
    ld_bank_data = {(BANKS * RES_W) {1'b0}};
    ul_hit       = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (index = 0; index < BEAT; index = index + 1) begin
        if (ld_en && ld_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          ld_hit[bank] = 1'b1;
          ld_bank_data[bank*RES_W+:RES_W] = ld_bank_data[bank*RES_W+:RES_W]
                                          | ld_data[index*RES_W+:RES_W];
        end
        if (ul_en && ul_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          ul_hit[bank] = 1'b1;
        end
      end
    end
  end

  // banks of both halves; the transform and the load or unload always use different halves
  wire [2*BANKS*RES_W-1:0] ram_rd_data;

  genvar half;
  genvar slot;

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      for (slot = 0; slot < BANKS; slot = slot + 1) begin : g_bank
        reg              rd_en_reg;
        reg  [ROW_W-1:0] rd_row_reg;
        reg              wr_en_reg;
        reg  [ROW_W-1:0] wr_row_reg;
        reg  [RES_W-1:0] wr_data_reg;

        wire             xf_rd_sel = xf_rd_hit[slot] && (xf_rd_half == half);
        wire             xf_wr_sel = xf_wr_hit[slot] && (xf_wr_half == half);
        wire             ul_sel = ul_hit[slot] && (ul_half == half);
        wire             ld_sel = ld_hit[slot] && (ld_half == half);

        always @(posedge clk) begin
          if (!rst_n || stop) begin
            rd_en_reg <= 1'b0;
            wr_en_reg <= 1'b0;
          end else begin
            rd_en_reg <= xf_rd_sel || ul_sel;
            wr_en_reg <= xf_wr_sel || ld_sel;
          end
        end

        always @(posedge clk) begin
          rd_row_reg <= xf_rd_sel ? xf_rd_bank_row[slot*ROW_W+:ROW_W] : ul_row;
          wr_row_reg <= xf_wr_sel ? xf_wr_bank_row[slot*ROW_W+:ROW_W] : ld_row;
          wr_data_reg <= xf_wr_sel ? xf_wr_bank_data[slot*RES_W+:RES_W]
                                   : ld_bank_data[slot*RES_W+:RES_W];
        end

        frs_ram_1r1w #(
            .WIDTH (RES_W),
            .DEPTH (DEPTH),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en_reg),
            .wr_addr(wr_row_reg),
            .wr_data(wr_data_reg),
            .rd_en  (rd_en_reg),
            .rd_addr(rd_row_reg),
            .rd_data(ram_rd_data[(half*BANKS+slot)*RES_W+:RES_W])
        );
      end
    end
  endgenerate

  // read return, three cycles after the request
  reg                    xf_half_d1_reg;
  reg                    xf_half_d2_reg;
  reg [PORTS*BANK_W-1:0] xf_bank_d1_reg;
  reg [PORTS*BANK_W-1:0] xf_bank_d2_reg;
  reg                    ul_half_d1_reg;
  reg                    ul_half_d2_reg;
  reg [ BEAT*BANK_W-1:0] ul_bank_d1_reg;
  reg [ BEAT*BANK_W-1:0] ul_bank_d2_reg;
  reg [ PORTS*RES_W-1:0] xf_rd_data_reg;
  reg [  BEAT*RES_W-1:0] ul_data_reg;

  always @(posedge clk) begin
    xf_half_d1_reg <= xf_rd_half;
    xf_half_d2_reg <= xf_half_d1_reg;
    xf_bank_d1_reg <= xf_rd_bank;
    xf_bank_d2_reg <= xf_bank_d1_reg;
    ul_half_d1_reg <= ul_half;
    ul_half_d2_reg <= ul_half_d1_reg;
    ul_bank_d1_reg <= ul_bank;
    ul_bank_d2_reg <= ul_bank_d1_reg;
  end

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_xf_ret
      wire [BANK_W-1:0] src = xf_bank_d2_reg[port*BANK_W+:BANK_W];

      always @(posedge clk) begin
        xf_rd_data_reg[port*RES_W+:RES_W] <= ram_rd_data[{xf_half_d2_reg, src}*RES_W+:RES_W];
      end
    end

    for (port = 0; port < BEAT; port = port + 1) begin : g_ul_ret
      wire [BANK_W-1:0] src = ul_bank_d2_reg[port*BANK_W+:BANK_W];

      always @(posedge clk) begin
        ul_data_reg[port*RES_W+:RES_W] <= ram_rd_data[{ul_half_d2_reg, src}*RES_W+:RES_W];
      end
    end
  endgenerate

  assign xf_rd_data = xf_rd_data_reg;
  assign ul_data    = ul_data_reg;

endmodule
