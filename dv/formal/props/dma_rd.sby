[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 20
reach: mode cover
reach: depth 40
expect pass
reach: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs.f dma_rd.sv --top dma_rd_props
prep -top dma_rd_props

[files]
rtl ../../../rtl
dma_rd.sv
