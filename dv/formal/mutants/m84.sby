[tasks]
equiv
reach
reset
logic

[options]
equiv: mode prove
equiv: depth 2
equiv: expect pass
reach: mode cover
reach: depth 16
reach: expect pass
reset: mode prove
reset: depth 2
reset: expect fail
logic: mode prove
logic: depth 12
logic: expect fail
vcd off
timeout 1200

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang frs_ks_setup_fetch.v mutant.v m84.sv --top m84_miter
reach: read_slang frs_ks_setup_fetch.v mutant.v m84.sv --top m84_miter
reset: read_slang -DOUTPUTS_ONLY frs_ks_setup_fetch.v mutant.v m84.sv --top m84_miter
logic: read_slang -DOUTPUTS_ONLY frs_ks_setup_fetch.v mutant.v m84.sv --top m84_miter
prep -top m84_miter
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_ks_defs.vh
frs_ks_setup_fetch.v
m84.sv
state_frs_ks_setup_fetch.svh
equiv: mutant.v mutant_m84.v
reach: mutant.v mutant_m84.v
reset: mutant.v mutant_ks_fetch_reset.v
logic: mutant.v mutant_ks_fetch_count.v
