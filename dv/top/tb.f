-f rtl/frs.f
-f rtl/frs_sva.f
dv/tb/frs_tb_pkg.sv
dv/tb/frs_tb_if.sv
dv/tb/frs_axil_if.sv
dv/tb/frs_axi_mem.sv
dv/tb/frs_env_pkg.sv
dv/top/frs_stream_pkg.sv
dv/top/frs_tests_pkg.sv
dv/tb/frs_cover.sv
dv/tb/tb_top.sv
