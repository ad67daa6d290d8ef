+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ks_mac.v
rtl/frs_ks_mac_front.v
rtl/frs_ks_mac_lane.v
rtl/frs_ks_mac_load.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ks_mac_chk.sv
dv/ks/unit/mac/tb_ks_mac.sv
