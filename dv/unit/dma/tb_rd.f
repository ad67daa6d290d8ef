+incdir+rtl
rtl/frs_fifo.v
rtl/frs_dma_rd.v
rtl/sva/frs_axi_chk.sv
rtl/sva/frs_dma_rd_chk.sv
dv/unit/dma/tb_axi_mem.sv
dv/unit/dma/tb_dma_rd.sv
