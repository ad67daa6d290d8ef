package frs_stream_pkg;
  import frs_tb_pkg::*;
  import frs_env_pkg::*;

  localparam int FAULT_NONE = 0;
  localparam int FAULT_READ = 1;
  localparam int FAULT_WRITE = 2;
  localparam int FAULT_RANGE = 3;
  localparam int FAULT_ABORT = 4;

  class frs_stream_job extends frs_job;
    int index;
    bit bad;
    int fault;
    int unsigned fault_resp;
    longint unsigned first_traffic;
    longint unsigned last_traffic;

    // allowed completions, one entry per outcome
    int unsigned allow_status[$];
    int unsigned allow_gen[$];
    int unsigned allow_chan[$];
    int unsigned allow_resp[$];

    // abort written while the job was in flight, and the jobs ahead of it then
    bit abort_sent;
    longint unsigned abort_cycle;
    frs_stream_job ahead[$];

    function void allow(int unsigned status, int unsigned gen, int unsigned chan = 0,
                        int unsigned resp = 0);
      allow_status.push_back(status);
      allow_gen.push_back(gen);
      allow_chan.push_back(chan);
      allow_resp.push_back(resp);
    endfunction
  endclass

  class frs_stream_slot;
    int params = -1;
    bit valid;
    int unsigned gen;
    bit committing;
    int next_params = -1;
    int next_code;
    int next_limb;
    bit hold;
    int shadow_params = -1;
    int unsigned shadow_cfg;
    int unsigned shadow_limb[24][4];
    int ok_jobs;
  endclass

  // SLOT_STATUS lock count read at a known cycle, checked once every job then
  // in flight has completed and its bus traffic is known
  class frs_lock_sample;
    int slot;
    int unsigned lock;
    longint unsigned cycle;
    frs_stream_job jobs[$];
  endclass

  // COMMIT accepted while jobs on the slot were not yet popped, checked once
  // they are: none of them may have bus traffic after the COMMIT
  class frs_commit_sample;
    int slot;
    longint unsigned cycle;
    frs_stream_job jobs[$];
  endclass

  class frs_stream_test extends frs_env;
    frs_stream_slot slots[4];
    frs_stream_job flight[$];
    frs_lock_sample samples[$];
    frs_commit_sample commit_samples[$];
    frs_stream_job read_owner[$];
    frs_stream_job write_owner[$];
    frs_stream_job read_fault_job;
    frs_stream_job write_fault_job;
    int admitted;
    int jobs_wanted = 100;
    int log_n_hi = 12;
    int lvl_hi = 24;
    int in_flight_limit = 8;
    int commit_owner = -1;
    int committers;
    bit draining = 1;

    // counts for the summary
    int unsigned count_status[8];
    int unsigned count_refused_submit;
    int unsigned count_refused_commit;
    int unsigned count_refused_shadow;
    int unsigned count_commits_ok;
    int unsigned count_commits_failed;
    int unsigned count_race_commit_first;
    int unsigned count_race_submit_first;
    int unsigned count_abort_must;
    int unsigned count_abort_none;
    int unsigned count_abort_either;
    int unsigned count_stalls;
    int unsigned count_abort_waiting;
    int unsigned count_commit_at_end;
    bit force_bad;
    int unsigned count_either_commit;
    int unsigned count_under_new_shadow;
    int unsigned most_slots_in_flight;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 int log_n_max, int l_max, int num_bf);
      super.new(tb, axil_bus, mem, log_n_max, l_max, num_bf);
      for (int s = 0; s < 4; s++)
        slots[s] = new();
    endfunction

    function int pick(int lo, int hi);
      return hi <= lo ? lo : lo + int'($urandom_range(hi - lo));
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    // bus traffic of each job, taken from the handshakes at the memory port

    function frs_stream_job owner_of(longint unsigned addr);
      foreach (flight[i]) begin
        frs_stream_job job = flight[i];
        if (job.bad)
          continue;
        if ((addr >= job.in_addr && addr < job.in_addr + job.in_bytes()) ||
            (addr >= job.scr_addr && addr < job.scr_addr + job.in_bytes()) ||
            (addr >= job.out_addr && addr < job.out_addr + job.out_bytes()))
          return job;
      end
      return null;
    endfunction

    function void touch(frs_stream_job job);
      if (job == null)
        return;
      if (job.first_traffic == 0)
        job.first_traffic = tb.cycle;
      job.last_traffic = tb.cycle;
    endfunction

    // handshakes are sampled at the falling edge before the rising edge that takes them
    task monitor();
      forever begin
        @(negedge tb.clk);
        if (tb.rst_n !== 1'b1)
          continue;
        if (mem.arvalid === 1'b1 && mem.arready === 1'b1) begin
          read_owner.push_back(owner_of(64'(mem.araddr)));
          touch(read_owner[$]);
        end
        if (mem.rvalid === 1'b1 && mem.rready === 1'b1 && read_owner.size() > 0) begin
          touch(read_owner[0]);
          if (mem.rlast === 1'b1)
            void'(read_owner.pop_front());
        end
        if (mem.awvalid === 1'b1 && mem.awready === 1'b1) begin
          write_owner.push_back(owner_of(64'(mem.awaddr)));
          touch(write_owner[$]);
        end
        if (mem.bvalid === 1'b1 && mem.bready === 1'b1 && write_owner.size() > 0) begin
          touch(write_owner[0]);
          void'(write_owner.pop_front());
        end
      end
    endtask

    // parameter sets and shadows

    function int random_params(bit valid_only);
      int log_n = pick(10, log_n_hi);
      int lvl = chance(25) ? lvl_hi : pick(1, lvl_hi);
      int params = frs_m_params_new(log_n, lvl, $urandom_range(1), $urandom_range(2), $urandom);
      if (params < 0) begin
        tb_fail($sformatf("the model could not make parameters logN %0d L %0d", log_n, lvl));
        return params;
      end
      if (valid_only || chance(75))
        return params;
      // Composite moduli are left to the directed case composite, since the
      // specification leaves open which inverses a commit checks.
      case ($urandom_range(3))
        0: frs_m_params_set_cfg(params, chance(50) ? 9 : log_n_max + 1, lvl, 1);
        1: frs_m_params_set_cfg(params, log_n, chance(50) ? 0 : l_max + 1, 0);
        2: begin
          int limb = $urandom_range(lvl - 1);
          frs_m_params_set_limb(params, limb, frs_m_params_q(params, limb),
                                frs_m_params_psi(params, limb) + 1);
        end
        default: begin
          int limb = $urandom_range(lvl - 1);
          if (lvl > 1)
            frs_m_params_set_limb(params, limb, frs_m_params_q(params, (limb + 1) % lvl),
                                  frs_m_params_psi(params, (limb + 1) % lvl));
        end
      endcase
      return params;
    endfunction

    function int unsigned image_of(int s, int offset);
      frs_stream_slot sl = slots[s];
      if (offset == frs_r_shadow_cfg(s))
        return sl.shadow_cfg;
      for (int i = 0; i < l_max; i++) begin
        if (offset == frs_r_shadow_q_lo(s, i)) return sl.shadow_limb[i][0];
        if (offset == frs_r_shadow_q_hi(s, i)) return sl.shadow_limb[i][1];
        if (offset == frs_r_shadow_psi_lo(s, i)) return sl.shadow_limb[i][2];
        if (offset == frs_r_shadow_psi_hi(s, i)) return sl.shadow_limb[i][3];
      end
      return 0;
    endfunction

    function int unsigned hi_readback(longint unsigned value);
      return value[35:32] | ((value[63:36] != 0) ? frs_v_hi_big() : 0);
    endfunction

    // the slot must not be PENDING or DERIVING
    task write_stream_shadow(int s, int params);
      frs_stream_slot sl = slots[s];
      int lvl = frs_m_params_lvl(params);
      int unsigned cfg = frs_f_shadow_cfg(frs_m_params_log_n(params), lvl,
                                          frs_m_params_signed(params));
      reg_write(frs_r_shadow_cfg(s), cfg);
      sl.shadow_cfg = cfg;
      for (int i = 0; i < lvl && i < l_max; i++) begin
        longint unsigned q = frs_m_params_q(params, i);
        longint unsigned psi = frs_m_params_psi(params, i);
        write_limb(s, i, q, psi);
        sl.shadow_limb[i][0] = q[31:0];
        sl.shadow_limb[i][1] = hi_readback(q);
        sl.shadow_limb[i][2] = psi[31:0];
        sl.shadow_limb[i][3] = hi_readback(psi);
      end
      if (sl.shadow_params >= 0)
        frs_m_params_free(sl.shadow_params);
      sl.shadow_params = params;
    endtask

    // slot status and lock counts

    function int unsigned jobs_on(int s, int from);
      int unsigned count = 0;
      for (int i = from; i < flight.size(); i++)
        if (flight[i].slot == s)
          count++;
      return count;
    endfunction

    task settle(int s, int unsigned status);
      frs_stream_slot sl = slots[s];
      int unsigned fail;
      int unsigned info;
      bit ok = sl.next_code == 0;
      int unsigned want_gen = ok ? (sl.gen + 1) & 32'hFFFF : sl.gen;
      tb_check(frs_f_ss_state(status) == (ok ? frs_c_slot_valid() : frs_c_slot_invalid()) &&
               frs_f_ss_gen(status) == want_gen,
               $sformatf("slot %0d after its commit: state %0d gen %0d, expected state %0d gen %0d",
                         s, frs_f_ss_state(status), frs_f_ss_gen(status),
                         ok ? frs_c_slot_valid() : frs_c_slot_invalid(), want_gen));
      sl.committing = 0;
      sl.gen = want_gen;
      sl.valid = ok;
      committers--;
      if (commit_owner == s)
        commit_owner = -1;
      reg_read(frs_r_slot_fail(s), fail);
      tb_check(frs_f_sf_code(fail) == sl.next_code &&
               frs_f_sf_limb(fail) == (ok ? 0 : sl.next_limb),
               $sformatf("slot %0d SLOT_FAIL code %0d limb %0d, expected code %0d limb %0d", s,
                         frs_f_sf_code(fail), frs_f_sf_limb(fail), sl.next_code,
                         ok ? 0 : sl.next_limb));
      if (ok) begin
        reg_read(frs_r_slot_info(s), info);
        tb_check(frs_f_si_log_n(info) == frs_m_params_log_n(sl.next_params) &&
                 frs_f_si_lvl(info) == frs_m_params_lvl(sl.next_params) &&
                 frs_f_si_signed(info) == frs_m_params_signed(sl.next_params),
                 $sformatf("slot %0d SLOT_INFO %h after its commit", s, info));
        if (sl.params >= 0)
          frs_m_params_free(sl.params);
        sl.params = sl.next_params;
        count_commits_ok++;
      end else begin
        frs_m_params_free(sl.next_params);
        count_commits_failed++;
      end
      sl.next_params = -1;
      $display("%0d: slot %0d commit ended, code %0d, generation %0d", tb.cycle, s,
               frs_f_sf_code(fail), sl.gen);
    endtask

    // Reads SLOT_STATUS of one slot and checks state and generation against
    // the prediction. The lock count is bounded now and checked exactly later.
    task observe(int s, output bit still_committing);
      frs_stream_slot sl = slots[s];
      int unsigned status;
      int unsigned state;
      frs_lock_sample sample = new();
      reg_read(frs_r_slot_status(s), status);
      state = frs_f_ss_state(status);
      still_committing = 0;
      sample.slot = s;
      sample.lock = frs_f_ss_lock(status);
      sample.cycle = axil.read_cycle;
      sample.jobs = flight;
      samples.push_back(sample);
      tb_check(sample.lock <= jobs_on(s, 0),
               $sformatf("slot %0d lock %0d with %0d of its jobs not yet popped", s, sample.lock,
                         jobs_on(s, 0)));
      if (sl.committing && (state == frs_c_slot_pending() || state == frs_c_slot_deriving())) begin
        still_committing = 1;
        tb_check(frs_f_ss_gen(status) == sl.gen,
                 $sformatf("slot %0d committing with gen %0d, expected %0d", s,
                           frs_f_ss_gen(status), sl.gen));
      end else if (sl.committing) begin
        settle(s, status);
      end else begin
        tb_check(state == (sl.valid ? frs_c_slot_valid() : frs_c_slot_invalid()) &&
                 frs_f_ss_gen(status) == sl.gen,
                 $sformatf("slot %0d status %h, expected state %0d gen %0d", s, status,
                           sl.valid ? frs_c_slot_valid() : frs_c_slot_invalid(), sl.gen));
      end
    endtask

    // Entries written are at most the 16 the completion queue holds, and a job
    // with bus traffic after the read had not written its entry, nor had any
    // job behind it.
    function void check_sample(frs_lock_sample sample);
      int from = sample.jobs.size() < 16 ? sample.jobs.size() : 16;
      int unsigned lower = 0;
      int unsigned upper = 0;
      foreach (sample.jobs[i])
        if (sample.jobs[i].last_traffic >= sample.cycle + 2 && i < from)
          from = i;
      foreach (sample.jobs[i])
        if (sample.jobs[i].slot == sample.slot) begin
          upper++;
          if (i >= from)
            lower++;
        end
      tb_check(sample.lock >= lower && sample.lock <= upper,
               $sformatf("slot %0d lock %0d in cycle %0d, expected %0d to %0d", sample.slot,
                         sample.lock, sample.cycle, lower, upper));
    endfunction

    function void check_commit_sample(frs_commit_sample sample);
      foreach (sample.jobs[i])
        tb_check(sample.jobs[i].last_traffic < sample.cycle + 2,
                 $sformatf("COMMIT of slot %0d accepted in cycle %0d, %s has bus traffic in cycle %0d",
                           sample.slot, sample.cycle, sample.jobs[i].describe(),
                           sample.jobs[i].last_traffic));
    endfunction

    function void check_samples(int popped_index);
      frs_commit_sample keep_commits[$];
      frs_lock_sample keep[$];
      foreach (commit_samples[i]) begin
        frs_commit_sample sample = commit_samples[i];
        if (sample.jobs.size() == 0 || sample.jobs[$].index <= popped_index)
          check_commit_sample(sample);
        else
          keep_commits.push_back(sample);
      end
      commit_samples = keep_commits;
      foreach (samples[i]) begin
        frs_lock_sample sample = samples[i];
        if (sample.jobs.size() == 0 || sample.jobs[$].index <= popped_index)
          check_sample(sample);
        else
          keep.push_back(sample);
      end
      samples = keep;
    endfunction

    // jobs

    function frs_stream_job build_job(int s, int params, bit quick, bit allow_fault);
      frs_stream_job job = new();
      int lvl_s;
      longint unsigned words;
      job.slot = s;
      job.tag = next_tag;
      next_tag = (next_tag + 1) & 32'hFFFF;
      job.model = -1;
      if (params < 0) begin
        job.bad = 1;
        job.log_n = 10;
        job.lvl = 1;
        job.coef = $urandom_range(1);
        job.in_addr = 64'h50_0000_0000;
        job.scr_addr = 64'h51_0000_0000;
        job.out_addr = 64'h52_0000_0000;
        return job;
      end
      lvl_s = frs_m_params_lvl(params);
      job.params = params;
      job.log_n = frs_m_params_log_n(params);
      job.lvl = quick ? 1 : (chance(20) ? lvl_s : pick(1, lvl_s));
      job.coef = quick ? 1 : $urandom_range(1);
      job.bad = force_bad || chance(6);
      if (job.bad) begin
        job.in_addr = 64'h50_0000_0000 + 64'(32 * $urandom_range(1000));
        job.scr_addr = 64'h51_0000_0000;
        job.out_addr = 64'h52_0000_0000;
        case ($urandom_range(3))
          0: job.lvl = 0;
          1: job.lvl = pick(lvl_s + 1, 31);
          2: job.log_n = job.log_n == 10 ? pick(11, 16) : pick(9, job.log_n - 1);
          default: job.out_addr += 8;
        endcase
        return job;
      end
      job.model = frs_m_job_new(params, job.lvl, job.coef, $urandom_range(3), $urandom);
      if (job.model < 0) begin
        tb_fail($sformatf("the model could not make the job %s", job.describe()));
        job.bad = 1;
        return job;
      end
      job.words = frs_m_job_words(job.model);
      job.in_addr = alloc(job.in_bytes());
      job.scr_addr = alloc(job.in_bytes());
      job.out_addr = alloc(job.out_bytes());
      void'(frs_mem_load_input(job.model, job.in_addr));
      mem.allow_read(job.in_addr, job.in_bytes());
      mem.allow_write(job.out_addr, job.out_bytes());
      if (!job.coef) begin
        mem.allow_read(job.scr_addr, job.in_bytes());
        mem.allow_write(job.scr_addr, job.in_bytes());
      end

      // one fault at most, and one armed read and one armed write error at a time
      job.fault = FAULT_NONE;
      if (allow_fault)
        case ($urandom_range(9))
          0: job.fault = read_fault_job == null ? FAULT_READ : FAULT_NONE;
          1: job.fault = write_fault_job == null ? FAULT_WRITE : FAULT_NONE;
          2: job.fault = FAULT_RANGE;
          3, 4: job.fault = FAULT_ABORT;
          default: ;
        endcase
      words = job.n() * longint'(job.lvl);
      case (job.fault)
        FAULT_READ: begin
          longint unsigned addr;
          if (!job.coef && chance(50))
            addr = job.scr_addr + 8 * longint'($urandom_range(int'(words) - 1));
          else
            addr = job.in_addr + 8 * longint'($urandom_range(int'(words) - 1));
          job.fault_resp = $urandom_range(2, 3);
          mem.arm_r_error_at(addr, 2'(job.fault_resp));
          read_fault_job = job;
        end
        FAULT_WRITE: begin
          longint unsigned addr;
          if (!job.coef && chance(50))
            addr = job.scr_addr + 8 * longint'($urandom_range(int'(words) - 1));
          else
            addr = job.out_addr + 8 * longint'($urandom_range(int'(job.out_bytes() / 8) - 1));
          job.fault_resp = $urandom_range(2, 3);
          mem.arm_b_error_at(addr, 2'(job.fault_resp));
          write_fault_job = job;
        end
        FAULT_RANGE: begin
          longint unsigned pick_word = longint'($urandom_range(int'(words) - 1));
          longint unsigned addr = job.in_addr + 8 * pick_word;
          int limb = int'(pick_word / job.n());
          if (chance(50))
            frs_mem_wr64(addr, frs_mem_rd64(addr) | (64'd1 << (36 + $urandom_range(27))));
          else
            frs_mem_wr64(addr, frs_m_params_q(params, limb) + 64'($urandom_range(3)));
        end
        default: ;
      endcase
      return job;
    endfunction

    function void allow_normal(frs_stream_job job, int unsigned gen);
      if (job.bad) begin
        job.allow(frs_c_st_bad_job(), gen);
        return;
      end
      case (job.fault)
        FAULT_READ: job.allow(frs_c_st_bus_error(), gen, frs_c_chan_r(), job.fault_resp);
        FAULT_WRITE: job.allow(frs_c_st_bus_error(), gen, frs_c_chan_b(), job.fault_resp);
        FAULT_RANGE: job.allow(frs_c_st_input_range(), gen);
        default: job.allow(frs_c_st_ok(), gen);
      endcase
    endfunction

    function void disarm(frs_stream_job job);
      if (read_fault_job == job) begin
        mem.inj_r_addr_en = 0;
        read_fault_job = null;
      end
      if (write_fault_job == job) begin
        mem.inj_b_addr_en = 0;
        write_fault_job = null;
      end
    endfunction

    // the constants a job on slot s can run with, or -1 if it cannot run
    function int job_params_for(int s);
      frs_stream_slot sl = slots[s];
      if (sl.committing)
        return sl.next_code == 0 ? sl.next_params : -1;
      return sl.valid ? sl.params : -1;
    endfunction

    // Submits one job on slot s and records the completions the specification
    // allows. Returns 0 when the SUBMIT was refused.
    task submit_one(int s, bit quick, bit allow_fault, output frs_stream_job job,
                    output bit accepted);
      frs_stream_slot sl = slots[s];
      job = build_job(s, job_params_for(s), quick, allow_fault && sl.valid && !sl.committing);
      stage_job(job);
      submit_staged(job, accepted);
    endtask

    // Writes SUBMIT for a job already staged and records the completions the
    // specification allows for it.
    task submit_staged(frs_stream_job job, output bit accepted);
      frs_stream_slot sl = slots[job.slot];
      logic [1:0] resp;
      int unsigned old_gen = sl.gen;
      bit was_committing = sl.committing;
      bit still_committing;
      axil.write(frs_r_submit(), 1, resp);
      job.submit_cycle = axil.write_cycle;
      accepted = resp === 2'd0;
      if (!accepted) begin
        count_refused_submit++;
        tb_check(resp === 2'd2 && flight.size() >= 16,
                 $sformatf("SUBMIT of %s answered %0d with %0d jobs not yet popped",
                           job.describe(), resp, flight.size()));
        disarm(job);
        if (job.model >= 0)
          frs_m_job_free(job.model);
        return;
      end
      job.index = admitted++;
      flight.push_back(job);
      begin
        bit busy[4];
        int unsigned count = 0;
        foreach (flight[i])
          busy[flight[i].slot] = 1;
        foreach (busy[k])
          count += busy[k];
        if (count > most_slots_in_flight)
          most_slots_in_flight = count;
      end

      if (was_committing) begin
        observe(job.slot, still_committing);
        if (still_committing || sl.next_code != 0) begin
          job.allow(frs_c_st_slot_invalid(), old_gen);
        end else begin
          // the commit ended close to the SUBMIT, and either order is possible
          job.allow(frs_c_st_slot_invalid(), old_gen);
          allow_normal(job, sl.gen);
          count_either_commit++;
        end
      end else if (sl.valid) begin
        if (sl.hold)
          count_under_new_shadow++;
        allow_normal(job, sl.gen);
      end else begin
        job.allow(frs_c_st_slot_invalid(), sl.gen);
      end
      job.admit_gen = job.allow_gen[0];
    endtask

    // completions

    task pop_one(output bit got);
      int unsigned info;
      int unsigned gen;
      int unsigned cycles;
      frs_stream_job job;
      int unsigned status;
      bit match = 0;
      reg_read(frs_r_cpl_info(), info);
      got = frs_f_cpl_valid(info) != 0;
      if (!got)
        return;
      reg_read(frs_r_cpl_gen(), gen);
      reg_read(frs_r_cpl_cycles(), cycles);
      tb_check(tb.irq === 1'b1, "irq low with a completion waiting and CPL enabled");
      reg_write(frs_r_cpl_pop(), 0);
      if (flight.size() == 0) begin
        tb_fail($sformatf("completion entry %h with no job in flight", info));
        return;
      end
      job = flight.pop_front();
      job.cpl_info = info;
      job.cpl_gen = gen;
      job.cpl_cycles = cycles;
      status = frs_f_cpl_status(info);

      if (job.abort_sent)
        classify_abort(job);
      foreach (job.allow_status[i])
        if (status == job.allow_status[i] && frs_f_cpl_gen(gen) == job.allow_gen[i] &&
            frs_f_cpl_chan(info) == job.allow_chan[i] && frs_f_cpl_resp(info) == job.allow_resp[i])
          match = 1;
      tb_check(frs_f_cpl_tag(info) == job.tag && frs_f_cpl_slot(gen) == job.slot && match,
               $sformatf("completion of %s (fault %0d): tag %0d slot %0d status %0d gen %0d channel %0d response %0d, allowed status %p gen %p",
                         job.describe(), job.fault, frs_f_cpl_tag(info), frs_f_cpl_slot(gen),
                         status, frs_f_cpl_gen(gen), frs_f_cpl_chan(info), frs_f_cpl_resp(info),
                         job.allow_status, job.allow_gen));
      tb_check(cycles > 0 && 64'(cycles) <= axil.read_cycle - job.submit_cycle,
               $sformatf("completion of %s reports %0d cycles, %0d passed since SUBMIT",
                         job.describe(), cycles, axil.read_cycle - job.submit_cycle));
      tb_check(job.first_traffic == 0 || 64'(cycles) > job.last_traffic - job.first_traffic,
               $sformatf("completion of %s reports %0d cycles, its bus traffic spans %0d",
                         job.describe(), cycles, job.last_traffic - job.first_traffic));
      if (status == frs_c_st_slot_invalid() || status == frs_c_st_bad_job())
        tb_check(job.first_traffic == 0,
                 $sformatf("%s completed with status %0d after bus traffic", job.describe(), status));
      if (status < 8)
        count_status[status]++;
      if (match && status == frs_c_st_ok()) begin
        slots[job.slot].ok_jobs++;
        void'(sb.check_output(job));
        if (!job.coef)
          void'(sb.check_scratch(job));
      end
      $display("%0d: %s fault %0d done, status %0d gen %0d, %0d cycles", tb.cycle, job.describe(),
               job.fault, status, frs_f_cpl_gen(gen), cycles);
      disarm(job);
      if (job.model >= 0)
        frs_m_job_free(job.model);
      check_samples(job.index);
    endtask

    task pop_all();
      bit got;
      do pop_one(got); while (got && draining);
    endtask

    // ABORT

    task send_abort(frs_stream_job job);
      reg_write(frs_r_abort(), job.tag);
      job.abort_sent = 1;
      job.abort_cycle = axil.write_cycle;
      job.ahead.delete();
      foreach (flight[i]) begin
        if (flight[i] == job)
          break;
        job.ahead.push_back(flight[i]);
      end
    endtask

    // An ABORT aborts a job it finds running: one with bus traffic both before
    // and after the write. A job still queued behind one with traffic after
    // the write cannot be aborted. Otherwise the job may have ended or may not
    // have started, and ABORTED and the normal outcome are both allowed.
    function void classify_abort(frs_stream_job job);
      longint unsigned c = job.abort_cycle;
      bit must = job.first_traffic != 0 && job.first_traffic + 2 <= c && job.last_traffic >= c + 2;
      bit still_queued = 0;
      int unsigned gen = job.allow_gen[job.allow_gen.size() - 1];
      foreach (job.ahead[i])
        if (job.ahead[i].last_traffic >= c + 2)
          still_queued = 1;
      if (must) begin
        count_abort_must++;
        job.allow_status.delete();
        job.allow_gen.delete();
        job.allow_chan.delete();
        job.allow_resp.delete();
        job.allow(frs_c_st_aborted(), gen);
      end else if (still_queued) begin
        count_abort_none++;
      end else begin
        count_abort_either++;
        job.allow(frs_c_st_aborted(), gen);
      end
    endfunction

    // commits

    task start_commit(int s);
      frs_stream_slot sl = slots[s];
      sl.committing = 1;
      committers++;
      sl.next_params = frs_m_params_copy(sl.shadow_params);
      sl.next_code = frs_m_commit_check(sl.next_params, log_n_max, l_max, sl.next_limb);
      $display("%0d: slot %0d commit of logN %0d L %0d signed %0d, expected code %0d limb %0d",
               tb.cycle, s, frs_m_params_log_n(sl.next_params), frs_m_params_lvl(sl.next_params),
               frs_m_params_signed(sl.next_params), sl.next_code, sl.next_limb);
    endtask

    // COMMIT of a slot with no job left in flight, which must be accepted, and
    // in half the cases a SUBMIT on it staged before and written right after
    task commit_free_slot(int s);
      frs_stream_slot sl = slots[s];
      frs_stream_job job;
      bit race = chance(50);
      bit accepted;
      int unsigned data;
      longint unsigned commit_cycle;
      logic [1:0] resp;
      if (race) begin
        int limb;
        int code = frs_m_commit_check(sl.shadow_params, log_n_max, l_max, limb);
        job = build_job(s, code == 0 ? sl.shadow_params : -1, 0, 0);
        stage_job(job);
      end
      if (committers == 0) begin
        reg_write(frs_r_irq_status(), frs_v_irq_commit());
        commit_owner = s;
      end else begin
        commit_owner = -1;
      end
      axil.write(frs_r_commit(), s, resp);
      commit_cycle = axil.write_cycle;
      tb_check(resp === 2'd0, $sformatf("COMMIT of slot %0d with no job answered %0d", s, resp));
      if (resp !== 2'd0) begin
        if (race && job.model >= 0)
          frs_m_job_free(job.model);
        return;
      end
      start_commit(s);
      sl.hold = 0;

      if (race) begin
        submit_staged(job, accepted);
        if (accepted) begin
          count_race_commit_first++;
          $display("%0d: SUBMIT %0d cycles after the COMMIT of slot %0d", tb.cycle,
                   job.submit_cycle - commit_cycle, s);
        end
      end

      // a second COMMIT and a shadow write of the committing slot are refused
      if (chance(50)) begin
        axil.write(frs_r_commit(), s, resp);
        if (commit_owner == s) begin
          reg_read(frs_r_irq_status(), data);
          if ((data & frs_v_irq_commit()) == 0)
            tb_check(resp === 2'd2, $sformatf("second COMMIT of committing slot %0d answered %0d",
                                             s, resp));
        end
        if (resp === 2'd0) begin
          // the first commit had ended and the slot was free again
          observe_settled_before_recommit(s);
          start_commit(s);
        end else begin
          count_refused_commit++;
        end
      end
      if (chance(60))
        poke_shadow(s);
    endtask

    task observe_settled_before_recommit(int s);
      frs_stream_slot sl = slots[s];
      bit ok = sl.next_code == 0;
      sl.committing = 0;
      committers--;
      sl.gen = ok ? (sl.gen + 1) & 32'hFFFF : sl.gen;
      sl.valid = ok;
      if (ok) begin
        if (sl.params >= 0)
          frs_m_params_free(sl.params);
        sl.params = sl.next_params;
      end else begin
        frs_m_params_free(sl.next_params);
      end
      sl.next_params = -1;
    endtask

    // writes one shadow register of a committing slot: refused while the
    // commit runs, accepted once it has ended
    task poke_shadow(int s);
      frs_stream_slot sl = slots[s];
      int limb = $urandom_range(l_max - 1);
      int unsigned offsets[5];
      int unsigned offset;
      int unsigned old_value;
      int unsigned value;
      int unsigned data;
      bit still_committing;
      logic [1:0] resp;
      offsets[0] = frs_r_shadow_cfg(s);
      offsets[1] = frs_r_shadow_q_lo(s, limb);
      offsets[2] = frs_r_shadow_q_hi(s, limb);
      offsets[3] = frs_r_shadow_psi_lo(s, limb);
      offsets[4] = frs_r_shadow_psi_hi(s, limb);
      offset = offsets[$urandom_range(4)];
      old_value = image_of(s, offset);
      value = old_value ^ (offset == offsets[0] ? 32'h0001_0101 : 32'h0000_0005);
      axil.write(offset, value, resp);
      observe(s, still_committing);
      if (still_committing)
        tb_check(resp === 2'd2, $sformatf("shadow write %h of committing slot %0d answered %0d",
                                         offset, s, resp));
      if (resp === 2'd2) begin
        count_refused_shadow++;
        reg_read(offset, data);
        tb_check(data == old_value, $sformatf("refused shadow write changed %h to %h, expected %h",
                                           offset, data, old_value));
      end else begin
        tb_check(resp === 2'd0, $sformatf("shadow write %h answered %0d", offset, resp));
        reg_write(offset, old_value);
      end
    endtask

    // COMMIT of a slot held for a commit while its last jobs may still run,
    // which is refused until the last of them has written its entry
    task commit_busy_slot(int s);
      frs_stream_slot sl = slots[s];
      frs_commit_sample sample;
      logic [1:0] resp;
      axil.write(frs_r_commit(), s, resp);
      if (resp !== 2'd0) begin
        count_refused_commit++;
        return;
      end
      sample = new();
      sample.slot = s;
      sample.cycle = axil.write_cycle;
      foreach (flight[i])
        if (flight[i].slot == s && flight[i].submit_cycle < sample.cycle)
          sample.jobs.push_back(flight[i]);
      commit_samples.push_back(sample);
      count_commit_at_end++;
      commit_owner = -1;
      start_commit(s);
      sl.hold = 0;
    endtask

    // a new shadow written while the slot's jobs run, committed once they are gone
    task plan_commit(int s, bit valid_only);
      frs_stream_slot sl = slots[s];
      int params = random_params(valid_only);
      if (params < 0)
        return;
      count_under_new_shadow += jobs_on(s, 0);
      write_stream_shadow(s, params);
      sl.hold = 1;
    endtask

    // SUBMIT of a job that cannot end within 200 cycles, then COMMIT of its
    // slot, which must be refused
    task race_submit_first();
      frs_stream_job job;
      bit accepted;
      bit still_committing;
      logic [1:0] resp;
      int s = $urandom_range(3);
      if (!slots[s].valid || slots[s].committing || slots[s].hold || flight.size() >= 15)
        return;
      submit_one(s, 0, 0, job, accepted);
      if (!accepted)
        return;
      axil.write(frs_r_commit(), s, resp);
      if (job.allow_status.size() == 1 && job.allow_status[0] == frs_c_st_ok() &&
          axil.write_cycle - job.submit_cycle < 200) begin
        count_race_submit_first++;
        tb_check(resp === 2'd2,
                 $sformatf("COMMIT %0d cycles after a SUBMIT on slot %0d answered %0d",
                           axil.write_cycle - job.submit_cycle, s, resp));
      end
      if (resp === 2'd0)
        start_commit(s);
      else
        count_refused_commit++;
      observe(s, still_committing);
    endtask

    // Stops popping until the completion queue is full and a job waits for
    // room. Nothing can move then, so QUEUE_STATUS, the lock counts and the
    // refusal of SUBMIT by a full job queue are exact.
    task stall();
      int unsigned status;
      longint unsigned start = tb.cycle;
      bit frozen = 0;
      frs_stream_job job;
      bit accepted;
      bit still_committing;
      count_stalls++;
      $display("%0d: completion queue no longer drained", tb.cycle);
      while (!frozen && tb.cycle - start < 2_000_000) begin
        reg_read(frs_r_queue_status(), status);
        if (frs_f_qs_cpl(status) == 16 && frs_f_qs_busy(status) == 1)
          frozen = 1;
        else if (flight.size() < 17 || frs_f_qs_jobs(status) == 0) begin
          force_bad = flight.size() == 16;
          submit_one(pick_slot(), 1, 0, job, accepted);
          force_bad = 0;
        end
        else
          repeat (200) @(posedge tb.clk);
      end
      tb_check(frozen, "completion queue not full after the stall");
      if (!frozen)
        return;
      reg_read(frs_r_queue_status(), status);
      tb_check(frs_f_qs_cpl(status) == 16 && frs_f_qs_busy(status) == 1 &&
               frs_f_qs_jobs(status) == flight.size() - 17,
               $sformatf("QUEUE_STATUS %h with %0d jobs not yet popped", status, flight.size()));
      for (int s = 0; s < 4; s++) begin
        reg_read(frs_r_slot_status(s), status);
        tb_check(frs_f_ss_lock(status) == jobs_on(s, 16),
                 $sformatf("slot %0d lock %0d with the completion queue full, expected %0d", s,
                           frs_f_ss_lock(status), jobs_on(s, 16)));
      end

      // A job that failed its start checks has ended and waits for room, so an
      // ABORT with its tag must not change its status.
      job = flight[16];
      if (job.allow_status.size() == 1 && (job.allow_status[0] == frs_c_st_slot_invalid() ||
                                           job.allow_status[0] == frs_c_st_bad_job())) begin
        reg_write(frs_r_abort(), job.tag);
        count_abort_waiting++;
      end

      while (flight.size() < 33) begin
        submit_one(pick_slot(), 1, 0, job, accepted);
        tb_check(accepted, $sformatf("SUBMIT refused with %0d jobs waiting", flight.size() - 17));
        if (!accepted)
          break;
      end
      repeat (2) begin
        submit_one(pick_slot(), 1, 0, job, accepted);
        tb_check(!accepted, "SUBMIT accepted with 16 jobs waiting");
        if (accepted)
          break;
      end
      reg_read(frs_r_queue_status(), status);
      tb_check(frs_f_qs_cpl(status) == 16 && frs_f_qs_busy(status) == 1 &&
               frs_f_qs_jobs(status) == 16, $sformatf("QUEUE_STATUS %h with both queues full",
                                                      status));
      repeat ($urandom_range(3000)) @(posedge tb.clk);
      for (int s = 0; s < 4; s++)
        if (slots[s].committing)
          observe(s, still_committing);
      $display("%0d: completion queue drained again", tb.cycle);
    endtask

    // Mostly slots that can run jobs, and seldom one held for a commit, whose
    // jobs then run with the old constants under a new shadow.
    function int pick_slot();
      int s = $urandom_range(3);
      bit runnable_only = chance(85);
      if (chance(5))
        return s;
      for (int k = 0; k < 4; k++) begin
        if (!slots[s].hold && (!runnable_only || (slots[s].valid && !slots[s].committing)))
          return s;
        s = (s + 1) % 4;
      end
      for (int k = 0; k < 4 && slots[s].hold; k++)
        s = (s + 1) % 4;
      return s;
    endfunction

    task random_memory();
      mem.rd_latency = $urandom_range(1, 300);
      mem.b_latency = $urandom_range(1, 300);
      mem.ar_low_pct = $urandom_range(60);
      mem.aw_low_pct = $urandom_range(60);
      mem.w_low_pct = $urandom_range(60);
      mem.r_gap_pct = $urandom_range(60);
      mem.b_gap_pct = $urandom_range(60);
      axil.ready_low_pct = $urandom_range(30);
    endtask

    task step();
      int choice = $urandom_range(99);
      frs_stream_job job;
      bit accepted;
      bit still_committing;

      // planned commits go ahead once the slot has no job left
      for (int s = 0; s < 4; s++) begin
        if (slots[s].committing && chance(30))
          observe(s, still_committing);
        if (slots[s].hold && !slots[s].committing && jobs_on(s, 0) == 0)
          commit_free_slot(s);
        else if (slots[s].hold && !slots[s].committing && chance(15))
          commit_busy_slot(s);
        else if (!slots[s].valid && !slots[s].committing && !slots[s].hold && chance(30))
          plan_commit(s, 1);
      end

      // aborts of running jobs, and now and then of queued ones
      foreach (flight[i])
        if (flight[i].fault == FAULT_ABORT && !flight[i].abort_sent) begin
          frs_stream_job target = flight[i];
          longint unsigned start = tb.cycle;
          if (target.first_traffic == 0 && chance(40))
            while (target.first_traffic == 0 && tb.cycle - start < 500_000)
              repeat (8) @(posedge tb.clk);
          if (target.first_traffic != 0 || chance(10)) begin
            repeat ($urandom_range(1500)) @(posedge tb.clk);
            send_abort(target);
          end
          break;
        end

      if (choice < 45) begin
        if (admitted < jobs_wanted && flight.size() < in_flight_limit)
          submit_one(pick_slot(), 0, 1, job, accepted);
        else
          pop_all();
      end else if (choice < 65) begin
        pop_all();
      end else if (choice < 75) begin
        repeat ($urandom_range(2000)) @(posedge tb.clk);
      end else if (choice < 82) begin
        observe($urandom_range(3), still_committing);
      end else if (choice < 86) begin
        int s = $urandom_range(3);
        if (!slots[s].hold && !slots[s].committing)
          plan_commit(s, !slots[s].valid);
      end else if (choice < 89) begin
        race_submit_first();
      end else if (choice < 92) begin
        for (int s = 0; s < 4; s++)
          if (slots[s].committing) begin
            poke_shadow(s);
            break;
          end
      end else if (choice < 95) begin
        random_memory();
      end else if (choice < 97) begin
        in_flight_limit = pick(2, 12);
      end else begin
        // a tag no job in flight carries
        reg_write(frs_r_abort(), (next_tag + 16'h8000) & 16'hFFFF);
      end
    endtask

    task final_checks();
      int unsigned status;
      bit still_committing;
      longint unsigned start = tb.cycle;
      draining = 1;
      while (flight.size() > 0 && tb.cycle - start < 4_000_000) begin
        pop_all();
        repeat (poll_interval) @(posedge tb.clk);
      end
      tb_check(flight.size() == 0, $sformatf("%0d jobs never completed", flight.size()));
      for (int s = 0; s < 4; s++) begin
        start = tb.cycle;
        do
          observe(s, still_committing);
        while (still_committing && tb.cycle - start < 200_000);
        tb_check(!still_committing, $sformatf("slot %0d commit still_queued ended", s));
      end
      check_samples(admitted);
      tb_check(samples.size() == 0 && commit_samples.size() == 0,
               $sformatf("%0d lock samples and %0d commits left unchecked", samples.size(),
                         commit_samples.size()));
      reg_read(frs_r_queue_status(), status);
      tb_check(status == 0, $sformatf("QUEUE_STATUS %h at the end", status));
      reg_expect(frs_r_cpl_info(), 0, "CPL_INFO at the end");
      tb_check(tb.irq === 1'b0, "irq high with the completion queue empty");
      reg_write_expect(frs_r_cpl_pop(), 0, 2'd2, "CPL_POP of the empty queue at the end");
    endtask

    // a composite modulus at limb 0 and at limb 1, committed alone at N = 2^10
    // against the verdict of the model, and a job on each slot that commits
    task run_composite();
      for (int limb = 0; limb < 2 && limb < l_max; limb++) begin
        int params = frs_m_params_new(10, l_max < 3 ? l_max : 3, 1, SIZES_MIXED, 300 + limb);
        int code;
        int fail_limb;
        tb_check(frs_m_params_set_composite(params, limb) == 0,
                 $sformatf("the model found no composite modulus for limb %0d", limb));
        code = frs_m_commit_check(params, log_n_max, l_max, fail_limb);
        $display("composite q_%0d = %0d, psi %0d: the model expects code %0d limb %0d", limb,
                 frs_m_params_q(params, limb), frs_m_params_psi(params, limb), code, fail_limb);
        setup_slot(limb, params);
        if (code == 0)
          run_job(make_job(params, limb, l_max < 3 ? l_max : 3, 0, PAT_RANDOM, 310 + limb));
      end
    endtask

    task run_stream();
      int unsigned value;
      frs_stream_job job;
      bit accepted;
      int stall_at[$];
      if ($value$plusargs("stream_jobs=%d", value))
        jobs_wanted = value;
      if ($value$plusargs("stream_log_n=%d", value))
        log_n_hi = value;
      if ($value$plusargs("stream_levels=%d", value))
        lvl_hi = value;
      if (log_n_hi > log_n_max)
        log_n_hi = log_n_max;
      if (lvl_hi > l_max)
        lvl_hi = l_max;
      $display("stream: %0d jobs, logN 10 to %0d, L_s up to %0d", jobs_wanted, log_n_hi, lvl_hi);
      stall_at.push_back(pick(jobs_wanted / 3, jobs_wanted / 2));
      if (jobs_wanted >= 100)
        stall_at.push_back(pick(jobs_wanted * 2 / 3, jobs_wanted * 5 / 6));

      fork
        monitor();
      join_none
      mem.windows_on = 1;
      reg_write(frs_r_irq_enable(), frs_v_irq_cpl());
      for (int s = 0; s < 4; s++)
        plan_commit(s, 1);
      step();
      for (int s = 0; s < 4; s++) begin
        bit still_committing = slots[s].committing;
        longint unsigned start = tb.cycle;
        while (still_committing && tb.cycle - start < 200_000) begin
          repeat (200) @(posedge tb.clk);
          observe(s, still_committing);
        end
      end

      while (admitted < jobs_wanted) begin
        if (stall_at.size() > 0 && admitted >= stall_at[0]) begin
          void'(stall_at.pop_front());
          draining = 0;
          stall();
          draining = 1;
        end
        step();
      end
      final_checks();

      $display("stream summary: %0d jobs, status OK %0d BAD_JOB %0d SLOT_INVALID %0d INPUT_RANGE %0d BUS_ERROR %0d ABORTED %0d",
               admitted, count_status[0], count_status[1], count_status[2], count_status[3],
               count_status[4], count_status[5]);
      $display("stream summary: commits %0d ended VALID, %0d INVALID; refused SUBMIT %0d, COMMIT %0d, shadow writes %0d",
               count_commits_ok, count_commits_failed, count_refused_submit, count_refused_commit,
               count_refused_shadow);
      $display("stream summary: COMMIT before SUBMIT %0d, SUBMIT before COMMIT %0d, either order %0d; ABORT must %0d, none %0d, either %0d; stalls %0d",
               count_race_commit_first, count_race_submit_first, count_either_commit,
               count_abort_must, count_abort_none, count_abort_either, count_stalls);
      $display("stream summary: %0d jobs queued or running while their slot held a newer shadow, %0d ABORTs of an ended job waiting for room",
               count_under_new_shadow, count_abort_waiting);
      $display("stream summary: %0d COMMITs accepted with jobs of the slot not yet popped",
               count_commit_at_end);
      for (int s = 0; s < 4; s++)
        tb_check(slots[s].ok_jobs > 0, $sformatf("no job on slot %0d completed OK", s));
      tb_check(most_slots_in_flight == 4,
               $sformatf("jobs on at most %0d slots were in flight together", most_slots_in_flight));
      tb_check(count_status[0] >= admitted / 4,
               $sformatf("only %0d of %0d jobs completed OK", count_status[0], admitted));
    endtask
  endclass

  task automatic run_stream(virtual frs_tb_if tb, virtual frs_axil_if axil_bus,
                            virtual frs_axi_mem mem, int log_n_max, int l_max, int num_bf);
    frs_stream_test test = new(tb, axil_bus, mem, log_n_max, l_max, num_bf);
    string name;
    test.mem_defaults();
    if ($value$plusargs("stream_case=%s", name) && name == "composite")
      test.run_composite();
    else
      test.run_stream();
  endtask

endpackage
