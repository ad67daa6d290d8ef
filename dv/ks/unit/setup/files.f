+incdir+rtl
rtl/frs_ram_macro.v
rtl/frs_ram_1r1w.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ks_setup.v
rtl/frs_ks_setup_fetch.v
rtl/frs_ks_setup_store.v
rtl/frs_ks_setup_prep.v
rtl/frs_ks_setup_items.v
rtl/frs_ks_setup_ring.v
rtl/frs_ks_setup_table.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ks_setup_chk.sv
dv/ks/unit/setup/tb_ks_setup.sv
