`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_xform #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input                         clk,
    input                         rst_n,
    input                         job_start,
    input                         stop,
    input  [  `FRS_KS_LOGN_W-1:0] job_log_n,
    input                         cmd_valid,
    output                        cmd_ready,
    input  [    `FRS_KS_XC_W-1:0] cmd,
    output [   `FRS_KS_LID_W-1:0] lt_lid,
    input  [    `FRS_KS_LR_W-1:0] lt_rec,
    input                         tw_wr_en,
    input                         tw_wr_buf,
    input                         tw_wr_hi,
    input  [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    input  [   `FRS_KS_RES_W-1:0] tw_wr_data,
    input                         tw_built,
    output                        tw_freed,
    output                        rd_valid,
    input                         rd_ready,
    output [    `FRS_KS_RC_W-1:0] rd_cmd,
    input                         rdata_valid,
    output                        rdata_ready,
    input  [  `FRS_KS_AXI_DW-1:0] rdata,
    output                        wr_valid,
    input                         wr_ready,
    output [    `FRS_KS_WC_W-1:0] wr_cmd,
    output                        wdata_valid,
    input                         wdata_ready,
    output [  `FRS_KS_AXI_DW-1:0] wdata,
    input                         acc_valid,
    output                        acc_ready,
    input  [  `FRS_KS_QUAD_W-1:0] acc_data,
    output                        ul_valid,
    input                         ul_ready,
    output [  `FRS_KS_QUAD_W-1:0] ul_data,
    output                        lane_busy,
    output                        xform_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam XC_W = `FRS_KS_XC_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam AW = `FRS_KS_AXI_AW;
  localparam IDX_W = `FRS_KS_TW_IDX_W;
  localparam LO_BITS = `FRS_KS_TW_LO_BITS;
  localparam MONT_LAT = `FRS_MONT_LAT;
  localparam HI_W = LOG_N_MAX - 8;
  localparam PORTS = 2 * NUM_BF;
  localparam CMD_DEPTH = 2;
  localparam CMD_CNT_W = 2;

  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_LOADED = 2'd1;
  localparam [1:0] SLOT_XFORM = 2'd2;

  // command queue
  wire                 queue_rst_n = rst_n && !stop;
  wire                 queue_full;
  wire                 queue_empty;
  wire                 queue_pop;
  wire [     XC_W-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMD_CNT_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_ready = !queue_full && !stop;

  frs_fifo #(
      .WIDTH(XC_W),
      .DEPTH(CMD_DEPTH),
      .CNT_W(CMD_CNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (cmd_valid && cmd_ready),
      .push_data(cmd),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  // a half holds a command from the end of its load to the start of its transform, and its
  // result from the end of the transform until the unload has read it
  reg [1:0] slot_state_reg[0:1];
  reg [1:0] held_reg;
  reg [1:0] done_flag_reg;
  reg [1:0] prepped_reg;
  reg slot_inv_reg[0:1];
  reg slot_scale_reg[0:1];
  reg slot_dst_reg[0:1];
  reg [AW-1:0] slot_ul_addr_reg[0:1];
  reg [`FRS_KS_AREA_W-1:0] slot_ul_area_reg[0:1];
  reg [`FRS_KS_STEP_W-1:0] slot_step_reg[0:1];
  reg [LOGN_W-1:0] slot_log_n_reg[0:1];
  reg [RES_W-1:0] slot_q_reg[0:1];
  reg [RES_W-1:0] slot_qinv_reg[0:1];
  reg [RES_W-1:0] slot_factor_reg[0:1];
  reg [RES_W-1:0] slot_const_reg[0:1];

  reg xf_ptr_reg;
  reg ul_ptr_reg;

  wire [1:0] slot_empty = {slot_state_reg[1] == SLOT_EMPTY, slot_state_reg[0] == SLOT_EMPTY};

  // load
  wire ld_done;
  wire ld_done_half;
  // the load fields of a command end with its load
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XC_W-1:0] ld_done_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOGN_W-1:0] ld_done_log_n;
  wire [RES_W-1:0] ld_done_q;
  wire [RES_W-1:0] ld_done_qinv;
  wire [RES_W-1:0] ld_done_scale;
  wire ld_idle;
  wire ld_buf_en;
  wire ld_buf_half;
  wire [LOG_N_MAX-3:0] ld_buf_beat;
  wire [`FRS_KS_QUAD_W-1:0] ld_buf_data;

  wire ul_reading;
  wire ul_half;
  wire [LOG_N_MAX-2:0] ul_issued;
  wire ul_read_end;

  frs_ks_xform_load #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .stop       (stop),
      .job_log_n  (job_log_n),
      .head_valid (!queue_empty),
      .head       (queue_head),
      .pop        (queue_pop),
      .lt_lid     (lt_lid),
      .lt_rec     (lt_rec),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .rdata_valid(rdata_valid),
      .rdata_ready(rdata_ready),
      .rdata      (rdata),
      .acc_valid  (acc_valid),
      .acc_ready  (acc_ready),
      .acc_data   (acc_data),
      .slot_empty (slot_empty),
      .held       (held_reg),
      .ul_reading (ul_reading),
      .ul_half    (ul_half),
      .ul_issued  (ul_issued),
      .buf_en     (ld_buf_en),
      .buf_half   (ld_buf_half),
      .buf_beat   (ld_buf_beat),
      .buf_data   (ld_buf_data),
      .done       (ld_done),
      .done_half  (ld_done_half),
      .done_cmd   (ld_done_cmd),
      .done_log_n (ld_done_log_n),
      .done_q     (ld_done_q),
      .done_qinv  (ld_done_qinv),
      .done_scale (ld_done_scale),
      .idle       (ld_idle)
  );

  // table entries, registered once for the copies of all lanes
  reg              tw_en_reg;
  reg              tw_buf_wr_reg;
  reg              tw_hi_reg;
  reg  [IDX_W-1:0] tw_idx_reg;
  reg  [RES_W-1:0] tw_data_reg;
  reg              built_reg;
  reg  [      1:0] tw_avail_reg;
  reg              tw_buf_reg;
  reg  [RES_W-1:0] hi_last_reg                                                        [0:1];

  wire             xf_go;

  // psi^(3N/2) R is hi[3N/1024], the twiddle of every butterfly of an inverse's last stage
  wire [IDX_W-1:0] hi_last_idx = {{(IDX_W - 2) {1'b0}}, 2'b11} << (job_log_n - 4'd10);

  always @(posedge clk) begin
    if (!rst_n) begin
      tw_en_reg <= 1'b0;
    end else begin
      tw_en_reg <= tw_wr_en;
    end
  end

  always @(posedge clk) begin
    tw_buf_wr_reg <= tw_wr_buf;
    tw_hi_reg     <= tw_wr_hi;
    tw_idx_reg    <= tw_wr_idx;
    tw_data_reg   <= tw_wr_data;
    if (tw_en_reg && tw_hi_reg && (tw_idx_reg == hi_last_idx)) begin
      hi_last_reg[tw_buf_wr_reg] <= tw_data_reg;
    end
  end

  // the built pulse is delayed with the entries, so that no table is read before its last write
  always @(posedge clk) begin
    if (!rst_n || stop || job_start) begin
      built_reg    <= 1'b0;
      tw_avail_reg <= 2'd0;
      tw_buf_reg   <= 1'b0;
    end else begin
      built_reg <= tw_built;
      if (built_reg && !xf_go) begin
        tw_avail_reg <= tw_avail_reg + 1'b1;
      end else if (xf_go && !built_reg) begin
        tw_avail_reg <= tw_avail_reg - 1'b1;
      end
      if (xf_go) begin
        tw_buf_reg <= !tw_buf_reg;
      end
    end
  end

  // last-stage twiddle of the next transform, times the scale when the command is scaled
  wire xs = xf_ptr_reg;
  reg [MONT_LAT-1:0] prep_line_reg;
  reg prep_half_reg;

  wire prep_busy = |prep_line_reg;
  wire prep_go = (slot_state_reg[xs] == SLOT_LOADED) && !prepped_reg[xs] && !prep_busy &&
      (tw_avail_reg != 2'd0) && !stop;
  wire prep_mul = prep_go && slot_inv_reg[xs] && slot_scale_reg[xs];
  wire prep_end = prep_line_reg[MONT_LAT-1];
  wire [RES_W-1:0] prep_prod;
  /* verilator lint_off UNUSEDSIGNAL */
  wire prep_prod_valid;
  wire prep_prod_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mont_mul #(
      .A_W  (RES_W),
      .TAG_W(1)
  ) u_prep_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prep_mul),
      .in_a     (hi_last_reg[tw_buf_reg]),
      .in_b     (slot_factor_reg[xs]),
      .in_q     (slot_q_reg[xs]),
      .in_qinv  (slot_qinv_reg[xs]),
      .in_tag   (1'b0),
      .out_valid(prep_prod_valid),
      .out_p    (prep_prod),
      .out_tag  (prep_prod_tag)
  );

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      prep_line_reg <= {MONT_LAT{1'b0}};
    end else begin
      prep_line_reg <= {prep_line_reg[MONT_LAT-2:0], prep_mul};
    end
  end

  always @(posedge clk) begin
    if (prep_mul) begin
      prep_half_reg <= xs;
    end
  end

  // transform
  wire ctrl_ready;
  wire ctrl_busy;
  wire xf_done;
  wire xf_done_half;
  wire ctrl_freed;

  wire tw_rd_en;
  wire tw_rd_buf;
  wire [NUM_BF*LO_BITS-1:0] tw_rd_lo;
  wire [NUM_BF*HI_W-1:0] tw_rd_hi;
  wire tw_mul_en;
  wire [RES_W-1:0] tw_q;
  wire [RES_W-1:0] tw_qinv;
  wire xf_rd_en;
  wire xf_rd_half;
  wire [PORTS*LOG_N_MAX-1:0] xf_rd_addr;
  wire [PORTS*RES_W-1:0] xf_rd_data;
  wire [RES_W-1:0] pre_q;
  wire mul_en;
  wire mul_gs;
  wire mul_last;
  wire mul_scale;
  wire [RES_W-1:0] mul_q;
  wire [RES_W-1:0] mul_qinv;
  wire [RES_W-1:0] mul_const;
  wire [RES_W-1:0] mul_factor;
  wire [RES_W-1:0] post_q;
  wire out_gs;
  wire out_scale;
  wire xf_wr_en;
  wire xf_wr_half;
  wire [PORTS*LOG_N_MAX-1:0] xf_wr_addr;
  wire [PORTS*RES_W-1:0] xf_wr_data;

  assign xf_go = (slot_state_reg[xs] == SLOT_LOADED) && prepped_reg[xs] && !held_reg[xs] &&
      (tw_avail_reg != 2'd0) && ctrl_ready;

  frs_ks_xform_ctrl #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (stop),
      .start       (xf_go),
      .ready       (ctrl_ready),
      .start_inv   (slot_inv_reg[xs]),
      .start_scale (slot_scale_reg[xs]),
      .start_half  (xs),
      .start_buf   (tw_buf_reg),
      .start_log_n (slot_log_n_reg[xs]),
      .start_q     (slot_q_reg[xs]),
      .start_qinv  (slot_qinv_reg[xs]),
      .start_factor(slot_factor_reg[xs]),
      .start_const (slot_const_reg[xs]),
      .lane_busy   (lane_busy),
      .busy        (ctrl_busy),
      .tw_rd_en    (tw_rd_en),
      .tw_rd_buf   (tw_rd_buf),
      .tw_rd_lo    (tw_rd_lo),
      .tw_rd_hi    (tw_rd_hi),
      .tw_mul_en   (tw_mul_en),
      .tw_q        (tw_q),
      .tw_qinv     (tw_qinv),
      .tw_freed    (ctrl_freed),
      .xf_rd_en    (xf_rd_en),
      .xf_rd_half  (xf_rd_half),
      .xf_rd_addr  (xf_rd_addr),
      .pre_q       (pre_q),
      .mul_en      (mul_en),
      .mul_gs      (mul_gs),
      .mul_last    (mul_last),
      .mul_scale   (mul_scale),
      .mul_q       (mul_q),
      .mul_qinv    (mul_qinv),
      .mul_const   (mul_const),
      .mul_factor  (mul_factor),
      .post_q      (post_q),
      .out_gs      (out_gs),
      .out_scale   (out_scale),
      .xf_wr_en    (xf_wr_en),
      .xf_wr_half  (xf_wr_half),
      .xf_wr_addr  (xf_wr_addr),
      .done        (xf_done),
      .done_half   (xf_done_half)
  );

  assign tw_freed = ctrl_freed && !stop;

  // lanes
  genvar lane;

  generate
    for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_lane
      frs_ks_xform_lane #(
          .HI_W(HI_W)
      ) u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .tw_wr_en  (tw_en_reg),
          .tw_wr_buf (tw_buf_wr_reg),
          .tw_wr_hi  (tw_hi_reg),
          .tw_wr_idx (tw_idx_reg),
          .tw_wr_data(tw_data_reg),
          .tw_rd_en  (tw_rd_en),
          .tw_rd_buf (tw_rd_buf),
          .tw_rd_lo  (tw_rd_lo[lane*LO_BITS+:LO_BITS]),
          .tw_rd_hi  (tw_rd_hi[lane*HI_W+:HI_W]),
          .tw_mul_en (tw_mul_en),
          .tw_q      (tw_q),
          .tw_qinv   (tw_qinv),
          .in_u      (xf_rd_data[(2*lane)*RES_W+:RES_W]),
          .in_v      (xf_rd_data[(2*lane+1)*RES_W+:RES_W]),
          .pre_q     (pre_q),
          .mul_en    (mul_en),
          .mul_gs    (mul_gs),
          .mul_last  (mul_last),
          .mul_scale (mul_scale),
          .mul_q     (mul_q),
          .mul_qinv  (mul_qinv),
          .mul_const (mul_const),
          .mul_factor(mul_factor),
          .post_q    (post_q),
          .out_gs    (out_gs),
          .out_scale (out_scale),
          .out_u     (xf_wr_data[(2*lane)*RES_W+:RES_W]),
          .out_v     (xf_wr_data[(2*lane+1)*RES_W+:RES_W])
      );
    end
  endgenerate

  // unload
  wire ul_ready_start;
  wire ul_idle;
  wire ul_go = done_flag_reg[ul_ptr_reg] && ul_ready_start;
  wire us = ul_ptr_reg;
  wire ul_buf_en;
  wire [LOG_N_MAX-3:0] ul_buf_beat;
  wire [`FRS_KS_QUAD_W-1:0] ul_buf_data;

  frs_ks_xform_unload #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_unload (
      .clk        (clk),
      .rst_n      (rst_n),
      .stop       (stop),
      .start      (ul_go),
      .ready      (ul_ready_start),
      .start_half (us),
      .start_dst  (slot_dst_reg[us]),
      .start_addr (slot_ul_addr_reg[us]),
      .start_area (slot_ul_area_reg[us]),
      .start_step (slot_step_reg[us]),
      .start_log_n(slot_log_n_reg[us]),
      .reading    (ul_reading),
      .half       (ul_half),
      .issued     (ul_issued),
      .read_end   (ul_read_end),
      .buf_en     (ul_buf_en),
      .buf_beat   (ul_buf_beat),
      .buf_data   (ul_buf_data),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_cmd     (wr_cmd),
      .wdata_valid(wdata_valid),
      .wdata_ready(wdata_ready),
      .wdata      (wdata),
      .mac_valid  (ul_valid),
      .mac_ready  (ul_ready),
      .mac_data   (ul_data),
      .idle       (ul_idle)
  );

  // buffer
  frs_ks_xform_buf #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .stop      (stop),
      .xf_rd_en  (xf_rd_en),
      .xf_rd_half(xf_rd_half),
      .xf_rd_addr(xf_rd_addr),
      .xf_rd_data(xf_rd_data),
      .xf_wr_en  (xf_wr_en),
      .xf_wr_half(xf_wr_half),
      .xf_wr_addr(xf_wr_addr),
      .xf_wr_data(xf_wr_data),
      .ld_en     (ld_buf_en),
      .ld_half   (ld_buf_half),
      .ld_beat   (ld_buf_beat),
      .ld_data   (ld_buf_data),
      .ul_en     (ul_buf_en),
      .ul_half   (ul_half),
      .ul_beat   (ul_buf_beat),
      .ul_data   (ul_buf_data)
  );

  // half bookkeeping
  genvar half;

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire loaded = ld_done && (ld_done_half == half);
      wire started = xf_go && (xs == half);
      wire finished = xf_done && (xf_done_half == half);
      wire unloading = ul_go && (us == half);
      wire drained = ul_read_end && (ul_half == half);
      wire prepared = (prep_go && !prep_mul && (xs == half)) || (prep_end && (prep_half_reg == half));

      always @(posedge clk) begin
        if (!rst_n || stop) begin
          slot_state_reg[half] <= SLOT_EMPTY;
          held_reg[half]       <= 1'b0;
          done_flag_reg[half]  <= 1'b0;
          prepped_reg[half]    <= 1'b0;
        end else begin
          if (loaded) begin
            slot_state_reg[half] <= SLOT_LOADED;
          end else if (started) begin
            slot_state_reg[half] <= SLOT_XFORM;
          end else if (finished) begin
            slot_state_reg[half] <= SLOT_EMPTY;
          end
          if (finished) begin
            held_reg[half] <= 1'b1;
          end else if (drained) begin
            held_reg[half] <= 1'b0;
          end
          if (finished) begin
            done_flag_reg[half] <= 1'b1;
          end else if (unloading) begin
            done_flag_reg[half] <= 1'b0;
          end
          if (loaded) begin
            prepped_reg[half] <= 1'b0;
          end else if (prepared) begin
            prepped_reg[half] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (loaded) begin
          slot_inv_reg[half]     <= ld_done_cmd[`FRS_KS_XC_DIR] == `FRS_KS_DIR_INV;
          slot_scale_reg[half]   <= ld_done_cmd[`FRS_KS_XC_SCALE_EN];
          slot_dst_reg[half]     <= ld_done_cmd[`FRS_KS_XC_UL_DST];
          slot_ul_addr_reg[half] <= ld_done_cmd[`FRS_KS_XC_UL_ADDR];
          slot_ul_area_reg[half] <= ld_done_cmd[`FRS_KS_XC_UL_AREA];
          slot_step_reg[half]    <= ld_done_cmd[`FRS_KS_XC_STEP];
          slot_log_n_reg[half]   <= ld_done_log_n;
          slot_q_reg[half]       <= ld_done_q;
          slot_qinv_reg[half]    <= ld_done_qinv;
          slot_factor_reg[half]  <= ld_done_scale;
        end
        if (prep_go && !prep_mul && (xs == half)) begin
          slot_const_reg[half] <= hi_last_reg[tw_buf_reg];
        end else if (prep_end && (prep_half_reg == half)) begin
          slot_const_reg[half] <= prep_prod;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      xf_ptr_reg <= 1'b0;
      ul_ptr_reg <= 1'b0;
    end else begin
      if (xf_go) begin
        xf_ptr_reg <= !xf_ptr_reg;
      end
      if (ul_go) begin
        ul_ptr_reg <= !ul_ptr_reg;
      end
    end
  end

  assign xform_idle = queue_empty && ld_idle && (&slot_empty) && !(|held_reg) && !ctrl_busy &&
      ul_idle && !prep_busy;

endmodule
