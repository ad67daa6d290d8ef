`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_setup_check #(
    parameter LOG_N_MAX = 17
) (
    input                         clk,
    input                         rst_n,
    input                         start,
    input  [ `FRS_NTT_LOGN_W-1:0] log_n,
    input  [    `FRS_NTT_L_W-1:0] num_limbs,
    input  [ `FRS_NTT_AXI_AW-1:0] prm_addr,
    input                         stop,
    output                        prm_cmd_valid,
    input                         prm_cmd_ready,
    output [ `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    output [                 5:0] prm_cmd_beats,
    input                         prm_valid,
    input  [ `FRS_NTT_AXI_DW-1:0] prm_data,
    input  [ `FRS_NTT_LIMB_W-1:0] q_limb,
    output [  `FRS_NTT_RES_W-1:0] q_value,
    output                        done,
    output                        fail,
    output [ `FRS_NTT_LIMB_W-1:0] fail_limb,
    output [`FRS_NTT_CHECK_W-1:0] fail_check,
    output                        const_wr_en,
    output [ `FRS_NTT_LIMB_W-1:0] const_wr_limb,
    output [  `FRS_NTT_RES_W-1:0] const_q,
    output [  `FRS_NTT_RES_W-1:0] const_qinv,
    output [  `FRS_NTT_RES_W-1:0] const_r2,
    output [  `FRS_NTT_RES_W-1:0] const_psi,
    output [  `FRS_NTT_RES_W-1:0] const_ninv,
    output                        idle
);

  localparam RW = `FRS_NTT_RES_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam CHK_W = `FRS_NTT_CHECK_W;
  // 2N - 1 as a mask, enough for every log n up to LOG_N_MAX
  localparam MASK_W = LOG_N_MAX + 1;
  localparam LIMBS = `FRS_NTT_L_MAX;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam BEAT_AW = 5;
  localparam BEATS_MAX = LIMBS / 2;
  localparam ENTRY_W = 2 * RW + 2;
  localparam MUL_LAT = `FRS_MUL36_LAT;
  localparam MONT_LAT = `FRS_MONT_LAT;

  // revolutions of a wave: newton steps, conversion of psi, squarings, store
  localparam [3:0] LOAD_LAST = 4'd8;
  localparam [4:0] REV_NEWTON_LAST = 5'd7;
  localparam [4:0] REV_CONVERT = 5'd8;
  localparam [6:0] R_ONE_STEP = 7'd36;
  localparam [6:0] R_SQ_STEPS = 7'd72;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CMD = 3'd1;
  localparam [2:0] S_BEATS = 3'd2;
  localparam [2:0] S_LOAD = 3'd3;
  localparam [2:0] S_RUN = 3'd4;
  localparam [2:0] S_DRAIN = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [5:0] beats_reg;
  reg [5:0] beats_got_reg;
  reg [1:0] wave_reg;
  reg [3:0] load_reg;
  reg [4:0] rev_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [6:0] r_step_reg;
  reg [MASK_W-1:0] mod_mask_reg;
  reg done_reg;
  reg fail_reg;
  reg [LIMB_W-1:0] fail_limb_reg;
  reg [CHK_W-1:0] fail_check_reg;

  // parameter command
  wire [5:0] beats_job = num_limbs[6:1] + {5'd0, num_limbs[0]};
  wire beats_all = (beats_got_reg == beats_reg);
  wire beat_take = prm_valid && !beats_all && ((state_reg == S_CMD) || (state_reg == S_BEATS));

  // q of every limb for the read engine
  reg [RW-1:0] q_table_reg[0:LIMBS-1];
  reg [RW-1:0] q_value_reg;

  always @(posedge clk) begin
    if (beat_take) begin
      q_table_reg[{beats_got_reg[4:0], 1'b0}] <= prm_data[RW-1:0];
      q_table_reg[{beats_got_reg[4:0], 1'b1}] <= prm_data[128+RW-1:128];
    end
    q_value_reg <= q_table_reg[q_limb];
  end

  // beats wait here until the last one has arrived
  wire [ENTRY_W-1:0] entry_lo = {
    |prm_data[127:64+RW], prm_data[64+RW-1:64], |prm_data[63:RW], prm_data[RW-1:0]
  };
  wire [ENTRY_W-1:0] entry_hi = {
    |prm_data[255:192+RW], prm_data[192+RW-1:192], |prm_data[191:128+RW], prm_data[128+RW-1:128]
  };
  wire beat_rd_en = (state_reg == S_LOAD) && (load_reg < LOAD_LAST);
  wire [BEAT_AW-1:0] beat_rd_addr = {wave_reg, load_reg[2:0]};
  wire [2*ENTRY_W-1:0] beat_rd_data;

  frs_ram_1r1w #(
      .WIDTH (2 * ENTRY_W),
      .DEPTH (BEATS_MAX),
      .ADDR_W(BEAT_AW)
  ) u_beats (
      .clk    (clk),
      .wr_en  (rst_n & beat_take),
      .wr_addr(beats_got_reg[BEAT_AW-1:0]),
      .wr_data({entry_hi, entry_lo}),
      .rd_en  (rst_n & beat_rd_en),
      .rd_addr(beat_rd_addr),
      .rd_data(beat_rd_data)
  );

  // first failing range, parity or modulus check of a limb
  function [CHK_W-1:0] first_check;
    input [ENTRY_W-1:0] entry;
    input [MASK_W-1:0] mask;
    reg [RW-1:0] q;
    reg [RW-1:0] psi;
    begin
      q   = entry[RW-1:0];
      psi = entry[2*RW:RW+1];
      if (entry[RW] || (q < 36'd3)) begin
        first_check = `FRS_NTT_CHK_Q_RANGE;
      end else if (!q[0]) begin
        first_check = `FRS_NTT_CHK_Q_EVEN;
      end else if ((q[MASK_W-1:0] & mask) != {{(MASK_W - 1) {1'b0}}, 1'b1}) begin
        first_check = `FRS_NTT_CHK_Q_MOD;
      end else if (entry[2*RW+1] || (psi <= 36'd1) || (psi >= q)) begin
        first_check = `FRS_NTT_CHK_PSI_RANGE;
      end else begin
        first_check = `FRS_NTT_CHK_NONE;
      end
    end
  endfunction

  // wave sequence
  wire [4:0] rev_store = REV_CONVERT + 5'd1 + log_n;
  wire       rev_end = (slot_reg == {SLOT_W{1'b1}});
  wire [2:0] wave_after = {1'b0, wave_reg} + 3'd1;
  wire       wave_last = ({wave_after, 3'b000} >= beats_reg);

  reg        st1_valid_reg;
  reg        st2_valid_reg;
  reg        st3_valid_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_CMD: begin
        if (prm_cmd_ready) begin
          state_next = S_BEATS;
        end
      end
      S_BEATS: begin
        if (beats_all) begin
          state_next = S_LOAD;
        end
      end
      S_LOAD: begin
        if (load_reg == LOAD_LAST) begin
          state_next = S_RUN;
        end
      end
      S_RUN: begin
        if (rev_end && (rev_reg == rev_store)) begin
          state_next = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (!st1_valid_reg && !st2_valid_reg && !st3_valid_reg) begin
          state_next = wave_last ? S_IDLE : S_LOAD;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
    if (start) begin
      state_next = S_CMD;
    end
    if (stop) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      beats_reg     <= 6'd0;
      beats_got_reg <= 6'd0;
      wave_reg      <= 2'd0;
      load_reg      <= 4'd0;
      rev_reg       <= 5'd0;
      slot_reg      <= {SLOT_W{1'b0}};
      r_step_reg    <= 7'd0;
      done_reg      <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (start) begin
        beats_reg     <= beats_job;
        beats_got_reg <= 6'd0;
      end else if (beat_take) begin
        beats_got_reg <= beats_got_reg + 6'd1;
      end

      if (start) begin
        wave_reg <= 2'd0;
      end else if ((state_reg == S_DRAIN) && (state_next == S_LOAD)) begin
        wave_reg <= wave_reg + 2'd1;
      end

      if (state_reg != S_LOAD) begin
        load_reg <= 4'd0;
      end else begin
        load_reg <= load_reg + 4'd1;
      end

      if (state_reg != S_RUN) begin
        rev_reg  <= 5'd0;
        slot_reg <= {SLOT_W{1'b0}};
      end else begin
        slot_reg <= slot_reg + 1'b1;
        if (rev_end) begin
          rev_reg <= rev_reg + 5'd1;
        end
      end

      if (state_reg != S_RUN) begin
        r_step_reg <= 7'd0;
      end else if (r_step_reg != R_SQ_STEPS) begin
        r_step_reg <= r_step_reg + 7'd1;
      end

      done_reg <= (state_reg == S_DRAIN) && (state_next == S_IDLE) && !stop && !start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      mod_mask_reg <= ({{(MASK_W - 1) {1'b0}}, 1'b1} << (log_n + 5'd1)) - 1'b1;
    end
  end

  // slot state of a wave
  // x holds 2 + q z until the newton steps end, and psi is replaced by psi R mod q
  reg [RW-1:0] q_slot_reg[0:SLOTS-1];
  reg [RW-1:0] psi_slot_reg[0:SLOTS-1];
  reg [RW-1:0] x_slot_reg[0:SLOTS-1];
  reg [RW-1:0] r_slot_reg[0:SLOTS-1];
  reg [RW-1:0] rmod_slot_reg[0:SLOTS-1];
  reg [RW-1:0] z_slot_reg[0:SLOTS-1];
  reg [CHK_W-1:0] chk_slot_reg[0:SLOTS-1];
  reg [SLOTS-1:0] active_reg;

  // newton iteration z <- z (2 + q z) on the low products, from z = -q
  // q z = -1 mod 8 for every odd q, so four steps reach 48 correct bits
  reg nt_valid_reg;
  reg nt_odd_reg;
  reg [SLOT_W-1:0] nt_slot_reg;
  reg [RW-1:0] nt_a_reg;
  reg [RW-1:0] nt_b_reg;
  reg [MUL_LAT-1:0] nt_line_odd_reg;
  reg [SLOT_W*MUL_LAT-1:0] nt_line_slot_reg;
  reg [MUL_LAT-1:0] nt_live_reg;

  wire nt_issue = (state_reg == S_RUN) && (rev_reg <= REV_NEWTON_LAST);
  wire nt_out_valid;
  // the high half of the product is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] nt_out_p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire nt_odd = nt_line_odd_reg[MUL_LAT-1];
  wire [SLOT_W-1:0] nt_slot = nt_line_slot_reg[SLOT_W*(MUL_LAT-1)+:SLOT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      nt_valid_reg <= 1'b0;
    end else begin
      nt_valid_reg <= nt_issue && !stop;
    end
  end

  always @(posedge clk) begin
    nt_odd_reg       <= rev_reg[0];
    nt_slot_reg      <= slot_reg;
    nt_a_reg         <= rev_reg[0] ? z_slot_reg[slot_reg] : q_slot_reg[slot_reg];
    nt_b_reg         <= rev_reg[0] ? x_slot_reg[slot_reg] : z_slot_reg[slot_reg];
    nt_line_odd_reg  <= {nt_line_odd_reg[MUL_LAT-2:0], nt_odd_reg};
    nt_line_slot_reg <= {nt_line_slot_reg[SLOT_W*(MUL_LAT-1)-1:0], nt_slot_reg};
  end

  frs_mul36 u_newton (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nt_valid_reg),
      .in_a     (nt_a_reg),
      .in_b     (nt_b_reg),
      .out_valid(nt_out_valid),
      .out_p    (nt_out_p)
  );

  // psi to montgomery form, then log n squarings
  // a limb that failed an earlier check is left out, because the multiplier needs an odd q
  // above 2 and operands below q, and its order check is never reported
  wire mm_slot_ok = active_reg[slot_reg] && (chk_slot_reg[slot_reg] == `FRS_NTT_CHK_NONE);
  wire mm_issue = (state_reg == S_RUN) && (rev_reg >= REV_CONVERT) && (rev_reg < rev_store)
      && mm_slot_ok;
  wire mm_first = (rev_reg == REV_CONVERT);
  wire mm_out_valid;
  wire [RW-1:0] mm_out_p;
  wire [SLOT_W:0] mm_out_tag;
  reg [MONT_LAT-1:0] mm_live_reg;

  frs_mont_mul #(
      .A_W  (RW),
      .TAG_W(SLOT_W + 1)
  ) u_mont (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mm_issue),
      .in_a     (mm_first ? psi_slot_reg[slot_reg] : x_slot_reg[slot_reg]),
      .in_b     (mm_first ? r_slot_reg[slot_reg] : x_slot_reg[slot_reg]),
      .in_q     (q_slot_reg[slot_reg]),
      .in_qinv  (z_slot_reg[slot_reg]),
      .in_tag   ({mm_first, slot_reg}),
      .out_valid(mm_out_valid),
      .out_p    (mm_out_p),
      .out_tag  (mm_out_tag)
  );

  // operations of the running job in each multiplier, by stage
  // Stop clears both lines, so no result of a stopped job reaches a slot of the next job.
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      nt_live_reg <= {MUL_LAT{1'b0}};
      mm_live_reg <= {MONT_LAT{1'b0}};
    end else begin
      nt_live_reg <= {nt_live_reg[MUL_LAT-2:0], nt_valid_reg};
      mm_live_reg <= {mm_live_reg[MONT_LAT-2:0], mm_issue};
    end
  end

  wire nt_result = nt_out_valid && nt_live_reg[MUL_LAT-1];
  wire mm_result = mm_out_valid && mm_live_reg[MONT_LAT-1];

  // slot datapath
  wire [2*ENTRY_W-1:0] load_data = beat_rd_data;
  wire load_take = (state_reg == S_LOAD) && (load_reg != 4'd0);
  wire [SLOT_W-1:0] load_slot = {load_reg[2:0] - 3'd1, 1'b0};
  wire [LIMB_W-1:0] load_limb = {wave_reg, load_slot};
  wire load_lo_on = ({1'b0, load_limb} < num_limbs);
  wire load_hi_on = ({1'b0, load_limb} + 7'd1 < num_limbs);
  wire [ENTRY_W-1:0] load_lo = load_lo_on ? load_data[ENTRY_W-1:0] : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] load_hi = load_hi_on ? load_data[2*ENTRY_W-1:ENTRY_W] : {ENTRY_W{1'b0}};

  // r <- 2 r mod q in every slot at once, 72 steps give R^2 mod q
  wire [RW-1:0] r_next_slot[0:SLOTS-1];

  genvar step_slot;
  generate
    for (step_slot = 0; step_slot < SLOTS; step_slot = step_slot + 1) begin : g_double
      wire [RW:0] twice = {r_slot_reg[step_slot], 1'b0};
      wire [RW:0] diff = twice - {1'b0, q_slot_reg[step_slot]};
      assign r_next_slot[step_slot] = diff[RW] ? twice[RW-1:0] : diff[RW-1:0];
    end
  endgenerate

  integer slot;

  always @(posedge clk) begin
    if (load_take) begin
      q_slot_reg[load_slot]        <= load_lo[RW-1:0];
      psi_slot_reg[load_slot]      <= load_lo[2*RW:RW+1];
      chk_slot_reg[load_slot]      <= first_check(load_lo, mod_mask_reg);
      z_slot_reg[load_slot]        <= 36'd0 - load_lo[RW-1:0];
      r_slot_reg[load_slot]        <= 36'd1;
      q_slot_reg[load_slot+1'b1]   <= load_hi[RW-1:0];
      psi_slot_reg[load_slot+1'b1] <= load_hi[2*RW:RW+1];
      chk_slot_reg[load_slot+1'b1] <= first_check(load_hi, mod_mask_reg);
      z_slot_reg[load_slot+1'b1]   <= 36'd0 - load_hi[RW-1:0];
      r_slot_reg[load_slot+1'b1]   <= 36'd1;
      active_reg[load_slot]        <= load_lo_on;
      active_reg[load_slot+1'b1]   <= load_hi_on;
    end

    if ((state_reg == S_RUN) && (r_step_reg != R_SQ_STEPS)) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        r_slot_reg[slot] <= r_next_slot[slot];
        if (r_step_reg == R_ONE_STEP) begin
          rmod_slot_reg[slot] <= r_slot_reg[slot];
        end
      end
    end

    if (nt_result) begin
      if (nt_odd) begin
        z_slot_reg[nt_slot] <= nt_out_p[RW-1:0];
      end else begin
        x_slot_reg[nt_slot] <= nt_out_p[RW-1:0] + 36'd2;
      end
    end

    if (mm_result) begin
      x_slot_reg[mm_out_tag[SLOT_W-1:0]] <= mm_out_p;
      if (mm_out_tag[SLOT_W]) begin
        psi_slot_reg[mm_out_tag[SLOT_W-1:0]] <= mm_out_p;
      end
    end
  end

  // store pipeline: read a slot, subtract, compare psi^N with q - 1 in montgomery form
  reg               st1_active_reg;
  reg  [LIMB_W-1:0] st1_limb_reg;
  reg  [ CHK_W-1:0] st1_chk_reg;
  reg  [    RW-1:0] st1_q_reg;
  reg  [    RW-1:0] st1_q_shift_reg;
  reg  [    RW-1:0] st1_rmod_reg;
  reg  [    RW-1:0] st1_x_reg;
  reg  [    RW-1:0] st1_z_reg;
  reg  [    RW-1:0] st1_r_reg;
  reg  [    RW-1:0] st1_psim_reg;

  reg               st2_active_reg;
  reg  [LIMB_W-1:0] st2_limb_reg;
  reg  [ CHK_W-1:0] st2_chk_reg;
  reg  [    RW-1:0] st2_q_reg;
  reg  [    RW-1:0] st2_minus_one_reg;
  reg  [    RW-1:0] st2_ninv_reg;
  reg  [    RW-1:0] st2_x_reg;
  reg  [    RW-1:0] st2_z_reg;
  reg  [    RW-1:0] st2_r_reg;
  reg  [    RW-1:0] st2_psim_reg;

  reg               st3_active_reg;
  reg  [LIMB_W-1:0] st3_limb_reg;
  reg  [ CHK_W-1:0] st3_chk_reg;
  reg  [    RW-1:0] st3_q_reg;
  reg  [    RW-1:0] st3_ninv_reg;
  reg  [    RW-1:0] st3_z_reg;
  reg  [    RW-1:0] st3_r_reg;
  reg  [    RW-1:0] st3_psim_reg;

  wire              st_issue = (state_reg == S_RUN) && (rev_reg == rev_store);
  wire              st2_order_bad = (st2_x_reg != st2_minus_one_reg);

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      st1_valid_reg <= 1'b0;
      st2_valid_reg <= 1'b0;
      st3_valid_reg <= 1'b0;
    end else begin
      st1_valid_reg <= st_issue;
      st2_valid_reg <= st1_valid_reg;
      st3_valid_reg <= st2_valid_reg;
    end
  end

  always @(posedge clk) begin
    st1_active_reg <= active_reg[slot_reg];
    st1_limb_reg <= {wave_reg, slot_reg};
    st1_chk_reg <= chk_slot_reg[slot_reg];
    st1_q_reg <= q_slot_reg[slot_reg];
    st1_q_shift_reg <= q_slot_reg[slot_reg] >> log_n;
    st1_rmod_reg <= rmod_slot_reg[slot_reg];
    st1_x_reg <= x_slot_reg[slot_reg];
    st1_z_reg <= z_slot_reg[slot_reg];
    st1_r_reg <= r_slot_reg[slot_reg];
    st1_psim_reg <= psi_slot_reg[slot_reg];

    st2_active_reg <= st1_active_reg;
    st2_limb_reg <= st1_limb_reg;
    st2_chk_reg <= st1_chk_reg;
    st2_q_reg <= st1_q_reg;
    st2_minus_one_reg <= st1_q_reg - st1_rmod_reg;
    st2_ninv_reg <= st1_q_reg - st1_q_shift_reg;
    st2_x_reg <= st1_x_reg;
    st2_z_reg <= st1_z_reg;
    st2_r_reg <= st1_r_reg;
    st2_psim_reg <= st1_psim_reg;

    st3_active_reg <= st2_active_reg;
    st3_limb_reg <= st2_limb_reg;
    st3_chk_reg    <= ((st2_chk_reg == `FRS_NTT_CHK_NONE) && st2_order_bad) ?
        `FRS_NTT_CHK_PSI_ORDER : st2_chk_reg;
    st3_q_reg <= st2_q_reg;
    st3_ninv_reg <= st2_ninv_reg;
    st3_z_reg <= st2_z_reg;
    st3_r_reg <= st2_r_reg;
    st3_psim_reg <= st2_psim_reg;
  end

  // limbs leave the store pipeline in order, so the first failure is the lowest limb
  wire st3_fail = st3_valid_reg && st3_active_reg && (st3_chk_reg != `FRS_NTT_CHK_NONE);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      fail_reg       <= 1'b0;
      fail_limb_reg  <= {LIMB_W{1'b0}};
      fail_check_reg <= `FRS_NTT_CHK_NONE;
    end else if (st3_fail && !fail_reg) begin
      fail_reg       <= 1'b1;
      fail_limb_reg  <= st3_limb_reg;
      fail_check_reg <= st3_chk_reg;
    end
  end

  assign prm_cmd_valid = (state_reg == S_CMD);
  assign prm_cmd_addr = prm_addr;
  assign prm_cmd_beats = beats_reg;
  assign q_value = q_value_reg;

  assign done = done_reg;
  assign fail = fail_reg;
  assign fail_limb = fail_limb_reg;
  assign fail_check = fail_check_reg;

  assign const_wr_en = st3_valid_reg && st3_active_reg;
  assign const_wr_limb = st3_limb_reg;
  assign const_q = st3_q_reg;
  assign const_qinv = st3_z_reg;
  assign const_r2 = st3_r_reg;
  assign const_psi = st3_psim_reg;
  assign const_ninv = st3_ninv_reg;

  assign idle = (state_reg == S_IDLE) && !st1_valid_reg && !st2_valid_reg && !st3_valid_reg
      && !nt_valid_reg && !(|nt_live_reg) && !(|mm_live_reg);

endmodule
