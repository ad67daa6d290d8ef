`include "frs_defs.vh"

module frs_seq_xform #(
    parameter LOG_N_MAX = 16,
    parameter CA_W      = 10
) (
    input                     clk,
    input                     rst_n,
    input                     clear,
    input                     run,
    input  [  `FRS_LVL_W-1:0] lvl,
    input  [            16:0] n_words,
    input  [ `FRS_AXI_AW-1:0] stride,
    input  [ `FRS_AXI_AW-1:0] in_addr,
    input  [ `FRS_AXI_AW-1:0] scr_addr,
    output                    cr_en,
    output [        CA_W-1:0] cr_addr,
    // verilator lint_off UNUSEDSIGNAL
    // the limb record words used here are all 36 bits wide
    input  [`FRS_CONST_W-1:0] cr_data,
    // verilator lint_on UNUSEDSIGNAL
    output                    rd_valid,
    input                     rd_ready,
    output [ `FRS_AXI_AW-1:0] rd_addr,
    output [            35:0] rd_q,
    output                    rd_half,
    output [            16:0] load_limit,
    input                     seg_done,
    input                     seg_dest,
    output                    wr_valid,
    input                     wr_ready,
    output [ `FRS_AXI_AW-1:0] wr_addr,
    input                     wr_idle,
    output                    sb_start,
    output                    sb_sel,
    output [            35:0] sb_q,
    output [            35:0] sb_qinv,
    output [            35:0] sb_one,
    output [            35:0] sb_psi_inv,
    output [            35:0] sb_psi_inv_hi,
    input                     sb_busy,
    output                    xf_start,
    output                    xf_half,
    output                    xf_sel,
    output [            35:0] xf_q,
    output [            35:0] xf_qinv,
    output [            35:0] xf_ninv,
    output [            35:0] xf_last_tw,
    input                     xf_busy,
    output                    ul_start,
    output                    ul_half,
    input                     ul_busy,
    input  [     LOG_N_MAX:0] ul_count,
    output                    done
);

  localparam LVL_W = `FRS_LVL_W;
  localparam AW = `FRS_AXI_AW;
  localparam RW = `FRS_RES_W;
  localparam LAT = `FRS_CONST_RD_LAT;

  // words of a limb record kept per limb, in fetch order
  localparam WORDS = 7;
  localparam [2:0] W_Q = 3'd0;
  localparam [2:0] W_QINV = 3'd1;
  localparam [2:0] W_ONE = 3'd2;
  localparam [2:0] W_PSI = 3'd3;
  localparam [2:0] W_PSI_HI = 3'd4;
  localparam [2:0] W_NINV = 3'd5;
  localparam [2:0] W_LAST = 3'd6;
  localparam ENTRY_W = WORDS * RW;
  localparam [LVL_W:0] TWO = 2;

  integer k;

  // ul_count widened to the command word width
  wire [16:0] ul_words;
  generate
    if (LOG_N_MAX < 16) begin : g_ul_pad
      assign ul_words = {{(16 - LOG_N_MAX) {1'b0}}, ul_count};
    end else begin : g_ul_full
      assign ul_words = ul_count[16:0];
    end
  endgenerate

  // limb record fetch, two entries indexed by limb parity
  reg [  LVL_W-1:0] fetch_limb_reg;
  reg [        2:0] fetch_word_reg;
  reg               fetch_busy_reg;
  reg [   CA_W-1:0] fetch_base_reg;
  reg               fetch_entry_reg;
  reg               cr_en_reg;
  reg [   CA_W-1:0] cr_addr_reg;
  reg [      LAT:0] pipe_valid_reg;
  reg [      LAT:0] pipe_entry_reg;
  reg [  3*LAT+2:0] pipe_word_reg;
  reg [        1:0] entry_owned_reg;
  reg [        1:0] entry_valid_reg;
  reg [  LVL_W-1:0] entry0_limb_reg;
  reg [  LVL_W-1:0] entry1_limb_reg;
  reg [ENTRY_W-1:0] entry0_reg;
  reg [ENTRY_W-1:0] entry1_reg;

  // limb pipeline counters
  reg [  LVL_W-1:0] sb_starts_reg;
  reg [  LVL_W-1:0] sb_ends_reg;
  reg               sb_run_reg;
  reg [  LVL_W-1:0] load_issued_reg;
  reg [  LVL_W-1:0] load_done_reg;
  reg [  LVL_W-1:0] load_limb_reg;
  reg [  LVL_W-1:0] xf_starts_reg;
  reg [  LVL_W-1:0] xf_ends_reg;
  reg               xf_run_reg;
  reg [  LVL_W-1:0] ul_starts_reg;
  reg [  LVL_W-1:0] ul_ends_reg;
  reg               ul_run_reg;
  reg [  LVL_W-1:0] wr_issued_reg;
  reg               barrier1_reg;
  reg               barrier2_reg;

  // command and start outputs
  reg               rd_valid_reg;
  reg [     AW-1:0] rd_addr_reg;
  reg [     RW-1:0] rd_q_reg;
  reg               rd_half_reg;
  reg [     AW-1:0] load_next_reg;
  reg [       16:0] limit_reg;
  reg               wr_valid_reg;
  reg [     AW-1:0] wr_addr_reg;
  reg [     AW-1:0] wr_next_reg;
  reg               sb_start_reg;
  reg               sb_sel_reg;
  reg [     RW-1:0] sb_q_reg;
  reg [     RW-1:0] sb_qinv_reg;
  reg [     RW-1:0] sb_one_reg;
  reg [     RW-1:0] sb_psi_reg;
  reg [     RW-1:0] sb_psi_hi_reg;
  reg               xf_start_reg;
  reg               xf_half_reg;
  reg [     RW-1:0] xf_q_reg;
  reg [     RW-1:0] xf_qinv_reg;
  reg [     RW-1:0] xf_ninv_reg;
  reg [     RW-1:0] xf_last_reg;
  reg               ul_start_reg;
  reg               ul_half_reg;

  function [RW-1:0] entry_word;
    input [ENTRY_W-1:0] entry0;
    input [ENTRY_W-1:0] entry1;
    input sel;
    input [2:0] word;
    begin
      if (sel) begin
        entry_word = entry1[word*RW+:RW];
      end else begin
        entry_word = entry0[word*RW+:RW];
      end
    end
  endfunction

  function entry_has;
    input [1:0] valid;
    input [LVL_W-1:0] limb0;
    input [LVL_W-1:0] limb1;
    input [LVL_W-1:0] limb;
    begin
      if (limb[0]) begin
        entry_has = valid[1] && (limb1 == limb);
      end else begin
        entry_has = valid[0] && (limb0 == limb);
      end
    end
  endfunction

  function [3:0] word_offset;
    input [2:0] word;
    begin
      case (word)
        W_Q:      word_offset = `FRS_CR_Q;
        W_QINV:   word_offset = `FRS_CR_QINV;
        W_ONE:    word_offset = `FRS_CR_ONE;
        W_PSI:    word_offset = `FRS_CR_PSI_INV;
        W_PSI_HI: word_offset = `FRS_CR_PSI_INV_HI;
        W_NINV:   word_offset = `FRS_CR_NINV;
        default:  word_offset = `FRS_CR_LAST_TW;
      endcase
    end
  endfunction

  // issue conditions
  wire sb_entry_ok = entry_has(entry_valid_reg, entry0_limb_reg, entry1_limb_reg, sb_starts_reg);
  wire load_entry_ok = entry_has(
      entry_valid_reg, entry0_limb_reg, entry1_limb_reg, load_issued_reg
  );
  wire xf_entry_ok = entry_has(entry_valid_reg, entry0_limb_reg, entry1_limb_reg, xf_starts_reg);
  wire [LVL_W:0] sb_starts_wide = {1'b0, sb_starts_reg};
  wire [LVL_W:0] xf_ends_wide = {1'b0, xf_ends_reg};
  wire [LVL_W:0] ul_ends_wide = {1'b0, ul_ends_reg};
  wire [LVL_W:0] ul_starts_wide = {1'b0, ul_starts_reg};
  wire [LVL_W:0] load_limb_wide = {1'b0, load_limb_reg};

  wire fetch_free = fetch_limb_reg[0] ? !entry_owned_reg[1] : !entry_owned_reg[0];
  wire fetch_go = run && !fetch_busy_reg && (fetch_limb_reg < lvl) && fetch_free;

  wire sb_after = (sb_starts_wide <= xf_ends_wide + 1'b1);
  wire sb_go = run && !sb_run_reg && !sb_busy && (sb_starts_reg < lvl) && sb_after && sb_entry_ok;

  wire load_idle = (load_done_reg == load_issued_reg);
  wire load_go = run && !rd_valid_reg && (load_issued_reg < lvl) && load_idle && load_entry_ok;

  wire xf_ready = (load_done_reg > xf_starts_reg) && (sb_ends_reg > xf_starts_reg) && xf_entry_ok;
  wire xf_go = run && !xf_run_reg && !xf_busy && (xf_starts_reg < lvl) && xf_ready;

  wire ul_go = run && !ul_run_reg && !ul_busy && (ul_starts_reg < xf_ends_reg);

  wire wr_go = run && !wr_valid_reg && (wr_issued_reg < xf_ends_reg);

  wire rd_fire = run && rd_valid_reg && rd_ready;
  wire wr_fire = run && wr_valid_reg && wr_ready;
  wire load_seg = run && seg_done && (seg_dest == `FRS_DEST_POLY);
  wire sb_end = sb_run_reg && !sb_start_reg && !sb_busy;
  wire xf_end = xf_run_reg && !xf_start_reg && !xf_busy;
  wire ul_end = ul_run_reg && !ul_start_reg && !ul_busy;

  // The half of the newest load holds limb load_limb - 2 until that limb has
  // been unloaded. Hold the load at zero words until this unload is seen
  // running, because ul_count still counts the previous unload before it.
  wire unload_owed = (ul_ends_wide + TWO <= load_limb_wide);
  wire unload_live = ul_run_reg && !ul_start_reg && (ul_starts_wide + 1'b1 == load_limb_wide);

  wire barrier = run && (lvl != {LVL_W{1'b0}}) && (ul_ends_reg == lvl) && (wr_issued_reg == lvl) &&
      !wr_valid_reg;

  // limb record fetch
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_limb_reg  <= {LVL_W{1'b0}};
      fetch_word_reg  <= 3'd0;
      fetch_busy_reg  <= 1'b0;
      fetch_base_reg  <= {CA_W{1'b0}};
      fetch_entry_reg <= 1'b0;
      cr_en_reg       <= 1'b0;
      cr_addr_reg     <= {CA_W{1'b0}};
      pipe_valid_reg  <= {(LAT + 1) {1'b0}};
      pipe_entry_reg  <= {(LAT + 1) {1'b0}};
      pipe_word_reg   <= {(3 * LAT + 3) {1'b0}};
      entry_owned_reg <= 2'b00;
      entry_valid_reg <= 2'b00;
      entry0_limb_reg <= {LVL_W{1'b0}};
      entry1_limb_reg <= {LVL_W{1'b0}};
    end else begin
      cr_en_reg      <= fetch_busy_reg && run;
      cr_addr_reg    <= {fetch_base_reg[CA_W-1:4], word_offset(fetch_word_reg)};
      pipe_valid_reg <= {pipe_valid_reg[LAT-1:0], fetch_busy_reg && run};
      pipe_entry_reg <= {pipe_entry_reg[LAT-1:0], fetch_entry_reg};
      pipe_word_reg  <= {pipe_word_reg[3*LAT-1:0], fetch_word_reg};

      if (fetch_go) begin
        fetch_busy_reg  <= 1'b1;
        fetch_word_reg  <= 3'd0;
        fetch_entry_reg <= fetch_limb_reg[0];
        if (fetch_limb_reg[0]) begin
          entry_owned_reg[1] <= 1'b1;
          entry1_limb_reg <= fetch_limb_reg;
        end else begin
          entry_owned_reg[0] <= 1'b1;
          entry0_limb_reg <= fetch_limb_reg;
        end
      end else if (fetch_busy_reg && run) begin
        if (fetch_word_reg == W_LAST) begin
          fetch_busy_reg <= 1'b0;
          fetch_limb_reg <= fetch_limb_reg + 1'b1;
          fetch_base_reg <= fetch_base_reg + `FRS_CR_PER_LIMB;
        end else begin
          fetch_word_reg <= fetch_word_reg + 1'b1;
        end
      end

      if (pipe_valid_reg[LAT] && (pipe_word_reg[3*LAT+:3] == W_LAST)) begin
        entry_valid_reg[pipe_entry_reg[LAT]] <= 1'b1;
      end

      if (xf_go) begin
        entry_owned_reg[xf_starts_reg[0]] <= 1'b0;
        entry_valid_reg[xf_starts_reg[0]] <= 1'b0;
      end
    end
  end

  // entry data, no reset needed
  always @(posedge clk) begin
    if (pipe_valid_reg[LAT]) begin
      for (k = 0; k < WORDS; k = k + 1) begin
        if (pipe_word_reg[3*LAT+:3] == k[2:0]) begin
          if (pipe_entry_reg[LAT]) begin
            entry1_reg[k*RW+:RW] <= cr_data[RW-1:0];
          end else begin
            entry0_reg[k*RW+:RW] <= cr_data[RW-1:0];
          end
        end
      end
    end
  end

  // seed build
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sb_starts_reg <= {LVL_W{1'b0}};
      sb_ends_reg <= {LVL_W{1'b0}};
      sb_run_reg <= 1'b0;
      sb_start_reg <= 1'b0;
      sb_sel_reg <= 1'b0;
    end else begin
      sb_start_reg <= sb_go;
      if (sb_go) begin
        sb_sel_reg <= sb_starts_reg[0];
        sb_starts_reg <= sb_starts_reg + 1'b1;
        sb_run_reg <= 1'b1;
      end else if (sb_end) begin
        sb_run_reg  <= 1'b0;
        sb_ends_reg <= sb_ends_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sb_go) begin
      sb_q_reg      <= entry_word(entry0_reg, entry1_reg, sb_starts_reg[0], W_Q);
      sb_qinv_reg   <= entry_word(entry0_reg, entry1_reg, sb_starts_reg[0], W_QINV);
      sb_one_reg    <= entry_word(entry0_reg, entry1_reg, sb_starts_reg[0], W_ONE);
      sb_psi_reg    <= entry_word(entry0_reg, entry1_reg, sb_starts_reg[0], W_PSI);
      sb_psi_hi_reg <= entry_word(entry0_reg, entry1_reg, sb_starts_reg[0], W_PSI_HI);
    end
  end

  // limb loads, one command in flight
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      load_issued_reg  <= {LVL_W{1'b0}};
      load_done_reg  <= {LVL_W{1'b0}};
      load_limb_reg   <= {LVL_W{1'b0}};
      rd_valid_reg <= 1'b0;
      rd_half_reg  <= 1'b0;
      load_next_reg  <= in_addr;
      limit_reg    <= 17'd0;
    end else begin
      if (load_go) begin
        rd_valid_reg <= 1'b1;
        rd_half_reg <= load_issued_reg[0];
        load_limb_reg <= load_issued_reg;
        load_issued_reg <= load_issued_reg + 1'b1;
        load_next_reg <= load_next_reg + stride;
      end else if (rd_fire || !run) begin
        rd_valid_reg <= 1'b0;
      end

      if (load_seg) begin
        load_done_reg <= load_done_reg + 1'b1;
      end

      if (load_go) begin
        limit_reg <= 17'd0;
      end else if (!unload_owed) begin
        limit_reg <= n_words;
      end else if (unload_live) begin
        limit_reg <= ul_words;
      end else begin
        limit_reg <= 17'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_go) begin
      rd_addr_reg <= load_next_reg;
      rd_q_reg    <= entry_word(entry0_reg, entry1_reg, load_issued_reg[0], W_Q);
    end
  end

  // transforms
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      xf_starts_reg <= {LVL_W{1'b0}};
      xf_ends_reg   <= {LVL_W{1'b0}};
      xf_run_reg    <= 1'b0;
      xf_start_reg  <= 1'b0;
      xf_half_reg   <= 1'b0;
    end else begin
      xf_start_reg <= xf_go;
      if (xf_go) begin
        xf_half_reg   <= xf_starts_reg[0];
        xf_starts_reg <= xf_starts_reg + 1'b1;
        xf_run_reg    <= 1'b1;
      end else if (xf_end) begin
        xf_run_reg  <= 1'b0;
        xf_ends_reg <= xf_ends_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (xf_go) begin
      xf_q_reg    <= entry_word(entry0_reg, entry1_reg, xf_starts_reg[0], W_Q);
      xf_qinv_reg <= entry_word(entry0_reg, entry1_reg, xf_starts_reg[0], W_QINV);
      xf_ninv_reg <= entry_word(entry0_reg, entry1_reg, xf_starts_reg[0], W_NINV);
      xf_last_reg <= entry_word(entry0_reg, entry1_reg, xf_starts_reg[0], W_LAST);
    end
  end

  // unloads and their write commands
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ul_starts_reg <= {LVL_W{1'b0}};
      ul_ends_reg   <= {LVL_W{1'b0}};
      ul_run_reg    <= 1'b0;
      ul_start_reg  <= 1'b0;
      ul_half_reg   <= 1'b0;
      wr_issued_reg <= {LVL_W{1'b0}};
      wr_valid_reg  <= 1'b0;
      wr_addr_reg   <= {AW{1'b0}};
      wr_next_reg   <= scr_addr;
      barrier1_reg  <= 1'b0;
      barrier2_reg  <= 1'b0;
    end else begin
      ul_start_reg <= ul_go;
      if (ul_go) begin
        ul_half_reg   <= ul_starts_reg[0];
        ul_starts_reg <= ul_starts_reg + 1'b1;
        ul_run_reg    <= 1'b1;
      end else if (ul_end) begin
        ul_run_reg  <= 1'b0;
        ul_ends_reg <= ul_ends_reg + 1'b1;
      end

      if (wr_go) begin
        wr_valid_reg  <= 1'b1;
        wr_addr_reg   <= wr_next_reg;
        wr_issued_reg <= wr_issued_reg + 1'b1;
        wr_next_reg   <= wr_next_reg + stride;
      end else if (wr_fire || !run) begin
        wr_valid_reg <= 1'b0;
      end

      // write barrier, sampled two cycles after the last command left
      barrier1_reg <= barrier;
      barrier2_reg <= barrier && barrier1_reg;
    end
  end

  assign cr_en         = cr_en_reg;
  assign cr_addr       = cr_addr_reg;
  assign rd_valid      = rd_valid_reg;
  assign rd_addr       = rd_addr_reg;
  assign rd_q          = rd_q_reg;
  assign rd_half       = rd_half_reg;
  assign load_limit    = limit_reg;
  assign wr_valid      = wr_valid_reg;
  assign wr_addr       = wr_addr_reg;
  assign sb_start      = sb_start_reg;
  assign sb_sel        = sb_sel_reg;
  assign sb_q          = sb_q_reg;
  assign sb_qinv       = sb_qinv_reg;
  assign sb_one        = sb_one_reg;
  assign sb_psi_inv    = sb_psi_reg;
  assign sb_psi_inv_hi = sb_psi_hi_reg;
  assign xf_start      = xf_start_reg;
  assign xf_half       = xf_half_reg;
  assign xf_sel        = xf_half_reg;
  assign xf_q          = xf_q_reg;
  assign xf_qinv       = xf_qinv_reg;
  assign xf_ninv       = xf_ninv_reg;
  assign xf_last_tw    = xf_last_reg;
  assign ul_start      = ul_start_reg;
  assign ul_half       = ul_half_reg;
  assign done          = barrier2_reg && wr_idle;

endmodule
