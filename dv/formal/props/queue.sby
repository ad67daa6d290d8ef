[tasks]
depth2
depth4
reach

[options]
depth2: mode prove
depth2: depth 4
depth4: mode prove
depth4: depth 6
reach: mode cover
reach: depth 12
expect pass
reach: vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
depth2: read_slang frs_fifo.v frs_queue.v queue.sv --top queue_props -G DEPTH=2
depth4: read_slang frs_fifo.v frs_queue.v queue.sv --top queue_props -G DEPTH=4
reach: read_slang frs_fifo.v frs_queue.v queue.sv --top queue_props -G DEPTH=4
prep -top queue_props

[files]
../../../rtl/frs_defs.vh
../../../rtl/frs_fifo.v
../../../rtl/frs_queue.v
queue.sv
