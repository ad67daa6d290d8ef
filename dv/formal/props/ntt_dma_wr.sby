[tasks]
lanes4
lanes16
reach

[options]
lanes4: mode prove
lanes4: depth 3
lanes16: mode prove
lanes16: depth 3
reach: mode cover
reach: depth 24
expect pass
reach: vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
lanes4: read_slang -f rtl/frs_ntt.f ntt_dma_wr.sv --top ntt_dma_wr_props -G NUM_LANES=4 -G DRAIN=64 --blackboxed-module frs_ram_1r1w
lanes16: read_slang -f rtl/frs_ntt.f ntt_dma_wr.sv --top ntt_dma_wr_props -G NUM_LANES=16 -G DRAIN=16 --blackboxed-module frs_ram_1r1w
reach: read_slang -f rtl/frs_ntt.f ntt_dma_wr.sv --top ntt_dma_wr_props -G NUM_LANES=16 -G DRAIN=16 --blackboxed-module frs_ram_1r1w
cutpoint -blackbox
prep -top ntt_dma_wr_props

[files]
rtl ../../../rtl
ntt_dma_wr.sv
