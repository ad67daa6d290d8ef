+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ntt_addsub.v
rtl/frs_intt_agen.v
rtl/frs_ks_xform.v
rtl/frs_ks_xform_load.v
rtl/frs_ks_xform_ctrl.v
rtl/frs_ks_xform_lane.v
rtl/frs_ks_xform_buf.v
rtl/frs_ks_xform_unload.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ks_xform_chk.sv
rtl/sva/frs_ks_xform_ctrl_chk.sv
dv/ks/unit/xform/tb_ks_xform.sv
