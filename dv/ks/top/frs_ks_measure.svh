    // The memory model offers a beat in the cycle after its due cycle, so both
    // latencies are set one below the figures' own (200 cycles from AR to the
    // first R beat, B 1 to 40 cycles after the last W beat of its burst).
    function void mem_measure();
      mem_slow();
      mem.rd_latency = 199;
      mem_long_b(0, 39);
      $display("MEASURE memory: R 200 cycles after AR, B 1 to 40 cycles after the last W beat, every ready and valid low on %0d%% of the cycles",
               mem.r_gap_pct);
    endfunction

    // butterfly utilization of one job on an idle block, the budget job by default
    task test_utilization();
      int log_n = plusarg_int("log_n", 16);
      int l = plusarg_int("l", 24);
      int k = plusarg_int("k", 8);
      int alpha = plusarg_int("alpha", 8);
      int target = plusarg_int("target_pct", 80);
      frs_ks_job job;
      int unsigned busy_before;
      int unsigned busy_after;
      int unsigned rd_beats;
      int unsigned wr_beats;
      int unsigned bconv;
      longint unsigned entry_cycle;
      longint unsigned span;
      real utilization;
      string steps = "";
      longint unsigned lane_want;
      mem_measure();
      use_snapshots = 0;
      job = fit_job(log_n, l, l, k, alpha);
      tb_check(job.log_n == log_n && job.l == l && job.k == k && job.alpha == alpha,
               $sformatf("the build cannot run logN %0d L %0d K %0d alpha %0d", log_n, l, k,
                         alpha));
      predict(job);
      reg_write(frs_ks_r_irq_enable(), 1);
      reg_read(frs_ks_r_perf_lane_busy(), busy_before);
      for (int s = 0; s < 8; s++)
        mon.step_cycles[s] = 0;
      mon.step_count_on = 1;
      submit(job);
      while (tb.irq !== 1'b1)
        @(posedge tb.clk);
      mon.step_count_on = 0;
      // irq follows the entry by a cycle
      entry_cycle = tb.cycle - 1;
      reg_read(frs_ks_r_perf_lane_busy(), busy_after);
      reg_read(frs_ks_r_perf_rd_beats(), rd_beats);
      reg_read(frs_ks_r_perf_wr_beats(), wr_beats);
      reg_read(frs_ks_r_perf_bconv_busy(), bconv);
      finish(job);
      reg_write(frs_ks_r_irq_enable(), 0);
      span = entry_cycle - job.submit_cycle + 1;
      utilization = 100.0 * real'(busy_after - busy_before) / real'(span);
      for (int s = 0; s < 5; s++)
        steps = {steps, $sformatf(" %0d:%0d", s, mon.step_cycles[s])};
      $display("MEASURE utilization %.1f%% (target %0d%%): logN %0d L %0d K %0d alpha %0d NUM_BF %0d, %0d lane-busy cycles in %0d cycles from SUBMIT to the completion entry",
               utilization, target, job.log_n, job.l, job.k, job.alpha, num_bf,
               busy_after - busy_before, span);
      $display("MEASURE cycles per sequencer step%s (step of the latest transform command)", steps);
      $display("MEASURE traffic: %0d R beats, %0d W beats, %0d conversion beats, %0d cycles in the completion entry",
               rd_beats, wr_beats, bconv, job.cpl_cycles);
      lane_want = lane_busy_cycles(job);
      tb_check(64'(busy_after - busy_before) == lane_want,
               $sformatf("PERF_LANE_BUSY rose by %0d, expected %0d for %0d transforms",
                         busy_after - busy_before, lane_want, transforms(job)));
      tb_check(utilization >= real'(target),
               $sformatf("butterfly utilization %.1f%% below %0d%%", utilization, target));
      free(job);
    endtask

    // setup cycles at L = 24 and K = 8 for every alpha, each job aborted at its first input read
    task test_setup_cycles();
      int log_n = min_int(plusarg_int("log_n", log_n_max), log_n_max);
      int l = min_int(plusarg_int("l", 24), l_max);
      int k = min_int(plusarg_int("k", 8), k_max);
      int limit = plusarg_int("limit", 50000);
      longint unsigned worst = 0;
      mem_measure();
      use_snapshots = 0;
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int alpha = 1; alpha <= k; alpha++) begin
        frs_ks_job job = new_job(log_n, l, l, k, alpha);
        longint unsigned taken;
        longint unsigned setup;
        int j;
        place_params(job, Q_MIXED, new_seed(job));
        job.in_addr = alloc(job.bytes(AREA_INPUT));
        job.key_addr = alloc(job.bytes(AREA_KEY));
        job.scr_addr = alloc(job.bytes(AREA_SCRATCH));
        job.out_addr = alloc(job.bytes(AREA_OUTPUT));
        frs_ks_m_fill_input(job.in_addr, job.prm_addr, log_n, l, FILL_RANDOM, new_seed(job));
        frs_ks_m_job_set(job.model, job.log_n, job.l, job.kl, job.k, job.alpha, job.tag,
                         job.in_addr, job.key_addr, job.prm_addr, job.scr_addr, job.out_addr);
        tb_check(frs_ks_m_job_validate(job.model) == 0, "setup job refused by the model");
        job.want_status = ST_OK;
        expect_abort(job);
        submit(job);
        j = job.mon % MON_JOBS;
        while (mon.first_in_cycle[j] == 0 && mon.active == job.mon)
          @(posedge tb.clk);
        // the job starts in the cycle after the SUBMIT write at the earliest
        setup = mon.first_in_cycle[j] - job.submit_cycle;
        abort_job(job, taken);
        finish(job, 0);
        tb_check(mon.first_in_cycle[j] != 0, $sformatf("alpha %0d: no read of the input", alpha));
        $display("MEASURE setup cycles %0d at logN %0d L %0d K %0d alpha %0d (limit %0d)", setup,
                 log_n, l, k, alpha, limit);
        if (setup > worst)
          worst = setup;
        tb_check(setup <= limit, $sformatf("alpha %0d: %0d setup cycles above %0d", alpha, setup,
                                           limit));
        forget(job);
        free(job);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      $display("MEASURE setup cycles at most %0d over alpha 1 to %0d (limit %0d)", worst, k, limit);
    endtask
