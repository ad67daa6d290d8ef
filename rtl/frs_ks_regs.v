`include "frs_ks_defs.vh"

module frs_ks_regs #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter K_MAX     = 8,
    parameter NUM_BF    = 8
) (
    input                            clk,
    input                            rst_n,
    input                            s_axil_awvalid,
    output                           s_axil_awready,
    input  [    `FRS_KS_AXIL_AW-1:0] s_axil_awaddr,
    input  [                    2:0] s_axil_awprot,
    input                            s_axil_wvalid,
    output                           s_axil_wready,
    input  [    `FRS_KS_AXIL_DW-1:0] s_axil_wdata,
    input  [                    3:0] s_axil_wstrb,
    output                           s_axil_bvalid,
    input                            s_axil_bready,
    output [                    1:0] s_axil_bresp,
    input                            s_axil_arvalid,
    output                           s_axil_arready,
    input  [    `FRS_KS_AXIL_AW-1:0] s_axil_araddr,
    input  [                    2:0] s_axil_arprot,
    output                           s_axil_rvalid,
    input                            s_axil_rready,
    output [    `FRS_KS_AXIL_DW-1:0] s_axil_rdata,
    output [                    1:0] s_axil_rresp,
    output                           jq_push,
    output [       `FRS_KS_JD_W-1:0] jq_push_desc,
    input                            jq_full,
    input  [`FRS_KS_QUEUE_CNT_W-1:0] jq_level,
    output                           cq_pop,
    input                            cq_empty,
    input  [       `FRS_KS_CE_W-1:0] cq_head,
    input  [`FRS_KS_QUEUE_CNT_W-1:0] cq_level,
    input                            running,
    output                           abort_valid,
    output [      `FRS_KS_TAG_W-1:0] abort_tag,
    input                            perf_rd_beat,
    input                            perf_wr_beat,
    input                            perf_lane_busy,
    input                            perf_conv_busy,
    output                           irq
);

  localparam AW = `FRS_KS_AXIL_AW;
  localparam DW = `FRS_KS_AXIL_DW;
  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam HI_W = ADDR_W - 32;
  localparam TAG_W = `FRS_KS_TAG_W;
  localparam CNT_W = `FRS_KS_QUEUE_CNT_W;
  localparam CYC_W = `FRS_KS_CYC_W;

  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;

  // register fields
  localparam STATUS_JOBS_LSB = 0;
  localparam STATUS_CPLS_LSB = 8;
  localparam STATUS_RUN_BIT = 16;
  localparam INFO_TAG_LSB = 0;
  localparam INFO_STATUS_LSB = 16;
  localparam INFO_VALID_BIT = 31;
  localparam BUILD_LOG_N_LSB = 0;
  localparam BUILD_L_LSB = 8;
  localparam BUILD_K_LSB = 16;
  localparam BUILD_BF_LSB = 24;
  localparam IRQ_CPL_BIT = 0;

  // JOB_CFG keeps its field bits only
  localparam [DW-1:0] CFG_MASK = 32'hFF1F1F1F;

  localparam [4:0] BUILD_LOG_N = LOG_N_MAX[4:0];
  localparam [4:0] BUILD_L = L_MAX[4:0];
  localparam [3:0] BUILD_K = K_MAX[3:0];
  localparam [3:0] BUILD_BF = NUM_BF[3:0];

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
  reg [DW-1:0] job_cfg_reg;
  reg [TAG_W-1:0] job_tag_reg;
  reg [ADDR_W-1:0] job_in_reg;
  reg [ADDR_W-1:0] job_key_reg;
  reg [ADDR_W-1:0] job_prm_reg;
  reg [ADDR_W-1:0] job_scr_reg;
  reg [ADDR_W-1:0] job_out_reg;

  // interrupt and counters
  reg irq_enable_reg;
  reg irq_reg;
  reg [CYC_W-1:0] perf_cycles_reg;
  reg [CYC_W-1:0] perf_lane_busy_reg;
  reg [CYC_W-1:0] perf_rd_beats_reg;
  reg [CYC_W-1:0] perf_wr_beats_reg;
  reg [CYC_W-1:0] perf_conv_busy_reg;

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

  wire wr_submit = wr_fire && (wr_word == `FRS_KS_REG_SUBMIT);
  wire wr_abort = wr_fire && (wr_word == `FRS_KS_REG_ABORT);
  wire wr_pop = wr_fire && (wr_word == `FRS_KS_REG_CPL_POP);
  wire wr_irq_enable = wr_fire && (wr_word == `FRS_KS_REG_IRQ_ENABLE);

  assign jq_push                      = wr_submit && !jq_full;
  assign jq_push_desc[`FRS_KS_JD_TAG] = job_tag_reg;
  assign jq_push_desc[`FRS_KS_JD_CFG] = job_cfg_reg;
  assign jq_push_desc[`FRS_KS_JD_IN]  = job_in_reg;
  assign jq_push_desc[`FRS_KS_JD_KEY] = job_key_reg;
  assign jq_push_desc[`FRS_KS_JD_PRM] = job_prm_reg;
  assign jq_push_desc[`FRS_KS_JD_SCR] = job_scr_reg;
  assign jq_push_desc[`FRS_KS_JD_OUT] = job_out_reg;

  assign cq_pop                       = wr_pop && !cq_empty;

  assign abort_valid                  = wr_abort;
  assign abort_tag                    = wdata[TAG_W-1:0];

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
      job_cfg_reg <= {DW{1'b0}};
      job_tag_reg <= {TAG_W{1'b0}};
      job_in_reg  <= {ADDR_W{1'b0}};
      job_key_reg <= {ADDR_W{1'b0}};
      job_prm_reg <= {ADDR_W{1'b0}};
      job_scr_reg <= {ADDR_W{1'b0}};
      job_out_reg <= {ADDR_W{1'b0}};
    end else if (wr_fire) begin
      case (wr_word)
        `FRS_KS_REG_JOB_CFG:    job_cfg_reg <= wdata & CFG_MASK;
        `FRS_KS_REG_JOB_TAG:    job_tag_reg <= wdata[TAG_W-1:0];
        `FRS_KS_REG_JOB_IN_LO:  job_in_reg[31:0] <= wdata;
        `FRS_KS_REG_JOB_IN_HI:  job_in_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_KS_REG_JOB_KEY_LO: job_key_reg[31:0] <= wdata;
        `FRS_KS_REG_JOB_KEY_HI: job_key_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_KS_REG_JOB_PRM_LO: job_prm_reg[31:0] <= wdata;
        `FRS_KS_REG_JOB_PRM_HI: job_prm_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_KS_REG_JOB_SCR_LO: job_scr_reg[31:0] <= wdata;
        `FRS_KS_REG_JOB_SCR_HI: job_scr_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
        `FRS_KS_REG_JOB_OUT_LO: job_out_reg[31:0] <= wdata;
        `FRS_KS_REG_JOB_OUT_HI: job_out_reg[ADDR_W-1:32] <= wdata[HI_W-1:0];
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
      perf_lane_busy_reg <= {CYC_W{1'b0}};
      perf_rd_beats_reg  <= {CYC_W{1'b0}};
      perf_wr_beats_reg  <= {CYC_W{1'b0}};
      perf_conv_busy_reg <= {CYC_W{1'b0}};
    end else begin
      if (running) begin
        perf_cycles_reg <= perf_cycles_reg + 1'b1;
      end
      if (perf_lane_busy) begin
        perf_lane_busy_reg <= perf_lane_busy_reg + 1'b1;
      end
      if (perf_rd_beat) begin
        perf_rd_beats_reg <= perf_rd_beats_reg + 1'b1;
      end
      if (perf_wr_beat) begin
        perf_wr_beats_reg <= perf_wr_beats_reg + 1'b1;
      end
      if (perf_conv_busy) begin
        perf_conv_busy_reg <= perf_conv_busy_reg + 1'b1;
      end
    end
  end

  // read decode
  wire cpl_valid = !cq_empty;

  reg [DW-1:0] rd_value;

  always @* begin
    rd_value = {DW{1'b0}};
    case (rd_addr_reg)
      `FRS_KS_REG_ID:              rd_value = `FRS_KS_ID_VALUE;
      `FRS_KS_REG_VERSION:         rd_value = `FRS_KS_VERSION_VALUE;
      `FRS_KS_REG_BUILD: begin
        rd_value[BUILD_LOG_N_LSB+:5] = BUILD_LOG_N;
        rd_value[BUILD_L_LSB+:5]     = BUILD_L;
        rd_value[BUILD_K_LSB+:4]     = BUILD_K;
        rd_value[BUILD_BF_LSB+:4]    = BUILD_BF;
      end
      `FRS_KS_REG_STATUS: begin
        rd_value[STATUS_JOBS_LSB+:CNT_W] = jq_level;
        rd_value[STATUS_CPLS_LSB+:CNT_W] = cq_level;
        rd_value[STATUS_RUN_BIT]         = running;
      end
      `FRS_KS_REG_JOB_CFG:         rd_value = job_cfg_reg;
      `FRS_KS_REG_JOB_TAG:         rd_value[TAG_W-1:0] = job_tag_reg;
      `FRS_KS_REG_JOB_IN_LO:       rd_value = job_in_reg[31:0];
      `FRS_KS_REG_JOB_IN_HI:       rd_value[HI_W-1:0] = job_in_reg[ADDR_W-1:32];
      `FRS_KS_REG_JOB_KEY_LO:      rd_value = job_key_reg[31:0];
      `FRS_KS_REG_JOB_KEY_HI:      rd_value[HI_W-1:0] = job_key_reg[ADDR_W-1:32];
      `FRS_KS_REG_JOB_PRM_LO:      rd_value = job_prm_reg[31:0];
      `FRS_KS_REG_JOB_PRM_HI:      rd_value[HI_W-1:0] = job_prm_reg[ADDR_W-1:32];
      `FRS_KS_REG_JOB_SCR_LO:      rd_value = job_scr_reg[31:0];
      `FRS_KS_REG_JOB_SCR_HI:      rd_value[HI_W-1:0] = job_scr_reg[ADDR_W-1:32];
      `FRS_KS_REG_JOB_OUT_LO:      rd_value = job_out_reg[31:0];
      `FRS_KS_REG_JOB_OUT_HI:      rd_value[HI_W-1:0] = job_out_reg[ADDR_W-1:32];
      `FRS_KS_REG_CPL_INFO: begin
        if (cpl_valid) begin
          rd_value[INFO_TAG_LSB+:TAG_W] = cq_head[`FRS_KS_CE_TAG];
          rd_value[INFO_STATUS_LSB+:8]  = cq_head[`FRS_KS_CE_STATUS];
          rd_value[INFO_VALID_BIT]      = 1'b1;
        end
      end
      `FRS_KS_REG_CPL_DETAIL: begin
        if (cpl_valid) begin
          rd_value = cq_head[`FRS_KS_CE_DETAIL];
        end
      end
      `FRS_KS_REG_CPL_CYCLES: begin
        if (cpl_valid) begin
          rd_value = cq_head[`FRS_KS_CE_CYCLES];
        end
      end
      `FRS_KS_REG_IRQ_STATUS:      rd_value[IRQ_CPL_BIT] = irq_status;
      `FRS_KS_REG_IRQ_ENABLE:      rd_value[IRQ_CPL_BIT] = irq_enable_reg;
      `FRS_KS_REG_PERF_CYCLES:     rd_value = perf_cycles_reg;
      `FRS_KS_REG_PERF_LANE_BUSY:  rd_value = perf_lane_busy_reg;
      `FRS_KS_REG_PERF_RD_BEATS:   rd_value = perf_rd_beats_reg;
      `FRS_KS_REG_PERF_WR_BEATS:   rd_value = perf_wr_beats_reg;
      `FRS_KS_REG_PERF_BCONV_BUSY: rd_value = perf_conv_busy_reg;
      default:                     rd_value = {DW{1'b0}};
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
