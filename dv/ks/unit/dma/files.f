+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_32x46.v
rtl/frs_ks_dma_rd_port.v
rtl/frs_ks_dma_rd.v
rtl/frs_ks_dma_wr_port.v
rtl/frs_ks_dma_wr.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_ks_dma_rd_chk.sv
rtl/sva/frs_ks_dma_wr_chk.sv
rtl/sva/frs_ks_axi_chk.sv
dv/ks/unit/dma/tb_ks_axi_mem.sv
dv/ks/unit/dma/tb_ks_dma_rd.sv
dv/ks/unit/dma/tb_ks_dma_wr.sv
dv/ks/unit/dma/tb_ks_dma_pair.sv
