`include "frs_defs.vh"

module frs_poly_buf #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                           clk,
    input                           rst_n,
    input                           flush,
    input                           xf_half,
    input                           xf_rd_en,
    input  [2*NUM_BF*LOG_N_MAX-1:0] xf_rd_addr,
    output [       2*NUM_BF*36-1:0] xf_rd_data,
    input                           xf_wr_en,
    input  [2*NUM_BF*LOG_N_MAX-1:0] xf_wr_addr,
    input  [       2*NUM_BF*36-1:0] xf_wr_data,
    input                           ld_valid,
    input                           ld_half,
    input  [         LOG_N_MAX-1:0] ld_addr,
    input  [              4*36-1:0] ld_data,
    input                           ul_rd_en,
    input                           ul_half,
    input  [         LOG_N_MAX-1:0] ul_rd_addr,
    output                          ul_rd_valid,
    output [              4*36-1:0] ul_rd_data
);

  localparam WORD_W = `FRS_RES_W;
  localparam BEAT = `FRS_BEAT_WORDS;
  localparam PORTS = 2 * NUM_BF;
  localparam LANE_LOG = $clog2(NUM_BF);
  localparam BANK_W = LANE_LOG + 2;
  localparam BANKS = 4 * NUM_BF;
  localparam ROW_W = LOG_N_MAX - BANK_W;
  localparam DEPTH = 1 << ROW_W;

  // bank mapping
  // bit LANE_LOG of the bank index is flipped by the parity of the row, which keeps the
  // two partners of every butterfly apart in the stages where their distance is a row bit
  function [BANK_W-1:0] bank_of;
    input [LOG_N_MAX-1:0] addr;
    begin
      bank_of = addr[BANK_W-1:0] ^ ({{(BANK_W - 1) {1'b0}}, ^addr[LOG_N_MAX-1:BANK_W]} << LANE_LOG);
    end
  endfunction

  // per-port bank and row
  wire [PORTS*BANK_W-1:0] xf_rd_bank;
  wire [ PORTS*ROW_W-1:0] xf_rd_row;
  wire [PORTS*BANK_W-1:0] xf_wr_bank;
  wire [ PORTS*ROW_W-1:0] xf_wr_row;
  wire [ BEAT*BANK_W-1:0] ld_bank;
  wire [  BEAT*ROW_W-1:0] ld_row;
  wire [ BEAT*BANK_W-1:0] ul_bank;
  wire [  BEAT*ROW_W-1:0] ul_row;

  genvar port;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      assign xf_rd_bank[port*BANK_W+:BANK_W] = bank_of(xf_rd_addr[port*LOG_N_MAX+:LOG_N_MAX]);
      assign xf_rd_row[port*ROW_W+:ROW_W]    = xf_rd_addr[port*LOG_N_MAX+BANK_W+:ROW_W];
      assign xf_wr_bank[port*BANK_W+:BANK_W] = bank_of(xf_wr_addr[port*LOG_N_MAX+:LOG_N_MAX]);
      assign xf_wr_row[port*ROW_W+:ROW_W]    = xf_wr_addr[port*LOG_N_MAX+BANK_W+:ROW_W];
    end

    for (port = 0; port < BEAT; port = port + 1) begin : g_beat
      localparam [LOG_N_MAX-1:0] OFFSET = port;
      wire [LOG_N_MAX-1:0] ld_word = ld_addr + OFFSET;
      wire [LOG_N_MAX-1:0] ul_word = ul_rd_addr + OFFSET;
      assign ld_bank[port*BANK_W+:BANK_W] = bank_of(ld_word);
      assign ld_row[port*ROW_W+:ROW_W]    = ld_word[LOG_N_MAX-1:BANK_W];
      assign ul_bank[port*BANK_W+:BANK_W] = bank_of(ul_word);
      assign ul_row[port*ROW_W+:ROW_W]    = ul_word[LOG_N_MAX-1:BANK_W];
    end
  endgenerate

  // route requests to banks
  reg     [       BANKS-1:0] xf_rd_hit;
  reg     [ BANKS*ROW_W-1:0] xf_rd_bank_row;
  reg     [       BANKS-1:0] xf_wr_hit;
  reg     [ BANKS*ROW_W-1:0] xf_wr_bank_row;
  reg     [BANKS*WORD_W-1:0] xf_wr_bank_data;
  reg     [       BANKS-1:0] ld_hit;
  reg     [ BANKS*ROW_W-1:0] ld_bank_row;
  reg     [BANKS*WORD_W-1:0] ld_bank_data;
  reg     [       BANKS-1:0] ul_hit;
  reg     [ BANKS*ROW_W-1:0] ul_bank_row;

  integer                    bank;
  integer                    index;

  always @* begin
    xf_rd_hit       = {BANKS{1'b0}};
    xf_rd_bank_row  = {(BANKS * ROW_W) {1'b0}};
    xf_wr_hit       = {BANKS{1'b0}};
    xf_wr_bank_row  = {(BANKS * ROW_W) {1'b0}};
    xf_wr_bank_data = {(BANKS * WORD_W) {1'b0}};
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
          xf_wr_bank_data[bank*WORD_W+:WORD_W] = xf_wr_bank_data[bank*WORD_W+:WORD_W]
                                               | xf_wr_data[index*WORD_W+:WORD_W];
        end
      end
    end
  end

  always @* begin
    ld_hit       = {BANKS{1'b0}};
    ld_bank_row  = {(BANKS * ROW_W) {1'b0}};
    ld_bank_data = {(BANKS * WORD_W) {1'b0}};
    ul_hit       = {BANKS{1'b0}};
    ul_bank_row  = {(BANKS * ROW_W) {1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (index = 0; index < BEAT; index = index + 1) begin
        if (ld_valid && ld_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          ld_hit[bank] = 1'b1;
          ld_bank_row[bank*ROW_W+:ROW_W] = ld_bank_row[bank*ROW_W+:ROW_W]
                                         | ld_row[index*ROW_W+:ROW_W];
          ld_bank_data[bank*WORD_W+:WORD_W] = ld_bank_data[bank*WORD_W+:WORD_W]
                                            | ld_data[index*WORD_W+:WORD_W];
        end
        if (ul_rd_en && ul_bank[index*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          ul_hit[bank] = 1'b1;
          ul_bank_row[bank*ROW_W+:ROW_W] = ul_bank_row[bank*ROW_W+:ROW_W]
                                         | ul_row[index*ROW_W+:ROW_W];
        end
      end
    end
  end

  // banks of both halves
  wire [2*BANKS*WORD_W-1:0] ram_rd_data;

  genvar half;
  genvar slot;

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      for (slot = 0; slot < BANKS; slot = slot + 1) begin : g_bank
        reg               rd_en_reg;
        reg  [ ROW_W-1:0] rd_row_reg;
        reg               wr_en_reg;
        reg  [ ROW_W-1:0] wr_row_reg;
        reg  [WORD_W-1:0] wr_data_reg;

        wire              xf_rd_sel = xf_rd_hit[slot] && (xf_half == half);
        wire              xf_wr_sel = xf_wr_hit[slot] && (xf_half == half);

        always @(posedge clk) begin
          if (!rst_n || flush) begin
            rd_en_reg <= 1'b0;
            wr_en_reg <= 1'b0;
          end else begin
            rd_en_reg <= xf_rd_sel || (ul_hit[slot] && (ul_half == half));
            wr_en_reg <= xf_wr_sel || (ld_hit[slot] && (ld_half == half));
          end
        end

        always @(posedge clk) begin
          rd_row_reg  <= xf_rd_sel ? xf_rd_bank_row[slot*ROW_W+:ROW_W] : ul_bank_row[slot*ROW_W+:ROW_W];
          wr_row_reg  <= xf_wr_sel ? xf_wr_bank_row[slot*ROW_W+:ROW_W] : ld_bank_row[slot*ROW_W+:ROW_W];
          wr_data_reg <= xf_wr_sel ? xf_wr_bank_data[slot*WORD_W+:WORD_W]
                                   : ld_bank_data[slot*WORD_W+:WORD_W];
        end

        frs_ram_1r1w #(
            .WIDTH (WORD_W),
            .DEPTH (DEPTH),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en_reg),
            .wr_addr(wr_row_reg),
            .wr_data(wr_data_reg),
            .rd_en  (rd_en_reg),
            .rd_addr(rd_row_reg),
            .rd_data(ram_rd_data[(half*BANKS+slot)*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // read return, two cycles after the request
  reg                    xf_half_d1_reg;
  reg                    xf_half_d2_reg;
  reg [PORTS*BANK_W-1:0] xf_bank_d1_reg;
  reg [PORTS*BANK_W-1:0] xf_bank_d2_reg;
  reg                    ul_half_d1_reg;
  reg                    ul_half_d2_reg;
  reg [ BEAT*BANK_W-1:0] ul_bank_d1_reg;
  reg [ BEAT*BANK_W-1:0] ul_bank_d2_reg;
  reg [             2:0] ul_valid_reg;
  reg [PORTS*WORD_W-1:0] xf_rd_data_reg;
  reg [ BEAT*WORD_W-1:0] ul_rd_data_reg;

  always @(posedge clk) begin
    xf_half_d1_reg <= xf_half;
    xf_half_d2_reg <= xf_half_d1_reg;
    xf_bank_d1_reg <= xf_rd_bank;
    xf_bank_d2_reg <= xf_bank_d1_reg;
    ul_half_d1_reg <= ul_half;
    ul_half_d2_reg <= ul_half_d1_reg;
    ul_bank_d1_reg <= ul_bank;
    ul_bank_d2_reg <= ul_bank_d1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ul_valid_reg <= 3'b000;
    end else begin
      ul_valid_reg <= {ul_valid_reg[1:0], ul_rd_en};
    end
  end

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_xf_ret
      wire [BANK_W-1:0] src = xf_bank_d2_reg[port*BANK_W+:BANK_W];

      always @(posedge clk) begin
        xf_rd_data_reg[port*WORD_W+:WORD_W] <= ram_rd_data[{xf_half_d2_reg, src}*WORD_W+:WORD_W];
      end
    end

    for (port = 0; port < BEAT; port = port + 1) begin : g_ul_ret
      wire [BANK_W-1:0] src = ul_bank_d2_reg[port*BANK_W+:BANK_W];

      always @(posedge clk) begin
        ul_rd_data_reg[port*WORD_W+:WORD_W] <= ram_rd_data[{ul_half_d2_reg, src}*WORD_W+:WORD_W];
      end
    end
  endgenerate

  assign xf_rd_data  = xf_rd_data_reg;
  assign ul_rd_valid = ul_valid_reg[2];
  assign ul_rd_data  = ul_rd_data_reg;

endmodule
