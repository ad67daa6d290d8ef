`include "frs_defs.vh"

module frs_poly_buf_chk #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                                   clk,
    input                                   rst_n,
    input                                   flush,
    input                                   xf_half,
    input                                   xf_rd_en,
    input [         2*NUM_BF*LOG_N_MAX-1:0] xf_rd_addr,
    input                                   xf_wr_en,
    input [         2*NUM_BF*LOG_N_MAX-1:0] xf_wr_addr,
    input                                   ld_valid,
    input                                   ld_half,
    input [                  LOG_N_MAX-1:0] ld_addr,
    input                                   ul_rd_en,
    input                                   ul_half,
    input [                  LOG_N_MAX-1:0] ul_rd_addr,
    input [2*NUM_BF*($clog2(NUM_BF)+2)-1:0] xf_rd_bank,
    input [2*NUM_BF*($clog2(NUM_BF)+2)-1:0] xf_wr_bank,
    input [       4*($clog2(NUM_BF)+2)-1:0] ld_bank,
    input [       4*($clog2(NUM_BF)+2)-1:0] ul_bank,
    input [                   4*NUM_BF-1:0] xf_rd_hit,
    input [                   4*NUM_BF-1:0] xf_wr_hit
);

  localparam PORTS = 2 * NUM_BF;
  localparam BANK_W = $clog2(NUM_BF) + 2;
  localparam WORDS = 1 << LOG_N_MAX;

  function automatic bit distinct(input logic [PORTS*BANK_W-1:0] banks, input int count);
    for (int a = 0; a < count; a++) begin
      for (int b = a + 1; b < count; b++) begin
        if (banks[a*BANK_W+:BANK_W] == banks[b*BANK_W+:BANK_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // one access a cycle to every bank of a half, on each port
  a_xf_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) xf_rd_en |-> distinct(xf_rd_bank, PORTS))
  else $error("poly_buf: two transform reads hit one bank");

  a_xf_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n) xf_wr_en |-> distinct(xf_wr_bank, PORTS))
  else $error("poly_buf: two transform writes hit one bank");

  a_load_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> distinct(
      {{(PORTS * BANK_W - 4 * BANK_W) {1'b0}}, ld_bank}, 4
  ))
  else $error("poly_buf: a load beat hits one bank twice");

  a_unload_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ul_rd_en |-> distinct(
      {{(PORTS * BANK_W - 4 * BANK_W) {1'b0}}, ul_bank}, 4
  ))
  else $error("poly_buf: an unload beat hits one bank twice");

  // so no request is merged with another on its way to the banks
  a_read_spread :
  assert property (@(posedge clk) disable iff (!rst_n) xf_rd_en |-> $countones(xf_rd_hit) == PORTS)
  else $error("poly_buf: transform reads reach fewer banks than ports");

  a_write_spread :
  assert property (@(posedge clk) disable iff (!rst_n) xf_wr_en |-> $countones(xf_wr_hit) == PORTS)
  else $error("poly_buf: transform writes reach fewer banks than ports");

  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (xf_rd_en && ul_rd_en) |-> (xf_half != ul_half))
  else $error("poly_buf: transform and unload read the same half");

  a_write_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (xf_wr_en && ld_valid) |-> (xf_half != ld_half))
  else $error("poly_buf: transform and load write the same half");

  // word state: read by the transform and not yet written back, and written by the
  // transform and not yet unloaded
  bit in_flight[2][WORDS];
  bit unread[2][WORDS];
  int hazards = 0;
  int overwrites = 0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int h = 0; h < 2; h++) begin
        for (int w = 0; w < WORDS; w++) begin
          in_flight[h][w] = 1'b0;
          unread[h][w] = 1'b0;
        end
      end
    end else begin
      if (ld_valid) begin
        for (int k = 0; k < 4; k++) begin
          automatic int w = int'(ld_addr) + k;
          if (w < WORDS && unread[ld_half][w]) begin
            overwrites++;
            $error("poly_buf: load writes word %0d of half %0d before the unload has read it", w,
                   ld_half);
          end
        end
      end
      if (ul_rd_en) begin
        for (int k = 0; k < 4; k++) begin
          automatic int w = int'(ul_rd_addr) + k;
          if (w < WORDS) begin
            unread[ul_half][w] = 1'b0;
          end
        end
      end
      if (xf_rd_en) begin
        for (int p = 0; p < PORTS; p++) begin
          automatic int w = int'(xf_rd_addr[p*LOG_N_MAX+:LOG_N_MAX]);
          if (in_flight[xf_half][w]) begin
            hazards++;
            $error("poly_buf: transform reads word %0d before its previous write", w);
          end
        end
      end
      if (xf_wr_en) begin
        for (int p = 0; p < PORTS; p++) begin
          automatic int w = int'(xf_wr_addr[p*LOG_N_MAX+:LOG_N_MAX]);
          if (!in_flight[xf_half][w]) begin
            hazards++;
            $error("poly_buf: transform writes word %0d that it has not read", w);
          end
          in_flight[xf_half][w] = 1'b0;
          unread[xf_half][w] = 1'b1;
        end
      end
      if (xf_rd_en) begin
        for (int p = 0; p < PORTS; p++) begin
          in_flight[xf_half][int'(xf_rd_addr[p*LOG_N_MAX+:LOG_N_MAX])] = 1'b1;
        end
      end
    end
  end

endmodule

bind frs_poly_buf frs_poly_buf_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .NUM_BF   (NUM_BF)
) u_poly_buf_chk (.*);
