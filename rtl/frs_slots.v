`include "frs_defs.vh"

module frs_slots #(
    // the slots take the build parameters of every unit but need only L_MAX
    /* verilator lint_off UNUSEDPARAM */
    parameter LOG_N_MAX = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter L_MAX     = 24
) (
    input                                         clk,
    input                                         rst_n,
    input                                         sh_wr_en,
    input      [                 `FRS_SLOT_W-1:0] sh_wr_slot,
    input      [                             6:0] sh_wr_index,
    input      [                            31:0] sh_wr_data,
    output                                        sh_wr_ok,
    input                                         sh_rd_en,
    input      [                 `FRS_SLOT_W-1:0] sh_rd_slot,
    input      [                             6:0] sh_rd_index,
    output                                        sh_rd_valid,
    output reg [                            31:0] sh_rd_data,
    input                                         cm_en,
    input      [                 `FRS_SLOT_W-1:0] cm_slot,
    output                                        cm_ok,
    output                                        commit_done,
    input                                         adm_valid,
    input      [                 `FRS_SLOT_W-1:0] adm_slot,
    input                                         rel_valid,
    input      [                 `FRS_SLOT_W-1:0] rel_slot,
    output     [                         4*2-1:0] slot_state,
    output     [                4*`FRS_GEN_W-1:0] slot_gen,
    output     [               4*`FRS_LOCK_W-1:0] slot_lock,
    output     [               4*`FRS_FAIL_W-1:0] slot_fail_code,
    output     [                4*`FRS_LVL_W-1:0] slot_fail_limb,
    output     [               4*`FRS_LOGN_W-1:0] slot_logn,
    output     [                4*`FRS_LVL_W-1:0] slot_lvl,
    output     [                             3:0] slot_signed,
    output                                        dv_start,
    output     [                 `FRS_SLOT_W-1:0] dv_slot,
    output     [                 `FRS_LOGN_W-1:0] dv_logn,
    output     [                  `FRS_LVL_W-1:0] dv_lvl,
    input                                         dv_busy,
    input                                         dv_sh_rd_en,
    input      [                  `FRS_LVL_W-1:0] dv_sh_rd_limb,
    output     [                            35:0] dv_sh_q,
    output                                        dv_sh_q_big,
    output     [                            35:0] dv_sh_psi,
    output                                        dv_sh_psi_big,
    input                                         dv_cw_en,
    input      [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] dv_cw_addr,
    input      [                `FRS_CONST_W-1:0] dv_cw_data,
    input                                         dv_cr_en,
    input      [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] dv_cr_addr,
    output     [                `FRS_CONST_W-1:0] dv_cr_data,
    input                                         dv_done,
    input                                         dv_ok,
    input      [                 `FRS_FAIL_W-1:0] dv_fail_code,
    input      [                  `FRS_LVL_W-1:0] dv_fail_limb,
    input                                         jr_en,
    input      [                 `FRS_SLOT_W-1:0] jr_slot,
    input      [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] jr_addr,
    output     [                `FRS_CONST_W-1:0] jr_data
);

  localparam NUM_SLOTS = `FRS_NUM_SLOTS;
  localparam CR_DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam CA_W = $clog2(CR_DEPTH);
  localparam CONST_W = `FRS_CONST_W;
  localparam SH_DEPTH = NUM_SLOTS * L_MAX;
  localparam SH_AW = $clog2(SH_DEPTH);
  localparam SH_SPAN = 1 << SH_AW;
  localparam LO_W = 32;
  localparam HI_W = 5;
  localparam STATE_W = 2;
  localparam LOGN_W = `FRS_LOGN_W;
  localparam LVL_W = `FRS_LVL_W;
  localparam GEN_W = `FRS_GEN_W;
  localparam LOCK_W = `FRS_LOCK_W;
  localparam FAIL_W = `FRS_FAIL_W;
  localparam SLOT_W = `FRS_SLOT_W;
  localparam [LVL_W-1:0] LIMB_LIMIT = L_MAX[LVL_W-1:0];
  localparam [7:0] LIMB_STRIDE = L_MAX[7:0];
  localparam [LVL_W-1:0] LIMB_INDEX_BASE = 5'd8;

  localparam [STATE_W-1:0] ST_INVALID = `FRS_SLOT_INVALID;
  localparam [STATE_W-1:0] ST_PENDING = `FRS_SLOT_PENDING;
  localparam [STATE_W-1:0] ST_DERIVING = `FRS_SLOT_DERIVING;
  localparam [STATE_W-1:0] ST_VALID = `FRS_SLOT_VALID;

  localparam [1:0] FIELD_Q_LO = `FRS_SH_Q_LO;
  localparam [1:0] FIELD_Q_HI = `FRS_SH_Q_HI;
  localparam [1:0] FIELD_PSI_LO = `FRS_SH_PSI_LO;
  localparam [1:0] FIELD_PSI_HI = `FRS_SH_PSI_HI;

  integer i;
  integer j;

  function [SH_AW-1:0] shadow_addr;
    input [SLOT_W-1:0] slot;
    input [LVL_W-1:0] limb;
    // the upper bits of the sum are zero for every limb below L_MAX
    /* verilator lint_off UNUSEDSIGNAL */
    reg [7:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum = {6'd0, slot} * LIMB_STRIDE + {3'd0, limb};
      shadow_addr = sum[SH_AW-1:0];
    end
  endfunction

  // derivation control
  reg                          dv_start_reg;
  reg  [           SLOT_W-1:0] dv_slot_reg;
  reg  [           LOGN_W-1:0] dv_logn_reg;
  reg  [            LVL_W-1:0] dv_lvl_reg;
  reg                          dv_signed_reg;
  reg  [           SLOT_W-1:0] last_reg;

  // per-slot state, flattened with slot s in bits [s*W +: W]
  reg  [NUM_SLOTS*STATE_W-1:0] state_reg;
  reg  [NUM_SLOTS*STATE_W-1:0] state_next;
  reg  [  NUM_SLOTS*GEN_W-1:0] gen_reg;
  reg  [  NUM_SLOTS*GEN_W-1:0] gen_next;
  reg  [ NUM_SLOTS*LOCK_W-1:0] lock_reg;
  reg  [ NUM_SLOTS*LOCK_W-1:0] lock_next;
  reg  [ NUM_SLOTS*FAIL_W-1:0] fail_code_reg;
  reg  [ NUM_SLOTS*FAIL_W-1:0] fail_code_next;
  reg  [  NUM_SLOTS*LVL_W-1:0] fail_limb_reg;
  reg  [  NUM_SLOTS*LVL_W-1:0] fail_limb_next;
  reg  [ NUM_SLOTS*LOGN_W-1:0] logn_reg;
  reg  [ NUM_SLOTS*LOGN_W-1:0] logn_next;
  reg  [  NUM_SLOTS*LVL_W-1:0] lvl_reg;
  reg  [  NUM_SLOTS*LVL_W-1:0] lvl_next;
  reg  [        NUM_SLOTS-1:0] signed_reg;
  reg  [        NUM_SLOTS-1:0] signed_next;

  // shadow configuration
  reg  [ NUM_SLOTS*LOGN_W-1:0] sh_logn_reg;
  reg  [ NUM_SLOTS*LOGN_W-1:0] sh_logn_next;
  reg  [  NUM_SLOTS*LVL_W-1:0] sh_lvl_reg;
  reg  [  NUM_SLOTS*LVL_W-1:0] sh_lvl_next;
  reg  [        NUM_SLOTS-1:0] sh_signed_reg;
  reg  [        NUM_SLOTS-1:0] sh_signed_next;

  // slot status
  wire [        NUM_SLOTS-1:0] pending;
  wire [        NUM_SLOTS-1:0] deriving;
  wire [        NUM_SLOTS-1:0] busy_slot;

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_status
      assign pending[s]   = (state_reg[s*STATE_W+:STATE_W] == ST_PENDING);
      assign deriving[s]  = (state_reg[s*STATE_W+:STATE_W] == ST_DERIVING);
      assign busy_slot[s] = pending[s] || deriving[s];
    end
  endgenerate

  wire derive_active = dv_start_reg || (|deriving);
  wire done_fire = dv_done && deriving[dv_slot_reg];

  // admission rules
  assign cm_ok    = (lock_reg[cm_slot*LOCK_W+:LOCK_W] == {LOCK_W{1'b0}}) && !busy_slot[cm_slot];
  assign sh_wr_ok = !busy_slot[sh_wr_slot];

  // round-robin pick from the slot after the last one taken
  reg [SLOT_W-1:0] pick;
  reg              pick_found;
  reg [SLOT_W-1:0] candidate;

  always @* begin
    pick       = last_reg;
    pick_found = 1'b0;
    for (i = 1; i <= NUM_SLOTS; i = i + 1) begin
      candidate = last_reg + i[SLOT_W-1:0];
      if (!pick_found && pending[candidate]) begin
        pick       = candidate;
        pick_found = 1'b1;
      end
    end
  end

  wire start_next = pick_found && !derive_active && !dv_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      dv_start_reg <= 1'b0;
      dv_slot_reg  <= {SLOT_W{1'b0}};
      last_reg     <= NUM_SLOTS[SLOT_W-1:0] - 1'b1;
    end else begin
      dv_start_reg <= start_next;
      if (start_next) begin
        dv_slot_reg <= pick;
        last_reg    <= pick;
      end
    end
  end

  // shadow copy handed to the engine
  always @(posedge clk) begin
    if (!rst_n) begin
      dv_logn_reg   <= {LOGN_W{1'b0}};
      dv_lvl_reg    <= {LVL_W{1'b0}};
      dv_signed_reg <= 1'b0;
    end else if (start_next) begin
      dv_logn_reg   <= sh_logn_reg[pick*LOGN_W+:LOGN_W];
      dv_lvl_reg    <= sh_lvl_reg[pick*LVL_W+:LVL_W];
      dv_signed_reg <= sh_signed_reg[pick];
    end
  end

  assign dv_start    = dv_start_reg;
  assign dv_slot     = dv_slot_reg;
  assign dv_logn     = dv_logn_reg;
  assign dv_lvl      = dv_lvl_reg;
  assign commit_done = done_fire;

  // shadow write decode
  wire [LVL_W-1:0] wr_limb = sh_wr_index[6:2] - LIMB_INDEX_BASE;
  wire wr_take = sh_wr_en && sh_wr_ok;
  wire wr_cfg = wr_take && (sh_wr_index == `FRS_SH_CFG);
  wire wr_limb_ok = wr_take && (sh_wr_index >= `FRS_SH_LIMB_BASE) && (wr_limb < LIMB_LIMIT);
  wire [SH_AW-1:0] wr_addr = shadow_addr(sh_wr_slot, wr_limb);
  wire [3:0] field_wr;

  assign field_wr[FIELD_Q_LO]   = wr_limb_ok && (sh_wr_index[1:0] == FIELD_Q_LO);
  assign field_wr[FIELD_Q_HI]   = wr_limb_ok && (sh_wr_index[1:0] == FIELD_Q_HI);
  assign field_wr[FIELD_PSI_LO] = wr_limb_ok && (sh_wr_index[1:0] == FIELD_PSI_LO);
  assign field_wr[FIELD_PSI_HI] = wr_limb_ok && (sh_wr_index[1:0] == FIELD_PSI_HI);

  wire [HI_W-1:0] wr_hi = {|sh_wr_data[31:4], sh_wr_data[3:0]};

  // per-slot next state
  always @* begin
    state_next     = state_reg;
    gen_next       = gen_reg;
    lock_next      = lock_reg;
    fail_code_next = fail_code_reg;
    fail_limb_next = fail_limb_reg;
    logn_next      = logn_reg;
    lvl_next       = lvl_reg;
    signed_next    = signed_reg;
    sh_logn_next   = sh_logn_reg;
    sh_lvl_next    = sh_lvl_reg;
    sh_signed_next = sh_signed_reg;

    for (j = 0; j < NUM_SLOTS; j = j + 1) begin
      if (cm_en && cm_ok && (cm_slot == j[SLOT_W-1:0])) begin
        state_next[j*STATE_W+:STATE_W] = ST_PENDING;
      end
      if (dv_start_reg && (dv_slot_reg == j[SLOT_W-1:0])) begin
        state_next[j*STATE_W+:STATE_W] = ST_DERIVING;
      end
      if (done_fire && (dv_slot_reg == j[SLOT_W-1:0])) begin
        logn_next[j*LOGN_W+:LOGN_W] = dv_logn_reg;
        lvl_next[j*LVL_W+:LVL_W]    = dv_lvl_reg;
        signed_next[j]              = dv_signed_reg;
        if (dv_ok) begin
          state_next[j*STATE_W+:STATE_W]   = ST_VALID;
          gen_next[j*GEN_W+:GEN_W]         = gen_reg[j*GEN_W+:GEN_W] + 1'b1;
          fail_code_next[j*FAIL_W+:FAIL_W] = `FRS_FAIL_NONE;
          fail_limb_next[j*LVL_W+:LVL_W]   = {LVL_W{1'b0}};
        end else begin
          state_next[j*STATE_W+:STATE_W]   = ST_INVALID;
          fail_code_next[j*FAIL_W+:FAIL_W] = dv_fail_code;
          fail_limb_next[j*LVL_W+:LVL_W]   = dv_fail_limb;
        end
      end

      // admitted and released jobs can meet in one cycle
      lock_next[j*LOCK_W+:LOCK_W] = lock_reg[j*LOCK_W+:LOCK_W]
          + {{(LOCK_W - 1) {1'b0}}, adm_valid && (adm_slot == j[SLOT_W-1:0])}
          - {{(LOCK_W - 1) {1'b0}}, rel_valid && (rel_slot == j[SLOT_W-1:0])};

      if (wr_cfg && (sh_wr_slot == j[SLOT_W-1:0])) begin
        sh_logn_next[j*LOGN_W+:LOGN_W] = sh_wr_data[`FRS_F_SH_LOGN_LSB+:LOGN_W];
        sh_lvl_next[j*LVL_W+:LVL_W]    = sh_wr_data[`FRS_F_SH_LVL_LSB+:LVL_W];
        sh_signed_next[j]              = sh_wr_data[`FRS_F_SH_SIGNED_BIT];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= {NUM_SLOTS * STATE_W{1'b0}};
      gen_reg       <= {NUM_SLOTS * GEN_W{1'b0}};
      lock_reg      <= {NUM_SLOTS * LOCK_W{1'b0}};
      fail_code_reg <= {NUM_SLOTS * FAIL_W{1'b0}};
      fail_limb_reg <= {NUM_SLOTS * LVL_W{1'b0}};
      logn_reg      <= {NUM_SLOTS * LOGN_W{1'b0}};
      lvl_reg       <= {NUM_SLOTS * LVL_W{1'b0}};
      signed_reg    <= {NUM_SLOTS{1'b0}};
      sh_logn_reg   <= {NUM_SLOTS * LOGN_W{1'b0}};
      sh_lvl_reg    <= {NUM_SLOTS * LVL_W{1'b0}};
      sh_signed_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      state_reg     <= state_next;
      gen_reg       <= gen_next;
      lock_reg      <= lock_next;
      fail_code_reg <= fail_code_next;
      fail_limb_reg <= fail_limb_next;
      logn_reg      <= logn_next;
      lvl_reg       <= lvl_next;
      signed_reg    <= signed_next;
      sh_logn_reg   <= sh_logn_next;
      sh_lvl_reg    <= sh_lvl_next;
      sh_signed_reg <= sh_signed_next;
    end
  end

  assign slot_state     = state_reg;
  assign slot_gen       = gen_reg;
  assign slot_lock      = lock_reg;
  assign slot_fail_code = fail_code_reg;
  assign slot_fail_limb = fail_limb_reg;
  assign slot_logn      = logn_reg;
  assign slot_lvl       = lvl_reg;
  assign slot_signed    = signed_reg;

  // shadow limb read port, the engine first
  wire [LVL_W-1:0] rd_limb = sh_rd_index[6:2] - LIMB_INDEX_BASE;
  wire rd_is_limb = (sh_rd_index >= `FRS_SH_LIMB_BASE) && (rd_limb < LIMB_LIMIT);
  wire dv_limb_ok = dv_sh_rd_limb < LIMB_LIMIT;
  reg rd_valid_reg;
  wire rd_issue = sh_rd_en && !rd_valid_reg && !dv_sh_rd_en;

  wire ram_rd_en = dv_sh_rd_en ? dv_limb_ok : (rd_issue && rd_is_limb);
  wire [SH_AW-1:0] dv_sh_addr = shadow_addr(dv_slot_reg, dv_sh_rd_limb);
  wire [SH_AW-1:0] reg_sh_addr = shadow_addr(sh_rd_slot, rd_limb);
  wire [SH_AW-1:0] ram_rd_addr = dv_sh_rd_en ? dv_sh_addr : reg_sh_addr;

  // written flags stand in for clearing the shadow arrays at reset, and they span the
  // whole address range so that no read of them can pass the end
  reg [SH_SPAN-1:0] q_lo_vld_reg;
  reg [SH_SPAN-1:0] q_hi_vld_reg;
  reg [SH_SPAN-1:0] psi_lo_vld_reg;
  reg [SH_SPAN-1:0] psi_hi_vld_reg;
  reg [3:0] rd_vld_reg;
  wire [LO_W-1:0] q_lo_data;
  wire [HI_W-1:0] q_hi_data;
  wire [LO_W-1:0] psi_lo_data;
  wire [HI_W-1:0] psi_hi_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_lo_vld_reg   <= {SH_SPAN{1'b0}};
      q_hi_vld_reg   <= {SH_SPAN{1'b0}};
      psi_lo_vld_reg <= {SH_SPAN{1'b0}};
      psi_hi_vld_reg <= {SH_SPAN{1'b0}};
    end else begin
      if (field_wr[FIELD_Q_LO]) begin
        q_lo_vld_reg[wr_addr] <= 1'b1;
      end
      if (field_wr[FIELD_Q_HI]) begin
        q_hi_vld_reg[wr_addr] <= 1'b1;
      end
      if (field_wr[FIELD_PSI_LO]) begin
        psi_lo_vld_reg[wr_addr] <= 1'b1;
      end
      if (field_wr[FIELD_PSI_HI]) begin
        psi_hi_vld_reg[wr_addr] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_vld_reg <= 4'd0;
    end else if (dv_sh_rd_en || rd_issue) begin
      if (ram_rd_en) begin
        rd_vld_reg[FIELD_Q_LO]   <= q_lo_vld_reg[ram_rd_addr];
        rd_vld_reg[FIELD_Q_HI]   <= q_hi_vld_reg[ram_rd_addr];
        rd_vld_reg[FIELD_PSI_LO] <= psi_lo_vld_reg[ram_rd_addr];
        rd_vld_reg[FIELD_PSI_HI] <= psi_hi_vld_reg[ram_rd_addr];
      end else begin
        rd_vld_reg <= 4'd0;
      end
    end
  end

  frs_ram_1r1w #(
      .WIDTH (LO_W),
      .DEPTH (SH_DEPTH),
      .ADDR_W(SH_AW)
  ) u_q_lo_ram (
      .clk    (clk),
      .wr_en  (field_wr[FIELD_Q_LO]),
      .wr_addr(wr_addr),
      .wr_data(sh_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(q_lo_data)
  );

  frs_ram_1r1w #(
      .WIDTH (HI_W),
      .DEPTH (SH_DEPTH),
      .ADDR_W(SH_AW)
  ) u_q_hi_ram (
      .clk    (clk),
      .wr_en  (field_wr[FIELD_Q_HI]),
      .wr_addr(wr_addr),
      .wr_data(wr_hi),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(q_hi_data)
  );

  frs_ram_1r1w #(
      .WIDTH (LO_W),
      .DEPTH (SH_DEPTH),
      .ADDR_W(SH_AW)
  ) u_psi_lo_ram (
      .clk    (clk),
      .wr_en  (field_wr[FIELD_PSI_LO]),
      .wr_addr(wr_addr),
      .wr_data(sh_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(psi_lo_data)
  );

  frs_ram_1r1w #(
      .WIDTH (HI_W),
      .DEPTH (SH_DEPTH),
      .ADDR_W(SH_AW)
  ) u_psi_hi_ram (
      .clk    (clk),
      .wr_en  (field_wr[FIELD_PSI_HI]),
      .wr_addr(wr_addr),
      .wr_data(wr_hi),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(psi_hi_data)
  );

  wire [LO_W-1:0] q_lo_masked = q_lo_data & {LO_W{rd_vld_reg[FIELD_Q_LO]}};
  wire [HI_W-1:0] q_hi_masked = q_hi_data & {HI_W{rd_vld_reg[FIELD_Q_HI]}};
  wire [LO_W-1:0] psi_lo_masked = psi_lo_data & {LO_W{rd_vld_reg[FIELD_PSI_LO]}};
  wire [HI_W-1:0] psi_hi_masked = psi_hi_data & {HI_W{rd_vld_reg[FIELD_PSI_HI]}};

  assign dv_sh_q       = {q_hi_masked[3:0], q_lo_masked};
  assign dv_sh_q_big   = q_hi_masked[HI_W-1];
  assign dv_sh_psi     = {psi_hi_masked[3:0], psi_lo_masked};
  assign dv_sh_psi_big = psi_hi_masked[HI_W-1];

  // register read of the shadow
  reg         rd_cfg_reg;
  reg         rd_limb_reg;
  reg  [ 1:0] rd_field_reg;
  reg  [31:0] rd_cfg_data_reg;

  wire [31:0] cfg_word;

  assign cfg_word = ({27'd0, sh_logn_reg[sh_rd_slot*LOGN_W+:LOGN_W]} << `FRS_F_SH_LOGN_LSB)
                  | ({27'd0, sh_lvl_reg[sh_rd_slot*LVL_W+:LVL_W]} << `FRS_F_SH_LVL_LSB)
                  | ({31'd0, sh_signed_reg[sh_rd_slot]} << `FRS_F_SH_SIGNED_BIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_cfg_reg   <= 1'b0;
      rd_limb_reg  <= 1'b0;
      rd_field_reg <= 2'd0;
    end else begin
      rd_valid_reg <= rd_issue;
      if (rd_issue) begin
        rd_cfg_reg   <= (sh_rd_index == `FRS_SH_CFG);
        rd_limb_reg  <= rd_is_limb;
        rd_field_reg <= sh_rd_index[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      rd_cfg_data_reg <= cfg_word;
    end
  end

  assign sh_rd_valid = rd_valid_reg;

  always @* begin
    sh_rd_data = 32'd0;
    if (rd_cfg_reg) begin
      sh_rd_data = rd_cfg_data_reg;
    end else if (rd_limb_reg) begin
      case (rd_field_reg)
        FIELD_Q_LO:   sh_rd_data = q_lo_masked;
        FIELD_Q_HI:   sh_rd_data = {27'd0, q_hi_masked};
        FIELD_PSI_LO: sh_rd_data = psi_lo_masked;
        default:      sh_rd_data = {27'd0, psi_hi_masked};
      endcase
    end
  end

  // constant RAMs, the read port goes to the engine for the deriving slot
  wire [NUM_SLOTS*CONST_W-1:0] cr_rd_data;
  wire [        NUM_SLOTS-1:0] cr_own;
  reg                          jr_pipe_reg;
  reg  [           SLOT_W-1:0] jr_pipe_slot_reg;
  reg                          dv_pipe_reg;
  reg  [          CONST_W-1:0] jr_data_reg;
  reg  [          CONST_W-1:0] dv_cr_data_reg;

  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_const
      wire own = derive_active && (dv_slot_reg == s);
      wire job_rd = jr_en && (jr_slot == s);

      assign cr_own[s] = own;

      frs_ram_1r1w #(
          .WIDTH (CONST_W),
          .DEPTH (CR_DEPTH),
          .ADDR_W(CA_W)
      ) u_const_ram (
          .clk    (clk),
          .wr_en  (own && dv_cw_en),
          .wr_addr(dv_cw_addr),
          .wr_data(dv_cw_data),
          .rd_en  (own ? dv_cr_en : job_rd),
          .rd_addr(own ? dv_cr_addr : jr_addr),
          .rd_data(cr_rd_data[s*CONST_W+:CONST_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      jr_pipe_reg      <= 1'b0;
      jr_pipe_slot_reg <= {SLOT_W{1'b0}};
      dv_pipe_reg      <= 1'b0;
    end else begin
      jr_pipe_reg      <= jr_en && !cr_own[jr_slot];
      jr_pipe_slot_reg <= jr_slot;
      dv_pipe_reg      <= dv_cr_en && derive_active;
    end
  end

  always @(posedge clk) begin
    if (jr_pipe_reg) begin
      jr_data_reg <= cr_rd_data[jr_pipe_slot_reg*CONST_W+:CONST_W];
    end
    if (dv_pipe_reg) begin
      dv_cr_data_reg <= cr_rd_data[dv_slot_reg*CONST_W+:CONST_W];
    end
  end

  assign jr_data    = jr_data_reg;
  assign dv_cr_data = dv_cr_data_reg;

endmodule
