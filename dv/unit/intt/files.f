+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_twiddle.v
rtl/frs_poly_buf.v
rtl/frs_intt_agen.v
rtl/frs_intt_bf.v
rtl/frs_intt_unload.v
rtl/frs_intt.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_poly_buf_chk.sv
rtl/sva/frs_intt_chk.sv
dv/unit/intt/tb_intt.sv
