`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_setup_table (
    input                         clk,
    input                         rst_n,
    input                         job_start,
    input                         stop,
    input                         on,
    input  [  `FRS_KS_LOGN_W-1:0] job_log_n,
    input                         tb_valid,
    output                        tb_ready,
    input  [   `FRS_KS_LID_W-1:0] tb_lid,
    output [   `FRS_KS_LID_W-1:0] tbl_lid,
    input  [   `FRS_KS_RES_W-1:0] tbl_q,
    input  [   `FRS_KS_RES_W-1:0] tbl_qinv,
    input  [   `FRS_KS_RES_W-1:0] tbl_r1,
    input  [   `FRS_KS_RES_W-1:0] tbl_psim,
    output                        tw_wr_en,
    output                        tw_wr_buf,
    output                        tw_wr_hi,
    output [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx,
    output [   `FRS_KS_RES_W-1:0] tw_wr_data,
    output                        tw_built,
    input                         tw_freed,
    output                        idle
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;
  localparam TW_W = `FRS_KS_TW_IDX_W;
  localparam X_W = TW_W + 1;
  localparam TAG_W = X_W + 1;
  localparam SEQ_W = 4;
  localparam FILE = 16;

  // the LO run also forms psi^512 R, the base of the HI run, which is not written
  localparam [X_W-1:0] LO_END = 10'd512;
  localparam [X_W-1:0] X_FIRST = 10'd2;
  localparam [X_W-1:0] X_TREE = 10'd16;

  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_FETCH = 2'd1;
  localparam [1:0] T_RUN = 2'd2;
  localparam [1:0] T_DONE = 2'd3;

  reg [1:0] state_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg buf_reg;
  reg [1:0] held_reg;
  reg built_reg;
  reg [IDX_W-1:0] lid_reg;

  // tags of the two buffers
  reg [1:0] tag_valid_reg;
  reg [IDX_W-1:0] tag_lid_reg[0:1];
  reg [LOGN_W-1:0] tag_logn_reg[0:1];
  reg [SEQ_W-1:0] tag_seq_reg[0:1];

  wire tag_hit = tag_valid_reg[buf_reg] && (tag_lid_reg[buf_reg] == tb_lid)
      && (tag_logn_reg[buf_reg] == job_log_n) && (tag_seq_reg[buf_reg] == seq_reg);
  wire ready = on && (state_reg == T_IDLE) && (held_reg != 2'd2) && !built_reg && !stop && !job_start;
  wire take = tb_valid && ready;

  // limb constants
  reg [RW-1:0] q_reg;
  reg [RW-1:0] qinv_reg;
  reg [RW-1:0] one_reg;
  reg [RW-1:0] base_reg;

  // power run: T[x] = base^x R for x up to x_end, T[x] kept in file[x mod 16]
  reg hi_reg;
  reg [X_W-1:0] x_reg;
  reg [X_W-1:0] x_end_reg;
  reg [1:0] direct_reg;
  reg [RW-1:0] file_reg[0:FILE-1];
  reg [FILE-1:0] ok_reg;
  reg [RW-1:0] step_reg;
  reg step_ok_reg;

  wire [X_W-1:0] hi_end = ({{(X_W - 1) {1'b0}}, 1'b1} << (job_log_n - 5'd8)) - 1'b1;

  // operands of x: T[2^k] T[x - 2^k] below 17, then T[x - 16] T[16]
  reg [3:0] tree_a;
  reg [3:0] tree_b;

  always @(*) begin
    if (x_reg > 10'd8) begin
      tree_a = 4'd8;
    end else if (x_reg > 10'd4) begin
      tree_a = 4'd4;
    end else if (x_reg > 10'd2) begin
      tree_a = 4'd2;
    end else begin
      tree_a = 4'd1;
    end
    tree_b = x_reg[3:0] - tree_a;
  end

  wire tree = (x_reg <= X_TREE);
  wire [3:0] slot_x = x_reg[3:0];
  wire operands_ok = tree ? (ok_reg[tree_a] && ok_reg[tree_b]) : (ok_reg[slot_x] && step_ok_reg);
  wire issue = (state_reg == T_RUN) && (x_reg <= x_end_reg) && operands_ok && !stop;

  wire mul_valid;
  wire [RW-1:0] mul_p;
  wire [TAG_W-1:0] mul_tag;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(TAG_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_a     (tree ? file_reg[tree_a] : file_reg[slot_x]),
      .in_b     (tree ? file_reg[tree_b] : step_reg),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   ({hi_reg, x_reg}),
      .out_valid(mul_valid),
      .out_p    (mul_p),
      .out_tag  (mul_tag)
  );

  wire [X_W-1:0] ret_x = mul_tag[X_W-1:0];
  wire ret = mul_valid && (state_reg == T_RUN) && !stop;
  wire ret_last = ret && (ret_x == x_end_reg);
  wire ret_table = ret && (mul_tag[X_W] || (ret_x < LO_END));

  // table writes, registered
  reg wr_en_reg;
  reg wr_hi_reg;
  reg [TW_W-1:0] wr_idx_reg;
  reg [RW-1:0] wr_data_reg;
  reg wr_buf_reg;
  reg [3:0] inflight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= T_IDLE;
      seq_reg       <= {SEQ_W{1'b0}};
      buf_reg       <= 1'b0;
      held_reg      <= 2'd0;
      built_reg     <= 1'b0;
      tag_valid_reg <= 2'b00;
      direct_reg    <= 2'd0;
      ok_reg        <= {FILE{1'b0}};
      step_ok_reg   <= 1'b0;
      wr_en_reg     <= 1'b0;
    end else if (job_start || stop) begin
      state_reg     <= T_IDLE;
      seq_reg       <= seq_reg + {{(SEQ_W - 1) {1'b0}}, job_start};
      buf_reg       <= 1'b0;
      held_reg      <= 2'd0;
      built_reg     <= 1'b0;
      tag_valid_reg <= 2'b00;
      direct_reg    <= 2'd0;
      ok_reg        <= {FILE{1'b0}};
      step_ok_reg   <= 1'b0;
      wr_en_reg     <= 1'b0;
    end else begin
      built_reg <= 1'b0;
      wr_en_reg <= 1'b0;

      case (state_reg)
        T_IDLE: begin
          if (take) begin
            if (tag_hit) begin
              built_reg <= 1'b1;
              buf_reg   <= !buf_reg;
            end else begin
              tag_valid_reg[buf_reg] <= 1'b0;
              state_reg <= T_FETCH;
            end
          end
        end
        T_FETCH: begin
          state_reg   <= T_RUN;
          direct_reg  <= 2'd0;
          ok_reg      <= {{(FILE - 2) {1'b0}}, 2'b11};
          step_ok_reg <= 1'b0;
        end
        T_RUN: begin
          // T[0] = R and T[1] = the base are written in the first two cycles of a run, before
          // any product returns
          if (direct_reg != 2'd2) begin
            direct_reg <= direct_reg + 2'd1;
            wr_en_reg  <= 1'b1;
          end
          if (issue) begin
            ok_reg[slot_x] <= 1'b0;
          end
          if (ret) begin
            ok_reg[ret_x[3:0]] <= 1'b1;
            if (ret_x == X_TREE) begin
              step_ok_reg <= 1'b1;
            end
          end
          if (ret_table) begin
            wr_en_reg <= 1'b1;
          end
          if (ret_last) begin
            if (hi_reg) begin
              state_reg <= T_DONE;
            end else begin
              direct_reg  <= 2'd0;
              ok_reg      <= {{(FILE - 2) {1'b0}}, 2'b11};
              step_ok_reg <= 1'b0;
            end
          end
        end
        default: begin
          built_reg <= 1'b1;
          buf_reg <= !buf_reg;
          state_reg <= T_IDLE;
          tag_valid_reg[buf_reg] <= 1'b1;
        end
      endcase

      if (built_reg && !tw_freed) begin
        held_reg <= held_reg + 2'd1;
      end else if (!built_reg && tw_freed && (held_reg != 2'd0)) begin
        held_reg <= held_reg - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take && !tag_hit) begin
      lid_reg <= tb_lid;
    end
    if ((state_reg == T_DONE) && !job_start && !stop) begin
      tag_lid_reg[buf_reg]  <= lid_reg;
      tag_logn_reg[buf_reg] <= job_log_n;
      tag_seq_reg[buf_reg]  <= seq_reg;
    end

    if (state_reg == T_FETCH) begin
      q_reg       <= tbl_q;
      qinv_reg    <= tbl_qinv;
      one_reg     <= tbl_r1;
      base_reg    <= tbl_psim;
      file_reg[0] <= tbl_r1;
      file_reg[1] <= tbl_psim;
      hi_reg      <= 1'b0;
      x_reg       <= X_FIRST;
      x_end_reg   <= LO_END;
    end else if (state_reg == T_RUN) begin
      if (issue) begin
        x_reg <= x_reg + 1'b1;
      end
      if (ret) begin
        file_reg[ret_x[3:0]] <= mul_p;
        if (ret_x == X_TREE) begin
          step_reg <= mul_p;
        end
      end
      if (ret_last && !hi_reg) begin
        hi_reg      <= 1'b1;
        base_reg    <= mul_p;
        file_reg[0] <= one_reg;
        file_reg[1] <= mul_p;
        x_reg       <= X_FIRST;
        x_end_reg   <= hi_end;
      end
    end

    wr_buf_reg <= buf_reg;
    if (direct_reg != 2'd2) begin
      wr_hi_reg   <= hi_reg;
      wr_idx_reg  <= {{(TW_W - 2) {1'b0}}, direct_reg};
      wr_data_reg <= direct_reg[0] ? base_reg : one_reg;
    end else begin
      wr_hi_reg   <= mul_tag[X_W];
      wr_idx_reg  <= ret_x[TW_W-1:0];
      wr_data_reg <= mul_p;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 4'd0;
    end else if (issue && !mul_valid) begin
      inflight_reg <= inflight_reg + 4'd1;
    end else if (!issue && mul_valid) begin
      inflight_reg <= inflight_reg - 4'd1;
    end
  end

  assign tb_ready = ready;
  assign tbl_lid = lid_reg;

  assign tw_wr_en = wr_en_reg;
  assign tw_wr_buf = wr_buf_reg;
  assign tw_wr_hi = wr_hi_reg;
  assign tw_wr_idx = wr_idx_reg;
  assign tw_wr_data = wr_data_reg;
  assign tw_built = built_reg;
  assign idle = (state_reg == T_IDLE) && (inflight_reg == 4'd0) && !wr_en_reg && !built_reg;

endmodule
