`include "frs_ntt_defs.vh"

module frs_ntt_seq #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input                          clk,
    input                          rst_n,
    input                          jq_empty,
    input  [  `FRS_NTT_DESC_W-1:0] jq_head,
    output                         jq_pop,
    output                         cq_push,
    output [   `FRS_NTT_CPL_W-1:0] cq_push_entry,
    input                          cq_full,
    input                          abort_valid,
    input  [   `FRS_NTT_TAG_W-1:0] abort_tag,
    output                         run_busy,
    output                         setup_start,
    output                         setup_inverse,
    output [  `FRS_NTT_LOGN_W-1:0] setup_log_n,
    output [     `FRS_NTT_L_W-1:0] setup_l,
    output [  `FRS_NTT_AXI_AW-1:0] setup_prm_addr,
    input                          setup_done,
    input                          setup_fail,
    input  [  `FRS_NTT_LIMB_W-1:0] setup_limb,
    input  [ `FRS_NTT_CHECK_W-1:0] setup_check,
    input                          setup_idle,
    output                         stop,
    output                         bat_valid,
    input                          bat_ready,
    output                         bat_inverse,
    output                         bat_pass,
    output [  `FRS_NTT_LOGN_W-1:0] bat_log_n,
    output [  `FRS_NTT_LIMB_W-1:0] bat_limb,
    output [                  7:0] bat_index,
    output                         bat_last,
    output [  `FRS_NTT_AXI_AW-1:0] bat_rd_base,
    output [  `FRS_NTT_AXI_AW-1:0] bat_wr_base,
    input                          core_idle,
    input                          rd_err_valid,
    input  [`FRS_NTT_STATUS_W-1:0] rd_err_status,
    input  [                  1:0] rd_err_resp,
    input  [  `FRS_NTT_LIMB_W-1:0] rd_err_limb,
    input  [ `FRS_NTT_PHASE_W-1:0] rd_err_phase,
    input                          wr_err_valid,
    input  [                  1:0] wr_err_resp,
    input  [  `FRS_NTT_LIMB_W-1:0] wr_err_limb,
    input  [ `FRS_NTT_PHASE_W-1:0] wr_err_phase,
    input                          rd_idle,
    input                          wr_idle
);

  localparam ADDR_W = `FRS_NTT_AXI_AW;
  localparam TAG_W = `FRS_NTT_TAG_W;
  localparam LOGN_W = `FRS_NTT_LOGN_W;
  localparam L_W = `FRS_NTT_L_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam STATUS_W = `FRS_NTT_STATUS_W;
  localparam PHASE_W = `FRS_NTT_PHASE_W;
  localparam CHECK_W = `FRS_NTT_CHECK_W;
  localparam CYC_W = `FRS_NTT_CYC_W;
  localparam INDEX_W = 8;
  localparam LOG_LANES = $clog2(NUM_LANES);
  localparam HALF_W = ADDR_W / 2;
  localparam PAGE_LSB = 12;

  localparam [LOGN_W-1:0] LOG_N_MIN = `FRS_NTT_LOGN_MIN;
  localparam [LOGN_W-1:0] LOG_N_TOP = LOG_N_MAX[LOGN_W-1:0];
  localparam [L_W-1:0] L_TOP = `FRS_NTT_L_MAX;
  localparam [CYC_W-1:0] CYC_SAT = {CYC_W{1'b1}};

  // the pop cycle is counted, so the count is 2 one cycle later
  localparam [CYC_W-1:0] CYC_FIRST = 2;

  // job states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_VAL_SIZE = 4'd1;
  localparam [3:0] ST_VAL_END_LO = 4'd2;
  localparam [3:0] ST_VAL_END_HI = 4'd3;
  localparam [3:0] ST_VAL_CMP = 4'd4;
  localparam [3:0] ST_VAL_DECIDE = 4'd5;
  localparam [3:0] ST_SETUP = 4'd6;
  localparam [3:0] ST_CHECK = 4'd7;
  localparam [3:0] ST_BATCH = 4'd8;
  localparam [3:0] ST_BARRIER = 4'd9;
  localparam [3:0] ST_FINISH = 4'd10;
  localparam [3:0] ST_STOP = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;

  // areas in validation order
  localparam AREAS = 4;
  localparam A_SRC = 0;
  localparam A_DST = 1;
  localparam A_SCR = 2;
  localparam A_PRM = 3;

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // running job
  reg job_inverse_reg;
  reg [LOGN_W-1:0] job_log_n_reg;
  reg [L_W-1:0] job_l_reg;
  reg [TAG_W-1:0] job_tag_reg;
  reg [ADDR_W-1:0] job_base_reg[0:AREAS-1];
  reg [CYC_W-1:0] cycles_reg;

  // limb and pass loops
  reg [INDEX_W-1:0] last_p1_reg;
  reg [INDEX_W-1:0] last_p2_reg;
  reg [INDEX_W-1:0] index_reg;
  reg pass_reg;
  reg [LIMB_W-1:0] limb_reg;
  reg [ADDR_W-1:0] src_limb_reg;
  reg [ADDR_W-1:0] dst_limb_reg;
  reg [ADDR_W-1:PAGE_LSB] limb_stride_reg;
  reg idle_seen_reg;

  // outcome
  reg err_reg;
  reg [STATUS_W-1:0] out_status_reg;
  reg [LIMB_W-1:0] out_limb_reg;
  reg [PHASE_W-1:0] out_phase_reg;
  reg [CHECK_W-1:0] out_check_reg;
  reg out_chan_reg;
  reg [1:0] out_resp_reg;

  wire [TAG_W-1:0] head_tag = jq_head[`FRS_NTT_D_TAG_LSB+:TAG_W];

  wire job_live = (state_reg != ST_IDLE) && (state_reg != ST_DONE);
  wire start = (state_reg == ST_IDLE) && !jq_empty;

  assign jq_pop   = start;
  assign run_busy = (state_reg != ST_IDLE) || start;

  // first error or abort of the job, in reporting order
  wire abort_hit = abort_valid && (start ? (abort_tag == head_tag) : (abort_tag == job_tag_reg));
  wire err_open = job_live && !err_reg;
  wire rd_err_hit = err_open && rd_err_valid;
  wire wr_err_hit = err_open && wr_err_valid;
  wire abort_now = (start || err_open) && abort_hit;
  wire param_fail = err_open && (state_reg == ST_CHECK) && setup_done && setup_fail;
  wire err_now = rd_err_hit || wr_err_hit || abort_now || param_fail;
  wire err_any = err_reg || err_now;

  // batch shape
  wire [INDEX_W-1:0] last_index = pass_reg ? last_p2_reg : last_p1_reg;
  wire pass_end = (index_reg == last_index);
  wire job_end = pass_end && pass_reg && ({1'b0, limb_reg} == job_l_reg - 1'b1);
  wire bat_fire = bat_valid && bat_ready;

  // barrier and drain conditions, held for two cycles
  wire barrier_idle = core_idle && wr_idle;
  wire drain_idle = core_idle && setup_idle && rd_idle && wr_idle;
  wire idle_now = (state_reg == ST_BARRIER) ? barrier_idle : drain_idle;
  wire idle_held = idle_now && idle_seen_reg;

  // job sizes in bytes
  wire [LOGN_W-1:0] stride_shift = job_log_n_reg + 5'd3;
  wire [ADDR_W-1:0] size_data = {{(ADDR_W - L_W) {1'b0}}, job_l_reg} << stride_shift;
  wire [ADDR_W-1:0] size_scr = {{(ADDR_W - 1) {1'b0}}, 1'b1} << stride_shift;
  wire [ADDR_W-1:0] size_prm = {{(ADDR_W - L_W - 4) {1'b0}}, job_l_reg, 4'd0};

  // batches of a pass, N1 or N2 over NUM_LANES
  wire [LOGN_W-1:0] log_n1 = (job_log_n_reg + 1'b1) >> 1;
  wire [LOGN_W-1:0] log_n2 = job_log_n_reg >> 1;
  wire [LOGN_W-1:0] log_batches_n1 = log_n1 - LOG_LANES[LOGN_W-1:0];
  wire [LOGN_W-1:0] log_batches_n2 = log_n2 - LOG_LANES[LOGN_W-1:0];
  wire [INDEX_W-1:0] last_n1 = ({{(INDEX_W - 1) {1'b0}}, 1'b1} << log_batches_n1) - 1'b1;
  wire [INDEX_W-1:0] last_n2 = ({{(INDEX_W - 1) {1'b0}}, 1'b1} << log_batches_n2) - 1'b1;

  wire format_bad = (job_log_n_reg < LOG_N_MIN) || (job_log_n_reg > LOG_N_TOP)
      || (job_l_reg == {L_W{1'b0}}) || (job_l_reg > L_TOP)
      || (job_base_reg[A_SRC][11:0] != 12'd0) || (job_base_reg[A_DST][11:0] != 12'd0)
      || (job_base_reg[A_SCR][11:0] != 12'd0) || (job_base_reg[A_PRM][4:0] != 5'd0);

  // validation, with the 41-bit ends and compares split in halves
  reg format_bad_reg;
  reg in_place_reg;
  wire [AREAS-1:0] past_top;
  wire [AREAS*AREAS-1:0] below_end;

  genvar gx;
  genvar gy;

  generate
    for (gx = 0; gx < AREAS; gx = gx + 1) begin : g_area
      wire [ADDR_W-1:0] base = job_base_reg[gx];
      reg [ADDR_W-1:0] size_reg;
      reg [HALF_W:0] end_lo_reg;
      reg [ADDR_W:0] end_reg;
      reg past_top_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          size_reg     <= {ADDR_W{1'b0}};
          end_lo_reg   <= {(HALF_W + 1) {1'b0}};
          end_reg      <= {(ADDR_W + 1) {1'b0}};
          past_top_reg <= 1'b0;
        end else begin
          if (state_reg == ST_VAL_SIZE) begin
            if (gx == A_SCR) begin
              size_reg <= size_scr;
            end else if (gx == A_PRM) begin
              size_reg <= size_prm;
            end else begin
              size_reg <= size_data;
            end
          end
          if (state_reg == ST_VAL_END_LO) begin
            end_lo_reg <= {1'b0, base[HALF_W-1:0]} + {1'b0, size_reg[HALF_W-1:0]};
          end
          if (state_reg == ST_VAL_END_HI) begin
            end_reg <= {
              {1'b0, base[ADDR_W-1:HALF_W]} + {1'b0, size_reg[ADDR_W-1:HALF_W]}
                  + {{HALF_W{1'b0}}, end_lo_reg[HALF_W]},
              end_lo_reg[HALF_W-1:0]
            };
          end
          if (state_reg == ST_VAL_CMP) begin
            past_top_reg <= end_reg[ADDR_W] && (end_reg[ADDR_W-1:0] != {ADDR_W{1'b0}});
          end
        end
      end

      assign past_top[gx] = past_top_reg;

      // begin of area gx below the end of area gy
      for (gy = 0; gy < AREAS; gy = gy + 1) begin : g_pair
        reg hi_lt_reg;
        reg hi_eq_reg;
        reg lo_lt_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            hi_lt_reg <= 1'b0;
            hi_eq_reg <= 1'b0;
            lo_lt_reg <= 1'b0;
          end else if (state_reg == ST_VAL_CMP) begin
            hi_lt_reg <= {1'b0, base[ADDR_W-1:HALF_W]} < g_area[gy].end_reg[ADDR_W:HALF_W];
            hi_eq_reg <= {1'b0, base[ADDR_W-1:HALF_W]} == g_area[gy].end_reg[ADDR_W:HALF_W];
            lo_lt_reg <= base[HALF_W-1:0] < g_area[gy].end_reg[HALF_W-1:0];
          end
        end

        assign below_end[gx*AREAS+gy] = hi_lt_reg || (hi_eq_reg && lo_lt_reg);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      format_bad_reg <= 1'b0;
      in_place_reg   <= 1'b0;
      last_p1_reg    <= {INDEX_W{1'b0}};
      last_p2_reg    <= {INDEX_W{1'b0}};
    end else if (state_reg == ST_VAL_SIZE) begin
      format_bad_reg <= format_bad;
      in_place_reg   <= (job_base_reg[A_DST] == job_base_reg[A_SRC]);
      last_p1_reg    <= job_inverse_reg ? last_n1 : last_n2;
      last_p2_reg    <= job_inverse_reg ? last_n2 : last_n1;
    end
  end

  // areas x and y overlap if each begins below the end of the other
  reg overlap;

  integer x;
  integer y;

  always @* begin
    overlap = 1'b0;
    for (x = 0; x < AREAS; x = x + 1) begin
      for (y = x + 1; y < AREAS; y = y + 1) begin
        if (below_end[x*AREAS+y] && below_end[y*AREAS+x]
            && !(x == A_SRC && y == A_DST && in_place_reg)) begin
          overlap = 1'b1;
        end
      end
    end
  end

  wire bad_job = format_bad_reg || (past_top != {AREAS{1'b0}}) || overlap;

  // job sequence
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_VAL_SIZE;
        end
      end
      ST_VAL_SIZE:   state_next = ST_VAL_END_LO;
      ST_VAL_END_LO: state_next = ST_VAL_END_HI;
      ST_VAL_END_HI: state_next = ST_VAL_CMP;
      ST_VAL_CMP:    state_next = ST_VAL_DECIDE;
      ST_VAL_DECIDE: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else if (bad_job) begin
          state_next = ST_DONE;
        end else begin
          state_next = ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else begin
          state_next = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else if (setup_done) begin
          state_next = ST_BATCH;
        end
      end
      ST_BATCH: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else if (bat_fire && pass_end) begin
          if (!pass_reg) begin
            state_next = ST_BARRIER;
          end else if (job_end) begin
            state_next = ST_FINISH;
          end
        end
      end
      ST_BARRIER: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else if (idle_held) begin
          state_next = ST_BATCH;
        end
      end
      ST_FINISH: begin
        if (err_any) begin
          state_next = ST_STOP;
        end else if (idle_held) begin
          state_next = ST_DONE;
        end
      end
      ST_STOP: begin
        if (idle_held && !cq_full) begin
          state_next = ST_IDLE;
        end
      end
      ST_DONE: begin
        if (!cq_full) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      idle_seen_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (state_next != state_reg) begin
        idle_seen_reg <= 1'b0;
      end else begin
        idle_seen_reg <= idle_now;
      end
    end
  end

  // descriptor and cycle count
  integer a;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_inverse_reg <= 1'b0;
      job_log_n_reg   <= {LOGN_W{1'b0}};
      job_l_reg       <= {L_W{1'b0}};
      job_tag_reg     <= {TAG_W{1'b0}};
      cycles_reg      <= {CYC_W{1'b0}};
      for (a = 0; a < AREAS; a = a + 1) begin
        job_base_reg[a] <= {ADDR_W{1'b0}};
      end
    end else begin
      if (start) begin
        job_inverse_reg     <= jq_head[`FRS_NTT_D_INV_BIT];
        job_log_n_reg       <= jq_head[`FRS_NTT_D_LOGN_LSB+:LOGN_W];
        job_l_reg           <= jq_head[`FRS_NTT_D_L_LSB+:L_W];
        job_tag_reg         <= head_tag;
        job_base_reg[A_SRC] <= jq_head[`FRS_NTT_D_SRC_LSB+:ADDR_W];
        job_base_reg[A_DST] <= jq_head[`FRS_NTT_D_DST_LSB+:ADDR_W];
        job_base_reg[A_SCR] <= jq_head[`FRS_NTT_D_SCR_LSB+:ADDR_W];
        job_base_reg[A_PRM] <= jq_head[`FRS_NTT_D_PRM_LSB+:ADDR_W];
        cycles_reg          <= CYC_FIRST;
      end else if (run_busy && (cycles_reg != CYC_SAT)) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
    end
  end

  // limb and pass loops
  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg       <= {INDEX_W{1'b0}};
      pass_reg        <= 1'b0;
      limb_reg        <= {LIMB_W{1'b0}};
      src_limb_reg    <= {ADDR_W{1'b0}};
      dst_limb_reg    <= {ADDR_W{1'b0}};
      limb_stride_reg <= {(ADDR_W - PAGE_LSB) {1'b0}};
    end else begin
      if (state_reg == ST_VAL_SIZE) begin
        index_reg       <= {INDEX_W{1'b0}};
        pass_reg        <= 1'b0;
        limb_reg        <= {LIMB_W{1'b0}};
        src_limb_reg    <= job_base_reg[A_SRC];
        dst_limb_reg    <= job_base_reg[A_DST];
        limb_stride_reg <= size_scr[ADDR_W-1:PAGE_LSB];
      end else if (bat_fire) begin
        if (!pass_end) begin
          index_reg <= index_reg + 1'b1;
        end else begin
          index_reg <= {INDEX_W{1'b0}};
          pass_reg  <= !pass_reg;
          if (pass_reg) begin
            limb_reg <= limb_reg + 1'b1;

            // a valid job has page-aligned bases and a stride of whole pages
            src_limb_reg[ADDR_W-1:PAGE_LSB] <= src_limb_reg[ADDR_W-1:PAGE_LSB] + limb_stride_reg;
            dst_limb_reg[ADDR_W-1:PAGE_LSB] <= dst_limb_reg[ADDR_W-1:PAGE_LSB] + limb_stride_reg;
          end
        end
      end
    end
  end

  // outcome of the job
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg        <= 1'b0;
      out_status_reg <= `FRS_NTT_ST_OK;
      out_limb_reg   <= {LIMB_W{1'b0}};
      out_phase_reg  <= {PHASE_W{1'b0}};
      out_check_reg  <= `FRS_NTT_CHK_NONE;
      out_chan_reg   <= 1'b0;
      out_resp_reg   <= 2'd0;
    end else begin
      if (start) begin
        err_reg        <= 1'b0;
        out_status_reg <= `FRS_NTT_ST_OK;
        out_limb_reg   <= {LIMB_W{1'b0}};
        out_phase_reg  <= {PHASE_W{1'b0}};
        out_check_reg  <= `FRS_NTT_CHK_NONE;
        out_chan_reg   <= 1'b0;
        out_resp_reg   <= 2'd0;
      end
      if (err_now) begin
        err_reg <= 1'b1;
        if (rd_err_hit) begin
          out_status_reg <= rd_err_status;
          out_limb_reg   <= rd_err_limb;
          out_phase_reg  <= rd_err_phase;
          out_chan_reg   <= 1'b0;
          if (rd_err_status == `FRS_NTT_ST_BUS_ERROR) begin
            out_resp_reg <= rd_err_resp;
          end
        end else if (wr_err_hit) begin
          out_status_reg <= `FRS_NTT_ST_BUS_ERROR;
          out_limb_reg   <= wr_err_limb;
          out_phase_reg  <= wr_err_phase;
          out_chan_reg   <= 1'b1;
          out_resp_reg   <= wr_err_resp;
        end else if (abort_now) begin
          out_status_reg <= `FRS_NTT_ST_ABORTED;
        end else begin
          out_status_reg <= `FRS_NTT_ST_PARAM;
          out_limb_reg   <= setup_limb;
          out_check_reg  <= setup_check;
        end
      end else if ((state_reg == ST_VAL_DECIDE) && !err_reg && bad_job) begin
        out_status_reg <= `FRS_NTT_ST_BAD_JOB;
      end
    end
  end

  // completion entry
  assign cq_push = ((state_reg == ST_DONE) || ((state_reg == ST_STOP) && idle_held)) && !cq_full;

  assign cq_push_entry[`FRS_NTT_C_TAG_LSB+:TAG_W] = job_tag_reg;
  assign cq_push_entry[`FRS_NTT_C_STATUS_LSB+:STATUS_W] = out_status_reg;
  assign cq_push_entry[`FRS_NTT_C_LIMB_LSB+:LIMB_W] = out_limb_reg;
  assign cq_push_entry[`FRS_NTT_C_PHASE_LSB+:PHASE_W] = out_phase_reg;
  assign cq_push_entry[`FRS_NTT_C_CHECK_LSB+:CHECK_W] = out_check_reg;
  assign cq_push_entry[`FRS_NTT_C_CHAN_BIT] = out_chan_reg;
  assign cq_push_entry[`FRS_NTT_C_RESP_LSB+:2] = out_resp_reg;
  assign cq_push_entry[`FRS_NTT_C_CYC_LSB+:CYC_W] = cycles_reg;

  // setup and core commands
  assign setup_start = (state_reg == ST_SETUP);
  assign setup_inverse = job_inverse_reg;
  assign setup_log_n = job_log_n_reg;
  assign setup_l = job_l_reg;
  assign setup_prm_addr = job_base_reg[A_PRM];

  assign stop = (state_reg == ST_STOP);

  assign bat_valid = (state_reg == ST_BATCH);
  assign bat_inverse = job_inverse_reg;
  assign bat_pass = pass_reg;
  assign bat_log_n = job_log_n_reg;
  assign bat_limb = limb_reg;
  assign bat_index = index_reg;
  assign bat_last = pass_end;
  assign bat_rd_base = pass_reg ? job_base_reg[A_SCR] : src_limb_reg;
  assign bat_wr_base = pass_reg ? dst_limb_reg : job_base_reg[A_SCR];

endmodule
