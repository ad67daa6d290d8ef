`ifndef FRS_DEFS_VH
`define FRS_DEFS_VH

// datapath widths
`define FRS_RES_W 36
`define FRS_WORD_W 64
`define FRS_PROD_W 72
`define FRS_K_W 37
`define FRS_GARNER_A_W 38
// the Garner multipliers form m q over one more stage than the butterflies'
`define FRS_GARNER_MQ_SPLIT 1
`define FRS_CONST_W 40

// fixed block sizes
`define FRS_LANES 16
`define FRS_LANES_LOG 4
`define FRS_TILE 256
`define FRS_TILE_LOG 8
`define FRS_GROUPS 16
`define FRS_QUEUE_DEPTH 16
`define FRS_QUEUE_CNT_W 5
`define FRS_NUM_SLOTS 4
`define FRS_SLOT_W 2
`define FRS_LOCK_W 5
`define FRS_MAX_WORDS 14
`define FRS_WORDS_W 4

// pipeline latencies shared across units
`define FRS_MUL36_LAT 3
`define FRS_MONT_LAT 12
`define FRS_CONST_RD_LAT 2
`define FRS_DIG_RD_LAT 2

// bus widths
`define FRS_AXI_DW 256
`define FRS_AXI_AW 40
`define FRS_AXI_LEN_W 8
`define FRS_AXIL_AW 12
`define FRS_AXIL_DW 32
`define FRS_BEAT_WORDS 4
`define FRS_BURST_MAX 16
`define FRS_RD_OUTSTANDING 16
`define FRS_WR_OUTSTANDING 8

// job fields
`define FRS_TAG_W 16
`define FRS_GEN_W 16
`define FRS_LOGN_W 5
`define FRS_LVL_W 5
`define FRS_CYC_W 32
`define FRS_STATUS_W 8

// job descriptor, as held in the job queue
`define FRS_D_TAG_LSB 0
`define FRS_D_SLOT_LSB 16
`define FRS_D_LOGN_LSB 18
`define FRS_D_LVL_LSB 23
`define FRS_D_COEF_BIT 28
`define FRS_D_IN_LSB 29
`define FRS_D_SCR_LSB 69
`define FRS_D_OUT_LSB 109
`define FRS_D_ADMIT_BIT 149
`define FRS_D_GEN_LSB 150
`define FRS_DESC_W 166

// completion entry, as held in the completion queue
`define FRS_C_TAG_LSB 0
`define FRS_C_STATUS_LSB 16
`define FRS_C_CHAN_BIT 24
`define FRS_C_RESP_LSB 25
`define FRS_C_GEN_LSB 27
`define FRS_C_SLOT_LSB 43
`define FRS_C_CYC_LSB 45
`define FRS_CPL_W 77

// job status codes
`define FRS_ST_OK 8'd0
`define FRS_ST_BAD_JOB 8'd1
`define FRS_ST_SLOT_INVALID 8'd2
`define FRS_ST_INPUT_RANGE 8'd3
`define FRS_ST_BUS_ERROR 8'd4
`define FRS_ST_ABORTED 8'd5

// bus error detail
`define FRS_CHAN_R 1'b0
`define FRS_CHAN_B 1'b1
`define FRS_RESP_OKAY 2'd0
`define FRS_RESP_SLVERR 2'd2
`define FRS_RESP_DECERR 2'd3

// slot states
`define FRS_SLOT_INVALID 2'd0
`define FRS_SLOT_PENDING 2'd1
`define FRS_SLOT_DERIVING 2'd2
`define FRS_SLOT_VALID 2'd3

// commit failure codes
`define FRS_FAIL_NONE 4'd0
`define FRS_FAIL_LOGN 4'd1
`define FRS_FAIL_LEVEL 4'd2
`define FRS_FAIL_MOD_RANGE 4'd3
`define FRS_FAIL_MOD_CONGRUENCE 4'd4
`define FRS_FAIL_ROOT 4'd5
`define FRS_FAIL_DUPLICATE 4'd6
`define FRS_FAIL_INVERSE 4'd7
`define FRS_FAIL_W 4

// slot constant RAM layout
`define FRS_CR_PER_LIMB 16
`define FRS_CR_PER_LIMB_LOG 4
`define FRS_CR_Q 4'd0
`define FRS_CR_QINV 4'd1
`define FRS_CR_R2 4'd2
`define FRS_CR_ONE 4'd3
`define FRS_CR_PSI_INV 4'd4
`define FRS_CR_PSI_INV_HI 4'd5
`define FRS_CR_NINV 4'd6
`define FRS_CR_LAST_TW 4'd7
`define FRS_CR_K 4'd8
`define FRS_CR_QBITS 4'd9
`define FRS_CR_INV_BASE(lmax) ((lmax) * 16)
`define FRS_CR_PROD_BASE(lmax) ((lmax) * 16 + ((lmax) * ((lmax) - 1)) / 2)
`define FRS_CR_DEPTH(lmax) ((lmax) * 16 + ((lmax) * ((lmax) - 1)) / 2 + ((lmax) * ((lmax) + 1)) / 2)

