`include "frs_ks_defs.vh"

module frs_ks_xform_load #(
    parameter LOG_N_MAX = 16
) (
    input                       clk,
    input                       rst_n,
    input                       stop,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input                       head_valid,
    input  [  `FRS_KS_XC_W-1:0] head,
    output                      pop,
    output [ `FRS_KS_LID_W-1:0] lt_lid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `FRS_KS_LR_W-1:0] lt_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output                      rd_valid,
    input                       rd_ready,
    output [  `FRS_KS_RC_W-1:0] rd_cmd,
    input                       rdata_valid,
    output                      rdata_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [`FRS_KS_AXI_DW-1:0] rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input                       acc_valid,
    output                      acc_ready,
    input  [`FRS_KS_QUAD_W-1:0] acc_data,
    input  [               1:0] slot_empty,
    input  [               1:0] held,
    input                       ul_reading,
    input                       ul_half,
    input  [     LOG_N_MAX-2:0] ul_issued,
    output                      buf_en,
    output                      buf_half,
    output [     LOG_N_MAX-3:0] buf_beat,
    output [`FRS_KS_QUAD_W-1:0] buf_data,
    output                      done,
    output                      done_half,
    output [  `FRS_KS_XC_W-1:0] done_cmd,
    output [`FRS_KS_LOGN_W-1:0] done_log_n,
    output [ `FRS_KS_RES_W-1:0] done_q,
    output [ `FRS_KS_RES_W-1:0] done_qinv,
    output [ `FRS_KS_RES_W-1:0] done_scale,
    output                      idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam XC_W = `FRS_KS_XC_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam BEATS_W = `FRS_KS_BEATS_W;
  localparam WORD_W = `FRS_KS_AXI_DW / `FRS_KS_BEAT_WORDS;
  localparam BEAT_W = LOG_N_MAX - 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOOKUP = 2'd1;
  localparam [1:0] ST_ISSUE = 2'd2;
  localparam [1:0] ST_DATA = 2'd3;

  reg [1:0] state_reg;
  reg half_reg;
  reg [XC_W-1:0] cmd_reg;
  reg [LOGN_W-1:0] log_n_reg;
  reg [RES_W-1:0] q_reg;
  reg [RES_W-1:0] qinv_reg;
  reg [RES_W-1:0] scale_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_last_reg;

  wire from_acc = (cmd_reg[`FRS_KS_XC_LD_SRC] == `FRS_KS_LD_ACC);

  // a beat may be written once the half holds no command and the unload of its previous limb
  // has read that beat, at least one cycle earlier
  wire ul_ahead = ul_reading && (ul_half == half_reg) && ({1'b0, beat_reg} < ul_issued);
  wire open = slot_empty[half_reg] && (!held[half_reg] || ul_ahead);
  wire taking = (state_reg == ST_DATA) && open && !stop;
  wire beat_in = taking && (from_acc ? acc_valid : rdata_valid);
  wire beat_end = beat_in && (beat_reg == beat_last_reg);

  assign pop = (state_reg == ST_IDLE) && head_valid && !stop;

  localparam [LOGN_W-1:0] BEAT_SHIFT = 2;

  wire [LOGN_W-1:0] beat_log = log_n_reg - BEAT_SHIFT;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg <= ST_IDLE;
      half_reg  <= 1'b0;
      beat_reg  <= {BEAT_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pop) begin
            state_reg <= ST_LOOKUP;
            beat_reg  <= {BEAT_W{1'b0}};
          end
        end
        ST_LOOKUP: begin
          state_reg <= from_acc ? ST_DATA : ST_ISSUE;
        end
        ST_ISSUE: begin
          if (rd_ready) begin
            state_reg <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (beat_in) begin
            beat_reg <= beat_reg + 1'b1;
          end
          if (beat_end) begin
            state_reg <= ST_IDLE;
            half_reg  <= !half_reg;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      cmd_reg   <= head;
      log_n_reg <= job_log_n;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_LOOKUP) begin
      q_reg         <= lt_rec[`FRS_KS_LR_Q];
      qinv_reg      <= lt_rec[`FRS_KS_LR_QINV];
      scale_reg     <= lt_rec[`FRS_KS_LR_SCALE];
      beat_last_reg <= ~({BEAT_W{1'b1}} << beat_log);
    end
  end

  // read command
  reg [`FRS_KS_RC_W-1:0] rd_cmd_word;

  always @* begin
    rd_cmd_word                       = {`FRS_KS_RC_W{1'b0}};
    rd_cmd_word[`FRS_KS_RC_ADDR]      = cmd_reg[`FRS_KS_XC_LD_ADDR];
    rd_cmd_word[`FRS_KS_RC_BEATS]     = {{(BEATS_W - 1) {1'b0}}, 1'b1} << beat_log;
    rd_cmd_word[`FRS_KS_RC_Q]         = q_reg;
    rd_cmd_word[`FRS_KS_RC_AREA]      = cmd_reg[`FRS_KS_XC_LD_AREA];
    rd_cmd_word[`FRS_KS_RC_LIMB]      = cmd_reg[`FRS_KS_XC_LD_LIMB];
    rd_cmd_word[`FRS_KS_RC_STEP]      = cmd_reg[`FRS_KS_XC_STEP];
    rd_cmd_word[`FRS_KS_RC_WM_EN]     = cmd_reg[`FRS_KS_XC_LD_WM_EN];
    rd_cmd_word[`FRS_KS_RC_WM_CLIENT] = cmd_reg[`FRS_KS_XC_LD_WM_CLIENT];
    rd_cmd_word[`FRS_KS_RC_WM_COUNT]  = cmd_reg[`FRS_KS_XC_LD_WM_COUNT];
  end

  assign rd_valid    = (state_reg == ST_ISSUE) && !stop;
  assign rd_cmd      = rd_cmd_word;
  assign rdata_ready = taking && !from_acc;
  assign acc_ready   = taking && from_acc;
  assign lt_lid      = cmd_reg[`FRS_KS_XC_LID];

  // beat to the buffer, residues in the low bits of each 64-bit word
  wire [`FRS_KS_QUAD_W-1:0] mem_quad;

  genvar word;

  generate
    for (word = 0; word < `FRS_KS_BEAT_WORDS; word = word + 1) begin : g_word
      assign mem_quad[word*RES_W+:RES_W] = rdata[word*WORD_W+:RES_W];
    end
  endgenerate

  assign buf_en     = beat_in;
  assign buf_half   = half_reg;
  assign buf_beat   = beat_reg;
  assign buf_data   = from_acc ? acc_data : mem_quad;
  assign done       = beat_end;
  assign done_half  = half_reg;
  assign done_cmd   = cmd_reg;
  assign done_log_n = log_n_reg;
  assign done_q     = q_reg;
  assign done_qinv  = qinv_reg;
  assign done_scale = scale_reg;
  assign idle       = (state_reg == ST_IDLE);

endmodule
