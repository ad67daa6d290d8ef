`ifndef FRS_KS_DEFS_VH
`define FRS_KS_DEFS_VH

// datapath and bus widths
`define FRS_KS_RES_W 36
`define FRS_KS_QUAD_W 144
`define FRS_KS_AXI_DW 256
`define FRS_KS_AXI_AW 40
`define FRS_KS_AXIL_AW 12
`define FRS_KS_AXIL_DW 32
`define FRS_KS_BEAT_WORDS 4

// job limits and counter widths
`define FRS_KS_LOGN_MIN 10
`define FRS_KS_LOGN_W 5
`define FRS_KS_LCNT_W 5
`define FRS_KS_KCNT_W 4
`define FRS_KS_TCNT_W 5
`define FRS_KS_LID_W 5
`define FRS_KS_LID_P 5'd24
`define FRS_KS_LIMB_W 11
`define FRS_KS_BEATS_W 16
`define FRS_KS_WM_W 24
`define FRS_KS_MAT_W 10
`define FRS_KS_TAG_W 16
`define FRS_KS_CYC_W 32
`define FRS_KS_QUEUE_DEPTH 8
`define FRS_KS_QUEUE_CNT_W 4
`define FRS_KS_STATUS_W 3
`define FRS_KS_STEP_W 3
`define FRS_KS_CHECK_W 3
`define FRS_KS_AREA_W 3

// bus engine limits
`define FRS_KS_RD_WINDOW 256
`define FRS_KS_RD_BURSTS 16
`define FRS_KS_WR_BURSTS 8
`define FRS_KS_BURST_MAX 16

// twiddle tables: psi^e = hi[e >> 9] * lo[e mod 512], e reduced mod 2N
`define FRS_KS_TW_LO_BITS 9
`define FRS_KS_TW_IDX_W 9

// register offsets
`define FRS_KS_REG_ID 12'h000
`define FRS_KS_REG_VERSION 12'h004
`define FRS_KS_REG_BUILD 12'h008
`define FRS_KS_REG_STATUS 12'h00C
`define FRS_KS_REG_JOB_CFG 12'h020
`define FRS_KS_REG_JOB_TAG 12'h024
`define FRS_KS_REG_JOB_IN_LO 12'h028
`define FRS_KS_REG_JOB_IN_HI 12'h02C
`define FRS_KS_REG_JOB_KEY_LO 12'h030
`define FRS_KS_REG_JOB_KEY_HI 12'h034
`define FRS_KS_REG_JOB_PRM_LO 12'h038
`define FRS_KS_REG_JOB_PRM_HI 12'h03C
`define FRS_KS_REG_JOB_SCR_LO 12'h040
`define FRS_KS_REG_JOB_SCR_HI 12'h044
`define FRS_KS_REG_JOB_OUT_LO 12'h048
`define FRS_KS_REG_JOB_OUT_HI 12'h04C
`define FRS_KS_REG_SUBMIT 12'h050
`define FRS_KS_REG_ABORT 12'h054
`define FRS_KS_REG_CPL_INFO 12'h058
`define FRS_KS_REG_CPL_DETAIL 12'h05C
`define FRS_KS_REG_CPL_CYCLES 12'h060
`define FRS_KS_REG_CPL_POP 12'h064
`define FRS_KS_REG_IRQ_STATUS 12'h068
`define FRS_KS_REG_IRQ_ENABLE 12'h06C
`define FRS_KS_REG_PERF_CYCLES 12'h070
`define FRS_KS_REG_PERF_LANE_BUSY 12'h074
`define FRS_KS_REG_PERF_RD_BEATS 12'h078
`define FRS_KS_REG_PERF_WR_BEATS 12'h07C
`define FRS_KS_REG_PERF_BCONV_BUSY 12'h080

`define FRS_KS_ID_VALUE 32'h4652534B
`define FRS_KS_VERSION_VALUE 32'h00000001

// JOB_CFG fields
`define FRS_KS_CFG_LOGN 4:0
`define FRS_KS_CFG_L 12:8
`define FRS_KS_CFG_KL 20:16
`define FRS_KS_CFG_K 27:24
`define FRS_KS_CFG_ALPHA 31:28

