+incdir+rtl
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_regs_chk.sv
rtl/sva/frs_queue_chk.sv
rtl/sva/frs_slots_chk.sv
rtl/sva/frs_derive_chk.sv
rtl/sva/frs_seq_chk.sv
rtl/sva/frs_axi_chk.sv
rtl/sva/frs_dma_rd_chk.sv
rtl/sva/frs_dma_wr_chk.sv
rtl/sva/frs_intt_chk.sv
rtl/sva/frs_poly_buf_chk.sv
rtl/sva/frs_garner_chk.sv
rtl/sva/frs_recon_chk.sv
rtl/sva/frs_packer_chk.sv
rtl/sva/frs_top_chk.sv
