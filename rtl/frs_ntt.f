+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ntt_regs.v
rtl/frs_ntt_queue.v
rtl/frs_ntt_seq.v
rtl/frs_ntt_setup.v
rtl/frs_ntt_setup_check.v
rtl/frs_ntt_setup_table.v
rtl/frs_ntt_dma_rd.v
rtl/frs_ntt_dma_wr.v
rtl/frs_ntt_core.v
rtl/frs_ntt_load.v
rtl/frs_ntt_xform.v
rtl/frs_ntt_addsub.v
rtl/frs_ntt_lane.v
rtl/frs_ntt_buf.v
rtl/frs_ntt_twiddle.v
rtl/frs_ntt_unload.v
rtl/frs_ntt_top.v
