[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 40
expect pass
reach: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs.f dma_wr.sv --top dma_wr_props --blackboxed-module frs_ram_1r1w
cutpoint -blackbox
prep -top dma_wr_props

[files]
rtl ../../../rtl
dma_wr.sv
