`include "frs_defs.vh"

module banks_props #(
    parameter LOG_N_MAX = 10,
    parameter NUM_BF    = 2
) (
    input                                clk,
    input                                rst_n,
    input [             `FRS_LOGN_W-1:0] rd_stage,
    input [LOG_N_MAX-2-$clog2(NUM_BF):0] rd_group,
    input [             `FRS_LOGN_W-1:0] wr_stage,
    input [LOG_N_MAX-2-$clog2(NUM_BF):0] wr_group,
    input                                ld_valid,
    input [               LOG_N_MAX-1:0] ld_addr,
    input                                ul_rd_en,
    input [               LOG_N_MAX-1:0] ul_rd_addr,
    input                                xf_half,
    input                                ld_half,
    input                                ul_half
);

  localparam PORTS = 2 * NUM_BF;
  localparam BANK_W = $clog2(NUM_BF) + 2;

  wire [PORTS*LOG_N_MAX-1:0] rd_addr;
  wire [PORTS*LOG_N_MAX-1:0] wr_addr;

  // the transform controller runs stages 0 to log N - 1, and beats are four words aligned
  always @* begin
    assume (rd_stage < LOG_N_MAX);
    assume (wr_stage < LOG_N_MAX);
    assume (ld_addr[1:0] == 2'd0);
    assume (ul_rd_addr[1:0] == 2'd0);
  end

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_agen_rd (
      .stage(rd_stage),
      .group(rd_group),
      .addr (rd_addr)
  );

  frs_intt_agen #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_agen_wr (
      .stage(wr_stage),
      .group(wr_group),
      .addr (wr_addr)
  );

  frs_poly_buf #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .xf_half    (xf_half),
      .xf_rd_en   (1'b1),
      .xf_rd_addr (rd_addr),
      .xf_rd_data (),
      .xf_wr_en   (1'b1),
      .xf_wr_addr (wr_addr),
      .xf_wr_data ({(PORTS * 36) {1'b0}}),
      .ld_valid   (ld_valid),
      .ld_half    (ld_half),
      .ld_addr    (ld_addr),
      .ld_data    ({(4 * 36) {1'b0}}),
      .ul_rd_en   (ul_rd_en),
      .ul_half    (ul_half),
      .ul_rd_addr (ul_rd_addr),
      .ul_rd_valid(),
      .ul_rd_data ()
  );

  wire [PORTS*BANK_W-1:0] rd_bank = u_buf.xf_rd_bank;
  wire [PORTS*BANK_W-1:0] wr_bank = u_buf.xf_wr_bank;
  wire [4*BANK_W-1:0] ld_bank = u_buf.ld_bank;
  wire [4*BANK_W-1:0] ul_bank = u_buf.ul_bank;

  // every pair of requests of one cycle goes to two banks
  genvar a;
  genvar b;
  generate
    for (a = 0; a < PORTS; a = a + 1) begin : g_a
      for (b = a + 1; b < PORTS; b = b + 1) begin : g_b
        a_read :
        assert property (@(posedge clk) rd_bank[a*BANK_W+:BANK_W] != rd_bank[b*BANK_W+:BANK_W]);

        a_write :
        assert property (@(posedge clk) wr_bank[a*BANK_W+:BANK_W] != wr_bank[b*BANK_W+:BANK_W]);
      end
    end

    for (a = 0; a < 4; a = a + 1) begin : g_beat_a
      for (b = a + 1; b < 4; b = b + 1) begin : g_beat_b
        a_load :
        assert property (@(posedge clk) ld_bank[a*BANK_W+:BANK_W] != ld_bank[b*BANK_W+:BANK_W]);

        a_unload :
        assert property (@(posedge clk) ul_bank[a*BANK_W+:BANK_W] != ul_bank[b*BANK_W+:BANK_W]);
      end
    end
  endgenerate

  // the bank enables show one request per bank, so no request is merged with another
  wire [4*NUM_BF-1:0] rd_hit = u_buf.xf_rd_hit;
  wire [4*NUM_BF-1:0] wr_hit = u_buf.xf_wr_hit;

  a_read_spread :
  assert property (@(posedge clk) $countones(rd_hit) == PORTS);

  a_write_spread :
  assert property (@(posedge clk) $countones(wr_hit) == PORTS);

  c_last_stage :
  cover property (@(posedge clk) rd_stage == LOG_N_MAX - 1 && rd_group != 0);

endmodule
