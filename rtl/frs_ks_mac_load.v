`include "frs_ks_defs.vh"

module frs_ks_mac_load #(
    parameter LOG_N_MAX = 16
) (
    input                         clk,
    input                         rst_n,
    input                         clear,
    input                         stop,
    input  [       LOG_N_MAX-3:0] quad_max,
    input                         pair_push,
    input  [                 1:0] pair_a0,
    input  [                 1:0] pair_a1,
    output                        rd_valid,
    output [                 1:0] rd_id,
    output [       LOG_N_MAX-3:0] rd_addr,
    input  [3*`FRS_KS_QUAD_W-1:0] cap_data,
    output                        acc_valid,
    input                         acc_ready,
    output [  `FRS_KS_QUAD_W-1:0] acc_data,
    output                        free_valid,
    output [                 1:0] free_id,
    output                        load_idle
);

  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam QW = LOG_N_MAX - 2;
  localparam ID_W = 2;

  // read request to the captured word, three cycles
  localparam RD_LAT = 3;

  localparam PAIR_DEPTH = 2;
  localparam PAIR_CNT_W = 2;
  localparam BUF_DEPTH = 8;
  localparam BUF_CNT_W = 4;
  localparam [BUF_CNT_W-1:0] BUF_SPACE = BUF_DEPTH;

  // buffer entry
  localparam B_DATA = 0;
  localparam B_ID = QUAD_W;
  localparam B_LAST = B_ID + ID_W;
  localparam BUF_W = B_LAST + 1;

  wire fifo_rst_n = rst_n && !clear;

  // pairs whose last product is written, in completion order
  wire [2*ID_W-1:0] pair_head;
  wire pair_full;
  wire pair_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_CNT_W-1:0] pair_level;
  wire unused_pair_full = pair_full;
  /* verilator lint_on UNUSEDSIGNAL */

  reg part_reg;
  reg [QW-1:0] word_reg;

  wire word_last = (word_reg == quad_max);
  wire [BUF_CNT_W-1:0] buf_level;
  wire buf_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire buf_full;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [RD_LAT-1:0] pipe_valid_reg;
  reg [ID_W*RD_LAT-1:0] pipe_id_reg;
  reg [RD_LAT-1:0] pipe_last_reg;

  wire [BUF_CNT_W-1:0] in_flight = {{(BUF_CNT_W - 2) {1'b0}}, pipe_valid_reg[0]}
                                 + {{(BUF_CNT_W - 2) {1'b0}}, pipe_valid_reg[1]}
                                 + {{(BUF_CNT_W - 2) {1'b0}}, pipe_valid_reg[2]};
  wire room = (buf_level + in_flight) < BUF_SPACE;

  wire [ID_W-1:0] head_id = part_reg ? pair_head[2*ID_W-1:ID_W] : pair_head[ID_W-1:0];
  wire request = !pair_empty && room && !clear;
  wire pair_pop = request && word_last && part_reg;

  frs_fifo #(
      .WIDTH(2 * ID_W),
      .DEPTH(PAIR_DEPTH),
      .CNT_W(PAIR_CNT_W)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (pair_push),
      .push_data({pair_a1, pair_a0}),
      .full     (pair_full),
      .pop      (pair_pop),
      .pop_data (pair_head),
      .empty    (pair_empty),
      .level    (pair_level)
  );

  // word and part cursor
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      part_reg <= 1'b0;
      word_reg <= {QW{1'b0}};
    end else if (request) begin
      if (word_last) begin
        word_reg <= {QW{1'b0}};
        part_reg <= !part_reg;
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  assign rd_valid = request;
  assign rd_id    = head_id;
  assign rd_addr  = word_reg;

  // requests in flight
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pipe_valid_reg <= {RD_LAT{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[RD_LAT-2:0], request};
    end
  end

  always @(posedge clk) begin
    pipe_id_reg   <= {pipe_id_reg[ID_W*(RD_LAT-1)-1:0], head_id};
    pipe_last_reg <= {pipe_last_reg[RD_LAT-2:0], word_last && request};
  end

  wire [  ID_W-1:0] cap_id = pipe_id_reg[ID_W*(RD_LAT-1)+:ID_W];
  reg  [QUAD_W-1:0] cap_word;

  always @(*) begin
    case (cap_id)
      2'd1: cap_word = cap_data[QUAD_W+:QUAD_W];
      2'd2: cap_word = cap_data[2*QUAD_W+:QUAD_W];
      default: cap_word = cap_data[0+:QUAD_W];
    endcase
  end

  // quads waiting for the transform unit
  wire [BUF_W-1:0] buf_head;
  wire buf_pop = acc_valid && acc_ready;

  frs_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(BUF_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_buf_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (pipe_valid_reg[RD_LAT-1]),
      .push_data({pipe_last_reg[RD_LAT-1], cap_id, cap_word}),
      .full     (buf_full),
      .pop      (buf_pop),
      .pop_data (buf_head),
      .empty    (buf_empty),
      .level    (buf_level)
  );

  assign acc_valid  = !buf_empty && !stop;
  assign acc_data   = buf_head[B_DATA+:QUAD_W];
  assign free_valid = buf_pop && buf_head[B_LAST];
  assign free_id    = buf_head[B_ID+:ID_W];
  assign load_idle  = pair_empty && (pipe_valid_reg == {RD_LAT{1'b0}}) && buf_empty;

endmodule
