`include "frs_ntt_defs.vh"

package frs_ntt_env_pkg;
  import frs_tb_pkg::*;
  import frs_env_pkg::frs_axil_driver;

  // reference model
  import "DPI-C" function longint unsigned frs_ntt_m_powmod(input longint unsigned a,
                                                           input longint unsigned e,
                                                           input longint unsigned q);
  import "DPI-C" function longint unsigned frs_ntt_m_prime(input int log_n, input int index);
  import "DPI-C" function longint unsigned frs_ntt_m_small_prime(input int log_n,
                                                                 input int index);
  import "DPI-C" function longint unsigned frs_ntt_m_find_psi(input longint unsigned q,
                                                              input int log_n,
                                                              input longint unsigned seed);
  import "DPI-C" function longint unsigned frs_ntt_m_composite(input int log_n,
                                                               output longint unsigned psi);
  import "DPI-C" function void frs_ntt_m_write_params(input longint unsigned prm, input int l,
                                                      input int log_n, input int size_kind,
                                                      input int seed);
  import "DPI-C" function void frs_ntt_m_fill(input longint unsigned addr,
                                              input longint unsigned prm, input int log_n,
                                              input int l, input int pattern, input int seed);
  import "DPI-C" function void frs_ntt_m_fill_marker(input longint unsigned addr,
                                                     input longint unsigned words);
  import "DPI-C" function int frs_ntt_m_job_new(input int log_n_max);
  import "DPI-C" function void frs_ntt_m_job_free(input int job);
  import "DPI-C" function void frs_ntt_m_job_set(input int job, input int inverse,
                                                 input int log_n, input int l, input int tag,
                                                 input longint unsigned src,
                                                 input longint unsigned dst,
                                                 input longint unsigned scr,
                                                 input longint unsigned prm);
  import "DPI-C" function void frs_ntt_m_job_corrupt_scratch(input int job, input int limb,
                                                             input int word,
                                                             input longint unsigned value);
  import "DPI-C" function int frs_ntt_m_job_run(input int job, input int source_job);
  import "DPI-C" function int frs_ntt_m_job_status(input int job);
  import "DPI-C" function int frs_ntt_m_job_limb(input int job);
  import "DPI-C" function int frs_ntt_m_job_phase(input int job);
  import "DPI-C" function int frs_ntt_m_job_check(input int job);
  import "DPI-C" function longint unsigned frs_ntt_m_job_dst_word(input int job, input int limb,
                                                                  input int k);
  import "DPI-C" function longint unsigned frs_ntt_m_job_scr_word(input int job, input int k);
  import "DPI-C" function int frs_ntt_m_job_check_dst(input int job, input int partial,
                                                      input int limbs, input int reports);
  import "DPI-C" function int frs_ntt_m_job_check_scr(input int job, input int reports);

  // job slots of the monitor
  localparam int MON_JOBS = 256;

  localparam int ST_OK = 0;
  localparam int ST_BAD_JOB = 1;
  localparam int ST_PARAM = 2;
  localparam int ST_INPUT_RANGE = 3;
  localparam int ST_BUS_ERROR = 4;
  localparam int ST_ABORTED = 5;

  localparam int FILL_RANDOM = 0;
  localparam int FILL_EDGE = 1;
  localparam int FILL_ZERO = 2;
  localparam int FILL_MINUS_ONE = 3;
  localparam int FILL_IMPULSE = 4;
  localparam int FILL_INDEX = 5;

  localparam int Q_LARGE = 0;
  localparam int Q_SMALL = 1;
  localparam int Q_MIXED = 2;

  class frs_ntt_job;
    int model = -1;
    bit inverse;
    int log_n;
    int limbs;
    int tag;
    longint unsigned src;
    longint unsigned dst;
    longint unsigned scr;
    longint unsigned prm;
    int mon = -1;
    bit traffic_known = 1;

    // expected entry; a bus error takes its fields from the monitor
    int want_status;
    int want_limb;
    int want_phase;
    int want_check;
    bit want_channel;
    int want_resp;
    bit fields_from_monitor;

    int unsigned cpl_info;
    int unsigned cpl_detail;
    int unsigned cpl_cycles;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    function longint unsigned n();
      return 64'd1 << log_n;
    endfunction

    function longint unsigned data_bytes();
      return 8 * n() * longint'(limbs);
    endfunction

    function string describe();
      return $sformatf("tag %h %s logN %0d L %0d", tag, inverse ? "inverse" : "forward", log_n,
                       limbs);
    endfunction
  endclass

  class frs_ntt_env;
    virtual frs_tb_if tb;
    virtual frs_axi_mem mem;
    virtual frs_ntt_mon mon;
    frs_axil_driver axil;
    int log_n_max;
    int num_lanes;
    longint unsigned next_addr = 64'h12_3450_0000;
    int unsigned next_tag = 16'h4e00;
    int unsigned poll_interval = 64;
    int seed_base = 1;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 virtual frs_ntt_mon mon, int log_n_max, int num_lanes);
      this.tb = tb;
      this.mem = mem;
      this.mon = mon;
      this.log_n_max = log_n_max;
      this.num_lanes = num_lanes;
      axil = new(axil_bus);
    endfunction

    function int mon_push(frs_ntt_job job, bit param_only);
      return mon.push_job(job.inverse, job.log_n, job.limbs, job.src, job.dst, job.scr, job.prm,
                          job.traffic_known, param_only);
    endfunction

    function longint unsigned mon_count(string what, int index);
      int j = index % MON_JOBS;
      case (what)
        "first": return mon.first_cycle[j];
        "last": return mon.last_cycle[j];
        "aw": return mon.aw_bursts[j];
        "ar": return mon.ar_bursts[j];
        "w": return mon.w_beats[j];
        "r": return mon.r_beats[j];
        "b": return mon.b_done[j];
        "prm": return mon.prm_beats[j];
        default: return 0;
      endcase
    endfunction

    // reset and registers

    task reset_dut(int unsigned cycles);
      @(negedge tb.clk);
      tb.rst_n = 1'b0;
      repeat (cycles) @(negedge tb.clk);
      tb.rst_n = 1'b1;
    endtask

    task reg_write(int unsigned offset, int unsigned data, logic [1:0] want = 2'd0);
      logic [1:0] resp;
      axil.write(offset, data, resp);
      tb_check(resp === want, $sformatf("write of %h to %h answered %0d, expected %0d", data,
                                        offset, resp, want));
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

    // memory

    task mem_fast();
      mem.rd_latency = 20;
      mem.b_latency = 20;
      mem.set_backpressure(10);
    endtask

    task mem_slow();
      mem.rd_latency = 200;
      mem.b_latency = 100;
      mem.set_backpressure(25);
    endtask

    function void mem_setup();
      mem.rd_limit = 4096;
      mem.wr_limit = 4096;
      mem.ready_always = 0;
      mem.windows_on = 0;
    endfunction

    function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 4096);
      longint unsigned base = (next_addr + align - 1) / align * align;
      next_addr = ((base + bytes + 64'd4095) & ~64'd4095) + 64'd4096 * $urandom_range(1, 3);
      return base;
    endfunction

    // jobs

    function frs_ntt_job new_job(bit inverse, int log_n, int limbs);
      frs_ntt_job job = new();
      job.inverse = inverse;
      job.log_n = log_n;
      job.limbs = limbs;
      job.tag = int'(next_tag[15:0]);
      next_tag++;
      job.model = frs_ntt_m_job_new(log_n_max);
      return job;
    endfunction

    // areas, parameters and source in memory, markers in the destination
    function frs_ntt_job make_job(bit inverse, int log_n, int limbs, int pattern = FILL_RANDOM,
                                  int size_kind = Q_MIXED, bit in_place = 0);
      frs_ntt_job job = new_job(inverse, log_n, limbs);
      int seed = seed_base * 7919 + job.tag;
      job.src = alloc(job.data_bytes());
      job.dst = in_place ? job.src : alloc(job.data_bytes());
      job.scr = alloc(8 * job.n());
      job.prm = alloc(16 * longint'(limbs), 32) + 32 * longint'($urandom_range(0, 15));
      frs_ntt_m_write_params(job.prm, limbs, log_n, size_kind, seed);
      frs_ntt_m_fill(job.src, job.prm, log_n, limbs, pattern, seed);
      if (!in_place)
        frs_ntt_m_fill_marker(job.dst, job.n() * longint'(limbs));
      return job;
    endfunction

    function void predict(frs_ntt_job job, int source_job = -1);
      frs_ntt_m_job_set(job.model, int'(job.inverse), job.log_n, job.limbs, job.tag, job.src,
                        job.dst, job.scr, job.prm);
      void'(frs_ntt_m_job_run(job.model, source_job));
      job.want_status = frs_ntt_m_job_status(job.model);
      job.want_limb = frs_ntt_m_job_limb(job.model);
      job.want_phase = frs_ntt_m_job_phase(job.model);
      job.want_check = frs_ntt_m_job_check(job.model);
      job.want_channel = 0;
      job.want_resp = 0;
      job.fields_from_monitor = 0;
      job.traffic_known = job.want_status == ST_OK || job.want_status == ST_PARAM;
    endfunction

    task stage(frs_ntt_job job);
      reg_write(`FRS_NTT_R_JOB_CFG, {9'd0, 7'(job.limbs), 7'd0, 5'(job.log_n), 3'd0,
                                     job.inverse});
      reg_write(`FRS_NTT_R_JOB_TAG, 32'(job.tag[15:0]));
      reg_write(`FRS_NTT_R_JOB_SRC_LO, job.src[31:0]);
      reg_write(`FRS_NTT_R_JOB_SRC_HI, 32'(job.src[39:32]));
      reg_write(`FRS_NTT_R_JOB_DST_LO, job.dst[31:0]);
      reg_write(`FRS_NTT_R_JOB_DST_HI, 32'(job.dst[39:32]));
      reg_write(`FRS_NTT_R_JOB_SCR_LO, job.scr[31:0]);
      reg_write(`FRS_NTT_R_JOB_SCR_HI, 32'(job.scr[39:32]));
      reg_write(`FRS_NTT_R_JOB_PRM_LO, job.prm[31:0]);
      reg_write(`FRS_NTT_R_JOB_PRM_HI, 32'(job.prm[39:32]));
    endtask

    // The monitor learns of the job before the SUBMIT write, because a job
    // that finds the block idle may start in the cycle after.
    task submit(frs_ntt_job job, bit refused = 0);
      stage(job);
      if (!refused && job.want_status != ST_BAD_JOB)
        job.mon = mon_push(job, job.want_status == ST_PARAM);
      job.submit_cycle = tb.cycle;
      reg_write(`FRS_NTT_R_SUBMIT, 0, refused ? 2'd2 : 2'd0);
    endtask

    task wait_cpl(longint unsigned limit = 0);
      int unsigned status;
      longint unsigned start = tb.cycle;
      if (limit == 0)
        limit = tb.max_cycles;
      do begin
        reg_read(`FRS_NTT_R_STATUS, status);
        if (status[11:8] == 0)
          repeat (poll_interval) @(posedge tb.clk);
      end while (status[11:8] == 0 && tb.cycle - start < limit);
      tb_check(status[11:8] != 0, $sformatf("no completion within %0d cycles", limit));
    endtask

    task pop_cpl(frs_ntt_job job);
      reg_read(`FRS_NTT_R_CPL_INFO, job.cpl_info);
      reg_read(`FRS_NTT_R_CPL_DETAIL, job.cpl_detail);
      reg_read(`FRS_NTT_R_CPL_CYCLES, job.cpl_cycles);
      job.done_cycle = tb.cycle;
      reg_write(`FRS_NTT_R_CPL_POP, 0);
    endtask

    // Head completion entry against the job, then the memory image
    task finish(frs_ntt_job job, bit check_memory = 1);
      wait_cpl();
      pop_cpl(job);
      check_entry(job);
      if (job.mon >= 0 && !job.traffic_known)
        mon.retire(job.mon);
      if (check_memory)
        check_image(job);
    endtask

    function void check_entry(frs_ntt_job job);
      int unsigned want_info;
      int unsigned want_detail;
      if (job.fields_from_monitor) begin
        int resp;
        int limb;
        int phase;
        bit channel;
        int j = job.mon % MON_JOBS;
        tb_check(job.mon >= 0 && mon.err_seen[j],
                 $sformatf("%s: no error response seen on the bus", job.describe()));
        if (job.mon >= 0 && mon.err_seen[j]) begin
          channel = mon.err_channel[j];
          resp = int'(mon.err_resp[j]);
          limb = mon.err_limb[j];
          phase = mon.err_phase[j];
          tb_check(channel == job.want_channel && resp == job.want_resp &&
                   (job.want_limb < 0 || limb == job.want_limb) &&
                   (job.want_phase < 0 || phase == job.want_phase),
                   $sformatf("%s: error seen on %s response %0d limb %0d phase %0d, injected on %s response %0d limb %0d phase %0d",
                             job.describe(), channel ? "B" : "R", resp, limb, phase,
                             job.want_channel ? "B" : "R", job.want_resp, job.want_limb,
                             job.want_phase));
          job.want_limb = limb;
          job.want_phase = phase;
        end
      end
      want_info = {1'b1, 7'd0, 8'(job.want_status), job.tag[15:0]};
      want_detail = 0;
      if (job.want_status == ST_PARAM || job.want_status == ST_INPUT_RANGE ||
          job.want_status == ST_BUS_ERROR)
        want_detail[5:0] = 6'(job.want_limb);
      if (job.want_status == ST_INPUT_RANGE || job.want_status == ST_BUS_ERROR)
        want_detail[9:8] = 2'(job.want_phase);
      if (job.want_status == ST_PARAM)
        want_detail[14:12] = 3'(job.want_check);
      if (job.want_status == ST_BUS_ERROR) begin
        want_detail[16] = job.want_channel;
        want_detail[19:18] = 2'(job.want_resp);
      end
      tb_check(job.cpl_info == want_info && job.cpl_detail == want_detail,
               $sformatf("%s: CPL_INFO %h CPL_DETAIL %h, expected %h %h", job.describe(),
                         job.cpl_info, job.cpl_detail, want_info, want_detail));
      tb_check(job.cpl_cycles > 0 && 64'(job.cpl_cycles) <= job.done_cycle - job.submit_cycle,
               $sformatf("%s: CPL_CYCLES %0d with %0d cycles since SUBMIT", job.describe(),
                         job.cpl_cycles, job.done_cycle - job.submit_cycle));
      if (job.want_status == ST_OK && job.mon >= 0)
        tb_check(mon.active > job.mon,
                 $sformatf("%s: %0d R beats and %0d B responses seen, expected %0d and %0d",
                           job.describe(), mon_count("r", job.mon), mon_count("b", job.mon),
                           mon.want_r[job.mon % MON_JOBS], mon.want_b[job.mon % MON_JOBS]));
      if (job.want_status == ST_OK && job.mon >= 0)
        tb_check(64'(job.cpl_cycles) > mon_count("last", job.mon) - mon_count("first", job.mon),
                 $sformatf("%s: CPL_CYCLES %0d shorter than its %0d cycles of traffic",
                           job.describe(), job.cpl_cycles,
                           mon_count("last", job.mon) - mon_count("first", job.mon)));
      if (job.want_status == ST_BAD_JOB && job.mon < 0)
        $display("%0d: %s BAD_JOB", tb.cycle, job.describe());
      if (job.want_status == ST_PARAM || job.want_status == ST_BAD_JOB)
        if (job.mon >= 0)
          tb_check(mon_count("aw", job.mon) == 0 && mon_count("w", job.mon) == 0,
                   $sformatf("%s: %0d write bursts after a failed check", job.describe(),
                             mon_count("aw", job.mon)));
      $display("%0d: %s done: status %0d detail %h, %0d cycles", tb.cycle, job.describe(),
               job.cpl_info[23:16], job.cpl_detail, job.cpl_cycles);
    endfunction

    // OK: every destination word and the scratch image. Failed with traffic:
    // written words right, unwritten ones untouched. BAD_JOB is left to the
    // monitor, which fails any access made with no job running.
    function void check_image(frs_ntt_job job);
      int bad;
      if (job.want_status == ST_OK && job.cpl_info[23:16] == ST_OK) begin
        bad = frs_ntt_m_job_check_dst(job.model, 0, job.limbs, 6);
        tb_check(bad == 0, $sformatf("%s: %0d destination words wrong", job.describe(), bad));
        bad = frs_ntt_m_job_check_scr(job.model, 6);
        tb_check(bad == 0, $sformatf("%s: %0d scratch words wrong", job.describe(), bad));
      end else if (job.src != job.dst && job.want_status != ST_BAD_JOB) begin
        int limbs = job.limbs;
        if (job.want_status == ST_PARAM || job.want_status == ST_BAD_JOB)
          limbs = 0;
        else if (job.want_status == ST_INPUT_RANGE)
          limbs = job.want_limb + 1;
        else if (job.want_status == ST_BUS_ERROR)
          // a write of the next limb may go out before a late B error of this one
          limbs = job.want_phase == 0 ? 0 : job.want_limb + 2;
        bad = frs_ntt_m_job_check_dst(job.model, 1, limbs, 6);
        tb_check(bad == 0, $sformatf("%s: %0d destination words wrong or written out of turn",
                                     job.describe(), bad));
      end
    endfunction

    function void free(frs_ntt_job job);
      if (job.model >= 0)
        frs_ntt_m_job_free(job.model);
      job.model = -1;
    endfunction

    task run_job(frs_ntt_job job);
      predict(job);
      submit(job);
      finish(job);
    endtask
  endclass

endpackage
