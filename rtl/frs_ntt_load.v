`include "frs_ntt_defs.vh"

module frs_ntt_load #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16,
    parameter WORD_W    = 9
) (
    input                                 clk,
    input                                 rst_n,
    input                                 stop,
    input                                 start,
    input  [                         1:0] start_region,
    input  [         `FRS_NTT_LOGN_W-1:0] start_log_n,
    input  [         `FRS_NTT_LOGN_W-1:0] start_len_log,
    input                                 start_inverse,
    input                                 start_pass,
    input  [         `FRS_NTT_LIMB_W-1:0] start_limb,
    input  [                         7:0] start_index,
    input  [         `FRS_NTT_AXI_AW-1:0] start_rd_base,
    output                                busy,
    output                                rd_cmd_valid,
    input                                 rd_cmd_ready,
    output [         `FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    output [                         1:0] rd_cmd_region,
    output [                  WORD_W-1:0] rd_cmd_word,
    output [         `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    output [        `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input                                 ld_valid,
    input  [                         1:0] ld_region,
    input  [                  WORD_W-1:0] ld_word,
    input  [                         1:0] ld_beat,
    input  [         `FRS_NTT_AXI_DW-1:0] ld_data,
    output                                buf_we,
    output [                         1:0] buf_region,
    output [                  WORD_W-1:0] buf_word,
    output [`FRS_NTT_RES_W*NUM_LANES-1:0] buf_data
);

  localparam AW = `FRS_NTT_AXI_AW;
  localparam RES_W = `FRS_NTT_RES_W;
  localparam LOGN_W = `FRS_NTT_LOGN_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam DATA_W = RES_W * NUM_LANES;
  localparam BEAT_DATA_W = RES_W * `FRS_NTT_BEAT_WORDS;
  localparam BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam LANES_LOG = $clog2(NUM_LANES);
  localparam OFFSET_W = LOG_N_MAX + 3;
  localparam integer WORD_INT = WORD_W;
  localparam [`FRS_NTT_LOGN_W-1:0] WORD_LOG = WORD_INT[`FRS_NTT_LOGN_W-1:0];
  localparam integer BEAT_LAST_INT = BEATS - 1;
  localparam [1:0] BEAT_LAST = BEAT_LAST_INT[1:0];

  // row counter and fields of the batch being issued
  reg                 active_reg;
  reg [   WORD_W-1:0] row_reg;
  reg [   WORD_W-1:0] row_last_reg;
  reg [   LOGN_W-1:0] len_log_reg;
  reg [   LOGN_W-1:0] stride_log_reg;
  reg                 inverse_reg;
  reg [          1:0] region_reg;
  reg [   LIMB_W-1:0] limb_reg;
  reg                 pass_reg;
  reg [LOG_N_MAX-1:0] column_reg;
  reg [       AW-1:0] base_reg;

  // the address add is split to keep it short, the low OFFSET_W bits in the
  // row step and the carry into the high bits in the command step
  localparam HIGH_W = AW - OFFSET_W;

  reg                 row_valid_reg;
  reg  [OFFSET_W-1:0] row_low_reg;
  reg                 row_carry_reg;
  reg  [  HIGH_W-1:0] row_high_reg;
  reg  [         1:0] row_region_reg;
  reg  [  WORD_W-1:0] row_word_reg;
  reg  [  LIMB_W-1:0] row_limb_reg;
  reg                 row_pass_reg;

  reg                 cmd_valid_reg;
  reg  [      AW-1:0] cmd_addr_reg;
  reg  [         1:0] cmd_region_reg;
  reg  [  WORD_W-1:0] cmd_word_reg;
  reg  [  LIMB_W-1:0] cmd_limb_reg;
  reg                 cmd_pass_reg;

  wire                advance = !cmd_valid_reg || rd_cmd_ready;
  wire                row_take = active_reg && advance;

  function [WORD_W-1:0] reverse;
    input [WORD_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[WORD_W-1-bit_index];
      end
    end
  endfunction

  // segment of row r is at element r N/n + b NUM_LANES
  wire [LOG_N_MAX-1:0] row_element = {{(LOG_N_MAX - WORD_W) {1'b0}}, row_reg} << stride_log_reg;
  wire [ OFFSET_W-1:0] offset = {row_element | column_reg, 3'b000};
  wire [   OFFSET_W:0] row_low = {1'b0, base_reg[OFFSET_W-1:0]} + {1'b0, offset};

  // the inverse transform takes its input in bit-reversed order
  wire [   WORD_W-1:0] row_reversed = reverse(row_reg) >> (WORD_LOG - len_log_reg);
  wire [   WORD_W-1:0] row_word = inverse_reg ? row_reversed : row_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      active_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
    end else if (row_take && (row_reg == row_last_reg)) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg        <= {WORD_W{1'b0}};
      row_last_reg   <= {WORD_W{1'b0}};
      len_log_reg    <= {LOGN_W{1'b0}};
      stride_log_reg <= {LOGN_W{1'b0}};
      inverse_reg    <= 1'b0;
      region_reg     <= 2'd0;
      limb_reg       <= {LIMB_W{1'b0}};
      pass_reg       <= 1'b0;
      column_reg     <= {LOG_N_MAX{1'b0}};
      base_reg       <= {AW{1'b0}};
    end else if (start) begin
      row_reg        <= {WORD_W{1'b0}};
      row_last_reg   <= ~({WORD_W{1'b1}} << start_len_log);
      len_log_reg    <= start_len_log;
      stride_log_reg <= start_log_n - start_len_log;
      inverse_reg    <= start_inverse;
      region_reg     <= start_region;
      limb_reg       <= start_limb;
      pass_reg       <= start_pass;
      column_reg     <= {{(LOG_N_MAX - 8) {1'b0}}, start_index} << LANES_LOG;
      base_reg       <= start_rd_base;
    end else if (row_take) begin
      row_reg <= row_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      row_valid_reg <= 1'b0;
      cmd_valid_reg <= 1'b0;
    end else if (advance) begin
      row_valid_reg <= active_reg;
      cmd_valid_reg <= row_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (row_take) begin
      row_low_reg    <= row_low[OFFSET_W-1:0];
      row_carry_reg  <= row_low[OFFSET_W];
      row_high_reg   <= base_reg[AW-1:OFFSET_W];
      row_region_reg <= region_reg;
      row_word_reg   <= row_word;
      row_limb_reg   <= limb_reg;
      row_pass_reg   <= pass_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && row_valid_reg) begin
      cmd_addr_reg   <= {row_high_reg + {{(HIGH_W - 1) {1'b0}}, row_carry_reg}, row_low_reg};
      cmd_region_reg <= row_region_reg;
      cmd_word_reg   <= row_word_reg;
      cmd_limb_reg   <= row_limb_reg;
      cmd_pass_reg   <= row_pass_reg;
    end
  end

  assign busy          = active_reg;
  assign rd_cmd_valid  = cmd_valid_reg;
  assign rd_cmd_addr   = cmd_addr_reg;
  assign rd_cmd_region = cmd_region_reg;
  assign rd_cmd_word   = cmd_word_reg;
  assign rd_cmd_limb   = cmd_limb_reg;
  assign rd_cmd_phase  = cmd_pass_reg ? `FRS_NTT_PH_PASS2 : `FRS_NTT_PH_PASS1;

  // residues of a beat
  // bits 63:36 of every word are dropped, the read engine has checked them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FRS_NTT_AXI_DW-1:0] beat_words = ld_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_DATA_W-1:0] beat_residues;

  genvar word;
  generate
    for (word = 0; word < `FRS_NTT_BEAT_WORDS; word = word + 1) begin : g_word
      assign beat_residues[RES_W*word+:RES_W] = beat_words[64*word+:RES_W];
    end
  endgenerate

  // beats of one segment arrive in order and are not interleaved with
  // another segment, so one assembly register is enough
  wire ld_take = ld_valid && !stop;
  wire [DATA_W-1:0] segment;

  generate
    if (BEATS > 1) begin : g_assemble
      wire [DATA_W-BEAT_DATA_W-1:0] assembly;

      genvar beat;
      for (beat = 0; beat < BEATS - 1; beat = beat + 1) begin : g_beat
        reg [BEAT_DATA_W-1:0] part_reg;

        always @(posedge clk) begin
          if (ld_take && (ld_beat == beat)) begin
            part_reg <= beat_residues;
          end
        end

        assign assembly[BEAT_DATA_W*beat+:BEAT_DATA_W] = part_reg;
      end

      assign segment = {beat_residues, assembly};
    end else begin : g_single
      assign segment = beat_residues;
    end
  endgenerate

  // word write
  reg              we_reg;
  reg [       1:0] we_region_reg;
  reg [WORD_W-1:0] we_word_reg;
  reg [DATA_W-1:0] we_data_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      we_reg <= 1'b0;
    end else begin
      we_reg <= ld_take && (ld_beat == BEAT_LAST);
    end
  end

  always @(posedge clk) begin
    if (ld_take && (ld_beat == BEAT_LAST)) begin
      we_region_reg <= ld_region;
      we_word_reg   <= ld_word;
      we_data_reg   <= segment;
    end
  end

  assign buf_we     = we_reg;
  assign buf_region = we_region_reg;
  assign buf_word   = we_word_reg;
  assign buf_data   = we_data_reg;

endmodule
