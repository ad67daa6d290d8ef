`include "frs_ks_defs.vh"

module frs_ks_bconv_plan #(
    parameter LOG_N_MAX = 16,
    parameter K_MAX     = 8,
    parameter RADIX_W   = 40
) (
    input                            clk,
    input                            rst_n,
    input                            clear,
    input  [     `FRS_KS_AXI_AW-1:0] limb_bytes,
    input  [          LOG_N_MAX-9:0] tile_last,
    input                            cmd_take,
    // the target fields of the command, and Q and QINV40 of the limb record
    /* verilator lint_off UNUSEDSIGNAL */
    input  [       `FRS_KS_BC_W-1:0] cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output                           cmd_free,
    output [      `FRS_KS_LID_W-1:0] lt_lid_t,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [       `FRS_KS_LR_W-1:0] lt_rec_t,
    /* verilator lint_on UNUSEDSIGNAL */
    output                           mat_rd_en,
    output [      `FRS_KS_MAT_W-1:0] mat_rd_addr,
    input  [      `FRS_KS_RES_W-1:0] mat_rd_data,
    output                           rec_valid,
    input                            rec_take,
    output [K_MAX*`FRS_KS_RES_W-1:0] rec_m,
    output [              K_MAX-1:0] rec_rows,
    output [      `FRS_KS_RES_W-1:0] rec_q,
    output [            RADIX_W-1:0] rec_qinv,
    output                           rec_half,
    output                           rec_tile_last,
    output [       `FRS_KS_WC_W-1:0] rec_wr_cmd,
    output                           plan_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam TCNT_W = `FRS_KS_TCNT_W;
  localparam LID_W = `FRS_KS_LID_W;
  localparam MAT_W = `FRS_KS_MAT_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam SKIP_W = 4;
  localparam TILE_W = LOG_N_MAX - 8;
  localparam [`FRS_KS_BEATS_W-1:0] ROW_BEATS = 64;
  localparam [AW-1:0] TILE_BYTES = 2048;

  // queued commands, as far as the targets need them
  localparam ENTRY_W = KCNT_W + TCNT_W + 2 * LID_W + SKIP_W + AW + MAT_W + STEP_W;

  wire               queue_full;
  wire               queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] queue_head;
  wire               queue_pop;

  frs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n && !clear),
      .push(cmd_take),
      .push_data({
        cmd[`FRS_KS_BC_STEP],
        cmd[`FRS_KS_BC_MAT_BASE],
        cmd[`FRS_KS_BC_TGT_ADDR],
        cmd[`FRS_KS_BC_SKIP_LEN],
        cmd[`FRS_KS_BC_SKIP_AT],
        cmd[`FRS_KS_BC_TGT_LID],
        cmd[`FRS_KS_BC_T],
        cmd[`FRS_KS_BC_S]
      }),
      .full(queue_full),
      .pop(queue_pop),
      .pop_data(queue_head),
      .empty(queue_empty),
      .level(queue_level)
  );

  wire [KCNT_W-1:0] head_rows;
  wire [TCNT_W-1:0] head_targets;
  wire [ LID_W-1:0] head_lid;
  wire [ LID_W-1:0] head_skip_at;
  wire [SKIP_W-1:0] head_skip_len;
  wire [    AW-1:0] head_addr;
  wire [ MAT_W-1:0] head_mat_base;
  wire [STEP_W-1:0] head_step;

  assign {head_step, head_mat_base, head_addr, head_skip_len, head_skip_at, head_lid,
          head_targets, head_rows} = queue_head;

  assign cmd_free = !queue_full;

  // one record a target and tile: matrix row, limb record, write command
  localparam [1:0] PL_IDLE = 2'd0;
  localparam [1:0] PL_SETUP = 2'd1;
  localparam [1:0] PL_READ = 2'd2;
  localparam [1:0] PL_LAST = 2'd3;

  reg  [       1:0] state_reg;
  reg  [TCNT_W-1:0] target_reg;
  reg  [TILE_W-1:0] tile_reg;
  reg               half_reg;
  reg  [ MAT_W-1:0] row_off_reg;
  reg  [    AW-1:0] offset_reg;
  reg  [    AW-1:0] tile_off_reg;
  reg  [KCNT_W-1:0] read_row_reg;
  reg  [ LID_W-1:0] lid_reg;
  reg  [ MAT_W-1:0] mat_addr_reg;
  reg  [    AW-1:0] wr_addr_reg;
  reg               cap_valid_reg;
  reg  [KCNT_W-1:0] cap_row_reg;
  reg               rec_valid_reg;

  wire              target_end = (target_reg == head_targets - 1'b1);
  wire              tile_end = (tile_reg == tile_last);
  wire              reading = (state_reg == PL_READ);
  wire              read_end = (read_row_reg == head_rows - 1'b1);

  assign queue_pop = (state_reg == PL_LAST) && target_end && tile_end;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= PL_IDLE;
    end else begin
      case (state_reg)
        PL_IDLE: begin
          if (!queue_empty && !rec_valid_reg) begin
            state_reg <= PL_SETUP;
          end
        end
        PL_SETUP: begin
          state_reg <= PL_READ;
        end
        PL_READ: begin
          if (read_end) begin
            state_reg <= PL_LAST;
          end
        end
        default: begin
          state_reg <= PL_IDLE;
        end
      endcase
    end
  end

  // position of the next record
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      target_reg   <= {TCNT_W{1'b0}};
      tile_reg     <= {TILE_W{1'b0}};
      half_reg     <= 1'b0;
      row_off_reg  <= {MAT_W{1'b0}};
      offset_reg   <= {AW{1'b0}};
      tile_off_reg <= {AW{1'b0}};
    end else if (state_reg == PL_LAST) begin
      if (target_end) begin
        target_reg  <= {TCNT_W{1'b0}};
        half_reg    <= !half_reg;
        row_off_reg <= {MAT_W{1'b0}};
        if (tile_end) begin
          tile_reg     <= {TILE_W{1'b0}};
          tile_off_reg <= {AW{1'b0}};
          offset_reg   <= {AW{1'b0}};
        end else begin
          tile_reg     <= tile_reg + 1'b1;
          tile_off_reg <= tile_off_reg + TILE_BYTES;
          offset_reg   <= tile_off_reg + TILE_BYTES;
        end
      end else begin
        target_reg  <= target_reg + 1'b1;
        row_off_reg <= row_off_reg + {{(MAT_W - KCNT_W) {1'b0}}, head_rows};
        offset_reg  <= offset_reg + limb_bytes;
      end
    end
  end

  // target limb id, with the limbs of the source digit skipped
  wire [LID_W-1:0] skip = (target_reg >= head_skip_at) ?
      {{(LID_W - SKIP_W) {1'b0}}, head_skip_len} : {LID_W{1'b0}};

  always @(posedge clk) begin
    if (state_reg == PL_SETUP) begin
      lid_reg <= head_lid + target_reg + skip;
    end
  end

  // write address, the low half in the setup cycle and the high half in the
  // read cycles, to keep the add short
  localparam ADDR_HALF_W = AW / 2;

  reg [ADDR_HALF_W:0] addr_low_reg;

  always @(posedge clk) begin
    if (state_reg == PL_SETUP) begin
      addr_low_reg <= {1'b0, head_addr[ADDR_HALF_W-1:0]} + {1'b0, offset_reg[ADDR_HALF_W-1:0]};
    end
    if (reading) begin
      wr_addr_reg <= {
        head_addr[AW-1:ADDR_HALF_W] + offset_reg[AW-1:ADDR_HALF_W]
            + {{(AW - ADDR_HALF_W - 1) {1'b0}}, addr_low_reg[ADDR_HALF_W]},
        addr_low_reg[ADDR_HALF_W-1:0]
      };
    end
  end

  // matrix row, one entry a cycle
  always @(posedge clk) begin
    if (state_reg == PL_SETUP) begin
      read_row_reg <= {KCNT_W{1'b0}};
      mat_addr_reg <= head_mat_base + row_off_reg;
    end else if (reading) begin
      read_row_reg <= read_row_reg + 1'b1;
      mat_addr_reg <= mat_addr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= reading;
    end
  end

  always @(posedge clk) begin
    cap_row_reg <= read_row_reg;
  end

  // the entries of rows above S stay zero, and so do their source words
  reg [RES_W-1:0] m_reg[0:K_MAX-1];
  reg [K_MAX-1:0] rows_reg;

  genvar index;
  generate
    for (index = 0; index < K_MAX; index = index + 1) begin : g_entry
      localparam [KCNT_W-1:0] ROW = index;

      always @(posedge clk) begin
        if (state_reg == PL_SETUP) begin
          m_reg[index] <= {RES_W{1'b0}};
        end else if (cap_valid_reg && cap_row_reg == ROW) begin
          m_reg[index] <= mat_rd_data;
        end
      end

      always @(posedge clk) begin
        if (state_reg == PL_SETUP) begin
          rows_reg[index] <= (head_rows > ROW);
        end
      end

      assign rec_m[RES_W*index+:RES_W] = m_reg[index];
    end
  endgenerate

  // the record is complete when the last entry arrives
  reg [  RES_W-1:0] q_reg;
  reg [RADIX_W-1:0] qinv_reg;
  reg               rec_half_reg;
  reg               rec_tile_last_reg;
  reg [ STEP_W-1:0] rec_step_reg;

  always @(posedge clk) begin
    if (state_reg == PL_LAST) begin
      q_reg             <= lt_rec_t[`FRS_KS_LR_Q];
      qinv_reg          <= lt_rec_t[`FRS_KS_LR_QINV40];
      rec_half_reg      <= half_reg;
      rec_tile_last_reg <= target_end;
      rec_step_reg      <= head_step;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rec_valid_reg <= 1'b0;
    end else if (state_reg == PL_LAST) begin
      rec_valid_reg <= 1'b1;
    end else if (rec_take) begin
      rec_valid_reg <= 1'b0;
    end
  end

  assign lt_lid_t = lid_reg;
  assign mat_rd_en = reading && !clear;
  assign mat_rd_addr = mat_addr_reg;

  assign rec_valid = rec_valid_reg;
  assign rec_rows = rows_reg;
  assign rec_q = q_reg;
  assign rec_qinv = qinv_reg;
  assign rec_half = rec_half_reg;
  assign rec_tile_last = rec_tile_last_reg;
  assign rec_wr_cmd[`FRS_KS_WC_ADDR] = wr_addr_reg;
  assign rec_wr_cmd[`FRS_KS_WC_BEATS] = ROW_BEATS;
  assign rec_wr_cmd[`FRS_KS_WC_AREA] = `FRS_KS_AREA_SCRATCH;
  assign rec_wr_cmd[`FRS_KS_WC_STEP] = rec_step_reg;

  assign plan_idle = queue_empty && (state_reg == PL_IDLE) && !rec_valid_reg;

endmodule
