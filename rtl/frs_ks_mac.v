`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_mac #(
    parameter LOG_N_MAX = 16
) (
    input                       clk,
    input                       rst_n,
    input                       job_start,
    input                       stop,
    input  [`FRS_KS_LOGN_W-1:0] job_log_n,
    input                       cmd_valid,
    output                      cmd_ready,
    input  [  `FRS_KS_MC_W-1:0] cmd,
    output [ `FRS_KS_LID_W-1:0] lt_lid,
    input  [  `FRS_KS_LR_W-1:0] lt_rec,
    output                      key0_rd_valid,
    input                       key0_rd_ready,
    output [  `FRS_KS_RC_W-1:0] key0_rd_cmd,
    input                       key0_rdata_valid,
    output                      key0_rdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] key0_rdata,
    output                      key1_rd_valid,
    input                       key1_rd_ready,
    output [  `FRS_KS_RC_W-1:0] key1_rd_cmd,
    input                       key1_rdata_valid,
    output                      key1_rdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] key1_rdata,
    output                      direct_rd_valid,
    input                       direct_rd_ready,
    output [  `FRS_KS_RC_W-1:0] direct_rd_cmd,
    input                       direct_rdata_valid,
    output                      direct_rdata_ready,
    input  [`FRS_KS_AXI_DW-1:0] direct_rdata,
    output                      out_wr_valid,
    input                       out_wr_ready,
    output [  `FRS_KS_WC_W-1:0] out_wr_cmd,
    output                      out_wdata_valid,
    input                       out_wdata_ready,
    output [`FRS_KS_AXI_DW-1:0] out_wdata,
    input                       ul_valid,
    output                      ul_ready,
    input  [`FRS_KS_QUAD_W-1:0] ul_data,
    output                      acc_valid,
    input                       acc_ready,
    output [`FRS_KS_QUAD_W-1:0] acc_data,
    output                      mac_idle
);

  localparam RES_W = `FRS_KS_RES_W;
  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam DW = `FRS_KS_AXI_DW;
  localparam WORD_W = DW / 4;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam BEATS_W = `FRS_KS_BEATS_W;
  localparam QW = LOG_N_MAX - 2;
  localparam DEPTH = 1 << QW;
  localparam NUM_ACC = 3;
  localparam ID_W = 2;
  localparam [NUM_ACC-1:0] ALL_FREE = {NUM_ACC{1'b1}};

  // control line, counted in cycles from the multiplier input; the
  // read-modify-write read leaves three cycles ahead of the products
  localparam MONT_LAT = `FRS_MONT_LAT;
  localparam RMW_AT = MONT_LAT - 3;
  localparam MID_AT = MONT_LAT;
  localparam WR_AT = MONT_LAT + 1;
  localparam LINE_LEN = WR_AT;

  // combine operands reach the multipliers three cycles after the quad
  localparam PRE_LEN = 3;

  localparam L_COMB = 0;
  localparam L_FIRST = 1;
  localparam L_DONE = 2;
  localparam L_KIND = 3;
  localparam L_A0 = 4;
  localparam L_A1 = L_A0 + ID_W;
  localparam L_WORD = L_A1 + ID_W;
  localparam L_Q = L_WORD + QW;
  localparam LINE_W = L_Q + RES_W;

  localparam OUT_BANK_DEPTH = 16;
  localparam BANK_CNT_W = 5;
  localparam OUT_DEPTH = 2 * OUT_BANK_DEPTH;
  localparam OUT_CNT_W = BANK_CNT_W + 1;
  localparam [OUT_CNT_W-1:0] OUT_SPACE = OUT_DEPTH;

  integer               acc;
  integer               index;

  wire                  clear = stop || job_start;
  wire                  fifo_rst_n = rst_n && !clear;

  // job geometry
  reg     [     QW-1:0] quad_max_reg;
  reg     [BEATS_W-1:0] beats_reg;
  wire    [     QW-1:0] quad_max_next;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < QW; bit_index = bit_index + 1) begin : g_quad_max
      localparam integer LIMIT_INT = bit_index + 3;
      localparam [LOGN_W-1:0] LIMIT = LIMIT_INT[LOGN_W-1:0];
      assign quad_max_next[bit_index] = (job_log_n >= LIMIT);
    end
  endgenerate

  always @(posedge clk) begin
    quad_max_reg <= quad_max_next;
    beats_reg    <= {{(BEATS_W - QW) {1'b0}}, quad_max_reg} + 1'b1;
  end

  // command front
  wire             ex_valid;
  wire             ex_pop;
  wire             ex_op;
  wire             ex_src;
  wire             ex_first;
  wire             ex_last;
  wire             ex_kind;
  wire             ex_part;
  wire [RES_W-1:0] ex_q;
  wire [RES_W-1:0] ex_qinv;
  wire [RES_W-1:0] ex_c1;
  wire [RES_W-1:0] ex_c2;
  wire             front_idle;

  frs_ks_mac_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .stop           (stop),
      .beats          (beats_reg),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .lt_lid         (lt_lid),
      .lt_rec         (lt_rec),
      .key0_rd_valid  (key0_rd_valid),
      .key0_rd_ready  (key0_rd_ready),
      .key0_rd_cmd    (key0_rd_cmd),
      .key1_rd_valid  (key1_rd_valid),
      .key1_rd_ready  (key1_rd_ready),
      .key1_rd_cmd    (key1_rd_cmd),
      .direct_rd_valid(direct_rd_valid),
      .direct_rd_ready(direct_rd_ready),
      .direct_rd_cmd  (direct_rd_cmd),
      .out_wr_valid   (out_wr_valid),
      .out_wr_ready   (out_wr_ready),
      .out_wr_cmd     (out_wr_cmd),
      .ex_valid       (ex_valid),
      .ex_pop         (ex_pop),
      .ex_op          (ex_op),
      .ex_src         (ex_src),
      .ex_first       (ex_first),
      .ex_last        (ex_last),
      .ex_kind        (ex_kind),
      .ex_part        (ex_part),
      .ex_q           (ex_q),
      .ex_qinv        (ex_qinv),
      .ex_c1          (ex_c1),
      .ex_c2          (ex_c2),
      .front_idle     (front_idle)
  );

  // current command
  reg cur_valid_reg;
  reg cur_op_reg;
  reg cur_src_reg;
  reg cur_last_reg;
  reg cur_first_reg;
  reg cur_kind_reg;
  reg cur_part_reg;
  reg [RES_W-1:0] cur_q_reg;
  reg [RES_W-1:0] cur_qinv_reg;
  reg [RES_W-1:0] cur_c1_reg;
  reg [RES_W-1:0] cur_c2_reg;
  reg [QW-1:0] cur_word_reg;
  reg cur_ready_reg;

  // accumulators: free list and the pair of the open target
  reg [NUM_ACC-1:0] free_mask_reg;
  reg [ID_W-1:0] tgt_a0_reg;
  reg [ID_W-1:0] tgt_a1_reg;
  reg [1:0] comb_hold_reg;

  wire cur_raised = cur_valid_reg && (cur_op_reg == `FRS_KS_MOP_RAISED);
  wire cur_comb = cur_valid_reg && (cur_op_reg == `FRS_KS_MOP_COMBINE);
  wire cur_direct = (cur_src_reg == `FRS_KS_MSRC_DIRECT);
  wire word_last = (cur_word_reg == quad_max_reg);

  // pairs waiting for their combines
  wire [2*ID_W-1:0] comb_head;
  wire comb_empty;
  wire [ID_W-1:0] comb_id = cur_part_reg ? comb_head[2*ID_W-1:ID_W] : comb_head[ID_W-1:0];

  // output beats: a combine quad is started only with room for it
  wire [OUT_CNT_W-1:0] out_level;
  reg [OUT_CNT_W-1:0] out_flight_reg;
  wire out_room = (out_level + out_flight_reg) < OUT_SPACE;

  // firing
  wire src_valid = cur_direct ? direct_rdata_valid : ul_valid;
  wire raised_fire = cur_raised && cur_ready_reg && (comb_hold_reg == 2'd0) && src_valid
                   && key0_rdata_valid && key1_rdata_valid && !clear;
  wire comb_fire = cur_comb && !comb_empty && out_room && ul_valid && !clear;
  wire fire = raised_fire || comb_fire;
  wire cur_end = fire && word_last;

  // a target's first raised limb takes two free accumulators
  wire free_two = (free_mask_reg == 3'b011) || (free_mask_reg == 3'b101)
                || (free_mask_reg == 3'b110) || (free_mask_reg == 3'b111);
  wire alloc_go = cur_raised && !cur_ready_reg && free_two && !clear;

  assign ex_pop = ex_valid && !clear && (!cur_valid_reg || cur_end);

  assign ul_ready = stop || comb_fire || (raised_fire && !cur_direct);
  assign key0_rdata_ready = stop || raised_fire;
  assign key1_rdata_ready = stop || raised_fire;
  assign direct_rdata_ready = stop || (raised_fire && cur_direct);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid_reg <= 1'b0;
      cur_ready_reg <= 1'b0;
      cur_word_reg  <= {QW{1'b0}};
    end else if (ex_pop) begin
      cur_valid_reg <= 1'b1;
      cur_ready_reg <= !(ex_op == `FRS_KS_MOP_RAISED && ex_first);
      cur_word_reg  <= {QW{1'b0}};
    end else begin
      if (cur_end) begin
        cur_valid_reg <= 1'b0;
      end
      if (alloc_go) begin
        cur_ready_reg <= 1'b1;
      end
      if (fire) begin
        cur_word_reg <= cur_word_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ex_pop) begin
      cur_op_reg    <= ex_op;
      cur_src_reg   <= ex_src;
      cur_first_reg <= ex_first;
      cur_last_reg  <= ex_last;
      cur_kind_reg  <= ex_kind;
      cur_part_reg  <= ex_part;
      cur_q_reg     <= ex_q;
      cur_qinv_reg  <= ex_qinv;
      cur_c1_reg    <= ex_c1;
      cur_c2_reg    <= ex_c2;
    end
  end

  reg [ID_W-1:0] alloc_a0;
  reg [ID_W-1:0] alloc_a1;

  always @(*) begin
    if (!free_mask_reg[0]) begin
      alloc_a0 = 2'd1;
      alloc_a1 = 2'd2;
    end else if (!free_mask_reg[1]) begin
      alloc_a0 = 2'd0;
      alloc_a1 = 2'd2;
    end else begin
      alloc_a0 = 2'd0;
      alloc_a1 = 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tgt_a0_reg <= 2'd0;
      tgt_a1_reg <= 2'd1;
    end else if (alloc_go) begin
      tgt_a0_reg <= alloc_a0;
      tgt_a1_reg <= alloc_a1;
    end
  end

  wire               load_free;
  wire [   ID_W-1:0] load_free_id;
  reg                comb_free;
  reg  [   ID_W-1:0] comb_free_id;
  reg  [NUM_ACC-1:0] free_mask_next;

  always @(*) begin
    free_mask_next = free_mask_reg;
    if (alloc_go) begin
      free_mask_next[alloc_a0] = 1'b0;
      free_mask_next[alloc_a1] = 1'b0;
    end
    if (load_free) begin
      free_mask_next[load_free_id] = 1'b1;
    end
    if (comb_free) begin
      free_mask_next[comb_free_id] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      free_mask_reg <= ALL_FREE;
      comb_hold_reg <= 2'd0;
    end else begin
      free_mask_reg <= free_mask_next;
      if (comb_fire) begin
        comb_hold_reg <= 2'd2;
      end else if (comb_hold_reg != 2'd0) begin
        comb_hold_reg <= comb_hold_reg - 1'b1;
      end
    end
  end

  // raised quads and key quads, low 36 bits of each word
  reg [QUAD_W-1:0] src_quad;
  reg [QUAD_W-1:0] key0_quad;
  reg [QUAD_W-1:0] key1_quad;

  always @(*) begin
    for (index = 0; index < 4; index = index + 1) begin
      if (cur_direct) begin
        src_quad[RES_W*index+:RES_W] = direct_rdata[WORD_W*index+:RES_W];
      end else begin
        src_quad[RES_W*index+:RES_W] = ul_data[RES_W*index+:RES_W];
      end
      key0_quad[RES_W*index+:RES_W] = key0_rdata[WORD_W*index+:RES_W];
      key1_quad[RES_W*index+:RES_W] = key1_rdata[WORD_W*index+:RES_W];
    end
  end

  reg              s1_valid_reg;
  reg [QUAD_W-1:0] s1_x_reg;
  reg [QUAD_W-1:0] s1_k0_reg;
  reg [QUAD_W-1:0] s1_k1_reg;
  reg [LINE_W-1:0] s1_ctl_reg;
  reg [ RES_W-1:0] s1_qinv_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= raised_fire;
    end
  end

  always @(posedge clk) begin
    if (raised_fire) begin
      s1_x_reg               <= src_quad;
      s1_k0_reg              <= key0_quad;
      s1_k1_reg              <= key1_quad;
      s1_ctl_reg[L_COMB]     <= 1'b0;
      s1_ctl_reg[L_FIRST]    <= cur_first_reg;
      s1_ctl_reg[L_DONE]     <= cur_last_reg && word_last;
      s1_ctl_reg[L_KIND]     <= cur_kind_reg;
      s1_ctl_reg[L_A0+:ID_W] <= tgt_a0_reg;
      s1_ctl_reg[L_A1+:ID_W] <= tgt_a1_reg;
      s1_ctl_reg[L_WORD+:QW] <= cur_word_reg;
      s1_ctl_reg[L_Q+:RES_W] <= cur_q_reg;
      s1_qinv_reg            <= cur_qinv_reg;
    end
  end

  // combine operands wait for the accumulator word
  reg [PRE_LEN:1] pre_valid_reg;
  reg [QUAD_W-1:0] pre_z_reg[1:PRE_LEN];
  reg [ID_W-1:0] pre_id_reg[1:PRE_LEN];
  reg [RES_W-1:0] pre_q_reg[1:PRE_LEN];
  reg [RES_W-1:0] pre_qinv_reg[1:PRE_LEN];
  reg [RES_W-1:0] pre_c1_reg[1:PRE_LEN];
  reg [RES_W-1:0] pre_c2_reg[1:PRE_LEN];
  reg pre_last_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pre_valid_reg <= {PRE_LEN{1'b0}};
      comb_free     <= 1'b0;
    end else begin
      pre_valid_reg <= {pre_valid_reg[PRE_LEN-1:1], comb_fire};
      comb_free     <= pre_valid_reg[1] && pre_last_reg;
    end
  end

  always @(posedge clk) begin
    if (comb_fire) begin
      pre_z_reg[1]    <= ul_data;
      pre_id_reg[1]   <= comb_id;
      pre_q_reg[1]    <= cur_q_reg;
      pre_qinv_reg[1] <= cur_qinv_reg;
      pre_c1_reg[1]   <= cur_c1_reg;
      pre_c2_reg[1]   <= cur_c2_reg;
      pre_last_reg    <= word_last;
    end
    for (stage = 2; stage <= PRE_LEN; stage = stage + 1) begin
      if (pre_valid_reg[stage-1]) begin
        pre_z_reg[stage]    <= pre_z_reg[stage-1];
        pre_id_reg[stage]   <= pre_id_reg[stage-1];
        pre_q_reg[stage]    <= pre_q_reg[stage-1];
        pre_qinv_reg[stage] <= pre_qinv_reg[stage-1];
        pre_c1_reg[stage]   <= pre_c1_reg[stage-1];
        pre_c2_reg[stage]   <= pre_c2_reg[stage-1];
      end
    end
    comb_free_id <= pre_id_reg[1];
  end

  // accumulator RAMs, with every read captured in a register
  wire [NUM_ACC*QUAD_W-1:0] ram_rd_data;
  reg [NUM_ACC*QUAD_W-1:0] ram_cap_reg;
  reg [NUM_ACC-1:0] ram_rd_en_reg;
  reg [QW-1:0] ram_rd_addr_reg[0:NUM_ACC-1];
  reg [NUM_ACC-1:0] ram_wr_en_reg;
  reg [NUM_ACC-1:0] ram_wr_sel_reg;
  reg [QW-1:0] ram_wr_addr_reg[0:NUM_ACC-1];
  wire [QUAD_W-1:0] lane_r0;
  wire [QUAD_W-1:0] lane_r1;

  always @(posedge clk) begin
    ram_cap_reg <= ram_rd_data;
  end

  genvar ram_index;
  generate
    for (ram_index = 0; ram_index < NUM_ACC; ram_index = ram_index + 1) begin : g_ram
      frs_ram_1r1w #(
          .WIDTH (QUAD_W),
          .DEPTH (DEPTH),
          .ADDR_W(QW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en_reg[ram_index]),
          .wr_addr(ram_wr_addr_reg[ram_index]),
          .wr_data(ram_wr_sel_reg[ram_index] ? lane_r1 : lane_r0),
          .rd_en  (ram_rd_en_reg[ram_index]),
          .rd_addr(ram_rd_addr_reg[ram_index]),
          .rd_data(ram_rd_data[ram_index*QUAD_W+:QUAD_W])
      );
    end
  endgenerate

  function [QUAD_W-1:0] cap_of;
    input [NUM_ACC*QUAD_W-1:0] cap;
    input [ID_W-1:0] id;
    begin
      case (id)
        2'd1: cap_of = cap[QUAD_W+:QUAD_W];
        2'd2: cap_of = cap[2*QUAD_W+:QUAD_W];
        default: cap_of = cap[0+:QUAD_W];
      endcase
    end
  endfunction

  // control line
  reg [LINE_LEN:1] line_valid_reg;
  reg [LINE_W*LINE_LEN-1:0] line_reg;
  reg [LINE_W-1:0] line_in;

  wire comb_in = pre_valid_reg[PRE_LEN];

  always @(*) begin
    if (comb_in) begin
      line_in             = {LINE_W{1'b0}};
      line_in[L_COMB]     = 1'b1;
      line_in[L_Q+:RES_W] = pre_q_reg[PRE_LEN];
    end else begin
      line_in = s1_ctl_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      line_valid_reg <= {LINE_LEN{1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[LINE_LEN-1:1], s1_valid_reg || comb_in};
    end
  end

  always @(posedge clk) begin
    line_reg <= {line_reg[LINE_W*(LINE_LEN-1)-1:0], line_in};
  end

  wire [LINE_W-1:0] rmw_ctl = line_reg[LINE_W*(RMW_AT-1)+:LINE_W];
  wire [LINE_W-1:0] mid_ctl = line_reg[LINE_W*(MID_AT-1)+:LINE_W];
  wire [LINE_W-1:0] wr_ctl = line_reg[LINE_W*(WR_AT-1)+:LINE_W];
  wire wr_raised = line_valid_reg[WR_AT] && !wr_ctl[L_COMB];

  // lanes
  wire [QUAD_W-1:0] comb_acc = cap_of(ram_cap_reg, pre_id_reg[PRE_LEN]);
  wire [QUAD_W-1:0] mid_acc0 = cap_of(ram_cap_reg, mid_ctl[L_A0+:ID_W]);
  wire [QUAD_W-1:0] mid_acc1 = cap_of(ram_cap_reg, mid_ctl[L_A1+:ID_W]);
  wire [RES_W-1:0] in_q = comb_in ? pre_q_reg[PRE_LEN] : s1_ctl_reg[L_Q+:RES_W];
  wire [RES_W-1:0] in_qinv = comb_in ? pre_qinv_reg[PRE_LEN] : s1_qinv_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      frs_ks_mac_lane u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (s1_valid_reg || comb_in),
          .in_comb  (comb_in),
          .in_x     (s1_x_reg[RES_W*lane+:RES_W]),
          .in_k0    (s1_k0_reg[RES_W*lane+:RES_W]),
          .in_k1    (s1_k1_reg[RES_W*lane+:RES_W]),
          .in_acc   (comb_acc[RES_W*lane+:RES_W]),
          .in_z     (pre_z_reg[PRE_LEN][RES_W*lane+:RES_W]),
          .in_c1    (pre_c1_reg[PRE_LEN]),
          .in_c2    (pre_c2_reg[PRE_LEN]),
          .in_q     (in_q),
          .in_qinv  (in_qinv),
          .mid_comb (mid_ctl[L_COMB]),
          .mid_first(mid_ctl[L_FIRST]),
          .mid_q    (mid_ctl[L_Q+:RES_W]),
          .mid_acc0 (mid_acc0[RES_W*lane+:RES_W]),
          .mid_acc1 (mid_acc1[RES_W*lane+:RES_W]),
          .out_r0   (lane_r0[RES_W*lane+:RES_W]),
          .out_r1   (lane_r1[RES_W*lane+:RES_W])
      );
    end
  endgenerate

  // acc load to the transform unit
  wire            load_rd_valid;
  wire [ID_W-1:0] load_rd_id;
  wire [  QW-1:0] load_rd_addr;
  wire            load_idle;
  reg             done_push_reg;
  reg             done_kind_reg;
  reg  [ID_W-1:0] done_a0_reg;
  reg  [ID_W-1:0] done_a1_reg;

  frs_ks_mac_load #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .stop      (stop),
      .quad_max  (quad_max_reg),
      .pair_push (done_push_reg && (done_kind_reg == `FRS_KS_KIND_P)),
      .pair_a0   (done_a0_reg),
      .pair_a1   (done_a1_reg),
      .rd_valid  (load_rd_valid),
      .rd_id     (load_rd_id),
      .rd_addr   (load_rd_addr),
      .cap_data  (ram_cap_reg),
      .acc_valid (acc_valid),
      .acc_ready (acc_ready),
      .acc_data  (acc_data),
      .free_valid(load_free),
      .free_id   (load_free_id),
      .load_idle (load_idle)
  );

  // RAM requests: products, combine and load never share an accumulator
  wire rmw_rd = line_valid_reg[RMW_AT] && !rmw_ctl[L_COMB] && !rmw_ctl[L_FIRST];
  reg [NUM_ACC-1:0] rd_en_next;
  reg [QW-1:0] rd_addr_next[0:NUM_ACC-1];

  always @(*) begin
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      rd_en_next[acc]   = 1'b0;
      rd_addr_next[acc] = load_rd_addr;
      if (rmw_rd && ((rmw_ctl[L_A0+:ID_W] == acc[ID_W-1:0])
                     || (rmw_ctl[L_A1+:ID_W] == acc[ID_W-1:0]))) begin
        rd_en_next[acc]   = 1'b1;
        rd_addr_next[acc] = rmw_ctl[L_WORD+:QW];
      end else if (comb_fire && (comb_id == acc[ID_W-1:0])) begin
        rd_en_next[acc]   = 1'b1;
        rd_addr_next[acc] = cur_word_reg;
      end else if (load_rd_valid && (load_rd_id == acc[ID_W-1:0])) begin
        rd_en_next[acc] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ram_rd_en_reg <= {NUM_ACC{1'b0}};
      ram_wr_en_reg <= {NUM_ACC{1'b0}};
      done_push_reg <= 1'b0;
    end else begin
      ram_rd_en_reg <= rd_en_next;
      for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
        ram_wr_en_reg[acc] <= wr_raised && ((wr_ctl[L_A0+:ID_W] == acc[ID_W-1:0])
                                            || (wr_ctl[L_A1+:ID_W] == acc[ID_W-1:0]));
      end
      done_push_reg <= wr_raised && wr_ctl[L_DONE];
    end
  end

  always @(posedge clk) begin
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      ram_rd_addr_reg[acc] <= rd_addr_next[acc];
      ram_wr_addr_reg[acc] <= wr_ctl[L_WORD+:QW];
      ram_wr_sel_reg[acc]  <= (wr_ctl[L_A1+:ID_W] == acc[ID_W-1:0]);
    end
    done_kind_reg <= wr_ctl[L_KIND];
    done_a0_reg   <= wr_ctl[L_A0+:ID_W];
    done_a1_reg   <= wr_ctl[L_A1+:ID_W];
  end

  // Q pairs wait here for COMBINE 0 and COMBINE 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire comb_full;
  wire [1:0] comb_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire comb_pop = comb_fire && word_last && cur_part_reg;

  frs_fifo #(
      .WIDTH(2 * ID_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_comb_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (done_push_reg && (done_kind_reg == `FRS_KS_KIND_Q)),
      .push_data({done_a1_reg, done_a0_reg}),
      .full     (comb_full),
      .pop      (comb_pop),
      .pop_data (comb_head),
      .empty    (comb_empty),
      .level    (comb_level)
  );

  // output beats, in two banks of 16 quads taken in turn; one buffer deep
  // enough for the 17-cycle combine path would pass the flop array limit
  reg out_push_reg;
  reg out_push_bank_reg;
  reg out_pop_bank_reg;
  wire [QUAD_W-1:0] out_head;
  wire out_empty;
  wire out_pop = out_wdata_valid && out_wdata_ready;
  wire [2*QUAD_W-1:0] bank_head;
  wire [1:0] bank_empty;
  wire [2*BANK_CNT_W-1:0] bank_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] bank_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_push_reg      <= 1'b0;
      out_push_bank_reg <= 1'b0;
      out_pop_bank_reg  <= 1'b0;
      out_flight_reg    <= {OUT_CNT_W{1'b0}};
    end else begin
      out_push_reg <= line_valid_reg[WR_AT] && wr_ctl[L_COMB];
      if (out_push_reg) begin
        out_push_bank_reg <= !out_push_bank_reg;
      end
      if (out_pop) begin
        out_pop_bank_reg <= !out_pop_bank_reg;
      end
      if (comb_fire && !out_push_reg) begin
        out_flight_reg <= out_flight_reg + 1'b1;
      end else if (out_push_reg && !comb_fire) begin
        out_flight_reg <= out_flight_reg - 1'b1;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_out_bank
      frs_fifo #(
          .WIDTH(QUAD_W),
          .DEPTH(OUT_BANK_DEPTH),
          .CNT_W(BANK_CNT_W)
      ) u_out_fifo (
          .clk      (clk),
          .rst_n    (fifo_rst_n),
          .push     (out_push_reg && (out_push_bank_reg == bank[0])),
          .push_data(lane_r0),
          .full     (bank_full[bank]),
          .pop      (out_pop && (out_pop_bank_reg == bank[0])),
          .pop_data (bank_head[QUAD_W*bank+:QUAD_W]),
          .empty    (bank_empty[bank]),
          .level    (bank_level[BANK_CNT_W*bank+:BANK_CNT_W])
      );
    end
  endgenerate

  assign out_head = out_pop_bank_reg ? bank_head[QUAD_W+:QUAD_W] : bank_head[0+:QUAD_W];
  assign out_empty = out_pop_bank_reg ? bank_empty[1] : bank_empty[0];
  assign out_level = {1'b0, bank_level[0+:BANK_CNT_W]} + {1'b0, bank_level[BANK_CNT_W+:BANK_CNT_W]};

  assign out_wdata_valid = !out_empty && !stop;

  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_out_word
      assign out_wdata[WORD_W*word+:WORD_W] = {
        {(WORD_W - RES_W) {1'b0}}, out_head[RES_W*word+:RES_W]
      };
    end
  endgenerate

  assign mac_idle = front_idle && !cur_valid_reg && !s1_valid_reg
                  && (pre_valid_reg == {PRE_LEN{1'b0}}) && (line_valid_reg == {LINE_LEN{1'b0}})
                  && (ram_wr_en_reg == {NUM_ACC{1'b0}}) && (ram_rd_en_reg == {NUM_ACC{1'b0}})
                  && !done_push_reg && !out_push_reg && !comb_free && load_idle && comb_empty
                  && out_empty && (free_mask_reg == ALL_FREE);

  // bits 63:36 of every word read are checked by the read engine
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rdata = |{key0_rdata, key1_rdata, direct_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
