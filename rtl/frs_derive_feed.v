`include "frs_defs.vh"
`include "frs_derive_defs.vh"

module frs_derive_feed #(
    parameter L_MAX = 24,
    parameter CA_W  = 10,
    parameter QA_W  = 5
) (
    input                    clk,
    input                    rst_n,
    input                    start,
    input  [           35:0] n_value,
    input  [           35:0] exp_psi,
    input                    rec_valid,
    output                   rec_ready,
    input  [ `FRS_LVL_W-1:0] rec_limb,
    input  [       CA_W-5:0] rec_row,
    input  [           35:0] rec_q,
    input  [           35:0] rec_qinv,
    input  [           35:0] rec_r2,
    input  [           35:0] rec_ninv,
    input  [           35:0] rec_psi,
    output                   qram_rd_en,
    output [       QA_W-1:0] qram_rd_addr,
    input  [           35:0] qram_rd_data,
    output                   aux_valid,
    input                    aux_ready,
    output [           35:0] aux_a,
    output [           35:0] aux_b,
    output [           35:0] aux_q,
    output [           35:0] aux_qinv,
    output [            1:0] aux_kind,
    output [ `FRS_LVL_W-1:0] aux_limb,
    output [       CA_W-1:0] aux_addr,
    output [           35:0] aux_data,
    input                    ret_valid,
    input  [           35:0] ret_p,
    input  [            1:0] ret_kind,
    input  [       CA_W-1:0] ret_addr,
    input  [           35:0] ret_data,
    output                   job_valid,
    input                    job_pop,
    output [            1:0] job_kind,
    output [           35:0] job_base,
    output [           35:0] job_exp,
    output [           35:0] job_q,
    output [           35:0] job_qinv,
    output [           35:0] job_x,
    output [           35:0] job_op,
    output [ `FRS_LVL_W-1:0] job_limb,
    output [       CA_W-1:0] job_addr,
    output                   fail_valid,
    output [ `FRS_LVL_W-1:0] fail_limb,
    output [`FRS_FAIL_W-1:0] fail_code,
    output                   idle
);

  localparam LIMB_W = `FRS_LVL_W;
  localparam integer INV_BASE_INT = `FRS_CR_INV_BASE(L_MAX);
  localparam [CA_W-1:0] INV_BASE = INV_BASE_INT[CA_W-1:0];
  localparam JOB_DEPTH = 4;
  localparam JOB_CNT_W = 3;
  localparam [JOB_CNT_W:0] JOB_ROOM = JOB_DEPTH;

  // job word
  localparam J_ADDR = 0;
  localparam J_LIMB = J_ADDR + CA_W;
  localparam J_OP = J_LIMB + LIMB_W;
  localparam J_X = J_OP + 36;
  localparam J_QINV = J_X + 36;
  localparam J_Q = J_QINV + 36;
  localparam J_EXP = J_Q + 36;
  localparam J_BASE = J_EXP + 36;
  localparam J_KIND = J_BASE + 36;
  localparam JOB_W = J_KIND + 2;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_NINV = 3'd1;
  localparam [2:0] S_PSI = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_NCHK = 3'd4;
  localparam [2:0] S_PAIR = 3'd5;
  localparam [2:0] S_DRAIN = 3'd6;

  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [   LIMB_W-1:0] limb_reg;
  reg  [     CA_W-5:0] row_reg;
  reg  [   LIMB_W-1:0] j_reg;
  reg  [   LIMB_W-1:0] j_next;
  reg  [     CA_W-1:0] tri_reg;
  reg  [     CA_W-1:0] tri_next;
  reg  [     CA_W-1:0] pair_addr_reg;
  reg  [     CA_W-1:0] pair_addr_next;
  reg  [  JOB_CNT_W:0] flight_reg;
  reg                  ninv_back_reg;
  reg                  dup_reg;
  reg  [   LIMB_W-1:0] dup_limb_reg;

  reg  [         35:0] q_reg;
  reg  [         35:0] qinv_reg;
  reg  [         35:0] r2_reg;
  reg  [         35:0] ninv_reg;
  reg  [         35:0] psi_reg;
  reg  [         35:0] qm2_reg;
  reg  [         35:0] ninvm_reg;

  // job queue
  // room accounting keeps the queue from filling, and its bound checker watches full
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 jq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 jq_empty;
  wire [JOB_CNT_W-1:0] jq_level;
  wire                 jq_push;
  reg  [    JOB_W-1:0] jq_in;
  wire [    JOB_W-1:0] jq_head;

  frs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH),
      .CNT_W(JOB_CNT_W)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jq_push),
      .push_data(jq_in),
      .full     (jq_full),
      .pop      (job_pop),
      .pop_data (jq_head),
      .empty    (jq_empty),
      .level    (jq_level)
  );

  // one queue place is reserved for every conversion in flight
  wire room = ({1'b0, jq_level} + flight_reg) < JOB_ROOM;

  wire ret_psi = ret_valid & (ret_kind == `FRS_DV_AUX_PSI);
  wire ret_pair = ret_valid & (ret_kind == `FRS_DV_AUX_PAIR);
  wire ret_ninv = ret_valid & (ret_kind == `FRS_DV_AUX_NINV);


  assign jq_push = ret_psi | ret_pair;

  always @(*) begin
    jq_in                 = {JOB_W{1'b0}};
    jq_in[J_BASE+:36]     = ret_p;
    jq_in[J_Q+:36]        = q_reg;
    jq_in[J_QINV+:36]     = qinv_reg;
    jq_in[J_LIMB+:LIMB_W] = limb_reg;
    if (ret_psi) begin
      jq_in[J_KIND+:2]    = `FRS_DV_JOB_PSI;
      jq_in[J_EXP+:36]    = exp_psi;
      jq_in[J_X+:36]      = ninvm_reg;
      jq_in[J_OP+:36]     = psi_reg;
      jq_in[J_ADDR+:CA_W] = {row_reg, 4'd0};
    end else begin
      jq_in[J_KIND+:2]    = `FRS_DV_JOB_PAIR;
      jq_in[J_EXP+:36]    = qm2_reg;
      jq_in[J_OP+:36]     = ret_data;
      jq_in[J_ADDR+:CA_W] = ret_addr;
    end
  end

  // requests on the free multiply slots
  reg        req_valid;
  reg        req_job;
  reg [35:0] req_a;
  reg [35:0] req_b;
  reg [ 1:0] req_kind;

  always @(*) begin
    req_valid = 1'b0;
    req_job   = 1'b0;
    req_a     = ninv_reg;
    req_b     = r2_reg;
    req_kind  = `FRS_DV_AUX_NINV;
    case (state_reg)
      S_NINV: begin
        req_valid = 1'b1;
      end
      S_PSI: begin
        req_valid = room;
        req_job   = 1'b1;
        req_a     = psi_reg;
        req_kind  = `FRS_DV_AUX_PSI;
      end
      S_NCHK: begin
        req_valid = 1'b1;
        req_a     = n_value;
        req_b     = ninvm_reg;
        req_kind  = `FRS_DV_AUX_CHECK;
      end
      S_PAIR: begin
        req_valid = room;
        req_job   = 1'b1;
        req_a     = qram_rd_data;
        req_kind  = `FRS_DV_AUX_PAIR;
      end
      default: begin
      end
    endcase
  end

  wire granted = req_valid & aux_ready;
  wire take_rec = (state_reg == S_IDLE) & rec_valid;
  wire more_pairs = (j_reg + 1'b1) < limb_reg;

  reg  qram_rd;

  always @(*) begin
    state_next     = state_reg;
    j_next         = j_reg;
    tri_next       = tri_reg;
    pair_addr_next = pair_addr_reg;
    qram_rd        = 1'b0;
    case (state_reg)
      S_IDLE: begin
        if (rec_valid) begin
          state_next = S_NINV;
        end
      end
      S_NINV: begin
        pair_addr_next = INV_BASE + tri_reg;
        if (granted) begin
          state_next = S_PSI;
        end
      end
      S_PSI: begin
        if (granted) begin
          state_next = S_WAIT;
        end
      end
      S_WAIT: begin
        if (ninv_back_reg) begin
          state_next = S_NCHK;
        end
      end
      S_NCHK: begin
        if (granted) begin
          j_next = {LIMB_W{1'b0}};
          if (limb_reg == {LIMB_W{1'b0}}) begin
            state_next = S_DRAIN;
          end else begin
            qram_rd    = 1'b1;
            state_next = S_PAIR;
          end
        end
      end
      S_PAIR: begin
        if (granted) begin
          pair_addr_next = pair_addr_reg + 1'b1;
          if (more_pairs) begin
            j_next  = j_reg + 1'b1;
            qram_rd = 1'b1;
          end else begin
            state_next = S_DRAIN;
          end
        end
      end
      // the returns take q, -q^-1 and q - 2 from this record, so it stays until the last one
      S_DRAIN: begin
        if (flight_reg == {(JOB_CNT_W + 1) {1'b0}}) begin
          tri_next   = tri_reg + {{(CA_W - LIMB_W) {1'b0}}, limb_reg};
          state_next = S_IDLE;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  wire flight_up = granted & req_job;
  wire flight_down = ret_psi | ret_pair;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      j_reg         <= {LIMB_W{1'b0}};
      tri_reg       <= {CA_W{1'b0}};
      pair_addr_reg <= {CA_W{1'b0}};
      flight_reg    <= {(JOB_CNT_W + 1) {1'b0}};
      ninv_back_reg <= 1'b0;
      dup_reg       <= 1'b0;
    end else begin
      state_reg <= state_next;
      j_reg <= j_next;
      tri_reg <= start ? {CA_W{1'b0}} : tri_next;
      pair_addr_reg <= pair_addr_next;
      flight_reg <= flight_reg + {{JOB_CNT_W{1'b0}}, flight_up} - {{JOB_CNT_W{1'b0}}, flight_down};
      if (take_rec) begin
        ninv_back_reg <= 1'b0;
      end else if (ret_ninv) begin
        ninv_back_reg <= 1'b1;
      end
      dup_reg <= (state_reg == S_PAIR) & granted & (qram_rd_data == q_reg);
    end
  end

  // the record of the limb being fed
  always @(posedge clk) begin
    if (take_rec) begin
      limb_reg <= rec_limb;
      row_reg  <= rec_row;
      q_reg    <= rec_q;
      qinv_reg <= rec_qinv;
      r2_reg   <= rec_r2;
      ninv_reg <= rec_ninv;
      psi_reg  <= rec_psi;
    end
    qm2_reg <= q_reg - 36'd2;
    if (ret_ninv) begin
      ninvm_reg <= ret_p;
    end
    dup_limb_reg <= limb_reg;
  end

  assign rec_ready = (state_reg == S_IDLE);

  assign qram_rd_en = rst_n & qram_rd;
  assign qram_rd_addr = j_next[QA_W-1:0];

  assign aux_valid = req_valid;
  assign aux_a = req_a;
  assign aux_b = req_b;
  assign aux_q = q_reg;
  assign aux_qinv = qinv_reg;
  assign aux_kind = req_kind;
  assign aux_limb = limb_reg;
  assign aux_addr = pair_addr_reg;
  assign aux_data = (state_reg == S_PAIR) ? qram_rd_data : 36'd0;

  assign job_valid = ~jq_empty;
  assign job_kind = jq_head[J_KIND+:2];
  assign job_base = jq_head[J_BASE+:36];
  assign job_exp = jq_head[J_EXP+:36];
  assign job_q = jq_head[J_Q+:36];
  assign job_qinv = jq_head[J_QINV+:36];
  assign job_x = jq_head[J_X+:36];
  assign job_op = jq_head[J_OP+:36];
  assign job_limb = jq_head[J_LIMB+:LIMB_W];
  assign job_addr = jq_head[J_ADDR+:CA_W];

  assign fail_valid = dup_reg;
  assign fail_limb = dup_limb_reg;
  assign fail_code = `FRS_FAIL_DUPLICATE;

  assign idle = (state_reg == S_IDLE) & jq_empty & (flight_reg == {(JOB_CNT_W + 1) {1'b0}})
              & ~dup_reg;

endmodule
