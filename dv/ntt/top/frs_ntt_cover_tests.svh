    // ABORT one cycle later each time, so that it lands in every cycle of
    // validation, in the cycle of the setup pulse and early in the check phase
    task test_abort_sweep();
      int last = plusarg_int("abort_delay_max", 15);
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      for (int delay = 0; delay <= last; delay++) begin
        abort_early(0, delay);
        abort_early(1, delay);
      end
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);
    endtask

    // parameter arrays that cross a 4 KiB page, so that the read engine ends
    // a burst at the page and goes on in the next
    task test_param_page();
      int limbs[2] = '{3, 36};
      int before_end[2] = '{32, 64};
      foreach (limbs[i]) begin
        frs_ntt_job job = make_job(i[0], 10, limbs[i]);
        longint unsigned prm = alloc(64'd8192) + 64'd4096 - longint'(before_end[i]);
        for (int k = 0; k < 2 * limbs[i]; k++)
          frs_mem_wr64(prm + 8 * longint'(k), frs_mem_rd64(job.prm + 8 * longint'(k)));
        job.prm = prm;
        run_job(job);
        tb_check(mon_count("prm", job.mon) == longint'((limbs[i] + 1) / 2),
                 $sformatf("%s: %0d parameter beats, expected %0d", job.describe(),
                           mon_count("prm", job.mon), (limbs[i] + 1) / 2));
        free(job);
      end
    endtask
