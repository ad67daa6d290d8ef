`include "frs_defs.vh"

module frs_derive_limb #(
    parameter L_MAX    = 24,
    parameter CA_W     = 10,
    parameter QA_W     = 5,
    parameter WQ_DEPTH = 8,
    parameter WQ_CNT_W = 4
) (
    input                     clk,
    input                     rst_n,
    input                     start,
    input  [ `FRS_LOGN_W-1:0] log_n,
    input  [  `FRS_LVL_W-1:0] lvl,
    output                    sh_rd_en,
    output [  `FRS_LVL_W-1:0] sh_rd_limb,
    input  [            35:0] sh_q,
    input                     sh_q_big,
    input  [            35:0] sh_psi,
    input                     sh_psi_big,
    output                    qram_wr_en,
    output [        QA_W-1:0] qram_wr_addr,
    output [            35:0] qram_wr_data,
    output                    rec_valid,
    input                     rec_ready,
    output [  `FRS_LVL_W-1:0] rec_limb,
    output [        CA_W-5:0] rec_row,
    output [            35:0] rec_q,
    output [            35:0] rec_qinv,
    output [            35:0] rec_r2,
    output [            35:0] rec_ninv,
    output [            35:0] rec_psi,
    output                    wq_push,
    output [        CA_W-1:0] wq_addr,
    output [`FRS_CONST_W-1:0] wq_data,
    input                     wq_full,
    input  [    WQ_CNT_W-1:0] wq_level,
    output                    fail_valid,
    output [  `FRS_LVL_W-1:0] fail_limb,
    output [ `FRS_FAIL_W-1:0] fail_code,
    output                    done
);

  localparam LIMB_W = `FRS_LVL_W;
  localparam CW = `FRS_CONST_W;
  localparam integer PROD_BASE_INT = `FRS_CR_PROD_BASE(L_MAX);
  localparam integer WQ_ROOM_INT = WQ_DEPTH;
  localparam [CA_W-1:0] PROD_BASE = PROD_BASE_INT[CA_W-1:0];
  localparam [WQ_CNT_W:0] WQ_ROOM = WQ_ROOM_INT[WQ_CNT_W:0];
  localparam [6:0] R_ONE_EXP = 7'd36;
  localparam [6:0] R_SQ_EXP = 7'd72;
  localparam [3:0] NEWTON_LAST = 4'd4;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_READ = 4'd1;
  localparam [3:0] S_LATCH = 4'd2;
  localparam [3:0] S_CHECK = 4'd3;
  localparam [3:0] S_DECIDE = 4'd4;
  localparam [3:0] S_CALC = 4'd5;
  localparam [3:0] S_WREC = 4'd6;
  localparam [3:0] S_PROD = 4'd7;
  localparam [3:0] S_TOP = 4'd8;
  localparam [3:0] S_TOP_WR = 4'd9;
  localparam [3:0] S_QBITS = 4'd10;
  localparam [3:0] S_NEXT = 4'd11;
  localparam [3:0] S_DONE = 4'd12;

  function [5:0] bit_length;
    input [35:0] value;
    integer k;
    begin
      bit_length = 6'd0;
      for (k = 0; k < 36; k = k + 1) begin
        if (value[k]) begin
          bit_length = k[5:0] + 6'd1;
        end
      end
    end
  endfunction

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [LIMB_W-1:0] limb_reg;
  reg [CA_W-5:0] row_reg;
  reg [CA_W-1:0] ptri_reg;
  reg rec_valid_reg;
  reg [2:0] widx_reg;

  // limb values
  reg [35:0] q_reg;
  reg [35:0] psi_reg;
  reg q_big_reg;
  reg psi_big_reg;
  reg range_bad_reg;
  reg cong_bad_reg;
  reg root_bad_reg;
  reg [5:0] bl_reg;
  reg [35:0] shift_reg;
  reg [36:0] k_reg;
  reg [35:0] ninv_reg;

  wire [35:0] two_n = 36'd1 << (log_n + 1'b1);
  wire [35:0] low_mask = two_n - 36'd1;

  // R mod q and R^2 mod q by doubling
  reg [35:0] r_reg;
  reg [6:0] r_exp_reg;
  reg [35:0] one_reg;

  wire [36:0] r_twice = {r_reg, 1'b0};
  wire [36:0] r_diff = r_twice - {1'b0, q_reg};
  wire [35:0] r_step = r_diff[36] ? r_twice[35:0] : r_diff[35:0];
  wire r_done = (r_exp_reg == R_SQ_EXP);

  // -q^-1 mod 2^36 by Newton iteration on the 36x36 multiplier
  reg nt_busy_reg;
  reg [3:0] nt_n_reg;
  reg [35:0] nt_y_reg;
  reg m_valid_reg;
  reg [35:0] m_a_reg;
  reg [35:0] m_b_reg;

  // prefix product Q_(i+1) = Q_i q_i, limb by limb
  reg [LIMB_W-1:0] rd_k_reg;
  reg [LIMB_W-1:0] out_k_reg;
  reg [WQ_CNT_W:0] flight_reg;
  reg pr_valid_reg;
  reg [35:0] hi_reg;
  reg cy_reg;
  reg pl_valid_reg;
  reg [35:0] pl_value_reg;
  reg [LIMB_W-1:0] pl_k_reg;
  reg [35:0] top_reg;
  reg [LIMB_W-1:0] nz_k_reg;
  reg [5:0] nz_bl_reg;

  reg fail_valid_reg;
  reg [`FRS_FAIL_W-1:0] fail_code_reg;

  wire m_out_valid;
  wire [71:0] m_out_p;
  wire [35:0] pq_rd_data;

  wire prod_issue_ok = (rd_k_reg < limb_reg) && (({1'b0, wq_level} + flight_reg) < WQ_ROOM);
  wire prod_issue = (state_reg == S_PROD) && prod_issue_ok;
  wire prod_drained = (flight_reg == {(WQ_CNT_W + 1) {1'b0}});

  frs_mul36 u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_valid_reg),
      .in_a     (m_a_reg),
      .in_b     (m_b_reg),
      .out_valid(m_out_valid),
      .out_p    (m_out_p)
  );

  // Q_i, overwritten in place by Q_(i+1)
  wire            pq_wr_en = rst_n & (pl_valid_reg | ((state_reg == S_TOP_WR) & ~wq_full));
  wire [QA_W-1:0] pq_wr_addr = pl_valid_reg ? pl_k_reg[QA_W-1:0] : limb_reg[QA_W-1:0];
  wire [    35:0] pq_wr_data = pl_valid_reg ? pl_value_reg : top_reg;

  frs_ram_1r1w #(
      .WIDTH (36),
      .DEPTH (L_MAX),
      .ADDR_W(QA_W)
  ) u_prefix (
      .clk    (clk),
      .wr_en  (pq_wr_en),
      .wr_addr(pq_wr_addr),
      .wr_data(pq_wr_data),
      .rd_en  (rst_n & prod_issue),
      .rd_addr(rd_k_reg[QA_W-1:0]),
      .rd_data(pq_rd_data)
  );

  // limb sum of the product stream, carrying one bit
  // without a product it gives the top limb, hi + carry
  wire          pl_take = m_out_valid & (state_reg == S_PROD);
  wire [  35:0] pl_low = pl_take ? m_out_p[35:0] : 36'd0;
  wire [  36:0] pl_sum = {1'b0, pl_low} + {1'b0, hi_reg} + {36'd0, cy_reg};

  wire          nt_out = m_out_valid & (state_reg == S_CALC);
  wire          nt_done = ~nt_busy_reg;

  // writes of the limb record
  reg  [   3:0] rec_word;
  reg  [CW-1:0] rec_data;

  always @(*) begin
    case (widx_reg)
      3'd0: begin
        rec_word = `FRS_CR_Q;
        rec_data = {4'd0, q_reg};
      end
      3'd1: begin
        rec_word = `FRS_CR_QINV;
        rec_data = {4'd0, nt_y_reg};
      end
      3'd2: begin
        rec_word = `FRS_CR_R2;
        rec_data = {4'd0, r_reg};
      end
      3'd3: begin
        rec_word = `FRS_CR_ONE;
        rec_data = {4'd0, one_reg};
      end
      default: begin
        rec_word = `FRS_CR_K;
        rec_data = {3'd0, k_reg};
      end
    endcase
  end

  wire [CA_W-1:0] prod_addr = PROD_BASE + ptri_reg;

  // bit length of Q_(i+1), from its highest non-zero limb
  wire [     9:0] nz_k_wide = {5'd0, nz_k_reg};
  wire [     9:0] q_bits = (nz_k_wide << 5) + (nz_k_wide << 2) + {4'd0, nz_bl_reg};

  reg             wq_push_int;
  reg  [CA_W-1:0] wq_addr_int;
  reg  [  CW-1:0] wq_data_int;

  always @(*) begin
    wq_push_int = 1'b0;
    wq_addr_int = {row_reg, rec_word};
    wq_data_int = rec_data;
    case (state_reg)
      S_WREC: begin
        wq_push_int = ~wq_full;
      end
      S_TOP_WR: begin
        wq_push_int = ~wq_full;
        wq_addr_int = prod_addr + {{(CA_W - LIMB_W) {1'b0}}, limb_reg};
        wq_data_int = {4'd0, top_reg};
      end
      S_QBITS: begin
        wq_push_int = ~wq_full;
        wq_addr_int = {row_reg, `FRS_CR_QBITS};
        wq_data_int = {{(CW - 10) {1'b0}}, q_bits};
      end
      default: begin
      end
    endcase
    if (pl_valid_reg) begin
      wq_push_int = 1'b1;
      wq_addr_int = prod_addr + {{(CA_W - LIMB_W) {1'b0}}, pl_k_reg};
      wq_data_int = {4'd0, pl_value_reg};
    end
  end

  // sequence of one limb
  wire last_limb = ((limb_reg + 1'b1) == lvl);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
      end
      S_READ: begin
        state_next = S_LATCH;
      end
      S_LATCH: begin
        state_next = S_CHECK;
      end
      S_CHECK: begin
        state_next = S_DECIDE;
      end
      S_DECIDE: begin
        state_next = (range_bad_reg | cong_bad_reg) ? S_DONE : S_CALC;
      end
      S_CALC: begin
        if (r_done & nt_done) begin
          state_next = S_WREC;
        end
      end
      S_WREC: begin
        if (~wq_full && (widx_reg == 3'd4)) begin
          state_next = (limb_reg == {LIMB_W{1'b0}}) ? S_TOP : S_PROD;
        end
      end
      S_PROD: begin
        if ((rd_k_reg == limb_reg) && prod_drained && ~pr_valid_reg) begin
          state_next = S_TOP;
        end
      end
      S_TOP: begin
        state_next = S_TOP_WR;
      end
      S_TOP_WR: begin
        if (~wq_full) begin
          state_next = S_QBITS;
        end
      end
      S_QBITS: begin
        if (~wq_full) begin
          state_next = S_NEXT;
        end
      end
      S_NEXT: begin
        if (~rec_valid_reg) begin
          state_next = last_limb ? S_DONE : S_READ;
        end
      end
      S_DONE: begin
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
    if (start) begin
      state_next = S_READ;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      limb_reg       <= {LIMB_W{1'b0}};
      row_reg        <= {(CA_W - 4) {1'b0}};
      ptri_reg       <= {CA_W{1'b0}};
      rec_valid_reg  <= 1'b0;
      widx_reg       <= 3'd0;
      nt_busy_reg    <= 1'b0;
      m_valid_reg    <= 1'b0;
      pr_valid_reg   <= 1'b0;
      pl_valid_reg   <= 1'b0;
      flight_reg     <= {(WQ_CNT_W + 1) {1'b0}};
      rd_k_reg       <= {LIMB_W{1'b0}};
      out_k_reg      <= {LIMB_W{1'b0}};
      r_exp_reg      <= R_SQ_EXP;
      nt_n_reg       <= 4'd0;
      fail_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (start) begin
        limb_reg <= {LIMB_W{1'b0}};
        row_reg  <= {(CA_W - 4) {1'b0}};
        ptri_reg <= {CA_W{1'b0}};
      end else if ((state_reg == S_NEXT) && ~rec_valid_reg) begin
        limb_reg <= limb_reg + 1'b1;
        row_reg  <= row_reg + 1'b1;
        ptri_reg <= ptri_reg + {{(CA_W - LIMB_W) {1'b0}}, limb_reg} + 1'b1;
      end

      if (state_reg == S_CALC && state_next == S_WREC) begin
        rec_valid_reg <= 1'b1;
      end else if (rec_ready) begin
        rec_valid_reg <= 1'b0;
      end

      if (state_reg != S_WREC) begin
        widx_reg <= 3'd0;
      end else if (~wq_full) begin
        widx_reg <= widx_reg + 1'b1;
      end

      // doubling loop
      if (state_reg == S_DECIDE) begin
        r_exp_reg <= {1'b0, bl_reg} - 7'd1;
      end else if (!r_done) begin
        r_exp_reg <= r_exp_reg + 7'd1;
      end

      // Newton iteration: y <- y (2 + q y), from y = -q, twice, then q y is checked
      // q = 1 mod 2N makes -q right to log N + 2 >= 12 bits, so two steps reach 48 bits
      m_valid_reg <= 1'b0;
      if (state_reg == S_DECIDE) begin
        nt_n_reg <= 4'd0;
      end else if (nt_out) begin
        nt_n_reg <= nt_n_reg + 4'd1;
      end
      if (pr_valid_reg) begin
        m_valid_reg <= 1'b1;
      end
      if (state_reg == S_DECIDE && state_next == S_CALC) begin
        nt_busy_reg <= 1'b1;
        m_valid_reg <= 1'b1;
      end else if (nt_out) begin
        if (nt_n_reg == NEWTON_LAST) begin
          nt_busy_reg <= 1'b0;
        end else begin
          m_valid_reg <= 1'b1;
        end
      end

      // product stream
      pr_valid_reg <= prod_issue;
      pl_valid_reg <= pl_take;
      if (state_reg == S_WREC) begin
        rd_k_reg  <= {LIMB_W{1'b0}};
        out_k_reg <= {LIMB_W{1'b0}};
      end else begin
        if (prod_issue) begin
          rd_k_reg <= rd_k_reg + 1'b1;
        end
        if (pl_take) begin
          out_k_reg <= out_k_reg + 1'b1;
        end
      end
      flight_reg <= flight_reg + {{WQ_CNT_W{1'b0}}, prod_issue} - {{WQ_CNT_W{1'b0}}, pl_valid_reg};

      fail_valid_reg <= 1'b0;
      if (state_reg == S_DECIDE) begin
        fail_valid_reg <= range_bad_reg | cong_bad_reg | root_bad_reg;
      end else if (nt_out && (nt_n_reg == NEWTON_LAST) && (m_out_p[35:0] != {36{1'b1}})) begin
        fail_valid_reg <= 1'b1;
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    if (state_reg == S_LATCH) begin
      q_reg       <= sh_q;
      q_big_reg   <= sh_q_big;
      psi_reg     <= sh_psi;
      psi_big_reg <= sh_psi_big;
    end

    range_bad_reg <= q_big_reg | (q_reg <= two_n);
    cong_bad_reg  <= ((q_reg & low_mask) != 36'd1);
    root_bad_reg  <= psi_big_reg | (psi_reg >= q_reg);
    bl_reg        <= bit_length(q_reg);
    shift_reg     <= q_reg >> log_n;
    k_reg         <= {1'b0, q_reg} << (6'd37 - bl_reg);
    ninv_reg      <= q_reg - shift_reg;

    if (state_reg == S_DECIDE) begin
      r_reg <= 36'd1 << (bl_reg - 6'd1);
    end else if (!r_done) begin
      r_reg <= r_step;
      if (r_exp_reg + 7'd1 == R_ONE_EXP) begin
        one_reg <= r_step;
      end
    end

    if (state_reg == S_DECIDE) begin
      nt_y_reg <= 36'd0 - q_reg;
      m_a_reg  <= q_reg;
      m_b_reg  <= 36'd0 - q_reg;
    end else if (pr_valid_reg) begin
      m_a_reg <= pq_rd_data;
      m_b_reg <= q_reg;
    end else if (nt_out) begin
      if (nt_n_reg[0]) begin
        nt_y_reg <= m_out_p[35:0];
        m_a_reg  <= q_reg;
        m_b_reg  <= m_out_p[35:0];
      end else begin
        m_a_reg <= nt_y_reg;
        m_b_reg <= m_out_p[35:0] + 36'd2;
      end
    end

    if (state_reg == S_WREC) begin
      hi_reg <= (limb_reg == {LIMB_W{1'b0}}) ? q_reg : 36'd0;
      cy_reg <= 1'b0;
    end else if (pl_take) begin
      hi_reg <= m_out_p[71:36];
      cy_reg <= pl_sum[36];
    end
    pl_value_reg <= pl_sum[35:0];
    pl_k_reg     <= out_k_reg;
    top_reg      <= pl_sum[35:0];

    if (state_reg == S_WREC) begin
      nz_k_reg  <= {LIMB_W{1'b0}};
      nz_bl_reg <= 6'd0;
    end else if (pl_valid_reg && (pl_value_reg != 36'd0)) begin
      nz_k_reg  <= pl_k_reg;
      nz_bl_reg <= bit_length(pl_value_reg);
    end else if ((state_reg == S_TOP_WR) && (top_reg != 36'd0)) begin
      nz_k_reg  <= limb_reg;
      nz_bl_reg <= bit_length(top_reg);
    end

    if (state_reg != S_DECIDE) begin
      fail_code_reg <= `FRS_FAIL_INVERSE;
    end else if (range_bad_reg) begin
      fail_code_reg <= `FRS_FAIL_MOD_RANGE;
    end else if (cong_bad_reg) begin
      fail_code_reg <= `FRS_FAIL_MOD_CONGRUENCE;
    end else begin
      fail_code_reg <= `FRS_FAIL_ROOT;
    end
  end

  assign sh_rd_en     = (state_reg == S_READ);
  assign sh_rd_limb   = limb_reg;

  assign qram_wr_en   = rst_n & (state_reg == S_DECIDE);
  assign qram_wr_addr = limb_reg[QA_W-1:0];
  assign qram_wr_data = q_reg;

  assign rec_valid    = rec_valid_reg;
  assign rec_limb     = limb_reg;
  assign rec_row      = row_reg;
  assign rec_q        = q_reg;
  assign rec_qinv     = nt_y_reg;
  assign rec_r2       = r_reg;
  assign rec_ninv     = ninv_reg;
  assign rec_psi      = psi_reg;

  assign wq_push      = wq_push_int;
  assign wq_addr      = wq_addr_int;
  assign wq_data      = wq_data_int;

  assign fail_valid   = fail_valid_reg;
  assign fail_limb    = limb_reg;
  assign fail_code    = fail_code_reg;

  assign done         = (state_reg == S_DONE) & ~fail_valid_reg;

endmodule
