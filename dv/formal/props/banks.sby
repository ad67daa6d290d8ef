[tasks]
n10_bf2
n10_bf4
n10_bf8
n16_bf2
n16_bf4
n16_bf8
reach

[options]
~reach: mode prove
~reach: depth 1
reach: mode cover
reach: depth 2
expect pass
reach: vcd off
timeout 300

[engines]
smtbmc bitwuzla

[script]
n10_bf2: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=10 -G NUM_BF=2 --blackboxed-module frs_ram_1r1w
n10_bf4: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=10 -G NUM_BF=4 --blackboxed-module frs_ram_1r1w
n10_bf8: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=10 -G NUM_BF=8 --blackboxed-module frs_ram_1r1w
n16_bf2: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=16 -G NUM_BF=2 --blackboxed-module frs_ram_1r1w
n16_bf4: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=16 -G NUM_BF=4 --blackboxed-module frs_ram_1r1w
n16_bf8: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=16 -G NUM_BF=8 --blackboxed-module frs_ram_1r1w
reach: read_slang -f rtl/frs.f banks.sv --top banks_props -G LOG_N_MAX=10 -G NUM_BF=8 --blackboxed-module frs_ram_1r1w
cutpoint -blackbox
prep -top banks_props

[files]
rtl ../../../rtl
banks.sv
