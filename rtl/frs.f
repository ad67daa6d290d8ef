+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_regs.v
rtl/frs_queue.v
rtl/frs_slots.v
rtl/frs_derive.v
rtl/frs_derive_exp.v
rtl/frs_derive_feed.v
rtl/frs_derive_limb.v
rtl/frs_seq.v
rtl/frs_seq_xform.v
rtl/frs_seq_recon.v
rtl/frs_dma_rd.v
rtl/frs_dma_wr.v
rtl/frs_intt.v
rtl/frs_intt_agen.v
rtl/frs_intt_bf.v
rtl/frs_intt_unload.v
rtl/frs_poly_buf.v
rtl/frs_twiddle.v
rtl/frs_garner.v
rtl/frs_garner_lane.v
rtl/frs_recon.v
rtl/frs_recon_lane.v
rtl/frs_packer.v
rtl/frs_top.v
