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
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/frs_ntt.f ntt_queue.sv --top ntt_queue_props
prep -top ntt_queue_props

[files]
rtl ../../../rtl
ntt_queue.sv
