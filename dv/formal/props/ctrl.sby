[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24
expect pass
reach: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs.f ctrl.sv --top ctrl_props --blackboxed-module frs_derive --blackboxed-module frs_dma_rd --blackboxed-module frs_dma_wr --blackboxed-module frs_intt --blackboxed-module frs_garner --blackboxed-module frs_recon --blackboxed-module frs_packer --blackboxed-module frs_seq_xform --blackboxed-module frs_seq_recon --blackboxed-module frs_ram_1r1w
cutpoint -blackbox
prep -top ctrl_props

[files]
rtl ../../../rtl
ctrl.sv