// CPL_DETAIL fields
`define FRS_KS_DET_LIMB 10:0
`define FRS_KS_DET_STEP 14:12
`define FRS_KS_DET_CHECK 18:16
`define FRS_KS_DET_AREA 22:20
`define FRS_KS_DET_CHAN 24
`define FRS_KS_DET_RESP 27:26
`define FRS_KS_DET_W 32

// job descriptor, as held in the job queue
`define FRS_KS_JD_TAG 15:0
`define FRS_KS_JD_CFG 47:16
`define FRS_KS_JD_IN 87:48
`define FRS_KS_JD_KEY 127:88
`define FRS_KS_JD_PRM 167:128
`define FRS_KS_JD_SCR 207:168
`define FRS_KS_JD_OUT 247:208
`define FRS_KS_JD_W 248

// completion entry, as held in the completion queue
`define FRS_KS_CE_TAG 15:0
`define FRS_KS_CE_STATUS 23:16
`define FRS_KS_CE_DETAIL 55:24
`define FRS_KS_CE_CYCLES 87:56
`define FRS_KS_CE_W 88

// status codes
`define FRS_KS_ST_OK 3'd0
`define FRS_KS_ST_BAD_JOB 3'd1
`define FRS_KS_ST_PARAM 3'd2
`define FRS_KS_ST_INPUT_RANGE 3'd3
`define FRS_KS_ST_BUS_ERROR 3'd4
`define FRS_KS_ST_ABORTED 3'd5

// parameter checks, in reporting order
`define FRS_KS_CHK_NONE 3'd0
`define FRS_KS_CHK_Q_RANGE 3'd1
`define FRS_KS_CHK_Q_EVEN 3'd2
`define FRS_KS_CHK_Q_MOD 3'd3
`define FRS_KS_CHK_PSI_RANGE 3'd4
`define FRS_KS_CHK_PSI_ORDER 3'd5
`define FRS_KS_CHK_DISTINCT 3'd6
`define FRS_KS_CHK_INVERSE 3'd7

// memory areas
`define FRS_KS_AREA_PARAM 3'd0
`define FRS_KS_AREA_INPUT 3'd1
`define FRS_KS_AREA_KEY 3'd2
`define FRS_KS_AREA_SCRATCH 3'd3
`define FRS_KS_AREA_OUTPUT 3'd4

// steps
`define FRS_KS_STEP_SETUP 3'd0
`define FRS_KS_STEP_MODUP 3'd1
`define FRS_KS_STEP_PTGT 3'd2
`define FRS_KS_STEP_MODDOWN 3'd3
`define FRS_KS_STEP_QTGT 3'd4

// read clients
`define FRS_KS_RDC_SETUP 0
`define FRS_KS_RDC_XFORM 1
`define FRS_KS_RDC_KEY0 2
`define FRS_KS_RDC_KEY1 3
`define FRS_KS_RDC_DIRECT 4
`define FRS_KS_RDC_BCONV 5
`define FRS_KS_RD_CLIENTS 6

// write clients, also the watermark client numbers
`define FRS_KS_WRC_XFORM 2'd0
`define FRS_KS_WRC_BCONV 2'd1
`define FRS_KS_WRC_MAC 2'd2
`define FRS_KS_WR_CLIENTS 3

// read command
`define FRS_KS_RC_ADDR 39:0
`define FRS_KS_RC_BEATS 55:40
`define FRS_KS_RC_Q 91:56
`define FRS_KS_RC_AREA 94:92
`define FRS_KS_RC_LIMB 105:95
`define FRS_KS_RC_STEP 108:106
`define FRS_KS_RC_WM_EN 109
`define FRS_KS_RC_WM_CLIENT 111:110
`define FRS_KS_RC_WM_COUNT 135:112
`define FRS_KS_RC_W 136

// write command
`define FRS_KS_WC_ADDR 39:0
`define FRS_KS_WC_BEATS 55:40
`define FRS_KS_WC_AREA 58:56
`define FRS_KS_WC_STEP 61:59
`define FRS_KS_WC_W 62

