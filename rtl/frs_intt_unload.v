`include "frs_defs.vh"

module frs_intt_unload #(
    parameter LOG_N_MAX = 16
) (
    input                    clk,
    input                    rst_n,
    input                    flush,
    input  [`FRS_LOGN_W-1:0] log_n,
    input                    ul_start,
    input                    ul_half,
    output                   ul_busy,
    output [    LOG_N_MAX:0] ul_count,
    output                   ul_valid,
    input                    ul_ready,
    output [       4*36-1:0] ul_data,
    output                   rd_en,
    output                   rd_half,
    output [  LOG_N_MAX-1:0] rd_addr,
    input                    rd_valid,
    input  [       4*36-1:0] rd_data
);

  localparam BEAT = `FRS_BEAT_WORDS;
  localparam BEAT_W = BEAT * `FRS_RES_W;
  localparam COUNT_W = LOG_N_MAX + 1;
  localparam DEPTH = 8;
  localparam LEVEL_W = 4;

  // the read pipeline of the buffer holds at most three beats
  localparam INFLIGHT_W = 2;

  reg                   busy_reg;
  reg                   half_reg;
  reg  [   COUNT_W-1:0] words_reg;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COUNT_W-1:0] sent_reg;
  reg  [INFLIGHT_W-1:0] inflight_reg;

  // the level check before each read keeps the FIFO from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  fifo_empty;
  wire [   LEVEL_W-1:0] fifo_level;
  wire                  fifo_rst_n = rst_n && !flush;

  localparam [COUNT_W-1:0] BEAT_WORDS = BEAT;
  localparam [LEVEL_W:0] DEPTH_LEVEL = DEPTH;

  wire start = ul_start && !busy_reg;
  wire room = ({1'b0, fifo_level} + {{(LEVEL_W - INFLIGHT_W + 1) {1'b0}}, inflight_reg}) < DEPTH_LEVEL;
  wire issue = busy_reg && (count_reg != words_reg) && room;
  wire pop = ul_valid && ul_ready;
  wire last_pop = pop && (sent_reg + BEAT_WORDS == words_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg     <= 1'b0;
      count_reg    <= {COUNT_W{1'b0}};
      sent_reg     <= {COUNT_W{1'b0}};
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= {COUNT_W{1'b0}};
        sent_reg  <= {COUNT_W{1'b0}};
      end else begin
        if (last_pop) begin
          busy_reg <= 1'b0;
        end
        if (issue) begin
          count_reg <= count_reg + BEAT_WORDS;
        end
        if (pop) begin
          sent_reg <= sent_reg + BEAT_WORDS;
        end
      end
      if (issue && !rd_valid) begin
        inflight_reg <= inflight_reg + 1'b1;
      end else if (!issue && rd_valid) begin
        inflight_reg <= inflight_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      half_reg  <= ul_half;
      words_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1} << log_n;
    end
  end

  frs_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH),
      .CNT_W(LEVEL_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (rd_valid),
      .push_data(rd_data),
      .full     (fifo_full),
      .pop      (pop),
      .pop_data (ul_data),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  assign ul_busy  = busy_reg;
  assign ul_count = count_reg;
  assign ul_valid = !fifo_empty && !flush;
  assign rd_en    = issue;
  assign rd_half  = half_reg;
  assign rd_addr  = count_reg[LOG_N_MAX-1:0];

endmodule
