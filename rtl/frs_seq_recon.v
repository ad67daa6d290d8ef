`include "frs_defs.vh"

module frs_seq_recon #(
    parameter L_MAX = 24,
    parameter CA_W  = 10
) (
    input                       clk,
    input                       rst_n,
    input                       clear,
    input                       run,
    input  [    `FRS_LVL_W-1:0] lvl,
    input  [   `FRS_LOGN_W-1:0] log_n,
    input  [               8:0] tiles,
    input  [   `FRS_AXI_AW-1:0] stride,
    input  [   `FRS_AXI_AW-1:0] base_addr,
    input  [   `FRS_AXI_AW-1:0] out_addr,
    output                      cr_en,
    output [          CA_W-1:0] cr_addr,
    // verilator lint_off UNUSEDSIGNAL
    // no job-local constant is wider than K_i
    input  [  `FRS_CONST_W-1:0] cr_data,
    // verilator lint_on UNUSEDSIGNAL
    output                      gc_sel,
    output                      rd_valid,
    input                       rd_ready,
    output [   `FRS_AXI_AW-1:0] rd_addr,
    output [              35:0] rd_q,
    output                      rd_half,
    output [    `FRS_LVL_W-1:0] rd_row,
    output                      wr_valid,
    input                       wr_ready,
    output [   `FRS_AXI_AW-1:0] wr_addr,
    output [              17:0] wr_beats,
    input                       wr_idle,
    output                      rc_start,
    output [  `FRS_WORDS_W-1:0] rc_words,
    output [      L_MAX*36-1:0] job_q,
    output [      L_MAX*36-1:0] job_qinv,
    output [L_MAX*`FRS_K_W-1:0] job_k,
    output [      L_MAX*36-1:0] job_qbig,
    output [      L_MAX*36-1:0] job_half,
    input                       tb_release,
    input                       tb_release_half,
    input                       rc_done,
    output                      done
);

  localparam LVL_W = `FRS_LVL_W;
  localparam AW = `FRS_AXI_AW;
  localparam RW = `FRS_RES_W;
  localparam KW = `FRS_K_W;
  localparam LAT = `FRS_CONST_RD_LAT;
  localparam integer PROD_BASE_INT = `FRS_CR_PROD_BASE(L_MAX);
  localparam [CA_W-1:0] PROD_BASE = PROD_BASE_INT[CA_W-1:0];
  localparam [AW-1:0] TILE_BYTES = `FRS_TILE * 8;

  // phase states
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_FETCH = 3'd1;
  localparam [2:0] R_FIN = 3'd2;
  localparam [2:0] R_SIZE = 3'd3;
  localparam [2:0] R_RUN = 3'd4;

  // fetch steps
  localparam [1:0] F_LIMB = 2'd0;
  localparam [1:0] F_BITS = 2'd1;
  localparam [1:0] F_PROD = 2'd2;

  // kinds of constant read
  localparam [2:0] K_Q = 3'd0;
  localparam [2:0] K_QINV = 3'd1;
  localparam [2:0] K_K = 3'd2;
  localparam [2:0] K_BITS = 3'd3;
  localparam [2:0] K_QBIG = 3'd4;

  integer k;
  integer j;

  reg [2:0] state_reg;
  reg [1:0] step_reg;
  reg [LVL_W-1:0] fetch_limb_reg;
  reg [1:0] fetch_word_reg;
  reg [CA_W-1:0] fetch_base_reg;
  reg [CA_W-1:0] triangle_reg;
  reg [CA_W-1:0] prod_addr_reg;
  reg cr_en_reg;
  reg [CA_W-1:0] cr_addr_reg;
  reg [LAT:0] pipe_valid_reg;
  reg [3*LAT+2:0] pipe_kind_reg;
  reg [(LAT+1)*LVL_W-1:0] pipe_index_reg;
  reg cap_valid_reg;
  reg [2:0] cap_kind_reg;
  reg [LVL_W-1:0] cap_idx_reg;
  reg [KW-1:0] cap_data_reg;

  reg [L_MAX*RW-1:0] job_q_reg;
  reg [L_MAX*RW-1:0] job_qinv_reg;
  reg [L_MAX*KW-1:0] job_k_reg;
  reg [L_MAX*RW-1:0] job_qbig_reg;
  reg [L_MAX*RW-1:0] job_half_reg;
  reg [RW-1:1] prev_limb_reg;
  reg half_carry_reg;
  reg half_wr_reg;
  reg [LVL_W-1:0] half_wr_idx_reg;
  reg [RW-1:0] half_val_reg;
  reg [9:0] bits_reg;
  reg [`FRS_WORDS_W-1:0] words_reg;
  reg [17:0] beats_reg;

  reg rc_start_reg;
  reg gc_sel_reg;
  reg rc_done_seen_reg;
  reg [1:0] half_busy_reg;
  reg [8:0] gather_tile_reg;
  reg [LVL_W-1:0] gather_limb_reg;
  reg [AW-1:0] tile_base_reg;
  reg [AW-1:0] gather_addr_reg;
  reg rd_valid_reg;
  reg [AW-1:0] rd_addr_reg;
  reg [RW-1:0] rd_q_reg;
  reg rd_half_reg;
  reg [LVL_W-1:0] rd_row_reg;
  reg wr_valid_reg;
  reg wr_issued_reg;
  reg end1_reg;
  reg end2_reg;

  // capture stage of the constant read pipeline
  wire [RW-1:0] cap_data = cap_data_reg[RW-1:0];
  wire reads_done = (pipe_valid_reg == {(LAT + 1) {1'b0}}) && !cap_valid_reg;
  wire [LVL_W-1:0] fetch_next = fetch_limb_reg + 1'b1;
  wire fetch_last = (fetch_next == lvl);

  // (Q_L + 1) / 2, one limb per captured limb of Q_L
  wire [RW:0] half_sum = {1'b0, cap_data[0], prev_limb_reg[RW-1:1]} + {{RW{1'b0}}, half_carry_reg};
  wire [RW-1:0] half_top = {1'b0, prev_limb_reg[RW-1:1]} + {{(RW - 1) {1'b0}}, half_carry_reg};
  wire [LVL_W-1:0] half_idx = cap_idx_reg - 1'b1;
  wire [LVL_W-1:0] top_idx = lvl - 1'b1;
  wire [`FRS_WORDS_W-1:0] words_of_bits = bits_reg[9:6] + {{(`FRS_WORDS_W - 1) {1'b0}}, |bits_reg[5:0]};
  wire [4:0] beats_shift = log_n - 5'd2;

  // gather issue
  reg [RW-1:0] gather_q;
  wire gather_last = (gather_limb_reg + 1'b1 == lvl);
  wire gather_free = (gather_limb_reg != {LVL_W{1'b0}}) || !half_busy_reg[gather_tile_reg[0]];
  wire gather_go = run && (state_reg == R_RUN) && (gather_tile_reg < tiles) && (!rd_valid_reg || rd_ready) &&
      gather_free;
  wire rd_fire = run && rd_valid_reg && rd_ready;
  wire wr_go = run && (state_reg == R_RUN) && !wr_issued_reg && !wr_valid_reg;
  wire wr_fire = run && wr_valid_reg && wr_ready;
  wire gathers_done = (gather_tile_reg == tiles) && !rd_valid_reg;
  wire phase_end = run && (state_reg == R_RUN) && rc_done_seen_reg && gathers_done && wr_issued_reg &&
      !wr_valid_reg;

  always @* begin
    gather_q = {RW{1'b0}};
    for (j = 0; j < L_MAX; j = j + 1) begin
      if (gather_limb_reg == j[LVL_W-1:0]) begin
        gather_q = job_q_reg[j*RW+:RW];
      end
    end
  end

  // constant reads for the job-local registers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg      <= R_IDLE;
      step_reg       <= F_LIMB;
      fetch_limb_reg <= {LVL_W{1'b0}};
      fetch_word_reg <= 2'd0;
      fetch_base_reg <= {CA_W{1'b0}};
      triangle_reg   <= {CA_W{1'b0}};
      prod_addr_reg  <= {CA_W{1'b0}};
      cr_en_reg      <= 1'b0;
      cr_addr_reg    <= {CA_W{1'b0}};
      pipe_valid_reg <= {(LAT + 1) {1'b0}};
      pipe_kind_reg  <= {(3 * LAT + 3) {1'b0}};
      pipe_index_reg <= {((LAT + 1) * LVL_W) {1'b0}};
      cap_valid_reg  <= 1'b0;
      cap_kind_reg   <= K_Q;
      cap_idx_reg    <= {LVL_W{1'b0}};
    end else begin
      cr_en_reg      <= 1'b0;
      pipe_valid_reg <= {pipe_valid_reg[LAT-1:0], 1'b0};
      pipe_kind_reg  <= {pipe_kind_reg[3*LAT-1:0], K_Q};
      pipe_index_reg <= {pipe_index_reg[LAT*LVL_W-1:0], fetch_limb_reg};

      // read data is registered before the (Q_L + 1) / 2 carry chain
      cap_valid_reg  <= pipe_valid_reg[LAT];
      cap_kind_reg   <= pipe_kind_reg[3*LAT+:3];
      cap_idx_reg    <= pipe_index_reg[LAT*LVL_W+:LVL_W];

      case (state_reg)
        R_IDLE: begin
          if (run) begin
            state_reg <= R_FETCH;
          end
        end

        R_FETCH: begin
          if (run) begin
            cr_en_reg <= 1'b1;
            pipe_valid_reg[0] <= 1'b1;
            case (step_reg)
              F_LIMB: begin
                if (fetch_word_reg == 2'd0) begin
                  cr_addr_reg <= {fetch_base_reg[CA_W-1:4], `FRS_CR_Q};
                  pipe_kind_reg[2:0] <= K_Q;
                end else if (fetch_word_reg == 2'd1) begin
                  cr_addr_reg <= {fetch_base_reg[CA_W-1:4], `FRS_CR_QINV};
                  pipe_kind_reg[2:0] <= K_QINV;
                end else begin
                  cr_addr_reg <= {fetch_base_reg[CA_W-1:4], `FRS_CR_K};
                  pipe_kind_reg[2:0] <= K_K;
                end
                if (fetch_word_reg == 2'd2) begin
                  fetch_word_reg <= 2'd0;
                  if (fetch_last) begin
                    step_reg <= F_BITS;
                  end else begin
                    fetch_limb_reg <= fetch_next;
                    fetch_base_reg <= fetch_base_reg + `FRS_CR_PER_LIMB;
                    triangle_reg   <= triangle_reg + {{(CA_W - LVL_W) {1'b0}}, fetch_next};
                  end
                end else begin
                  fetch_word_reg <= fetch_word_reg + 1'b1;
                end
              end

              F_BITS: begin
                cr_addr_reg        <= {fetch_base_reg[CA_W-1:4], `FRS_CR_QBITS};
                pipe_kind_reg[2:0] <= K_BITS;
                step_reg           <= F_PROD;
                fetch_limb_reg     <= {LVL_W{1'b0}};
                prod_addr_reg      <= PROD_BASE + triangle_reg;
              end

              default: begin
                cr_addr_reg        <= prod_addr_reg;
                pipe_kind_reg[2:0] <= K_QBIG;
                prod_addr_reg      <= prod_addr_reg + 1'b1;
                if (fetch_last) begin
                  state_reg <= R_FIN;
                end else begin
                  fetch_limb_reg <= fetch_next;
                end
              end
            endcase
          end
        end

        R_FIN: begin
          if (reads_done) begin
            state_reg <= R_SIZE;
          end
        end

        R_SIZE: begin
          state_reg <= R_RUN;
        end

        default: begin
          state_reg <= state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    cap_data_reg <= cr_data[KW-1:0];
  end

  // job-local registers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      job_q_reg       <= {(L_MAX * RW) {1'b0}};
      job_qinv_reg    <= {(L_MAX * RW) {1'b0}};
      job_k_reg       <= {(L_MAX * KW) {1'b0}};
      job_qbig_reg    <= {(L_MAX * RW) {1'b0}};
      job_half_reg    <= {(L_MAX * RW) {1'b0}};
      prev_limb_reg   <= {(RW - 1) {1'b0}};
      half_carry_reg  <= 1'b1;
      half_wr_reg     <= 1'b0;
      half_wr_idx_reg <= {LVL_W{1'b0}};
      half_val_reg    <= {RW{1'b0}};
      bits_reg        <= 10'd0;
      words_reg       <= {`FRS_WORDS_W{1'b0}};
      beats_reg       <= 18'd0;
    end else begin
      if (cap_valid_reg) begin
        for (k = 0; k < L_MAX; k = k + 1) begin
          if (cap_idx_reg == k[LVL_W-1:0]) begin
            case (cap_kind_reg)
              K_Q:    job_q_reg[k*RW+:RW] <= cap_data;
              K_QINV: job_qinv_reg[k*RW+:RW] <= cap_data;
              K_K:    job_k_reg[k*KW+:KW] <= cap_data_reg;
              K_QBIG: job_qbig_reg[k*RW+:RW] <= cap_data;
              default: begin
              end
            endcase
          end
        end
        if (cap_kind_reg == K_BITS) begin
          bits_reg <= cap_data_reg[9:0];
        end
        if (cap_kind_reg == K_QBIG) begin
          prev_limb_reg <= cap_data[RW-1:1];
          if (cap_idx_reg != {LVL_W{1'b0}}) begin
            half_carry_reg <= half_sum[RW];
          end
        end
      end

      // a limb of the half is registered before its write decode
      half_wr_reg <= 1'b0;
      if (cap_valid_reg && (cap_kind_reg == K_QBIG) && (cap_idx_reg != {LVL_W{1'b0}})) begin
        half_wr_reg     <= 1'b1;
        half_wr_idx_reg <= half_idx;
        half_val_reg    <= half_sum[RW-1:0];
      end

      // top limb of the half, and W, once the last limb is in
      if ((state_reg == R_FIN) && reads_done) begin
        half_wr_reg     <= 1'b1;
        half_wr_idx_reg <= top_idx;
        half_val_reg    <= half_top;
        words_reg       <= words_of_bits;
      end

      if (half_wr_reg) begin
        for (k = 0; k < L_MAX; k = k + 1) begin
          if (half_wr_idx_reg == k[LVL_W-1:0]) begin
            job_half_reg[k*RW+:RW] <= half_val_reg;
          end
        end
      end

      if (state_reg == R_SIZE) begin
        beats_reg <= {14'd0, words_reg} << beats_shift;
      end
    end
  end

  // tile pipeline
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rc_start_reg     <= 1'b0;
      gc_sel_reg       <= 1'b0;
      rc_done_seen_reg <= 1'b0;
      half_busy_reg    <= 2'b00;
      gather_tile_reg  <= 9'd0;
      gather_limb_reg  <= {LVL_W{1'b0}};
      tile_base_reg    <= base_addr;
      gather_addr_reg  <= base_addr;
      rd_valid_reg     <= 1'b0;
      rd_addr_reg      <= {AW{1'b0}};
      rd_q_reg         <= {RW{1'b0}};
      rd_half_reg      <= 1'b0;
      rd_row_reg       <= {LVL_W{1'b0}};
      wr_valid_reg     <= 1'b0;
      wr_issued_reg    <= 1'b0;
      end1_reg         <= 1'b0;
      end2_reg         <= 1'b0;
    end else begin
      rc_start_reg <= run && (state_reg == R_SIZE);
      if (run && (state_reg == R_SIZE)) begin
        gc_sel_reg <= 1'b1;
      end

      if (run && (state_reg == R_RUN) && rc_done) begin
        rc_done_seen_reg <= 1'b1;
      end

      if (tb_release) begin
        half_busy_reg[tb_release_half] <= 1'b0;
      end

      if (gather_go) begin
        rd_valid_reg <= 1'b1;
        rd_addr_reg  <= gather_addr_reg;
        rd_q_reg     <= gather_q;
        rd_half_reg  <= gather_tile_reg[0];
        rd_row_reg   <= gather_limb_reg;
        if (gather_limb_reg == {LVL_W{1'b0}}) begin
          half_busy_reg[gather_tile_reg[0]] <= 1'b1;
        end
        if (gather_last) begin
          gather_limb_reg <= {LVL_W{1'b0}};
          gather_tile_reg <= gather_tile_reg + 1'b1;
          tile_base_reg   <= tile_base_reg + TILE_BYTES;
          gather_addr_reg <= tile_base_reg + TILE_BYTES;
        end else begin
          gather_limb_reg <= gather_limb_reg + 1'b1;
          gather_addr_reg <= gather_addr_reg + stride;
        end
      end else if (rd_fire || !run) begin
        rd_valid_reg <= 1'b0;
      end

      if (wr_go) begin
        wr_valid_reg  <= 1'b1;
        wr_issued_reg <= 1'b1;
      end else if (wr_fire || !run) begin
        wr_valid_reg <= 1'b0;
      end

      end1_reg <= phase_end;
      end2_reg <= phase_end && end1_reg;
    end
  end

  assign cr_en    = cr_en_reg;
  assign cr_addr  = cr_addr_reg;
  assign gc_sel   = gc_sel_reg;
  assign rd_valid = rd_valid_reg;
  assign rd_addr  = rd_addr_reg;
  assign rd_q     = rd_q_reg;
  assign rd_half  = rd_half_reg;
  assign rd_row   = rd_row_reg;
  assign wr_valid = wr_valid_reg;
  assign wr_addr  = out_addr;
  assign wr_beats = beats_reg;
  assign rc_start = rc_start_reg;
  assign rc_words = words_reg;
  assign job_q    = job_q_reg;
  assign job_qinv = job_qinv_reg;
  assign job_k    = job_k_reg;
  assign job_qbig = job_qbig_reg;
  assign job_half = job_half_reg;
  assign done     = end2_reg && wr_idle;

endmodule