// transform command
`define FRS_KS_XC_DIR 0
`define FRS_KS_XC_SCALE_EN 1
`define FRS_KS_XC_LD_SRC 2
`define FRS_KS_XC_UL_DST 3
`define FRS_KS_XC_LID 8:4
`define FRS_KS_XC_STEP 11:9
`define FRS_KS_XC_LD_ADDR 51:12
`define FRS_KS_XC_LD_AREA 54:52
`define FRS_KS_XC_LD_LIMB 65:55
`define FRS_KS_XC_LD_WM_EN 66
`define FRS_KS_XC_LD_WM_CLIENT 68:67
`define FRS_KS_XC_LD_WM_COUNT 92:69
`define FRS_KS_XC_UL_ADDR 132:93
`define FRS_KS_XC_UL_AREA 135:133
`define FRS_KS_XC_W 136

`define FRS_KS_DIR_FWD 1'b0
`define FRS_KS_DIR_INV 1'b1
`define FRS_KS_LD_MEM 1'b0
`define FRS_KS_LD_ACC 1'b1
`define FRS_KS_UL_MEM 1'b0
`define FRS_KS_UL_MAC 1'b1

// accumulator command
`define FRS_KS_MC_OP 0
`define FRS_KS_MC_SRC 1
`define FRS_KS_MC_FIRST 2
`define FRS_KS_MC_LAST 3
`define FRS_KS_MC_KIND 4
`define FRS_KS_MC_PART 5
`define FRS_KS_MC_LID 10:6
`define FRS_KS_MC_STEP 13:11
`define FRS_KS_MC_KEY0_ADDR 53:14
`define FRS_KS_MC_KEY1_ADDR 93:54
`define FRS_KS_MC_KEY0_LIMB 104:94
`define FRS_KS_MC_KEY1_LIMB 115:105
`define FRS_KS_MC_ADDR 155:116
`define FRS_KS_MC_LIMB 166:156
`define FRS_KS_MC_W 167

`define FRS_KS_MOP_RAISED 1'b0
`define FRS_KS_MOP_COMBINE 1'b1
`define FRS_KS_MSRC_XFORM 1'b0
`define FRS_KS_MSRC_DIRECT 1'b1
`define FRS_KS_KIND_P 1'b0
`define FRS_KS_KIND_Q 1'b1

// conversion command
`define FRS_KS_BC_S 3:0
`define FRS_KS_BC_T 8:4
`define FRS_KS_BC_SRC_LID 13:9
`define FRS_KS_BC_TGT_LID 18:14
`define FRS_KS_BC_SKIP_AT 23:19
`define FRS_KS_BC_SKIP_LEN 27:24
`define FRS_KS_BC_SRC_ADDR 67:28
`define FRS_KS_BC_SRC_LIMB 78:68
`define FRS_KS_BC_TGT_ADDR 118:79
`define FRS_KS_BC_MAT_BASE 128:119
`define FRS_KS_BC_WM_EN 129
`define FRS_KS_BC_WM_CLIENT 131:130
`define FRS_KS_BC_WM_COUNT 155:132
`define FRS_KS_BC_STEP 158:156
`define FRS_KS_BC_W 159

// limb record of the setup unit's limb table
`define FRS_KS_LR_Q 35:0
`define FRS_KS_LR_QINV 71:36
`define FRS_KS_LR_QINV40 111:72
`define FRS_KS_LR_SCALE 147:112
`define FRS_KS_LR_C1 183:148
`define FRS_KS_LR_C2 219:184
`define FRS_KS_LR_W 220

`endif
