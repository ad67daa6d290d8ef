`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_setup_prep #(
    parameter L_MAX = 24,
    parameter K_MAX = 8
) (
    input                       clk,
    input                       rst_n,
    input                       start,
    input                       halt,
    input  [`FRS_KS_LCNT_W-1:0] job_l,
    input  [`FRS_KS_KCNT_W-1:0] job_k,
    output [ `FRS_KS_LID_W-1:0] rd_idx,
    input  [ `FRS_KS_RES_W-1:0] rd_q,
    output [ `FRS_KS_LID_W-1:0] dist_idx,
    input  [ `FRS_KS_RES_W-1:0] dist_q,
    output                      we,
    output [ `FRS_KS_LID_W-1:0] idx,
    output [ `FRS_KS_RES_W-1:0] qinv,
    output [              39:0] qinv40,
    output [ `FRS_KS_RES_W-1:0] r1,
    output [ `FRS_KS_RES_W-1:0] r2,
    output                      dup_valid,
    output [ `FRS_KS_LID_W-1:0] dup_idx,
    output                      done,
    output                      idle
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam NREC = L_MAX + K_MAX;
  localparam integer P_BASE_INT = L_MAX;
  localparam [IDX_W-1:0] P_BASE = P_BASE_INT[IDX_W-1:0];
  localparam integer DIST_LAST_INT = NREC - 1;
  localparam [IDX_W-1:0] DIST_LAST = DIST_LAST_INT[IDX_W-1:0];

  // 36 steps of r <- 4r mod q: 2^36 after 18, 2^72 after 36
  localparam [5:0] DBL_R1 = 6'd17;
  localparam [5:0] DBL_LAST = 6'd35;
  // four newton steps z <- z (2 + q z) from z = -q, then the product q z for the bits 39:36
  localparam [3:0] NT_LAST = 4'd8;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_LOAD = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_STORE = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [IDX_W-1:0] pos_reg;
  reg [IDX_W-1:0] idx_reg;
  reg [RW-1:0] q_reg;

  wire [IDX_W:0] used_n = {1'b0, job_l} + {2'b00, job_k};
  wire [IDX_W:0] pos_after = {1'b0, pos_reg} + 1'b1;
  wire last_pos = (pos_after == used_n);
  wire [IDX_W-1:0] idx_after = (pos_after < {1'b0, job_l}) ? pos_after[IDX_W-1:0] :
      P_BASE + pos_after[IDX_W-1:0] - job_l;

  // doubling
  reg [RW-1:0] r_reg;
  reg [RW-1:0] r1_reg;
  reg [RW+1:0] q2_reg;
  reg [RW+1:0] q3_reg;
  reg [5:0] dbl_reg;
  reg dbl_done_reg;

  wire [RW+2:0] r4 = {1'b0, r_reg, 2'b00};
  wire [RW+2:0] diff1 = r4 - {3'b000, q_reg};
  wire [RW+2:0] diff2 = r4 - {1'b0, q2_reg};
  wire [RW+2:0] diff3 = r4 - {1'b0, q3_reg};
  reg [RW-1:0] r_step;

  always @(*) begin
    if (!diff3[RW+2]) begin
      r_step = diff3[RW-1:0];
    end else if (!diff2[RW+2]) begin
      r_step = diff2[RW-1:0];
    end else if (!diff1[RW+2]) begin
      r_step = diff1[RW-1:0];
    end else begin
      r_step = r4[RW-1:0];
    end
  end

  // newton iteration on the low products
  reg nt_issue_reg;
  reg [RW-1:0] nt_a_reg;
  reg [RW-1:0] nt_b_reg;
  reg [3:0] nt_step_reg;
  reg nt_busy_reg;
  reg nt_done_reg;
  reg [RW-1:0] z_reg;
  reg [3:0] z_hi_reg;

  wire nt_out_valid;
  // bits 71:40 of the product are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] nt_out_p;
  /* verilator lint_on UNUSEDSIGNAL */

  frs_mul36 u_newton (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nt_issue_reg),
      .in_a     (nt_a_reg),
      .in_b     (nt_b_reg),
      .out_valid(nt_out_valid),
      .out_p    (nt_out_p)
  );

  wire nt_take = nt_out_valid && (state_reg == S_RUN);
  wire [3:0] nt_hi = nt_out_p[39:36] + 4'd1;
  wire [3:0] lift = nt_hi * z_reg[3:0];

  // distinct moduli
  reg [IDX_W-1:0] dist_reg;
  reg dist_done_reg;
  reg dup_reg;

  wire dist_used = (dist_reg < job_l) || ((dist_reg >= P_BASE) && (dist_reg - P_BASE < {1'b0, job_k}));
  wire dist_hit = !dist_done_reg && dist_used && (dist_reg < idx_reg) && (dist_q == q_reg);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = S_LOAD;
        end
      end
      S_LOAD: begin
        state_next = S_RUN;
      end
      S_RUN: begin
        if (dbl_done_reg && nt_done_reg && dist_done_reg) begin
          state_next = S_STORE;
        end
      end
      default: begin
        state_next = last_pos ? S_IDLE : S_LOAD;
      end
    endcase
    if (halt) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      pos_reg       <= {IDX_W{1'b0}};
      idx_reg       <= {IDX_W{1'b0}};
      dbl_reg       <= 6'd0;
      dbl_done_reg  <= 1'b0;
      nt_issue_reg  <= 1'b0;
      nt_step_reg   <= 4'd0;
      nt_busy_reg   <= 1'b0;
      nt_done_reg   <= 1'b0;
      dist_reg      <= {IDX_W{1'b0}};
      dist_done_reg <= 1'b0;
      dup_reg       <= 1'b0;
    end else begin
      state_reg <= state_next;

      if ((state_reg == S_IDLE) && start) begin
        pos_reg <= {IDX_W{1'b0}};
        idx_reg <= {IDX_W{1'b0}};
      end else if ((state_reg == S_STORE) && !last_pos) begin
        pos_reg <= pos_after[IDX_W-1:0];
        idx_reg <= idx_after;
      end

      if (state_reg == S_LOAD) begin
        dbl_reg      <= 6'd0;
        dbl_done_reg <= 1'b0;
      end else if ((state_reg == S_RUN) && !dbl_done_reg) begin
        dbl_reg      <= dbl_reg + 6'd1;
        dbl_done_reg <= (dbl_reg == DBL_LAST);
      end

      if (state_reg == S_LOAD) begin
        dist_reg      <= {IDX_W{1'b0}};
        dist_done_reg <= 1'b0;
        dup_reg       <= 1'b0;
      end else if ((state_reg == S_RUN) && !dist_done_reg) begin
        dist_reg      <= dist_reg + 1'b1;
        dist_done_reg <= (dist_reg == DIST_LAST);
        if (dist_hit) begin
          dup_reg <= 1'b1;
        end
      end

      // one product in flight at a time
      nt_issue_reg <= 1'b0;
      if (halt) begin
        nt_done_reg <= 1'b0;
      end else if (state_reg == S_LOAD) begin
        nt_issue_reg <= 1'b1;
        nt_step_reg  <= 4'd0;
        nt_done_reg  <= 1'b0;
      end else if (nt_take) begin
        if (nt_step_reg == NT_LAST) begin
          nt_done_reg <= 1'b1;
        end else begin
          nt_issue_reg <= 1'b1;
          nt_step_reg  <= nt_step_reg + 4'd1;
        end
      end

      if (nt_issue_reg) begin
        nt_busy_reg <= 1'b1;
      end else if (nt_out_valid) begin
        nt_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_LOAD) begin
      r_reg  <= {{(RW - 1) {1'b0}}, 1'b1};
      q2_reg <= {1'b0, q_reg, 1'b0};
      q3_reg <= {2'b00, q_reg} + {1'b0, q_reg, 1'b0};
    end else if ((state_reg == S_RUN) && !dbl_done_reg) begin
      r_reg <= r_step;
      if (dbl_reg == DBL_R1) begin
        r1_reg <= r_step;
      end
    end

    if ((state_reg == S_IDLE) || (state_reg == S_STORE)) begin
      q_reg <= rd_q;
    end

    if (state_reg == S_LOAD) begin
      z_reg    <= {RW{1'b0}} - q_reg;
      nt_a_reg <= q_reg;
      nt_b_reg <= {RW{1'b0}} - q_reg;
    end else if (nt_take) begin
      if (nt_step_reg == NT_LAST) begin
        z_hi_reg <= lift;
      end else if (nt_step_reg[0]) begin
        z_reg    <= nt_out_p[RW-1:0];
        nt_a_reg <= q_reg;
        nt_b_reg <= nt_out_p[RW-1:0];
      end else begin
        nt_a_reg <= z_reg;
        nt_b_reg <= nt_out_p[RW-1:0] + 36'd2;
      end
    end
  end

  // the slot index is valid one cycle ahead of the load, so q_reg takes the entry's modulus
  assign rd_idx = (state_reg == S_IDLE) ? {IDX_W{1'b0}} :
      (((state_reg == S_STORE) && !last_pos) ? idx_after : idx_reg);
  assign dist_idx = dist_reg;

  assign we = (state_reg == S_STORE);
  assign idx = idx_reg;
  assign qinv = z_reg;
  assign qinv40 = {z_hi_reg, z_reg};
  assign r1 = r1_reg;
  assign r2 = r_reg;
  assign dup_valid = (state_reg == S_STORE) && dup_reg;
  assign dup_idx = idx_reg;
  assign done = (state_reg == S_STORE) && last_pos;
  assign idle = (state_reg == S_IDLE) && !nt_busy_reg && !nt_issue_reg;

endmodule
