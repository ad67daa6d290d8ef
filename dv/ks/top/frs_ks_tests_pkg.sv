package frs_ks_tests_pkg;
  import frs_tb_pkg::*;
  import frs_ks_env_pkg::*;

  class frs_ks_tests extends frs_ks_env;
    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 virtual frs_ks_mon mon, virtual frs_ks_cover cov, int log_n_max, int l_max,
                 int k_max, int num_bf);
      super.new(tb, axil_bus, mem, mon, cov, log_n_max, l_max, k_max, num_bf);
    endfunction

    function int plusarg_int(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value))
        return value;
      return fallback;
    endfunction

    task run(string name);
      mem_setup();
      mem_slow();
      inflight.delete();
      case (name)
        "smoke": test_smoke();
        "registers": test_registers();
        "l1": test_l1();
        "one_digit": test_one_digit();
        "alpha1": test_alpha1();
        "k_bounds": test_k_bounds();
        "kl_below": test_kl_below();
        "logn": test_logn();
        "minus_one": test_minus_one();
        "chain": test_chain();
        "b_latency": test_b_latency();
        "tenants": test_tenants();
        "bad_jobs": test_bad_jobs();
        "area_top": test_area_top();
        "param_checks": test_param_checks();
        "input_range": test_input_range();
        "scratch_changed": test_scratch_changed();
        "bus_error": test_bus_error();
        "abort": test_abort();
        "reset_mid_job": test_reset_mid_job();
        "job_queue_full": test_job_queue_full();
        "cpl_queue_full": test_cpl_queue_full();
        "irq": test_irq();
        "perf": test_perf();
        "random_stream": test_random_stream();
        "shape": test_shape();
        "utilization": test_utilization();
        "setup_cycles": test_setup_cycles();
        "meet_registers": test_meet_registers();
        "meet_abort_stray": test_meet_abort_stray();
        "meet_abort_after_b": test_meet_abort_after_b();
        "meet_two_events": test_meet_two_events();
        "meet_later_error": test_meet_later_error();
        "meet_pop_at_entry": test_meet_pop_at_entry();
        "meet_submit_at_entry": test_meet_submit_at_entry();
        "meet_abort_at_entry": test_meet_abort_at_entry();
        "meet_submit_at_leave": test_meet_submit_at_leave();
        "meet_pop_full": test_meet_pop_full();
        "meet_pop_keeps_irq": test_meet_pop_keeps_irq();
        "meet_abort_at_leave": test_meet_abort_at_leave();
        default: tb_fail($sformatf("unknown test '%s'", name));
      endcase
      tb_check(inflight.size() == 0, $sformatf("%0d jobs of the test never completed",
                                               inflight.size()));
    endtask

    // a shape cut to the build: L and KL to L_MAX, K to K_MAX, alpha to K
    function frs_ks_job fit_job(int log_n, int l, int kl, int k, int alpha,
                                int in_pattern = FILL_RANDOM, int key_pattern = FILL_RANDOM,
                                int q_kind = Q_MIXED, frs_ks_job share = null);
      log_n = max_int(10, min_int(log_n, log_n_max));
      l = max_int(1, min_int(l, l_max));
      kl = max_int(l, min_int(kl, l_max));
      k = max_int(1, min_int(k, k_max));
      alpha = max_int(1, min_int(alpha, k));
      return make_job(log_n, l, kl, k, alpha, in_pattern, key_pattern, q_kind, share);
    endfunction

    task run_and_free(frs_ks_job job);
      run_job(job);
      forget(job);
      free(job);
    endtask

    task check_identity();
      int unsigned build;
      reg_expect(frs_ks_r_id(), frs_ks_v_id(), "ID");
      reg_expect(frs_ks_r_version(), frs_ks_v_version(), "VERSION");
      reg_read(frs_ks_r_build(), build);
      tb_check(frs_ks_f_build_log_n_max(build) == log_n_max &&
               frs_ks_f_build_l_max(build) == l_max && frs_ks_f_build_k_max(build) == k_max &&
               frs_ks_f_build_num_bf(build) == num_bf,
               $sformatf("BUILD %h, expected LOG_N_MAX %0d L_MAX %0d K_MAX %0d NUM_BF %0d", build,
                         log_n_max, l_max, k_max, num_bf));
    endtask

    // the main path: one key switch at log N 10, L = 3, K = 2, alpha = 2
    task test_smoke();
      frs_ks_job job;
      check_identity();
      job = fit_job(10, 3, 3, 2, 2);
      run_job(job);
      reg_expect(frs_ks_r_job_cfg(), frs_ks_f_job_cfg(job.log_n, job.l, job.kl, job.k,
                                                      job.alpha), "JOB_CFG kept after SUBMIT");
      reg_expect(frs_ks_r_job_scr_lo(), job.scr_addr[31:0], "JOB_SCR_LO kept after SUBMIT");
      free(job);
    endtask

    task test_registers();
      int unsigned value;
      int unsigned read_data;
      logic [1:0] resp;
      int unsigned staging[$];
      int unsigned masks[$];
      int unsigned unused[$];
      check_identity();
      reg_expect(frs_ks_r_status(), 0, "STATUS after reset");
      reg_expect(frs_ks_r_cpl_info(), 0, "CPL_INFO with no entry");
      reg_expect(frs_ks_r_cpl_detail(), 0, "CPL_DETAIL with no entry");
      reg_expect(frs_ks_r_cpl_cycles(), 0, "CPL_CYCLES with no entry");
      reg_expect(frs_ks_r_irq_status(), 0, "IRQ_STATUS after reset");
      reg_expect(frs_ks_r_irq_enable(), 0, "IRQ_ENABLE after reset");
      reg_expect(frs_ks_r_perf_cycles(), 0, "PERF_CYCLES after reset");
      reg_expect(frs_ks_r_perf_lane_busy(), 0, "PERF_LANE_BUSY after reset");
      reg_expect(frs_ks_r_perf_rd_beats(), 0, "PERF_RD_BEATS after reset");
      reg_expect(frs_ks_r_perf_wr_beats(), 0, "PERF_WR_BEATS after reset");
      reg_expect(frs_ks_r_perf_bconv_busy(), 0, "PERF_BCONV_BUSY after reset");

      // staging registers hold their fields only
      staging = '{frs_ks_r_job_cfg(), frs_ks_r_job_tag(), frs_ks_r_job_in_lo(),
                  frs_ks_r_job_in_hi(), frs_ks_r_job_key_lo(), frs_ks_r_job_key_hi(),
                  frs_ks_r_job_prm_lo(), frs_ks_r_job_prm_hi(), frs_ks_r_job_scr_lo(),
                  frs_ks_r_job_scr_hi(), frs_ks_r_job_out_lo(), frs_ks_r_job_out_hi()};
      masks = '{32'hFF1F_1F1F, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF,
                32'h0000_00FF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF, 32'h0000_00FF,
                32'hFFFF_FFFF, 32'h0000_00FF};
      foreach (staging[i]) begin
        reg_expect(staging[i], 0, "staging register after reset");
        reg_write(staging[i], 32'hFFFF_FFFF);
        reg_expect(staging[i], masks[i], "staging register written with ones");
        value = 32'h5A3C_9617 ^ (i * 32'h0101_0101);
        reg_write(staging[i], value);
        reg_expect(staging[i], value & masks[i], "staging register written with a pattern");
      end

      // address bits 1:0 are ignored
      reg_expect(frs_ks_r_id() + 1, frs_ks_v_id(), "ID at offset 1");
      reg_expect(frs_ks_r_id() + 3, frs_ks_v_id(), "ID at offset 3");
      reg_write(frs_ks_r_job_tag() + 2, 32'h0000_1234);
      reg_expect(frs_ks_r_job_tag(), 32'h0000_1234, "JOB_TAG written at offset 2");

      // offsets without a register read 0 and ignore writes
      unused = '{32'h010, 32'h014, 32'h018, 32'h01C, 32'h084, 32'h100, 32'hFFC};
      foreach (unused[i]) begin
        int unsigned offset = unused[i];
        reg_write(offset, 32'hFFFF_FFFF);
        reg_expect(offset, 0, $sformatf("unused offset %h", offset));
      end

      // read-only registers ignore writes
      reg_write(frs_ks_r_id(), 0);
      reg_expect(frs_ks_r_id(), frs_ks_v_id(), "ID after a write");
      reg_write(frs_ks_r_status(), 32'hFFFF_FFFF);
      reg_expect(frs_ks_r_status(), 0, "STATUS after a write");
      reg_write(frs_ks_r_perf_cycles(), 32'h1234);
      reg_expect(frs_ks_r_perf_cycles(), 0, "PERF_CYCLES after a write");
      reg_write(frs_ks_r_cpl_info(), 32'hFFFF_FFFF);
      reg_expect(frs_ks_r_cpl_info(), 0, "CPL_INFO after a write");
      reg_write(frs_ks_r_irq_status(), 32'hFFFF_FFFF);
      reg_expect(frs_ks_r_irq_status(), 0, "IRQ_STATUS after a write");

      // IRQ_ENABLE holds bit 0 only
      reg_write(frs_ks_r_irq_enable(), 32'hFFFF_FFFF);
      reg_expect(frs_ks_r_irq_enable(), 1, "IRQ_ENABLE written with ones");
      tb_check(tb.irq === 1'b0, "irq high with an empty completion queue");
      reg_write(frs_ks_r_irq_enable(), 0);

      // refused and harmless writes
      reg_write(frs_ks_r_cpl_pop(), 0, 2'd2);
      reg_write(frs_ks_r_abort(), 32'h0000_1234);
      reg_expect(frs_ks_r_status(), 0, "STATUS after ABORT with no job");

      // a write and a read presented together: the write first
      axil.write_and_read(frs_ks_r_job_tag(), 32'h0000_BEEF, frs_ks_r_job_tag(), resp, read_data);
      tb_check(resp === 2'd0 && read_data == 32'h0000_BEEF,
               $sformatf("read beside a write of JOB_TAG: %h, response %0d", read_data, resp));
    endtask

    task test_l1();
      frs_ks_job job = fit_job(10, 1, 1, 1, 1);
      run_and_free(job);
      job = fit_job(10, 1, 1, k_max, k_max);
      run_and_free(job);
      job = fit_job(10, 1, 1, k_max, 1);
      run_and_free(job);
    endtask

    // alpha at or above L: one digit and no conversion to Q targets
    task test_one_digit();
      frs_ks_job job = fit_job(10, min_int(2, k_max), 2, 3, 3);
      tb_check(job.dnum() == 1, "one digit");
      run_and_free(job);
      job = fit_job(10, 3, 3, 3, 3);
      run_and_free(job);
      job = fit_job(10, 2, 2, k_max, k_max);
      run_and_free(job);
    endtask

    // alpha = 1: as many digits as limbs
    task test_alpha1();
      frs_ks_job job = fit_job(10, 4, 4, 2, 1);
      run_and_free(job);
      job = fit_job(10, 5, 5, 1, 1);
      run_and_free(job);
    endtask

    // the smallest and the largest K of the build, several digit sizes
    task test_k_bounds();
      int l = min_int(l_max, plusarg_int("l", 3));
      frs_ks_job job = fit_job(10, 1, 1, 1, 1);
      run_and_free(job);
      job = fit_job(10, l, l, 1, 1);
      run_and_free(job);
      job = fit_job(10, l, l, k_max, k_max);
      run_and_free(job);
      job = fit_job(10, l, l, k_max, 1);
      run_and_free(job);
      if (k_max > 2) begin
        job = fit_job(10, l_max, l_max, k_max, k_max / 2);
        run_and_free(job);
      end
    endtask

    // a level below the key's top: entries L to KL - 1 hold moduli that break
    // every check, and their key limbs hold words out of range, so neither may
    // be used
    task test_kl_below();
      int l = min_int(2, l_max);
      int kl = min_int(l + 3, l_max);
      frs_ks_job job;
      if (kl == l) begin
        l = 1;
        kl = l_max;
      end
      job = fit_job(10, l, kl, 2, 2);
      for (int e = job.l; e < job.kl; e++) begin
        frs_mem_wr64(job.prm_addr + 16 * longint'(e), 64'd4);
        frs_mem_wr64(job.prm_addr + 16 * longint'(e) + 8, 64'd0);
      end
      run_and_free(job);
      job = fit_job(10, l_max - 1, l_max, 2, 1);
      run_and_free(job);
    endtask

    task test_logn();
      int lo = plusarg_int("log_n_lo", 10);
      int hi = plusarg_int("log_n_hi", log_n_max);
      for (int log_n = lo; log_n <= hi; log_n++) begin
        frs_ks_job job = fit_job(log_n, 2, 2, 2, 1);
        run_and_free(job);
      end
    endtask

    // every input residue q_i - 1, and key words q - 1
    task test_minus_one();
      frs_ks_job job = fit_job(10, 3, 3, 2, 2, FILL_MINUS_ONE, FILL_MINUS_ONE);
      run_and_free(job);
      job = fit_job(10, 2, 2, 1, 1, FILL_MINUS_ONE, FILL_MINUS_ONE, Q_SMALL);
      run_and_free(job);
      job = fit_job(10, 3, 3, 2, 1, FILL_EDGE, FILL_EDGE, Q_LARGE);
      run_and_free(job);
    endtask

    // Two key switches chained through memory and queued together: the second
    // takes u0 of the first, the third u1 of the second.
    task test_chain();
      frs_ks_job first = fit_job(10, 3, 3, 2, 2);
      frs_ks_job second = fit_job(10, 3, 3, 2, 2, FILL_RANDOM, FILL_RANDOM, Q_MIXED, first);
      frs_ks_job third = fit_job(10, 3, 3, 2, 2, FILL_RANDOM, FILL_RANDOM, Q_MIXED, first);
      second.in_addr = first.out_addr;
      third.in_addr = second.out_addr + second.bytes(AREA_INPUT);
      predict(first);
      predict(second, first.model, 0);
      predict(third, second.model, second.l);
      submit(first);
      submit(second);
      submit(third);
      cov.sample_ev(cov.EV_CHAIN);
      finish(first);
      finish(second);
      finish(third);
      free(first);
      free(second);
      free(third);
    endtask

    // K3: B responses late and at random, so that per-client counts matter
    task test_b_latency();
      longint unsigned checks = mon.scr_read_checks;
      frs_ks_job job;
      mem_long_b(plusarg_int("b_lo", 100), plusarg_int("b_hi", 1500));
      job = fit_job(10, 2, 2, 1, 1);
      run_and_free(job);
      job = fit_job(10, 3, 3, 2, 1);
      run_and_free(job);
      job = fit_job(10, 4, 4, 2, 2);
      run_and_free(job);
      mem_long_b(10, 3000);
      job = fit_job(10, 3, 3, 2, 2);
      run_and_free(job);
      tb_check(mon.scr_read_checks > checks, "no scratch read was checked against its writes");
      $display("%0d scratch reads checked against their answered writes",
               mon.scr_read_checks - checks);
    endtask

    // K4: two tenants whose first transform is on limb 0 at the same log N,
    // back to back, and a job right after one aborted during step 1
    task test_tenants();
      frs_ks_job first = fit_job(10, 1, 1, 1, 1, FILL_RANDOM, FILL_RANDOM, Q_LARGE);
      frs_ks_job second = fit_job(10, 1, 1, 1, 1, FILL_RANDOM, FILL_RANDOM, Q_SMALL);
      frs_ks_job third;
      frs_ks_job fourth;
      longint unsigned taken;
      tb_check(frs_mem_rd64(first.prm_addr) != frs_mem_rd64(second.prm_addr),
               "two tenants with the same q_0");
      predict(first);
      predict(second);
      submit(first);
      submit(second);
      finish(first);
      finish(second);
      free(first);
      free(second);

      first = fit_job(10, 2, 2, 2, 2, FILL_RANDOM, FILL_RANDOM, Q_SMALL);
      second = fit_job(10, 3, 3, 2, 1, FILL_RANDOM, FILL_RANDOM, Q_LARGE);
      predict(first);
      predict(second);
      submit(first);
      submit(second);
      finish(first);
      finish(second);
      free(first);
      free(second);

      // aborted during the inverse transform of d_0, before Y_0 is written
      third = fit_job(10, 2, 2, 1, 1, FILL_RANDOM, FILL_RANDOM, Q_LARGE);
      fourth = fit_job(10, 1, 1, 1, 1, FILL_RANDOM, FILL_RANDOM, Q_MIXED);
      predict(third);
      predict(fourth);
      expect_abort(third);
      submit(third);
      submit(fourth);
      while (mon.first_in_cycle[third.mon % MON_JOBS] == 0 && mon.active == third.mon)
        @(posedge tb.clk);
      repeat (20) @(posedge tb.clk);
      tb_check(mon.scr_aw_beats[0] == 0, "Y_0 written before the abort in step 1");
      abort_job(third, taken);
      finish(third);
      finish(fourth);
      free(third);
      free(fourth);
    endtask

    // K5: each rule of Jobs, with no memory access
    task bad_job(string what, int log_n, int l, int kl, int k, int alpha,
                 longint unsigned in_addr, longint unsigned key_addr, longint unsigned prm_addr,
                 longint unsigned scr_addr, longint unsigned out_addr);
      frs_ks_job job = new_job(log_n, l, kl, k, alpha);
      int unsigned ar = mem.ar_count;
      int unsigned aw = mem.aw_count;
      job.in_addr = in_addr;
      job.key_addr = key_addr;
      job.prm_addr = prm_addr;
      job.scr_addr = scr_addr;
      job.out_addr = out_addr;
      predict(job);
      tb_check(job.want_status == ST_BAD_JOB, $sformatf("model passes the bad descriptor: %s", what));
      $display("%0d: BAD_JOB case: %s", tb.cycle, what);
      submit(job);
      finish(job);
      tb_check(mem.ar_count == ar && mem.aw_count == aw,
               $sformatf("%s: %0d reads and %0d writes for a bad descriptor", what,
                         mem.ar_count - ar, mem.aw_count - aw));
      free(job);
    endtask

    task test_bad_jobs();
      int log_n = 10;
      int l = min_int(2, l_max);
      int kl = l;
      int k = 1;
      int alpha = 1;
      longint unsigned top = 64'd1 << 40;
      longint unsigned b[5];
      longint unsigned size[5];
      string names[5] = '{"parameter", "input", "key", "scratch", "output"};
      frs_ks_job good;

      for (int a = 0; a < 5; a++)
        size[a] = frs_ks_m_area_bytes(log_n, l, kl, k, alpha, a);
      b[AREA_INPUT] = 64'h10_0000_0000;
      b[AREA_KEY] = b[AREA_INPUT] + 64'h10_0000;
      b[AREA_SCRATCH] = b[AREA_KEY] + 64'h10_0000;
      b[AREA_OUTPUT] = b[AREA_SCRATCH] + 64'h10_0000;
      b[AREA_PARAM] = b[AREA_OUTPUT] + 64'h10_0000 + 64'h60;

      // ranges
      bad_job("log N 9", 9, l, kl, k, alpha, b[1], b[2], b[0], b[3], b[4]);
      bad_job("log N above LOG_N_MAX", log_n_max + 1, l, kl, k, alpha, b[1], b[2], b[0], b[3],
              b[4]);
      bad_job("log N 31", 31, l, kl, k, alpha, b[1], b[2], b[0], b[3], b[4]);
      bad_job("L = 0", log_n, 0, kl, k, alpha, b[1], b[2], b[0], b[3], b[4]);
      bad_job("KL below L", log_n, l, l - 1, k, alpha, b[1], b[2], b[0], b[3], b[4]);
      bad_job("KL above L_MAX", log_n, l, l_max + 1, k, alpha, b[1], b[2], b[0], b[3], b[4]);
      bad_job("L and KL above L_MAX", log_n, l_max + 1, l_max + 1, k, alpha, b[1], b[2], b[0],
              b[3], b[4]);
      bad_job("K = 0", log_n, l, kl, 0, 0, b[1], b[2], b[0], b[3], b[4]);
      bad_job("K above K_MAX", log_n, l, kl, k_max + 1, 1, b[1], b[2], b[0], b[3], b[4]);
      bad_job("alpha = 0", log_n, l, kl, k, 0, b[1], b[2], b[0], b[3], b[4]);
      bad_job("alpha above K", log_n, l, kl, k, k + 1, b[1], b[2], b[0], b[3], b[4]);

      // alignment
      bad_job("input not 4 KiB aligned", log_n, l, kl, k, alpha, b[1] + 2048, b[2], b[0], b[3],
              b[4]);
      bad_job("key not 4 KiB aligned", log_n, l, kl, k, alpha, b[1], b[2] + 32, b[0], b[3], b[4]);
      bad_job("scratch not 4 KiB aligned", log_n, l, kl, k, alpha, b[1], b[2], b[0], b[3] + 8,
              b[4]);
      bad_job("output not 4 KiB aligned", log_n, l, kl, k, alpha, b[1], b[2], b[0], b[3],
              b[4] + 64'h800);
      bad_job("parameters not 32-byte aligned", log_n, l, kl, k, alpha, b[1], b[2], b[0] + 16,
              b[3], b[4]);
      bad_job("parameters 8 bytes off", log_n, l, kl, k, alpha, b[1], b[2], b[0] + 8, b[3], b[4]);

      // each area ending past 2^40, and wrapping
      for (int a = 0; a < 5; a++) begin
        longint unsigned moved[5] = b;
        longint unsigned align = a == AREA_PARAM ? 32 : 4096;
        moved[a] = ((top - size[a]) / align) * align + align;
        bad_job($sformatf("%s area ending past 2^40", names[a]), log_n, l, kl, k, alpha,
                moved[1], moved[2], moved[0], moved[3], moved[4]);
        moved[a] = top - align;
        bad_job($sformatf("%s area wrapping past 2^40", names[a]), log_n, l, kl, k, alpha,
                moved[1], moved[2], moved[0], moved[3], moved[4]);
      end

      // the review case: the scratch area would wrap onto the input at 0
      bad_job("scratch at 2^40 - 16 KiB, input at 0", 10, l, kl, 1, 1, 0, 64'h20_0000,
              64'h30_0000, top - 64'h4000, 64'h40_0000);

      // each pair of areas overlapping, by one word at either end
      for (int a = 0; a < 5; a++)
        for (int c = 0; c < 5; c++) begin
          longint unsigned moved[5] = b;
          longint unsigned align = a == AREA_PARAM ? 32 : 4096;
          if (a == c)
            continue;
          moved[a] = ((b[c] + size[c] - 8) / align) * align;
          bad_job($sformatf("%s area over the end of the %s area", names[a], names[c]), log_n, l,
                  kl, k, alpha, moved[1], moved[2], moved[0], moved[3], moved[4]);
        end

      // the block still runs a good job
      good = fit_job(10, 2, 2, 1, 1);
      run_and_free(good);
    endtask

    // areas that end exactly at 2^40 are allowed
    task test_area_top();
      frs_ks_job job = fit_job(10, 2, 2, 1, 1);
      longint unsigned top = 64'd1 << 40;
      longint unsigned out_addr = top - job.bytes(AREA_OUTPUT);
      frs_ks_m_fill_marker(out_addr, job.bytes(AREA_OUTPUT) / 8);
      job.out_addr = out_addr;
      cov.sample_ev(cov.EV_AREA_AT_TOP);
      run_and_free(job);
      job = fit_job(10, 2, 2, 1, 1);
      job.scr_addr = top - job.bytes(AREA_SCRATCH);
      frs_ks_m_fill_marker(job.scr_addr, job.bytes(AREA_SCRATCH) / 8);
      run_and_free(job);
    endtask

    // A job whose parameter words are changed, checked against the model's
    // verdict. A change names an entry, a kind, and a value or another entry.
    localparam int CH_Q = 0;
    localparam int CH_PSI = 1;
    localparam int CH_Q_PLUS = 2;
    localparam int CH_COPY = 3;
    localparam int CH_PSI_POW = 4;
    localparam int CH_PSI_Q = 5;

    task param_job(string what, int l, int kl, int k, int alpha, int entries[$], int kinds[$],
                   longint unsigned values[$], int want_check, int want_entry);
      frs_ks_job job = fit_job(10, l, kl, k, alpha);
      foreach (entries[i]) begin
        longint unsigned at = job.prm_addr + 16 * longint'(entries[i]);
        longint unsigned from = job.prm_addr + 16 * values[i];
        case (kinds[i])
          CH_Q: frs_mem_wr64(at, values[i]);
          CH_PSI: frs_mem_wr64(at + 8, values[i]);
          CH_Q_PLUS: frs_mem_wr64(at, frs_mem_rd64(at) + values[i]);
          CH_PSI_Q: frs_mem_wr64(at + 8, frs_mem_rd64(at));
          CH_COPY: begin
            frs_mem_wr64(at, frs_mem_rd64(from));
            frs_mem_wr64(at + 8, frs_mem_rd64(from + 8));
          end
          default:
            frs_mem_wr64(at + 8, frs_ks_m_powmod(frs_mem_rd64(at + 8), values[i],
                                                 frs_mem_rd64(at)));
        endcase
      end
      predict(job);
      tb_check(job.want_status == ST_PARAM && job.want_check == want_check &&
               job.want_limb == want_entry,
               $sformatf("%s: model gives status %0d check %0d entry %0d, the test expects PARAM check %0d entry %0d",
                         what, job.want_status, job.want_check, job.want_limb, want_check,
                         want_entry));
      $display("%0d: PARAM case: %s", tb.cycle, what);
      submit(job);
      finish(job);
      forget(job);
      free(job);
    endtask

    task test_param_checks();
      int l = min_int(3, l_max);
      int kl = min_int(4, l_max);
      int k = min_int(2, k_max);
      int alpha = min_int(2, k);
      int p0 = kl;
      longint unsigned composite_psi;
      longint unsigned composite;

      param_job("q_0 even", l, kl, k, alpha, '{0}, '{CH_Q_PLUS}, '{1}, 2, 0);
      param_job("p_0 of 2^36", l, kl, k, alpha, '{p0}, '{CH_Q}, '{64'd1 << 36}, 1, p0);
      param_job("q of 2^40 + q in the whole word", l, kl, k, alpha, '{l - 1}, '{CH_Q_PLUS},
                '{64'd1 << 40}, 1, l - 1);
      param_job("q of 1", l, kl, k, alpha, '{0}, '{CH_Q}, '{64'd1}, 1, 0);
      param_job("q not 1 mod 2N", l, kl, k, alpha, '{l - 1}, '{CH_Q_PLUS}, '{2}, 3, l - 1);
      param_job("q 1 mod N but not 2N", l, kl, k, alpha, '{0}, '{CH_Q}, '{1 + 1024 * 64'd40001},
                3, 0);
      param_job("psi of 1", l, kl, k, alpha, '{0}, '{CH_PSI}, '{1}, 4, 0);
      param_job("psi of 0", l, kl, k, alpha, '{l - 1}, '{CH_PSI}, '{0}, 4, l - 1);
      param_job("psi of q", l, kl, k, alpha, '{p0}, '{CH_PSI_Q}, '{0}, 4, p0);
      param_job("psi of 2^63 in the whole word", l, kl, k, alpha, '{l - 1}, '{CH_PSI},
                '{64'd1 << 63}, 4, l - 1);
      param_job("psi of order N", l, kl, k, alpha, '{0}, '{CH_PSI_POW}, '{2}, 5, 0);
      param_job("psi with psi^N = 1 mod q", l, kl, k, alpha, '{0}, '{CH_PSI_POW}, '{4}, 5, 0);
      param_job("two entries failing, the lower reported", l, kl, k, alpha, '{l - 1, p0},
                '{CH_Q_PLUS, CH_PSI}, '{1, 1}, 2, l - 1);
      param_job("two checks of one entry, the lower reported", l, kl, k, alpha, '{0, 0},
                '{CH_Q_PLUS, CH_PSI}, '{1, 0}, 2, 0);
      if (l > 1 && alpha < l)
        param_job("equal Q moduli of two digits", l, kl, k, alpha, '{alpha}, '{CH_COPY}, '{0}, 6,
                  alpha);
      param_job("a Q modulus equal to a P modulus", l, kl, k, alpha, '{p0}, '{CH_COPY}, '{0}, 6,
                p0);
      if (k > 1)
        param_job("two equal P moduli", l, kl, k, alpha, '{p0 + 1}, '{CH_COPY}, '{p0}, 6, p0 + 1);
      param_job("a failing entry ahead of two equal moduli", l, kl, k, alpha, '{p0, l - 1},
                '{CH_COPY, CH_PSI}, '{0, 1}, 4, l - 1);

      // a composite Q modulus that passes every check of its entry
      for (int index = 0; index < 8; index++) begin
        frs_ks_job job = fit_job(10, l, kl, k, alpha);
        composite = frs_ks_m_composite(10, index, composite_psi);
        frs_mem_wr64(job.prm_addr + 16 * longint'(l - 1), composite);
        frs_mem_wr64(job.prm_addr + 16 * longint'(l - 1) + 8, composite_psi);
        predict(job);
        if (job.want_status == ST_PARAM && job.want_check == 7) begin
          $display("%0d: PARAM case: composite q_%0d = %0d", tb.cycle, l - 1, composite);
          submit(job);
          finish(job);
          forget(job);
          free(job);
          break;
        end
        free(job);
        tb_check(index < 7, "no composite modulus that the multiply-back check catches");
      end
    endtask

    // INPUT_RANGE: one word out of range in d, in the key, or in scratch
    task range_job(string what, int area, int limb, int word, longint unsigned value,
                   int l = 3, int kl = 3, int k = 2, int alpha = 1, int entry = -1);
      frs_ks_job job = fit_job(10, l, kl, k, alpha);
      // A value of 0 stands for the modulus of parameter entry `entry`, which a
      // word of d or the key may leave out to mean its own limb.
      tb_check(value != 0 || entry >= 0 || area != AREA_SCRATCH,
               $sformatf("%s: a scratch word at its modulus needs the entry", what));
      if (value == 0) begin
        if (entry < 0)
          entry = area == AREA_INPUT ? limb : limb % (job.kl + job.k);
        value = frs_mem_rd64(job.prm_addr + 16 * longint'(entry));
      end
      if (area == AREA_SCRATCH) begin
        frs_ks_m_job_set(job.model, job.log_n, job.l, job.kl, job.k, job.alpha, job.tag,
                         job.in_addr, job.key_addr, job.prm_addr, job.scr_addr, job.out_addr);
        frs_ks_m_job_corrupt_scratch(job.model, limb, word, value);
        run_model(job);
        mon.arm_corrupt(job.limb_addr(AREA_SCRATCH, limb) + 8 * longint'(word), value);
      end else begin
        frs_mem_wr64(job.limb_addr(area, limb) + 8 * longint'(word), value);
        predict(job);
      end
      tb_check(job.want_status == ST_INPUT_RANGE && job.want_area == area &&
               job.want_limb == limb,
               $sformatf("%s: model gives status %0d area %0d limb %0d", what, job.want_status,
                         job.want_area, job.want_limb));
      job.traffic_known = 0;
      $display("%0d: INPUT_RANGE case: %s, area %0d limb %0d word %0d value %h", tb.cycle, what,
               area, limb, word, value);
      submit(job);
      finish(job);
      tb_check(area != AREA_SCRATCH || !mon.corrupt_armed,
               $sformatf("%s: the scratch word was never written", what));
      mon.corrupt_armed = 0;
      forget(job);
      free(job);
    endtask

    task test_input_range();
      int l = min_int(3, l_max);
      int k = min_int(2, k_max);
      int alpha = 1;
      int dnum = l;
      int kl = l;
      int n = 1024;
      longint unsigned big = 64'd1 << 36;
      longint unsigned values[2] = '{0, big - 1};
      int q_small;
      int p_small;
      range_job("d_0 word of q_0", AREA_INPUT, 0, 5, 0, l, kl, k, alpha);
      range_job("last d word with bit 36", AREA_INPUT, l - 1, n - 1, big | 1, l, kl, k, alpha);
      range_job("d word with bit 63", AREA_INPUT, 0, n / 2, 64'd1 << 63, l, kl, k, alpha);
      range_job("key limb of p_0, part 0, digit 0", AREA_KEY, kl, 7, big, l, kl, k, alpha);
      range_job("key limb of p_(K-1), part 1, last digit", AREA_KEY,
                (2 * (dnum - 1) + 1) * (kl + k) + kl + k - 1, n - 3, 64'hFFFF_FFFF_FFFF_FFFF, l,
                kl, k, alpha);
      range_job("key limb of q_0, part 1, digit 0", AREA_KEY, kl + k, 0, big, l, kl, k, alpha);
      range_job("key limb of q_(L-1), part 0, digit 0", AREA_KEY, l - 1, 100, big + 5, l, kl, k,
                alpha);
      range_job("Y_0", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_Y, 0, 0), 9, big, l, kl,
                k, alpha);
      range_job("Y_(L-1)", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_Y, l - 1, l - 1),
                n - 1, big, l, kl, k, alpha);
      range_job("E_(0,p_0)", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_EP, 0, 0), 3, big,
                l, kl, k, alpha);
      if (l > 1)
        range_job("E_(0,q_(L-1))", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_EQ, 0,
                                                                   l - 1), 11, big, l, kl, k,
                  alpha);
      range_job("W_(1,K-1)", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_W, 1, k - 1), 600,
                big, l, kl, k, alpha);
      range_job("Z_(0,0)", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_Z, 0, 0), 2, big, l,
                kl, k, alpha);
      range_job("Z_(1,L-1)", AREA_SCRATCH, frs_ks_m_scr_limb(l, k, alpha, SCR_Z, 1, l - 1),
                n - 1, big, l, kl, k, alpha);

      // below 2^36, at the modulus of the word's own limb and at 2^36 - 1
      // Q_MIXED puts the small primes at the odd entries. The targets are taken
      // there, so a compare against another limb's modulus would let the word by.
      q_small = l > 1 ? 1 : 0;
      p_small = (kl % 2 == 1 || k == 1) ? 0 : 1;
      foreach (values[v]) begin
        string label = v == 0 ? "at its modulus" : "at 2^36 - 1";
        range_job($sformatf("key limb of p_%0d, part 0, last digit, %s", p_small, label),
                  AREA_KEY, 2 * (dnum - 1) * (kl + k) + kl + p_small, n / 2 + 1, values[v], l,
                  kl, k, alpha);
        range_job($sformatf("key limb of q_%0d, part 1, digit 0, %s", q_small, label), AREA_KEY,
                  (kl + k) + q_small, 17, values[v], l, kl, k, alpha);
        range_job($sformatf("Y_%0d %s", q_small, label), AREA_SCRATCH,
                  frs_ks_m_scr_limb(l, k, alpha, SCR_Y, q_small, q_small), n - 2, values[v], l,
                  kl, k, alpha, q_small);
        range_job($sformatf("E_(%0d,p_%0d) %s", dnum - 1, p_small, label), AREA_SCRATCH,
                  frs_ks_m_scr_limb(l, k, alpha, SCR_EP, dnum - 1, p_small), 31, values[v], l, kl,
                  k, alpha, kl + p_small);
        range_job($sformatf("E_(0,q_%0d) %s", q_small, label), AREA_SCRATCH,
                  frs_ks_m_scr_limb(l, k, alpha, SCR_EQ, 0, q_small), n / 4, values[v], l, kl, k,
                  alpha, q_small);
        range_job($sformatf("W_(0,%0d) %s", p_small, label), AREA_SCRATCH,
                  frs_ks_m_scr_limb(l, k, alpha, SCR_W, 0, p_small), 1, values[v], l, kl, k,
                  alpha, kl + p_small);
        range_job($sformatf("Z_(1,%0d) %s", q_small, label), AREA_SCRATCH,
                  frs_ks_m_scr_limb(l, k, alpha, SCR_Z, 1, q_small), n - 5, values[v], l, kl, k,
                  alpha, q_small);
      end
    endtask

    // a scratch word changed in range between its write and its read-back is
    // used as read, so the output follows the model's
    task test_scratch_changed();
      int kinds[4] = '{SCR_Y, SCR_EP, SCR_W, SCR_Z};
      foreach (kinds[i]) begin
        frs_ks_job job = fit_job(10, 2, 2, 1, 1);
        int limb = frs_ks_m_scr_limb(job.l, job.k, job.alpha, kinds[i], 0, 0);
        frs_ks_m_job_set(job.model, job.log_n, job.l, job.kl, job.k, job.alpha, job.tag,
                         job.in_addr, job.key_addr, job.prm_addr, job.scr_addr, job.out_addr);
        frs_ks_m_job_corrupt_scratch(job.model, limb, 33, 64'd1);
        run_model(job);
        job.check_scratch = 0;
        mon.arm_corrupt(job.limb_addr(AREA_SCRATCH, limb) + 8 * 33, 64'd1);
        cov.sample_ev(cov.EV_SCRATCH_CHANGED);
        submit(job);
        finish(job);
        tb_check(!mon.corrupt_armed, "the changed scratch word was never written");
        mon.corrupt_armed = 0;
        forget(job);
        free(job);
      end
    endtask

    // BUS_ERROR injected on the first response of the given area and limb
    task bus_job(string what, bit channel, logic [1:0] resp, int area, int limb, int word,
                 int step, int later_r_limb = -1);
      frs_ks_job job = fit_job(10, 3, 3, 2, 1);
      longint unsigned addr = area == AREA_PARAM ? job.prm_addr + 16 * longint'(limb) :
                              job.limb_addr(area, limb) + 8 * longint'(word);
      bit later_fired;
      predict(job);
      if (later_r_limb >= 0)
        mem.arm_r_error_at(job.limb_addr(AREA_SCRATCH, later_r_limb), RESP_DECERR);
      expect_bus_error(job, channel, resp, step, area);
      $display("%0d: injecting %s on %s: %s", tb.cycle, resp == RESP_SLVERR ? "SLVERR" : "DECERR",
               channel ? "B" : "R", what);
      if (channel)
        mem.arm_b_error_at(addr, resp);
      else
        mem.arm_r_error_at(addr, resp);
      reg_write(frs_ks_r_irq_enable(), 1);
      submit(job);
      finish(job);
      report_stop(job, what);
      reg_write(frs_ks_r_irq_enable(), 0);
      later_fired = later_r_limb >= 0 && !mem.inj_r_addr_en;
      if (later_r_limb >= 0)
        mem.inj_r_addr_en = 0;
      tb_check(!mem.inj_r_addr_en && !mem.inj_b_addr_en && !later_fired,
               $sformatf("%s: never injected, or the later error was reached", what));
      mem.inj_r_addr_en = 0;
      mem.inj_b_addr_en = 0;
      forget(job);
      free(job);
    endtask

    task test_bus_error();
      int l = min_int(3, l_max);
      int k = min_int(2, k_max);
      int alpha = 1;
      logic [1:0] r = RESP_SLVERR;
      logic [1:0] d = RESP_DECERR;
      int ep = frs_ks_m_scr_limb(l, k, alpha, SCR_EP, 0, 0);
      int w0 = frs_ks_m_scr_limb(l, k, alpha, SCR_W, 0, 0);
      int w1 = frs_ks_m_scr_limb(l, k, alpha, SCR_W, 1, k - 1);
      int z0 = frs_ks_m_scr_limb(l, k, alpha, SCR_Z, 0, 0);
      int y1 = frs_ks_m_scr_limb(l, k, alpha, SCR_Y, l - 1, l - 1);
      mem.rd_latency = 60;
      mem.b_latency = 80;

      // R in each step
      bus_job("first parameter beat", 0, r, AREA_PARAM, 0, 0, 0);
      bus_job("a parameter beat of p_0", 0, d, AREA_PARAM, l, 0, 0);
      bus_job("d_0 in step 1", 0, d, AREA_INPUT, 0, 64, 1);
      bus_job("Y_(L-1) read for its conversion", 0, r, AREA_SCRATCH, y1, 500, 1);
      bus_job("E_(0,p_0) load in step 2", 0, r, AREA_SCRATCH, ep, 4, 2);
      bus_job("key limb of p_0 in step 2", 0, d, AREA_KEY, l, 1000, 2);
      bus_job("W_(0,0) in step 3", 0, d, AREA_SCRATCH, w0, 0, 3);
      bus_job("W_(1,K-1) in step 3", 0, r, AREA_SCRATCH, w1, 1023, 3);
      bus_job("Z_(0,0) in step 4", 0, r, AREA_SCRATCH, z0, 8, 4);
      bus_job("key limb of q_0 in step 4", 0, d, AREA_KEY, 0, 12, 4);

      // B in each step that writes
      bus_job("Y_0 write in step 1", 1, r, AREA_SCRATCH, 0, 0, 1);
      bus_job("E_(0,p_0) write in step 1", 1, d, AREA_SCRATCH, ep, 900, 1);
      bus_job("W_(0,0) write in step 2", 1, d, AREA_SCRATCH, w0, 40, 2);
      bus_job("Z_(0,0) write in step 3", 1, r, AREA_SCRATCH, z0, 0, 3);
      bus_job("u0_0 write in step 4", 1, r, AREA_OUTPUT, 0, 0, 4);
      bus_job("last output write", 1, d, AREA_OUTPUT, 2 * l - 1, 1023, 4);

      // a later error of the same job is not reported: the B error of Y_0
      // comes first and the read of W_(0,0) never happens
      bus_job("Y_0 write in step 1, then W_(0,0) read", 1, r, AREA_SCRATCH, 0, 0, 1, w0);
    endtask

    // the stop bound and the completion bound of the specification
    longint unsigned worst_stop_gap;
    longint unsigned worst_cpl_gap;

    function void report_stop(frs_ks_job job, string what);
      int j = job.mon % MON_JOBS;
      longint unsigned cpl_gap;
      if (job.mon < 0)
        return;
      if (mon.stop_gap_max[j] > worst_stop_gap)
        worst_stop_gap = mon.stop_gap_max[j];
      tb_check(mon.late_requests[j] == 0,
               $sformatf("%s: %0d requests later than 16 cycles after the stop", what,
                         mon.late_requests[j]));
      if (tb.irq_rise_cycle > mon.last_resp_cycle[j] && mon.last_resp_cycle[j] != 0) begin
        // irq rises a cycle after the status it follows, which is a cycle after the entry
        cpl_gap = tb.irq_rise_cycle - mon.last_resp_cycle[j] - 2;
        if (cpl_gap > worst_cpl_gap)
          worst_cpl_gap = cpl_gap;
        tb_check(cpl_gap <= 256,
                 $sformatf("%s: completion entry %0d cycles after the last response", what,
                           cpl_gap));
      end
    endfunction

    // ABORT once the job has reached the step
    task abort_in_step(int step, bit queued_same_tag);
      frs_ks_job job = fit_job(10, 3, 3, 2, 1);
      frs_ks_job queued;
      int j;
      longint unsigned taken;
      predict(job);
      expect_abort(job);
      if (queued_same_tag) begin
        queued = fit_job(10, 1, 1, 1, 1);
        queued.tag = job.tag;
        predict(queued);
      end
      submit(job);
      if (queued_same_tag)
        submit(queued);
      j = job.mon % MON_JOBS;
      while (mon.active == job.mon &&
             !(step == 0 ? mon.first_cycle[j] != 0 : mon.step_first[j][step] != 0))
        @(posedge tb.clk);
      if (step > 0)
        repeat ($urandom_range(0, 40)) @(posedge tb.clk);
      tb_check(mon.active == job.mon, $sformatf("job ended before step %0d was seen", step));
      reg_write(frs_ks_r_abort(), 32'(job.tag[15:0] ^ 16'h0001));
      abort_job(job, taken);
      $display("%0d: ABORT in step %0d taken in cycle %0d", tb.cycle, step, taken);
      if (queued_same_tag)
        cov.sample_ev(cov.EV_ABORT_QUEUED);
      finish(job);
      report_stop(job, $sformatf("ABORT in step %0d", step));
      if (queued_same_tag)
        finish(queued);
      forget(job);
      free(job);
      if (queued_same_tag)
        free(queued);
    endtask

    // ABORT right after SUBMIT: ABORTED when taken before the entry is
    // written, even for a bad descriptor
    task abort_early(bit bad, int delay);
      frs_ks_job job = fit_job(10, 1, 1, 1, 1);
      longint unsigned taken;
      longint unsigned written;
      if (bad)
        job.scr_addr = job.in_addr;
      predict(job);
      job.traffic_known = 0;
      stage(job);
      if (job.want_status != ST_BAD_JOB)
        job.mon = mon_push(job);
      snapshot(job);
      fork
        begin
          reg_write(frs_ks_r_submit(), 1);
          job.submit_cycle = axil.write_cycle;
        end
        begin
          while (tb.irq !== 1'b1)
            @(posedge tb.clk);
          written = tb.cycle - 1;
        end
        begin
          repeat (delay) @(posedge tb.clk);
          abort_job(job, taken);
        end
      join
      wait_cpl();
      pop_cpl(job);
      settled(job);
      // both outcomes are allowed before the job must have left the queue and
      // within a few cycles of the entry
      if (taken >= job.submit_cycle + 4 && taken + 3 < written ||
          frs_ks_f_cpl_status(job.cpl_info) == ST_ABORTED && taken <= written + 2)
        job.want_status = ST_ABORTED;
      $display("%0d: ABORT of a %s descriptor taken in cycle %0d, entry written in cycle %0d",
               tb.cycle, bad ? "bad" : "good", taken, written);
      check_entry(job);
      if (job.mon >= 0)
        mon.retire(job.mon);
      check_image(job);
      forget(job);
      free(job);
    endtask

    task test_abort();
      mem.rd_latency = 60;
      mem.b_latency = 200;
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int step = 0; step < 5; step++)
        abort_in_step(step, 0);
      abort_in_step(2, 1);
      abort_in_step(4, 1);
      for (int delay = 0; delay < 12; delay += 3) begin
        abort_early(1, delay);
        abort_early(0, delay);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      $display("MEASURE stop: requests at most %0d cycles after an abort or error (bound 16)",
               worst_stop_gap);
      $display("MEASURE stop: completion entry at most %0d cycles after the last response (bound 256)",
               worst_cpl_gap);
    endtask

    // reset in each step, then an access in the first cycle after reset
    task test_reset_mid_job();
      int unsigned value;
      for (int step = 0; step < 5; step++) begin
        frs_ks_job job = fit_job(10, 3, 3, 2, 1);
        int j;
        predict(job);
        job.traffic_known = 0;
        submit(job);
        j = job.mon % MON_JOBS;
        while (mon.active == job.mon &&
               !(step == 0 ? mon.first_cycle[j] != 0 : mon.step_first[j][step] != 0))
          @(posedge tb.clk);
        repeat ($urandom_range(0, 30)) @(posedge tb.clk);
        $display("%0d: reset in step %0d with %0d read and %0d write bursts outstanding",
                 tb.cycle, step, mem.rd_outstanding, mem.wr_outstanding);
        cov.sample_ev(cov.EV_RESET_IN_JOB);
        @(negedge tb.clk);
        tb.rst_n = 1'b0;
        mon.clear();
        inflight.delete();
        repeat (5) @(negedge tb.clk);
        if (step % 2 == 0) begin
          // a read presented in the first cycle that rst_n is sampled high
          axil.vif.arvalid = 1'b1;
          axil.vif.araddr = frs_ks_r_id();
          tb.rst_n = 1'b1;
          do @(posedge tb.clk); while (axil.vif.arready !== 1'b1);
          @(negedge tb.clk);
          axil.vif.arvalid = 1'b0;
          axil.vif.rready = 1'b1;
          do @(posedge tb.clk); while (axil.vif.rvalid !== 1'b1);
          value = axil.vif.rdata;
          @(negedge tb.clk);
          axil.vif.rready = 1'b0;
          tb_check(value == frs_ks_v_id(), $sformatf("ID read in the first cycle: %h", value));
        end else begin
          // a write presented in the first cycle
          axil.vif.awvalid = 1'b1;
          axil.vif.wvalid = 1'b1;
          axil.vif.awaddr = frs_ks_r_irq_enable();
          axil.vif.wdata = 1;
          tb.rst_n = 1'b1;
          do @(posedge tb.clk); while (!(axil.vif.awready === 1'b1 && axil.vif.wready === 1'b1));
          @(negedge tb.clk);
          axil.vif.awvalid = 1'b0;
          axil.vif.wvalid = 1'b0;
          axil.vif.bready = 1'b1;
          do @(posedge tb.clk); while (axil.vif.bvalid !== 1'b1);
          @(negedge tb.clk);
          axil.vif.bready = 1'b0;
          reg_expect(frs_ks_r_irq_enable(), 1, "IRQ_ENABLE written in the first cycle");
          reg_write(frs_ks_r_irq_enable(), 0);
        end
        reg_expect(frs_ks_r_status(), 0, "STATUS after a reset in a job");
        reg_expect(frs_ks_r_cpl_info(), 0, "CPL_INFO after a reset in a job");
        reg_expect(frs_ks_r_perf_cycles(), 0, "PERF_CYCLES after reset");
        reg_expect(frs_ks_r_job_cfg(), 0, "JOB_CFG after reset");
        repeat (300) @(posedge tb.clk);
        free(job);
        job = fit_job(10, 2, 2, 1, 1);
        run_and_free(job);
      end
    endtask

    // eight jobs waiting behind a running one, the ninth refused
    task test_job_queue_full();
      frs_ks_job first = fit_job(11, 4, 4, 2, 1);
      frs_ks_job jobs[$];
      frs_ks_job extra;
      int unsigned status;
      predict(first);
      submit(first);
      while (mon.first_cycle[first.mon % MON_JOBS] == 0)
        @(posedge tb.clk);
      for (int i = 0; i < 8; i++) begin
        frs_ks_job job = fit_job(10, 1, 1, 1, 1);
        predict(job);
        submit(job);
        jobs.push_back(job);
      end
      reg_read(frs_ks_r_status(), status);
      tb_check(frs_ks_f_status_jobs(status) == 8 && frs_ks_f_status_running(status) != 0,
               $sformatf("STATUS %h with 8 jobs waiting", status));
      extra = fit_job(10, 1, 1, 1, 1);
      predict(extra);
      submit(extra, 1);
      cov.sample_ev(cov.EV_JOB_QUEUE_FULL);
      reg_read(frs_ks_r_status(), status);
      tb_check(frs_ks_f_status_jobs(status) == 8,
               $sformatf("STATUS %h after a refused SUBMIT", status));
      finish(first);
      foreach (jobs[i]) begin
        finish(jobs[i]);
        free(jobs[i]);
      end
      repeat (2000) @(posedge tb.clk);
      reg_expect(frs_ks_r_status(), 0, "STATUS at the end, the refused job never ran");
      free(first);
      free(extra);
    endtask

    // eight entries unread: the ninth job waits with its entry, the tenth waits
    task test_cpl_queue_full();
      frs_ks_job jobs[$];
      int unsigned status;
      for (int i = 0; i < 10; i++) begin
        frs_ks_job job = fit_job(10, 1 + i % 2, 1 + i % 2, 1, 1);
        predict(job);
        jobs.push_back(job);
        if (i == 9)
          while (mon.active <= jobs[0].mon)
            @(posedge tb.clk);
        submit(job);
      end
      while (mon.active < jobs[9].mon)
        @(posedge tb.clk);
      repeat (5000) @(posedge tb.clk);
      reg_read(frs_ks_r_status(), status);
      tb_check(frs_ks_f_status_cpls(status) == 8 && frs_ks_f_status_running(status) != 0 &&
               frs_ks_f_status_jobs(status) == 1,
               $sformatf("STATUS %h with the completion queue full", status));
      cov.sample_ev(cov.EV_CPL_QUEUE_FULL);
      tb_check(mon.first_cycle[jobs[9].mon % MON_JOBS] == 0,
               "a job started while the ended one waited for a completion slot");
      // neither the job that waits for a slot nor a queued one can be aborted
      reg_write(frs_ks_r_abort(), 32'(jobs[8].tag[15:0]));
      reg_write(frs_ks_r_abort(), 32'(jobs[9].tag[15:0]));
      foreach (jobs[i]) begin
        finish(jobs[i]);
        free(jobs[i]);
      end
    endtask

    // irq follows IRQ_STATUS and IRQ_ENABLE, a cycle late
    task test_irq();
      frs_ks_job job = fit_job(10, 1, 1, 1, 1);
      int unsigned value;
      run_job(job);
      free(job);
      job = fit_job(10, 1, 1, 1, 1);
      predict(job);
      submit(job);
      while (mon.active == job.mon)
        @(posedge tb.clk);
      repeat (400) @(posedge tb.clk);
      reg_expect(frs_ks_r_irq_status(), frs_ks_v_irq_cpl(), "IRQ_STATUS with an entry");
      tb_check(tb.irq === 1'b0, "irq high with IRQ_ENABLE clear");
      reg_write(frs_ks_r_irq_enable(), 1);
      repeat (2) @(posedge tb.clk);
      tb_check(tb.irq === 1'b1, "irq low with an entry and IRQ_ENABLE set");
      reg_write(frs_ks_r_irq_enable(), 0);
      repeat (2) @(posedge tb.clk);
      tb_check(tb.irq === 1'b0, "irq high after IRQ_ENABLE was cleared");
      reg_write(frs_ks_r_irq_enable(), 1);
      pop_cpl(job);
      settled(job);
      check_entry(job);
      check_image(job);
      repeat (2) @(posedge tb.clk);
      tb_check(tb.irq === 1'b0, "irq high with the completion queue empty");
      reg_read(frs_ks_r_irq_status(), value);
      tb_check(value == 0, $sformatf("IRQ_STATUS %h with no entry", value));
      reg_write(frs_ks_r_irq_enable(), 0);
      free(job);
    endtask

    // transforms of a job: INTT of every d_i, NTT of every E limb, INTT of
    // every acc_(c,p_k) and NTT of every z_(c,i)
    function longint unsigned transforms(frs_ks_job job);
      return longint'(job.l) + longint'(job.dnum() * (job.l + job.k) - job.l) +
             longint'(2 * job.k) + longint'(2 * job.l);
    endfunction

    function longint unsigned lane_busy_cycles(frs_ks_job job);
      return transforms(job) * job.n() * longint'(job.log_n) / (2 * longint'(num_bf));
    endfunction

    // the counters against what the monitor saw, from reset
    task test_perf();
      frs_ks_job jobs[$];
      longint unsigned cycles = 0;
      longint unsigned lane_cycles = 0;
      longint unsigned beats = 0;
      int unsigned value;
      for (int i = 0; i < 3; i++) begin
        frs_ks_job job = i == 0 ? fit_job(10, 3, 3, 2, 2) : i == 1 ? fit_job(10, 2, 2, 1, 1) :
                         fit_job(10, 1, 1, 1, 1);
        jobs.push_back(job);
        run_job(job);
        cycles += job.cpl_cycles;
        lane_cycles += lane_busy_cycles(job);
        beats += longint'(job.dnum() * (job.l + job.k) - job.l + 2 * job.l) * job.n() / 4;
      end
      repeat (200) @(posedge tb.clk);
      reg_expect(frs_ks_r_perf_cycles(), 32'(cycles), "PERF_CYCLES against the sum of CPL_CYCLES");
      reg_expect(frs_ks_r_perf_rd_beats(), 32'(mon.total_r), "PERF_RD_BEATS against the R beats");
      reg_expect(frs_ks_r_perf_wr_beats(), 32'(mon.total_w), "PERF_WR_BEATS against the W beats");
      reg_expect(frs_ks_r_perf_bconv_busy(), 32'(beats),
                 "PERF_BCONV_BUSY against the conversion output beats");
      reg_expect(frs_ks_r_perf_lane_busy(), 32'(lane_cycles),
                 "PERF_LANE_BUSY against N log N / (2 NUM_BF) for every transform");
      // counters stand still while idle
      repeat (500) @(posedge tb.clk);
      reg_expect(frs_ks_r_perf_cycles(), 32'(cycles), "PERF_CYCLES while idle");
      foreach (jobs[i])
        free(jobs[i]);
    endtask

    // one job of the shape given by plusargs
    task test_shape();
      int log_n = plusarg_int("log_n", 10);
      int l = plusarg_int("l", 3);
      int kl = plusarg_int("kl", l);
      int k = plusarg_int("k", 2);
      int alpha = plusarg_int("alpha", 2);
      frs_ks_job job = fit_job(log_n, l, kl, k, alpha);
      if (plusarg_int("no_snapshot", 0))
        use_snapshots = 0;
      run_and_free(job);
    endtask

    `include "frs_ks_stream.svh"
    `include "frs_ks_measure.svh"
    `include "frs_ks_meet.svh"
  endclass

endpackage
