+incdir+rtl
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ntt_axi_chk.sv
rtl/sva/frs_ntt_regs_chk.sv
rtl/sva/frs_ntt_seq_chk.sv
rtl/sva/frs_ntt_setup_chk.sv
rtl/sva/frs_ntt_setup_check_chk.sv
rtl/sva/frs_ntt_setup_table_chk.sv
rtl/sva/frs_ntt_dma_rd_chk.sv
rtl/sva/frs_ntt_dma_wr_chk.sv
rtl/sva/frs_ntt_core_chk.sv
rtl/sva/frs_ntt_twiddle_chk.sv
rtl/sva/frs_ntt_unload_chk.sv
rtl/sva/frs_ntt_top_chk.sv
