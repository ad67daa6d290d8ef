`include "frs_defs.vh"

module frs_regs #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter NUM_BF    = 8
) (
    input                         clk,
    input                         rst_n,
    input                         s_axil_awvalid,
    output                        s_axil_awready,
    input  [    `FRS_AXIL_AW-1:0] s_axil_awaddr,
    input  [                 2:0] s_axil_awprot,
    input                         s_axil_wvalid,
    output                        s_axil_wready,
    input  [    `FRS_AXIL_DW-1:0] s_axil_wdata,
    input  [                 3:0] s_axil_wstrb,
    output                        s_axil_bvalid,
    input                         s_axil_bready,
    output [                 1:0] s_axil_bresp,
    input                         s_axil_arvalid,
    output                        s_axil_arready,
    input  [    `FRS_AXIL_AW-1:0] s_axil_araddr,
    input  [                 2:0] s_axil_arprot,
    output                        s_axil_rvalid,
    input                         s_axil_rready,
    output [    `FRS_AXIL_DW-1:0] s_axil_rdata,
    output [                 1:0] s_axil_rresp,
    output                        jq_push,
    output [     `FRS_DESC_W-1:0] jq_push_desc,
    input                         jq_full,
    input  [`FRS_QUEUE_CNT_W-1:0] jq_level,
    output                        cq_pop,
    input                         cq_empty,
    input  [      `FRS_CPL_W-1:0] cq_head,
    input  [`FRS_QUEUE_CNT_W-1:0] cq_level,
    input                         run_busy,
    output                        abort_valid,
    output [      `FRS_TAG_W-1:0] abort_tag,
    output                        adm_valid,
    output [     `FRS_SLOT_W-1:0] adm_slot,
    input  [             4*2-1:0] slot_state,
    input  [    4*`FRS_GEN_W-1:0] slot_gen,
    input  [   4*`FRS_LOCK_W-1:0] slot_lock,
    input  [   4*`FRS_FAIL_W-1:0] slot_fail_code,
    input  [    4*`FRS_LVL_W-1:0] slot_fail_limb,
    input  [   4*`FRS_LOGN_W-1:0] slot_logn,
    input  [    4*`FRS_LVL_W-1:0] slot_lvl,
    input  [                 3:0] slot_signed,
    output                        sh_wr_en,
    output [     `FRS_SLOT_W-1:0] sh_wr_slot,
    output [                 6:0] sh_wr_index,
    output [                31:0] sh_wr_data,
    input                         sh_wr_ok,
    output                        sh_rd_en,
    output [     `FRS_SLOT_W-1:0] sh_rd_slot,
    output [                 6:0] sh_rd_index,
    input                         sh_rd_valid,
    input  [                31:0] sh_rd_data,
    output                        cm_en,
    output [     `FRS_SLOT_W-1:0] cm_slot,
    input                         cm_ok,
    input                         commit_done,
    input  [                31:0] perf_xform,
    input  [                31:0] perf_bfly,
    input  [                31:0] perf_recon,
    output                        irq
);

  localparam AW = `FRS_AXIL_AW;
  localparam DW = `FRS_AXIL_DW;
  localparam SLOT_W = `FRS_SLOT_W;
  localparam LOGN_W = `FRS_LOGN_W;
  localparam LVL_W = `FRS_LVL_W;
  localparam TAG_W = `FRS_TAG_W;
  localparam GEN_W = `FRS_GEN_W;
  localparam LOCK_W = `FRS_LOCK_W;
  localparam FAIL_W = `FRS_FAIL_W;
  localparam ADDR_W = `FRS_AXI_AW;
  localparam HI_W = ADDR_W - 32;
  localparam IRQ_W = `FRS_IRQ_W;

  localparam [1:0] RESP_OKAY = `FRS_RESP_OKAY;
  localparam [1:0] RESP_SLVERR = `FRS_RESP_SLVERR;

  // port states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WRESP = 3'd1;
  localparam [2:0] ST_RDECODE = 3'd2;
  localparam [2:0] ST_RSHADOW = 3'd3;
  localparam [2:0] ST_RRESP = 3'd4;

  localparam [4:0] BUILD_LOGN = LOG_N_MAX[4:0];
  localparam [4:0] BUILD_LMAX = L_MAX[4:0];
  localparam [3:0] BUILD_NUM_BF = NUM_BF[3:0];
  localparam [DW-1:0] BUILD_VALUE = {12'd0, BUILD_NUM_BF, 3'd0, BUILD_LMAX, 3'd0, BUILD_LOGN};

  // bus attributes and byte lanes are not used, every access is a full word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] unused_awlane = s_axil_awaddr[1:0];
  wire [       1:0] unused_arlane = s_axil_araddr[1:0];
  wire [       2:0] unused_awprot = s_axil_awprot;
  wire [       2:0] unused_arprot = s_axil_arprot;
  wire [       3:0] unused_wstrb = s_axil_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [       2:0] state_reg;
  reg  [       2:0] state_next;
  reg               live_reg;
  reg  [       1:0] bresp_reg;
  reg  [       1:0] bresp_next;
  reg  [    AW-1:0] rd_addr_reg;
  reg  [    DW-1:0] rdata_reg;
  reg  [    DW-1:0] rdata_next;

  // job staging
  reg  [SLOT_W-1:0] job_slot_reg;
  reg  [LOGN_W-1:0] job_logn_reg;
  reg  [ LVL_W-1:0] job_lvl_reg;
  reg               job_coef_reg;
  reg  [ TAG_W-1:0] job_tag_reg;
  reg  [ADDR_W-1:0] job_in_reg;
  reg  [ADDR_W-1:0] job_scr_reg;
  reg  [ADDR_W-1:0] job_out_reg;

  // interrupt
  reg               commit_irq_reg;
  reg  [ IRQ_W-1:0] irq_enable_reg;

  // the port opens in the first cycle after reset is sampled high
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  wire port_idle = rst_n && live_reg && (state_reg == ST_IDLE);
  wire write_present = s_axil_awvalid && s_axil_wvalid;
  wire wr_fire = port_idle && write_present;
  wire rd_fire = port_idle && !write_present && s_axil_arvalid;

  assign s_axil_awready = wr_fire;
  assign s_axil_wready  = wr_fire;
  assign s_axil_arready = rd_fire;
  assign s_axil_bvalid  = rst_n && (state_reg == ST_WRESP);
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_rvalid  = rst_n && (state_reg == ST_RRESP);
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = RESP_OKAY;

  // write decode
  wire [AW-1:0] wr_word = {s_axil_awaddr[AW-1:2], 2'b00};
  wire [DW-1:0] wdata = s_axil_wdata;
  wire wr_shadow = wr_word[AW-1];
  wire [6:0] wr_index = wr_word[8:2];
  wire wr_limb_word = (wr_index >= `FRS_SH_LIMB_BASE);
  wire wr_shadow_mapped = wr_shadow && ((wr_index == `FRS_SH_CFG) || wr_limb_word);

  wire wr_submit = wr_fire && (wr_word == `FRS_R_SUBMIT);
  wire wr_abort = wr_fire && (wr_word == `FRS_R_ABORT);
  wire wr_pop = wr_fire && (wr_word == `FRS_R_CPL_POP);
  wire wr_commit = wr_fire && (wr_word == `FRS_R_COMMIT);
  wire wr_irq_status = wr_fire && (wr_word == `FRS_R_IRQ_STATUS);
  wire wr_irq_enable = wr_fire && (wr_word == `FRS_R_IRQ_ENABLE);

  // admission record from the slot state of this cycle
  wire [1:0] adm_state = slot_state[job_slot_reg*2+:2];
  wire adm_ok = (adm_state == `FRS_SLOT_VALID);

  assign jq_push                               = wr_submit && !jq_full;
  assign adm_valid                             = jq_push;
  assign adm_slot                              = job_slot_reg;

  assign jq_push_desc[`FRS_D_TAG_LSB+:TAG_W]   = job_tag_reg;
  assign jq_push_desc[`FRS_D_SLOT_LSB+:SLOT_W] = job_slot_reg;
  assign jq_push_desc[`FRS_D_LOGN_LSB+:LOGN_W] = job_logn_reg;
  assign jq_push_desc[`FRS_D_LVL_LSB+:LVL_W]   = job_lvl_reg;
  assign jq_push_desc[`FRS_D_COEF_BIT]         = job_coef_reg;
  assign jq_push_desc[`FRS_D_IN_LSB+:ADDR_W]   = job_in_reg;
  assign jq_push_desc[`FRS_D_SCR_LSB+:ADDR_W]  = job_scr_reg;
  assign jq_push_desc[`FRS_D_OUT_LSB+:ADDR_W]  = job_out_reg;
  assign jq_push_desc[`FRS_D_ADMIT_BIT]        = adm_ok;
  assign jq_push_desc[`FRS_D_GEN_LSB+:GEN_W]   = slot_gen[job_slot_reg*GEN_W+:GEN_W];

  assign abort_valid                           = wr_abort;
  assign abort_tag                             = wdata[TAG_W-1:0];

  assign cq_pop                                = wr_pop && !cq_empty;

  assign cm_en                                 = wr_commit;
  assign cm_slot                               = wdata[SLOT_W-1:0];

  assign sh_wr_en                              = wr_fire && wr_shadow_mapped;
  assign sh_wr_slot                            = wr_word[10:9];
  assign sh_wr_index                           = wr_index;
  assign sh_wr_data                            = wdata;

  // write response
  always @* begin
    bresp_next = RESP_OKAY;
    if ((wr_submit && jq_full) || (wr_pop && cq_empty) || (wr_commit && !cm_ok)
        || (sh_wr_en && !sh_wr_ok)) begin
      bresp_next = RESP_SLVERR;
    end
  end

  // staging registers
  always @(posedge clk) begin
    if (!rst_n) begin
      job_slot_reg <= {SLOT_W{1'b0}};
      job_logn_reg <= {LOGN_W{1'b0}};
      job_lvl_reg  <= {LVL_W{1'b0}};
      job_coef_reg <= 1'b0;
      job_tag_reg  <= {TAG_W{1'b0}};
      job_in_reg   <= {ADDR_W{1'b0}};
      job_scr_reg  <= {ADDR_W{1'b0}};
      job_out_reg  <= {ADDR_W{1'b0}};
    end else if (wr_fire) begin
      case (wr_word)
        `FRS_R_JOB_CFG: begin
          job_slot_reg <= wdata[`FRS_F_CFG_SLOT_LSB+:SLOT_W];
          job_logn_reg <= wdata[`FRS_F_CFG_LOGN_LSB+:LOGN_W];
          job_lvl_reg  <= wdata[`FRS_F_CFG_LVL_LSB+:LVL_W];
          job_coef_reg <= wdata[`FRS_F_CFG_COEF_BIT];
        end
        `FRS_R_JOB_TAG:    job_tag_reg <= wdata[TAG_W-1:0];
        `FRS_R_JOB_IN_LO:  job_in_reg[31:0] <= wdata;
        `FRS_R_JOB_IN_HI:  job_in_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_R_JOB_SCR_LO: job_scr_reg[31:0] <= wdata;
        `FRS_R_JOB_SCR_HI: job_scr_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_R_JOB_OUT_LO: job_out_reg[31:0] <= wdata;
        `FRS_R_JOB_OUT_HI: job_out_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        default: ;
      endcase
    end
  end

  // interrupt status and enable, a commit ending wins over the clear
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_irq_reg <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      if (commit_done) begin
        commit_irq_reg <= 1'b1;
      end else if (wr_irq_status && wdata[`FRS_IRQ_COMMIT]) begin
        commit_irq_reg <= 1'b0;
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= wdata[IRQ_W-1:0];
      end
    end
  end

  wire [IRQ_W-1:0] irq_status = {commit_irq_reg, !cq_empty};

  assign irq = rst_n && |(irq_status & irq_enable_reg);

  // read decode
  wire rd_shadow = rd_addr_reg[AW-1];
  wire [6:0] rd_index = rd_addr_reg[8:2];
  wire rd_limb_word = (rd_index >= `FRS_SH_LIMB_BASE);
  wire rd_shadow_mapped = rd_shadow && ((rd_index == `FRS_SH_CFG) || rd_limb_word);
  wire rd_slot_window = (rd_addr_reg >= `FRS_R_SLOT_BASE)
                     && (rd_addr_reg < (`FRS_R_SLOT_BASE + 4 * `FRS_R_SLOT_STRIDE));
  wire [SLOT_W-1:0] rd_slot = rd_addr_reg[5:4];
  wire [3:0] rd_slot_offset = {rd_addr_reg[3:2], 2'b00};
  wire cpl_valid = !cq_empty;

  wire [DW-1:0] cpl_info = {
    cpl_valid,
    4'd0,
    cq_head[`FRS_C_RESP_LSB+:2],
    cq_head[`FRS_C_CHAN_BIT],
    cq_head[`FRS_C_STATUS_LSB+:`FRS_STATUS_W],
    cq_head[`FRS_C_TAG_LSB+:TAG_W]
  };
  wire [DW-1:0] cpl_gen = {14'd0, cq_head[`FRS_C_SLOT_LSB+:SLOT_W], cq_head[`FRS_C_GEN_LSB+:GEN_W]};
  wire [DW-1:0] cpl_cycles = cq_head[`FRS_C_CYC_LSB+:`FRS_CYC_W];

  wire [DW-1:0] slot_status_word = {
    slot_gen[rd_slot*GEN_W+:GEN_W],
    7'd0,
    slot_lock[rd_slot*LOCK_W+:LOCK_W],
    2'd0,
    slot_state[rd_slot*2+:2]
  };
  wire [DW-1:0] slot_fail_word = {
    19'd0, slot_fail_limb[rd_slot*LVL_W+:LVL_W], 4'd0, slot_fail_code[rd_slot*FAIL_W+:FAIL_W]
  };
  wire [DW-1:0] slot_info_word = {
    15'd0,
    slot_signed[rd_slot],
    3'd0,
    slot_lvl[rd_slot*LVL_W+:LVL_W],
    3'd0,
    slot_logn[rd_slot*LOGN_W+:LOGN_W]
  };

  reg [DW-1:0] rd_value;

  always @* begin
    rd_value = {DW{1'b0}};
    if (rd_slot_window) begin
      case (rd_slot_offset)
        `FRS_R_SLOT_STATUS: rd_value = slot_status_word;
        `FRS_R_SLOT_FAIL:   rd_value = slot_fail_word;
        `FRS_R_SLOT_INFO:   rd_value = slot_info_word;
        default:            rd_value = {DW{1'b0}};
      endcase
    end else begin
      case (rd_addr_reg)
        `FRS_R_ID:         rd_value = `FRS_ID_VALUE;
        `FRS_R_VERSION:    rd_value = `FRS_VERSION_VALUE;
        `FRS_R_BUILD:      rd_value = BUILD_VALUE;
        `FRS_R_JOB_CFG: begin
          rd_value[`FRS_F_CFG_SLOT_LSB+:SLOT_W] = job_slot_reg;
          rd_value[`FRS_F_CFG_LOGN_LSB+:LOGN_W] = job_logn_reg;
          rd_value[`FRS_F_CFG_LVL_LSB+:LVL_W]   = job_lvl_reg;
          rd_value[`FRS_F_CFG_COEF_BIT]         = job_coef_reg;
        end
        `FRS_R_JOB_TAG:    rd_value[TAG_W-1:0] = job_tag_reg;
        `FRS_R_JOB_IN_LO:  rd_value = job_in_reg[31:0];
        `FRS_R_JOB_IN_HI:  rd_value[HI_W-1:0] = job_in_reg[ADDR_W-1:32];
        `FRS_R_JOB_SCR_LO: rd_value = job_scr_reg[31:0];
        `FRS_R_JOB_SCR_HI: rd_value[HI_W-1:0] = job_scr_reg[ADDR_W-1:32];
        `FRS_R_JOB_OUT_LO: rd_value = job_out_reg[31:0];
        `FRS_R_JOB_OUT_HI: rd_value[HI_W-1:0] = job_out_reg[ADDR_W-1:32];
        `FRS_R_QUEUE_STATUS: begin
          rd_value[`FRS_F_QS_JOBS_LSB+:`FRS_QUEUE_CNT_W] = jq_level;
          rd_value[`FRS_F_QS_CPL_LSB+:`FRS_QUEUE_CNT_W]  = cq_level;
          rd_value[`FRS_F_QS_BUSY_BIT]                   = run_busy;
        end
        `FRS_R_CPL_INFO:   rd_value = cpl_valid ? cpl_info : {DW{1'b0}};
        `FRS_R_CPL_GEN:    rd_value = cpl_valid ? cpl_gen : {DW{1'b0}};
        `FRS_R_CPL_CYCLES: rd_value = cpl_valid ? cpl_cycles : {DW{1'b0}};
        `FRS_R_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status;
        `FRS_R_IRQ_ENABLE: rd_value[IRQ_W-1:0] = irq_enable_reg;
        `FRS_R_PERF_XFORM: rd_value = perf_xform;
        `FRS_R_PERF_BFLY:  rd_value = perf_bfly;
        `FRS_R_PERF_RECON: rd_value = perf_recon;
        default:           rd_value = {DW{1'b0}};
      endcase
    end
  end

  assign sh_rd_en    = (state_reg == ST_RSHADOW);
  assign sh_rd_slot  = rd_addr_reg[10:9];
  assign sh_rd_index = rd_index;

  // transaction sequence
  always @* begin
    state_next = state_reg;
    rdata_next = rdata_reg;
    case (state_reg)
      ST_IDLE: begin
        if (wr_fire) begin
          state_next = ST_WRESP;
        end else if (rd_fire) begin
          state_next = ST_RDECODE;
        end
      end
      ST_WRESP: begin
        if (s_axil_bready) begin
          state_next = ST_IDLE;
        end
      end
      ST_RDECODE: begin
        if (rd_shadow_mapped) begin
          state_next = ST_RSHADOW;
        end else begin
          rdata_next = rd_value;
          state_next = ST_RRESP;
        end
      end
      ST_RSHADOW: begin
        if (sh_rd_valid) begin
          rdata_next = sh_rd_data;
          state_next = ST_RRESP;
        end
      end
      ST_RRESP: begin
        if (s_axil_rready) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      bresp_reg <= RESP_OKAY;
    end else begin
      state_reg <= state_next;
      if (wr_fire) begin
        bresp_reg <= bresp_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_addr_reg <= {AW{1'b0}};
      rdata_reg   <= {DW{1'b0}};
    end else begin
      if (rd_fire) begin
        rd_addr_reg <= {s_axil_araddr[AW-1:2], 2'b00};
      end
      rdata_reg <= rdata_next;
    end
  end

endmodule
