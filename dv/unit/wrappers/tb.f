+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
dv/unit/wrappers/tb_wrappers.sv
