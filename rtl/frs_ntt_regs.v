`include "frs_ntt_defs.vh"

module frs_ntt_regs #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input                             clk,
    input                             rst_n,
    input                             s_axil_awvalid,
    output                            s_axil_awready,
    input  [    `FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input  [                     2:0] s_axil_awprot,
    input                             s_axil_wvalid,
    output                            s_axil_wready,
    input  [    `FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input  [                     3:0] s_axil_wstrb,
    output                            s_axil_bvalid,
    input                             s_axil_bready,
    output [                     1:0] s_axil_bresp,
    input                             s_axil_arvalid,
    output                            s_axil_arready,
    input  [    `FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input  [                     2:0] s_axil_arprot,
    output                            s_axil_rvalid,
    input                             s_axil_rready,
    output [    `FRS_NTT_AXIL_DW-1:0] s_axil_rdata,
    output [                     1:0] s_axil_rresp,
    output                            jq_push,
    output [     `FRS_NTT_DESC_W-1:0] jq_push_desc,
    input                             jq_full,
    input  [`FRS_NTT_QUEUE_CNT_W-1:0] jq_level,
    output                            cq_pop,
    input                             cq_empty,
    input  [      `FRS_NTT_CPL_W-1:0] cq_head,
    input  [`FRS_NTT_QUEUE_CNT_W-1:0] cq_level,
    input                             run_busy,
    output                            abort_valid,
    output [      `FRS_NTT_TAG_W-1:0] abort_tag,
    input                             perf_rd_beat,
    input                             perf_wr_beat,
    input                             perf_lane_busy,
    output                            irq
);

  localparam AW = `FRS_NTT_AXIL_AW;
  localparam DW = `FRS_NTT_AXIL_DW;
  localparam ADDR_W = `FRS_NTT_AXI_AW;
  localparam HI_W = ADDR_W - 32;
  localparam TAG_W = `FRS_NTT_TAG_W;
  localparam LOGN_W = `FRS_NTT_LOGN_W;
  localparam L_W = `FRS_NTT_L_W;
  localparam CNT_W = `FRS_NTT_QUEUE_CNT_W;
  localparam CYC_W = `FRS_NTT_CYC_W;

  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;

  // register fields
  localparam CFG_INV_BIT = 0;
  localparam CFG_LOGN_LSB = 4;
  localparam CFG_L_LSB = 16;
  localparam STATUS_JOBS_LSB = 0;
  localparam STATUS_CPLS_LSB = 8;
  localparam STATUS_RUN_BIT = 16;
  localparam INFO_TAG_LSB = 0;
  localparam INFO_STATUS_LSB = 16;
  localparam INFO_VALID_BIT = 31;
  localparam DETAIL_LIMB_LSB = 0;
  localparam DETAIL_PHASE_LSB = 8;
  localparam DETAIL_CHECK_LSB = 12;
  localparam DETAIL_CHAN_BIT = 16;
  localparam DETAIL_RESP_LSB = 18;
  localparam BUILD_LANES_LSB = 8;
  localparam IRQ_CPL_BIT = 0;

  localparam [4:0] BUILD_LOG_N = LOG_N_MAX[4:0];
  localparam [4:0] BUILD_LANES = NUM_LANES[4:0];

  // port states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WRESP = 2'd1;
  localparam [1:0] ST_RDECODE = 2'd2;
  localparam [1:0] ST_RRESP = 2'd3;

  // byte lanes and attributes are not used, every access is a full word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_awlane = s_axil_awaddr[1:0];
  wire [1:0] unused_arlane = s_axil_araddr[1:0];
  wire [2:0] unused_awprot = s_axil_awprot;
  wire [2:0] unused_arprot = s_axil_arprot;
  wire [3:0] unused_wstrb = s_axil_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg live_reg;
  reg [1:0] bresp_reg;
  reg [1:0] bresp_next;
  reg [AW-1:0] rd_addr_reg;
  reg [DW-1:0] rdata_reg;
  reg [DW-1:0] rdata_next;

  // job staging
  reg job_inverse_reg;
  reg [LOGN_W-1:0] job_log_n_reg;
  reg [L_W-1:0] job_l_reg;
  reg [TAG_W-1:0] job_tag_reg;
  reg [ADDR_W-1:0] job_src_reg;
  reg [ADDR_W-1:0] job_dst_reg;
  reg [ADDR_W-1:0] job_scr_reg;
  reg [ADDR_W-1:0] job_prm_reg;

  // interrupt and counters
  reg irq_enable_reg;
  reg irq_reg;
  reg [CYC_W-1:0] perf_cycles_reg;
  reg [CYC_W-1:0] perf_rd_beats_reg;
  reg [CYC_W-1:0] perf_wr_beats_reg;
  reg [CYC_W-1:0] perf_lane_busy_reg;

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

  wire wr_submit = wr_fire && (wr_word == `FRS_NTT_R_SUBMIT);
  wire wr_abort = wr_fire && (wr_word == `FRS_NTT_R_ABORT);
  wire wr_pop = wr_fire && (wr_word == `FRS_NTT_R_CPL_POP);
  wire wr_irq_enable = wr_fire && (wr_word == `FRS_NTT_R_IRQ_ENABLE);

  assign jq_push                                   = wr_submit && !jq_full;
  assign jq_push_desc[`FRS_NTT_D_INV_BIT]          = job_inverse_reg;
  assign jq_push_desc[`FRS_NTT_D_LOGN_LSB+:LOGN_W] = job_log_n_reg;
  assign jq_push_desc[`FRS_NTT_D_L_LSB+:L_W]       = job_l_reg;
  assign jq_push_desc[`FRS_NTT_D_TAG_LSB+:TAG_W]   = job_tag_reg;
  assign jq_push_desc[`FRS_NTT_D_SRC_LSB+:ADDR_W]  = job_src_reg;
  assign jq_push_desc[`FRS_NTT_D_DST_LSB+:ADDR_W]  = job_dst_reg;
  assign jq_push_desc[`FRS_NTT_D_SCR_LSB+:ADDR_W]  = job_scr_reg;
  assign jq_push_desc[`FRS_NTT_D_PRM_LSB+:ADDR_W]  = job_prm_reg;

  assign cq_pop                                    = wr_pop && !cq_empty;

  assign abort_valid                               = wr_abort;
  assign abort_tag                                 = wdata[TAG_W-1:0];

  // write response
  always @* begin
    bresp_next = RESP_OKAY;
    if ((wr_submit && jq_full) || (wr_pop && cq_empty)) begin
      bresp_next = RESP_SLVERR;
    end
  end

  // staging registers
  always @(posedge clk) begin
    if (!rst_n) begin
      job_inverse_reg <= 1'b0;
      job_log_n_reg   <= {LOGN_W{1'b0}};
      job_l_reg       <= {L_W{1'b0}};
      job_tag_reg     <= {TAG_W{1'b0}};
      job_src_reg     <= {ADDR_W{1'b0}};
      job_dst_reg     <= {ADDR_W{1'b0}};
      job_scr_reg     <= {ADDR_W{1'b0}};
      job_prm_reg     <= {ADDR_W{1'b0}};
    end else if (wr_fire) begin
      case (wr_word)
        `FRS_NTT_R_JOB_CFG: begin
          job_inverse_reg <= wdata[CFG_INV_BIT];
          job_log_n_reg   <= wdata[CFG_LOGN_LSB+:LOGN_W];
          job_l_reg       <= wdata[CFG_L_LSB+:L_W];
        end
        `FRS_NTT_R_JOB_TAG:    job_tag_reg <= wdata[TAG_W-1:0];
        `FRS_NTT_R_JOB_SRC_LO: job_src_reg[31:0] <= wdata;
        `FRS_NTT_R_JOB_SRC_HI: job_src_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_NTT_R_JOB_DST_LO: job_dst_reg[31:0] <= wdata;
        `FRS_NTT_R_JOB_DST_HI: job_dst_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_NTT_R_JOB_SCR_LO: job_scr_reg[31:0] <= wdata;
        `FRS_NTT_R_JOB_SCR_HI: job_scr_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_NTT_R_JOB_PRM_LO: job_prm_reg[31:0] <= wdata;
        `FRS_NTT_R_JOB_PRM_HI: job_prm_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        default: ;
      endcase
    end
  end

  // interrupt
  wire irq_status = !cq_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 1'b0;
      irq_reg        <= 1'b0;
    end else begin
      if (wr_irq_enable) begin
        irq_enable_reg <= wdata[IRQ_CPL_BIT];
      end
      irq_reg <= irq_status && irq_enable_reg;
    end
  end

  assign irq = rst_n && irq_reg;

  // performance counters
  always @(posedge clk) begin
    if (!rst_n) begin
      perf_cycles_reg    <= {CYC_W{1'b0}};
      perf_rd_beats_reg  <= {CYC_W{1'b0}};
      perf_wr_beats_reg  <= {CYC_W{1'b0}};
      perf_lane_busy_reg <= {CYC_W{1'b0}};
    end else begin
      if (run_busy) begin
        perf_cycles_reg <= perf_cycles_reg + 1'b1;
      end
      if (perf_rd_beat) begin
        perf_rd_beats_reg <= perf_rd_beats_reg + 1'b1;
      end
      if (perf_wr_beat) begin
        perf_wr_beats_reg <= perf_wr_beats_reg + 1'b1;
      end
      if (perf_lane_busy) begin
        perf_lane_busy_reg <= perf_lane_busy_reg + 1'b1;
      end
    end
  end

  // read decode
  wire cpl_valid = !cq_empty;

  reg [DW-1:0] rd_value;

  always @* begin
    rd_value = {DW{1'b0}};
    case (rd_addr_reg)
      `FRS_NTT_R_ID:             rd_value = `FRS_NTT_ID_VALUE;
      `FRS_NTT_R_VERSION:        rd_value = `FRS_NTT_VERSION_VALUE;
      `FRS_NTT_R_BUILD: begin
        rd_value[4:0]                = BUILD_LOG_N;
        rd_value[BUILD_LANES_LSB+:5] = BUILD_LANES;
      end
      `FRS_NTT_R_STATUS: begin
        rd_value[STATUS_JOBS_LSB+:CNT_W] = jq_level;
        rd_value[STATUS_CPLS_LSB+:CNT_W] = cq_level;
        rd_value[STATUS_RUN_BIT]         = run_busy;
      end
      `FRS_NTT_R_JOB_CFG: begin
        rd_value[CFG_INV_BIT]          = job_inverse_reg;
        rd_value[CFG_LOGN_LSB+:LOGN_W] = job_log_n_reg;
        rd_value[CFG_L_LSB+:L_W]       = job_l_reg;
      end
      `FRS_NTT_R_JOB_TAG:        rd_value[TAG_W-1:0] = job_tag_reg;
      `FRS_NTT_R_JOB_SRC_LO:     rd_value = job_src_reg[31:0];
      `FRS_NTT_R_JOB_SRC_HI:     rd_value[HI_W-1:0] = job_src_reg[ADDR_W-1:32];
      `FRS_NTT_R_JOB_DST_LO:     rd_value = job_dst_reg[31:0];
      `FRS_NTT_R_JOB_DST_HI:     rd_value[HI_W-1:0] = job_dst_reg[ADDR_W-1:32];
      `FRS_NTT_R_JOB_SCR_LO:     rd_value = job_scr_reg[31:0];
      `FRS_NTT_R_JOB_SCR_HI:     rd_value[HI_W-1:0] = job_scr_reg[ADDR_W-1:32];
      `FRS_NTT_R_JOB_PRM_LO:     rd_value = job_prm_reg[31:0];
      `FRS_NTT_R_JOB_PRM_HI:     rd_value[HI_W-1:0] = job_prm_reg[ADDR_W-1:32];
      `FRS_NTT_R_CPL_INFO: begin
        if (cpl_valid) begin
          rd_value[INFO_TAG_LSB+:TAG_W] = cq_head[`FRS_NTT_C_TAG_LSB+:TAG_W];
          rd_value[INFO_STATUS_LSB+:`FRS_NTT_STATUS_W] =
              cq_head[`FRS_NTT_C_STATUS_LSB+:`FRS_NTT_STATUS_W];
          rd_value[INFO_VALID_BIT] = 1'b1;
        end
      end
      `FRS_NTT_R_CPL_DETAIL: begin
        if (cpl_valid) begin
          rd_value[DETAIL_LIMB_LSB+:`FRS_NTT_LIMB_W] =
              cq_head[`FRS_NTT_C_LIMB_LSB+:`FRS_NTT_LIMB_W];
          rd_value[DETAIL_PHASE_LSB+:`FRS_NTT_PHASE_W] =
              cq_head[`FRS_NTT_C_PHASE_LSB+:`FRS_NTT_PHASE_W];
          rd_value[DETAIL_CHECK_LSB+:`FRS_NTT_CHECK_W] =
              cq_head[`FRS_NTT_C_CHECK_LSB+:`FRS_NTT_CHECK_W];
          rd_value[DETAIL_CHAN_BIT] = cq_head[`FRS_NTT_C_CHAN_BIT];
          rd_value[DETAIL_RESP_LSB+:2] = cq_head[`FRS_NTT_C_RESP_LSB+:2];
        end
      end
      `FRS_NTT_R_CPL_CYCLES: begin
        if (cpl_valid) begin
          rd_value = cq_head[`FRS_NTT_C_CYC_LSB+:CYC_W];
        end
      end
      `FRS_NTT_R_IRQ_STATUS:     rd_value[IRQ_CPL_BIT] = irq_status;
      `FRS_NTT_R_IRQ_ENABLE:     rd_value[IRQ_CPL_BIT] = irq_enable_reg;
      `FRS_NTT_R_PERF_CYCLES:    rd_value = perf_cycles_reg;
      `FRS_NTT_R_PERF_RD_BEATS:  rd_value = perf_rd_beats_reg;
      `FRS_NTT_R_PERF_WR_BEATS:  rd_value = perf_wr_beats_reg;
      `FRS_NTT_R_PERF_LANE_BUSY: rd_value = perf_lane_busy_reg;
      default:                   rd_value = {DW{1'b0}};
    endcase
  end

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
        rdata_next = rd_value;
        state_next = ST_RRESP;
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
