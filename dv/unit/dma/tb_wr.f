+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_32x46.v
rtl/frs_dma_wr.v
rtl/sva/frs_axi_chk.sv
rtl/sva/frs_dma_wr_chk.sv
dv/unit/dma/tb_axi_mem.sv
dv/unit/dma/tb_dma_wr.sv
