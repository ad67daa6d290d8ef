`ifndef FRS_NTT_DEFS_VH
`define FRS_NTT_DEFS_VH

// datapath and bus widths
`define FRS_NTT_RES_W 36
`define FRS_NTT_AXI_DW 256
`define FRS_NTT_AXI_AW 40
`define FRS_NTT_AXIL_AW 12
`define FRS_NTT_AXIL_DW 32
`define FRS_NTT_BEAT_WORDS 4

// job limits
`define FRS_NTT_LOGN_MIN 10
`define FRS_NTT_L_MAX 64
`define FRS_NTT_LIMB_W 6
`define FRS_NTT_L_W 7
`define FRS_NTT_LOGN_W 5
`define FRS_NTT_TAG_W 16
`define FRS_NTT_CYC_W 32
`define FRS_NTT_QUEUE_DEPTH 8
`define FRS_NTT_QUEUE_CNT_W 4

// read window in beats, write beats awaiting B
`define FRS_NTT_RD_WINDOW 256
`define FRS_NTT_WR_WINDOW 128
`define FRS_NTT_PRM_BURST_MAX 16

// job descriptor, as held in the job queue
`define FRS_NTT_D_INV_BIT 0
`define FRS_NTT_D_LOGN_LSB 1
`define FRS_NTT_D_L_LSB 6
`define FRS_NTT_D_TAG_LSB 13
`define FRS_NTT_D_SRC_LSB 29
`define FRS_NTT_D_DST_LSB 69
`define FRS_NTT_D_SCR_LSB 109
`define FRS_NTT_D_PRM_LSB 149
`define FRS_NTT_DESC_W 189

// completion entry, as held in the completion queue
`define FRS_NTT_C_TAG_LSB 0
`define FRS_NTT_C_STATUS_LSB 16
`define FRS_NTT_C_LIMB_LSB 19
`define FRS_NTT_C_PHASE_LSB 25
`define FRS_NTT_C_CHECK_LSB 27
`define FRS_NTT_C_CHAN_BIT 30
`define FRS_NTT_C_RESP_LSB 31
`define FRS_NTT_C_CYC_LSB 33
`define FRS_NTT_CPL_W 65
`define FRS_NTT_STATUS_W 3
`define FRS_NTT_PHASE_W 2
`define FRS_NTT_CHECK_W 3

// status codes
`define FRS_NTT_ST_OK 3'd0
`define FRS_NTT_ST_BAD_JOB 3'd1
`define FRS_NTT_ST_PARAM 3'd2
`define FRS_NTT_ST_INPUT_RANGE 3'd3
`define FRS_NTT_ST_BUS_ERROR 3'd4
`define FRS_NTT_ST_ABORTED 3'd5

// parameter checks, in reporting order
`define FRS_NTT_CHK_NONE 3'd0
`define FRS_NTT_CHK_Q_RANGE 3'd1
`define FRS_NTT_CHK_Q_EVEN 3'd2
`define FRS_NTT_CHK_Q_MOD 3'd3
`define FRS_NTT_CHK_PSI_RANGE 3'd4
`define FRS_NTT_CHK_PSI_ORDER 3'd5

// phases of a completion entry and of bus traffic
`define FRS_NTT_PH_PARAM 2'd0
`define FRS_NTT_PH_PASS1 2'd1
`define FRS_NTT_PH_PASS2 2'd2

// twiddle table write kinds
`define FRS_NTT_TBL_LO 2'd0
`define FRS_NTT_TBL_HI_TW 2'd1
`define FRS_NTT_TBL_HI_FAC 2'd2
`define FRS_NTT_TBL_CONST 2'd3
`define FRS_NTT_TBL_IDX_W 9
`define FRS_NTT_CONST_Q 9'd0
`define FRS_NTT_CONST_QINV 9'd1

// exponents are below 2N, so they take LOG_N_MAX + 1 bits
`define FRS_NTT_EXP_W 18

// request to value, stage twiddle and factor ports of the twiddle unit
`define FRS_NTT_TW_LAT 15

// register offsets
`define FRS_NTT_R_ID 12'h000
`define FRS_NTT_R_VERSION 12'h004
`define FRS_NTT_R_BUILD 12'h008
`define FRS_NTT_R_STATUS 12'h00C
`define FRS_NTT_R_JOB_CFG 12'h020
`define FRS_NTT_R_JOB_TAG 12'h024
`define FRS_NTT_R_JOB_SRC_LO 12'h028
`define FRS_NTT_R_JOB_SRC_HI 12'h02C
`define FRS_NTT_R_JOB_DST_LO 12'h030
`define FRS_NTT_R_JOB_DST_HI 12'h034
`define FRS_NTT_R_JOB_SCR_LO 12'h038
`define FRS_NTT_R_JOB_SCR_HI 12'h03C
`define FRS_NTT_R_JOB_PRM_LO 12'h040
`define FRS_NTT_R_JOB_PRM_HI 12'h044
`define FRS_NTT_R_SUBMIT 12'h048
`define FRS_NTT_R_ABORT 12'h04C
`define FRS_NTT_R_CPL_INFO 12'h050
`define FRS_NTT_R_CPL_DETAIL 12'h054
`define FRS_NTT_R_CPL_CYCLES 12'h058
`define FRS_NTT_R_CPL_POP 12'h05C
`define FRS_NTT_R_IRQ_STATUS 12'h060
`define FRS_NTT_R_IRQ_ENABLE 12'h064
`define FRS_NTT_R_PERF_CYCLES 12'h070
`define FRS_NTT_R_PERF_RD_BEATS 12'h074
`define FRS_NTT_R_PERF_WR_BEATS 12'h078
`define FRS_NTT_R_PERF_LANE_BUSY 12'h07C

`define FRS_NTT_ID_VALUE 32'h4652534E
`define FRS_NTT_VERSION_VALUE 32'h0001_0000

`endif
