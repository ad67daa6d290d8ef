+incdir+rtl
rtl/frs_ram_macro.v
rtl/frs_ram_1r1w.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ntt_setup_check.v
rtl/frs_ntt_setup_table.v
rtl/frs_ntt_setup.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ntt_setup_chk.sv
rtl/sva/frs_ntt_setup_check_chk.sv
rtl/sva/frs_ntt_setup_table_chk.sv
dv/ntt/unit/setup/tb_ntt_setup.sv
