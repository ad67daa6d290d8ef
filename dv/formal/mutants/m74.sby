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
reach: depth 40
reach: expect pass
reset: mode prove
reset: depth 2
reset: expect fail
logic: mode prove
logic: depth 20
logic: expect fail
vcd off
timeout 1200

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang frs_ks_seq.v frs_ks_seq_check.v frs_ks_seq_xwalk.v frs_ks_seq_xgen.v frs_ks_seq_mgen.v frs_ks_seq_bgen.v mutant.v m74.sv --top m74_miter
reach: read_slang frs_ks_seq.v frs_ks_seq_check.v frs_ks_seq_xwalk.v frs_ks_seq_xgen.v frs_ks_seq_mgen.v frs_ks_seq_bgen.v mutant.v m74.sv --top m74_miter
reset: read_slang -DOUTPUTS_ONLY frs_ks_seq.v frs_ks_seq_check.v frs_ks_seq_xwalk.v frs_ks_seq_xgen.v frs_ks_seq_mgen.v frs_ks_seq_bgen.v mutant.v m74.sv --top m74_miter
logic: read_slang -DOUTPUTS_ONLY frs_ks_seq.v frs_ks_seq_check.v frs_ks_seq_xwalk.v frs_ks_seq_xgen.v frs_ks_seq_mgen.v frs_ks_seq_bgen.v mutant.v m74.sv --top m74_miter
prep -top m74_miter
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_ks_defs.vh
frs_ks_seq.v
frs_ks_seq_check.v
frs_ks_seq_xwalk.v
frs_ks_seq_xgen.v
frs_ks_seq_mgen.v
frs_ks_seq_bgen.v
m74.sv
state_frs_ks_seq.svh
equiv: mutant.v mutant_m74.v
reach: mutant.v mutant_m74.v
reset: mutant.v mutant_ks_seq_reset.v
logic: mutant.v mutant_ks_check_md.v
