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
reach: depth 8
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
equiv: read_slang -G LOG_N_MAX=12 -G NUM_LANES=4 frs_fifo.v cut_frs_ntt_load.v cut_frs_ntt_xform.v cut_frs_ntt_buf.v cut_frs_ntt_twiddle.v cut_frs_ntt_unload.v frs_ntt_core.v mutant.v m34.sv --top m34_miter
reach: read_slang -G LOG_N_MAX=12 -G NUM_LANES=4 frs_fifo.v cut_frs_ntt_load.v cut_frs_ntt_xform.v cut_frs_ntt_buf.v cut_frs_ntt_twiddle.v cut_frs_ntt_unload.v frs_ntt_core.v mutant.v m34.sv --top m34_miter
reset: read_slang -DOUTPUTS_ONLY -G LOG_N_MAX=12 -G NUM_LANES=4 frs_fifo.v cut_frs_ntt_load.v cut_frs_ntt_xform.v cut_frs_ntt_buf.v cut_frs_ntt_twiddle.v cut_frs_ntt_unload.v frs_ntt_core.v mutant.v m34.sv --top m34_miter
logic: read_slang -DOUTPUTS_ONLY -G LOG_N_MAX=12 -G NUM_LANES=4 frs_fifo.v cut_frs_ntt_load.v cut_frs_ntt_xform.v cut_frs_ntt_buf.v cut_frs_ntt_twiddle.v cut_frs_ntt_unload.v frs_ntt_core.v mutant.v m34.sv --top m34_miter
prep -top m34_miter
setundef -undriven -anyseq
setundef -zero -init -params
memory_map
opt_clean

[files]
frs_defs.vh
frs_ntt_defs.vh
frs_fifo.v
frs_ntt_core.v
m34.sv
state_frs_ntt_core.svh
cut_frs_ntt_core.svh
cut_frs_ntt_load.v
cut_frs_ntt_xform.v
cut_frs_ntt_buf.v
cut_frs_ntt_twiddle.v
cut_frs_ntt_unload.v
equiv: mutant.v mutant_m34.v
reach: mutant.v mutant_m34.v
reset: mutant.v mutant_core_reset.v
logic: mutant.v mutant_core_stop.v
