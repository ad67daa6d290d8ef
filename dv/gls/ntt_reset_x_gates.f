+incdir+rtl
dv/gls/tb_ntt_reset_x.sv
dv/gls/frs_ntt_top_shell.sv
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
