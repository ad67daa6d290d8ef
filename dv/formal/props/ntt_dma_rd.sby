[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 24
expect pass
reach: vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs_ntt.f ntt_dma_rd.sv --top ntt_dma_rd_props --blackboxed-module frs_ram_1r1w
cutpoint -blackbox
prep -top ntt_dma_rd_props

[files]
rtl ../../../rtl
ntt_dma_rd.sv
