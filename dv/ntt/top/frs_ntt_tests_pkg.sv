`include "frs_ntt_defs.vh"

package frs_ntt_tests_pkg;
  import frs_tb_pkg::*;
  import frs_ntt_env_pkg::*;

`include "frs_ntt_stream.svh"

  class frs_ntt_tests extends frs_ntt_env;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 virtual frs_ntt_mon mon, int log_n_max, int num_lanes);
      super.new(tb, axil_bus, mem, mon, log_n_max, num_lanes);
    endfunction

    function int plusarg_int(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value))
        return value;
      return fallback;
    endfunction

    function int min_int(int a, int b);
      return a < b ? a : b;
    endfunction

    function real ratio(longint unsigned num, longint unsigned den);
      return den == 0 ? 0.0 : real'(num) / real'(den);
    endfunction

    task run(string name);
      mem_fast();
      case (name)
        "smoke": test_smoke();
        "registers": test_registers();
        "logn_sweep": test_logn_sweep();
        "limbs": test_limbs();
        "round_trip": test_round_trip();
        "in_place": test_in_place();
        "chain": test_chain();
        "alternate": test_alternate();
        "edge_residues": test_edge_residues();
        "param_checks": test_param_checks();
        "input_range": test_input_range();
        "bus_error": test_bus_error();
        "abort": test_abort();
        "reset_mid_job": test_reset_mid_job();
        "job_queue_full": test_job_queue_full();
        "cpl_queue_full": test_cpl_queue_full();
        "bad_jobs": test_bad_jobs();
        "random_stream": test_random_stream();
        "inverse_after_max": test_inverse_after_max();
        "rate": test_rate();
        "read_rate": test_read_rate();
        "irq": test_irq();
        "perf": test_perf();
        "checker_selftest": test_checker_selftest();
        "mixed_stream": run_mixed_stream(this);
        "abort_sweep": test_abort_sweep();
        "param_page": test_param_page();
        default: tb_fail($sformatf("unknown test '%s'", name));
      endcase
    endtask

    task check_identity();
      int unsigned build;
      reg_expect(`FRS_NTT_R_ID, `FRS_NTT_ID_VALUE, "ID");
      reg_expect(`FRS_NTT_R_VERSION, 32'h0001_0000, "VERSION");
      reg_read(`FRS_NTT_R_BUILD, build);
      tb_check(build[4:0] == 5'(log_n_max) && build[12:8] == 5'(num_lanes) &&
               build[31:13] == 0 && build[7:5] == 0,
               $sformatf("BUILD %h with LOG_N_MAX %0d NUM_LANES %0d", build, log_n_max,
                         num_lanes));
    endtask

    task test_smoke();
      frs_ntt_job job;
      check_identity();
      job = make_job(0, 10, 2);
      run_job(job);
      free(job);
      job = make_job(1, 10, 2);
      run_job(job);
      free(job);
    endtask

    // register map, refused writes and the reads of an empty completion queue
    task test_registers();
      int unsigned value;
      int unsigned offsets[10] = '{`FRS_NTT_R_JOB_CFG, `FRS_NTT_R_JOB_TAG, `FRS_NTT_R_JOB_SRC_LO,
                                   `FRS_NTT_R_JOB_SRC_HI, `FRS_NTT_R_JOB_DST_LO,
                                   `FRS_NTT_R_JOB_DST_HI, `FRS_NTT_R_JOB_SCR_LO,
                                   `FRS_NTT_R_JOB_SCR_HI, `FRS_NTT_R_JOB_PRM_LO,
                                   `FRS_NTT_R_JOB_PRM_HI};
      int unsigned holes[6] = '{12'h010, 12'h014, 12'h018, 12'h01C, 12'h068, 12'h06C};
      int unsigned masks[10] = '{32'h007F_01F1, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_00FF,
                                 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF, 32'h0000_00FF,
                                 32'hFFFF_FFFF, 32'h0000_00FF};
      check_identity();

      // reset values
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS after reset");
      foreach (offsets[i])
        reg_expect(offsets[i], 0, "staging register after reset");
      reg_expect(`FRS_NTT_R_CPL_INFO, 0, "CPL_INFO empty");
      reg_expect(`FRS_NTT_R_CPL_DETAIL, 0, "CPL_DETAIL empty");
      reg_expect(`FRS_NTT_R_CPL_CYCLES, 0, "CPL_CYCLES empty");
      reg_expect(`FRS_NTT_R_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      reg_expect(`FRS_NTT_R_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
      reg_expect(`FRS_NTT_R_PERF_CYCLES, 0, "PERF_CYCLES after reset");
      reg_expect(`FRS_NTT_R_PERF_RD_BEATS, 0, "PERF_RD_BEATS after reset");
      reg_expect(`FRS_NTT_R_PERF_WR_BEATS, 0, "PERF_WR_BEATS after reset");
      reg_expect(`FRS_NTT_R_PERF_LANE_BUSY, 0, "PERF_LANE_BUSY after reset");

      // staging registers keep their fields, other bits read 0
      foreach (offsets[i]) begin
        reg_write(offsets[i], 32'hFFFF_FFFF);
        reg_expect(offsets[i], masks[i], "staging register of all ones");
        reg_write(offsets[i], 32'h5A5A_A5A5);
        reg_expect(offsets[i], 32'h5A5A_A5A5 & masks[i], "staging register pattern");
        reg_write(offsets[i] | 3, 32'h0);
        reg_expect(offsets[i], 0, "staging register written with address bits 1:0 set");
      end
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 32'hFFFF_FFFF);
      reg_expect(`FRS_NTT_R_IRQ_ENABLE, 1, "IRQ_ENABLE of all ones");
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);

      // read-only and empty offsets
      reg_write(`FRS_NTT_R_ID, 0);
      reg_write(`FRS_NTT_R_VERSION, 0);
      reg_write(`FRS_NTT_R_STATUS, 32'hFFFF_FFFF);
      reg_write(`FRS_NTT_R_CPL_INFO, 32'hFFFF_FFFF);
      reg_write(`FRS_NTT_R_PERF_CYCLES, 32'hFFFF_FFFF);
      reg_write(`FRS_NTT_R_IRQ_STATUS, 1);
      check_identity();
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS after writes");
      reg_expect(`FRS_NTT_R_PERF_CYCLES, 0, "PERF_CYCLES after a write");
      reg_expect(`FRS_NTT_R_IRQ_STATUS, 0, "IRQ_STATUS after a write");
      for (int unsigned offset = 32'h080; offset < 32'h1000; offset += 32'h0C4) begin
        reg_write(offset, 32'hFFFF_FFFF);
        reg_expect(offset, 0, "offset without a register");
      end
      foreach (holes[i]) begin
        reg_write(holes[i], 32'hFFFF_FFFF);
        reg_expect(holes[i], 0, "offset without a register");
      end
      reg_read(`FRS_NTT_R_SUBMIT, value);
      tb_check(value == 0, $sformatf("SUBMIT reads %h", value));

      // a write and a read in the same cycle: the write first
      begin
        logic [1:0] resp;
        axil.write_and_read(`FRS_NTT_R_JOB_TAG, 32'h0000_BEEF, `FRS_NTT_R_JOB_TAG, resp, value);
        tb_check(resp == 2'd0 && value == 32'h0000_BEEF,
                 $sformatf("JOB_TAG read with its write reads %h, response %0d", value, resp));
      end

      // strobes and protection bits are ignored
      axil.vif.wstrb = 4'h0;
      axil.vif.awprot = 3'd7;
      axil.vif.arprot = 3'd7;
      reg_write(`FRS_NTT_R_JOB_SRC_LO, 32'h1234_5000);
      reg_expect(`FRS_NTT_R_JOB_SRC_LO, 32'h1234_5000, "JOB_SRC_LO written with no strobe");
      axil.vif.wstrb = 4'hF;
      axil.vif.awprot = 3'd0;
      axil.vif.arprot = 3'd0;

      // refused and harmless writes
      reg_write(`FRS_NTT_R_CPL_POP, 0, 2'd2);
      reg_write(`FRS_NTT_R_ABORT, 32'h1234);
      reg_write(`FRS_NTT_R_ABORT, 0);
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS after refused writes");
      if (tb.irq !== 1'b0)
        tb_fail("irq high with nothing completed");
    endtask

    // every logN of the build, both directions, odd and even
    task test_logn_sweep();
      int lo = plusarg_int("log_n_lo", 10);
      int hi = min_int(plusarg_int("log_n_hi", log_n_max), log_n_max);
      int limbs = plusarg_int("limbs", 2);
      frs_ntt_job job;
      for (int log_n = lo; log_n <= hi; log_n++)
        for (int inverse = 0; inverse < 2; inverse++) begin
          job = make_job(inverse[0], log_n, limbs);
          run_job(job);
          free(job);
        end
    endtask

    // L = 1 and L = 64
    task test_limbs();
      int log_n = plusarg_int("log_n", 10);
      int limbs = plusarg_int("limbs", 64);
      frs_ntt_job job;
      for (int inverse = 0; inverse < 2; inverse++) begin
        job = make_job(inverse[0], log_n, limbs, FILL_RANDOM, Q_MIXED);
        run_job(job);
        free(job);
      end
    endtask

    // compare the destination of job with the source of another
    function void check_identity_of(frs_ntt_job last, frs_ntt_job first);
      int bad = 0;
      for (longint unsigned k = 0; k < first.n() * longint'(first.limbs); k++)
        if (frs_mem_rd64(last.dst + 8 * k) != frs_mem_rd64(first.src + 8 * k))
          bad++;
      tb_check(bad == 0, $sformatf("round trip %s then %s: %0d words differ from the start",
                                   first.describe(), last.describe(), bad));
    endfunction

    // forward then inverse and the reverse, chained through memory
    task test_round_trip();
      int hi = min_int(plusarg_int("log_n_hi", 12), log_n_max);
      int sizes[3] = '{10, min_int(11, hi), hi};
      foreach (sizes[i])
        for (int first = 0; first < 2; first++) begin
          frs_ntt_job there = make_job(first[0], sizes[i], 3, i == 0 ? FILL_EDGE : FILL_RANDOM);
          frs_ntt_job back = new_job(!first[0], sizes[i], 3);
          back.src = there.dst;
          back.prm = there.prm;
          back.scr = there.scr;
          back.dst = alloc(there.data_bytes());
          frs_ntt_m_fill_marker(back.dst, there.n() * 3);
          predict(there);
          predict(back, there.model);
          submit(there);
          submit(back);
          finish(there);
          finish(back);
          check_identity_of(back, there);
          free(there);
          free(back);
        end
    endtask

    task test_in_place();
      for (int inverse = 0; inverse < 2; inverse++)
        for (int size = 0; size < 2; size++) begin
          frs_ntt_job job = make_job(inverse[0], size ? min_int(12, log_n_max) : 10, 3,
                                     FILL_RANDOM, Q_MIXED, 1);
          run_job(job);
          free(job);
        end
    endtask

    // the second job reads what the first writes, submitted before the first ends
    task test_chain();
      longint unsigned irq_rise;
      frs_ntt_job first = make_job(0, 11 > log_n_max ? log_n_max : 11, 4);
      frs_ntt_job second = new_job(1, first.log_n, 4);
      frs_ntt_job third = new_job(0, first.log_n, 4);
      second.src = first.dst;
      second.dst = alloc(first.data_bytes());
      second.scr = alloc(8 * first.n());
      second.prm = first.prm;
      frs_ntt_m_fill_marker(second.dst, first.n() * 4);
      third.src = second.dst;
      third.dst = second.dst;
      third.scr = first.scr;
      third.prm = first.prm;
      predict(first);
      predict(second, first.model);
      predict(third, second.model);
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      submit(first);
      submit(second);
      submit(third);

      // irq rises the cycle after the first entry is written, and the
      // second job may read only after that
      wait_cpl();
      irq_rise = tb.irq_rise_cycle;
      pop_cpl(first);
      check_entry(first);
      check_image(first);
      while (mon.first_cycle[second.mon % MON_JOBS] == 0)
        @(posedge tb.clk);
      tb_check(mon.first_cycle[second.mon % MON_JOBS] + 1 >= irq_rise,
               $sformatf("second job read in cycle %0d, irq of the first entry rose in cycle %0d",
                         mon.first_cycle[second.mon % MON_JOBS], irq_rise));
      finish(second);
      check_identity_of(second, first);
      finish(third);
      free(first);
      free(second);
      free(third);
    endtask

    // direction and logN change from job to job, all queued together
    task test_alternate();
      frs_ntt_job jobs[$];
      int hi = min_int(plusarg_int("log_n_hi", 13), log_n_max);
      int sizes[8] = '{10, hi, 11, hi - 1, 12, 10, hi, 11};
      foreach (sizes[i]) begin
        frs_ntt_job job = make_job(i[0], min_int(sizes[i], hi), 1 + i % 3);
        predict(job);
        jobs.push_back(job);
      end
      foreach (jobs[i])
        submit(jobs[i]);
      foreach (jobs[i]) begin
        finish(jobs[i]);
        free(jobs[i]);
      end
    endtask

    // residues at the ends of their range and moduli at the ends of theirs
    task test_edge_residues();
      int patterns[5] = '{FILL_EDGE, FILL_MINUS_ONE, FILL_ZERO, FILL_IMPULSE, FILL_INDEX};
      int log_n = plusarg_int("log_n", 11 > log_n_max ? log_n_max : 11);
      longint unsigned psi;
      longint unsigned q;
      frs_ntt_job job;
      foreach (patterns[p])
        for (int inverse = 0; inverse < 2; inverse++) begin
          job = make_job(inverse[0], log_n, 2, patterns[p], p % 2 ? Q_SMALL : Q_LARGE);
          run_job(job);
          free(job);
        end

      // the largest and the smallest modulus, and the largest psi
      for (int inverse = 0; inverse < 2; inverse++) begin
        job = make_job(inverse[0], log_n, 3, FILL_EDGE, Q_LARGE);
        q = frs_ntt_m_prime(log_n, 0);
        frs_mem_wr64(job.prm, q);
        frs_mem_wr64(job.prm + 8, frs_ntt_m_find_psi(q, log_n, 77));
        q = frs_ntt_m_small_prime(log_n, 0);
        frs_mem_wr64(job.prm + 16, q);
        frs_mem_wr64(job.prm + 24, q - frs_ntt_m_find_psi(q, log_n, 5));
        frs_ntt_m_fill(job.src, job.prm, log_n, 3, FILL_EDGE, 99);
        run_job(job);
        free(job);
      end

      // a composite modulus passes the checks and is transformed
      q = frs_ntt_m_composite(10, psi);
      if (q != 0)
        for (int inverse = 0; inverse < 2; inverse++) begin
          job = make_job(inverse[0], 10, 1, FILL_RANDOM, Q_LARGE);
          frs_mem_wr64(job.prm, q);
          frs_mem_wr64(job.prm + 8, psi);
          frs_ntt_m_fill(job.src, job.prm, 10, 1, FILL_EDGE, 5);
          run_job(job);
          free(job);
        end
    endtask

    // each check failing at limb 0 and at limb L - 1, and nothing written
    task test_param_checks();
      int log_n = 10;
      int limbs = plusarg_int("limbs", 5);
      for (int check = 1; check <= 5; check++)
        for (int at_end = 0; at_end < 2; at_end++) begin
          frs_ntt_job job = make_job(at_end[0], log_n, limbs);
          int limb = at_end ? limbs - 1 : 0;
          longint unsigned q = frs_mem_rd64(job.prm + 16 * limb);
          longint unsigned psi = frs_mem_rd64(job.prm + 16 * limb + 8);
          case (check)
            1: q = at_end ? 64'd1 << 36 : 64'h8000_0000_0000_0001;
            2: q = q + 1;
            3: q = q + (64'd1 << log_n);
            4: psi = at_end ? q : 64'd1;
            default: psi = at_end ? q - 1 : frs_ntt_m_powmod(psi, 2, q);
          endcase
          frs_mem_wr64(job.prm + 16 * limb, q);
          frs_mem_wr64(job.prm + 16 * limb + 8, psi);
          predict(job);
          tb_check(job.want_status == ST_PARAM && job.want_limb == limb && job.want_check == check,
                   $sformatf("model gives status %0d limb %0d check %0d for check %0d at limb %0d",
                             job.want_status, job.want_limb, job.want_check, check, limb));
          submit(job);
          finish(job);
          tb_check(mon_count("prm", job.mon) == longint'((limbs + 1) / 2) &&
                   mon_count("r", job.mon) == longint'((limbs + 1) / 2),
                   $sformatf("%s: %0d parameter beats and %0d beats in all, expected %0d",
                             job.describe(), mon_count("prm", job.mon), mon_count("r", job.mon),
                             (limbs + 1) / 2));
          free(job);
        end
    endtask

    // poke a scratch word once every pass-1 write of the limb is answered
    task corrupt_scratch_after(frs_ntt_job job, int limb, int word, longint unsigned value);
      longint unsigned want = longint'(limb + 1) * job.n() / longint'(num_lanes);
      int j = job.mon % MON_JOBS;
      while (mon.scr_b < want && mon.active == job.mon)
        @(posedge tb.clk);
      frs_mem_wr64(job.scr + 8 * longint'(word), value);
    endtask

    // a source word in pass 1 and a scratch word in pass 2, first and last limb
    task test_input_range();
      int log_n = min_int(11, log_n_max);
      int limbs = 3;
      longint unsigned values[3];
      for (int kind = 0; kind < 3; kind++)
        for (int limb = 0; limb < limbs; limb += limbs - 1) begin
          frs_ntt_job job = make_job(kind[0], log_n, limbs);
          longint unsigned q = frs_mem_rd64(job.prm + 16 * limb);
          longint unsigned word = (job.n() - 1 - longint'(kind) * 5) % job.n();
          values = '{q, (64'd1 << 36) | 64'd3, 64'd1 << 63};
          frs_mem_wr64(job.src + 8 * (job.n() * longint'(limb) + word), values[kind]);
          predict(job);
          tb_check(job.want_status == ST_INPUT_RANGE && job.want_limb == limb &&
                   job.want_phase == 1, "model result of a source word out of range");
          submit(job);
          finish(job);
          free(job);
        end
      for (int limb = 0; limb < limbs; limb += limbs - 1) begin
        frs_ntt_job job = make_job(limb == 0, log_n, limbs);
        longint unsigned q = frs_mem_rd64(job.prm + 16 * limb);
        int word = int'(job.n()) - 2;
        longint unsigned value = limb == 0 ? q : 64'd1 << 36;
        frs_ntt_m_job_set(job.model, int'(job.inverse), job.log_n, job.limbs, job.tag, job.src,
                          job.dst, job.scr, job.prm);
        frs_ntt_m_job_corrupt_scratch(job.model, limb, word, value);
        void'(frs_ntt_m_job_run(job.model, -1));
        job.want_status = frs_ntt_m_job_status(job.model);
        job.want_limb = frs_ntt_m_job_limb(job.model);
        job.want_phase = frs_ntt_m_job_phase(job.model);
        job.want_check = 0;
        job.traffic_known = 0;
        tb_check(job.want_status == ST_INPUT_RANGE && job.want_limb == limb &&
                 job.want_phase == 2, "model result of a scratch word out of range");
        submit(job);
        corrupt_scratch_after(job, limb, word, value);
        finish(job);
        free(job);
      end
    endtask

    // One job per injection point: an R beat or a B response of the given
    // count since the job was submitted, or covering an address.
    task bus_error_job(bit channel, logic [1:0] resp, int count, longint unsigned offset,
                       int area, int limbs, int want_limb, int want_phase, string what);
      frs_ntt_job job = make_job($urandom_range(0, 1), min_int(11, log_n_max), limbs);
      predict(job);
      job.traffic_known = 0;
      job.fields_from_monitor = 1;
      job.want_status = ST_BUS_ERROR;
      job.want_channel = channel;
      job.want_resp = int'(resp);
      job.want_limb = want_limb;
      job.want_phase = want_phase;
      $display("%0d: injecting %s on %s: %s", tb.cycle, resp == 2'd2 ? "SLVERR" : "DECERR",
               channel ? "B" : "R", what);
      if (count > 0) begin
        if (channel)
          mem.arm_b_error(count, resp);
        else
          mem.arm_r_error(count, resp);
      end else begin
        longint unsigned base = area == 0 ? job.prm : area == 1 ? job.src :
                                area == 2 ? job.scr : job.dst;
        if (channel)
          mem.arm_b_error_at(base + offset, resp);
        else
          mem.arm_r_error_at(base + offset, resp);
      end
      submit(job);
      finish(job);
      mem.inj_r_beat = 0;
      mem.inj_r_addr_en = 0;
      mem.inj_b_burst = 0;
      mem.inj_b_addr_en = 0;
      free(job);
    endtask

    task test_bus_error();
      int log_n = min_int(11, log_n_max);
      longint unsigned n = 64'd1 << log_n;
      longint unsigned pass_beats = n / 4;
      longint unsigned segs = n / longint'(num_lanes);
      logic [1:0] responses[2] = '{2'd2, 2'd3};
      mem.rd_latency = 40;
      mem.b_latency = 60;
      foreach (responses[i]) begin
        logic [1:0] resp = responses[i];

        // R: parameters, pass 1, last beat of pass 1, pass 2, last beat of pass 2
        bus_error_job(0, resp, 1, 0, 0, 3, 0, 0, "first parameter beat");
        bus_error_job(0, resp, 0, 8 * (n + 20), 1, 3, 1, 1, "a pass-1 beat of limb 1");
        bus_error_job(0, resp, int'(1 + pass_beats), 0, 0, 1, 0, 1, "last beat of pass 1");
        bus_error_job(0, resp, 0, 8 * (n / 2), 2, 1, 0, 2, "a pass-2 beat");
        bus_error_job(0, resp, int'(1 + 2 * pass_beats), 0, 0, 1, 0, 2,
                      "last beat of pass 2 and of the job");

        // B: pass 1, last of pass 1, pass 2, last of pass 2
        bus_error_job(1, resp, 2, 0, 0, 2, 0, 1, "second pass-1 write");
        bus_error_job(1, resp, int'(segs), 0, 0, 1, 0, 1, "last write of pass 1");
        bus_error_job(1, resp, 0, 8 * (n + 8), 3, 2, 1, 2, "a pass-2 write of limb 1");
        bus_error_job(1, resp, int'(2 * segs), 0, 0, 1, 0, 2,
                      "last write of pass 2 and of the job");
      end
    endtask

    // ABORT once writes of the pass are outstanding
    task abort_in_pass(int pass, bit with_other_tags);
      frs_ntt_job job = make_job(pass == 2, min_int(12, log_n_max), 2);
      frs_ntt_job queued = make_job(0, 10, 1);
      int j;
      longint unsigned taken;
      predict(job);
      predict(queued);
      job.traffic_known = 0;
      job.want_status = ST_ABORTED;
      job.want_limb = 0;
      job.want_phase = 0;
      submit(job);
      if (with_other_tags)
        submit(queued);
      j = job.mon % MON_JOBS;
      while (mon.active == job.mon &&
             !(pass == 1 ? mon.scr_aw > mon.scr_b : mon.aw_bursts[j] > mon.scr_aw &&
               mon.aw_bursts[j] > mon.b_done[j]))
        @(posedge tb.clk);
      if (with_other_tags) begin
        reg_write(`FRS_NTT_R_ABORT, 32'(queued.tag));
        reg_write(`FRS_NTT_R_ABORT, 32'(job.tag ^ 16'h8000));
      end
      abort_job(job, taken);
      $display("%0d: ABORT in pass %0d with %0d of %0d writes answered", tb.cycle, pass,
               mon.b_done[j], mon.aw_bursts[j]);
      finish(job);
      if (with_other_tags) begin
        finish(queued);
        reg_write(`FRS_NTT_R_ABORT, 32'(queued.tag));
      end
      free(job);
      free(queued);
    endtask

    // the monitor ends an aborted job at the rise of irq, because the queued
    // job may read before the test sees the entry
    // the ABORT write and the cycle the port takes it
    task abort_job(frs_ntt_job job, output longint unsigned taken);
      fork
        reg_write(`FRS_NTT_R_ABORT, 32'(job.tag));
        begin
          do
            @(posedge tb.clk);
          while (!(axil.vif.awvalid === 1'b1 && axil.vif.awready === 1'b1 &&
                   axil.vif.wvalid === 1'b1 && axil.vif.wready === 1'b1));
          taken = tb.cycle;
          if (job.mon >= 0)
            mon.note_abort(job.mon);
        end
      join
    endtask

    // ABORT right after SUBMIT: ABORTED when taken before the entry is
    // written, even for a bad descriptor
    task abort_early(bit bad, int delay);
      frs_ntt_job job = make_job(0, 10, 2);
      longint unsigned taken;
      longint unsigned written;
      int unsigned info;
      if (bad)
        job.scr = job.src;
      predict(job);
      job.traffic_known = 0;
      stage(job);
      if (job.want_status != ST_BAD_JOB)
        job.mon = mon_push(job, 0);
      job.submit_cycle = tb.cycle;
      fork
        reg_write(`FRS_NTT_R_SUBMIT, 0);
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
      // the two cycles are sampled by the test, so a few cycles either way
      // of the entry allow both outcomes
      if (taken + 3 < written) begin
        job.want_status = ST_ABORTED;
        job.want_limb = 0;
        job.want_phase = 0;
        job.want_check = 0;
      end else if (taken <= written + 2) begin
        info = job.cpl_info;
        if (info[23:16] == ST_ABORTED) begin
          job.want_status = ST_ABORTED;
          job.want_limb = 0;
          job.want_phase = 0;
          job.want_check = 0;
        end
      end
      $display("%0d: ABORT %s descriptor taken in cycle %0d, entry written in cycle %0d",
               tb.cycle, bad ? "bad" : "good", taken, written);
      check_entry(job);
      if (job.mon >= 0)
        mon.retire(job.mon);
      check_image(job);
      free(job);
    endtask

    task test_abort();
      mem.rd_latency = 60;
      mem.b_latency = 300;
      abort_in_pass(1, 0);
      abort_in_pass(2, 0);
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      abort_in_pass(1, 1);
      abort_in_pass(2, 1);
      for (int delay = 0; delay < 12; delay += 3) begin
        abort_early(1, delay);
        abort_early(0, delay);
      end
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);
    endtask

    // reset with bursts in flight, then a register access in the first cycle
    task test_reset_mid_job();
      frs_ntt_job job = make_job(1, min_int(12, log_n_max), 3);
      frs_ntt_job after;
      int unsigned value;
      mem.rd_latency = 100;
      mem.b_latency = 200;
      predict(job);
      job.traffic_known = 0;
      submit(job);
      // both directions in flight if the block overlaps them, else either
      for (int waited = 0; waited < 200000; waited++) begin
        if (mem.wr_outstanding > 0 && mem.rd_outstanding > 0)
          break;
        if (waited > 5000 && mem.wr_outstanding + mem.rd_outstanding > 0)
          break;
        @(posedge tb.clk);
      end
      tb_check(mem.wr_outstanding + mem.rd_outstanding > 0, "no burst in flight to reset into");
      $display("%0d: reset with %0d read and %0d write bursts outstanding", tb.cycle,
               mem.rd_outstanding, mem.wr_outstanding);
      @(negedge tb.clk);
      tb.rst_n = 1'b0;
      mon.clear();
      repeat (5) @(negedge tb.clk);
      tb.rst_n = 1'b1;
      axil.read(`FRS_NTT_R_ID, value);
      tb_check(value == `FRS_NTT_ID_VALUE,
               $sformatf("ID read in the first cycle after reset: %h", value));
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS after reset in a job");
      reg_expect(`FRS_NTT_R_CPL_INFO, 0, "CPL_INFO after reset in a job");
      reg_expect(`FRS_NTT_R_PERF_RD_BEATS, 0, "PERF_RD_BEATS after reset");
      repeat (500) @(posedge tb.clk);
      free(job);

      // a write as the very first access, then a job
      @(negedge tb.clk);
      tb.rst_n = 1'b0;
      repeat (3) @(negedge tb.clk);
      tb.rst_n = 1'b1;
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      reg_expect(`FRS_NTT_R_IRQ_ENABLE, 1, "IRQ_ENABLE written in the first cycle");
      after = make_job(0, min_int(11, log_n_max), 2);
      run_job(after);
      free(after);
    endtask

    // eight jobs waiting behind a running one, the ninth refused
    task test_job_queue_full();
      frs_ntt_job first = make_job(0, min_int(12, log_n_max), 4);
      frs_ntt_job jobs[$];
      frs_ntt_job extra;
      int unsigned status;
      mem.rd_latency = 200;
      predict(first);
      submit(first);
      while (mon.first_cycle[first.mon % MON_JOBS] == 0)
        @(posedge tb.clk);
      for (int i = 0; i < 8; i++) begin
        frs_ntt_job job = make_job(i[0], 10, 1);
        predict(job);
        submit(job);
        jobs.push_back(job);
      end
      reg_read(`FRS_NTT_R_STATUS, status);
      tb_check(status[3:0] == 8 && status[16], $sformatf("STATUS %h with 8 jobs waiting", status));
      extra = make_job(0, 10, 1);
      predict(extra);
      submit(extra, 1);
      reg_read(`FRS_NTT_R_STATUS, status);
      tb_check(status[3:0] == 8, $sformatf("STATUS %h after a refused SUBMIT", status));
      finish(first);
      foreach (jobs[i]) begin
        finish(jobs[i]);
        free(jobs[i]);
      end
      repeat (2000) @(posedge tb.clk);
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS at the end, the refused job never ran");
      free(first);
      free(extra);
    endtask

    // eight entries unread: the ninth job waits with its entry, the tenth waits
    task test_cpl_queue_full();
      frs_ntt_job jobs[$];
      int unsigned status;
      for (int i = 0; i < 10; i++) begin
        frs_ntt_job job = make_job(i[0], 10, 1 + i % 2);
        predict(job);
        jobs.push_back(job);
        if (i == 9)
          while (mon.active <= jobs[0].mon)
            @(posedge tb.clk);
        submit(job);
      end
      while (mon.active < jobs[9].mon)
        @(posedge tb.clk);
      repeat (3000) @(posedge tb.clk);
      reg_read(`FRS_NTT_R_STATUS, status);
      tb_check(status[11:8] == 8 && status[16] && status[3:0] == 1,
               $sformatf("STATUS %h with a full completion queue", status));
      tb_check(mon.first_cycle[jobs[9].mon % MON_JOBS] == 0,
               "the tenth job started while the ninth held its entry");
      reg_write(`FRS_NTT_R_ABORT, 32'(jobs[8].tag));
      foreach (jobs[i]) begin
        finish(jobs[i]);
        free(jobs[i]);
      end
      reg_expect(`FRS_NTT_R_STATUS, 0, "STATUS at the end");
    endtask

    // one descriptor with a field changed
    task bad_job(string what, int log_n, int limbs, longint unsigned src, longint unsigned dst,
                 longint unsigned scr, longint unsigned prm, bit want_bad);
      frs_ntt_job job = new_job($urandom_range(0, 1), log_n, limbs);
      job.src = src;
      job.dst = dst;
      job.scr = scr;
      job.prm = prm;
      predict(job);
      tb_check((job.want_status == ST_BAD_JOB) == want_bad,
               $sformatf("%s: model status %0d", what, job.want_status));
      $display("%0d: descriptor %s", tb.cycle, what);
      if (job.want_status != ST_BAD_JOB) begin
        if (limbs <= 64 && log_n <= log_n_max && log_n >= 10) begin
          frs_ntt_m_write_params(prm, limbs, log_n, Q_MIXED, job.tag);
          frs_ntt_m_fill(src, prm, log_n, limbs, FILL_RANDOM, job.tag);
          if (dst != src)
            frs_ntt_m_fill_marker(dst, job.n() * longint'(limbs));
          predict(job);
        end
      end
      submit(job);
      finish(job);
      free(job);
    endtask

    // every rule of a valid descriptor, and every kind of overlap
    task test_bad_jobs();
      int log_n = min_int(11, log_n_max);
      int limbs = 3;
      longint unsigned limb_bytes = 64'd8 << log_n;
      longint unsigned data = limb_bytes * longint'(limbs);
      longint unsigned top = 64'd1 << 40;
      longint unsigned src = alloc(4 * data);
      longint unsigned dst = alloc(data);
      longint unsigned scr = alloc(limb_bytes);
      longint unsigned prm = alloc(4096);

      bad_job("logN 9", 9, limbs, src, dst, scr, prm, 1);
      bad_job("logN 0", 0, limbs, src, dst, scr, prm, 1);
      bad_job("logN above LOG_N_MAX", log_n_max + 1, limbs, src, dst, scr, prm, 1);
      bad_job("logN 31", 31, limbs, src, dst, scr, prm, 1);
      bad_job("L 0", log_n, 0, src, dst, scr, prm, 1);
      bad_job("L 65", log_n, 65, src, dst, scr, prm, 1);
      bad_job("L 127", log_n, 127, src, dst, scr, prm, 1);
      bad_job("source not 4 KiB aligned", log_n, limbs, src + 2048, dst, scr, prm, 1);
      bad_job("destination not 4 KiB aligned", log_n, limbs, src, dst + 32, scr, prm, 1);
      bad_job("scratch not 4 KiB aligned", log_n, limbs, src, dst, scr + 8, prm, 1);
      bad_job("parameters not 32-byte aligned", log_n, limbs, src, dst, scr, prm + 16, 1);
      bad_job("source ends above 2^40", log_n, limbs, top - 4096, dst, scr, prm, 1);
      bad_job("destination ends above 2^40", log_n, limbs, src, top - data + 4096, scr, prm, 1);
      bad_job("scratch ends above 2^40", log_n, limbs, src, dst, top - 4096, prm, 1);
      bad_job("parameters end above 2^40", log_n, limbs, src, dst, scr, top - 32, 1);

      // overlaps, each pair and each side
      bad_job("destination one limb into the source", log_n, limbs, src, src + limb_bytes, scr,
              prm, 1);
      bad_job("destination ending in the source", log_n, limbs, src + data, src + 4096, scr, prm,
              1);
      bad_job("scratch in the source", log_n, limbs, src, dst, src + 2 * limb_bytes, prm, 1);
      bad_job("scratch over the start of the destination", log_n, limbs, src, dst, dst, prm, 1);
      bad_job("scratch in an in-place area", log_n, limbs, src, src, src + limb_bytes, prm, 1);
      bad_job("parameters in the source", log_n, limbs, src, dst, scr, src + data - 32, 1);
      bad_job("parameters in the destination", log_n, limbs, src, dst, scr, dst + 64, 1);
      bad_job("parameters in the scratch", log_n, limbs, src, dst, scr, scr + limb_bytes - 32, 1);

      // just inside the rules
      bad_job("in place", log_n, limbs, src, src, scr, prm, 0);
      bad_job("destination right after the source", log_n, limbs, src, src + data, scr, prm, 0);
      bad_job("parameters right after the scratch", log_n, limbs, src, dst, scr,
              scr + limb_bytes, 0);
      tb_check(mon.stray == 0, $sformatf("%0d accesses with no job running", mon.stray));
    endtask

    // jobs of random shape, queued while there is room
    task test_random_stream();
      int count = plusarg_int("jobs", 30);
      int hi = min_int(plusarg_int("log_n_hi", 12), log_n_max);
      frs_ntt_job pending[$];
      int submitted = 0;
      int unsigned status;
      while (submitted < count || pending.size() > 0) begin
        if (submitted < count && pending.size() < 6) begin
          frs_ntt_job job;
          int kind = $urandom_range(0, 19);
          int log_n = $urandom_range(10, hi);
          job = make_job($urandom_range(0, 1), log_n, $urandom_range(1, 4),
                         $urandom_range(0, 1) ? FILL_RANDOM : FILL_EDGE, $urandom_range(0, 2),
                         kind == 1);
          if (kind == 2)
            job.scr = job.src;
          if (kind == 3)
            frs_mem_wr64(job.prm + 16 * longint'($urandom_range(0, job.limbs - 1)), 64'd4);
          if (kind == 4)
            job.log_n = log_n_max + 1;
          predict(job);
          if (kind == 5 || kind == 6) begin
            mem.rd_latency = $urandom_range(1, 250);
            mem.b_latency = $urandom_range(1, 250);
            mem.set_backpressure($urandom_range(0, 40));
          end
          if ((kind == 7 || kind == 8) && job.want_status == ST_OK) begin
            // a bus error at a random beat or burst, with the queue drained
            // first so that the count starts at this job
            longint unsigned beats = longint'((job.limbs + 1) / 2) + job.n() / 2 * longint'(job.limbs);
            longint unsigned bursts = 2 * job.n() / longint'(num_lanes) * longint'(job.limbs);
            while (pending.size() > 0) begin
              frs_ntt_job done = pending.pop_front();
              finish(done);
              free(done);
            end
            job.traffic_known = 0;
            job.fields_from_monitor = 1;
            job.want_status = ST_BUS_ERROR;
            job.want_channel = kind == 8;
            job.want_resp = $urandom_range(2, 3);
            job.want_limb = -1;
            job.want_phase = -1;
            if (kind == 8)
              mem.arm_b_error(int'($urandom_range(1, int'(bursts))), 2'(job.want_resp));
            else
              mem.arm_r_error(int'($urandom_range(1, int'(beats))), 2'(job.want_resp));
            submit(job);
            finish(job);
            mem.inj_r_beat = 0;
            mem.inj_b_burst = 0;
            free(job);
          end else begin
            submit(job);
            pending.push_back(job);
          end
          submitted++;
        end else begin
          frs_ntt_job job = pending.pop_front();
          finish(job);
          free(job);
        end
      end
      reg_read(`FRS_NTT_R_STATUS, status);
      tb_check(status == 0, $sformatf("STATUS %h at the end", status));
    endtask

    // inverse at logN 10 right after a job at LOG_N_MAX
    task test_inverse_after_max();
      frs_ntt_job big = make_job(0, log_n_max, 1);
      frs_ntt_job short_inv = make_job(1, 10, 2);
      frs_ntt_job short_fwd = make_job(0, 10, 1);
      predict(big);
      predict(short_inv);
      predict(short_fwd);
      submit(big);
      submit(short_inv);
      submit(short_fwd);
      finish(big);
      finish(short_inv);
      finish(short_fwd);
      free(big);
      free(short_inv);
      free(short_fwd);
    endtask

    // pass-2 read rate over the limbs of the job, every pass-2 beat counted
    function void report_pass2_rate(string tag, frs_ntt_job job);
      longint unsigned beats = 0;
      longint unsigned span = 0;
      for (int l = 0; l < job.limbs; l++)
        if (mon.p2_last[l] >= mon.p2_first[l] && mon.p2_beats[l] > 0) begin
          beats += mon.p2_beats[l];
          span += mon.p2_last[l] - mon.p2_first[l] + 1;
        end
      $display("MEASURE pass2_read_rate %s %0d_lanes %.3f beats_per_cycle (%0d beats in %0d cycles)",
               tag, num_lanes, ratio(beats, span), beats, span);
      tb_check(beats == job.n() / 4 * longint'(job.limbs) && span > 0,
               $sformatf("pass-2 read rate not measured: %0d beats in %0d cycles", beats, span));
    endfunction

    // throughput at 200-cycle read latency and 25% random ready and valid low
    task test_rate();
      int limbs = plusarg_int("limbs", 8);
      int log_n = min_int(plusarg_int("log_n", 17), log_n_max);
      int inverse = plusarg_int("inverse", 0);
      frs_ntt_job job = make_job(inverse[0], log_n, limbs);
      real per_limb;
      mem_slow();
      mon.clear_measures();
      predict(job);
      submit(job);
      wait_cpl();
      pop_cpl(job);
      check_entry(job);
      report_pass2_rate(inverse ? "inverse" : "forward", job);
      $display("MEASURE read_beats_in_flight_max %0d write_beats_awaiting_b_max %0d",
               mon.rd_beats_out_max, mon.wr_beats_out_max);
      check_image(job);
      per_limb = ratio(job.cpl_cycles, limbs);
      $display("MEASURE cycles_per_limb %s %.1f (N=%0d L=%0d NUM_LANES=%0d)",
               inverse ? "inverse" : "forward", per_limb, job.n(), limbs, num_lanes);
      if (log_n == 17 && num_lanes == 16 && limbs == 8)
        tb_check(per_limb <= 100000.0, $sformatf("%.1f cycles per limb, above 100,000", per_limb));
      free(job);
    endtask

    // read rates at this lane count; the window must reach 256 beats
    task test_read_rate();
      int limbs = plusarg_int("limbs", 2);
      for (int inverse = 0; inverse < 2; inverse++) begin
        frs_ntt_job job = make_job(inverse[0], log_n_max, limbs);
        mem_slow();
        while (mon.running())
          @(posedge tb.clk);
        mon.clear_measures();
        run_job(job);
        report_pass2_rate(inverse ? "inverse" : "forward", job);
        $display("MEASURE read_rate %s %0d_lanes %.3f beats_per_cycle",
                 inverse ? "inverse" : "forward", num_lanes,
                 ratio(mon_count("r", job.mon), mon_count("last", job.mon) -
                       mon_count("first", job.mon) + 1));
        free(job);
      end

      // with no backpressure and long latencies the windows are the only limit
      begin
        frs_ntt_job job = make_job(0, log_n_max, 1);
        mem.rd_latency = 400;
        mem.b_latency = 1000;
        mem.set_backpressure(0);
        while (mon.running())
          @(posedge tb.clk);
        mon.clear_measures();
        run_job(job);
        $display("MEASURE read_beats_in_flight_max %0d_lanes %0d", num_lanes,
                 mon.rd_beats_out_max);
        $display("MEASURE write_beats_awaiting_b_max %0d_lanes %0d", num_lanes,
                 mon.wr_beats_out_max);
        tb_check(mon.rd_beats_out_max >= 256,
                 $sformatf("at most %0d read beats in flight, below 256", mon.rd_beats_out_max));
        tb_check(mon.wr_beats_out_max >= 128,
                 $sformatf("at most %0d write beats awaiting B, below 128", mon.wr_beats_out_max));
        free(job);
      end
    endtask

    // irq follows IRQ_STATUS and IRQ_ENABLE one cycle later
    task test_irq();
      frs_ntt_job job = make_job(0, 10, 1);
      int unsigned value;
      predict(job);
      submit(job);
      repeat (200) @(posedge tb.clk);
      while (mon.active == job.mon)
        @(posedge tb.clk);
      repeat (200) @(posedge tb.clk);
      reg_expect(`FRS_NTT_R_IRQ_STATUS, 1, "IRQ_STATUS with an entry");
      tb_check(tb.irq === 1'b0, "irq high with IRQ_ENABLE clear");
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      tb_check(tb.irq === 1'b1, "irq low with an entry and IRQ_ENABLE set");
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);
      tb_check(tb.irq === 1'b0, "irq high after IRQ_ENABLE was cleared");
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 1);
      pop_cpl(job);
      check_entry(job);
      check_image(job);
      reg_expect(`FRS_NTT_R_IRQ_STATUS, 0, "IRQ_STATUS after the pop");
      tb_check(tb.irq === 1'b0, "irq high after the last entry was popped");
      free(job);

      // rises on its own after a completion
      job = make_job(1, 10, 1);
      predict(job);
      submit(job);
      while (tb.irq !== 1'b1)
        @(posedge tb.clk);
      reg_read(`FRS_NTT_R_CPL_INFO, value);
      tb_check(value[31] == 1, "irq high with no entry");
      finish(job);
      free(job);
      reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);
    endtask

    // performance counters against the traffic seen
    task test_perf();
      frs_ntt_job jobs[3];
      longint unsigned cycles = 0;
      int unsigned value;
      for (int i = 0; i < 3; i++) begin
        jobs[i] = make_job(i[0], 10 + i % 2, 1 + i);
        run_job(jobs[i]);
        cycles += jobs[i].cpl_cycles;
      end
      reg_read(`FRS_NTT_R_PERF_RD_BEATS, value);
      tb_check(64'(value) == mon.total_r,
               $sformatf("PERF_RD_BEATS %0d, %0d R beats seen", value, mon.total_r));
      reg_read(`FRS_NTT_R_PERF_WR_BEATS, value);
      tb_check(64'(value) == mon.total_w,
               $sformatf("PERF_WR_BEATS %0d, %0d W beats seen", value, mon.total_w));
      reg_read(`FRS_NTT_R_PERF_CYCLES, value);
      tb_check(64'(value) == cycles,
               $sformatf("PERF_CYCLES %0d against %0d cycles of the three jobs", value, cycles));
      reg_read(`FRS_NTT_R_PERF_LANE_BUSY, value);
      tb_check(value > 0 && 64'(value) <= cycles,
               $sformatf("PERF_LANE_BUSY %0d with %0d job cycles", value, cycles));
      for (int i = 0; i < 3; i++)
        free(jobs[i]);
    endtask

    // the image and entry checks find a planted difference
    task test_checker_selftest();
      frs_ntt_job job = make_job(1, 10, 2);
      longint unsigned addr;
      longint unsigned word;
      int bad;
      run_job(job);

      addr = job.dst + 8 * (job.n() + 77);
      word = frs_mem_rd64(addr);
      frs_mem_wr64(addr, word ^ 64'd1);
      bad = frs_ntt_m_job_check_dst(job.model, 0, job.limbs, 2);
      tb_check(bad == 1, $sformatf("a flipped destination bit gives %0d wrong words", bad));
      bad = frs_ntt_m_job_check_dst(job.model, 1, 1, 2);
      tb_check(bad >= 1, "a written word of a later limb passes the partial check");
      frs_mem_wr64(addr, word);

      addr = job.scr + 8 * (job.n() - 1);
      word = frs_mem_rd64(addr);
      frs_mem_wr64(addr, word + 1);
      bad = frs_ntt_m_job_check_scr(job.model, 2);
      tb_check(bad == 1, $sformatf("a changed scratch word gives %0d wrong words", bad));
      frs_mem_wr64(addr, word);

      tb_expected_fails = 1;
      job.want_status = ST_INPUT_RANGE;
      job.want_limb = 1;
      check_entry(job);
      tb_check(tb_expected_fails == 0, "a wrong status passed the entry check");
      tb_expected_fails = 0;
      free(job);
    endtask

    `include "frs_ntt_cover_tests.svh"

  endclass

endpackage
