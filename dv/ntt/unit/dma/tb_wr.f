+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
rtl/frs_ntt_dma_wr.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_ntt_dma_wr_chk.sv
dv/unit/dma/tb_axi_mem.sv
dv/ntt/unit/dma/tb_ntt_dma_wr.sv
