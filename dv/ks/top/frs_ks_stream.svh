    // Random stream: batches of up to four jobs queued together, good ones
    // mixed with failing, aborted and chained ones, each checked against the
    // model, and memory outside each job's output and scratch areas unchanged.

    localparam int KIND_GOOD = 0;
    localparam int KIND_CHAIN = 1;
    localparam int KIND_BAD = 2;
    localparam int KIND_PARAM = 3;
    localparam int KIND_RANGE = 4;
    localparam int KIND_SCRATCH = 5;
    localparam int KIND_BUS_R = 6;
    localparam int KIND_BUS_B = 7;
    localparam int KIND_ABORT = 8;

    int stream_log_n_hi;
    int stream_l_hi;

    function frs_ks_job stream_job(frs_ks_job share = null);
      int log_n = $urandom_range(10, stream_log_n_hi);
      int l = $urandom_range(1, min_int(l_max, stream_l_hi));
      int kl = $urandom_range(l, min_int(l_max, l + 2));
      int k = $urandom_range(1, min_int(k_max, 3));
      int alpha = $urandom_range(1, k);
      int pattern = $urandom_range(0, 9) == 0 ? FILL_EDGE : FILL_RANDOM;
      if (share != null)
        return make_job(share.log_n, share.l, share.kl, share.k, share.alpha, pattern, pattern,
                        Q_MIXED, share);
      return make_job(log_n, l, kl, k, alpha, pattern, pattern, Q_MIXED);
    endfunction

    task abort_later(frs_ks_job job);
      int j = job.mon % MON_JOBS;
      longint unsigned taken;
      while (mon.active < job.mon || mon.active == job.mon && mon.first_in_cycle[j] == 0)
        @(posedge tb.clk);
      repeat ($urandom_range(0, 3000)) @(posedge tb.clk);
      if (mon.active == job.mon) begin
        abort_job(job, taken);
        $display("%0d: ABORT of %s taken in cycle %0d", tb.cycle, job.describe(), taken);
      end
    endtask

    task test_random_stream();
      int jobs = plusarg_int("jobs", 20);
      int fail_pct = plusarg_int("fail_pct", 40);
      int seed = plusarg_int("job_seed", 1);
      int made = 0;
      int counts[9];
      stream_log_n_hi = min_int(plusarg_int("log_n_hi", 11), log_n_max);
      stream_l_hi = plusarg_int("l_hi", 4);
      void'($urandom(seed));
      seed_base = seed;
      mem.rd_latency = 100;
      while (made < jobs) begin
        frs_ks_job batch[$];
        int kinds[$];
        bit used_r = 0;
        bit used_b = 0;
        bit used_scratch = 0;
        int size = $urandom_range(1, 4);
        if (size > jobs - made)
          size = jobs - made;

        // timing of this batch
        mem.set_backpressure($urandom_range(0, 30));
        if ($urandom_range(0, 2) == 0)
          mem_long_b(50, 1200);
        else
          mon.b_lat_hi = 0;

        for (int b = 0; b < size; b++) begin
          frs_ks_job job;
          int kind = KIND_GOOD;
          if ($urandom_range(0, 99) < fail_pct)
            kind = $urandom_range(KIND_BAD, KIND_ABORT);
          else if (b > 0 && kinds[b - 1] == KIND_GOOD && $urandom_range(0, 2) == 0)
            kind = KIND_CHAIN;
          if (kind == KIND_BUS_R && used_r || kind == KIND_BUS_B && used_b ||
              kind == KIND_SCRATCH && used_scratch)
            kind = KIND_GOOD;
          job = kind == KIND_CHAIN ? stream_job(batch[b - 1]) : stream_job();
          case (kind)
            KIND_CHAIN: begin
              job.in_addr = batch[b - 1].out_addr + ($urandom_range(0, 1) ? job.bytes(AREA_INPUT) : 0);
              predict(job, batch[b - 1].model,
                      job.in_addr == batch[b - 1].out_addr ? 0 : job.l);
            end
            KIND_BAD: begin
              case ($urandom_range(0, 3))
                0: job.scr_addr = job.in_addr;
                1: job.out_addr += 64'h800;
                2: job.prm_addr += 8;
                default: job.key_addr = (64'd1 << 40) - 64'h1000;
              endcase
              predict(job);
            end
            KIND_PARAM: begin
              int entry = $urandom_range(0, job.l - 1);
              if ($urandom_range(0, 1))
                frs_mem_wr64(job.prm_addr + 16 * longint'(entry),
                             frs_mem_rd64(job.prm_addr + 16 * longint'(entry)) + 1);
              else
                frs_mem_wr64(job.prm_addr + 16 * longint'(entry) + 8, 64'd1);
              predict(job);
            end
            KIND_RANGE: begin
              int limb = $urandom_range(0, job.l - 1);
              if ($urandom_range(0, 1))
                frs_mem_wr64(job.limb_addr(AREA_INPUT, limb) + 8 * longint'($urandom_range(0, 1023)),
                             64'd1 << 36);
              else
                frs_mem_wr64(job.limb_addr(AREA_KEY, job.key_limb(0, $urandom_range(0, 1),
                                                                   job.l + job.k - 1)) + 16,
                             64'd1 << 36);
              predict(job);
            end
            KIND_SCRATCH: begin
              int limb = frs_ks_m_scr_limb(job.l, job.k, job.alpha, SCR_W, 0, 0);
              frs_ks_m_job_set(job.model, job.log_n, job.l, job.kl, job.k, job.alpha, job.tag,
                               job.in_addr, job.key_addr, job.prm_addr, job.scr_addr,
                               job.out_addr);
              frs_ks_m_job_corrupt_scratch(job.model, limb, 21, 64'd1 << 40);
              run_model(job);
              mon.arm_corrupt(job.limb_addr(AREA_SCRATCH, limb) + 8 * 21, 64'd1 << 40);
              used_scratch = 1;
            end
            KIND_BUS_R: begin
              predict(job);
              expect_bus_error(job, 0, RESP_SLVERR, 1, AREA_INPUT);
              mem.arm_r_error_at(job.limb_addr(AREA_INPUT, job.l - 1) + 8 * 100, RESP_SLVERR);
              used_r = 1;
            end
            KIND_BUS_B: begin
              predict(job);
              expect_bus_error(job, 1, RESP_DECERR, 4, AREA_OUTPUT);
              mem.arm_b_error_at(job.limb_addr(AREA_OUTPUT, 0) + 8 * 64, RESP_DECERR);
              used_b = 1;
            end
            KIND_ABORT: begin
              predict(job);
              expect_abort(job);
              job.either_ok = 1;
            end
            default: predict(job);
          endcase
          counts[kind]++;
          batch.push_back(job);
          kinds.push_back(kind);
        end

        foreach (batch[b]) begin
          submit(batch[b]);
          if (kinds[b] == KIND_ABORT) begin
            frs_ks_job target = batch[b];
            fork
              abort_later(target);
            join_none
          end
        end
        foreach (batch[b])
          finish(batch[b]);
        wait fork;
        tb_check(!mem.inj_r_addr_en && !mem.inj_b_addr_en && !mon.corrupt_armed,
                 "an injection of the batch never happened");
        mem.inj_r_addr_en = 0;
        mem.inj_b_addr_en = 0;
        mon.corrupt_armed = 0;
        foreach (batch[b]) begin
          forget(batch[b]);
          free(batch[b]);
        end
        made += size;
      end
      mem_slow();
      $display("stream of %0d jobs: %0d good, %0d chained, %0d bad, %0d PARAM, %0d INPUT_RANGE, %0d scratch range, %0d R errors, %0d B errors, %0d aborts",
               jobs, counts[KIND_GOOD], counts[KIND_CHAIN], counts[KIND_BAD], counts[KIND_PARAM],
               counts[KIND_RANGE], counts[KIND_SCRATCH], counts[KIND_BUS_R], counts[KIND_BUS_B],
               counts[KIND_ABORT]);
    endtask
