+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_slots.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_slots_chk.sv
dv/unit/slots/frs_slots_tb.sv
