[tasks]
equiv
reset
logic

[options]
equiv: mode prove
equiv: depth 2
equiv: expect pass
reset: mode prove
reset: depth 2
reset: expect fail
logic: mode prove
logic: depth 6
logic: expect fail
vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang frs_derive.v frs_derive_limb.v frs_derive_feed.v frs_derive_exp.v frs_mont_mul.v frs_mul36.v frs_fifo.v frs_ram_1r1w.v mutant.v m08.sv --top m08_miter
reset: read_slang -DOUTPUTS_ONLY frs_derive.v frs_derive_limb.v frs_derive_feed.v frs_derive_exp.v frs_mont_mul.v frs_mul36.v frs_fifo.v frs_ram_1r1w.v mutant.v m08.sv --top m08_miter
logic: read_slang -DOUTPUTS_ONLY frs_derive.v frs_derive_limb.v frs_derive_feed.v frs_derive_exp.v frs_mont_mul.v frs_mul36.v frs_fifo.v frs_ram_1r1w.v mutant.v m08.sv --top m08_miter
prep -top m08_miter
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_defs.vh
frs_derive_defs.vh
frs_derive.v
frs_derive_limb.v
frs_derive_feed.v
frs_derive_exp.v
frs_mont_mul.v
frs_mul36.v
frs_fifo.v
frs_ram_1r1w.v
m08.sv
state_frs_derive.svh
equiv: mutant.v mutant_m08.v
reset: mutant.v mutant_m17.v
logic: mutant.v mutant_derive_logn.v
