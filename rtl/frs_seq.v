`include "frs_defs.vh"

module frs_seq #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    // verilator lint_off UNUSEDPARAM
    // kept so every engine of the block takes the same parameter set
    parameter NUM_BF    = 8
    // verilator lint_on UNUSEDPARAM
) (
    input                                     clk,
    input                                     rst_n,
    input                                     jq_empty,
    input  [                 `FRS_DESC_W-1:0] jq_head,
    output                                    jq_pop,
    output                                    cq_push,
    output [                  `FRS_CPL_W-1:0] cq_push_entry,
    input                                     cq_full,
    output                                    rel_valid,
    output [                 `FRS_SLOT_W-1:0] rel_slot,
    input                                     abort_valid,
    input  [                  `FRS_TAG_W-1:0] abort_tag,
    output                                    run_busy,
    input  [               4*`FRS_LOGN_W-1:0] slot_logn,
    input  [                4*`FRS_LVL_W-1:0] slot_lvl,
    input  [                             3:0] slot_signed,
    output                                    jr_en,
    output [                 `FRS_SLOT_W-1:0] jr_slot,
    output [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] jr_addr,
    input  [                `FRS_CONST_W-1:0] jr_data,
    output                                    rd_cmd_valid,
    input                                     rd_cmd_ready,
    output [                 `FRS_AXI_AW-1:0] rd_cmd_addr,
    output [                            16:0] rd_cmd_words,
    output [                            35:0] rd_cmd_q,
    output                                    rd_cmd_dest,
    output                                    rd_cmd_half,
    output [                  `FRS_LVL_W-1:0] rd_cmd_row,
    output [                            16:0] rd_load_limit,
    input                                     rd_seg_done,
    input                                     rd_seg_dest,
    // verilator lint_off UNUSEDSIGNAL
    // one load is in flight at a time, so its half and row are already known
    input                                     rd_seg_half,
    input  [                  `FRS_LVL_W-1:0] rd_seg_row,
    // verilator lint_on UNUSEDSIGNAL
    input                                     rd_err_valid,
    input  [                             1:0] rd_err_resp,
    input                                     rd_range_err,
    input                                     rd_idle,
    output                                    wr_cmd_valid,
    input                                     wr_cmd_ready,
    output [                 `FRS_AXI_AW-1:0] wr_cmd_addr,
    output [                            17:0] wr_cmd_beats,
    output                                    wr_cmd_src,
    input                                     wr_err_valid,
    input  [                             1:0] wr_err_resp,
    input                                     wr_idle,
    output                                    dma_stop,
    output                                    eng_flush,
    output [                 `FRS_LOGN_W-1:0] log_n,
    output                                    sb_start,
    output                                    sb_sel,
    output [                            35:0] sb_q,
    output [                            35:0] sb_qinv,
    output [                            35:0] sb_one,
    output [                            35:0] sb_psi_inv,
    output [                            35:0] sb_psi_inv_hi,
    input                                     sb_busy,
    output                                    xf_start,
    output                                    xf_half,
    output                                    xf_sel,
    output [                            35:0] xf_q,
    output [                            35:0] xf_qinv,
    output [                            35:0] xf_ninv,
    output [                            35:0] xf_last_tw,
    input                                     xf_busy,
    output                                    ul_start,
    output                                    ul_half,
    input                                     ul_busy,
    input  [                     LOG_N_MAX:0] ul_count,
    input  [                             3:0] bf_issued,
    output                                    rc_start,
    output [                  `FRS_LVL_W-1:0] rc_lvl,
    output [                             8:0] rc_tiles,
    output                                    rc_signed,
    output [                `FRS_WORDS_W-1:0] rc_words,
    output [                    L_MAX*36-1:0] job_q,
    output [                    L_MAX*36-1:0] job_qinv,
    output [              L_MAX*`FRS_K_W-1:0] job_k,
    output [                    L_MAX*36-1:0] job_qbig,
    output [                    L_MAX*36-1:0] job_half,
    input                                     gc_rd_en,
    input  [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] gc_rd_addr,
    input                                     tb_release,
    input                                     tb_release_half,
    input                                     rc_done,
    output [                            31:0] perf_xform,
    output [                            31:0] perf_bfly,
    output [                            31:0] perf_recon
);

  localparam CA_W = $clog2(`FRS_CR_DEPTH(L_MAX));
  localparam AW = `FRS_AXI_AW;
  localparam LVL_W = `FRS_LVL_W;
  localparam LOGN_W = `FRS_LOGN_W;
  localparam CYC_W = `FRS_CYC_W;

  // job states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CHECK = 3'd1;
  localparam [2:0] S_XFORM = 3'd2;
  localparam [2:0] S_RECON = 3'd3;
  localparam [2:0] S_DRAIN = 3'd4;
  localparam [2:0] S_CPL = 3'd5;

  reg  [              2:0] state_reg;
  reg  [              2:0] state_next;

  // descriptor of the running job
  reg  [   `FRS_TAG_W-1:0] tag_reg;
  reg  [  `FRS_SLOT_W-1:0] slot_reg;
  reg  [       LOGN_W-1:0] logn_reg;
  reg  [        LVL_W-1:0] lvl_reg;
  reg                      coef_reg;
  reg  [           AW-1:0] in_reg;
  reg  [           AW-1:0] scr_reg;
  reg  [           AW-1:0] out_reg;
  reg                      admit_reg;
  reg  [   `FRS_GEN_W-1:0] gen_reg;

  // sizes derived from log N
  reg  [             16:0] n_words_reg;
  reg  [             17:0] n_beats_reg;
  reg  [           AW-1:0] stride_reg;
  reg  [              8:0] tiles_reg;
  reg                      signed_reg;

  // outcome and drain
  reg  [`FRS_STATUS_W-1:0] status_reg;
  reg                      chan_reg;
  reg  [              1:0] resp_reg;
  reg                      stop_reg;
  reg  [              1:0] drain_wait_reg;
  reg  [        CYC_W-1:0] cycles_reg;

  // performance counters
  reg                      xf_count_on_reg;
  reg  [             31:0] xf_cycles_reg;
  reg  [             31:0] rc_cycles_reg;
  reg                      rc_count_on_reg;
  reg  [              3:0] bf_sample_reg;
  reg  [             31:0] bf_total_reg;
  reg  [             31:0] perf_xform_reg;
  reg  [             31:0] perf_bfly_reg;
  reg  [             31:0] perf_recon_reg;

  // phase engines
  wire                     xform_cr_en;
  wire [         CA_W-1:0] xform_cr_addr;
  wire                     xform_rd_valid;
  wire [           AW-1:0] xform_rd_addr;
  wire [             35:0] xform_rd_q;
  wire                     xform_rd_half;
  wire [             16:0] xform_limit;
  wire                     xform_wr_valid;
  wire [           AW-1:0] xform_wr_addr;
  wire                     xform_sb_start;
  wire                     xform_xf_start;
  wire                     xform_ul_start;
  wire                     xform_done;

  wire                     recon_cr_en;
  wire [         CA_W-1:0] recon_cr_addr;
  wire                     recon_gc_sel;
  wire                     recon_rd_valid;
  wire [           AW-1:0] recon_rd_addr;
  wire [             35:0] recon_rd_q;
  wire                     recon_rd_half;
  wire [        LVL_W-1:0] recon_rd_row;
  wire                     recon_wr_valid;
  wire [           AW-1:0] recon_wr_addr;
  wire [             17:0] recon_wr_beats;
  wire                     recon_rc_start;
  wire                     recon_done;

  wire                     in_xform = (state_reg == S_XFORM);
  wire                     in_recon = (state_reg == S_RECON);
  wire                     pop = (state_reg == S_IDLE) && !jq_empty;
  wire                     push = (state_reg == S_CPL) && !cq_full;

  // validation against the committed slot
  reg  [       LOGN_W-1:0] slot_logn_sel;
  reg  [        LVL_W-1:0] slot_lvl_sel;
  reg                      slot_signed_sel;

  always @* begin
    case (slot_reg)
      2'd0: begin
        slot_logn_sel   = slot_logn[0*LOGN_W+:LOGN_W];
        slot_lvl_sel    = slot_lvl[0*LVL_W+:LVL_W];
        slot_signed_sel = slot_signed[0];
      end
      2'd1: begin
        slot_logn_sel   = slot_logn[1*LOGN_W+:LOGN_W];
        slot_lvl_sel    = slot_lvl[1*LVL_W+:LVL_W];
        slot_signed_sel = slot_signed[1];
      end
      2'd2: begin
        slot_logn_sel   = slot_logn[2*LOGN_W+:LOGN_W];
        slot_lvl_sel    = slot_lvl[2*LVL_W+:LVL_W];
        slot_signed_sel = slot_signed[2];
      end
      default: begin
        slot_logn_sel   = slot_logn[3*LOGN_W+:LOGN_W];
        slot_lvl_sel    = slot_lvl[3*LVL_W+:LVL_W];
        slot_signed_sel = slot_signed[3];
      end
    endcase
  end

  wire misaligned = (|in_reg[4:0]) || (|scr_reg[4:0]) || (|out_reg[4:0]);
  wire bad_job = (lvl_reg == {LVL_W{1'b0}}) || (lvl_reg > slot_lvl_sel) || (logn_reg != slot_logn_sel) ||
      misaligned;
  wire check_ok = admit_reg && !bad_job;

  // first error, in the priority order of the completion status
  wire abort_hit = abort_valid && (abort_tag == tag_reg);
  wire err_any = abort_hit || rd_err_valid || wr_err_valid || rd_range_err;
  wire err_window = ((state_reg == S_CHECK) && check_ok) || in_xform || in_recon;
  wire err_take = err_window && err_any;

  reg [`FRS_STATUS_W-1:0] err_status;
  reg err_chan;
  reg [1:0] err_resp;

  always @* begin
    err_chan = 1'b0;
    err_resp = `FRS_RESP_OKAY;
    if (abort_hit) begin
      err_status = `FRS_ST_ABORTED;
    end else if (rd_err_valid) begin
      err_status = `FRS_ST_BUS_ERROR;
      err_chan   = `FRS_CHAN_R;
      err_resp   = rd_err_resp;
    end else if (wr_err_valid) begin
      err_status = `FRS_ST_BUS_ERROR;
      err_chan   = `FRS_CHAN_B;
      err_resp   = wr_err_resp;
    end else begin
      err_status = `FRS_ST_INPUT_RANGE;
    end
  end

  wire drained = (drain_wait_reg == 2'd2) && rd_idle && wr_idle;

  // job flow
  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (pop) begin
          state_next = S_CHECK;
        end
      end

      S_CHECK: begin
        if (!check_ok) begin
          state_next = S_CPL;
        end else if (err_any) begin
          state_next = S_DRAIN;
        end else if (coef_reg) begin
          state_next = S_RECON;
        end else begin
          state_next = S_XFORM;
        end
      end

      S_XFORM: begin
        if (err_any) begin
          state_next = S_DRAIN;
        end else if (xform_done) begin
          state_next = S_RECON;
        end
      end

      S_RECON: begin
        if (err_any) begin
          state_next = S_DRAIN;
        end else if (recon_done) begin
          state_next = S_CPL;
        end
      end

      S_DRAIN: begin
        if (drained) begin
          state_next = S_CPL;
        end
      end

      S_CPL: begin
        if (push) begin
          state_next = S_IDLE;
        end
      end

      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= S_IDLE;
      status_reg <= `FRS_ST_OK;
      chan_reg   <= 1'b0;
      resp_reg   <= `FRS_RESP_OKAY;
      stop_reg   <= 1'b0;
      drain_wait_reg  <= 2'd0;
      cycles_reg    <= {CYC_W{1'b0}};
    end else begin
      state_reg <= state_next;

      if (pop) begin
        status_reg <= `FRS_ST_OK;
        chan_reg   <= 1'b0;
        resp_reg   <= `FRS_RESP_OKAY;
      end else if ((state_reg == S_CHECK) && !admit_reg) begin
        status_reg <= `FRS_ST_SLOT_INVALID;
      end else if ((state_reg == S_CHECK) && bad_job) begin
        status_reg <= `FRS_ST_BAD_JOB;
      end else if (err_take) begin
        status_reg <= err_status;
        chan_reg   <= err_chan;
        resp_reg   <= err_resp;
      end

      if (err_take) begin
        stop_reg <= 1'b1;
      end else if ((state_reg == S_DRAIN) && drained) begin
        stop_reg <= 1'b0;
      end

      if (state_reg != S_DRAIN) begin
        drain_wait_reg <= 2'd0;
      end else if (drain_wait_reg != 2'd2) begin
        drain_wait_reg <= drain_wait_reg + 1'b1;
      end

      // cycle count of the entry, saturating
      if (pop) begin
        cycles_reg <= {{(CYC_W - 1) {1'b0}}, 1'b1};
      end else if ((state_reg != S_IDLE) && !(&cycles_reg)) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
    end
  end

  // descriptor capture and job sizes
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg     <= {`FRS_TAG_W{1'b0}};
      slot_reg    <= {`FRS_SLOT_W{1'b0}};
      logn_reg    <= {LOGN_W{1'b0}};
      lvl_reg     <= {LVL_W{1'b0}};
      coef_reg    <= 1'b0;
      in_reg      <= {AW{1'b0}};
      scr_reg     <= {AW{1'b0}};
      out_reg     <= {AW{1'b0}};
      admit_reg   <= 1'b0;
      gen_reg     <= {`FRS_GEN_W{1'b0}};
      n_words_reg <= 17'd0;
      n_beats_reg <= 18'd0;
      stride_reg  <= {AW{1'b0}};
      tiles_reg   <= 9'd0;
      signed_reg  <= 1'b0;
    end else begin
      if (pop) begin
        tag_reg   <= jq_head[`FRS_D_TAG_LSB+:`FRS_TAG_W];
        slot_reg  <= jq_head[`FRS_D_SLOT_LSB+:`FRS_SLOT_W];
        logn_reg  <= jq_head[`FRS_D_LOGN_LSB+:LOGN_W];
        lvl_reg   <= jq_head[`FRS_D_LVL_LSB+:LVL_W];
        coef_reg  <= jq_head[`FRS_D_COEF_BIT];
        in_reg    <= jq_head[`FRS_D_IN_LSB+:AW];
        scr_reg   <= jq_head[`FRS_D_SCR_LSB+:AW];
        out_reg   <= jq_head[`FRS_D_OUT_LSB+:AW];
        admit_reg <= jq_head[`FRS_D_ADMIT_BIT];
        gen_reg   <= jq_head[`FRS_D_GEN_LSB+:`FRS_GEN_W];
      end

      // sizes only from a descriptor that passed, so they stay within the build
      if ((state_reg == S_CHECK) && check_ok) begin
        n_words_reg <= 17'd1 << logn_reg;
        n_beats_reg <= 18'd1 << (logn_reg - 5'd2);
        stride_reg  <= {{(AW - 1) {1'b0}}, 1'b1} << (logn_reg + 5'd3);
        tiles_reg   <= 9'd1 << (logn_reg - 5'd8);
        signed_reg  <= slot_signed_sel;
      end
    end
  end

  // performance counters
  always @(posedge clk) begin
    if (!rst_n) begin
      xf_count_on_reg <= 1'b0;
      xf_cycles_reg   <= 32'd0;
      rc_cycles_reg   <= 32'd0;
      rc_count_on_reg <= 1'b0;
      bf_sample_reg   <= 4'd0;
      bf_total_reg    <= 32'd0;
      perf_xform_reg  <= 32'd0;
      perf_bfly_reg   <= 32'd0;
      perf_recon_reg  <= 32'd0;
    end else begin
      bf_sample_reg <= bf_issued;

      if (pop) begin
        xf_count_on_reg <= 1'b0;
        rc_count_on_reg <= 1'b0;
        xf_cycles_reg <= 32'd0;
        rc_cycles_reg <= 32'd0;
        bf_total_reg <= 32'd0;
      end else begin
        // Both adders are enabled from registered state alone, to keep the
        // command handshake and idle inputs off their carry chains. The
        // counts equal those from the first read command to the write barrier
        // and from the cycle after the transform phase to the final barrier.
        if (in_xform && xf_count_on_reg) begin
          xf_cycles_reg <= xf_cycles_reg + 1'b1;
        end
        if (in_xform && rd_cmd_valid && rd_cmd_ready) begin
          xf_count_on_reg <= 1'b1;
        end
        rc_count_on_reg <= in_recon;
        if (in_recon && (coef_reg || rc_count_on_reg)) begin
          rc_cycles_reg <= rc_cycles_reg + 1'b1;
        end
        if ((state_reg != S_IDLE) && (state_reg != S_CHECK)) begin
          bf_total_reg <= bf_total_reg + {28'd0, bf_sample_reg};
        end
      end

      if (push) begin
        perf_xform_reg <= xf_cycles_reg;
        perf_bfly_reg  <= bf_total_reg;
        perf_recon_reg <= rc_cycles_reg;
      end
    end
  end

  frs_seq_xform #(
      .LOG_N_MAX(LOG_N_MAX),
      .CA_W     (CA_W)
  ) u_xform (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (state_reg == S_CHECK),
      .run          (in_xform),
      .lvl          (lvl_reg),
      .n_words      (n_words_reg),
      .stride       (stride_reg),
      .in_addr      (in_reg),
      .scr_addr     (scr_reg),
      .cr_en        (xform_cr_en),
      .cr_addr      (xform_cr_addr),
      .cr_data      (jr_data),
      .rd_valid     (xform_rd_valid),
      .rd_ready     (rd_cmd_ready),
      .rd_addr      (xform_rd_addr),
      .rd_q         (xform_rd_q),
      .rd_half      (xform_rd_half),
      .load_limit   (xform_limit),
      .seg_done     (rd_seg_done),
      .seg_dest     (rd_seg_dest),
      .wr_valid     (xform_wr_valid),
      .wr_ready     (wr_cmd_ready),
      .wr_addr      (xform_wr_addr),
      .wr_idle      (wr_idle),
      .sb_start     (xform_sb_start),
      .sb_sel       (sb_sel),
      .sb_q         (sb_q),
      .sb_qinv      (sb_qinv),
      .sb_one       (sb_one),
      .sb_psi_inv   (sb_psi_inv),
      .sb_psi_inv_hi(sb_psi_inv_hi),
      .sb_busy      (sb_busy),
      .xf_start     (xform_xf_start),
      .xf_half      (xf_half),
      .xf_sel       (xf_sel),
      .xf_q         (xf_q),
      .xf_qinv      (xf_qinv),
      .xf_ninv      (xf_ninv),
      .xf_last_tw   (xf_last_tw),
      .xf_busy      (xf_busy),
      .ul_start     (xform_ul_start),
      .ul_half      (ul_half),
      .ul_busy      (ul_busy),
      .ul_count     (ul_count),
      .done         (xform_done)
  );

  frs_seq_recon #(
      .L_MAX(L_MAX),
      .CA_W (CA_W)
  ) u_recon (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (state_reg == S_CHECK),
      .run            (in_recon),
      .lvl            (lvl_reg),
      .log_n          (logn_reg),
      .tiles          (tiles_reg),
      .stride         (stride_reg),
      .base_addr      (coef_reg ? in_reg : scr_reg),
      .out_addr       (out_reg),
      .cr_en          (recon_cr_en),
      .cr_addr        (recon_cr_addr),
      .cr_data        (jr_data),
      .gc_sel         (recon_gc_sel),
      .rd_valid       (recon_rd_valid),
      .rd_ready       (rd_cmd_ready),
      .rd_addr        (recon_rd_addr),
      .rd_q           (recon_rd_q),
      .rd_half        (recon_rd_half),
      .rd_row         (recon_rd_row),
      .wr_valid       (recon_wr_valid),
      .wr_ready       (wr_cmd_ready),
      .wr_addr        (recon_wr_addr),
      .wr_beats       (recon_wr_beats),
      .wr_idle        (wr_idle),
      .rc_start       (recon_rc_start),
      .rc_words       (rc_words),
      .job_q          (job_q),
      .job_qinv       (job_qinv),
      .job_k          (job_k),
      .job_qbig       (job_qbig),
      .job_half       (job_half),
      .tb_release     (tb_release),
      .tb_release_half(tb_release_half),
      .rc_done        (rc_done),
      .done           (recon_done)
  );

  // queues and slot
  assign jq_pop = pop;
  assign cq_push = push;
  assign rel_valid = push;
  assign rel_slot = slot_reg;
  assign run_busy = (state_reg != S_IDLE);

  assign cq_push_entry[`FRS_C_TAG_LSB+:`FRS_TAG_W] = tag_reg;
  assign cq_push_entry[`FRS_C_STATUS_LSB+:`FRS_STATUS_W] = status_reg;
  assign cq_push_entry[`FRS_C_CHAN_BIT] = chan_reg;
  assign cq_push_entry[`FRS_C_RESP_LSB+:2] = resp_reg;
  assign cq_push_entry[`FRS_C_GEN_LSB+:`FRS_GEN_W] = gen_reg;
  assign cq_push_entry[`FRS_C_SLOT_LSB+:`FRS_SLOT_W] = slot_reg;
  assign cq_push_entry[`FRS_C_CYC_LSB+:CYC_W] = cycles_reg;

  // constant RAM port, handed to Garner once the job-local copy is done
  assign jr_en = recon_gc_sel ? gc_rd_en : (xform_cr_en || recon_cr_en);
  assign jr_slot = slot_reg;
  assign jr_addr = recon_gc_sel ? gc_rd_addr : (in_recon ? recon_cr_addr : xform_cr_addr);

  // read commands
  assign rd_cmd_valid = (in_xform && xform_rd_valid) || (in_recon && recon_rd_valid);
  assign rd_cmd_addr = in_recon ? recon_rd_addr : xform_rd_addr;
  assign rd_cmd_words = in_recon ? 17'd256 : n_words_reg;
  assign rd_cmd_q = in_recon ? recon_rd_q : xform_rd_q;
  assign rd_cmd_dest = in_recon ? `FRS_DEST_TILE : `FRS_DEST_POLY;
  assign rd_cmd_half = in_recon ? recon_rd_half : xform_rd_half;
  assign rd_cmd_row = in_recon ? recon_rd_row : {LVL_W{1'b0}};
  assign rd_load_limit = xform_limit;

  // write commands
  assign wr_cmd_valid = (in_xform && xform_wr_valid) || (in_recon && recon_wr_valid);
  assign wr_cmd_addr = in_recon ? recon_wr_addr : xform_wr_addr;
  assign wr_cmd_beats = in_recon ? recon_wr_beats : n_beats_reg;
  assign wr_cmd_src = in_recon ? `FRS_SRC_PACKER : `FRS_SRC_UNLOAD;

  // stop and flush
  assign dma_stop = stop_reg;
  assign eng_flush = stop_reg;

  // engine starts, masked once a stop is raised
  assign log_n = logn_reg;
  assign sb_start = xform_sb_start && !stop_reg;
  assign xf_start = xform_xf_start && !stop_reg;
  assign ul_start = xform_ul_start && !stop_reg;
  assign rc_start = recon_rc_start && !stop_reg;
  assign rc_lvl = lvl_reg;
  assign rc_tiles = tiles_reg;
  assign rc_signed = signed_reg;

  assign perf_xform = perf_xform_reg;
  assign perf_bfly = perf_bfly_reg;
  assign perf_recon = perf_recon_reg;

endmodule
