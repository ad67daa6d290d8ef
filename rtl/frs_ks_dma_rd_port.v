`include "frs_ks_defs.vh"

module frs_ks_dma_rd_port #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input                       clk,
    input                       rst_n,
    input                       job_start,
    input                       stop,
    input                       cmd_valid,
    output                      cmd_ready,
    input  [  `FRS_KS_RC_W-1:0] cmd,
    input  [  `FRS_KS_WM_W-1:0] b_count_xform,
    input  [  `FRS_KS_WM_W-1:0] b_count_bconv,
    input  [  `FRS_KS_WM_W-1:0] b_count_mac,
    output                      req,
    output [               4:0] req_len,
    output [`FRS_KS_AXI_AW-1:0] req_addr,
    output [ `FRS_KS_RES_W-1:0] req_q,
    output [`FRS_KS_AREA_W-1:0] req_area,
    output [`FRS_KS_LIMB_W-1:0] req_limb,
    output [`FRS_KS_STEP_W-1:0] req_step,
    input                       grant,
    input                       beat_valid,
    input  [`FRS_KS_AXI_DW-1:0] beat_data,
    output                      rdata_valid,
    input                       rdata_ready,
    output [`FRS_KS_AXI_DW-1:0] rdata,
    output                      port_idle
);

  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam RC_W = `FRS_KS_RC_W;
  localparam RES_W = `FRS_KS_RES_W;
  localparam AREA_W = `FRS_KS_AREA_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam BEATS_W = `FRS_KS_BEATS_W;
  localparam WM_W = `FRS_KS_WM_W;

  // addresses are kept in beats
  localparam BADDR_W = AW - 5;
  localparam PTR_W = ADDR_W + 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] DEPTH_PTR = DEPTH_INT[PTR_W-1:0];
  localparam CMD_DEPTH = 2;
  localparam CMD_CNT_W = 2;
  localparam OUT_DEPTH = 2;
  localparam OUT_CNT_W = 2;

  reg run_reg;

  // command being split
  reg act_reg;
  reg [BADDR_W-1:0] addr_reg;
  reg [BEATS_W-1:0] left_reg;
  reg [RES_W-1:0] q_reg;
  reg [AREA_W-1:0] area_reg;
  reg [LIMB_W-1:0] limb_reg;
  reg [STEP_W-1:0] step_reg;
  reg wm_en_reg;
  reg [1:0] wm_client_reg;
  reg [WM_W-1:0] wm_count_reg;
  reg wm_ok_reg;

  // beats reserved by issued bursts, held in the buffer or in the output stage
  reg [PTR_W-1:0] used_reg;
  reg [PTR_W-1:0] used_next;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg pend_reg;

  wire cmd_full;
  wire cmd_empty;
  wire cmd_pop;
  wire [RC_W-1:0] cmd_head;
  wire out_empty;
  wire [OUT_CNT_W-1:0] out_level;
  wire [DW-1:0] ram_data;

  // the output stage never fills past its two entries, and commands are beat aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMD_CNT_W-1:0] cmd_level;
  wire out_full;
  wire [4:0] unused_cmd_addr = cmd_head[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // commands
  wire cmd_take = cmd_valid && cmd_ready;

  assign cmd_ready = run_reg && !stop && !cmd_full;

  frs_fifo #(
      .WIDTH(RC_W),
      .DEPTH(CMD_DEPTH),
      .CNT_W(CMD_CNT_W)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_take),
      .push_data(cmd),
      .full     (cmd_full),
      .pop      (cmd_pop),
      .pop_data (cmd_head),
      .empty    (cmd_empty),
      .level    (cmd_level)
  );

  // next burst: up to the next 16-beat boundary, so no burst crosses 4 KiB
  wire [4:0] block_room = 5'd16 - {1'b0, addr_reg[3:0]};
  wire left_short = (left_reg < {{(BEATS_W - 5) {1'b0}}, block_room});
  wire left_last = (left_reg <= {{(BEATS_W - 5) {1'b0}}, block_room});
  wire [4:0] burst_len = left_short ? left_reg[4:0] : block_room;
  wire [BADDR_W-1:0] addr_step = addr_reg + {{(BADDR_W - 5) {1'b0}}, burst_len};
  wire [BEATS_W-1:0] left_step = left_reg - {{(BEATS_W - 5) {1'b0}}, burst_len};

  // watermark, compared a cycle ahead, which is safe because counts only grow within a job
  reg [WM_W-1:0] wm_level;
  always @(*) begin
    case (wm_client_reg)
      `FRS_KS_WRC_XFORM: wm_level = b_count_xform;
      `FRS_KS_WRC_BCONV: wm_level = b_count_bconv;
      `FRS_KS_WRC_MAC:   wm_level = b_count_mac;
      default:           wm_level = {WM_W{1'b0}};
    endcase
  end

  wire wm_pass = !wm_en_reg || wm_ok_reg;

  // room for every beat of the burst
  wire [PTR_W-1:0] free_beats = DEPTH_PTR - used_reg;
  wire room_ok = ({{(PTR_W - 5) {1'b0}}, burst_len} <= free_beats);

  assign req = act_reg && !stop && wm_pass && room_ok;
  assign req_len = burst_len;
  assign req_addr = {addr_reg, 5'd0};
  assign req_q = q_reg;
  assign req_area = area_reg;
  assign req_limb = limb_reg;
  assign req_step = step_reg;

  // a new command is loaded with the last burst of the one before
  wire issue_last = grant && left_last;
  wire cmd_load = !cmd_empty && !stop && (!act_reg || issue_last);
  assign cmd_pop = cmd_load || (stop && !cmd_empty);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      act_reg   <= 1'b0;
      wm_ok_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (stop) begin
        act_reg <= 1'b0;
      end else if (cmd_load) begin
        act_reg <= (cmd_head[`FRS_KS_RC_BEATS] != {BEATS_W{1'b0}});
      end else if (issue_last) begin
        act_reg <= 1'b0;
      end
      wm_ok_reg <= !cmd_load && !job_start && !stop && (wm_level >= wm_count_reg);
    end
    if (cmd_load) begin
      addr_reg      <= cmd_head[AW-1:5];
      left_reg      <= cmd_head[`FRS_KS_RC_BEATS];
      q_reg         <= cmd_head[`FRS_KS_RC_Q];
      area_reg      <= cmd_head[`FRS_KS_RC_AREA];
      limb_reg      <= cmd_head[`FRS_KS_RC_LIMB];
      step_reg      <= cmd_head[`FRS_KS_RC_STEP];
      wm_en_reg     <= cmd_head[`FRS_KS_RC_WM_EN];
      wm_client_reg <= cmd_head[`FRS_KS_RC_WM_CLIENT];
      wm_count_reg  <= cmd_head[`FRS_KS_RC_WM_COUNT];
    end else if (grant) begin
      addr_reg <= addr_step;
      left_reg <= left_step;
    end
  end

  // receive buffer
  wire [PTR_W-1:0] ram_level = wr_ptr_reg - rd_ptr_reg;
  wire out_pop_client = rdata_valid && rdata_ready;
  wire [2:0] out_owed = {1'b0, out_level} + {2'd0, pend_reg};
  wire ram_read = !stop && (ram_level != {PTR_W{1'b0}}) &&
      ((out_owed <= 3'd1) || ((out_owed == 3'd2) && out_pop_client));
  wire beat_write = beat_valid && !stop;

  frs_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (beat_write),
      .wr_addr(wr_ptr_reg[ADDR_W-1:0]),
      .wr_data(beat_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg[ADDR_W-1:0]),
      .rd_data(ram_data)
  );

  always @(*) begin
    used_next = used_reg;
    if (grant) begin
      used_next = used_next + {{(PTR_W - 5) {1'b0}}, burst_len};
    end
    if (out_pop_client) begin
      used_next = used_next - 1'b1;
    end
    if (stop) begin
      used_next = {PTR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg   <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      pend_reg   <= 1'b0;
    end else begin
      used_reg <= used_next;
      pend_reg <= ram_read;
      if (stop) begin
        wr_ptr_reg <= {PTR_W{1'b0}};
        rd_ptr_reg <= {PTR_W{1'b0}};
      end else begin
        if (beat_write) begin
          wr_ptr_reg <= wr_ptr_reg + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_reg <= rd_ptr_reg + 1'b1;
        end
      end
    end
  end

  // output stage, emptied while stopped
  wire out_push = pend_reg && !stop;
  wire out_pop = out_pop_client || (stop && !out_empty);

  frs_fifo #(
      .WIDTH(DW),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(ram_data),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (rdata),
      .empty    (out_empty),
      .level    (out_level)
  );

  assign rdata_valid = !out_empty && !stop;

  assign port_idle = !act_reg && cmd_empty && (used_reg == {PTR_W{1'b0}}) && out_empty && !pend_reg;

endmodule
