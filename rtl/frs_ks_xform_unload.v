`include "frs_ks_defs.vh"

module frs_ks_xform_unload #(
    parameter LOG_N_MAX = 16
) (
    input                       clk,
    input                       rst_n,
    input                       stop,
    input                       start,
    output                      ready,
    input                       start_half,
    input                       start_dst,
    input  [`FRS_KS_AXI_AW-1:0] start_addr,
    input  [`FRS_KS_AREA_W-1:0] start_area,
    input  [`FRS_KS_STEP_W-1:0] start_step,
    input  [`FRS_KS_LOGN_W-1:0] start_log_n,
    output                      reading,
    output                      half,
    output [     LOG_N_MAX-2:0] issued,
    output                      read_end,
    output                      buf_en,
    output [     LOG_N_MAX-3:0] buf_beat,
    input  [`FRS_KS_QUAD_W-1:0] buf_data,
    output                      wr_valid,
    input                       wr_ready,
    output [  `FRS_KS_WC_W-1:0] wr_cmd,
    output                      wdata_valid,
    input                       wdata_ready,
    output [`FRS_KS_AXI_DW-1:0] wdata,
    output                      mac_valid,
    input                       mac_ready,
    output [`FRS_KS_QUAD_W-1:0] mac_data,
    output                      idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam BEATS_W = `FRS_KS_BEATS_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam BEAT_W = LOG_N_MAX - 2;
  localparam CNT_W = LOG_N_MAX - 1;
  localparam WORD_W = DW / `FRS_KS_BEAT_WORDS;
  localparam BUF_LAT = 3;
  localparam OUT_DEPTH = 8;
  localparam OUT_CNT_W = 4;
  localparam OUT_W = QUAD_W + 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CMD = 2'd1;
  localparam [1:0] ST_READ = 2'd2;

  reg [1:0] state_reg;
  reg half_reg;
  reg dst_reg;
  reg [AW-1:0] addr_reg;
  reg [`FRS_KS_AREA_W-1:0] area_reg;
  reg [`FRS_KS_STEP_W-1:0] step_reg;
  reg [BEATS_W-1:0] beats_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_last_reg;
  reg [CNT_W-1:0] issued_reg;
  reg [BUF_LAT-1:0] pipe_valid_reg;
  reg [BUF_LAT-1:0] pipe_dst_reg;

  // the read credit stands in for the full flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_empty;
  wire [OUT_CNT_W-1:0] out_level;
  wire [OUT_W-1:0] out_head;
  wire out_rst_n = rst_n && !stop;

  // the read credit keeps the output queue from overflowing
  wire [OUT_CNT_W:0] out_claimed = {1'b0, out_level} + pipe_valid_reg[0] + pipe_valid_reg[1] +
      pipe_valid_reg[2];
  wire rd_go = (state_reg == ST_READ) && (out_claimed < OUT_DEPTH) && !stop;
  wire rd_last = rd_go && (beat_reg == beat_last_reg);
  wire accept = start && ready;

  assign ready = (state_reg == ST_IDLE) && !stop;

  localparam [LOGN_W-1:0] BEAT_SHIFT = 2;

  wire [LOGN_W-1:0] beat_log = start_log_n - BEAT_SHIFT;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg  <= ST_IDLE;
      beat_reg   <= {BEAT_W{1'b0}};
      issued_reg <= {CNT_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg  <= (start_dst == `FRS_KS_UL_MEM) ? ST_CMD : ST_READ;
            beat_reg   <= {BEAT_W{1'b0}};
            issued_reg <= {CNT_W{1'b0}};
          end
        end
        ST_CMD: begin
          if (wr_ready) begin
            state_reg <= ST_READ;
          end
        end
        ST_READ: begin
          if (rd_go) begin
            beat_reg   <= beat_reg + 1'b1;
            issued_reg <= issued_reg + 1'b1;
            if (rd_last) begin
              state_reg <= ST_IDLE;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      half_reg      <= start_half;
      dst_reg       <= start_dst;
      addr_reg      <= start_addr;
      area_reg      <= start_area;
      step_reg      <= start_step;
      beats_reg     <= {{(BEATS_W - 1) {1'b0}}, 1'b1} << beat_log;
      beat_last_reg <= ~({BEAT_W{1'b1}} << beat_log);
    end
  end

  // buffer read return
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      pipe_valid_reg <= {BUF_LAT{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[BUF_LAT-2:0], rd_go};
    end
  end

  always @(posedge clk) begin
    pipe_dst_reg <= {pipe_dst_reg[BUF_LAT-2:0], dst_reg};
  end

  wire out_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  frs_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (out_rst_n),
      .push     (pipe_valid_reg[BUF_LAT-1]),
      .push_data({pipe_dst_reg[BUF_LAT-1], buf_data}),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .level    (out_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // outputs
  wire head_mem = (out_head[QUAD_W] == `FRS_KS_UL_MEM);

  assign wdata_valid = !out_empty && head_mem && !stop;
  assign mac_valid   = !out_empty && !head_mem && !stop;
  assign out_pop     = (wdata_valid && wdata_ready) || (mac_valid && mac_ready);

  genvar word;

  generate
    for (word = 0; word < `FRS_KS_BEAT_WORDS; word = word + 1) begin : g_word
      assign wdata[word*WORD_W+:WORD_W] = {{(WORD_W - RES_W) {1'b0}}, out_head[word*RES_W+:RES_W]};
    end
  endgenerate

  assign mac_data = out_head[QUAD_W-1:0];

  reg [`FRS_KS_WC_W-1:0] wr_cmd_word;

  always @* begin
    wr_cmd_word                   = {`FRS_KS_WC_W{1'b0}};
    wr_cmd_word[`FRS_KS_WC_ADDR]  = addr_reg;
    wr_cmd_word[`FRS_KS_WC_BEATS] = beats_reg;
    wr_cmd_word[`FRS_KS_WC_AREA]  = area_reg;
    wr_cmd_word[`FRS_KS_WC_STEP]  = step_reg;
  end

  assign wr_valid = (state_reg == ST_CMD) && !stop;
  assign wr_cmd   = wr_cmd_word;
  assign reading  = (state_reg == ST_READ);
  assign half     = half_reg;
  assign issued   = issued_reg;
  assign read_end = rd_last;
  assign buf_en   = rd_go;
  assign buf_beat = beat_reg;
  assign idle     = (state_reg == ST_IDLE) && !(|pipe_valid_reg) && out_empty;

endmodule
