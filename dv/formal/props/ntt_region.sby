[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 60
expect pass
reach: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs_ntt.f ntt_region.sv --top ntt_region_props --blackboxed-module frs_ntt_xform --blackboxed-module frs_ntt_twiddle --blackboxed-module frs_ntt_unload --blackboxed-module frs_ntt_buf
cutpoint -blackbox
prep -top ntt_region_props

[files]
rtl ../../../rtl
ntt_region.sv
