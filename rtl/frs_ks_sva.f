+incdir+rtl
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_ks_axi_chk.sv
rtl/sva/frs_ks_regs_chk.sv
rtl/sva/frs_ks_queue_chk.sv
rtl/sva/frs_ks_seq_chk.sv
rtl/sva/frs_ks_setup_chk.sv
rtl/sva/frs_ks_dma_rd_chk.sv
rtl/sva/frs_ks_dma_wr_chk.sv
rtl/sva/frs_ks_top_chk.sv
rtl/sva/frs_ks_xform_chk.sv
rtl/sva/frs_ks_xform_ctrl_chk.sv
rtl/sva/frs_ks_mac_chk.sv
rtl/sva/frs_ks_bconv_chk.sv
