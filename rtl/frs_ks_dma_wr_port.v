`include "frs_ks_defs.vh"

module frs_ks_dma_wr_port #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input                       clk,
    input                       rst_n,
    input                       stop,
    input                       cmd_valid,
    output                      cmd_ready,
    input  [  `FRS_KS_WC_W-1:0] cmd,
    input                       wdata_valid,
    output                      wdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] wdata,
    output                      req,
    output [               4:0] req_len,
    output [`FRS_KS_AXI_AW-1:0] req_addr,
    output [`FRS_KS_AREA_W-1:0] req_area,
    output [`FRS_KS_STEP_W-1:0] req_step,
    input                       grant,
    input                       w_read,
    output [`FRS_KS_AXI_DW-1:0] w_data,
    output                      port_idle
);

  localparam AW = `FRS_KS_AXI_AW;
  localparam DW = `FRS_KS_AXI_DW;
  localparam WC_W = `FRS_KS_WC_W;
  localparam AREA_W = `FRS_KS_AREA_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam BEATS_W = `FRS_KS_BEATS_W;

  // addresses are kept in beats, buffer pointers carry a wrap bit
  localparam BADDR_W = AW - 5;
  localparam PTR_W = ADDR_W + 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] DEPTH_PTR = DEPTH_INT[PTR_W-1:0];
  localparam CMD_DEPTH = 2;
  localparam CMD_CNT_W = 2;

  reg run_reg;

  // command being split
  reg act_reg;
  reg [BADDR_W-1:0] addr_reg;
  reg [BEATS_W-1:0] left_reg;
  reg [AREA_W-1:0] area_reg;
  reg [STEP_W-1:0] step_reg;

  // buffer pointers: written by the client, given to an issued AW, read for W
  reg [PTR_W-1:0] fill_ptr_reg;
  reg [PTR_W-1:0] issue_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;

  wire cmd_full;
  wire cmd_empty;
  wire cmd_pop;
  wire [WC_W-1:0] cmd_head;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMD_CNT_W-1:0] cmd_level;
  wire [4:0] unused_cmd_addr = cmd_head[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // commands
  wire cmd_take = cmd_valid && cmd_ready;

  assign cmd_ready = run_reg && !stop && !cmd_full;

  frs_fifo #(
      .WIDTH(WC_W),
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

  // every beat of the burst held
  wire [PTR_W-1:0] held = fill_ptr_reg - issue_ptr_reg;
  wire beats_held = ({{(PTR_W - 5) {1'b0}}, burst_len} <= held);

  assign req = act_reg && !stop && beats_held;
  assign req_len = burst_len;
  assign req_addr = {addr_reg, 5'd0};
  assign req_area = area_reg;
  assign req_step = step_reg;

  // a new command is loaded with the last burst of the one before
  wire issue_last = grant && left_last;
  wire cmd_load = !cmd_empty && !stop && (!act_reg || issue_last);
  assign cmd_pop = cmd_load || (stop && !cmd_empty);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      act_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (stop) begin
        act_reg <= 1'b0;
      end else if (cmd_load) begin
        act_reg <= (cmd_head[`FRS_KS_WC_BEATS] != {BEATS_W{1'b0}});
      end else if (issue_last) begin
        act_reg <= 1'b0;
      end
    end
    if (cmd_load) begin
      addr_reg <= cmd_head[AW-1:5];
      left_reg <= cmd_head[`FRS_KS_WC_BEATS];
      area_reg <= cmd_head[`FRS_KS_WC_AREA];
      step_reg <= cmd_head[`FRS_KS_WC_STEP];
    end else if (grant) begin
      addr_reg <= addr_step;
      left_reg <= left_step;
    end
  end

  // data buffer, which takes and drops the beats presented while stopped
  wire [PTR_W-1:0] stored = fill_ptr_reg - read_ptr_reg;
  wire space = (stored != DEPTH_PTR);
  wire fill = wdata_valid && run_reg && !stop && space;

  assign wdata_ready = run_reg && (stop || space);

  frs_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (fill),
      .wr_addr(fill_ptr_reg[ADDR_W-1:0]),
      .wr_data(wdata),
      .rd_en  (w_read),
      .rd_addr(read_ptr_reg[ADDR_W-1:0]),
      .rd_data(w_data)
  );

  // a stop gives back the beats of every burst whose AW was not issued
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr_reg  <= {PTR_W{1'b0}};
      issue_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (stop) begin
        fill_ptr_reg <= issue_ptr_reg;
      end else if (fill) begin
        fill_ptr_reg <= fill_ptr_reg + 1'b1;
      end
      if (grant) begin
        issue_ptr_reg <= issue_ptr_reg + {{(PTR_W - 5) {1'b0}}, burst_len};
      end
      if (w_read) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
    end
  end

  assign port_idle = !act_reg && cmd_empty && (fill_ptr_reg == read_ptr_reg);

endmodule
