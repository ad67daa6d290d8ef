`include "frs_ntt_defs.vh"
`include "frs_defs.vh"

module frs_ntt_unload #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input                                 clk,
    input                                 rst_n,
    input                                 stop,
    input                                 ul_valid,
    output                                ul_ready,
    input  [`FRS_NTT_RES_W*NUM_LANES-1:0] ul_word,
    input                                 ul_first,
    input                                 ul_last,
    input                                 ul_inverse,
    input                                 ul_pass,
    input  [         `FRS_NTT_LOGN_W-1:0] ul_log_n,
    input  [         `FRS_NTT_LIMB_W-1:0] ul_limb,
    input  [                         7:0] ul_index,
    input  [         `FRS_NTT_AXI_AW-1:0] ul_wr_base,
    output                                fac_req_valid,
    output                                fac_req_buf,
    output [        4*`FRS_NTT_EXP_W-1:0] fac_req_exp,
    input                                 fac_out_valid,
    input  [        4*`FRS_NTT_RES_W-1:0] fac_out,
    input  [        2*`FRS_NTT_RES_W-1:0] buf_q,
    input  [        2*`FRS_NTT_RES_W-1:0] buf_qinv,
    output                                wr_valid,
    input                                 wr_ready,
    output [         `FRS_NTT_AXI_DW-1:0] wr_data,
    output                                wr_last,
    output [         `FRS_NTT_AXI_AW-1:0] wr_addr,
    output [         `FRS_NTT_LIMB_W-1:0] wr_limb,
    output [        `FRS_NTT_PHASE_W-1:0] wr_phase,
    output                                ul_idle
);

  localparam RES_W = `FRS_NTT_RES_W;
  localparam EXP_W = `FRS_NTT_EXP_W;
  localparam AW = `FRS_NTT_AXI_AW;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam PH_W = `FRS_NTT_PHASE_W;
  localparam BEAT_W = 4 * RES_W;
  localparam WORD_PAD = `FRS_NTT_AXI_DW / 4 - RES_W;

  localparam LANE_W = $clog2(NUM_LANES);
  localparam GROUPS = NUM_LANES / 4;
  localparam GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam R_W = (LOG_N_MAX + 1) / 2;
  localparam IDX_W = LOG_N_MAX;
  localparam COL_W = 8 + LANE_W;

  // factor lookup, then the multiply, then the tile write
  localparam TW_LAT = `FRS_NTT_TW_LAT;
  localparam MONT_LAT = `FRS_MONT_LAT;

  // a tile fills in TILE cycles, but its last product lands PIPE cycles after
  // its last factor request; two tiles would stall the fill at 4 and 8 lanes,
  // so enough slots are kept to cover the factor path (3 at 16 lanes, 4 at 8,
  // 10 at 4)
  localparam TILE = NUM_LANES * GROUPS;
  localparam ELEM_W = 2 * LANE_W - 2;
  localparam PIPE = TW_LAT + MONT_LAT + 2;
  localparam SLOTS = 2 + (PIPE + TILE - 1) / TILE;
  localparam SLOT_W = $clog2(SLOTS);
  localparam CT_AW = SLOT_W + ELEM_W;

  localparam FIFO_DEPTH = 4;
  localparam FIFO_CNT_W = 3;
  localparam ENTRY_W = BEAT_W + 1 + AW + LIMB_W + PH_W;
  localparam TAG_W = SLOT_W + ELEM_W + 2 + 1;

  localparam integer LANE_LAST_INT = NUM_LANES - 1;
  localparam integer GRP_LAST_INT = GROUPS - 1;
  localparam [LANE_W-1:0] LANE_LAST = LANE_LAST_INT[LANE_W-1:0];
  localparam [GRP_W-1:0] GRP_LAST = GRP_LAST_INT[GRP_W-1:0];
  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];
  localparam [FIFO_CNT_W:0] FIFO_SPACE = FIFO_DEPTH;

  integer slot;

  // batch geometry: pass-1 length n and pass-2 column count share their log
  reg [3:0] log_cols;

  always @(*) begin
    if (ul_inverse) begin
      log_cols = ul_log_n[4:1];
    end else begin
      log_cols = ul_log_n[4:1] + {3'd0, ul_log_n[0]};
    end
  end

  wire [COL_W-1:0] col_base = {ul_index, {LANE_W{1'b0}}};

  // word and group cursor of the batch
  reg [GRP_W-1:0] grp_reg;
  reg [R_W-1:0] row_reg;

  wire [R_W-1:0] row = ul_first ? {R_W{1'b0}} : row_reg;
  wire [LANE_W-1:0] row_local = row[LANE_W-1:0];
  wire grp_last = (grp_reg == GRP_LAST);
  wire tile_first = (row_local == {LANE_W{1'b0}}) && (grp_reg == {GRP_W{1'b0}});
  wire tile_last = (row_local == LANE_LAST) && grp_last;

  // tile slots
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOTS-1:0] slot_full_reg;
  reg [SLOT_W-1:0] fill_slot_reg;
  reg [SLOT_W-1:0] drain_slot_reg;

  // slot reads by comparison, because SLOTS need not be a power of two
  reg fill_busy;
  reg drain_full;

  always @(*) begin
    fill_busy  = 1'b0;
    drain_full = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (fill_slot_reg == slot[SLOT_W-1:0]) begin
        fill_busy = slot_busy_reg[slot];
      end
      if (drain_slot_reg == slot[SLOT_W-1:0]) begin
        drain_full = slot_full_reg[slot];
      end
    end
  end

  // output stage ahead of the beat fifo
  reg s1_valid_reg;
  wire [FIFO_CNT_W-1:0] fifo_level;
  wire fifo_empty;
  wire [FIFO_CNT_W:0] fifo_claim = {1'b0, fifo_level} + {{FIFO_CNT_W{1'b0}}, s1_valid_reg};
  wire credit = fifo_claim < FIFO_SPACE;

  // pass 1 issues a group of four coefficients a cycle, pass 2 a beat
  wire p1_go = ul_valid && !ul_pass && !stop && (!tile_first || !fill_busy);
  wire p2_go = ul_valid && ul_pass && !stop && credit && (slot_busy_reg == {SLOTS{1'b0}});
  wire step = p1_go || p2_go;

  assign ul_ready = stop || ((p1_go || p2_go) && grp_last);

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      grp_reg <= {GRP_W{1'b0}};
      row_reg <= {R_W{1'b0}};
    end else if (step) begin
      grp_reg <= grp_last ? {GRP_W{1'b0}} : grp_reg + 1'b1;
      if (grp_last) begin
        row_reg <= ul_last ? {R_W{1'b0}} : row + 1'b1;
      end
    end
  end

  wire [BEAT_W-1:0] ul_group;

  generate
    if (GROUPS == 1) begin : g_group_one
      assign ul_group = ul_word;
    end else begin : g_group_pick
      assign ul_group = ul_word[BEAT_W*grp_reg+:BEAT_W];
    end
  endgenerate

  // factor exponents, one accumulator per lane
  // forward e = (2r + 1) i2 starts at i2 and steps by 2 i2; inverse
  // e = -(2 k1 + 1) r starts at 0 and steps by ~(2 k1), which is -(2 k1 + 1)
  wire [EXP_W*NUM_LANES-1:0] exp_all;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_exp
      localparam [LANE_W-1:0] LANE = lane;
      localparam integer LANE_GRP_INT = lane / 4;
      localparam [GRP_W-1:0] LANE_GRP = LANE_GRP_INT[GRP_W-1:0];

      reg  [EXP_W-1:0] exp_acc_reg;
      wire [COL_W-1:0] col = col_base | {{(COL_W - LANE_W) {1'b0}}, LANE};
      wire [EXP_W-1:0] col_ext = {{(EXP_W - COL_W) {1'b0}}, col};
      wire [EXP_W-1:0] col_twice = {col_ext[EXP_W-2:0], 1'b0};
      wire [EXP_W-1:0] exp_step = ul_inverse ? ~col_twice : col_twice;
      wire [EXP_W-1:0] exp_start = ul_inverse ? {EXP_W{1'b0}} : col_ext;
      wire [EXP_W-1:0] exp_cur = ul_first ? exp_start : exp_acc_reg;

      assign exp_all[EXP_W*lane+:EXP_W] = exp_cur;

      always @(posedge clk) begin
        if (p1_go && (grp_reg == LANE_GRP)) begin
          exp_acc_reg <= exp_cur + exp_step;
        end
      end
    end
  endgenerate

  wire [4*EXP_W-1:0] exp_now;

  generate
    if (GROUPS == 1) begin : g_exp_one
      assign exp_now = exp_all;
    end else begin : g_exp_pick
      assign exp_now = exp_all[4*EXP_W*grp_reg+:4*EXP_W];
    end
  endgenerate

  assign fac_req_valid = p1_go;
  assign fac_req_buf   = ul_limb[0];
  assign fac_req_exp   = exp_now;

  // coefficients wait for their factors
  wire [ELEM_W-1:0] issue_elem;

  generate
    if (GROUPS == 1) begin : g_elem_narrow
      assign issue_elem = row_local;
    end else begin : g_elem_wide
      assign issue_elem = {row_local, grp_reg};
    end
  endgenerate

  reg  [       TW_LAT-1:0] wait_valid_reg;
  reg  [BEAT_W*TW_LAT-1:0] wait_data_reg;
  reg  [ TAG_W*TW_LAT-1:0] wait_tag_reg;
  reg  [       TW_LAT-1:0] wait_buf_reg;
  wire [        TAG_W-1:0] issue_tag = {fill_slot_reg, issue_elem, row_local[1:0], tile_last};

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      wait_valid_reg <= {TW_LAT{1'b0}};
    end else begin
      wait_valid_reg <= {wait_valid_reg[TW_LAT-2:0], p1_go};
    end
  end

  always @(posedge clk) begin
    wait_data_reg <= {wait_data_reg[BEAT_W*(TW_LAT-1)-1:0], ul_group};
    wait_tag_reg  <= {wait_tag_reg[TAG_W*(TW_LAT-1)-1:0], issue_tag};
    wait_buf_reg  <= {wait_buf_reg[TW_LAT-2:0], ul_limb[0]};
  end

  wire               mul_in_valid = wait_valid_reg[TW_LAT-1];
  wire [ BEAT_W-1:0] mul_in_data = wait_data_reg[BEAT_W*(TW_LAT-1)+:BEAT_W];
  wire [  TAG_W-1:0] mul_in_tag = wait_tag_reg[TAG_W*(TW_LAT-1)+:TAG_W];
  wire               mul_in_buf = wait_buf_reg[TW_LAT-1];
  wire [  RES_W-1:0] mul_q = buf_q[RES_W*mul_in_buf+:RES_W];
  wire [  RES_W-1:0] mul_qinv = buf_qinv[RES_W*mul_in_buf+:RES_W];

  // the factor valid is checked against the coefficient valid by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               unused_fac_valid = fac_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // factor multiply, coefficient times factor
  wire               mul_rst_n = rst_n && !stop;
  wire [        3:0] mul_out_valid;
  wire [ BEAT_W-1:0] mul_out;
  wire [4*TAG_W-1:0] mul_out_tag;

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_mul
      frs_mont_mul #(
          .A_W  (RES_W),
          .TAG_W(TAG_W)
      ) u_mul (
          .clk      (clk),
          .rst_n    (mul_rst_n),
          .in_valid (mul_in_valid),
          .in_a     (mul_in_data[RES_W*lane+:RES_W]),
          .in_b     (fac_out[RES_W*lane+:RES_W]),
          .in_q     (mul_q),
          .in_qinv  (mul_qinv),
          .in_tag   (mul_in_tag),
          .out_valid(mul_out_valid[lane]),
          .out_p    (mul_out[RES_W*lane+:RES_W]),
          .out_tag  (mul_out_tag[TAG_W*lane+:TAG_W])
      );
    end
  endgenerate

  // the four multipliers run in lockstep, so the first one's valid and tag stand for all
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        2:0] unused_mul_valid = mul_out_valid[3:1];
  wire [3*TAG_W-1:0] unused_mul_tag = mul_out_tag[4*TAG_W-1:TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire               ct_we = mul_out_valid[0];
  wire [ SLOT_W-1:0] ct_wr_slot = mul_out_tag[TAG_W-1-:SLOT_W];
  wire [ ELEM_W-1:0] ct_wr_elem = mul_out_tag[ELEM_W+2:3];
  wire [        1:0] ct_wr_rot = mul_out_tag[2:1];
  wire               ct_wr_last = mul_out_tag[0];

  // drain cursor: segment (lane) and beat within it
  reg  [ LANE_W-1:0] seg_reg;
  reg  [  GRP_W-1:0] beat_reg;

  wire               seg_beat_last = (beat_reg == GRP_LAST);
  wire               drain_last = seg_beat_last && (seg_reg == LANE_LAST);
  wire               ct_rd = drain_full && credit && !stop;
  wire [ SLOT_W-1:0] ct_rd_slot = drain_slot_reg;

  // corner turn: element (row r, lane j) sits in bank (r + j) mod 4, so a
  // row of four lanes and a lane of four rows both touch every bank once
  wire [ BEAT_W-1:0] ct_rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK = bank;

      wire [       1:0] wr_pick = BANK - ct_wr_rot;
      wire [       1:0] rd_row_low = BANK - seg_reg[1:0];
      wire [ELEM_W-1:0] rd_elem;

      if (GROUPS == 1) begin : g_rd_narrow
        assign rd_elem = rd_row_low;
      end else begin : g_rd_wide
        assign rd_elem = {beat_reg, rd_row_low, seg_reg[LANE_W-1:2]};
      end

      frs_ram_1r1w #(
          .WIDTH (RES_W),
          .DEPTH (SLOTS * TILE),
          .ADDR_W(CT_AW)
      ) u_tile_ram (
          .clk    (clk),
          .wr_en  (ct_we),
          .wr_addr({ct_wr_slot, ct_wr_elem}),
          .wr_data(mul_out[RES_W*wr_pick+:RES_W]),
          .rd_en  (ct_rd),
          .rd_addr({ct_rd_slot, rd_elem}),
          .rd_data(ct_rd_data[RES_W*bank+:RES_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      seg_reg  <= {LANE_W{1'b0}};
      beat_reg <= {GRP_W{1'b0}};
    end else if (ct_rd) begin
      beat_reg <= seg_beat_last ? {GRP_W{1'b0}} : beat_reg + 1'b1;
      if (seg_beat_last) begin
        seg_reg <= seg_reg + 1'b1;
      end
    end
  end

  // tile metadata, taken with the first group of each tile
  reg [ IDX_W-1:0] slot_index_reg[0:SLOTS-1];
  reg [       3:0] slot_log_reg  [0:SLOTS-1];
  reg [    AW-1:0] slot_base_reg [0:SLOTS-1];
  reg [LIMB_W-1:0] slot_limb_reg [0:SLOTS-1];

  reg [ IDX_W-1:0] drain_index;
  reg [       3:0] drain_log;
  reg [    AW-1:0] drain_base;
  reg [LIMB_W-1:0] drain_limb;

  always @(*) begin
    drain_index = {IDX_W{1'b0}};
    drain_log   = 4'd0;
    drain_base  = {AW{1'b0}};
    drain_limb  = {LIMB_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (drain_slot_reg == slot[SLOT_W-1:0]) begin
        drain_index = slot_index_reg[slot];
        drain_log   = slot_log_reg[slot];
        drain_base  = slot_base_reg[slot];
        drain_limb  = slot_limb_reg[slot];
      end
    end
  end

  wire [IDX_W+15:0] tile_cols = {{(IDX_W + 16 - COL_W) {1'b0}}, col_base} << log_cols;
  wire [ IDX_W-1:0] tile_index = tile_cols[IDX_W-1:0] | {{(IDX_W - R_W) {1'b0}}, row};

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W+15:0] unused_tile_cols = tile_cols;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (p1_go && tile_first) begin
      slot_index_reg[fill_slot_reg] <= tile_index;
      slot_log_reg[fill_slot_reg]   <= log_cols;
      slot_base_reg[fill_slot_reg]  <= ul_wr_base;
      slot_limb_reg[fill_slot_reg]  <= ul_limb;
    end
  end

  // slot states: busy from the first factor request to the last read,
  // full from the last product to the last read
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      slot_busy_reg  <= {SLOTS{1'b0}};
      slot_full_reg  <= {SLOTS{1'b0}};
      fill_slot_reg  <= {SLOT_W{1'b0}};
      drain_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      if (p1_go && tile_first) begin
        slot_busy_reg[fill_slot_reg] <= 1'b1;
      end
      if (p1_go && tile_last) begin
        fill_slot_reg <= (fill_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : fill_slot_reg + 1'b1;
      end
      if (ct_we && ct_wr_last) begin
        slot_full_reg[ct_wr_slot] <= 1'b1;
      end
      if (ct_rd && drain_last) begin
        slot_busy_reg[drain_slot_reg] <= 1'b0;
        slot_full_reg[drain_slot_reg] <= 1'b0;
        drain_slot_reg <= (drain_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : drain_slot_reg + 1'b1;
      end
    end
  end

  // beat stage: a tile read or a pass-2 beat, then the address add
  reg s1_from_tile_reg;
  reg [1:0] s1_rot_reg;
  reg [BEAT_W-1:0] s1_data_reg;
  reg [IDX_W-1:0] s1_index_reg;
  reg [AW-1:0] s1_base_reg;
  reg [LIMB_W-1:0] s1_limb_reg;
  reg [PH_W-1:0] s1_phase_reg;
  reg s1_last_reg;

  wire [IDX_W+15:0] seg_cols = {{(IDX_W + 16 - LANE_W) {1'b0}}, seg_reg} << drain_log;
  wire [IDX_W+R_W-1:0] row_cols = {{IDX_W{1'b0}}, row} << log_cols;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W+15:0] unused_seg_cols = seg_cols;
  wire [IDX_W+R_W-1:0] unused_row_cols = row_cols;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [IDX_W-1:0] p1_index = drain_index | seg_cols[IDX_W-1:0];
  wire [IDX_W-1:0] p2_index = row_cols[IDX_W-1:0] | {{(IDX_W - COL_W) {1'b0}}, col_base};

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= ct_rd || p2_go;
    end
  end

  always @(posedge clk) begin
    if (ct_rd) begin
      s1_from_tile_reg <= 1'b1;
      s1_rot_reg       <= seg_reg[1:0];
      s1_index_reg     <= p1_index;
      s1_base_reg      <= drain_base;
      s1_limb_reg      <= drain_limb;
      s1_phase_reg     <= `FRS_NTT_PH_PASS1;
      s1_last_reg      <= seg_beat_last;
    end else begin
      s1_from_tile_reg <= 1'b0;
      s1_rot_reg       <= 2'd0;
      s1_data_reg      <= ul_group;
      s1_index_reg     <= p2_index;
      s1_base_reg      <= ul_wr_base;
      s1_limb_reg      <= ul_limb;
      s1_phase_reg     <= `FRS_NTT_PH_PASS2;
      s1_last_reg      <= grp_last;
    end
  end

  // tile reads come back in bank order, rotated by the lane
  wire [BEAT_W-1:0] s1_tile_data;

  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_word
      localparam [1:0] WORD = word;

      wire [1:0] pick = WORD + s1_rot_reg;
      assign s1_tile_data[RES_W*word+:RES_W] = ct_rd_data[RES_W*pick+:RES_W];
    end
  endgenerate

  wire [ BEAT_W-1:0] s1_data = s1_from_tile_reg ? s1_tile_data : s1_data_reg;
  wire [     AW-1:0] s1_addr = s1_base_reg + {{(AW - IDX_W - 3) {1'b0}}, s1_index_reg, 3'b000};

  // beat fifo towards the write engine
  wire [ENTRY_W-1:0] fifo_head;
  wire               fifo_rst_n = rst_n && !stop;

  /* verilator lint_off UNUSEDSIGNAL */
  wire               fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH),
      .CNT_W(FIFO_CNT_W)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (s1_valid_reg),
      .push_data({s1_data, s1_last_reg, s1_addr, s1_limb_reg, s1_phase_reg}),
      .full     (fifo_full),
      .pop      (wr_valid && wr_ready),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  wire [BEAT_W-1:0] head_data = fifo_head[ENTRY_W-1-:BEAT_W];

  generate
    for (word = 0; word < 4; word = word + 1) begin : g_pad
      assign wr_data[64*word+:64] = {{WORD_PAD{1'b0}}, head_data[RES_W*word+:RES_W]};
    end
  endgenerate

  assign wr_valid = !fifo_empty;
  assign wr_last = fifo_head[AW+LIMB_W+PH_W];
  assign wr_addr = fifo_head[LIMB_W+PH_W+:AW];
  assign wr_limb = fifo_head[PH_W+:LIMB_W];
  assign wr_phase = fifo_head[PH_W-1:0];

  assign ul_idle  = (slot_busy_reg == {SLOTS{1'b0}}) && (grp_reg == {GRP_W{1'b0}}) && !s1_valid_reg
                    && fifo_empty;

endmodule