// shadow window, word index within a slot's 512-byte window
`define FRS_SH_CFG 7'd0
`define FRS_SH_LIMB_BASE 7'd32
`define FRS_SH_Q_LO 2'd0
`define FRS_SH_Q_HI 2'd1
`define FRS_SH_PSI_LO 2'd2
`define FRS_SH_PSI_HI 2'd3

// register offsets
`define FRS_R_ID 12'h000
`define FRS_R_VERSION 12'h004
`define FRS_R_BUILD 12'h008
`define FRS_R_JOB_CFG 12'h020
`define FRS_R_JOB_TAG 12'h024
`define FRS_R_JOB_IN_LO 12'h028
`define FRS_R_JOB_IN_HI 12'h02C
`define FRS_R_JOB_SCR_LO 12'h030
`define FRS_R_JOB_SCR_HI 12'h034
`define FRS_R_JOB_OUT_LO 12'h038
`define FRS_R_JOB_OUT_HI 12'h03C
`define FRS_R_SUBMIT 12'h040
`define FRS_R_ABORT 12'h044
`define FRS_R_QUEUE_STATUS 12'h048
`define FRS_R_CPL_INFO 12'h050
`define FRS_R_CPL_GEN 12'h054
`define FRS_R_CPL_CYCLES 12'h058
`define FRS_R_CPL_POP 12'h05C
`define FRS_R_IRQ_STATUS 12'h060
`define FRS_R_IRQ_ENABLE 12'h064
`define FRS_R_PERF_XFORM 12'h070
`define FRS_R_PERF_BFLY 12'h074
`define FRS_R_PERF_RECON 12'h078
`define FRS_R_SLOT_BASE 12'h080
`define FRS_R_SLOT_STRIDE 12'h010
`define FRS_R_SLOT_STATUS 4'h0
`define FRS_R_SLOT_FAIL 4'h4
`define FRS_R_SLOT_INFO 4'h8
`define FRS_R_COMMIT 12'h0C0
`define FRS_R_SHADOW_BASE 12'h800
`define FRS_R_SHADOW_STRIDE 12'h200

// register fields
`define FRS_F_CFG_SLOT_LSB 0
`define FRS_F_CFG_LOGN_LSB 4
`define FRS_F_CFG_LVL_LSB 12
`define FRS_F_CFG_COEF_BIT 20
`define FRS_F_SH_LOGN_LSB 0
`define FRS_F_SH_LVL_LSB 8
`define FRS_F_SH_SIGNED_BIT 16
`define FRS_F_QS_JOBS_LSB 0
`define FRS_F_QS_CPL_LSB 8
`define FRS_F_QS_BUSY_BIT 16
`define FRS_F_CPL_STATUS_LSB 16
`define FRS_F_CPL_CHAN_BIT 24
`define FRS_F_CPL_RESP_LSB 25
`define FRS_F_CPL_VALID_BIT 31
`define FRS_F_CPL_SLOT_LSB 16
`define FRS_F_SS_LOCK_LSB 4
`define FRS_F_SS_GEN_LSB 16
`define FRS_F_SF_LIMB_LSB 8
`define FRS_F_HI_BIG_BIT 4

`define FRS_ID_VALUE 32'h4652_5343
`define FRS_VERSION_VALUE 32'h0001_0000

// interrupt causes
`define FRS_IRQ_CPL 0
`define FRS_IRQ_COMMIT 1
`define FRS_IRQ_W 2

// dma read destinations
`define FRS_DEST_POLY 1'b0
`define FRS_DEST_TILE 1'b1

// dma write sources
`define FRS_SRC_UNLOAD 1'b0
`define FRS_SRC_PACKER 1'b1

`endif
