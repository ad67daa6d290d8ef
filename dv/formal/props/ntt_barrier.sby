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
read_slang -f rtl/frs_ntt.f ntt_barrier.sv --top ntt_barrier_props --blackboxed-module frs_ntt_setup --blackboxed-module frs_ntt_dma_rd --blackboxed-module frs_ntt_dma_wr --blackboxed-module frs_ntt_core
cutpoint -blackbox
prep -top ntt_barrier_props

[files]
rtl ../../../rtl
ntt_barrier.sv
ntt_top_inst.svh
