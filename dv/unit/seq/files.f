+incdir+rtl
rtl/frs_seq_xform.v
rtl/frs_seq_recon.v
rtl/frs_seq.v
rtl/sva/frs_seq_chk.sv
dv/unit/seq/tb_frs_seq.sv
