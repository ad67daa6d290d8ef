-f rtl/frs_ks.f
-f rtl/frs_ks_sva.f
rtl/frs_ram_macro.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
+incdir+dv/ks/top
dv/tb/frs_tb_pkg.sv
dv/tb/frs_tb_if.sv
dv/tb/frs_axil_if.sv
dv/tb/frs_axi_mem.sv
dv/tb/frs_env_pkg.sv
dv/ks/tb/frs_ks_mon.sv
dv/ks/tb/frs_ks_cover.sv
dv/ks/tb/frs_ks_env_pkg.sv
dv/ks/top/frs_ks_tests_pkg.sv
dv/ks/tb/tb_ks_top.sv
