+incdir+rtl
rtl/frs_ks_seq.v
rtl/frs_ks_seq_check.v
rtl/frs_ks_seq_xwalk.v
rtl/frs_ks_seq_xgen.v
rtl/frs_ks_seq_mgen.v
rtl/frs_ks_seq_bgen.v
rtl/sva/frs_ks_seq_chk.sv
dv/ks/unit/seq/tb_ks_seq.sv
