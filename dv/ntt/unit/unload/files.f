+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ntt_twiddle.v
rtl/frs_ntt_unload.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ntt_twiddle_chk.sv
rtl/sva/frs_ntt_unload_chk.sv
dv/ntt/unit/unload/tb_ntt_unload.sv
