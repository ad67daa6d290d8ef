+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_fifo.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_ks_regs.v
rtl/frs_ks_queue.v
rtl/frs_ks_seq.v
rtl/frs_ks_seq_check.v
rtl/frs_ks_seq_xwalk.v
rtl/frs_ks_seq_xgen.v
rtl/frs_ks_seq_mgen.v
rtl/frs_ks_seq_bgen.v
rtl/frs_ks_setup.v
rtl/frs_ks_setup_fetch.v
rtl/frs_ks_setup_store.v
rtl/frs_ks_setup_prep.v
rtl/frs_ks_setup_items.v
rtl/frs_ks_setup_ring.v
rtl/frs_ks_setup_table.v
rtl/frs_ks_dma_rd.v
rtl/frs_ks_dma_wr.v
rtl/frs_ks_dma_rd_port.v
rtl/frs_ks_dma_wr_port.v
rtl/frs_ks_xform.v
rtl/frs_ks_xform_load.v
rtl/frs_ks_xform_ctrl.v
rtl/frs_ks_xform_lane.v
rtl/frs_ks_xform_buf.v
rtl/frs_ks_xform_unload.v
rtl/frs_ntt_addsub.v
rtl/frs_intt_agen.v
rtl/frs_ks_mac.v
rtl/frs_ks_mac_front.v
rtl/frs_ks_mac_lane.v
rtl/frs_ks_mac_load.v
rtl/frs_ks_bconv.v
rtl/frs_ks_bconv_fetch.v
rtl/frs_ks_bconv_plan.v
rtl/frs_ks_bconv_lane.v
rtl/frs_ks_bconv_reduce.v
rtl/frs_ks_top.v
