`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_setup_table (
    input                           clk,
    input                           rst_n,
    input                           start,
    input                           inverse,
    input  [   `FRS_NTT_LOGN_W-1:0] log_n,
    input  [      `FRS_NTT_L_W-1:0] num_limbs,
    input                           stop,
    output                          const_rd_en,
    output [   `FRS_NTT_LIMB_W-1:0] const_rd_limb,
    input  [    `FRS_NTT_RES_W-1:0] const_q,
    input  [    `FRS_NTT_RES_W-1:0] const_qinv,
    input  [    `FRS_NTT_RES_W-1:0] const_r2,
    input  [    `FRS_NTT_RES_W-1:0] const_psi,
    input  [    `FRS_NTT_RES_W-1:0] const_ninv,
    output                          tbl_we,
    output                          tbl_buf,
    output [                   1:0] tbl_kind,
    output [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    output [    `FRS_NTT_RES_W-1:0] tbl_data,
    output                          tbl_ready,
    output                          tbl_ready_buf,
    input                           tbl_release,
    input                           tbl_release_buf,
    output                          idle
);

  localparam RW = `FRS_NTT_RES_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam IDX_W = `FRS_NTT_TBL_IDX_W;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam LOOP_DEPTH = SLOTS - `FRS_MONT_LAT;
  localparam COUNT_W = IDX_W + 1;
  localparam TAG_W = 1 + 2 + IDX_W;
  localparam FILE_W = 6;
  localparam FILE_SIZE = 1 << FILE_W;
  localparam STEP_W = 7;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_FETCH = 3'd1;
  localparam [2:0] S_LATCH = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_CONST = 3'd4;
  localparam [2:0] S_RUN = 3'd5;
  localparam [2:0] S_FLUSH = 3'd6;

  localparam [1:0] RUN_LO = 2'd0;
  localparam [1:0] RUN_HI_TW = 2'd1;
  localparam [1:0] RUN_HI_FAC = 2'd2;

  // value file of the side multiplier
  localparam [FILE_W-1:0] F_ONE = 6'd0;
  localparam [FILE_W-1:0] F_NINV_MONT = 6'd1;
  localparam [FILE_W-1:0] F_R2 = 6'd2;
  localparam [FILE_W-1:0] F_NINV = 6'd3;
  localparam [FILE_W-1:0] F_UNIT = 6'd4;
  localparam [FILE_W-1:0] F_POWER = 6'd16;
  localparam [FILE_W-1:0] F_SEED_LO = 6'd32;
  localparam [FILE_W-1:0] F_SEED_HI = 6'd48;

  // program steps
  localparam [STEP_W-1:0] P_BLOCK_LO = 7'd2;
  localparam [STEP_W-1:0] P_BLOCK_LEN = 7'd20;
  localparam [STEP_W-1:0] P_FAC_LEN = 7'd16;

  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [   LIMB_W-1:0] limb_reg;
  reg  [          1:0] free_reg;
  reg                  const_reg;
  reg  [          1:0] run_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg                  pending_reg;
  reg                  ready_reg;
  reg                  ready_buf_reg;
  reg                  write_buf_reg;

  // table sizes
  wire [          4:0] h = (log_n + 5'd2) >> 1;
  wire [          4:0] h_hi = log_n + 5'd1 - h;
  wire [  COUNT_W-1:0] lo_size = {{(COUNT_W - 1) {1'b0}}, 1'b1} << h;
  wire [  COUNT_W-1:0] hi_size = {{(COUNT_W - 1) {1'b0}}, 1'b1} << h_hi;
  wire [  COUNT_W-1:0] run_size = (run_reg == RUN_LO) ? lo_size : hi_size;
  wire [  COUNT_W-1:0] run_last = run_size - 1'b1;

  wire                 buf_sel = limb_reg[0];
  wire                 last_limb = ({1'b0, limb_reg} + 7'd1 == num_limbs);

  // limb constants and derived values
  reg  [       RW-1:0] q_reg;
  reg  [       RW-1:0] qinv_reg;
  reg  [       RW-1:0] file_reg                                           [0:FILE_SIZE-1];
  reg  [FILE_SIZE-1:0] file_ok_reg;

  // side multiplier program, issued in order as its operands become valid:
  // R mod q, N^-1 R mod q, the squarings psi^(2^k) R mod q, the sixteen seeds
  // base^j R mod q of the LO and HI tables, and the HI_FAC seeds
  // every HI_FAC seed overwrites a LO seed, so those wait until the LO run has read its seeds
  function [3*FILE_W-1:0] block_op;
    input [4:0] index;
    input [FILE_W-1:0] base;
    input [FILE_W-1:0] seeds;
    reg [FILE_W-1:0] p0;
    reg [FILE_W-1:0] p1;
    reg [FILE_W-1:0] p2;
    reg [FILE_W-1:0] p3;
    begin
      p0 = F_POWER + base;
      p1 = p0 + 1'b1;
      p2 = p0 + 6'd2;
      p3 = p0 + 6'd3;
      case (index)
        5'd0: block_op = {p1, p0, p0};
        5'd1: block_op = {seeds + 6'd1, p0, F_ONE};
        5'd2: block_op = {seeds, F_ONE, F_ONE};
        5'd3: block_op = {p2, p1, p1};
        5'd4: block_op = {seeds + 6'd2, p1, F_ONE};
        5'd5: block_op = {seeds + 6'd3, p1, p0};
        5'd6: block_op = {p3, p2, p2};
        5'd7: block_op = {seeds + 6'd4, p2, F_ONE};
        5'd8: block_op = {seeds + 6'd5, p2, p0};
        5'd9: block_op = {seeds + 6'd6, p2, p1};
        5'd10: block_op = {seeds + 6'd7, p2, seeds + 6'd3};
        5'd11: block_op = {p0 + 6'd4, p3, p3};
        5'd12: block_op = {seeds + 6'd8, p3, F_ONE};
        5'd13: block_op = {seeds + 6'd9, p3, p0};
        5'd14: block_op = {seeds + 6'd10, p3, p1};
        5'd15: block_op = {seeds + 6'd11, p3, seeds + 6'd3};
        5'd16: block_op = {seeds + 6'd12, p3, p2};
        5'd17: block_op = {seeds + 6'd13, p3, seeds + 6'd5};
        5'd18: block_op = {seeds + 6'd14, p3, seeds + 6'd6};
        default: block_op = {seeds + 6'd15, p3, seeds + 6'd7};
      endcase
    end
  endfunction

  reg  [STEP_W-1:0] step_reg;
  reg  [FILE_W-1:0] op_dst;
  reg  [FILE_W-1:0] op_a;
  reg  [FILE_W-1:0] op_b;
  reg               op_valid;
  reg               op_fac;

  wire [STEP_W-1:0] h_step = {2'b00, h};
  wire [STEP_W-1:0] p_chain = P_BLOCK_LO + P_BLOCK_LEN;
  wire [STEP_W-1:0] p_block_hi = p_chain + h_step - 7'd4;
  wire [STEP_W-1:0] p_fac = p_block_hi + P_BLOCK_LEN;
  wire [STEP_W-1:0] p_end = p_fac + P_FAC_LEN;
  wire [FILE_W-1:0] h_file = {1'b0, h};
  wire [FILE_W-1:0] factor = inverse ? F_NINV_MONT : F_ONE;
  wire [       3:0] fac_index = step_reg[3:0] - p_fac[3:0];

  always @(*) begin
    op_valid = (step_reg != p_end);
    op_fac   = 1'b0;
    op_dst   = F_ONE;
    op_a     = F_R2;
    op_b     = F_UNIT;
    if (step_reg == 7'd1) begin
      op_dst = F_NINV_MONT;
      op_a   = F_NINV;
      op_b   = F_R2;
    end else if ((step_reg >= P_BLOCK_LO) && (step_reg < p_chain)) begin
      {op_dst, op_a, op_b} = block_op(step_reg[4:0] - 5'd2, {FILE_W{1'b0}}, F_SEED_LO);
    end else if ((step_reg >= p_chain) && (step_reg < p_block_hi)) begin
      op_dst = F_POWER + step_reg[FILE_W-1:0] - p_chain[FILE_W-1:0] + 6'd5;
      op_a   = op_dst - 1'b1;
      op_b   = op_dst - 1'b1;
    end else if ((step_reg >= p_block_hi) && (step_reg < p_fac)) begin
      {op_dst, op_a, op_b} = block_op(step_reg[4:0] - p_block_hi[4:0], h_file, F_SEED_HI);
    end else if (step_reg >= p_fac) begin
      op_fac = 1'b1;
      op_dst = F_SEED_LO + {2'b00, fac_index};
      op_a   = F_SEED_HI + {2'b00, fac_index};
      op_b   = factor;
    end
  end

  // the LO run reads its seeds in its first sixteen issues
  wire lo_seeds_read = (run_reg != RUN_LO) || (count_reg >= SLOTS);
  wire program_on = (state_reg == S_WAIT) || (state_reg == S_CONST) || (state_reg == S_RUN)
      || (state_reg == S_FLUSH);
  wire        side_issue = program_on && op_valid && file_ok_reg[op_a] && file_ok_reg[op_b]
      && (!op_fac || lo_seeds_read);
  wire side_out_valid;
  reg [`FRS_MONT_LAT-1:0] side_live_reg;
  wire [RW-1:0] side_out_p;
  wire [FILE_W-1:0] side_out_tag;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(FILE_W)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_issue),
      .in_a     (file_reg[op_a]),
      .in_b     (file_reg[op_b]),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   (op_dst),
      .out_valid(side_out_valid),
      .out_p    (side_out_p),
      .out_tag  (side_out_tag)
  );

  // chain multiplier: sixteen chains, each one slot of a loop of sixteen cycles
  // the first pass of a run passes the seeds through, every later pass multiplies by base^16
  wire [FILE_W-1:0] run_base = (run_reg == RUN_LO) ? {FILE_W{1'b0}} : h_file;
  wire [FILE_W-1:0] run_step = F_POWER + run_base + 6'd4;
  wire [FILE_W-1:0] run_seeds = (run_reg == RUN_HI_TW) ? F_SEED_HI : F_SEED_LO;
  wire [SLOTS-1:0] seeds_ok = (run_reg == RUN_HI_TW) ? file_ok_reg[F_SEED_HI+:SLOTS] :
      file_ok_reg[F_SEED_LO+:SLOTS];
  wire run_go = (&seeds_ok) && file_ok_reg[run_step];
  wire issue = (state_reg == S_RUN) && ((count_reg != {COUNT_W{1'b0}}) || run_go);
  wire [SLOT_W-1:0] slot = count_reg[SLOT_W-1:0];
  wire first_pass = (count_reg < SLOTS);
  wire out_last = (run_reg == RUN_HI_FAC) && (count_reg == run_last);
  wire [1:0] out_kind = (run_reg == RUN_LO) ? `FRS_NTT_TBL_LO :
      ((run_reg == RUN_HI_TW) ? `FRS_NTT_TBL_HI_TW : `FRS_NTT_TBL_HI_FAC);

  reg [RW*LOOP_DEPTH-1:0] loop_line_reg;
  reg [RW-1:0] step_value_reg;

  wire chain_out_valid;
  reg [`FRS_MONT_LAT-1:0] chain_live_reg;
  wire [RW-1:0] chain_out_p;
  wire [TAG_W-1:0] chain_out_tag;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(TAG_W)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_a(first_pass ? file_reg[run_seeds+{2'b00, slot}] : loop_line_reg[RW*(LOOP_DEPTH-1)+:RW]),
      .in_b(first_pass ? file_reg[F_ONE] : step_value_reg),
      .in_q(q_reg),
      .in_qinv(qinv_reg),
      .in_tag({out_last, out_kind, count_reg[IDX_W-1:0]}),
      .out_valid(chain_out_valid),
      .out_p(chain_out_p),
      .out_tag(chain_out_tag)
  );

  always @(posedge clk) begin
    loop_line_reg <= {loop_line_reg[RW*(LOOP_DEPTH-1)-1:0], chain_out_p};
    if (issue && (count_reg == {COUNT_W{1'b0}})) begin
      step_value_reg <= file_reg[run_step];
    end
  end

  // build sequence of one limb
  wire building = (state_reg == S_RUN) || (state_reg == S_FLUSH);
  wire chain_write = chain_out_valid && chain_live_reg[`FRS_MONT_LAT-1] && building && !stop;
  wire chain_last = chain_write && chain_out_tag[TAG_W-1];

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_FETCH: begin
        state_next = S_LATCH;
      end
      S_LATCH: begin
        state_next = S_WAIT;
      end
      S_WAIT: begin
        if (free_reg[buf_sel]) begin
          state_next = S_CONST;
        end
      end
      S_CONST: begin
        if (const_reg) begin
          state_next = S_RUN;
        end
      end
      S_RUN: begin
        if (issue && (count_reg == run_last) && (run_reg == RUN_HI_FAC)) begin
          state_next = S_FLUSH;
        end
      end
      S_FLUSH: begin
        if (chain_last) begin
          state_next = last_limb ? S_IDLE : S_FETCH;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
    if (start) begin
      state_next = S_FETCH;
    end
    if (stop) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      limb_reg      <= {LIMB_W{1'b0}};
      free_reg      <= 2'b11;
      const_reg     <= 1'b0;
      run_reg       <= RUN_LO;
      count_reg     <= {COUNT_W{1'b0}};
      step_reg      <= {STEP_W{1'b0}};
      file_ok_reg   <= {FILE_SIZE{1'b0}};
      pending_reg   <= 1'b0;
      ready_reg     <= 1'b0;
      ready_buf_reg <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (start) begin
        limb_reg <= {LIMB_W{1'b0}};
      end else if (chain_last) begin
        limb_reg <= limb_reg + 1'b1;
      end

      if (start) begin
        free_reg <= 2'b11;
      end else begin
        if (chain_last) begin
          free_reg[buf_sel] <= 1'b0;
        end
        if (tbl_release) begin
          free_reg[tbl_release_buf] <= 1'b1;
        end
      end

      const_reg <= (state_reg == S_CONST) && !const_reg;

      if (state_reg != S_RUN) begin
        run_reg   <= RUN_LO;
        count_reg <= {COUNT_W{1'b0}};
      end else if (issue) begin
        if (count_reg == run_last) begin
          run_reg   <= run_reg + 2'd1;
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + 1'b1;
        end
      end

      if (state_reg == S_LATCH) begin
        step_reg <= {STEP_W{1'b0}};
      end else if (side_issue) begin
        step_reg <= step_reg + 1'b1;
      end

      // the LO seeds are invalid from the start of the LO run until the HI_FAC seeds replace them
      if (state_reg == S_LATCH) begin
        file_ok_reg <= {FILE_SIZE{1'b0}};
        file_ok_reg[F_R2] <= 1'b1;
        file_ok_reg[F_NINV] <= 1'b1;
        file_ok_reg[F_UNIT] <= 1'b1;
        file_ok_reg[F_POWER] <= 1'b1;
      end else begin
        if (issue && (run_reg == RUN_LO) && (count_reg == {COUNT_W{1'b0}})) begin
          file_ok_reg[F_SEED_LO+:SLOTS] <= {SLOTS{1'b0}};
        end
        if (side_out_valid && side_live_reg[`FRS_MONT_LAT-1] && program_on) begin
          file_ok_reg[side_out_tag] <= 1'b1;
        end
      end

      // tbl_ready follows the last write by a cycle
      pending_reg <= chain_last;
      ready_reg   <= pending_reg && !stop;
      if (chain_last) begin
        ready_buf_reg <= buf_sel;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_LATCH) begin
      q_reg             <= const_q;
      qinv_reg          <= const_qinv;
      file_reg[F_R2]    <= const_r2;
      file_reg[F_NINV]  <= const_ninv;
      file_reg[F_UNIT]  <= {{(RW - 1) {1'b0}}, 1'b1};
      file_reg[F_POWER] <= const_psi;
    end
    if (side_out_valid && side_live_reg[`FRS_MONT_LAT-1]) begin
      file_reg[side_out_tag] <= side_out_p;
    end
  end

  // operations of the running job in each multiplier, by stage
  // Stop clears both lines, so no result of a stopped job reaches the file or a table.
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      side_live_reg  <= {`FRS_MONT_LAT{1'b0}};
      chain_live_reg <= {`FRS_MONT_LAT{1'b0}};
    end else begin
      side_live_reg  <= {side_live_reg[`FRS_MONT_LAT-2:0], side_issue};
      chain_live_reg <= {chain_live_reg[`FRS_MONT_LAT-2:0], issue};
    end
  end

  // table writes, registered
  reg              we_reg;
  reg  [      1:0] kind_reg;
  reg  [IDX_W-1:0] index_reg;
  reg  [   RW-1:0] data_reg;

  wire             const_write = (state_reg == S_CONST);

  always @(posedge clk) begin
    if (!rst_n) begin
      we_reg <= 1'b0;
    end else begin
      we_reg <= (const_write || chain_write) && !stop;
    end
  end

  always @(posedge clk) begin
    write_buf_reg <= buf_sel;
    if (const_write) begin
      kind_reg  <= `FRS_NTT_TBL_CONST;
      index_reg <= const_reg ? `FRS_NTT_CONST_QINV : `FRS_NTT_CONST_Q;
      data_reg  <= const_reg ? qinv_reg : q_reg;
    end else begin
      kind_reg  <= chain_out_tag[IDX_W+1:IDX_W];
      index_reg <= chain_out_tag[IDX_W-1:0];
      data_reg  <= chain_out_p;
    end
  end

  assign const_rd_en = (state_reg == S_FETCH);
  assign const_rd_limb = limb_reg;

  assign tbl_we = we_reg;
  assign tbl_buf = write_buf_reg;
  assign tbl_kind = kind_reg;
  assign tbl_index = index_reg;
  assign tbl_data = data_reg;
  assign tbl_ready = ready_reg;
  assign tbl_ready_buf = ready_buf_reg;

  assign idle = (state_reg == S_IDLE) && !we_reg && !pending_reg && !ready_reg
      && !(|side_live_reg) && !(|chain_live_reg);

endmodule
