-f rtl/frs_ntt.f
-f rtl/frs_ntt_sva.f
+incdir+dv/ntt/top
dv/tb/frs_tb_pkg.sv
dv/tb/frs_tb_if.sv
dv/tb/frs_axil_if.sv
dv/tb/frs_axi_mem.sv
dv/tb/frs_env_pkg.sv
dv/ntt/tb/frs_ntt_mon.sv
dv/ntt/tb/frs_ntt_cover.sv
dv/ntt/tb/frs_ntt_env_pkg.sv
dv/ntt/top/frs_ntt_tests_pkg.sv
dv/ntt/tb/tb_ntt_top.sv
