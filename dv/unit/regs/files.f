+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ram_1r1w.v
rtl/frs_queue.v
rtl/frs_slots.v
rtl/frs_regs.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_queue_chk.sv
rtl/sva/frs_slots_chk.sv
rtl/sva/frs_regs_chk.sv
dv/unit/regs/frs_regs_pkg.sv
dv/unit/regs/frs_regs_tb.sv
