+incdir+rtl
rtl/frs_mul36.v
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_derive_limb.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
dv/unit/derive/tb_derive_limb.sv
