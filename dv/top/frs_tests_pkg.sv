package frs_tests_pkg;
  import frs_tb_pkg::*;
  import frs_env_pkg::*;

  class frs_top_tests extends frs_env;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 int log_n_max, int l_max, int num_bf);
      super.new(tb, axil_bus, mem, log_n_max, l_max, num_bf);
    endfunction

    // test helpers

    function int new_params(int log_n, int lvl, int is_signed, int sizes, int seed);
      int params = frs_m_params_new(log_n, lvl, is_signed, sizes, seed);
      if (params < 0)
        tb_fail($sformatf("the model could not make parameters logN %0d L %0d", log_n, lvl));
      return params;
    endfunction

    function int min_int(int a, int b);
      return a < b ? a : b;
    endfunction

    function real ratio(longint unsigned num, longint unsigned den);
      return den == 0 ? 0.0 : real'(num) / real'(den);
    endfunction

    task check_recon_rate(frs_job job);
      real per_coef = ratio(job.perf_recon, job.n());
      $display("MEASURE recon N=%0d L=%0d PERF_RECON=%0d cycles_per_coef=%.3f target<=%0d", job.n(),
               job.lvl, job.perf_recon, per_coef, job.lvl);
      tb_check(job.perf_recon > 0 && per_coef <= real'(job.lvl),
               $sformatf("reconstruction at N=%0d L=%0d takes %.3f cycles per coefficient, above L",
                         job.n(), job.lvl, per_coef));
    endtask

    task report_utilization(frs_job job, bit enforce);
      real utilization = ratio(job.perf_bfly, longint'(num_bf) * job.perf_xform);
      longint unsigned expected = (job.n() / 2) * longint'(job.log_n) * longint'(job.lvl);
      $display("MEASURE utilization N=%0d L=%0d NUM_BF=%0d PERF_BFLY=%0d PERF_XFORM=%0d utilization=%.4f",
               job.n(), job.lvl, num_bf, job.perf_bfly, job.perf_xform, utilization);
      tb_check(64'(job.perf_bfly) == expected,
               $sformatf("PERF_BFLY %0d, expected %0d butterflies for N=%0d L=%0d", job.perf_bfly,
                         expected, job.n(), job.lvl));
      if (enforce)
        tb_check(utilization >= 0.85,
                 $sformatf("butterfly utilization %.4f below 0.85", utilization));
    endtask

    // NTT-domain job at N = 2^10, L = 3, signed
    task test_ntt_n10_l3_signed();
      int params = new_params(10, 3, 1, SIZES_MIXED, 1);
      frs_job job;
      check_identity();
      setup_slot(0, params);
      job = make_job(params, 0, 3, 0, PAT_RANDOM, 11);
      run_timed_job(job);
      check_perf_timing(job);
    endtask

    // coefficient-domain input, at L_s and below it
    task test_coef_domain();
      int params = new_params(10, min_int(4, l_max), 1, SIZES_MIXED, 2);
      frs_job job;
      setup_slot(1, params);
      job = make_job(params, 1, min_int(4, l_max), 1, PAT_RANDOM, 12);
      run_job(job);
      job = make_job(params, 1, min_int(3, l_max), 1, PAT_SMALL, 13);
      run_job(job);
    endtask

    // unsigned output, NTT-domain and coefficient-domain
    task test_unsigned();
      int params = new_params(min_int(11, log_n_max), min_int(5, l_max), 0, SIZES_LARGE, 3);
      frs_job job;
      setup_slot(2, params);
      job = make_job(params, 2, min_int(5, l_max), 0, PAT_RANDOM, 14);
      run_job(job);
      job = make_job(params, 2, min_int(5, l_max), 1, PAT_EXTREME, 15);
      run_job(job);
    endtask

    // L = 1: x_0 runs through (q_0-1)/2, (q_0+1)/2 and q_0-1, signed and unsigned
    task test_l1();
      int p_signed = new_params(10, 1, 1, SIZES_MIXED, 4);
      int p_unsigned = new_params(10, 1, 0, SIZES_MIXED, 5);
      int p_wide = new_params(10, min_int(3, l_max), 1, SIZES_SMALL, 6);
      frs_job job;
      setup_slot(0, p_signed);
      setup_slot(1, p_unsigned);
      setup_slot(2, p_wide);
      job = make_job(p_signed, 0, 1, 0, PAT_EXTREME, 16);
      run_job(job);
      job = make_job(p_unsigned, 1, 1, 0, PAT_EXTREME, 17);
      run_job(job);
      job = make_job(p_signed, 0, 1, 1, PAT_EXTREME, 18);
      run_job(job);
      job = make_job(p_wide, 2, 1, 0, PAT_EXTREME, 19);
      run_job(job);
    endtask

    // L = L_MAX at N = 2^12
    task test_lmax_n12();
      int params = new_params(min_int(12, log_n_max), l_max, 1, SIZES_MIXED, 7);
      frs_job job;
      setup_slot(3, params);
      job = make_job(params, 3, l_max, 0, PAT_RANDOM, 20);
      run_job(job);
    endtask

    // one NTT-domain job at every log N of the build, L = 1 and 2
    task test_log_n_sweep();
      for (int log_n = 10; log_n <= log_n_max; log_n++) begin
        int lvl = min_int(log_n < 13 ? 2 : 1, l_max);
        int params = new_params(log_n, lvl, log_n % 2, SIZES_MIXED, 40 + log_n);
        frs_job job;
        setup_slot(log_n % 4, params);
        job = make_job(params, log_n % 4, lvl, 0, PAT_RANDOM, 60 + log_n);
        run_job(job);
      end
    endtask

    // every residue q_i - 1, so X = -1, at L = 24 signed
    task test_minus_one();
      int lvl = min_int(24, l_max);
      int params = new_params(10, lvl, 1, SIZES_LARGE, 8);
      frs_job job;
      setup_slot(0, params);
      job = make_job(params, 0, lvl, 0, PAT_MINUS_ONE, 21);
      run_job(job);
      check_recon_rate(job);
      job = make_job(params, 0, lvl, 1, PAT_MINUS_ONE, 22);
      run_job(job);
      check_recon_rate(job);
    endtask

    // coefficients at +-(Q-1)/2 and their neighbours
    task test_half_q();
      int lvl = min_int(24, l_max);
      int p_signed = new_params(10, lvl, 1, SIZES_MIXED, 9);
      int p_unsigned = new_params(10, lvl, 0, SIZES_LARGE, 10);
      frs_job job;
      setup_slot(0, p_signed);
      setup_slot(1, p_unsigned);
      job = make_job(p_signed, 0, lvl, 0, PAT_EXTREME, 23);
      run_job(job);
      job = make_job(p_unsigned, 1, lvl, 0, PAT_EXTREME, 24);
      run_job(job);
    endtask

    // back-to-back jobs on different slots with different N, L and modes
    task test_back_to_back();
      int params[4];
      frs_job jobs[$];
      int unsigned status;
      params[0] = new_params(10, min_int(3, l_max), 1, SIZES_MIXED, 31);
      params[1] = new_params(min_int(11, log_n_max), min_int(5, l_max), 0, SIZES_LARGE, 32);
      params[2] = new_params(min_int(12, log_n_max), 2, 1, SIZES_SMALL, 33);
      params[3] = new_params(10, min_int(8, l_max), 0, SIZES_MIXED, 34);
      for (int s = 0; s < 4; s++)
        setup_slot(s, params[s]);
      jobs.push_back(make_job(params[0], 0, min_int(3, l_max), 0, PAT_RANDOM, 41));
      jobs.push_back(make_job(params[1], 1, min_int(5, l_max), 1, PAT_RANDOM, 42));
      jobs.push_back(make_job(params[2], 2, 2, 0, PAT_EXTREME, 43));
      jobs.push_back(make_job(params[3], 3, min_int(6, l_max), 0, PAT_RANDOM, 44));
      jobs.push_back(make_job(params[0], 0, 2, 1, PAT_SMALL, 45));
      jobs.push_back(make_job(params[1], 1, min_int(4, l_max), 0, PAT_EXTREME, 46));
      jobs.push_back(make_job(params[3], 3, 1, 1, PAT_EXTREME, 47));
      foreach (jobs[i])
        submit(jobs[i]);
      reg_read(frs_r_queue_status(), status);
      tb_check(frs_f_qs_jobs(status) + frs_f_qs_cpl(status) + frs_f_qs_busy(status) >= 2,
               $sformatf("QUEUE_STATUS %h right after seven submissions", status));
      foreach (jobs[i])
        finish_job(jobs[i], frs_c_st_ok(), 0);
      reg_read(frs_r_queue_status(), status);
      tb_check(status == 0, $sformatf("QUEUE_STATUS %h after every job finished", status));
      for (int s = 0; s < 4; s++) begin
        reg_read(frs_r_slot_status(s), status);
        tb_check(frs_f_ss_lock(status) == 0, $sformatf("slot %0d lock %0d when idle", s,
                                                       frs_f_ss_lock(status)));
      end
    endtask

    // a job's cycle count with commits running on other slots, against the
    // same job alone (within 2%)
    task test_commit_during_job();
      int job_params = new_params(min_int(12, log_n_max), min_int(8, l_max), 1, SIZES_MIXED, 51);
      int commit_params[4];
      frs_job job;
      int unsigned alone;
      int unsigned status;
      longint unsigned commit_start[4];
      longint unsigned commit_end[4];
      bit settled[4];
      int overlapped = 0;
      real change;

      setup_slot(0, job_params);
      for (int s = 1; s < 4; s++) begin
        commit_params[s] = new_params(log_n_max, l_max, 1, SIZES_LARGE, 52 + s);
        write_shadow(s, commit_params[s]);
      end
      job = make_job(job_params, 0, min_int(8, l_max), 0, PAT_RANDOM, 56);

      mem.reseed(77);
      run_job(job);
      alone = job.cpl_cycles;

      frs_mem_fill(job.out_addr, job.out_bytes() / 8, 64'hDEAD_0000_0000_0000);
      frs_mem_fill(job.scr_addr, job.in_bytes() / 8, 64'hDEAD_1000_0000_0000);
      mem.reseed(77);
      submit(job);
      for (int s = 1; s < 4; s++) begin
        reg_write(frs_r_commit(), s);
        commit_start[s] = axil.write_cycle;
        settled[s] = 0;
      end
      while (!(settled[1] && settled[2] && settled[3])) begin
        for (int s = 1; s < 4; s++)
          if (!settled[s]) begin
            reg_read(frs_r_slot_status(s), status);
            if (frs_f_ss_state(status) == frs_c_slot_valid() ||
                frs_f_ss_state(status) == frs_c_slot_invalid()) begin
              settled[s] = 1;
              commit_end[s] = axil.read_cycle;
              if (frs_f_ss_state(status) == frs_c_slot_valid())
                slot_gen[s]++;
              tb_check(frs_f_ss_state(status) == frs_c_slot_valid(),
                       $sformatf("commit of slot %0d failed during the job", s));
            end
          end
        if (tb.cycle > tb.max_cycles - 100)
          break;
      end
      finish_job(job, frs_c_st_ok());
      for (int s = 1; s < 4; s++) begin
        $display("commit of slot %0d ran from cycle %0d to %0d", s, commit_start[s], commit_end[s]);
        if (commit_end[s] < job.done_cycle)
          overlapped++;
      end
      tb_check(overlapped == 3, $sformatf("only %0d of 3 commits ended while the job ran", overlapped));
      change = (real'(job.cpl_cycles) - real'(alone)) / real'(alone);
      $display("MEASURE commit_interference alone=%0d with_commits=%0d change=%.4f%% limit=2%%", alone,
               job.cpl_cycles, 100.0 * change);
      tb_check(change <= 0.02 && change >= -0.02,
               $sformatf("job took %0d cycles with commits against %0d alone (%.3f%%)",
                         job.cpl_cycles, alone, 100.0 * change));
    endtask

    // R2: every shadow field of a locked slot rewritten while its jobs are
    // queued and running
    task test_shadow_rewrite();
      int lvl = min_int(6, l_max);
      int log_n = min_int(12, log_n_max);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 61);
      int next_log_n = log_n > 10 ? log_n - 1 : log_n;
      int next = new_params(next_log_n, l_max, 0, SIZES_LARGE, 62);
      frs_job jobs[$];
      int unsigned status;
      int unsigned data;
      longint unsigned latency;
      frs_job late;

      setup_slot(1, params);
      jobs.push_back(make_job(params, 1, lvl, 0, PAT_RANDOM, 63));
      jobs.push_back(make_job(params, 1, min_int(4, lvl), 1, PAT_EXTREME, 64));
      jobs.push_back(make_job(params, 1, min_int(3, lvl), 0, PAT_SMALL, 65));
      foreach (jobs[i])
        submit(jobs[i]);

      // first pass: values that could never commit, with HI bits above bit 3
      reg_write(frs_r_shadow_cfg(1), frs_f_shadow_cfg(next_log_n, 1, 0));
      for (int i = 0; i < l_max; i++) begin
        reg_write(frs_r_shadow_q_lo(1, i), 32'hFFFF_FFFF - i);
        reg_write(frs_r_shadow_q_hi(1, i), 32'h0000_00F0 | i[3:0]);
        reg_write(frs_r_shadow_psi_lo(1, i), 32'h1234_5678 + i);
        reg_write(frs_r_shadow_psi_hi(1, i), 32'hFFFF_FFF0);
      end
      reg_read(frs_r_shadow_q_hi(1, 0), data);
      tb_check((data & frs_v_hi_big()) != 0 && data[3:0] == 4'h0,
               $sformatf("SHADOW_Q_HI reads %h after a write of %h", data, 32'h0000_00F0));
      reg_read(frs_r_shadow_psi_lo(1, l_max - 1), data);
      tb_check(data == 32'h1234_5678 + l_max - 1, $sformatf("SHADOW_PSI_LO reads %h", data));
      reg_write_expect(frs_r_commit(), 1, 2'd2, "COMMIT of a locked slot");

      // second pass: the next parameter set
      write_shadow(1, next);
      reg_read(frs_r_slot_status(1), status);
      tb_check(frs_f_ss_state(status) == frs_c_slot_valid() && frs_f_ss_gen(status) == slot_gen[1] &&
               frs_f_ss_lock(status) >= 1 && frs_f_ss_lock(status) <= 3,
               $sformatf("slot 1 status %h while its jobs run", status));
      reg_read(frs_r_slot_info(1), data);
      tb_check(frs_f_si_log_n(data) == log_n && frs_f_si_lvl(data) == lvl && frs_f_si_signed(data) == 1,
               $sformatf("SLOT_INFO %h changed with the shadow", data));
      foreach (jobs[i])
        finish_job(jobs[i], frs_c_st_ok(), 0);

      // once the jobs are gone the new set commits and is used
      reg_read(frs_r_slot_status(1), status);
      tb_check(frs_f_ss_lock(status) == 0, $sformatf("slot 1 lock %0d after its jobs",
                                                     frs_f_ss_lock(status)));
      commit_and_check(1, next, latency);
      late = make_job(next, 1, min_int(3, l_max), 0, PAT_RANDOM, 66);
      run_job(late);
    endtask

    // R1: slow write channel and fast read channel at N = 2^16
    task test_load_unload_race();
      int lvl = min_int(3, l_max);
      int params = new_params(log_n_max, lvl, 1, SIZES_MIXED, 71);
      frs_job job;
      setup_slot(0, params);
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 72);
      mem.rd_latency = 20;
      mem.ar_low_pct = 0;
      mem.r_gap_pct = 0;
      mem.aw_low_pct = 50;
      mem.w_low_pct = 75;
      mem.b_gap_pct = 25;
      mem.b_latency = 600;
      run_job(job);
      $display("MEASURE race N=%0d L=%0d cycles=%0d max_writes_in_flight=%0d max_reads_in_flight=%0d",
               job.n(), lvl, job.cpl_cycles, mem.wr_outstanding_max, mem.rd_outstanding_max);
    endtask

    // R5: four back-to-back commits at L = 24, each within 50,000 cycles of
    // its own COMMIT write, taken in round-robin order
    task test_commit_burst();
      int order[4] = '{1, 2, 3, 0};
      int params[4];
      longint unsigned start[4];
      longint unsigned finish[4];
      bit settled[4];
      int unsigned status;
      int unsigned fail;
      int done_order[$];
      for (int k = 0; k < 4; k++) begin
        params[order[k]] = new_params(log_n_max, l_max, k[0], SIZES_MIXED, 81 + k);
        write_shadow(order[k], params[order[k]]);
      end
      for (int k = 0; k < 4; k++) begin
        reg_write(frs_r_commit(), order[k]);
        start[order[k]] = axil.write_cycle;
        settled[order[k]] = 0;
      end
      while (done_order.size() < 4 && tb.cycle < tb.max_cycles - 100)
        for (int s = 0; s < 4; s++)
          if (!settled[s]) begin
            reg_read(frs_r_slot_status(s), status);
            if (frs_f_ss_state(status) == frs_c_slot_valid() ||
                frs_f_ss_state(status) == frs_c_slot_invalid()) begin
              settled[s] = 1;
              finish[s] = axil.read_cycle;
              done_order.push_back(s);
              reg_read(frs_r_slot_fail(s), fail);
              tb_check(frs_f_ss_state(status) == frs_c_slot_valid() && frs_f_ss_gen(status) == 1 &&
                       frs_f_sf_code(fail) == 0,
                       $sformatf("slot %0d after commit: status %h fail %h", s, status, fail));
            end
          end
      for (int k = 0; k < 4; k++) begin
        int s = order[k];
        longint unsigned latency = finish[s] - start[s];
        $display("MEASURE commit slot=%0d L=%0d logN=%0d latency=%0d limit=50000", s, l_max,
                 log_n_max, latency);
        tb_check(settled[s] && latency <= 50000,
                 $sformatf("commit of slot %0d ended %0d cycles after its COMMIT write", s, latency));
      end
      tb_check(done_order.size() == 4 && done_order[0] == 1 && done_order[1] == 2 &&
               done_order[2] == 3 && done_order[3] == 0,
               "commits did not end in round-robin order 1, 2, 3, 0");

      // with slot 2 deriving, COMMIT 1 then COMMIT 3: round robin from slot 3
      // takes 3 before 1, where arrival order would not
      reg_write(frs_r_commit(), 2);
      reg_write(frs_r_commit(), 1);
      reg_write(frs_r_commit(), 3);
      reg_read(frs_r_slot_status(2), status);
      tb_check(frs_f_ss_state(status) == frs_c_slot_deriving(),
               $sformatf("slot 2 state %0d just after its COMMIT", frs_f_ss_state(status)));
      done_order.delete();
      for (int s = 0; s < 4; s++)
        settled[s] = s == 0;
      while (done_order.size() < 3 && tb.cycle < tb.max_cycles - 100)
        for (int s = 1; s < 4; s++)
          if (!settled[s]) begin
            reg_read(frs_r_slot_status(s), status);
            if (frs_f_ss_state(status) == frs_c_slot_valid() ||
                frs_f_ss_state(status) == frs_c_slot_invalid()) begin
              settled[s] = 1;
              done_order.push_back(s);
              tb_check(frs_f_ss_gen(status) == 2, $sformatf("slot %0d generation %0d after two commits",
                                                           s, frs_f_ss_gen(status)));
            end
          end
      tb_check(done_order.size() == 3 && done_order[0] == 2 && done_order[1] == 3 &&
               done_order[2] == 1,
               $sformatf("pending slots 1 and 3 behind slot 2 ended in order %p, expected 2, 3, 1",
                         done_order));
    endtask

    // R6 and R7: reconstruction cycles per coefficient for every L from 2 to
    // L_MAX, coefficient-domain
    task test_recon_rate(int log_n);
      int params = new_params(log_n, l_max, 1, SIZES_MIXED, 90 + log_n);
      setup_slot(0, params);
      for (int lvl = 2; lvl <= l_max; lvl++) begin
        frs_job job = make_job(params, 0, lvl, 1, PAT_RANDOM, 100 + lvl);
        run_job(job);
        check_recon_rate(job);
        free_job(job);
      end
    endtask

    // utilization of the butterflies over one NTT-domain job
    task test_utilization(int log_n, int lvl, bit enforce);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 120 + log_n);
      frs_job job;
      setup_slot(2, params);
      job = make_job(params, 2, lvl, 0, PAT_RANDOM, 121);
      run_timed_job(job);
      report_utilization(job, enforce);
      check_perf_timing(job);
      check_recon_rate(job);
    endtask

    // another build: identity, a job at the largest size up to N = 2^12 and
    // L = 6, and the limits
    task test_build();
      int log_n = min_int(log_n_max, 12);
      int lvl = min_int(l_max, 6);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 130);
      int low = new_params(10, 1, 0, SIZES_LARGE, 131);
      int too_big_n = new_params(10, 1, 1, SIZES_MIXED, 132);
      int too_many = new_params(10, 1, 1, SIZES_MIXED, 133);
      int unsigned data;
      longint unsigned latency;
      frs_job job;
      check_identity();
      setup_slot(0, params);
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 134);
      run_job(job);
      report_utilization(job, 0);
      setup_slot(1, low);
      job = make_job(low, 1, 1, 1, PAT_EXTREME, 135);
      run_job(job);

      // shadow limbs at and above L_MAX read 0 and ignore writes
      if (l_max < 24) begin
        write_limb(2, l_max, 64'hF_1234_5678, 64'h3_8765_4321);
        reg_read(frs_r_shadow_q_lo(2, l_max), data);
        tb_check(data == 0, $sformatf("shadow limb %0d reads %h", l_max, data));
        reg_read(frs_r_shadow_psi_hi(2, l_max), data);
        tb_check(data == 0, $sformatf("shadow limb %0d psi reads %h", l_max, data));
      end

      // commits beyond the build fail with LOGN and LEVEL
      if (log_n_max < 16) begin
        frs_m_params_set_cfg(too_big_n, log_n_max + 1, 1, 1);
        write_shadow(2, too_big_n);
        commit_and_check(2, too_big_n, latency);
      end
      frs_m_params_set_cfg(too_many, 10, l_max + 1, 1);
      write_shadow(3, too_many);
      commit_and_check(3, too_many, latency);
    endtask

    // PERF_XFORM and PERF_RECON against the phase ends seen by the memory:
    // the first read request, the last scratch write response and the last
    // output write response
    task run_timed_job(frs_job job);
      int unsigned enable;
      reg_read(frs_r_irq_enable(), enable);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      mem.clear_log();
      mem.track(job.scr_addr, job.in_bytes());
      submit(job);
      finish_job(job, frs_c_st_ok());
      check_drained_at_entry(job.describe());
      reg_write(frs_r_irq_enable(), enable);
    endtask

    // The block may count from its own read request a few cycles before
    // ARVALID, so 8 cycles or 0.2 % of slack are allowed.
    task check_perf_timing(frs_job job);
      longint unsigned xform = mem.last_b_tracked_cycle - mem.first_ar_cycle + 1;
      longint unsigned recon = mem.last_b_other_cycle - mem.last_b_tracked_cycle;
      longint unsigned slack;
      if (job.coef)
        return;
      slack = xform / 500 > 8 ? xform / 500 : 8;
      $display("MEASURE phases PERF_XFORM=%0d seen=%0d PERF_RECON=%0d seen=%0d", job.perf_xform, xform,
               job.perf_recon, recon);
      tb_check(mem.first_ar_tracked_cycle > mem.last_b_tracked_cycle,
               $sformatf("%s: scratch read in cycle %0d before the last scratch write response in cycle %0d",
                         job.describe(), mem.first_ar_tracked_cycle, mem.last_b_tracked_cycle));
      tb_check(64'(job.perf_xform) + slack >= xform && 64'(job.perf_xform) <= xform + slack,
               $sformatf("%s: PERF_XFORM %0d, the memory saw %0d cycles from the first read request to the last scratch response",
                         job.describe(), job.perf_xform, xform));
      tb_check(64'(job.perf_recon) + slack >= recon && 64'(job.perf_recon) <= recon + slack,
               $sformatf("%s: PERF_RECON %0d, the memory saw %0d cycles after the transform phase",
                         job.describe(), job.perf_recon, recon));
    endtask

    // with only CPL enabled, irq rises just after the entry is written
    task check_drained_at_entry(string what);
      tb_check(tb.irq_rise_reads == 0 && tb.irq_rise_writes == 0,
               $sformatf("%s: entry written with %0d reads and %0d writes outstanding", what,
                         tb.irq_rise_reads, tb.irq_rise_writes));
    endtask

    // nothing in flight once a job has ended, and no burst after it
    task check_quiet(string what, int unsigned cycles = 300);
      int unsigned reads = mem.ar_count;
      int unsigned writes = mem.aw_count;
      tb_check(mem.rd_outstanding == 0 && mem.wr_outstanding == 0,
               $sformatf("%s: %0d reads and %0d writes outstanding after the completion entry", what,
                         mem.rd_outstanding, mem.wr_outstanding));
      repeat (cycles) @(posedge tb.clk);
      tb_check(mem.ar_count == reads && mem.aw_count == writes && mem.rd_outstanding == 0 &&
               mem.wr_outstanding == 0, $sformatf("%s: bursts issued after the completion entry", what));
    endtask

    task check_detail(frs_job job, int unsigned channel, int unsigned resp);
      tb_check(frs_f_cpl_chan(job.cpl_info) == channel && frs_f_cpl_resp(job.cpl_info) == resp,
               $sformatf("completion of %s: channel %0d response %0d, expected %0d and %0d",
                         job.describe(), frs_f_cpl_chan(job.cpl_info), frs_f_cpl_resp(job.cpl_info),
                         channel, resp));
    endtask

    // outputs whose top bit falls on the last bit of a word or just past it
    task test_word_boundaries();
      int shapes[$] = '{2, 64, 4, 128, 4, 129, 13, 448, 23, 769, min_int(24, l_max), 832,
                        min_int(24, l_max), 833};
      for (int k = 0; k < shapes.size(); k += 2) begin
        int lvl = shapes[k];
        int bits = shapes[k + 1];
        for (int is_signed = 0; is_signed < 2; is_signed++) begin
          int params;
          frs_job job;
          if (lvl > l_max || bits > 36 * lvl)
            continue;
          params = frs_m_params_new_bits(10, lvl, is_signed, bits, 300 + k + is_signed);
          tb_check(params >= 0, $sformatf("no parameter set of %0d bits at L %0d", bits, lvl));
          if (params < 0)
            continue;
          setup_slot(is_signed, params);
          job = make_job(params, is_signed, lvl, k % 4 == 2, PAT_EXTREME, 310 + k + is_signed);
          $display("Q of %0d bits at L %0d, W %0d, %s", bits, lvl, job.words,
                   is_signed ? "signed" : "unsigned");
          run_job(job);
          free_job(job);
        end
      end
    endtask

    // R3: every commit failure with its code and limb, and jobs on a slot that
    // is not VALID
    task test_commit_checks();
      int log_n = min_int(12, log_n_max);
      int lvl = min_int(4, l_max);
      int base = new_params(log_n, lvl, 1, SIZES_MIXED, 140);
      int cases[$];
      int p;
      longint unsigned latency;
      frs_job job;
      int unsigned status;

      setup_slot(0, base);

      p = frs_m_params_copy(base);
      frs_m_params_set_cfg(p, 9, lvl, 1);
      cases.push_back(p);
      if (log_n_max < 31) begin
        p = frs_m_params_copy(base);
        frs_m_params_set_cfg(p, log_n_max + 1, lvl, 1);
        cases.push_back(p);
      end
      p = frs_m_params_copy(base);
      frs_m_params_set_cfg(p, log_n, 0, 1);
      cases.push_back(p);
      p = frs_m_params_copy(base);
      frs_m_params_set_cfg(p, log_n, l_max + 1, 1);
      cases.push_back(p);
      p = frs_m_params_copy(base);
      frs_m_params_set_cfg(p, 9, 0, 1);
      cases.push_back(p);
      if (lvl >= 4) begin
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 2, frs_m_params_q(base, 2) + (64'd1 << 36), frs_m_params_psi(base, 2));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 1, 64'd2 << log_n, frs_m_params_psi(base, 1));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 3, frs_m_params_q(base, 3) + 2, frs_m_params_psi(base, 3));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 1, frs_m_params_q(base, 1), 1);
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 2, frs_m_params_q(base, 2), frs_m_params_q(base, 2));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 0, frs_m_params_q(base, 0), frs_m_params_psi(base, 0) | (64'd1 << 40));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 2, frs_m_params_q(base, 0), frs_m_params_psi(base, 0));
        cases.push_back(p);
        p = frs_m_params_copy(base);
        if (frs_m_params_set_composite(p, 1) == 0)
          cases.push_back(p);
        p = frs_m_params_copy(base);
        frs_m_params_set_limb(p, 1, frs_m_params_q(base, 1) + 4, 1);
        frs_m_params_set_limb(p, 2, 64'd1 << 37, frs_m_params_psi(base, 2));
        cases.push_back(p);
      end

      foreach (cases[i]) begin
        int limb;
        int code = frs_m_commit_check(cases[i], log_n_max, l_max, limb);
        tb_check(code != 0, $sformatf("case %0d of the commit checks is expected to pass", i));
        $display("commit case %0d: expecting code %0d limb %0d", i, code, limb);
        write_shadow(0, cases[i]);
        commit_and_check(0, cases[i], latency);
      end

      // a job admitted while the slot is INVALID makes no memory access
      mem.clear_log();
      job = make_job(base, 0, lvl, 0, PAT_RANDOM, 141);
      submit(job);
      finish_job(job, frs_c_st_slot_invalid());
      tb_check(mem.ar_count == 0 && mem.aw_count == 0, "job on an INVALID slot accessed memory");

      // a good commit clears SLOT_FAIL and counts one generation
      write_shadow(0, base);
      commit_and_check(0, base, latency);
      reg_read(frs_r_slot_status(0), status);
      tb_check(frs_f_ss_gen(status) == 2, $sformatf("generation %0d after one more good commit",
                                                    frs_f_ss_gen(status)));
      job = make_job(base, 0, lvl, 1, PAT_RANDOM, 142);
      run_job(job);
    endtask

    // R3: jobs that do not fit their slot complete BAD_JOB with no memory access
    task test_bad_jobs();
      int log_n = min_int(11, log_n_max);
      int lvl = min_int(4, l_max);
      int params = new_params(log_n, lvl, 0, SIZES_MIXED, 150);
      frs_job jobs[$];
      int unsigned want[$];
      frs_job job;

      setup_slot(0, params);
      for (int i = 0; i < 9; i++) begin
        job = make_job(params, 0, 1, i[0], PAT_RANDOM, 151 + i);
        case (i)
          0: job.lvl = 0;
          1: job.lvl = lvl + 1;
          2: job.log_n = log_n + 1;
          3: job.log_n = log_n - 1;
          4: job.in_addr += 8;
          5: job.scr_addr += 16;
          6: job.out_addr += 4;
          7: job.slot = 2;
          default: job.log_n = 0;
        endcase
        jobs.push_back(job);
        want.push_back(i == 7 ? frs_c_st_slot_invalid() : frs_c_st_bad_job());
      end
      mem.clear_log();
      foreach (jobs[i])
        submit(jobs[i]);
      foreach (jobs[i])
        finish_job(jobs[i], want[i], 0);
      tb_check(mem.ar_count == 0 && mem.aw_count == 0,
               $sformatf("rejected jobs made %0d reads and %0d writes", mem.ar_count, mem.aw_count));
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 160);
      run_job(job);
    endtask

    // SUBMIT and COMMIT on one slot take effect in the order written, and a
    // slot that is PENDING or DERIVING refuses COMMIT and shadow writes
    task test_commit_order();
      int params = new_params(10, min_int(2, l_max), 1, SIZES_MIXED, 170);
      int big = new_params(log_n_max, l_max, 0, SIZES_LARGE, 171);
      frs_job job;
      int unsigned status;
      int unsigned data;
      longint unsigned latency;

      setup_slot(0, params);

      // SUBMIT first: the COMMIT is refused
      job = make_job(params, 0, min_int(2, l_max), 0, PAT_RANDOM, 172);
      submit(job);
      reg_write_expect(frs_r_commit(), 0, 2'd2, "COMMIT after SUBMIT on the same slot");
      reg_read(frs_r_slot_status(0), status);
      tb_check(frs_f_ss_lock(status) == 1 && frs_f_ss_state(status) == frs_c_slot_valid(),
               $sformatf("slot 0 status %h with one job", status));
      finish_job(job, frs_c_st_ok());

      // COMMIT first: the job sees a slot that is not VALID, with the old generation
      reg_write(frs_r_commit(), 0);
      job = make_job(params, 0, min_int(2, l_max), 0, PAT_RANDOM, 173);
      submit(job);
      finish_job(job, frs_c_st_slot_invalid());
      wait_slot_settled(0, axil.write_cycle, status, latency);
      slot_gen[0]++;
      tb_check(frs_f_ss_state(status) == frs_c_slot_valid() && frs_f_ss_gen(status) == slot_gen[0],
               $sformatf("slot 0 status %h after the second commit", status));
      reg_write(frs_r_irq_status(), frs_v_irq_commit());

      // PENDING and DERIVING refuse COMMIT and shadow writes of that slot only
      write_shadow(1, big);
      reg_write(frs_r_commit(), 1);
      reg_read(frs_r_irq_status(), data);
      tb_check((data & frs_v_irq_commit()) == 0, "IRQ_STATUS.COMMIT set before the commit ended");
      reg_write_expect(frs_r_commit(), 1, 2'd2, "second COMMIT of a committing slot");
      reg_write_expect(frs_r_shadow_cfg(1), 32'h0001_0A0B, 2'd2, "SHADOW_CFG of a committing slot");
      reg_write_expect(frs_r_shadow_q_lo(1, 0), 32'h1, 2'd2, "SHADOW_Q_LO of a committing slot");
      reg_read(frs_r_slot_status(1), status);
      tb_check(frs_f_ss_state(status) == frs_c_slot_pending() ||
               frs_f_ss_state(status) == frs_c_slot_deriving(),
               $sformatf("slot 1 state %0d right after its COMMIT", frs_f_ss_state(status)));
      reg_write(frs_r_shadow_cfg(2), frs_f_shadow_cfg(11, 3, 1));
      reg_read(frs_r_shadow_cfg(1), data);
      tb_check(data == frs_f_shadow_cfg(log_n_max, l_max, 0),
               $sformatf("SHADOW_CFG of slot 1 reads %h while committing", data));
      wait_slot_settled(1, axil.write_cycle, status, latency);
      slot_gen[1]++;
      tb_check(frs_f_ss_state(status) == frs_c_slot_valid() && frs_f_ss_gen(status) == 1,
               $sformatf("slot 1 status %h after its commit", status));
      reg_read(frs_r_slot_info(1), data);
      tb_check(frs_f_si_log_n(data) == log_n_max && frs_f_si_lvl(data) == l_max &&
               frs_f_si_signed(data) == 0, $sformatf("SLOT_INFO of slot 1 %h", data));
      reg_read(frs_r_shadow_q_lo(1, 0), data);
      tb_check(data == frs_m_params_q(big, 0) % (64'd1 << 32), "refused shadow write changed the shadow");
      reg_read(frs_r_shadow_cfg(2), data);
      tb_check(data == frs_f_shadow_cfg(11, 3, 1), "shadow of another slot not written");
    endtask

    // SLVERR and DECERR in each phase, then a good job
    task test_bus_errors();
      int log_n = 10;
      int lvl = min_int(3, l_max);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 180);
      longint unsigned n = 64'd1 << log_n;
      frs_job job;

      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 181);
      mem.arm_r_error_at(job.in_addr + 8 * n - 8, 2'd2);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_r(), frs_c_resp_slverr());
      check_drained_at_entry("SLVERR on the last beat of limb 0");
      check_quiet("SLVERR on the last beat of limb 0");

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 182);
      mem.arm_b_error_at(job.scr_addr + 8 * n, 2'd3);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_b(), frs_c_resp_decerr());
      check_drained_at_entry("DECERR on a scratch write");
      check_quiet("DECERR on a scratch write");

      job = make_job(params, 0, lvl, 1, PAT_RANDOM, 183);
      mem.arm_r_error_at(job.in_addr + 8 * ((lvl - 1) * n + 300), 2'd3);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_r(), frs_c_resp_decerr());
      check_drained_at_entry("DECERR on a gather read");
      check_quiet("DECERR on a gather read");

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 184);
      mem.arm_b_error_at(job.out_addr + 8 * longint'(job.words) * 500, 2'd2);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_b(), frs_c_resp_slverr());
      check_drained_at_entry("SLVERR on an output write");
      check_quiet("SLVERR on an output write");

      // SLVERR and a range error on one beat: the bus error wins
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 186);
      frs_mem_wr64(job.in_addr + 8 * (n + 66), 64'd1 << 36);
      mem.arm_r_error_at(job.in_addr + 8 * (n + 64), 2'd2);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_r(), frs_c_resp_slverr());
      check_quiet("SLVERR and a range error on one beat");

      // a range error in limb 0, a bus error later: the first one decides
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 187);
      frs_mem_wr64(job.in_addr + 8 * 3, frs_m_params_q(params, 0));
      mem.arm_r_error_at(job.in_addr + 8 * (2 * n + 9), 2'd3);
      submit(job);
      finish_job(job, frs_c_st_input_range(), 0);
      check_drained_at_entry("range error before a bus error");
      check_quiet("range error before a bus error");
      mem.inj_r_addr_en = 0;

      // DECERR on an output write of a coefficient-domain job
      job = make_job(params, 0, lvl, 1, PAT_RANDOM, 188);
      mem.arm_b_error_at(job.out_addr + 8 * longint'(job.words) * (n / 2 + 3), 2'd3);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_b(), frs_c_resp_decerr());
      check_drained_at_entry("DECERR on an output write");
      check_quiet("DECERR on an output write");
      mem.inj_b_addr_en = 0;

      // DECERR on the last output burst of an NTT-domain job
      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 189);
      mem.arm_b_error_at(job.out_addr + job.out_bytes() - 8, 2'd3);
      submit(job);
      finish_job(job, frs_c_st_bus_error(), 0);
      check_detail(job, frs_c_chan_b(), frs_c_resp_decerr());
      check_drained_at_entry("DECERR on the last output write");
      check_quiet("DECERR on the last output write");
      mem.inj_b_addr_en = 0;

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 185);
      run_job(job);
    endtask

    // input words with bits above 35 or not below their modulus
    task test_input_range();
      int log_n = 10;
      int lvl = min_int(3, l_max);
      int params = new_params(log_n, lvl, 0, SIZES_MIXED, 190);
      longint unsigned n = 64'd1 << log_n;
      frs_job job;

      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 191);
      frs_mem_wr64(job.in_addr + 8 * ((lvl - 1) * n + 77), 64'd1 << 40);
      submit(job);
      finish_job(job, frs_c_st_input_range(), 0);
      check_detail(job, 0, 0);
      check_drained_at_entry("bit 40 set in an input word");
      check_quiet("bit 40 set in an input word");

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 192);
      frs_mem_wr64(job.in_addr + 8 * ((lvl - 1) * n + n - 1), frs_m_params_q(params, lvl - 1));
      submit(job);
      finish_job(job, frs_c_st_input_range(), 0);
      check_drained_at_entry("input word equal to q");
      check_quiet("input word equal to q");

      job = make_job(params, 0, lvl, 1, PAT_RANDOM, 193);
      frs_mem_wr64(job.in_addr + 8 * 5, frs_m_params_q(params, 0) + 5);
      submit(job);
      finish_job(job, frs_c_st_input_range(), 0);
      check_drained_at_entry("coefficient above q");
      check_quiet("coefficient above q");

      job = make_job(params, 0, lvl, 1, PAT_MINUS_ONE, 194);
      run_job(job);
    endtask

    // ABORT of the running job in each phase, and ABORTs that must do nothing
    task test_abort();
      int log_n = min_int(12, log_n_max);
      int lvl = min_int(6, l_max);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 200);
      frs_job job;
      frs_job queued;
      longint unsigned start;

      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());

      job = make_job(params, 0, lvl, 0, PAT_RANDOM, 201);
      submit(job);
      repeat (6000) @(posedge tb.clk);
      reg_write(frs_r_abort(), job.tag);
      finish_job(job, frs_c_st_aborted(), 0);
      check_drained_at_entry("ABORT in the transform phase");
      check_quiet("ABORT in the transform phase");

      // coefficient-domain, aborted once output writes are in flight
      job = make_job(params, 0, lvl, 1, PAT_RANDOM, 202);
      mem.b_latency = 400;
      mem.clear_log();
      submit(job);
      start = tb.cycle;
      while (mem.aw_count == 0 && tb.cycle - start < 200000)
        @(posedge tb.clk);
      repeat (50) @(posedge tb.clk);
      tb_check(mem.wr_outstanding > 0, "no write outstanding when the ABORT was written");
      reg_write(frs_r_abort(), job.tag);
      finish_job(job, frs_c_st_aborted(), 0);
      check_drained_at_entry("ABORT with writes outstanding in reconstruction");
      check_quiet("ABORT with writes outstanding in reconstruction");
      mem.b_latency = 100;

      // a wrong tag and the tag of a queued job do nothing
      job = make_job(params, 0, min_int(3, lvl), 0, PAT_RANDOM, 203);
      queued = make_job(params, 0, min_int(2, lvl), 1, PAT_RANDOM, 204);
      submit(job);
      submit(queued);
      repeat (2000) @(posedge tb.clk);
      reg_write(frs_r_abort(), (job.tag + 100) & 16'hFFFF);
      reg_write(frs_r_abort(), queued.tag);
      finish_job(job, frs_c_st_ok(), 0);
      finish_job(queued, frs_c_st_ok(), 0);

      // and so does an ABORT with no job running
      reg_write(frs_r_abort(), next_tag);
      job = make_job(params, 0, min_int(2, lvl), 1, PAT_RANDOM, 205);
      run_job(job);
    endtask

    task check_reset_state();
      int unsigned data;
      reg_expect(frs_r_queue_status(), 0, "QUEUE_STATUS after reset");
      reg_expect(frs_r_cpl_info(), 0, "CPL_INFO after reset");
      reg_expect(frs_r_irq_status(), 0, "IRQ_STATUS after reset");
      reg_expect(frs_r_irq_enable(), 0, "IRQ_ENABLE after reset");
      reg_expect(frs_r_perf_xform(), 0, "PERF_XFORM after reset");
      reg_expect(frs_r_perf_bfly(), 0, "PERF_BFLY after reset");
      reg_expect(frs_r_perf_recon(), 0, "PERF_RECON after reset");
      reg_expect(frs_r_job_cfg(), 0, "JOB_CFG after reset");
      reg_expect(frs_r_job_tag(), 0, "JOB_TAG after reset");
      reg_expect(frs_r_job_in_lo(), 0, "JOB_IN_LO after reset");
      reg_expect(frs_r_job_out_hi(), 0, "JOB_OUT_HI after reset");
      for (int s = 0; s < 4; s++) begin
        reg_expect(frs_r_slot_status(s), 0, $sformatf("SLOT_STATUS[%0d] after reset", s));
        reg_expect(frs_r_slot_fail(s), 0, $sformatf("SLOT_FAIL[%0d] after reset", s));
        reg_expect(frs_r_slot_info(s), 0, $sformatf("SLOT_INFO[%0d] after reset", s));
        reg_expect(frs_r_shadow_cfg(s), 0, $sformatf("SHADOW_CFG[%0d] after reset", s));
        reg_expect(frs_r_shadow_q_lo(s, 0), 0, $sformatf("SHADOW_Q_LO[%0d][0] after reset", s));
        reg_expect(frs_r_shadow_psi_hi(s, min_int(l_max, 24) - 1), 0,
                   $sformatf("SHADOW_PSI_HI[%0d] after reset", s));
      end
      tb_check(tb.irq === 1'b0, "irq after reset");
    endtask

    // reset with jobs queued and running, traffic in flight and a commit
    // deriving, then the first access after it and a clean restart
    task test_reset_mid_job();
      int params = new_params(min_int(12, log_n_max), min_int(6, l_max), 1, SIZES_MIXED, 210);
      int big = new_params(log_n_max, l_max, 0, SIZES_MIXED, 211);
      frs_job job;
      frs_job queued;
      int unsigned data;
      longint unsigned latency;

      setup_slot(0, params);
      write_shadow(2, params);
      reg_write(frs_r_commit(), 2);
      wait_slot_settled(2, axil.write_cycle, data, latency);
      write_shadow(1, big);
      reg_write(frs_r_irq_enable(), 3);
      tb_check(tb.irq === 1'b1, "irq low with COMMIT pending and enabled");
      job = make_job(params, 0, min_int(6, l_max), 0, PAT_RANDOM, 212);
      queued = make_job(params, 0, 2, 1, PAT_RANDOM, 213);
      submit(job);
      submit(queued);
      reg_write(frs_r_commit(), 1);
      while (mem.rd_outstanding == 0 || mem.wr_outstanding == 0)
        @(posedge tb.clk);
      repeat (700) @(posedge tb.clk);
      tb_check(mem.rd_outstanding > 0, "no read in flight at the reset");

      reset_dut(5);
      reg_read(frs_r_id(), data);
      tb_check(data == frs_v_id(), $sformatf("ID in the first cycle after reset reads %h", data));
      check_reset_state();
      repeat (500) @(posedge tb.clk);
      tb_check(mem.ar_count == 0 || mem.last_access_cycle < mem.cycle - 500,
               "memory accessed after reset with nothing submitted");

      setup_slot(0, params);
      job = make_job(params, 0, min_int(6, l_max), 0, PAT_RANDOM, 214);
      run_job(job);
    endtask

    // reset in the reconstruction phase of a coefficient-domain and then an
    // NTT-domain job, with gathers and output writes in flight, a job queued
    // and a completion entry waiting
    task test_reset_mid_recon();
      int log_n = min_int(12, log_n_max);
      int lvl = min_int(6, l_max);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 340);
      frs_job early;
      frs_job job;
      frs_job queued;
      string phase;
      int seed;
      int unsigned status;
      int unsigned reads;
      int unsigned writes;
      longint unsigned start;
      longint unsigned first_wait;
      longint unsigned idle_wait;
      logic [1:0] resp;
      bit in_flight;
      bit stalled;

      for (int coef = 1; coef >= 0; coef--) begin
        phase = coef ? "coefficient-domain" : "NTT-domain";
        seed = coef ? 341 : 345;
        setup_slot(0, params);
        reg_write(frs_r_irq_enable(), frs_v_irq_cpl());

        // an entry left in the completion queue
        early = make_job(params, 0, 1, 0, PAT_RANDOM, seed);
        submit(early);
        wait_completion(early.cpl_info, early.cpl_gen, early.cpl_cycles, 200000);
        tb_check(frs_f_cpl_tag(early.cpl_info) == early.tag &&
                 frs_f_cpl_status(early.cpl_info) == frs_c_st_ok(),
                 $sformatf("%s: first entry %h", phase, early.cpl_info));
        void'(sb.check_output(early));
        read_perf(early);
        tb_check(early.perf_xform > 0 && early.perf_bfly > 0 && early.perf_recon > 0,
                 $sformatf("%s: a performance counter is 0 after a finished job", phase));

        // one job running and one queued
        job = make_job(params, 0, lvl, coef, PAT_RANDOM, seed + 1);
        queued = make_job(params, 0, 2, 1 - coef, PAT_RANDOM, seed + 2);
        mem.b_latency = 300;
        mem.clear_log();
        mem.track(coef ? job.in_addr : job.scr_addr, job.in_bytes());
        submit(job);
        submit(queued);
        reg_read(frs_r_queue_status(), status);
        tb_check(frs_f_qs_jobs(status) == 1 && frs_f_qs_cpl(status) == 1 && frs_f_qs_busy(status) == 1,
                 $sformatf("%s: QUEUE_STATUS %h before the reset", phase, status));
        reg_read(frs_r_slot_status(0), status);
        tb_check(frs_f_ss_lock(status) == 2,
                 $sformatf("%s: slot 0 lock %0d with two jobs", phase, frs_f_ss_lock(status)));
        tb_check(tb.irq === 1'b1, $sformatf("%s: irq low with a completion waiting", phase));

        // A beat stalled at this edge is still offered at the next one, where
        // reset falls. Two bursts each way keep at least one of each in flight
        // across that edge. Scratch reads mark the reconstruction phase of the
        // NTT-domain job, since its scratch writes have all been answered.
        start = tb.cycle;
        do begin
          @(negedge tb.clk);
          stalled = (mem.arvalid && !mem.arready) || (mem.awvalid && !mem.awready) ||
                    (mem.wvalid && !mem.wready);
          in_flight = mem.first_ar_tracked_cycle != 0 && mem.rd_outstanding > 1 &&
                      mem.wr_outstanding > 1 && stalled;
        end while (!in_flight && tb.cycle - start < 200000);
        tb_check(in_flight, $sformatf("%s: no gathers and output writes in flight together", phase));

        fork
          reset_dut(coef ? 4 : 1);
          begin
            @(negedge tb.clk);
            reads = mem.rd_outstanding;
            writes = mem.wr_outstanding;
          end
        join
        $display("%0d: reset with %0d read and %0d write bursts outstanding", tb.cycle, reads, writes);
        tb_check(reads > 0 && writes > 0,
                 $sformatf("%s: %0d reads and %0d writes in flight at the reset", phase, reads, writes));

        // first access after reset, then the same access when idle
        mem.clear_log();
        start = axil.cycle();
        axil.write(frs_r_job_scr_lo(), 32'h0000_5A40, resp);
        first_wait = axil.write_cycle - start;
        tb_check(resp === 2'd0, $sformatf("%s: first write after reset answered %0d", phase, resp));
        check_reset_state();
        reg_expect(frs_r_job_scr_lo(), 32'h0000_5A40, "JOB_SCR_LO written right after reset");
        reg_expect(frs_r_job_in_hi(), 0, "JOB_IN_HI after reset");
        reg_expect(frs_r_job_scr_hi(), 0, "JOB_SCR_HI after reset");
        reg_expect(frs_r_job_out_lo(), 0, "JOB_OUT_LO after reset");
        reg_expect(frs_r_cpl_gen(), 0, "CPL_GEN after reset");
        reg_expect(frs_r_cpl_cycles(), 0, "CPL_CYCLES after reset");
        for (int i = 0; i < lvl; i++) begin
          reg_expect(frs_r_shadow_q_lo(0, i), 0, $sformatf("SHADOW_Q_LO[0][%0d] after reset", i));
          reg_expect(frs_r_shadow_q_hi(0, i), 0, $sformatf("SHADOW_Q_HI[0][%0d] after reset", i));
          reg_expect(frs_r_shadow_psi_lo(0, i), 0, $sformatf("SHADOW_PSI_LO[0][%0d] after reset", i));
          reg_expect(frs_r_shadow_psi_hi(0, i), 0, $sformatf("SHADOW_PSI_HI[0][%0d] after reset", i));
        end
        @(negedge tb.clk);
        start = axil.cycle();
        axil.write(frs_r_job_scr_lo(), 0, resp);
        idle_wait = axil.write_cycle - start;
        tb_check(first_wait == idle_wait,
                 $sformatf("%s: first write after reset taken after %0d cycles, %0d when idle", phase,
                           first_wait, idle_wait));

        // no memory traffic with nothing submitted
        repeat (500) @(posedge tb.clk);
        tb_check(mem.first_ar_cycle == 0 && mem.ar_count == 0 && mem.aw_count == 0 &&
                 mem.w_count == 0 && mem.rd_outstanding == 0 && mem.wr_outstanding == 0,
                 $sformatf("%s: memory accessed after reset (%0d AR, %0d AW, %0d W)", phase,
                           mem.ar_count, mem.aw_count, mem.w_count));

        // recommit and run both jobs over poisoned regions
        mem.b_latency = 100;
        setup_slot(0, params);
        frs_mem_fill(job.out_addr, job.out_bytes() / 8, 64'hDEAD_0000_0000_0000);
        if (!coef)
          frs_mem_fill(job.scr_addr, job.in_bytes() / 8, 64'hDEAD_1000_0000_0000);
        submit(job);
        submit(queued);
        finish_job(job, frs_c_st_ok());
        finish_job(queued, frs_c_st_ok());
        reg_read(frs_r_queue_status(), status);
        tb_check(status == 0, $sformatf("%s: QUEUE_STATUS %h after the restart", phase, status));
        free_job(early);
        free_job(job);
        free_job(queued);
      end
    endtask

    // a full job queue refuses SUBMIT, and a full completion queue holds the
    // ended job back
    task test_queues();
      int params = new_params(min_int(12, log_n_max), min_int(6, l_max), 1, SIZES_MIXED, 220);
      frs_job job;
      frs_job quick[$];
      logic [1:0] resp;
      int unsigned status;
      longint unsigned start;

      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      reg_write_expect(frs_r_cpl_pop(), 0, 2'd2, "CPL_POP of an empty queue");
      reg_expect(frs_r_cpl_info(), 0, "CPL_INFO of an empty queue");

      job = make_job(params, 0, min_int(6, l_max), 0, PAT_RANDOM, 221);
      submit(job);
      for (int i = 0; i < 16; i++) begin
        frs_job extra = make_job(params, 3, 1, 1, PAT_RANDOM, 222 + i);
        quick.push_back(extra);
        submit(extra);
      end
      reg_read(frs_r_queue_status(), status);
      tb_check(frs_f_qs_jobs(status) == 16 && frs_f_qs_busy(status) == 1,
               $sformatf("QUEUE_STATUS %h with 16 jobs waiting", status));
      reg_read(frs_r_slot_status(3), status);
      tb_check(frs_f_ss_lock(status) == 16, $sformatf("slot 3 lock %0d with 16 jobs queued",
                                                      frs_f_ss_lock(status)));
      reg_read(frs_r_slot_status(0), status);
      tb_check(frs_f_ss_lock(status) == 1, $sformatf("slot 0 lock %0d with its job running",
                                                     frs_f_ss_lock(status)));
      stage_job(job);
      axil.write(frs_r_submit(), 1, resp);
      tb_check(resp === 2'd2, "SUBMIT to a full job queue not refused");
      tb_check(tb.irq === 1'b0, "irq with no completion");

      // the 17th entry waits for room
      start = tb.cycle;
      do begin
        repeat (poll_interval) @(posedge tb.clk);
        reg_read(frs_r_queue_status(), status);
      end while (frs_f_qs_cpl(status) < 16 && tb.cycle - start < 500000);
      repeat (200) @(posedge tb.clk);
      reg_read(frs_r_queue_status(), status);
      tb_check(frs_f_qs_cpl(status) == 16 && frs_f_qs_jobs(status) == 0 && frs_f_qs_busy(status) == 1,
               $sformatf("QUEUE_STATUS %h with the completion queue full", status));
      tb_check(tb.irq === 1'b1, "irq low with completions waiting and CPL enabled");
      reg_read(frs_r_slot_status(3), status);
      tb_check(frs_f_ss_lock(status) == 1, $sformatf("slot 3 lock %0d with one job holding its entry",
                                                     frs_f_ss_lock(status)));

      finish_job(job, frs_c_st_ok(), 0);
      foreach (quick[i])
        finish_job(quick[i], frs_c_st_slot_invalid(), 0);
      reg_read(frs_r_queue_status(), status);
      tb_check(status == 0, $sformatf("QUEUE_STATUS %h at the end", status));
      reg_expect(frs_r_irq_status(), 0, "IRQ_STATUS with no completion");
      tb_check(tb.irq === 1'b0, "irq high with the completion queue empty");
    endtask

    // register map: read-only and unmapped offsets, staging registers, HI
    // readback and a write and a read presented together
    task test_registers();
      int unsigned unmapped[] = '{32'h00C, 32'h010, 32'h01C, 32'h04C, 32'h068, 32'h06C, 32'h07C,
                                  32'h08C, 32'h0BC, 32'h0C4, 32'h0FC, 32'h100, 32'h7FC, 32'h804,
                                  32'h87C, 32'hA04};
      int unsigned data;
      logic [1:0] resp;
      check_identity();
      foreach (unmapped[i]) begin
        reg_write(unmapped[i], 32'hFFFF_FFFF);
        reg_expect(unmapped[i], 0, "unmapped offset");
      end
      reg_read(frs_r_build(), data);
      reg_write(frs_r_build(), ~data);
      reg_expect(frs_r_build(), data, "BUILD after a write");
      reg_write(frs_r_id(), 0);
      reg_expect(frs_r_id(), frs_v_id(), "ID after a write");
      reg_write(frs_r_queue_status(), 32'hFFFF);
      reg_expect(frs_r_queue_status(), 0, "QUEUE_STATUS after a write");
      reg_write(frs_r_slot_status(1), 32'hFFFF_FFFF);
      reg_expect(frs_r_slot_status(1), 0, "SLOT_STATUS after a write");
      reg_write(frs_r_perf_recon(), 32'h1234);
      reg_expect(frs_r_perf_recon(), 0, "PERF_RECON after a write");

      reg_write(frs_r_job_cfg(), frs_f_job_cfg(3, 13, 17, 1));
      reg_expect(frs_r_job_cfg(), frs_f_job_cfg(3, 13, 17, 1), "JOB_CFG");
      reg_write(frs_r_job_tag(), 32'hBEEF);
      reg_expect(frs_r_job_tag(), 32'hBEEF, "JOB_TAG");
      reg_write(frs_r_job_in_lo(), 32'hDEAD_BEE0);
      reg_expect(frs_r_job_in_lo(), 32'hDEAD_BEE0, "JOB_IN_LO");
      reg_write(frs_r_job_in_hi(), 32'hA5);
      reg_expect(frs_r_job_in_hi(), 32'hA5, "JOB_IN_HI");
      reg_write(frs_r_job_scr_lo(), 32'h0102_0300);
      reg_expect(frs_r_job_scr_lo(), 32'h0102_0300, "JOB_SCR_LO");
      reg_write(frs_r_job_scr_hi(), 32'h5A);
      reg_expect(frs_r_job_scr_hi(), 32'h5A, "JOB_SCR_HI");
      reg_write(frs_r_job_out_lo(), 32'hFFFF_FFE0);
      reg_expect(frs_r_job_out_lo(), 32'hFFFF_FFE0, "JOB_OUT_LO");
      reg_write(frs_r_job_out_hi(), 32'hFF);
      reg_expect(frs_r_job_out_hi(), 32'hFF, "JOB_OUT_HI");
      reg_write(frs_r_irq_enable(), 3);
      reg_expect(frs_r_irq_enable(), 3, "IRQ_ENABLE");
      reg_write(frs_r_irq_enable(), 0);

      for (int s = 0; s < 4; s++) begin
        reg_write(frs_r_shadow_cfg(s), frs_f_shadow_cfg(10 + s, 20 + s, s % 2));
        reg_write(frs_r_shadow_q_lo(s, 0), 32'h1111_0000 + s);
        reg_write(frs_r_shadow_q_hi(s, 0), 32'h7);
        reg_write(frs_r_shadow_psi_lo(s, l_max - 1), 32'h2222_0000 + s);
        reg_write(frs_r_shadow_psi_hi(s, l_max - 1), 32'h17);
        reg_write(frs_r_shadow_q_hi(s, l_max - 1), 32'h100);
      end
      for (int s = 0; s < 4; s++) begin
        reg_expect(frs_r_shadow_cfg(s), frs_f_shadow_cfg(10 + s, 20 + s, s % 2), "SHADOW_CFG");
        reg_expect(frs_r_shadow_q_lo(s, 0), 32'h1111_0000 + s, "SHADOW_Q_LO");
        reg_expect(frs_r_shadow_q_hi(s, 0), 32'h7, "SHADOW_Q_HI of 7");
        reg_expect(frs_r_shadow_psi_lo(s, l_max - 1), 32'h2222_0000 + s, "SHADOW_PSI_LO");
        reg_expect(frs_r_shadow_psi_hi(s, l_max - 1), 32'h17, "SHADOW_PSI_HI of 0x17");
        reg_expect(frs_r_shadow_q_hi(s, l_max - 1), 32'h10, "SHADOW_Q_HI of 0x100");
      end

      axil.write_and_read(frs_r_job_tag(), 32'h1357, frs_r_job_tag(), resp, data);
      tb_check(resp === 2'd0 && data == 32'h1357,
               $sformatf("read presented with a write of JOB_TAG returned %h", data));
    endtask

    task check_irq_pin(string what);
      int unsigned status;
      int unsigned enable;
      reg_read(frs_r_irq_status(), status);
      reg_read(frs_r_irq_enable(), enable);
      tb_check(tb.irq === ((status & enable) != 0),
               $sformatf("%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, tb.irq, status, enable));
    endtask

    task test_irq();
      int params = new_params(10, min_int(2, l_max), 1, SIZES_MIXED, 230);
      frs_job job;
      int unsigned status;
      longint unsigned start;

      check_irq_pin("after reset");
      setup_slot(0, params);
      write_shadow(1, params);
      reg_write(frs_r_commit(), 1);
      wait_slot_settled(1, axil.write_cycle, status, start);
      slot_gen[1]++;
      reg_expect(frs_r_irq_status(), frs_v_irq_commit(), "IRQ_STATUS after a commit");
      check_irq_pin("commit, nothing enabled");
      reg_write(frs_r_irq_enable(), frs_v_irq_commit());
      check_irq_pin("commit enabled");
      tb_check(tb.irq === 1'b1, "irq low with COMMIT pending and enabled");
      reg_write(frs_r_irq_status(), frs_v_irq_commit());
      check_irq_pin("COMMIT cleared");
      tb_check(tb.irq === 1'b0, "irq high after COMMIT was cleared");

      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      job = make_job(params, 0, min_int(2, l_max), 1, PAT_RANDOM, 231);
      submit(job);
      start = tb.cycle;
      while (tb.irq !== 1'b1 && tb.cycle - start < 200000)
        @(posedge tb.clk);
      tb_check(tb.irq === 1'b1, "no interrupt for a completion");
      check_irq_pin("completion");
      reg_write(frs_r_irq_status(), frs_v_irq_cpl());
      reg_expect(frs_r_irq_status(), frs_v_irq_cpl(), "IRQ_STATUS.CPL after writing 1 to it");
      reg_write(frs_r_irq_enable(), 0);
      check_irq_pin("completion, disabled");
      reg_write(frs_r_irq_enable(), 3);
      finish_job(job, frs_c_st_ok());
      check_irq_pin("after the pop");
      tb_check(tb.irq === 1'b0, "irq high after the last completion was popped");
    endtask

    // R8: a SUBMIT that lands in or near the cycle in which another job on the
    // same slot writes its completion entry. A dry run gives the first job's
    // length, and the second SUBMIT is swept across its end.
    task test_submit_at_completion();
      int params = new_params(10, 1, 1, SIZES_MIXED, 240);
      frs_job first;
      frs_job second;
      int unsigned status;
      int unsigned length;
      longint unsigned latency;
      longint unsigned target;

      setup_slot(0, params);
      mem.set_backpressure(0);
      mem.rd_latency = 50;
      mem.b_latency = 20;
      first = make_job(params, 0, 1, 1, PAT_RANDOM, 241);
      run_job(first);
      length = first.cpl_cycles;

      for (int offset = -10; offset <= 10; offset++) begin
        second = make_job(params, 0, 1, 1, PAT_RANDOM, 260 + offset);
        submit(first);
        stage_job(second);
        second.admit_gen = slot_gen[0];
        target = longint'(first.submit_cycle) + longint'(length) + longint'(offset);
        while (axil.cycle() + 2 < target)
          @(posedge tb.clk);
        reg_write(frs_r_submit(), 1);
        second.submit_cycle = axil.write_cycle;
        finish_job(first, frs_c_st_ok(), 0);
        $display("second SUBMIT %0d cycles after the first SUBMIT plus the length %0d of the first job",
                 longint'(second.submit_cycle) - longint'(first.submit_cycle) - longint'(length),
                 first.cpl_cycles);
        reg_read(frs_r_slot_status(0), status);
        tb_check(frs_f_ss_lock(status) == 1,
                 $sformatf("offset %0d: lock %0d with one job left on the slot", offset,
                           frs_f_ss_lock(status)));
        reg_write_expect(frs_r_commit(), 0, 2'd2, "COMMIT with a job running");
        finish_job(second, frs_c_st_ok(), 0);
        reg_read(frs_r_slot_status(0), status);
        tb_check(frs_f_ss_lock(status) == 0,
                 $sformatf("offset %0d: lock %0d with no job", offset, frs_f_ss_lock(status)));
        free_job(second);
      end
      write_shadow(0, params);
      commit_and_check(0, params, latency);
    endtask

    // random jobs, slots, sizes, modes, latencies and backpressure
    task test_random(int unsigned jobs_count);
      int params[4];
      frs_job pending[$];
      for (int s = 0; s < 4; s++) begin
        params[s] = new_params(10 + $urandom_range(min_int(log_n_max, 11) - 10),
                               1 + $urandom_range(min_int(l_max, 8) - 1), $urandom_range(1),
                               $urandom_range(2), $urandom);
        setup_slot(s, params[s]);
      end
      for (int i = 0; i < int'(jobs_count); i++) begin
        int s = $urandom_range(3);
        int lvl = 1 + $urandom_range(frs_m_params_lvl(params[s]) - 1);
        frs_job job = make_job(params[s], s, lvl, $urandom_range(1), $urandom_range(3), $urandom);
        mem.rd_latency = $urandom_range(1, 300);
        mem.b_latency = $urandom_range(1, 300);
        mem.ar_low_pct = $urandom_range(60);
        mem.aw_low_pct = $urandom_range(60);
        mem.w_low_pct = $urandom_range(60);
        mem.r_gap_pct = $urandom_range(60);
        mem.b_gap_pct = $urandom_range(60);
        axil.ready_low_pct = $urandom_range(30);
        submit(job);
        pending.push_back(job);
        if ($urandom_range(2) == 0 || pending.size() > 3)
          while (pending.size() > 0) begin
            frs_job done = pending.pop_front();
            finish_job(done, frs_c_st_ok(), 0);
            free_job(done);
          end
      end
      while (pending.size() > 0) begin
        frs_job done = pending.pop_front();
        finish_job(done, frs_c_st_ok(), 0);
      end
    endtask

    // the scoreboard and memory checks fail on a wrong word, a wrong residue
    // and a write outside the job's regions
    task test_checker_faults();
      int params = new_params(10, min_int(3, l_max), 1, SIZES_MIXED, 260);
      frs_job job;
      longint unsigned addr;
      longint unsigned word;
      setup_slot(0, params);
      job = make_job(params, 0, min_int(3, l_max), 0, PAT_EXTREME, 261);
      run_job(job);

      addr = job.out_addr + 8 * (longint'(job.words) * 9 + 1);
      word = frs_mem_rd64(addr);
      frs_mem_wr64(addr, word ^ 64'h100);
      tb_expected_fails = 2;
      void'(sb.check_output(job));
      tb_check(tb_expected_fails == 0, "scoreboard missed a flipped output bit");
      frs_mem_wr64(addr, word);

      addr = job.scr_addr + 8 * ((64'd1 << 10) + 3);
      word = frs_mem_rd64(addr);
      frs_mem_wr64(addr, word + 1);
      tb_expected_fails = 1;
      void'(sb.check_scratch(job));
      tb_check(tb_expected_fails == 0, "scoreboard missed a wrong scratch word");
      frs_mem_wr64(addr, word);
      tb_expected_fails = 0;
      void'(sb.check_output(job));
      void'(sb.check_scratch(job));

      // output region moved: writes fall outside the allowed windows
      job = make_job(params, 0, min_int(3, l_max), 1, PAT_RANDOM, 262);
      mem.clear_windows();
      mem.allow_read(job.in_addr, job.in_bytes());
      tb_expected_fails = 32'hFFFF;
      submit(job);
      finish_job(job, frs_c_st_ok(), 0);
      tb_check(tb_expected_fails < 32'hFFFF, "memory model accepted writes outside the regions");
      tb_expected_fails = 0;
    endtask

    // ABORT swept across the end of a job: ABORTED before the entry, no effect
    // from the cycle of the entry on
    task test_abort_at_end();
      int params = new_params(10, 1, 1, SIZES_MIXED, 270);
      frs_job job;
      int unsigned length;
      longint unsigned target;
      longint unsigned abort_cycle;
      bit seen_ok = 0;
      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      mem.set_backpressure(0);
      mem.rd_latency = 50;
      mem.b_latency = 20;
      job = make_job(params, 0, 1, 1, PAT_RANDOM, 271);
      run_job(job);
      length = job.cpl_cycles;
      for (int offset = -12; offset <= 6; offset++) begin
        int unsigned status;
        frs_mem_fill(job.out_addr, job.out_bytes() / 8, 64'hDEAD_0000_0000_0000);
        submit(job);
        target = longint'(job.submit_cycle) + longint'(length) + longint'(offset);
        while (axil.cycle() + 2 < target)
          @(posedge tb.clk);
        reg_write(frs_r_abort(), job.tag);
        abort_cycle = axil.write_cycle;
        wait_completion(job.cpl_info, job.cpl_gen, job.cpl_cycles, 100000);
        reg_write(frs_r_cpl_pop(), 0);
        status = frs_f_cpl_status(job.cpl_info);
        $display("ABORT %0d cycles after SUBMIT plus the job length: status %0d after %0d cycles",
                 longint'(abort_cycle) - longint'(job.submit_cycle) - longint'(length), status,
                 job.cpl_cycles);
        tb_check(status == frs_c_st_ok() || (status == frs_c_st_aborted() && !seen_ok),
                 $sformatf("offset %0d: status %0d after an OK at an earlier offset", offset, status));
        tb_check(frs_f_cpl_tag(job.cpl_info) == job.tag, "tag of the aborted job");
        if (status == frs_c_st_ok()) begin
          seen_ok = 1;
          void'(sb.check_output(job));
        end else begin
          check_drained_at_entry("ABORT near the end");
        end
      end
      tb_check(seen_ok, "the latest ABORTs still aborted the job");
    endtask

    // jobs with one random fault each: a read or write error, an input word out
    // of range or an ABORT, mixed with clean jobs, each checked for its status
    // and followed by a clean pipeline
    task test_random_faults(int unsigned count);
      int params[2];
      params[0] = new_params(10, min_int(4, l_max), 1, SIZES_MIXED, $urandom);
      params[1] = new_params(min_int(11, log_n_max), min_int(3, l_max), 0, SIZES_LARGE, $urandom);
      setup_slot(0, params[0]);
      setup_slot(1, params[1]);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      for (int i = 0; i < int'(count); i++) begin
        int s = $urandom_range(1);
        int lvl = 1 + $urandom_range(frs_m_params_lvl(params[s]) - 1);
        int fault = $urandom_range(5);
        frs_job job = make_job(params[s], s, lvl, $urandom_range(1), PAT_RANDOM, $urandom);
        longint unsigned words = job.n() * longint'(lvl);
        longint unsigned pick;
        int unsigned status;
        int unsigned want = frs_c_st_ok();
        int unsigned chan = 0;
        int unsigned resp = 0;
        mem.rd_latency = $urandom_range(1, 250);
        mem.b_latency = $urandom_range(1, 250);
        mem.set_backpressure($urandom_range(40));
        case (fault)
          1: begin
            pick = job.in_addr + 8 * longint'($urandom_range(int'(words) - 1));
            resp = $urandom_range(2, 3);
            mem.arm_r_error_at(pick, 2'(resp));
            want = frs_c_st_bus_error();
            chan = frs_c_chan_r();
          end
          2: begin
            pick = job.out_addr + 8 * longint'($urandom_range(int'(job.out_bytes() / 8) - 1));
            resp = $urandom_range(2, 3);
            mem.arm_b_error_at(pick, 2'(resp));
            want = frs_c_st_bus_error();
            chan = frs_c_chan_b();
          end
          3: begin
            pick = job.in_addr + 8 * longint'($urandom_range(int'(words) - 1));
            frs_mem_wr64(pick, $urandom_range(1) ? frs_mem_rd64(pick) | (64'd1 << (36 + $urandom_range(27)))
                                                 : frs_m_params_q(params[s], int'((pick - job.in_addr) / 8 / job.n())));
            want = frs_c_st_input_range();
          end
          default: ;
        endcase
        submit(job);
        if (fault == 4) begin
          repeat ($urandom_range(3000)) @(posedge tb.clk);
          reg_write(frs_r_abort(), job.tag);
        end
        wait_completion(job.cpl_info, job.cpl_gen, job.cpl_cycles, 2000000);
        reg_write(frs_r_cpl_pop(), 0);
        status = frs_f_cpl_status(job.cpl_info);
        $display("%s with fault %0d: status %0d channel %0d response %0d", job.describe(), fault,
                 status, frs_f_cpl_chan(job.cpl_info), frs_f_cpl_resp(job.cpl_info));
        if (fault == 4 && status == frs_c_st_ok())
          want = frs_c_st_ok();
        else if (fault == 4)
          want = frs_c_st_aborted();
        tb_check(frs_f_cpl_tag(job.cpl_info) == job.tag && status == want &&
                 (want != frs_c_st_bus_error() ||
                  (frs_f_cpl_chan(job.cpl_info) == chan && frs_f_cpl_resp(job.cpl_info) == resp)),
                 $sformatf("%s with fault %0d: entry %h, expected status %0d", job.describe(), fault,
                           job.cpl_info, want));
        if (status == frs_c_st_ok())
          void'(sb.check_output(job));
        else
          check_drained_at_entry(job.describe());
        mem.inj_r_addr_en = 0;
        mem.inj_b_addr_en = 0;
        free_job(job);
      end
      begin
        frs_job last = make_job(params[0], 0, frs_m_params_lvl(params[0]), 0, PAT_RANDOM, 279);
        mem.set_backpressure(25);
        run_job(last);
      end
    endtask

    // coefficient-domain words of limb 0 out of range, with the Garner digit
    // checker on, then a clean job on the same slot
    task test_input_range_limb0();
      int log_n = 10;
      int lvl = min_int(3, l_max);
      int params = new_params(log_n, lvl, 1, SIZES_MIXED, 280);
      longint unsigned n = 64'd1 << log_n;
      longint unsigned q0 = frs_m_params_q(params, 0);
      longint unsigned index[4] = '{0, 17, n - 1, 300};
      string what[4] = '{"q_0 in word 0", "q_0 in word 17", "q_0 in the last word",
                         "bit 36 set in word 300"};
      frs_job job;

      setup_slot(0, params);
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      for (int i = 0; i < 4; i++) begin
        longint unsigned addr;
        job = make_job(params, 0, i == 3 ? 1 : lvl, 1, PAT_RANDOM, 281 + i);
        addr = job.in_addr + 8 * index[i];
        frs_mem_wr64(addr, i == 3 ? frs_mem_rd64(addr) | (64'd1 << 36) : q0);
        submit(job);
        finish_job(job, frs_c_st_input_range(), 0);
        check_detail(job, 0, 0);
        check_drained_at_entry(what[i]);
        check_quiet(what[i]);
        free_job(job);
      end

      job = make_job(params, 0, lvl, 1, PAT_RANDOM, 285);
      run_job(job);
      job = make_job(params, 0, 1, 1, PAT_EXTREME, 286);
      run_job(job);
    endtask

    // Every L from 1 to L_MAX at N = 2^10, on a signed and an unsigned slot in
    // turn, submitted while earlier jobs run and with a slow write channel.
    // The coefficient values change with the position in a beat, in a group of
    // 16 and from tile to tile. The second pass runs L downwards with the
    // signs swapped and other moduli.
    task test_recon_lanes();
      int params[4];
      frs_job pending[$];
      int unsigned status;
      int submitted = 0;
      int overlapped = 0;

      params[0] = new_params(10, l_max, 1, SIZES_MIXED, 350);
      params[1] = new_params(10, l_max, 0, SIZES_LARGE, 351);
      params[2] = new_params(10, l_max, 0, SIZES_MIXED, 352);
      params[3] = new_params(10, l_max, 1, SIZES_SMALL, 353);
      for (int s = 0; s < 4; s++)
        setup_slot(s, params[s]);
      mem.clear_log();

      for (int pass = 0; pass < 2; pass++)
        for (int step = 0; step < l_max; step++) begin
          int lvl = pass == 0 ? step + 1 : l_max - step;
          int slot = 2 * pass + (lvl % 2 == 0);
          int coef = (lvl / 2 + pass) % 2;
          frs_job job = make_job(params[slot], slot, lvl, coef, PAT_LANES, 360 + 30 * pass + lvl);

          // write responses late and W often refused, reads as usual
          mem.b_latency = $urandom_range(400, 1200);
          mem.w_low_pct = $urandom_range(50, 85);
          mem.aw_low_pct = $urandom_range(20, 60);
          mem.b_gap_pct = $urandom_range(40);
          submit(job);
          pending.push_back(job);
          submitted++;
          reg_read(frs_r_queue_status(), status);
          if (frs_f_qs_busy(status) && frs_f_qs_jobs(status) > 0)
            overlapped++;
          if (pending.size() > 4) begin
            frs_job done = pending.pop_front();
            finish_job(done, frs_c_st_ok(), 0);
            free_job(done);
          end
        end
      while (pending.size() > 0) begin
        frs_job done = pending.pop_front();
        finish_job(done, frs_c_st_ok(), 0);
        free_job(done);
      end

      $display("%0d of %0d jobs submitted behind a running job, up to %0d write bursts in flight",
               overlapped, submitted, mem.wr_outstanding_max);
      tb_check(2 * overlapped >= submitted,
               $sformatf("only %0d of %0d jobs were queued behind a running job", overlapped,
                         submitted));
      tb_check(mem.wr_outstanding_max == 8,
               $sformatf("at most %0d write bursts in flight, the write channel never filled",
                         mem.wr_outstanding_max));
      reg_read(frs_r_queue_status(), status);
      tb_check(status == 0, $sformatf("QUEUE_STATUS %h after every job finished", status));
    endtask

    task run(string name);
      mem_defaults();
      case (name)
        "ntt_n10_l3_signed": test_ntt_n10_l3_signed();
        "coef_domain": test_coef_domain();
        "unsigned_output": test_unsigned();
        "l1_centering": test_l1();
        "lmax_n12": test_lmax_n12();
        "minus_one_l24": test_minus_one();
        "half_q_l24": test_half_q();
        "back_to_back": test_back_to_back();
        "commit_during_job": test_commit_during_job();
        "shadow_rewrite": test_shadow_rewrite();
        "load_unload_race": test_load_unload_race();
        "commit_burst_l24": test_commit_burst();
        "recon_rate_n10": test_recon_rate(10);
        "recon_rate_n12": test_recon_rate(12);
        "utilization_n16_l24": test_utilization(16, 24, 1);
        "utilization_n12": test_utilization(12, min_int(4, l_max), 0);
        "build": test_build();
        "commit_checks": test_commit_checks();
        "bad_jobs": test_bad_jobs();
        "commit_order": test_commit_order();
        "bus_errors": test_bus_errors();
        "input_range": test_input_range();
        "abort": test_abort();
        "reset_mid_job": test_reset_mid_job();
        "reset_mid_recon": test_reset_mid_recon();
        "queues": test_queues();
        "registers": test_registers();
        "irq": test_irq();
        "submit_at_completion": test_submit_at_completion();
        "random": test_random(12);
        "checker_faults": test_checker_faults();
        "word_boundaries": test_word_boundaries();
        "abort_at_end": test_abort_at_end();
        "random_faults": test_random_faults(30);
        "input_range_limb0": test_input_range_limb0();
        "log_n_sweep": test_log_n_sweep();
        "recon_lanes": test_recon_lanes();
        "stream": frs_stream_pkg::run_stream(tb, axil.vif, mem, log_n_max, l_max, num_bf);
        default: tb_fail($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

endpackage
