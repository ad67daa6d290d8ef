    localparam int MEET_TRIES = 6;

    // memory without random stalls, so that a job takes the same cycles each run
    function void mem_steady();
      mem.rd_latency = 24;
      mem.b_latency = 16;
      mon.b_lat_hi = 0;
      mem.set_backpressure(0);
    endfunction

    // the smallest job, or one whose scratch area lies on its input
    function frs_ks_job meet_job(bit good);
      frs_ks_job job = fit_job(10, 1, 1, 1, 1);
      if (!good)
        job.scr_addr = job.in_addr;
      predict(job);
      tb_check(job.want_status == (good ? ST_OK : ST_BAD_JOB),
               $sformatf("%s: model gives status %0d", job.describe(), job.want_status));
      return job;
    endfunction

    // a register write presented from cycle at on, with the cycle it is taken in
    task write_from(int unsigned offset, int unsigned data, longint unsigned at,
                    output logic [1:0] resp, output longint unsigned taken);
      axil.acquire();
      do
        @(negedge tb.clk);
      while (tb.cycle < at);
      axil.vif.awvalid = 1'b1;
      axil.vif.wvalid = 1'b1;
      axil.vif.awaddr = offset[11:0];
      axil.vif.wdata = data;
      do
        @(posedge tb.clk);
      while (!(axil.vif.awready === 1'b1 && axil.vif.wready === 1'b1));
      taken = tb.cycle;
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b0;
      axil.vif.wvalid = 1'b0;
      axil.vif.bready = 1'b1;
      do
        @(posedge tb.clk);
      while (axil.vif.bvalid !== 1'b1);
      resp = axil.vif.bresp;
      @(negedge tb.clk);
      axil.vif.bready = 1'b0;
      axil.busy = 0;
    endtask

    // The entry of a completion that finds the queue empty, from the next rise
    // of irq after mark. IRQ_STATUS follows the entry by a cycle and irq
    // follows IRQ_STATUS by another.
    task wait_entry(longint unsigned mark, output longint unsigned written);
      longint unsigned start = tb.cycle;
      while (tb.irq_rise_cycle == mark && tb.cycle - start < 400000)
        @(posedge tb.clk);
      tb_check(tb.irq_rise_cycle != mark, "irq never rose for a completion entry");
      written = tb.irq_rise_cycle - 2;
    endtask

    function void check_whole_image(frs_ks_job job, string what);
      int bad = frs_ks_m_job_check_out(job.model, 0, max_reports);
      tb_check(bad == 0, $sformatf("%s: %s, %0d output words wrong", job.describe(), what, bad));
      bad = frs_ks_m_job_check_scr(job.model, 0, max_reports);
      tb_check(bad == 0, $sformatf("%s: %s, %0d scratch words wrong", job.describe(), what, bad));
    endfunction

    // Pop the entry of a job that may end with either of two outcomes, and
    // check it against the one it reports. A bus error takes its fields from
    // the monitor, the other statuses from the model.
    task finish_either(frs_ks_job job, int other, bit channel = 0, logic [1:0] resp = 2'd0,
                       int step = -1, int area = -1);
      int status;
      wait_cpl();
      pop_cpl(job);
      settled(job);
      status = int'(frs_ks_f_cpl_status(job.cpl_info));
      if (status == other) begin
        job.want_status = other;
        if (other == ST_BUS_ERROR) begin
          job.fields_from_monitor = 1;
          job.want_channel = channel;
          job.want_resp = int'(resp);
          job.aim_step = step;
          job.aim_area = area;
        end
      end
      check_entry(job);
      if (job.mon >= 0)
        mon.retire(job.mon);
      check_image(job);
    endtask

    // register port: one transaction at a time

    task test_meet_registers();
      int unsigned data;
      logic [1:0] resp;
      longint unsigned b_taken;
      longint unsigned r_taken;
      longint unsigned start;
      longint unsigned mark;
      frs_ks_job job;
      int early = 0;
      longint unsigned b_first = 0;
      longint unsigned b_lost = 0;

      // a read waits while the response of a write is held
      axil.acquire();
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b1;
      axil.vif.wvalid = 1'b1;
      axil.vif.awaddr = frs_ks_r_job_tag();
      axil.vif.wdata = 32'h0000_A5C3;
      do
        @(posedge tb.clk);
      while (!(axil.vif.awready === 1'b1 && axil.vif.wready === 1'b1));
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b0;
      axil.vif.wvalid = 1'b0;
      axil.vif.arvalid = 1'b1;
      axil.vif.araddr = frs_ks_r_job_tag();
      repeat (24) begin
        @(posedge tb.clk);
        if (axil.vif.arready === 1'b1)
          early++;
      end
      tb_check(axil.vif.bvalid === 1'b1, "no write response within 24 cycles");
      tb_check(early == 0, $sformatf("read taken while the write response was held (%0d cycles)",
                                     early));
      @(negedge tb.clk);
      axil.vif.bready = 1'b1;
      do
        @(posedge tb.clk);
      while (axil.vif.bvalid !== 1'b1);
      resp = axil.vif.bresp;
      b_taken = tb.cycle;
      @(negedge tb.clk);
      axil.vif.bready = 1'b0;
      do
        @(posedge tb.clk);
      while (axil.vif.arready !== 1'b1);
      r_taken = tb.cycle;
      @(negedge tb.clk);
      axil.vif.arvalid = 1'b0;
      axil.vif.rready = 1'b1;
      do
        @(posedge tb.clk);
      while (axil.vif.rvalid !== 1'b1);
      data = axil.vif.rdata;
      @(negedge tb.clk);
      axil.vif.rready = 1'b0;
      axil.busy = 0;
      tb_check(resp === 2'd0 && r_taken > b_taken && data == 32'h0000_A5C3,
               $sformatf("write held: response %0d, read taken in cycle %0d after B in %0d, data %h",
                         resp, r_taken, b_taken, data));

      // a write waits while the data of a read is held, and the read sees the old value
      early = 0;
      axil.acquire();
      @(negedge tb.clk);
      axil.vif.arvalid = 1'b1;
      axil.vif.araddr = frs_ks_r_job_tag();
      do
        @(posedge tb.clk);
      while (axil.vif.arready !== 1'b1);
      @(negedge tb.clk);
      axil.vif.arvalid = 1'b0;
      axil.vif.awvalid = 1'b1;
      axil.vif.wvalid = 1'b1;
      axil.vif.awaddr = frs_ks_r_job_tag();
      axil.vif.wdata = 32'h0000_3C5A;
      repeat (24) begin
        @(posedge tb.clk);
        if (axil.vif.awready === 1'b1 || axil.vif.wready === 1'b1)
          early++;
      end
      tb_check(axil.vif.rvalid === 1'b1, "no read data within 24 cycles");
      tb_check(early == 0, $sformatf("write taken while the read data was held (%0d cycles)",
                                     early));
      @(negedge tb.clk);
      axil.vif.rready = 1'b1;
      do
        @(posedge tb.clk);
      while (axil.vif.rvalid !== 1'b1);
      data = axil.vif.rdata;
      r_taken = tb.cycle;
      @(negedge tb.clk);
      axil.vif.rready = 1'b0;
      do
        @(posedge tb.clk);
      while (!(axil.vif.awready === 1'b1 && axil.vif.wready === 1'b1));
      b_taken = tb.cycle;
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b0;
      axil.vif.wvalid = 1'b0;
      axil.vif.bready = 1'b1;
      do
        @(posedge tb.clk);
      while (axil.vif.bvalid !== 1'b1);
      resp = axil.vif.bresp;
      @(negedge tb.clk);
      axil.vif.bready = 1'b0;
      axil.busy = 0;
      tb_check(data == 32'h0000_A5C3 && b_taken > r_taken && resp === 2'd0,
               $sformatf("read held: data %h, write taken in cycle %0d after R in %0d, response %0d",
                         data, b_taken, r_taken, resp));
      reg_expect(frs_ks_r_job_tag(), 32'h0000_3C5A, "JOB_TAG after the held read");

      // The descriptor enters the queue with the SUBMIT write, not with its
      // response, so a bad job is done while that response is held.
      reg_write(frs_ks_r_irq_enable(), 1);
      job = meet_job(0);
      stage(job);
      snapshot(job);
      mark = tb.irq_rise_cycle;
      axil.acquire();
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b1;
      axil.vif.wvalid = 1'b1;
      axil.vif.awaddr = frs_ks_r_submit();
      axil.vif.wdata = 1;
      do
        @(posedge tb.clk);
      while (!(axil.vif.awready === 1'b1 && axil.vif.wready === 1'b1));
      job.submit_cycle = tb.cycle;
      @(negedge tb.clk);
      axil.vif.awvalid = 1'b0;
      axil.vif.wvalid = 1'b0;
      start = tb.cycle;
      while (tb.cycle - start < 300 && (tb.irq_rise_cycle == mark || tb.cycle < tb.irq_rise_cycle + 20)) begin
        @(posedge tb.clk);
        if (axil.vif.bvalid === 1'b1 && b_first == 0)
          b_first = tb.cycle;
        if (axil.vif.bvalid !== 1'b1 && b_first != 0 && b_lost == 0)
          b_lost = tb.cycle;
      end
      tb_check(tb.irq_rise_cycle != mark,
               "no completion within 300 cycles of a SUBMIT whose response is held");
      tb_check(b_first != 0 && b_lost == 0,
               $sformatf("SUBMIT taken in cycle %0d: B valid from cycle %0d, dropped in %0d unaccepted, irq rose in %0d",
                         job.submit_cycle, b_first, b_lost, tb.irq_rise_cycle));
      @(negedge tb.clk);
      axil.vif.bready = 1'b1;
      start = tb.cycle;
      do
        @(posedge tb.clk);
      while (axil.vif.bvalid !== 1'b1 && tb.cycle - start < 1000);
      resp = axil.vif.bvalid === 1'b1 ? axil.vif.bresp : 2'bxx;
      @(negedge tb.clk);
      axil.vif.bready = 1'b0;
      axil.busy = 0;
      tb_check(resp === 2'd0, $sformatf("SUBMIT answered %0d", resp));
      finish(job);
      reg_write(frs_ks_r_irq_enable(), 0);
      free(job);
    endtask

    // ABORT of a tag that names no running job: one whose entry waits unread,
    // one never used, and one given while idle ahead of a job with that tag
    task test_meet_abort_stray();
      frs_ks_job ended = fit_job(10, 1, 1, 1, 1);
      frs_ks_job job = fit_job(10, 2, 2, 1, 1);
      int j;
      reg_write(frs_ks_r_abort(), 32'(job.tag[15:0]));
      repeat (40) @(posedge tb.clk);
      reg_expect(frs_ks_r_status(), 0, "STATUS after an ABORT while idle");
      predict(ended);
      predict(job);
      submit(ended);
      submit(job);
      j = job.mon % MON_JOBS;
      while (mon.active <= job.mon && mon.first_in_cycle[j] == 0)
        @(posedge tb.clk);
      repeat (50) @(posedge tb.clk);
      tb_check(mon.active == job.mon, "the second job ended before the stray ABORTs");
      reg_write(frs_ks_r_abort(), 32'(ended.tag[15:0]));
      reg_write(frs_ks_r_abort(), 32'(job.tag[15:0] ^ 16'h8000));
      finish(ended);
      finish(job);
      forget(ended);
      forget(job);
      free(ended);
      free(job);
    endtask

    // ABORT after the last B response of a job and before its entry: either
    // status, and the output complete in memory
    task test_meet_abort_after_b();
      for (int i = 0; i < 2; i++) begin
        frs_ks_job job = fit_job(10, 1 + i, 1 + i, 1, 1);
        longint unsigned mark;
        longint unsigned taken;
        longint unsigned last_b;
        longint unsigned written;
        int j;
        reg_write(frs_ks_r_irq_enable(), 1);
        predict(job);
        mark = tb.irq_rise_cycle;
        submit(job);
        j = job.mon % MON_JOBS;
        while (mon.end_cycle[j] == 0)
          @(posedge tb.clk);
        last_b = tb.cycle;
        abort_job(job, taken);
        wait_entry(mark, written);
        $display("%0d: ABORT taken in cycle %0d, last B seen in %0d, entry in %0d", tb.cycle,
                 taken, last_b, written);
        tb_check(taken < written, $sformatf("ABORT taken in cycle %0d, not before the entry in %0d",
                                            taken, written));
        job.want_status = ST_ABORTED;
        job.either_ok = 1;
        wait_cpl();
        pop_cpl(job);
        settled(job);
        check_entry(job);
        check_whole_image(job, "aborted after its last B response");
        check_snapshot(job);
        reg_write(frs_ks_r_irq_enable(), 0);
        forget(job);
        free(job);
      end
    endtask

    // two events within 8 cycles: either may be reported
    task test_meet_two_events();
      frs_ks_job job;
      longint unsigned addr;
      longint unsigned seen;
      longint unsigned taken;
      int j;
      mem.rd_latency = 60;
      mem.b_latency = 80;

      // one R beat that is SLVERR and carries a word out of range
      job = fit_job(10, 2, 2, 1, 1);
      addr = job.limb_addr(AREA_INPUT, 1) + 8 * 41;
      frs_mem_wr64(addr, 64'd1 << 36);
      predict(job);
      tb_check(job.want_status == ST_INPUT_RANGE && job.want_area == AREA_INPUT &&
               job.want_limb == 1, $sformatf("model gives status %0d area %0d limb %0d",
                                             job.want_status, job.want_area, job.want_limb));
      mem.arm_r_error_at(addr, RESP_SLVERR);
      submit(job);
      finish_either(job, ST_BUS_ERROR, 0, RESP_SLVERR, 1, AREA_INPUT);
      tb_check(!mem.inj_r_addr_en, "the SLVERR beat was never read");
      mem.inj_r_addr_en = 0;
      forget(job);
      free(job);

      // ABORT a few cycles after a failing R beat
      for (int delay = 0; delay < 5; delay += 4) begin
        job = fit_job(10, 2, 2, 1, 1);
        predict(job);
        expect_abort(job);
        addr = job.limb_addr(AREA_INPUT, 1) + 8 * 200;
        mem.arm_r_error_at(addr, RESP_SLVERR);
        submit(job);
        j = job.mon % MON_JOBS;
        while (!mon.err_seen[j] && mon.active == job.mon)
          @(posedge tb.clk);
        seen = tb.cycle;
        repeat (delay) @(posedge tb.clk);
        abort_job(job, taken);
        $display("%0d: R error seen in cycle %0d, ABORT taken in cycle %0d", tb.cycle, seen,
                 taken);
        tb_check(mon.err_seen[j] && taken - seen <= 7,
                 $sformatf("ABORT taken %0d cycles after the R error", taken - seen));
        finish_either(job, ST_BUS_ERROR, 0, RESP_SLVERR, 1, AREA_INPUT);
        tb_check(!mem.inj_r_addr_en, "the SLVERR beat was never read");
        mem.inj_r_addr_en = 0;
        forget(job);
        free(job);
      end
    endtask

    // an error more than 8 cycles after the first is not reported
    task test_meet_later_error();
      for (int first_range = 0; first_range < 2; first_range++) begin
        frs_ks_job job = fit_job(10, 2, 2, 1, 1);
        longint unsigned early = job.limb_addr(AREA_INPUT, 0) + 8;
        longint unsigned late = job.limb_addr(AREA_INPUT, 0) + 8 * 100;
        longint unsigned first = 0;
        longint unsigned second = 0;
        int j;
        mem.rd_latency = 200;
        frs_mem_wr64(first_range ? early : late, 64'd1 << 36);
        predict(job);
        tb_check(job.want_status == ST_INPUT_RANGE,
                 $sformatf("model gives status %0d", job.want_status));
        mem.arm_r_error_at(first_range ? late : early, first_range ? RESP_DECERR : RESP_SLVERR);
        if (!first_range)
          expect_bus_error(job, 0, RESP_SLVERR, 1, AREA_INPUT);
        submit(job);
        j = job.mon % MON_JOBS;
        fork
          finish(job);
          begin
            if (first_range) begin
              while (!mon.range_seen[j] && mon.active == job.mon)
                @(posedge tb.clk);
              first = tb.cycle;
              while (mem.inj_r_addr_en && mon.active == job.mon)
                @(posedge tb.clk);
            end else begin
              while (!mon.err_seen[j] && mon.active == job.mon)
                @(posedge tb.clk);
              first = tb.cycle;
              while (!mon.range_seen[j] && mon.active == job.mon)
                @(posedge tb.clk);
            end
            second = tb.cycle;
          end
        join
        $display("%0d: first event seen in cycle %0d, the later one in %0d", tb.cycle, first,
                 second);
        tb_check(first_range ? !mem.inj_r_addr_en : mon.range_seen[j],
                 "the later error never reached the block");
        tb_check(second > first + 9, $sformatf("the later error came %0d cycles after the first",
                                               second - first));
        mem.inj_r_addr_en = 0;
        forget(job);
        free(job);
      end
    endtask

    // CPL_POP in the cycle an entry is written into an empty queue is refused
    task test_meet_pop_at_entry();
      longint unsigned delta;
      int hit_at = 0;
      int hit_after = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES; attempt++) begin
        frs_ks_job job = meet_job(0);
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned taken;
        logic [1:0] resp;
        submit(job);
        if (attempt < 0) begin
          wait_entry(mark, written);
          delta = written - job.submit_cycle;
          finish(job);
          free(job);
          continue;
        end
        write_from(frs_ks_r_cpl_pop(), 0, job.submit_cycle + delta + attempt - 3, resp, taken);
        wait_entry(mark, written);
        $display("%0d: CPL_POP taken in cycle %0d, entry written in %0d, response %0d", tb.cycle,
                 taken, written, resp);
        if (taken <= written) begin
          tb_check(resp === 2'd2, $sformatf("CPL_POP %0d cycles before the entry answered %0d",
                                            written - taken, resp));
          finish(job);
        end else begin
          tb_check(resp === 2'd0, $sformatf("CPL_POP %0d cycles after the entry answered %0d",
                                            taken - written, resp));
          reg_expect(frs_ks_r_status(), 0, "STATUS after the entry was popped unread");
          reg_expect(frs_ks_r_cpl_info(), 0, "CPL_INFO after the entry was popped unread");
          settled(job);
          check_snapshot(job);
        end
        hit_at += taken == written;
        hit_after += taken == written + 1;
        free(job);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0 && hit_after > 0,
               $sformatf("CPL_POP taken in the entry cycle %0d times and a cycle later %0d times",
                         hit_at, hit_after));
    endtask

    // SUBMIT in the cycle the running job writes its entry: the new job starts
    // after that cycle and runs as any other
    task test_meet_submit_at_entry();
      longint unsigned delta;
      int hit_at = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES - 1; attempt++) begin
        frs_ks_job first = meet_job(1);
        frs_ks_job next;
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned next_written;
        longint unsigned taken;
        longint unsigned next_start;
        int unsigned perf_before;
        int unsigned perf_after;
        logic [1:0] resp;
        if (attempt < 0) begin
          submit(first);
          wait_entry(mark, written);
          delta = written - first.submit_cycle;
          finish(first);
          forget(first);
          free(first);
          continue;
        end
        next = meet_job(1);
        reg_read(frs_ks_r_perf_cycles(), perf_before);
        submit(first);
        stage(next);
        next.mon = mon_push(next);
        snapshot(next);
        write_from(frs_ks_r_submit(), 1, first.submit_cycle + delta + attempt - 2, resp, taken);
        next.submit_cycle = taken;
        wait_entry(mark, written);
        tb_check(resp === 2'd0, $sformatf("SUBMIT answered %0d", resp));
        finish(first);
        mark = tb.irq_rise_cycle;
        wait_entry(mark, next_written);
        finish(next);
        next_start = next_written - next.cpl_cycles + 1;
        $display("%0d: SUBMIT taken in cycle %0d, entry of the first job in %0d, next job ran %0d to %0d",
                 tb.cycle, taken, written, next_start, next_written);
        tb_check(next_start > written && next_start > taken,
                 $sformatf("next job started in cycle %0d, entry of the first in %0d", next_start,
                           written));
        repeat (10) @(posedge tb.clk);
        reg_read(frs_ks_r_perf_cycles(), perf_after);
        tb_check(perf_after - perf_before == first.cpl_cycles + next.cpl_cycles,
                 $sformatf("PERF_CYCLES grew by %0d for jobs of %0d and %0d cycles",
                           perf_after - perf_before, first.cpl_cycles, next.cpl_cycles));
        hit_at += taken == written;
        forget(first);
        forget(next);
        free(first);
        free(next);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0, "SUBMIT never taken in the cycle of the entry");
    endtask

    // ABORT around the entry: none taken in or after the entry cycle has an effect
    task test_meet_abort_at_entry();
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int good = 0; good < 2; good++) begin
        longint unsigned delta;
        int hit_at = 0;
        int hit_after = 0;
        for (int attempt = -1; attempt < MEET_TRIES; attempt++) begin
          frs_ks_job job = meet_job(good);
          longint unsigned mark = tb.irq_rise_cycle;
          longint unsigned written;
          longint unsigned taken;
          longint unsigned last_b;
          int j;
          int own;
          logic [1:0] resp;
          submit(job);
          if (attempt < 0) begin
            wait_entry(mark, written);
            delta = written - job.submit_cycle;
            finish(job);
            forget(job);
            free(job);
            continue;
          end
          j = job.mon % MON_JOBS;
          write_from(frs_ks_r_abort(), 32'(job.tag[15:0]), job.submit_cycle + delta + attempt - 3,
                     resp, taken);
          wait_entry(mark, written);
          last_b = good ? mon.end_cycle[j] : 0;
          $display("%0d: ABORT of a %s job taken in cycle %0d, entry in %0d", tb.cycle,
                   good ? "good" : "bad", taken, written);
          tb_check(resp === 2'd0, $sformatf("ABORT answered %0d", resp));
          own = job.want_status;
          if (taken < written) begin
            job.want_status = ST_ABORTED;
            job.either_ok = good;
          end
          wait_cpl();
          pop_cpl(job);
          settled(job);
          if (job.mon >= 0)
            mon.retire(job.mon);
          if (!good && taken < written && frs_ks_f_cpl_status(job.cpl_info) == ST_BAD_JOB)
            job.want_status = ST_BAD_JOB;
          check_entry(job);
          check_image(job);
          if (good && (taken >= written || taken > last_b))
            check_whole_image(job, $sformatf("ABORT %0d cycles after its last B response",
                                             taken - last_b));
          tb_check(taken < written || frs_ks_f_cpl_status(job.cpl_info) == own,
                   $sformatf("ABORT taken %0d cycles after the entry changed the status",
                             taken - written));
          hit_at += taken == written;
          hit_after += taken == written + 1;
          forget(job);
          free(job);
        end
        tb_check(hit_at > 0 && hit_after > 0,
                 $sformatf("ABORT of a %s job taken in the entry cycle %0d times and a cycle later %0d times",
                           good ? "good" : "bad", hit_at, hit_after));
      end
      reg_write(frs_ks_r_irq_enable(), 0);
    endtask

    // SUBMIT to a full job queue in the cycle a job leaves it is refused, and
    // the first one after that cycle is taken
    task test_meet_submit_at_leave();
      longint unsigned delta;
      longint unsigned lag;
      int hit_at = 0;
      int hit_after = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES - 1; attempt++) begin
        frs_ks_job running = fit_job(11, 2, 2, 1, 1);
        frs_ks_job leaving = meet_job(1);
        frs_ks_job queued[$];
        frs_ks_job extra;
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned leaving_written;
        longint unsigned leave;
        longint unsigned taken;
        int unsigned status;
        logic [1:0] resp;
        predict(running);
        submit(running);
        submit(leaving);
        if (attempt < 0) begin
          wait_entry(mark, written);
          delta = written - running.submit_cycle;
          finish(running);
          mark = tb.irq_rise_cycle;
          wait_entry(mark, leaving_written);
          finish(leaving);
          lag = leaving_written - leaving.cpl_cycles + 1 - written;
          $display("%0d: entry %0d cycles after SUBMIT, next job leaves %0d cycles later",
                   tb.cycle, delta, lag);
          forget(running);
          forget(leaving);
          free(running);
          free(leaving);
          continue;
        end
        for (int i = 0; i < 7; i++) begin
          frs_ks_job job = meet_job(0);
          submit(job);
          queued.push_back(job);
        end
        reg_read(frs_ks_r_status(), status);
        tb_check(frs_ks_f_status_jobs(status) == 8 && frs_ks_f_status_running(status) != 0,
                 $sformatf("STATUS %h with 8 jobs waiting", status));
        extra = meet_job(0);
        stage(extra);
        snapshot(extra);
        write_from(frs_ks_r_submit(), 1, running.submit_cycle + delta + lag + attempt - 2, resp,
                   taken);
        extra.submit_cycle = taken;
        finish(running);
        mark = tb.irq_rise_cycle;
        wait_entry(mark, leaving_written);
        finish(leaving);
        leave = leaving_written - leaving.cpl_cycles + 1;
        $display("%0d: SUBMIT taken in cycle %0d, the next job left the full queue in %0d, response %0d",
                 tb.cycle, taken, leave, resp);
        if (taken <= leave)
          tb_check(resp === 2'd2, $sformatf("SUBMIT %0d cycles before a job left the full queue answered %0d",
                                            leave - taken, resp));
        else
          tb_check(resp === 2'd0, $sformatf("SUBMIT %0d cycles after a job left the full queue answered %0d",
                                            taken - leave, resp));
        foreach (queued[i]) begin
          finish(queued[i]);
          free(queued[i]);
        end
        if (resp === 2'd0)
          finish(extra);
        else
          settled(extra);
        repeat (200) @(posedge tb.clk);
        reg_expect(frs_ks_r_status(), 0, "STATUS once the queue has drained");
        hit_at += taken == leave;
        hit_after += taken == leave + 1;
        forget(running);
        forget(leaving);
        free(running);
        free(leaving);
        free(extra);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0 && hit_after > 0,
               $sformatf("SUBMIT taken in the leaving cycle %0d times and a cycle later %0d times",
                         hit_at, hit_after));
    endtask

    // CPL_POP with the completion queue full in the cycle a job ends: the
    // slot it frees is not free at the start of that cycle
    task test_meet_pop_full();
      longint unsigned delta;
      int unsigned lone_cycles;
      int hit_at = 0;
      int hit_before = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES; attempt++) begin
        frs_ks_job held[$];
        frs_ks_job last = meet_job(0);
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned taken;
        longint unsigned ended;
        int unsigned status;
        logic [1:0] resp;
        if (attempt < 0) begin
          submit(last);
          wait_entry(mark, written);
          delta = written - last.submit_cycle;
          finish(last);
          lone_cycles = last.cpl_cycles;
          free(last);
          continue;
        end
        for (int i = 0; i < 8; i++) begin
          frs_ks_job job = meet_job(0);
          submit(job);
          held.push_back(job);
        end
        repeat (100) @(posedge tb.clk);
        reg_read(frs_ks_r_status(), status);
        tb_check(frs_ks_f_status_cpls(status) == 8 && frs_ks_f_status_jobs(status) == 0,
                 $sformatf("STATUS %h with eight entries", status));
        reg_read(frs_ks_r_cpl_info(), held[0].cpl_info);
        reg_read(frs_ks_r_cpl_detail(), held[0].cpl_detail);
        reg_read(frs_ks_r_cpl_cycles(), held[0].cpl_cycles);
        held[0].done_cycle = tb.cycle;
        submit(last);
        ended = last.submit_cycle + delta;
        write_from(frs_ks_r_cpl_pop(), 0, ended + attempt - 3, resp, taken);
        tb_check(resp === 2'd0, $sformatf("CPL_POP of a full queue answered %0d", resp));
        settled(held[0]);
        check_entry(held[0]);
        repeat (60) @(posedge tb.clk);
        reg_read(frs_ks_r_status(), status);
        tb_check(frs_ks_f_status_cpls(status) == 8 && frs_ks_f_status_jobs(status) == 0 &&
                 frs_ks_f_status_running(status) == 0,
                 $sformatf("STATUS %h after one pop of a full queue", status));
        for (int i = 1; i < 8; i++)
          finish(held[i]);
        finish(last);
        $display("%0d: CPL_POP taken in cycle %0d, job ended in %0d, its entry after %0d cycles (%0d alone)",
                 tb.cycle, taken, ended, last.cpl_cycles, lone_cycles);
        if (taken < ended)
          tb_check(last.cpl_cycles == lone_cycles,
                   $sformatf("entry after %0d cycles with a slot freed %0d cycles before the end, %0d alone",
                             last.cpl_cycles, ended - taken, lone_cycles));
        else
          tb_check(64'(last.cpl_cycles) >= 64'(lone_cycles) + taken + 1 - ended,
                   $sformatf("entry after %0d cycles with the slot freed %0d cycles after the end, %0d alone",
                             last.cpl_cycles, taken - ended, lone_cycles));
        hit_at += taken == ended;
        hit_before += taken + 1 == ended;
        foreach (held[i])
          free(held[i]);
        free(last);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0 && hit_before > 0,
               $sformatf("CPL_POP taken in the cycle the job ended %0d times and a cycle before %0d times",
                         hit_at, hit_before));
    endtask

    // CPL_POP of the only entry in the cycle the next entry is written: the
    // queue is never empty, so irq stays high
    task test_meet_pop_keeps_irq();
      longint unsigned delta;
      int hit_at = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES; attempt++) begin
        frs_ks_job first = meet_job(0);
        frs_ks_job second;
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned taken;
        longint unsigned ended;
        longint unsigned low_cycle = 0;
        logic [1:0] resp;
        submit(first);
        if (attempt < 0) begin
          wait_entry(mark, written);
          delta = written - first.submit_cycle;
          finish(first);
          free(first);
          continue;
        end
        second = meet_job(0);
        wait_entry(mark, written);
        repeat (4) @(posedge tb.clk);
        reg_read(frs_ks_r_cpl_info(), first.cpl_info);
        reg_read(frs_ks_r_cpl_detail(), first.cpl_detail);
        reg_read(frs_ks_r_cpl_cycles(), first.cpl_cycles);
        first.done_cycle = tb.cycle;
        mark = tb.irq_rise_cycle;
        submit(second);
        ended = second.submit_cycle + delta;
        fork
          write_from(frs_ks_r_cpl_pop(), 0, ended + attempt - 3, resp, taken);
          begin
            while (tb.cycle < ended + 8) begin
              @(posedge tb.clk);
              if (tb.irq !== 1'b1 && low_cycle == 0)
                low_cycle = tb.cycle;
            end
          end
        join
        tb_check(resp === 2'd0, $sformatf("CPL_POP of the only entry answered %0d", resp));
        settled(first);
        check_entry(first);
        $display("%0d: CPL_POP taken in cycle %0d, next entry due in %0d, irq first low in %0d",
                 tb.cycle, taken, ended, low_cycle);
        if (taken >= ended) begin
          tb_check(low_cycle == 0, $sformatf("irq low in cycle %0d with the queue never empty",
                                             low_cycle));
        end else begin
          wait_entry(mark, written);
          tb_check(written == ended, $sformatf("entry in cycle %0d, %0d expected from the first run",
                                               written, ended));
        end
        finish(second);
        reg_expect(frs_ks_r_status(), 0, "STATUS after both entries");
        hit_at += taken == ended;
        free(first);
        free(second);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0, "CPL_POP never taken in the cycle of the next entry");
    endtask

    // ABORT of a queued job around the cycle it leaves the queue: it takes
    // effect from that cycle on
    task test_meet_abort_at_leave();
      longint unsigned delta;
      longint unsigned lag;
      int hit_at = 0;
      int hit_before = 0;
      mem_steady();
      reg_write(frs_ks_r_irq_enable(), 1);
      for (int attempt = -1; attempt < MEET_TRIES - 1; attempt++) begin
        frs_ks_job running = meet_job(1);
        frs_ks_job leaving = meet_job(1);
        longint unsigned mark = tb.irq_rise_cycle;
        longint unsigned written;
        longint unsigned leaving_written;
        longint unsigned leave;
        longint unsigned taken;
        logic [1:0] resp;
        submit(running);
        submit(leaving);
        if (attempt < 0) begin
          wait_entry(mark, written);
          delta = written - running.submit_cycle;
          finish(running);
          mark = tb.irq_rise_cycle;
          wait_entry(mark, leaving_written);
          finish(leaving);
          lag = leaving_written - leaving.cpl_cycles + 1 - written;
          forget(running);
          forget(leaving);
          free(running);
          free(leaving);
          continue;
        end
        write_from(frs_ks_r_abort(), 32'(leaving.tag[15:0]),
                   running.submit_cycle + delta + lag + attempt - 2, resp, taken);
        wait_entry(mark, written);
        leave = written + lag;
        finish(running);

        // An aborted job may write its entry before the first one is popped,
        // so irq tells its entry only when it ran on.
        mark = tb.irq_rise_cycle;
        wait_cpl();
        pop_cpl(leaving);
        settled(leaving);
        mon.retire(leaving.mon);
        if (tb.irq_rise_cycle != mark) begin
          leaving_written = tb.irq_rise_cycle - 2;
          tb_check(leaving_written - leaving.cpl_cycles + 1 == leave,
                   $sformatf("job left the queue in cycle %0d, %0d expected from the first run",
                             leaving_written - leaving.cpl_cycles + 1, leave));
        end
        $display("%0d: ABORT taken in cycle %0d, the job left the queue in %0d", tb.cycle, taken,
                 leave);
        if (taken >= leave)
          leaving.want_status = ST_ABORTED;
        check_entry(leaving);
        check_image(leaving);
        hit_at += taken == leave;
        hit_before += taken + 1 == leave;
        forget(running);
        forget(leaving);
        free(running);
        free(leaving);
      end
      reg_write(frs_ks_r_irq_enable(), 0);
      tb_check(hit_at > 0 && hit_before > 0,
               $sformatf("ABORT taken in the leaving cycle %0d times and a cycle before %0d times",
                         hit_at, hit_before));
    endtask
