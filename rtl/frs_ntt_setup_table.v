`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_setup_table #(
    parameter LOG_N_MAX = 17
) (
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
  localparam SEED_PASSES = 4;
  localparam H_MAX = (LOG_N_MAX + 2) / 2;
  // the power array covers every index of power_sel, so no read can pass its end
  localparam POW_W = $clog2(H_MAX + SEED_PASSES + 1);
  localparam POWERS = 1 << POW_W;
  localparam COUNT_W = IDX_W + 2;
  localparam TAG_W = 2 + 2 + IDX_W;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_WAIT = 3'd1;
  localparam [2:0] S_FETCH = 3'd2;
  localparam [2:0] S_LATCH = 3'd3;
  localparam [2:0] S_PREP = 3'd4;
  localparam [2:0] S_RUN = 3'd5;
  localparam [2:0] S_FLUSH = 3'd6;

  localparam [1:0] RUN_LO = 2'd0;
  localparam [1:0] RUN_HI_TW = 2'd1;
  localparam [1:0] RUN_HI_FAC = 2'd2;

  // tags of the side multiplier
  localparam [1:0] SIDE_POWER = 2'd0;
  localparam [1:0] SIDE_ONE = 2'd1;
  localparam [1:0] SIDE_NINV = 2'd2;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [LIMB_W-1:0] limb_reg;
  reg [1:0] free_reg;
  reg [1:0] prep_reg;
  reg [1:0] run_reg;
  reg [COUNT_W-1:0] count_reg;
  reg pending_reg;
  reg ready_reg;
  reg ready_buf_reg;
  reg write_buf_reg;

  // table sizes
  wire [4:0] h = (log_n + 5'd2) >> 1;
  wire [4:0] h_hi = log_n + 5'd1 - h;
  wire [COUNT_W-1:0] lo_size = {{(COUNT_W - 1) {1'b0}}, 1'b1} << h;
  wire [COUNT_W-1:0] hi_size = {{(COUNT_W - 1) {1'b0}}, 1'b1} << h_hi;
  wire [COUNT_W-1:0] run_size = (run_reg == RUN_LO) ? lo_size : hi_size;
  wire [COUNT_W-1:0] run_last = run_size + (SEED_PASSES - 1) * SLOTS - 1;

  // limb constants
  reg [RW-1:0] q_reg;
  reg [RW-1:0] qinv_reg;
  reg [RW-1:0] r2_reg;
  reg [RW-1:0] psi_reg;
  reg [RW-1:0] ninv_reg;
  reg [RW-1:0] one_reg;
  reg [RW-1:0] ninv_mont_reg;
  reg one_ok_reg;
  reg ninv_ok_reg;
  reg [RW-1:0] power_reg[0:POWERS-1];
  reg [POW_W-1:0] power_top_reg;

  wire buf_sel = limb_reg[0];
  wire last_limb = ({1'b0, limb_reg} + 7'd1 == num_limbs);

  // side multiplier: R mod q, N^-1 R mod q and the squarings psi^(2^k) R mod q
  wire [POW_W-1:0] power_last = h[POW_W-1:0] + SEED_PASSES;
  wire side_out_valid;
  wire [RW-1:0] side_out_p;
  wire [2+POW_W-1:0] side_out_tag;
  wire                   side_chain = side_out_valid && (side_out_tag[POW_W+1:POW_W] == SIDE_POWER)
                                    && (side_out_tag[POW_W-1:0] != power_last)
                                    && (state_reg != S_IDLE);

  reg side_valid;
  reg [RW-1:0] side_a;
  reg [RW-1:0] side_b;
  reg [2+POW_W-1:0] side_tag;

  always @(*) begin
    side_valid = 1'b0;
    side_a     = side_out_p;
    side_b     = side_out_p;
    side_tag   = {SIDE_POWER, side_out_tag[POW_W-1:0] + 1'b1};
    if (state_reg == S_PREP) begin
      side_valid = 1'b1;
      case (prep_reg)
        2'd0: begin
          side_a   = r2_reg;
          side_b   = {{(RW - 1) {1'b0}}, 1'b1};
          side_tag = {SIDE_ONE, {POW_W{1'b0}}};
        end
        2'd1: begin
          side_a   = ninv_reg;
          side_b   = r2_reg;
          side_tag = {SIDE_NINV, {POW_W{1'b0}}};
        end
        default: begin
          side_a   = psi_reg;
          side_b   = psi_reg;
          side_tag = {SIDE_POWER, {{(POW_W - 1) {1'b0}}, 1'b1}};
        end
      endcase
    end else if (side_chain) begin
      side_valid = 1'b1;
    end
  end

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(2 + POW_W)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid),
      .in_a     (side_a),
      .in_b     (side_b),
      .in_q     (q_reg),
      .in_qinv  (qinv_reg),
      .in_tag   (side_tag),
      .out_valid(side_out_valid),
      .out_p    (side_out_p),
      .out_tag  (side_out_tag)
  );

  // chain multiplier: sixteen chains, each one slot of a loop of sixteen cycles
  // passes 0 to 3 raise chain c to base^c, every later pass multiplies by base^16
  wire [POW_W-1:0] run_base = (run_reg == RUN_LO) ? {POW_W{1'b0}} : h[POW_W-1:0];
  wire run_go = one_ok_reg && ninv_ok_reg && (power_top_reg >= run_base + SEED_PASSES);
  wire issue = (state_reg == S_RUN) && ((count_reg != {COUNT_W{1'b0}}) || run_go);
  wire [SLOT_W-1:0] slot = count_reg[SLOT_W-1:0];
  wire [COUNT_W-SLOT_W-1:0] pass = count_reg[COUNT_W-1:SLOT_W];
  wire seeding = (pass < SEED_PASSES);
  wire [1:0] pass_low = pass[1:0];
  wire [POW_W-1:0] power_sel = run_base + (seeding ? {2'b00, pass_low} : SEED_PASSES);
  wire [RW-1:0] start_value = ((run_reg == RUN_HI_FAC) && inverse) ? ninv_mont_reg : one_reg;
  wire [IDX_W-SLOT_W-1:0] out_pass = pass[IDX_W-SLOT_W-1:0] - (SEED_PASSES - 1);
  wire [IDX_W-1:0] out_index = {out_pass, slot};
  wire out_write = (pass >= SEED_PASSES - 1);
  wire out_last = (run_reg == RUN_HI_FAC) && (count_reg == run_last);
  wire [            1:0] out_kind = (run_reg == RUN_LO) ? `FRS_NTT_TBL_LO :
                                    ((run_reg == RUN_HI_TW) ? `FRS_NTT_TBL_HI_TW : `FRS_NTT_TBL_HI_FAC);

  reg [RW*LOOP_DEPTH-1:0] loop_line_reg;
  reg [RW-1:0] chain_b;

  always @(*) begin
    if (!seeding) begin
      chain_b = power_reg[power_sel];
    end else if (slot[pass_low]) begin
      chain_b = power_reg[power_sel];
    end else begin
      chain_b = one_reg;
    end
  end

  wire             chain_out_valid;
  wire [   RW-1:0] chain_out_p;
  wire [TAG_W-1:0] chain_out_tag;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(TAG_W)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_a     ((pass == {(COUNT_W - SLOT_W) {1'b0}}) ? start_value : loop_line_reg[RW*(LOOP_DEPTH-1)+:RW]),
      .in_b(chain_b),
      .in_q(q_reg),
      .in_qinv(qinv_reg),
      .in_tag({out_write, out_last, out_kind, out_index}),
      .out_valid(chain_out_valid),
      .out_p(chain_out_p),
      .out_tag(chain_out_tag)
  );

  always @(posedge clk) begin
    loop_line_reg <= {loop_line_reg[RW*(LOOP_DEPTH-1)-1:0], chain_out_p};
  end

  // build sequence of one limb
  wire building = (state_reg == S_RUN) || (state_reg == S_FLUSH);
  wire chain_write = chain_out_valid && chain_out_tag[TAG_W-1] && building && !stop;
  wire chain_last = chain_write && chain_out_tag[TAG_W-2];

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_WAIT: begin
        if (free_reg[buf_sel]) begin
          state_next = S_FETCH;
        end
      end
      S_FETCH: begin
        state_next = S_LATCH;
      end
      S_LATCH: begin
        state_next = S_PREP;
      end
      S_PREP: begin
        if (prep_reg == 2'd2) begin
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
          state_next = last_limb ? S_IDLE : S_WAIT;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
    if (start) begin
      state_next = S_WAIT;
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
      prep_reg      <= 2'd0;
      run_reg       <= RUN_LO;
      count_reg     <= {COUNT_W{1'b0}};
      one_ok_reg    <= 1'b0;
      ninv_ok_reg   <= 1'b0;
      power_top_reg <= {POW_W{1'b0}};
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

      if (state_reg != S_PREP) begin
        prep_reg <= 2'd0;
      end else begin
        prep_reg <= prep_reg + 2'd1;
      end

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
        one_ok_reg    <= 1'b0;
        ninv_ok_reg   <= 1'b0;
        power_top_reg <= {POW_W{1'b0}};
      end else if (side_out_valid && (state_reg != S_IDLE)) begin
        case (side_out_tag[POW_W+1:POW_W])
          SIDE_ONE:  one_ok_reg <= 1'b1;
          SIDE_NINV: ninv_ok_reg <= 1'b1;
          default:   power_top_reg <= side_out_tag[POW_W-1:0];
        endcase
      end

      // tbl_ready follows the last write by a cycle
      pending_reg <= chain_last;
      ready_reg   <= pending_reg && !stop;
      if (chain_last) begin
        ready_buf_reg <= buf_sel;
      end
    end
  end

  // constants of the limb, and the values of the side multiplier
  always @(posedge clk) begin
    if (state_reg == S_LATCH) begin
      q_reg        <= const_q;
      qinv_reg     <= const_qinv;
      r2_reg       <= const_r2;
      ninv_reg     <= const_ninv;
      psi_reg      <= const_psi;
      power_reg[0] <= const_psi;
    end
    if (side_out_valid) begin
      case (side_out_tag[POW_W+1:POW_W])
        SIDE_ONE:  one_reg <= side_out_p;
        SIDE_NINV: ninv_mont_reg <= side_out_p;
        default:   power_reg[side_out_tag[POW_W-1:0]] <= side_out_p;
      endcase
    end
  end

  // table writes, registered
  reg              we_reg;
  reg  [      1:0] kind_reg;
  reg  [IDX_W-1:0] index_reg;
  reg  [   RW-1:0] data_reg;

  wire             const_write = (state_reg == S_PREP) && (prep_reg != 2'd2);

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
      index_reg <= (prep_reg == 2'd0) ? `FRS_NTT_CONST_Q : `FRS_NTT_CONST_QINV;
      data_reg  <= (prep_reg == 2'd0) ? q_reg : qinv_reg;
    end else begin
      kind_reg  <= chain_out_tag[IDX_W+1:IDX_W];
      index_reg <= chain_out_tag[IDX_W-1:0];
      data_reg  <= chain_out_p;
    end
  end

  assign const_rd_en   = (state_reg == S_FETCH);
  assign const_rd_limb = limb_reg;

  assign tbl_we        = we_reg;
  assign tbl_buf       = write_buf_reg;
  assign tbl_kind      = kind_reg;
  assign tbl_index     = index_reg;
  assign tbl_data      = data_reg;
  assign tbl_ready     = ready_reg;
  assign tbl_ready_buf = ready_buf_reg;

  assign idle          = (state_reg == S_IDLE) && !we_reg && !pending_reg && !ready_reg;

endmodule
