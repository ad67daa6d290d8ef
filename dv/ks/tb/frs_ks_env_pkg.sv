package frs_ks_env_pkg;
  import frs_tb_pkg::*;
  import frs_env_pkg::frs_axil_driver;

  // reference model
  import "DPI-C" function longint unsigned frs_ks_m_powmod(input longint unsigned a,
                                                          input longint unsigned e,
                                                          input longint unsigned q);
  import "DPI-C" function int frs_ks_m_is_prime(input longint unsigned n);
  import "DPI-C" function longint unsigned frs_ks_m_prime(input int log_n, input int index);
  import "DPI-C" function longint unsigned frs_ks_m_small_prime(input int log_n, input int index);
  import "DPI-C" function longint unsigned frs_ks_m_find_psi(input longint unsigned q,
                                                             input int log_n,
                                                             input longint unsigned seed);
  import "DPI-C" function longint unsigned frs_ks_m_composite(input int log_n, input int index,
                                                              output longint unsigned psi);
  import "DPI-C" function longint unsigned frs_ks_m_area_bytes(input int log_n, input int l,
                                                               input int kl, input int k,
                                                               input int alpha, input int area);
  import "DPI-C" function int frs_ks_m_scr_limbs(input int l, input int k, input int alpha);
  import "DPI-C" function int frs_ks_m_scr_limb(input int l, input int k, input int alpha,
                                                input int kind, input int part_or_digit,
                                                input int target);
  import "DPI-C" function longint unsigned frs_ks_m_marker(input longint unsigned addr);
  import "DPI-C" function void frs_ks_m_fill_marker(input longint unsigned addr,
                                                    input longint unsigned words);
  import "DPI-C" function void frs_ks_m_write_params(input longint unsigned prm, input int kl,
                                                     input int k, input int log_n, input int kind,
                                                     input int seed);
  import "DPI-C" function void frs_ks_m_fill_input(input longint unsigned in_addr,
                                                   input longint unsigned prm, input int log_n,
                                                   input int l, input int pattern, input int seed);
  import "DPI-C" function void frs_ks_m_fill_key(input longint unsigned key_addr,
                                                 input longint unsigned prm, input int log_n,
                                                 input int l, input int kl, input int k,
                                                 input int alpha, input int pattern,
                                                 input int seed);
  import "DPI-C" function int frs_ks_m_job_new(input int log_n_max, input int l_max,
                                               input int k_max);
  import "DPI-C" function void frs_ks_m_job_free(input int job);
  import "DPI-C" function void frs_ks_m_job_set(input int job, input int log_n, input int l,
                                                input int kl, input int k, input int alpha,
                                                input int tag, input longint unsigned in_addr,
                                                input longint unsigned key_addr,
                                                input longint unsigned prm_addr,
                                                input longint unsigned scr_addr,
                                                input longint unsigned out_addr);
  import "DPI-C" function int frs_ks_m_job_validate(input int job);
  import "DPI-C" function void frs_ks_m_job_corrupt_scratch(input int job, input int limb,
                                                            input int word,
                                                            input longint unsigned value);
  import "DPI-C" function int frs_ks_m_job_run(input int job, input int source_job,
                                               input int source_limb);
  import "DPI-C" function int frs_ks_m_job_status(input int job);
  import "DPI-C" function int frs_ks_m_job_limb(input int job);
  import "DPI-C" function int frs_ks_m_job_step(input int job);
  import "DPI-C" function int frs_ks_m_job_check(input int job);
  import "DPI-C" function int frs_ks_m_job_area(input int job);
  import "DPI-C" function longint unsigned frs_ks_m_job_modulus(input int job, input int limb_id);
  import "DPI-C" function longint unsigned frs_ks_m_job_out_word(input int job, input int limb,
                                                                 input int k);
  import "DPI-C" function int frs_ks_m_job_check_out(input int job, input int partial,
                                                     input int reports);
  import "DPI-C" function int frs_ks_m_job_check_scr(input int job, input int partial,
                                                     input int reports);

  // snapshots of the memory model's backing store
  import "DPI-C" function int frs_mem_snap_take();
  import "DPI-C" function void frs_mem_snap_free(input int handle);
  import "DPI-C" function int frs_mem_snap_exclude(input int handle, input longint unsigned addr,
                                                   input longint unsigned bytes);
  import "DPI-C" function int frs_mem_snap_diff(input int handle, input int reports);
  import "DPI-C" function void frs_mem_forget(input longint unsigned addr,
                                              input longint unsigned bytes);

  // register map, from the C register header
  import "DPI-C" pure function int unsigned frs_ks_r_id();
  import "DPI-C" pure function int unsigned frs_ks_r_version();
  import "DPI-C" pure function int unsigned frs_ks_r_build();
  import "DPI-C" pure function int unsigned frs_ks_r_status();
  import "DPI-C" pure function int unsigned frs_ks_r_job_cfg();
  import "DPI-C" pure function int unsigned frs_ks_r_job_tag();
  import "DPI-C" pure function int unsigned frs_ks_r_job_in_lo();
  import "DPI-C" pure function int unsigned frs_ks_r_job_in_hi();
  import "DPI-C" pure function int unsigned frs_ks_r_job_key_lo();
  import "DPI-C" pure function int unsigned frs_ks_r_job_key_hi();
  import "DPI-C" pure function int unsigned frs_ks_r_job_prm_lo();
  import "DPI-C" pure function int unsigned frs_ks_r_job_prm_hi();
  import "DPI-C" pure function int unsigned frs_ks_r_job_scr_lo();
  import "DPI-C" pure function int unsigned frs_ks_r_job_scr_hi();
  import "DPI-C" pure function int unsigned frs_ks_r_job_out_lo();
  import "DPI-C" pure function int unsigned frs_ks_r_job_out_hi();
  import "DPI-C" pure function int unsigned frs_ks_r_submit();
  import "DPI-C" pure function int unsigned frs_ks_r_abort();
  import "DPI-C" pure function int unsigned frs_ks_r_cpl_info();
  import "DPI-C" pure function int unsigned frs_ks_r_cpl_detail();
  import "DPI-C" pure function int unsigned frs_ks_r_cpl_cycles();
  import "DPI-C" pure function int unsigned frs_ks_r_cpl_pop();
  import "DPI-C" pure function int unsigned frs_ks_r_irq_status();
  import "DPI-C" pure function int unsigned frs_ks_r_irq_enable();
  import "DPI-C" pure function int unsigned frs_ks_r_perf_cycles();
  import "DPI-C" pure function int unsigned frs_ks_r_perf_lane_busy();
  import "DPI-C" pure function int unsigned frs_ks_r_perf_rd_beats();
  import "DPI-C" pure function int unsigned frs_ks_r_perf_wr_beats();
  import "DPI-C" pure function int unsigned frs_ks_r_perf_bconv_busy();
  import "DPI-C" pure function int unsigned frs_ks_v_id();
  import "DPI-C" pure function int unsigned frs_ks_v_version();
  import "DPI-C" pure function int unsigned frs_ks_v_irq_cpl();
  import "DPI-C" pure function int unsigned frs_ks_v_running();
  import "DPI-C" pure function int unsigned frs_ks_v_cpl_valid();
  import "DPI-C" pure function int unsigned frs_ks_f_job_cfg(input int log_n, input int l,
                                                             input int kl, input int k,
                                                             input int alpha);
  import "DPI-C" pure function int unsigned frs_ks_f_build_log_n_max(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_build_l_max(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_build_k_max(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_build_num_bf(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_status_jobs(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_status_cpls(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_status_running(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_tag(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_status(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_valid(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_limb(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_step(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_check(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_area(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_channel(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_cpl_resp(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_ks_f_detail(input int limb, input int step,
                                                            input int check, input int area,
                                                            input int channel, input int resp);
  import "DPI-C" pure function int unsigned frs_ks_c_st_ok();
  import "DPI-C" pure function int unsigned frs_ks_c_st_bad_job();
  import "DPI-C" pure function int unsigned frs_ks_c_st_param();
  import "DPI-C" pure function int unsigned frs_ks_c_st_input_range();
  import "DPI-C" pure function int unsigned frs_ks_c_st_bus_error();
  import "DPI-C" pure function int unsigned frs_ks_c_st_aborted();

  localparam int MON_JOBS = 256;

  localparam int ST_OK = 0;
  localparam int ST_BAD_JOB = 1;
  localparam int ST_PARAM = 2;
  localparam int ST_INPUT_RANGE = 3;
  localparam int ST_BUS_ERROR = 4;
  localparam int ST_ABORTED = 5;

  localparam int AREA_PARAM = 0;
  localparam int AREA_INPUT = 1;
  localparam int AREA_KEY = 2;
  localparam int AREA_SCRATCH = 3;
  localparam int AREA_OUTPUT = 4;

  localparam int SCR_Y = 0;
  localparam int SCR_EP = 1;
  localparam int SCR_EQ = 2;
  localparam int SCR_W = 3;
  localparam int SCR_Z = 4;

  localparam int FILL_RANDOM = 0;
  localparam int FILL_MINUS_ONE = 1;
  localparam int FILL_EDGE = 2;
  localparam int FILL_ZERO = 3;

  localparam int Q_LARGE = 0;
  localparam int Q_SMALL = 1;
  localparam int Q_MIXED = 2;

  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  class frs_ks_job;
    int model = -1;
    int log_n;
    int l;
    int kl;
    int k;
    int alpha;
    int tag;
    longint unsigned in_addr;
    longint unsigned key_addr;
    longint unsigned prm_addr;
    longint unsigned scr_addr;
    longint unsigned out_addr;
    int mon = -1;
    bit traffic_known = 1;
    int snap = -1;
    bit check_scratch = 1;

    // expected entry; a bus error takes its fields from the monitor
    int want_status;
    int want_limb;
    int want_step;
    int want_check;
    int want_area;
    bit want_channel;
    int want_resp;
    bit fields_from_monitor;
    // with a bus error or abort, the step the test meant to hit, or -1
    int aim_step = -1;
    int aim_area = -1;
    bit either_ok;

    int unsigned cpl_info;
    int unsigned cpl_detail;
    int unsigned cpl_cycles;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    function longint unsigned n();
      return 64'd1 << log_n;
    endfunction

    function int dnum();
      return alpha > 0 ? (l + alpha - 1) / alpha : 0;
    endfunction

    function longint unsigned bytes(int area);
      return frs_ks_m_area_bytes(log_n, l, kl, k, alpha, area);
    endfunction

    function longint unsigned limb_addr(int area, int limb);
      longint unsigned b;
      case (area)
        AREA_INPUT: b = in_addr;
        AREA_KEY: b = key_addr;
        AREA_SCRATCH: b = scr_addr;
        AREA_OUTPUT: b = out_addr;
        default: b = prm_addr;
      endcase
      return b + 8 * n() * longint'(limb);
    endfunction

    function int key_limb(int digit, int part, int t);
      return (2 * digit + part) * (kl + k) + (t < l ? t : kl + t - l);
    endfunction

    function string describe();
      return $sformatf("tag %h logN %0d L %0d KL %0d K %0d alpha %0d", tag, log_n, l, kl, k,
                       alpha);
    endfunction
  endclass

  class frs_ks_env;
    virtual frs_tb_if tb;
    virtual frs_axi_mem mem;
    virtual frs_ks_mon mon;
    virtual frs_ks_cover cov;
    frs_axil_driver axil;
    int log_n_max;
    int l_max;
    int k_max;
    int num_bf;
    longint unsigned next_addr = 64'h03_4560_0000;
    int unsigned next_tag = 16'h5a00;
    int unsigned poll_interval = 64;
    int seed_base = 1;
    bit use_snapshots = 1;
    frs_ks_job inflight[$];
    int unsigned max_reports = 6;

    function new(virtual frs_tb_if tb, virtual frs_axil_if axil_bus, virtual frs_axi_mem mem,
                 virtual frs_ks_mon mon, virtual frs_ks_cover cov, int log_n_max, int l_max,
                 int k_max, int num_bf);
      this.tb = tb;
      this.mem = mem;
      this.mon = mon;
      this.cov = cov;
      this.log_n_max = log_n_max;
      this.l_max = l_max;
      this.k_max = k_max;
      this.num_bf = num_bf;
      axil = new(axil_bus);
    endfunction

    function int min_int(int a, int b);
      return a < b ? a : b;
    endfunction

    function int max_int(int a, int b);
      return a > b ? a : b;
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

    function void mem_setup();
      mem.rd_limit = 16;
      mem.wr_limit = 8;
      mem.ready_always = 0;
      mem.windows_on = 0;
    endfunction

    function void mem_fast();
      mem.rd_latency = 20;
      mem.b_latency = 20;
      mon.b_lat_hi = 0;
      mem.set_backpressure(10);
    endfunction

    // the memory of the measured figures
    function void mem_slow();
      mem.rd_latency = 200;
      mem.b_latency = 100;
      mon.b_lat_hi = 0;
      mem.set_backpressure(25);
    endfunction

    // B responses delayed at random over a long range, per burst
    function void mem_long_b(int unsigned lo, int unsigned hi);
      mon.b_lat_lo = lo;
      mon.b_lat_hi = hi;
    endfunction

    function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 4096);
      longint unsigned b = (next_addr + align - 1) / align * align;
      next_addr = ((b + bytes + 64'd4095) & ~64'd4095) + 64'd4096 * $urandom_range(1, 3);
      return b;
    endfunction

    function int new_seed(frs_ks_job job);
      return seed_base * 7919 + job.tag * 31;
    endfunction

    // jobs

    function frs_ks_job new_job(int log_n, int l, int kl, int k, int alpha);
      frs_ks_job job = new();
      job.log_n = log_n;
      job.l = l;
      job.kl = kl;
      job.k = k;
      job.alpha = alpha;
      job.tag = int'(next_tag[15:0]);
      next_tag++;
      job.model = frs_ks_m_job_new(log_n_max, l_max, k_max);
      return job;
    endfunction

    // A parameter array at an offset of 32 bytes inside its page
    function void place_params(frs_ks_job job, int q_kind, int seed);
      job.prm_addr = alloc(16 * longint'(job.kl + job.k) + 512, 4096) +
                     32 * longint'($urandom_range(0, 15));
      frs_ks_m_write_params(job.prm_addr, job.kl, job.k, job.log_n, q_kind, seed);
    endfunction

    function void copy_params(frs_ks_job job, frs_ks_job from);
      job.prm_addr = alloc(16 * longint'(job.kl + job.k) + 512, 4096) +
                     32 * longint'($urandom_range(0, 15));
      for (int e = 0; e < 2 * (job.kl + job.k); e++)
        frs_mem_wr64(job.prm_addr + 8 * e, frs_mem_rd64(from.prm_addr + 8 * e));
    endfunction

    // Areas in memory: parameters, d and the key filled, scratch and output
    // holding markers. A job given in share takes its key and a copy of its
    // parameters.
    function frs_ks_job make_job(int log_n, int l, int kl, int k, int alpha,
                                 int in_pattern = FILL_RANDOM, int key_pattern = FILL_RANDOM,
                                 int q_kind = Q_MIXED, frs_ks_job share = null);
      frs_ks_job job = new_job(log_n, l, kl, k, alpha);
      int seed = new_seed(job);
      if (share != null) begin
        copy_params(job, share);
        job.key_addr = share.key_addr;
      end else begin
        place_params(job, q_kind, seed);
        job.key_addr = alloc(job.bytes(AREA_KEY));
        frs_ks_m_fill_key(job.key_addr, job.prm_addr, log_n, l, kl, k, alpha, key_pattern,
                          seed + 1);
      end
      job.in_addr = alloc(job.bytes(AREA_INPUT));
      frs_ks_m_fill_input(job.in_addr, job.prm_addr, log_n, l, in_pattern, seed + 2);
      job.scr_addr = alloc(job.bytes(AREA_SCRATCH));
      job.out_addr = alloc(job.bytes(AREA_OUTPUT));
      frs_ks_m_fill_marker(job.scr_addr, job.bytes(AREA_SCRATCH) / 8);
      frs_ks_m_fill_marker(job.out_addr, job.bytes(AREA_OUTPUT) / 8);
      test_wrote(job.prm_addr, job.bytes(AREA_PARAM));
      test_wrote(job.in_addr, job.bytes(AREA_INPUT));
      test_wrote(job.scr_addr, job.bytes(AREA_SCRATCH));
      test_wrote(job.out_addr, job.bytes(AREA_OUTPUT));
      if (share == null)
        test_wrote(job.key_addr, job.bytes(AREA_KEY));
      return job;
    endfunction

    // memory that the test writes while jobs run is left out of their snapshots
    function void test_wrote(longint unsigned addr, longint unsigned bytes);
      foreach (inflight[i])
        if (inflight[i].snap >= 0 && frs_mem_snap_exclude(inflight[i].snap, addr, bytes) < 0)
          tb_fail("too many ranges left out of a memory snapshot");
    endfunction

    function void predict(frs_ks_job job, int source_job = -1, int source_limb = 0);
      frs_ks_m_job_set(job.model, job.log_n, job.l, job.kl, job.k, job.alpha, job.tag,
                       job.in_addr, job.key_addr, job.prm_addr, job.scr_addr, job.out_addr);
      run_model(job, source_job, source_limb);
    endfunction

    function void run_model(frs_ks_job job, int source_job = -1, int source_limb = 0);
      void'(frs_ks_m_job_run(job.model, source_job, source_limb));
      job.want_status = frs_ks_m_job_status(job.model);
      job.want_limb = frs_ks_m_job_limb(job.model);
      job.want_step = frs_ks_m_job_step(job.model);
      job.want_check = frs_ks_m_job_check(job.model);
      job.want_area = frs_ks_m_job_area(job.model);
      job.want_channel = 0;
      job.want_resp = 0;
      job.fields_from_monitor = 0;
      job.traffic_known = job.want_status == ST_OK;
    endfunction

    // the job fails with the bus error that the monitor sees
    function void expect_bus_error(frs_ks_job job, bit channel, logic [1:0] resp, int step,
                                   int area);
      job.traffic_known = 0;
      job.fields_from_monitor = 1;
      job.want_status = ST_BUS_ERROR;
      job.want_channel = channel;
      job.want_resp = int'(resp);
      job.aim_step = step;
      job.aim_area = area;
    endfunction

    function void expect_abort(frs_ks_job job);
      job.traffic_known = 0;
      job.want_status = ST_ABORTED;
    endfunction

    task stage(frs_ks_job job);
      reg_write(frs_ks_r_job_cfg(), frs_ks_f_job_cfg(job.log_n, job.l, job.kl, job.k,
                                                     job.alpha));
      reg_write(frs_ks_r_job_tag(), 32'(job.tag[15:0]));
      reg_write(frs_ks_r_job_in_lo(), job.in_addr[31:0]);
      reg_write(frs_ks_r_job_in_hi(), 32'(job.in_addr[39:32]));
      reg_write(frs_ks_r_job_key_lo(), job.key_addr[31:0]);
      reg_write(frs_ks_r_job_key_hi(), 32'(job.key_addr[39:32]));
      reg_write(frs_ks_r_job_prm_lo(), job.prm_addr[31:0]);
      reg_write(frs_ks_r_job_prm_hi(), 32'(job.prm_addr[39:32]));
      reg_write(frs_ks_r_job_scr_lo(), job.scr_addr[31:0]);
      reg_write(frs_ks_r_job_scr_hi(), 32'(job.scr_addr[39:32]));
      reg_write(frs_ks_r_job_out_lo(), job.out_addr[31:0]);
      reg_write(frs_ks_r_job_out_hi(), 32'(job.out_addr[39:32]));
    endtask

    function int mon_push(frs_ks_job job);
      int handle = mon.push_job(job.log_n, job.l, job.kl, job.k, job.alpha, job.in_addr,
                                job.key_addr, job.prm_addr, job.scr_addr, job.out_addr,
                                job.traffic_known);
      for (int i = 0; i < job.l; i++)
        mon.set_modulus(handle, i, frs_mem_rd64(job.prm_addr + 16 * longint'(i)));
      for (int kk = 0; kk < job.k; kk++)
        mon.set_modulus(handle, 24 + kk, frs_mem_rd64(job.prm_addr + 16 * longint'(job.kl + kk)));
      return handle;
    endfunction

    function void exclude_areas(int snap, frs_ks_job job);
      if (snap < 0 || job.want_status == ST_BAD_JOB || job.want_status == ST_PARAM)
        return;
      if (frs_mem_snap_exclude(snap, job.scr_addr, job.bytes(AREA_SCRATCH)) < 0 ||
          frs_mem_snap_exclude(snap, job.out_addr, job.bytes(AREA_OUTPUT)) < 0)
        tb_fail("too many ranges left out of a memory snapshot");
    endfunction

    // Memory outside the output and scratch areas must not change. The areas
    // of the jobs queued with it are left out as well.
    function void snapshot(frs_ks_job job);
      foreach (inflight[i])
        exclude_areas(inflight[i].snap, job);
      inflight.push_back(job);
      if (!use_snapshots)
        return;
      job.snap = frs_mem_snap_take();
      if (job.snap < 0) begin
        tb_fail("out of memory snapshots");
        return;
      end
      foreach (inflight[i])
        exclude_areas(job.snap, inflight[i]);
    endfunction

    function void settled(frs_ks_job job);
      foreach (inflight[i])
        if (inflight[i] == job) begin
          inflight.delete(i);
          break;
        end
    endfunction

    // The monitor learns of the job before the SUBMIT write, because a job
    // that finds the block idle may start in the cycle after.
    task submit(frs_ks_job job, bit refused = 0);
      stage(job);
      if (!refused && job.want_status != ST_BAD_JOB)
        job.mon = mon_push(job);
      snapshot(job);
      reg_write(frs_ks_r_submit(), 1, refused ? 2'd2 : 2'd0);
      job.submit_cycle = axil.write_cycle;
      if (refused)
        settled(job);
    endtask

    task wait_cpl(longint unsigned limit = 0);
      int unsigned status;
      longint unsigned start = tb.cycle;
      if (limit == 0)
        limit = tb.max_cycles;
      do begin
        reg_read(frs_ks_r_status(), status);
        if (frs_ks_f_status_cpls(status) == 0)
          repeat (poll_interval) @(posedge tb.clk);
      end while (frs_ks_f_status_cpls(status) == 0 && tb.cycle - start < limit);
      tb_check(frs_ks_f_status_cpls(status) != 0,
               $sformatf("no completion within %0d cycles", limit));
    endtask

    task pop_cpl(frs_ks_job job);
      reg_read(frs_ks_r_cpl_info(), job.cpl_info);
      reg_read(frs_ks_r_cpl_detail(), job.cpl_detail);
      reg_read(frs_ks_r_cpl_cycles(), job.cpl_cycles);
      job.done_cycle = tb.cycle;
      reg_write(frs_ks_r_cpl_pop(), 0);
    endtask

    // head completion entry against the job, then the memory image
    task finish(frs_ks_job job, bit check_memory = 1);
      wait_cpl();
      pop_cpl(job);
      settled(job);
      check_entry(job);
      if (job.mon >= 0 && !job.traffic_known)
        mon.retire(job.mon);
      if (check_memory)
        check_image(job);
    endtask

    function void check_entry(frs_ks_job job);
      int unsigned want_info;
      int unsigned want_detail;
      int j = job.mon % MON_JOBS;
      if (job.either_ok && frs_ks_f_cpl_status(job.cpl_info) == ST_OK &&
          job.want_status != ST_OK) begin
        $display("%0d: %s ended OK before its %0d took effect", tb.cycle, job.describe(),
                 job.want_status);
        job.want_status = ST_OK;
      end
      if (job.fields_from_monitor && job.want_status == ST_BUS_ERROR) begin
        tb_check(job.mon >= 0 && mon.err_seen[j],
                 $sformatf("%s: no error response seen on the bus", job.describe()));
        if (job.mon >= 0 && mon.err_seen[j]) begin
          tb_check(mon.err_channel[j] == job.want_channel && int'(mon.err_resp[j]) == job.want_resp &&
                   (job.aim_step < 0 || mon.err_step[j] == job.aim_step) &&
                   (job.aim_area < 0 || mon.err_area[j] == job.aim_area),
                   $sformatf("%s: error seen on %s response %0d area %0d step %0d, injected on %s response %0d area %0d step %0d",
                             job.describe(), mon.err_channel[j] ? "B" : "R", mon.err_resp[j],
                             mon.err_area[j], mon.err_step[j], job.want_channel ? "B" : "R",
                             job.want_resp, job.aim_area, job.aim_step));
          job.want_step = mon.err_step[j];
          job.want_area = mon.err_area[j];
        end
      end
      // A word of d is read in step 1 and again in step 4, and the two reads
      // may overlap, so the step is that of the read that brought it first.
      if (job.want_status == ST_INPUT_RANGE && job.want_area == AREA_INPUT && job.mon >= 0 &&
          mon.range_seen[j] && mon.range_area[j] == AREA_INPUT)
        job.want_step = mon.range_step[j];
      if (job.want_status == ST_INPUT_RANGE && job.mon >= 0)
        tb_check(mon.range_seen[j] && mon.range_area[j] == job.want_area &&
                 mon.range_limb[j] == job.want_limb && mon.range_step[j] == job.want_step,
                 $sformatf("%s: first word out of range seen in area %0d limb %0d step %0d (seen %0d), model area %0d limb %0d step %0d",
                           job.describe(), mon.range_area[j], mon.range_limb[j],
                           mon.range_step[j], mon.range_seen[j], job.want_area, job.want_limb,
                           job.want_step));
      want_info = {1'b1, 7'd0, 8'(job.want_status), job.tag[15:0]};
      case (job.want_status)
        ST_PARAM: want_detail = frs_ks_f_detail(job.want_limb, 0, job.want_check, 0, 0, 0);
        ST_INPUT_RANGE:
          want_detail = frs_ks_f_detail(job.want_limb, job.want_step, 0, job.want_area, 0, 0);
        ST_BUS_ERROR:
          want_detail = frs_ks_f_detail(0, job.want_step, 0, job.want_area, job.want_channel,
                                        job.want_resp);
        default: want_detail = 0;
      endcase
      tb_check(job.cpl_info == want_info && job.cpl_detail == want_detail,
               $sformatf("%s: CPL_INFO %h CPL_DETAIL %h, expected %h %h", job.describe(),
                         job.cpl_info, job.cpl_detail, want_info, want_detail));
      tb_check(job.cpl_cycles > 0 && 64'(job.cpl_cycles) <= job.done_cycle - job.submit_cycle,
               $sformatf("%s: CPL_CYCLES %0d with %0d cycles since SUBMIT", job.describe(),
                         job.cpl_cycles, job.done_cycle - job.submit_cycle));
      if (job.want_status == ST_OK && job.mon >= 0) begin
        tb_check(mon.active > job.mon,
                 $sformatf("%s: %0d data read beats and %0d write beats answered, expected %0d and %0d",
                           job.describe(), mon.rd_beats[j], mon.b_beats[j], mon.want_rd[j],
                           mon.want_wr[j]));
        tb_check(64'(job.cpl_cycles) > mon.last_cycle[j] - mon.first_cycle[j],
                 $sformatf("%s: CPL_CYCLES %0d shorter than its %0d cycles of traffic",
                           job.describe(), job.cpl_cycles,
                           mon.last_cycle[j] - mon.first_cycle[j]));
      end
      if ((job.want_status == ST_PARAM || job.want_status == ST_BAD_JOB) && job.mon >= 0)
        tb_check(mon.aw_bursts[j] == 0,
                 $sformatf("%s: %0d write bursts after a failed check", job.describe(),
                           mon.aw_bursts[j]));
      sample(job);
      $display("%0d: %s done: status %0d detail %h, %0d cycles", tb.cycle, job.describe(),
               frs_ks_f_cpl_status(job.cpl_info), job.cpl_detail, job.cpl_cycles);
    endfunction

    function int size_class(int value, int lowest, int top);
      return value == lowest ? 0 : value == top ? 2 : 1;
    endfunction

    function void sample(frs_ks_job job);
      int unsigned detail = job.cpl_detail;
      cov.sample_job(size_class(job.log_n, 10, log_n_max), size_class(job.l, 1, l_max),
                     size_class(job.k, 1, k_max), job.dnum(), job.alpha, job.kl > job.l,
                     int'(frs_ks_f_cpl_status(job.cpl_info)), int'(frs_ks_f_cpl_step(detail)),
                     int'(frs_ks_f_cpl_area(detail)), int'(frs_ks_f_cpl_check(detail)),
                     int'(frs_ks_f_cpl_channel(detail)), int'(frs_ks_f_cpl_resp(detail)));
    endfunction

    // OK: the whole output and every scratch limb. Stopped jobs: every word
    // written right or still its marker. Every job: memory outside its output
    // and scratch areas unchanged.
    function void check_image(frs_ks_job job);
      int bad;
      int status = int'(frs_ks_f_cpl_status(job.cpl_info));
      if (job.want_status == ST_OK && status == ST_OK) begin
        bad = frs_ks_m_job_check_out(job.model, 0, max_reports);
        tb_check(bad == 0, $sformatf("%s: %0d output words wrong", job.describe(), bad));
        if (job.check_scratch) begin
          bad = frs_ks_m_job_check_scr(job.model, 0, max_reports);
          tb_check(bad == 0, $sformatf("%s: %0d scratch words wrong", job.describe(), bad));
        end
      end else if (job.want_status == status &&
                   (status == ST_BUS_ERROR || status == ST_ABORTED) &&
                   frs_ks_m_job_status(job.model) == ST_OK) begin
        bad = frs_ks_m_job_check_out(job.model, 1, max_reports);
        tb_check(bad == 0, $sformatf("%s: %0d output words neither right nor unwritten",
                                     job.describe(), bad));
        if (job.check_scratch) begin
          bad = frs_ks_m_job_check_scr(job.model, 1, max_reports);
          tb_check(bad == 0, $sformatf("%s: %0d scratch words neither right nor unwritten",
                                       job.describe(), bad));
        end
      end
      check_snapshot(job);
    endfunction

    function void check_snapshot(frs_ks_job job);
      int changed;
      if (job.snap < 0)
        return;
      changed = frs_mem_snap_diff(job.snap, max_reports);
      tb_check(changed == 0, $sformatf("%s: %0d words changed outside its %s", job.describe(),
                                       changed, job.want_status == ST_BAD_JOB ||
                                       job.want_status == ST_PARAM ? "memory" :
                                       "output and scratch areas"));
      frs_mem_snap_free(job.snap);
      job.snap = -1;
    endfunction

    // the areas of a finished job go back to unwritten, to keep long runs small
    function void forget(frs_ks_job job, bit keep_key = 0);
      frs_mem_forget(job.in_addr, job.bytes(AREA_INPUT));
      frs_mem_forget(job.scr_addr, job.bytes(AREA_SCRATCH));
      frs_mem_forget(job.out_addr, job.bytes(AREA_OUTPUT));
      if (!keep_key)
        frs_mem_forget(job.key_addr, job.bytes(AREA_KEY));
    endfunction

    function void free(frs_ks_job job);
      if (job.model >= 0)
        frs_ks_m_job_free(job.model);
      job.model = -1;
      if (job.snap >= 0)
        frs_mem_snap_free(job.snap);
      job.snap = -1;
    endfunction

    task run_job(frs_ks_job job);
      predict(job);
      submit(job);
      finish(job);
    endtask

    // ABORT of a job, with the cycle the register port takes it
    task abort_job(frs_ks_job job, output longint unsigned taken);
      fork
        reg_write(frs_ks_r_abort(), 32'(job.tag[15:0]));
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
  endclass

endpackage
