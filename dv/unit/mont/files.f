+incdir+rtl
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/sva/frs_mont_mul_chk.sv
dv/unit/mont/tb_mont_mul.sv
