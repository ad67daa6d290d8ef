+incdir+rtl
rtl/frs_fifo.v
rtl/frs_ks_regs.v
rtl/frs_ks_queue.v
rtl/sva/frs_fifo_chk.sv
rtl/sva/frs_ks_regs_chk.sv
rtl/sva/frs_ks_queue_chk.sv
dv/ks/unit/regs/tb_ks_regs.sv
