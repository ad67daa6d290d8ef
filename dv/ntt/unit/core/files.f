+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ntt_twiddle.v
rtl/frs_ntt_unload.v
rtl/frs_ntt_addsub.v
rtl/frs_ntt_lane.v
rtl/frs_ntt_buf.v
rtl/frs_ntt_load.v
rtl/frs_ntt_xform.v
rtl/frs_ntt_core.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ntt_twiddle_chk.sv
rtl/sva/frs_ntt_unload_chk.sv
rtl/sva/frs_ntt_core_chk.sv
dv/ntt/unit/core/tb_ntt_core.sv
