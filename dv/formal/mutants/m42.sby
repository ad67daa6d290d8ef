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
logic: depth 4
logic: expect fail
vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang frs_ntt_seq.v mutant.v m42.sv --top m42_miter
reach: read_slang frs_ntt_seq.v mutant.v m42.sv --top m42_miter
reset: read_slang -DOUTPUTS_ONLY frs_ntt_seq.v mutant.v m42.sv --top m42_miter
logic: read_slang -DOUTPUTS_ONLY frs_ntt_seq.v mutant.v m42.sv --top m42_miter
prep -top m42_miter
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_ntt_defs.vh
frs_ntt_seq.v
m42.sv
state_frs_ntt_seq.svh
equiv: mutant.v mutant_m42.v
reach: mutant.v mutant_m42.v
reset: mutant.v mutant_seq_reset.v
logic: mutant.v mutant_seq_start.v
