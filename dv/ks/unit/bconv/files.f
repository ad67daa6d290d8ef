+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_ks_bconv.v
rtl/frs_ks_bconv_fetch.v
rtl/frs_ks_bconv_plan.v
rtl/frs_ks_bconv_lane.v
rtl/frs_ks_bconv_reduce.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ks_bconv_chk.sv
dv/ks/unit/bconv/tb_ks_bconv.sv
