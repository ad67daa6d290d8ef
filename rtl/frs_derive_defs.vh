`ifndef FRS_DERIVE_DEFS_VH
`define FRS_DERIVE_DEFS_VH

// exponentiation jobs
`define FRS_DV_JOB_PSI 2'd0
`define FRS_DV_JOB_HI 2'd1
`define FRS_DV_JOB_PAIR 2'd2

// operations on the free slots of the multiply lane
`define FRS_DV_AUX_NINV 2'd0
`define FRS_DV_AUX_PSI 2'd1
`define FRS_DV_AUX_PAIR 2'd2
`define FRS_DV_AUX_CHECK 2'd3

`endif
