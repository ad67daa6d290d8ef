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
reach: depth 20
reach: expect pass
reset: mode prove
reset: depth 2
reset: expect fail
logic: mode prove
logic: depth 8
logic: expect fail
vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang frs_derive_limb.v frs_mul36.v frs_ram_1r1w.v mutant.v m21.sv --top m21_miter
reach: read_slang frs_derive_limb.v frs_mul36.v frs_ram_1r1w.v mutant.v m21.sv --top m21_miter
reset: read_slang -DOUTPUTS_ONLY frs_derive_limb.v frs_mul36.v frs_ram_1r1w.v mutant.v m21.sv --top m21_miter
logic: read_slang -DOUTPUTS_ONLY frs_derive_limb.v frs_mul36.v frs_ram_1r1w.v mutant.v m21.sv --top m21_miter
prep -top m21_miter
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_defs.vh
frs_derive_limb.v
frs_mul36.v
frs_ram_1r1w.v
m21.sv
state_frs_derive_limb.svh
equiv: mutant.v mutant_m21.v
reach: mutant.v mutant_m21.v
reset: mutant.v mutant_limb_reset.v
logic: mutant.v mutant_limb_data.v
