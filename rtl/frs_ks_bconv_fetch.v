`include "frs_ks_defs.vh"

module frs_ks_bconv_fetch #(
    parameter LOG_N_MAX = 16,
    parameter K_MAX     = 8
) (
    input                       clk,
    input                       rst_n,
    input                       clear,
    input  [`FRS_KS_AXI_AW-1:0] limb_bytes,
    input  [     LOG_N_MAX-9:0] tile_last,
    input                       cmd_take,
    // the source fields of the command, and the modulus of the limb record
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `FRS_KS_BC_W-1:0] cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output                      cmd_free,
    output [ `FRS_KS_LID_W-1:0] lt_lid_s,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `FRS_KS_LR_W-1:0] lt_rec_s,
    /* verilator lint_on UNUSEDSIGNAL */
    output                      rd_valid,
    input                       rd_ready,
    output [  `FRS_KS_RC_W-1:0] rd_cmd,
    input                       rdata_valid,
    output                      rdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] rdata,
    input                       tile_release,
    input                       tile_release_half,
    output [               1:0] tile_full,
    output [         K_MAX-1:0] tile_wr_en,
    output [               6:0] tile_wr_addr,
    output [`FRS_KS_QUAD_W-1:0] tile_wr_data,
    output                      fetch_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam LID_W = `FRS_KS_LID_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam WM_W = `FRS_KS_WM_W;
  localparam TILE_W = LOG_N_MAX - 8;
  localparam WORD_W = 6;
  localparam [WORD_W-1:0] WORD_LAST = {WORD_W{1'b1}};
  localparam [`FRS_KS_BEATS_W-1:0] ROW_BEATS = 64;
  localparam [AW-1:0] TILE_BYTES = 2048;

  // read commands, one for each source row of each tile
  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_LOOK = 2'd1;
  localparam [1:0] RD_SEND = 2'd2;

  reg  [       1:0] rd_state_reg;
  reg  [KCNT_W-1:0] rd_rows_reg;
  reg  [KCNT_W-1:0] rd_row_reg;
  reg  [TILE_W-1:0] rd_tile_reg;
  reg  [ LID_W-1:0] rd_lid_base_reg;
  reg  [ LID_W-1:0] rd_lid_reg;
  reg  [LIMB_W-1:0] rd_limb_base_reg;
  reg  [LIMB_W-1:0] rd_limb_reg;
  reg  [    AW-1:0] rd_tile_addr_reg;
  reg  [    AW-1:0] rd_addr_reg;
  reg  [ RES_W-1:0] rd_q_reg;
  reg               rd_wm_en_reg;
  reg  [       1:0] rd_wm_client_reg;
  reg  [  WM_W-1:0] rd_wm_count_reg;
  reg  [STEP_W-1:0] rd_step_reg;

  wire              rd_take = rd_valid && rd_ready;
  wire              rd_row_last = (rd_row_reg == rd_rows_reg - 1'b1);
  wire              rd_tile_last = (rd_tile_reg == tile_last);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_state_reg <= RD_IDLE;
    end else begin
      case (rd_state_reg)
        RD_IDLE: begin
          if (cmd_take) begin
            rd_state_reg <= RD_LOOK;
          end
        end
        RD_LOOK: begin
          rd_state_reg <= RD_SEND;
        end
        RD_SEND: begin
          if (rd_take) begin
            rd_state_reg <= (rd_row_last && rd_tile_last) ? RD_IDLE : RD_LOOK;
          end
        end
        default: begin
          rd_state_reg <= RD_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_row_reg  <= {KCNT_W{1'b0}};
      rd_tile_reg <= {TILE_W{1'b0}};
    end else if (cmd_take) begin
      rd_row_reg  <= {KCNT_W{1'b0}};
      rd_tile_reg <= {TILE_W{1'b0}};
    end else if (rd_take) begin
      if (rd_row_last) begin
        rd_row_reg  <= {KCNT_W{1'b0}};
        rd_tile_reg <= rd_tile_reg + 1'b1;
      end else begin
        rd_row_reg <= rd_row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_take) begin
      rd_rows_reg      <= cmd[`FRS_KS_BC_S];
      rd_lid_base_reg  <= cmd[`FRS_KS_BC_SRC_LID];
      rd_lid_reg       <= cmd[`FRS_KS_BC_SRC_LID];
      rd_limb_base_reg <= cmd[`FRS_KS_BC_SRC_LIMB];
      rd_limb_reg      <= cmd[`FRS_KS_BC_SRC_LIMB];
      rd_tile_addr_reg <= cmd[`FRS_KS_BC_SRC_ADDR];
      rd_addr_reg      <= cmd[`FRS_KS_BC_SRC_ADDR];
      rd_wm_en_reg     <= cmd[`FRS_KS_BC_WM_EN];
      rd_wm_client_reg <= cmd[`FRS_KS_BC_WM_CLIENT];
      rd_wm_count_reg  <= cmd[`FRS_KS_BC_WM_COUNT];
      rd_step_reg      <= cmd[`FRS_KS_BC_STEP];
    end else if (rd_take) begin
      if (rd_row_last) begin
        rd_lid_reg       <= rd_lid_base_reg;
        rd_limb_reg      <= rd_limb_base_reg;
        rd_tile_addr_reg <= rd_tile_addr_reg + TILE_BYTES;
        rd_addr_reg      <= rd_tile_addr_reg + TILE_BYTES;
      end else begin
        rd_lid_reg  <= rd_lid_reg + 1'b1;
        rd_limb_reg <= rd_limb_reg + 1'b1;
        rd_addr_reg <= rd_addr_reg + limb_bytes;
      end
    end
  end

  // modulus of the source limb, for the range check of the read engine
  always @(posedge clk) begin
    if (rd_state_reg == RD_LOOK) begin
      rd_q_reg <= lt_rec_s[`FRS_KS_LR_Q];
    end
  end

  assign lt_lid_s = rd_lid_reg;

  assign rd_valid = (rd_state_reg == RD_SEND) && !clear;
  assign rd_cmd[`FRS_KS_RC_ADDR] = rd_addr_reg;
  assign rd_cmd[`FRS_KS_RC_BEATS] = ROW_BEATS;
  assign rd_cmd[`FRS_KS_RC_Q] = rd_q_reg;
  assign rd_cmd[`FRS_KS_RC_AREA] = `FRS_KS_AREA_SCRATCH;
  assign rd_cmd[`FRS_KS_RC_LIMB] = rd_limb_reg;
  assign rd_cmd[`FRS_KS_RC_STEP] = rd_step_reg;
  assign rd_cmd[`FRS_KS_RC_WM_EN] = rd_wm_en_reg;
  assign rd_cmd[`FRS_KS_RC_WM_CLIENT] = rd_wm_client_reg;
  assign rd_cmd[`FRS_KS_RC_WM_COUNT] = rd_wm_count_reg;

  // row counts of the commands whose tiles are still to load
  wire              rows_full;
  wire              rows_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] rows_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KCNT_W-1:0] ld_rows;
  wire              ld_done;

  frs_fifo #(
      .WIDTH(KCNT_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .push     (cmd_take),
      .push_data(cmd[`FRS_KS_BC_S]),
      .full     (rows_full),
      .pop      (ld_done),
      .pop_data (ld_rows),
      .empty    (rows_empty),
      .level    (rows_level)
  );

  assign cmd_free = (rd_state_reg == RD_IDLE) && !rows_full;

  // tile loads, row by row, into alternate halves
  reg  [WORD_W-1:0] ld_word_reg;
  reg  [KCNT_W-1:0] ld_row_reg;
  reg  [TILE_W-1:0] ld_tile_reg;
  reg               ld_half_reg;
  reg  [       1:0] full_reg;

  wire              beat = rdata_valid && rdata_ready;
  wire              ld_row_end = (ld_word_reg == WORD_LAST);
  wire              ld_tile_end = ld_row_end && (ld_row_reg == ld_rows - 1'b1);

  assign rdata_ready = !rows_empty && !full_reg[ld_half_reg] && !clear;
  assign ld_done = beat && ld_tile_end && (ld_tile_reg == tile_last);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ld_word_reg <= {WORD_W{1'b0}};
      ld_row_reg  <= {KCNT_W{1'b0}};
      ld_tile_reg <= {TILE_W{1'b0}};
      ld_half_reg <= 1'b0;
    end else if (beat) begin
      ld_word_reg <= ld_word_reg + 1'b1;
      if (ld_tile_end) begin
        ld_row_reg  <= {KCNT_W{1'b0}};
        ld_half_reg <= !ld_half_reg;
        ld_tile_reg <= (ld_tile_reg == tile_last) ? {TILE_W{1'b0}} : ld_tile_reg + 1'b1;
      end else if (ld_row_end) begin
        ld_row_reg <= ld_row_reg + 1'b1;
      end
    end
  end

  // bits 63:36 of every word are dropped, the read engine has checked them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FRS_KS_AXI_DW-1:0] beat_words = rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`FRS_KS_QUAD_W-1:0] beat_quad;

  genvar index;
  generate
    for (index = 0; index < `FRS_KS_BEAT_WORDS; index = index + 1) begin : g_word
      assign beat_quad[RES_W*index+:RES_W] = beat_words[64*index+:RES_W];
    end
  endgenerate

  // write stage; a half is marked full once its last word is written
  reg [         K_MAX-1:0] wr_en_reg;
  reg [               6:0] wr_addr_reg;
  reg [`FRS_KS_QUAD_W-1:0] wr_data_reg;
  reg                      wr_last_reg;

  generate
    for (index = 0; index < K_MAX; index = index + 1) begin : g_row
      localparam [KCNT_W-1:0] ROW = index;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_en_reg[index] <= 1'b0;
        end else begin
          wr_en_reg[index] <= beat && (ld_row_reg == ROW);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    wr_addr_reg <= {ld_half_reg, ld_word_reg};
    wr_data_reg <= beat_quad;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_last_reg <= 1'b0;
    end else begin
      wr_last_reg <= beat && ld_tile_end;
    end
  end

  wire wr_half = wr_addr_reg[WORD_W];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      full_reg <= 2'b00;
    end else begin
      if (wr_last_reg) begin
        full_reg[wr_half] <= 1'b1;
      end
      if (tile_release) begin
        full_reg[tile_release_half] <= 1'b0;
      end
    end
  end

  assign tile_full = full_reg;
  assign tile_wr_en = wr_en_reg;
  assign tile_wr_addr = wr_addr_reg;
  assign tile_wr_data = wr_data_reg;
  assign fetch_idle = (rd_state_reg == RD_IDLE) && rows_empty && !(|wr_en_reg);

endmodule
