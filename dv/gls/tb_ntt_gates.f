+incdir+rtl
dv/tb/frs_tb_pkg.sv
dv/tb/frs_tb_if.sv
dv/tb/frs_axil_if.sv
dv/tb/frs_axi_mem.sv
dv/tb/frs_env_pkg.sv
dv/ntt/tb/frs_ntt_mon.sv
dv/ntt/tb/frs_ntt_env_pkg.sv
dv/ntt/top/frs_ntt_tests_pkg.sv
dv/ntt/tb/tb_ntt_top.sv
dv/gls/frs_ntt_top_shell.sv
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
