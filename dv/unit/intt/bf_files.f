+incdir+rtl
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_intt_bf.v
rtl/sva/frs_mont_mul_chk.sv
dv/unit/intt/tb_intt_bf.sv
