package frs_env_pkg;
  import frs_tb_pkg::*;

  // AXI4-Lite register master. Signals are driven at the falling edge and
  // sampled at the rising edge, because nonblocking drives from several calls
  // in one time step were committed out of order by one simulator.
  class frs_axil_driver;
    virtual frs_axil_if vif;
    int unsigned timeout = 20000;
    int unsigned ready_low_pct;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    bit busy;

    function new(virtual frs_axil_if vif);
      this.vif = vif;
    endfunction

    function longint unsigned cycle();
      return vif.cycle;
    endfunction

    task acquire();
      while (busy)
        @(posedge vif.clk);
      busy = 1;
    endtask

    task random_wait();
      while (ready_low_pct != 0 && $urandom_range(99) < ready_low_pct)
        @(negedge vif.clk);
    endtask

    // awvalid and wvalid go up together and the write is taken with both readies
    task write(input int unsigned addr, input int unsigned data, output logic [1:0] resp);
      int unsigned waited = 0;
      acquire();
      resp = 2'bxx;
      @(negedge vif.clk);
      vif.awvalid = 1'b1;
      vif.wvalid = 1'b1;
      vif.awaddr = addr[11:0];
      vif.wdata = data;
      do begin
        @(posedge vif.clk);
        waited++;
        if (vif.awready !== vif.wready)
          tb_fail($sformatf("AWREADY %b and WREADY %b differ on the write of %h", vif.awready,
                            vif.wready, addr));
      end while (!(vif.awready === 1'b1 && vif.wready === 1'b1) && waited < timeout);
      write_cycle = vif.cycle;
      @(negedge vif.clk);
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      if (waited >= timeout) begin
        tb_fail($sformatf("register write of %h not taken", addr));
        busy = 0;
        return;
      end
      random_wait();
      vif.bready = 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.bvalid !== 1'b1 && waited < timeout);
      if (waited >= timeout)
        tb_fail($sformatf("no write response for %h", addr));
      else
        resp = vif.bresp;
      if (resp !== 2'd0 && resp !== 2'd2)
        tb_fail($sformatf("write of %h answered with response %b", addr, resp));
      @(negedge vif.clk);
      vif.bready = 1'b0;
      busy = 0;
    endtask

    task read(input int unsigned addr, output int unsigned data);
      int unsigned waited = 0;
      acquire();
      data = 32'hxxxx_xxxx;
      @(negedge vif.clk);
      vif.arvalid = 1'b1;
      vif.araddr = addr[11:0];
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.arready !== 1'b1 && waited < timeout);
      read_cycle = vif.cycle;
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      if (waited >= timeout) begin
        tb_fail($sformatf("register read of %h not taken", addr));
        busy = 0;
        return;
      end
      random_wait();
      vif.rready = 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.rvalid !== 1'b1 && waited < timeout);
      if (waited >= timeout) begin
        tb_fail($sformatf("no read data for %h", addr));
      end else begin
        data = vif.rdata;
        if (vif.rresp !== 2'd0)
          tb_fail($sformatf("read of %h answered with response %b", addr, vif.rresp));
        if ($isunknown(vif.rdata))
          tb_fail($sformatf("read of %h returned unknown bits %h", addr, vif.rdata));
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
      busy = 0;
    endtask

    // a write and a read presented in the same cycle
    task write_and_read(input int unsigned write_addr, input int unsigned data,
                        input int unsigned read_addr, output logic [1:0] resp,
                        output int unsigned read_data);
      longint unsigned write_taken;
      longint unsigned read_taken;
      acquire();
      @(negedge vif.clk);
      fork
        begin
          vif.awvalid = 1'b1;
          vif.wvalid = 1'b1;
          vif.awaddr = write_addr[11:0];
          vif.wdata = data;
          do @(posedge vif.clk); while (!(vif.awready === 1'b1 && vif.wready === 1'b1));
          write_taken = vif.cycle;
          @(negedge vif.clk);
          vif.awvalid = 1'b0;
          vif.wvalid = 1'b0;
          vif.bready = 1'b1;
          do @(posedge vif.clk); while (vif.bvalid !== 1'b1);
          resp = vif.bresp;
          @(negedge vif.clk);
          vif.bready = 1'b0;
        end
        begin
          vif.arvalid = 1'b1;
          vif.araddr = read_addr[11:0];
          do @(posedge vif.clk); while (vif.arready !== 1'b1);
          read_taken = vif.cycle;
          @(negedge vif.clk);
          vif.arvalid = 1'b0;
          vif.rready = 1'b1;
          do @(posedge vif.clk); while (vif.rvalid !== 1'b1);
          read_data = vif.rdata;
          @(negedge vif.clk);
          vif.rready = 1'b0;
        end
      join
      write_cycle = write_taken;
      read_cycle = read_taken;
      tb_check(write_taken < read_taken,
               $sformatf("read taken in cycle %0d, write in cycle %0d", read_taken, write_taken));
      busy = 0;
    endtask
  endclass

  // register-level steps shared by the tests
  class frs_env;
    virtual frs_tb_if tb;
    virtual frs_axi_mem mem;
    frs_axil_driver axil;
    frs_scoreboard sb;
    int log_n_max;
    int l_max;
    int num_bf;
    int unsigned slot_gen[4];
    longint unsigned next_addr = 64'h41_2340_0000;
    int unsigned next_tag = 16'h0a00;
    int unsigned poll_interval = 32;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 int log_n_max, int l_max, int num_bf);
      this.tb = tb;
      this.mem = mem;
      this.log_n_max = log_n_max;
      this.l_max = l_max;
      this.num_bf = num_bf;
      axil = new(axil_bus);
      sb = new();
    endfunction

    // reset and the first access after it

    task reset_dut(int unsigned cycles);
      @(negedge tb.clk);
      tb.rst_n = 1'b0;
      repeat (cycles) @(negedge tb.clk);
      tb.rst_n = 1'b1;
      for (int s = 0; s < 4; s++)
        slot_gen[s] = 0;
    endtask

    // register access

    task reg_write(int unsigned offset, int unsigned data);
      logic [1:0] resp;
      axil.write(offset, data, resp);
      tb_check(resp === 2'd0, $sformatf("write of %h to %h answered %0d, expected OKAY", data,
                                        offset, resp));
    endtask

    task reg_write_expect(int unsigned offset, int unsigned data, logic [1:0] want,
                                    string what);
      logic [1:0] resp;
      axil.write(offset, data, resp);
      tb_check(resp === want, $sformatf("%s: write of %h to %h answered %0d, expected %0d", what,
                                        data, offset, resp, want));
    endtask

    task reg_read(int unsigned offset, output int unsigned data);
      axil.read(offset, data);
    endtask

    task reg_expect(int unsigned offset, int unsigned want, string what);
      int unsigned data;
      axil.read(offset, data);
      tb_check(data == want, $sformatf("%s: register %h reads %h, expected %h", what, offset, data,
                                       want));
    endtask

    task check_identity();
      int unsigned build;
      reg_expect(frs_r_id(), frs_v_id(), "ID");
      reg_expect(frs_r_version(), frs_v_version(), "VERSION");
      reg_read(frs_r_build(), build);
      tb_check(frs_f_build_log_n_max(build) == log_n_max && frs_f_build_l_max(build) == l_max &&
               frs_f_build_num_bf(build) == num_bf,
               $sformatf("BUILD %h does not match LOG_N_MAX %0d L_MAX %0d NUM_BF %0d", build,
                         log_n_max, l_max, num_bf));
    endtask

    // memory model settings

    task mem_defaults();
      mem.rd_latency = 200;
      mem.b_latency = 100;
      mem.set_backpressure(25);
      mem.windows_on = 1;
    endtask

    function longint unsigned alloc(longint unsigned bytes);
      longint unsigned base = next_addr + 32 * longint'($urandom_range(127));
      next_addr = ((base + bytes + 64'd4095) & ~64'd4095) + 64'd4096;
      return base;
    endfunction

    // parameter slots

    task write_limb(int slot, int limb, longint unsigned q, longint unsigned psi);
      reg_write(frs_r_shadow_q_lo(slot, limb), q[31:0]);
      reg_write(frs_r_shadow_q_hi(slot, limb), q[63:32]);
      reg_write(frs_r_shadow_psi_lo(slot, limb), psi[31:0]);
      reg_write(frs_r_shadow_psi_hi(slot, limb), psi[63:32]);
    endtask

    task write_shadow(int slot, int params);
      int lvl = frs_m_params_lvl(params);
      reg_write(frs_r_shadow_cfg(slot),
                frs_f_shadow_cfg(frs_m_params_log_n(params), lvl, frs_m_params_signed(params)));
      for (int i = 0; i < lvl && i < 24; i++)
        write_limb(slot, i, frs_m_params_q(params, i), frs_m_params_psi(params, i));
    endtask

    task wait_slot_settled(int slot, longint unsigned start, output int unsigned status,
                                     output longint unsigned latency);
      int unsigned state;
      do begin
        reg_read(frs_r_slot_status(slot), status);
        state = frs_f_ss_state(status);
      end while ((state == frs_c_slot_pending() || state == frs_c_slot_deriving()) &&
                 tb.cycle - start < 64'd2_000_000);
      latency = axil.read_cycle - start;
      tb_check(state == frs_c_slot_valid() || state == frs_c_slot_invalid(),
               $sformatf("slot %0d still committing after %0d cycles", slot, latency));
    endtask

    // Commits slot s from the shadow already written and checks the verdict of
    // the model, the failure code and limb, the generation and SLOT_INFO.
    task commit_and_check(int slot, int params, output longint unsigned latency);
      int limb;
      int code;
      int unsigned status;
      int unsigned fail;
      int unsigned info;
      int unsigned irq_status;
      logic [1:0] resp;
      code = frs_m_commit_check(params, log_n_max, l_max, limb);
      axil.write(frs_r_commit(), slot, resp);
      tb_check(resp === 2'd0, $sformatf("COMMIT of slot %0d answered %0d", slot, resp));
      latency = 0;
      if (resp !== 2'd0)
        return;
      wait_slot_settled(slot, axil.write_cycle, status, latency);
      if (code == 0)
        slot_gen[slot] = (slot_gen[slot] + 1) & 32'hFFFF;
      reg_read(frs_r_slot_fail(slot), fail);
      tb_check(frs_f_ss_state(status) == (code == 0 ? frs_c_slot_valid() : frs_c_slot_invalid()) &&
               frs_f_ss_gen(status) == slot_gen[slot] && frs_f_ss_lock(status) == 0,
               $sformatf("slot %0d after commit: state %0d gen %0d lock %0d, expected state %0d gen %0d",
                         slot, frs_f_ss_state(status), frs_f_ss_gen(status), frs_f_ss_lock(status),
                         code == 0 ? frs_c_slot_valid() : frs_c_slot_invalid(), slot_gen[slot]));
      tb_check(frs_f_sf_code(fail) == code && frs_f_sf_limb(fail) == (code == 0 ? 0 : limb),
               $sformatf("slot %0d SLOT_FAIL code %0d limb %0d, expected code %0d limb %0d", slot,
                         frs_f_sf_code(fail), frs_f_sf_limb(fail), code, code == 0 ? 0 : limb));
      if (code == 0) begin
        reg_read(frs_r_slot_info(slot), info);
        tb_check(frs_f_si_log_n(info) == frs_m_params_log_n(params) &&
                 frs_f_si_lvl(info) == frs_m_params_lvl(params) &&
                 frs_f_si_signed(info) == frs_m_params_signed(params),
                 $sformatf("slot %0d SLOT_INFO %h after commit", slot, info));
      end
      reg_read(frs_r_irq_status(), irq_status);
      tb_check((irq_status & frs_v_irq_commit()) != 0, "IRQ_STATUS.COMMIT not set after a commit");
      reg_write(frs_r_irq_status(), frs_v_irq_commit());
    endtask

    task setup_slot(int slot, int params);
      longint unsigned latency;
      write_shadow(slot, params);
      commit_and_check(slot, params, latency);
    endtask

    // jobs

    function frs_job make_job(int params, int slot, int lvl, int coef, int pattern,
                                        int seed);
      frs_job job = new();
      job.params = params;
      job.slot = slot;
      job.log_n = frs_m_params_log_n(params);
      job.lvl = lvl;
      job.coef = coef;
      job.tag = next_tag;
      next_tag = (next_tag + 1) & 32'hFFFF;
      job.model = frs_m_job_new(params, lvl, coef, pattern, seed);
      if (job.model < 0) begin
        tb_fail($sformatf("the model could not make the job %s", job.describe()));
        return job;
      end
      job.words = frs_m_job_words(job.model);
      job.in_addr = alloc(job.in_bytes());
      job.scr_addr = alloc(job.in_bytes());
      job.out_addr = alloc(job.out_bytes());
      void'(frs_mem_load_input(job.model, job.in_addr));
      mem.allow_read(job.in_addr, job.in_bytes());
      mem.allow_write(job.out_addr, job.out_bytes());
      if (!coef) begin
        mem.allow_read(job.scr_addr, job.in_bytes());
        mem.allow_write(job.scr_addr, job.in_bytes());
      end
      return job;
    endfunction

    task stage_job(frs_job job);
      reg_write(frs_r_job_cfg(), frs_f_job_cfg(job.slot, job.log_n, job.lvl, job.coef));
      reg_write(frs_r_job_tag(), job.tag);
      reg_write(frs_r_job_in_lo(), job.in_addr[31:0]);
      reg_write(frs_r_job_in_hi(), 32'(job.in_addr[39:32]));
      reg_write(frs_r_job_scr_lo(), job.scr_addr[31:0]);
      reg_write(frs_r_job_scr_hi(), 32'(job.scr_addr[39:32]));
      reg_write(frs_r_job_out_lo(), job.out_addr[31:0]);
      reg_write(frs_r_job_out_hi(), 32'(job.out_addr[39:32]));
    endtask

    task submit(frs_job job);
      logic [1:0] resp;
      stage_job(job);
      job.admit_gen = slot_gen[job.slot];
      axil.write(frs_r_submit(), 1, resp);
      job.submit_cycle = axil.write_cycle;
      tb_check(resp === 2'd0, $sformatf("SUBMIT of %s answered %0d", job.describe(), resp));
    endtask

    task wait_completion(output int unsigned info, output int unsigned gen,
                                   output int unsigned cycles, input longint unsigned limit);
      longint unsigned start = tb.cycle;
      do begin
        reg_read(frs_r_cpl_info(), info);
        if (!frs_f_cpl_valid(info))
          repeat (poll_interval) @(posedge tb.clk);
      end while (!frs_f_cpl_valid(info) && tb.cycle - start < limit);
      tb_check(frs_f_cpl_valid(info) != 0, $sformatf("no completion within %0d cycles", limit));
      reg_read(frs_r_cpl_gen(), gen);
      reg_read(frs_r_cpl_cycles(), cycles);
    endtask

    task read_perf(frs_job job);
      reg_read(frs_r_perf_xform(), job.perf_xform);
      reg_read(frs_r_perf_bfly(), job.perf_bfly);
      reg_read(frs_r_perf_recon(), job.perf_recon);
    endtask

    // Waits for the head completion entry, checks it against the job and pops
    // it. A job that ended OK then has its output checked.
    task finish_job(frs_job job, int unsigned want_status, bit with_perf = 1);
      wait_completion(job.cpl_info, job.cpl_gen, job.cpl_cycles, tb.max_cycles);
      job.done_cycle = tb.cycle;
      if (with_perf)
        read_perf(job);
      reg_write(frs_r_cpl_pop(), 0);
      tb_check(frs_f_cpl_tag(job.cpl_info) == job.tag &&
               frs_f_cpl_status(job.cpl_info) == want_status &&
               frs_f_cpl_slot(job.cpl_gen) == job.slot && frs_f_cpl_gen(job.cpl_gen) == job.admit_gen,
               $sformatf("completion of %s: tag %0d status %0d slot %0d gen %0d, expected status %0d gen %0d",
                         job.describe(), frs_f_cpl_tag(job.cpl_info), frs_f_cpl_status(job.cpl_info),
                         frs_f_cpl_slot(job.cpl_gen), frs_f_cpl_gen(job.cpl_gen), want_status,
                         job.admit_gen));
      tb_check(job.cpl_cycles > 0 && 64'(job.cpl_cycles) <= job.done_cycle - job.submit_cycle,
               $sformatf("completion of %s reports %0d cycles, %0d passed since SUBMIT",
                         job.describe(), job.cpl_cycles, job.done_cycle - job.submit_cycle));
      if (frs_f_cpl_status(job.cpl_info) != frs_c_st_bus_error())
        tb_check(frs_f_cpl_chan(job.cpl_info) == 0 && frs_f_cpl_resp(job.cpl_info) == 0,
                 $sformatf("completion of %s: channel and response %h with status %0d",
                           job.describe(), job.cpl_info, frs_f_cpl_status(job.cpl_info)));
      if (with_perf && want_status == frs_c_st_ok()) begin
        tb_check(64'(job.perf_xform) + 64'(job.perf_recon) <= 64'(job.cpl_cycles),
                 $sformatf("%s: PERF_XFORM %0d and PERF_RECON %0d exceed the %0d cycles of the job",
                           job.describe(), job.perf_xform, job.perf_recon, job.cpl_cycles));
        if (job.coef)
          tb_check(job.perf_xform == 0 && job.perf_bfly == 0,
                   $sformatf("%s: PERF_XFORM %0d and PERF_BFLY %0d without a transform phase",
                             job.describe(), job.perf_xform, job.perf_bfly));
      end
      if (frs_f_cpl_status(job.cpl_info) == want_status && want_status == frs_c_st_ok()) begin
        void'(sb.check_output(job));
        if (!job.coef)
          void'(sb.check_scratch(job));
      end
      $display("%0d: %s done, status %0d, %0d cycles (xform %0d, butterflies %0d, recon %0d)",
               tb.cycle, job.describe(), frs_f_cpl_status(job.cpl_info), job.cpl_cycles,
               job.perf_xform, job.perf_bfly, job.perf_recon);
    endtask

    task run_job(frs_job job);
      submit(job);
      finish_job(job, frs_c_st_ok());
    endtask

    function void free_job(frs_job job);
      frs_m_job_free(job.model);
    endfunction
  endclass

endpackage
