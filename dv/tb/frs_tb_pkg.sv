package frs_tb_pkg;

  // reference model
  import "DPI-C" function int frs_m_params_new(input int log_n, input int lvl, input int is_signed,
                                               input int sizes, input int seed);
  import "DPI-C" function int frs_m_params_new_bits(input int log_n, input int lvl,
                                                    input int is_signed, input int total_bits,
                                                    input int seed);
  import "DPI-C" function int frs_m_params_copy(input int params);
  import "DPI-C" function void frs_m_params_free(input int params);
  import "DPI-C" function void frs_m_params_set_cfg(input int params, input int log_n,
                                                    input int lvl, input int is_signed);
  import "DPI-C" function void frs_m_params_set_limb(input int params, input int limb,
                                                     input longint unsigned q,
                                                     input longint unsigned psi);
  import "DPI-C" function int frs_m_params_log_n(input int params);
  import "DPI-C" function int frs_m_params_lvl(input int params);
  import "DPI-C" function int frs_m_params_signed(input int params);
  import "DPI-C" function longint unsigned frs_m_params_q(input int params, input int limb);
  import "DPI-C" function longint unsigned frs_m_params_psi(input int params, input int limb);
  import "DPI-C" function int frs_m_params_set_composite(input int params, input int limb);
  import "DPI-C" function int frs_m_commit_check(input int params, input int log_n_max,
                                                 input int l_max, output int limb);
  import "DPI-C" function int frs_m_job_new(input int params, input int lvl, input int coef,
                                            input int pattern, input int seed);
  import "DPI-C" function void frs_m_job_free(input int job);
  import "DPI-C" function int frs_m_job_words(input int job);
  import "DPI-C" function longint unsigned frs_m_job_in_word(input int job, input int limb,
                                                             input int k);
  import "DPI-C" function longint unsigned frs_m_job_scr_word(input int job, input int limb,
                                                              input int k);
  import "DPI-C" function longint unsigned frs_m_job_out_word(input int job, input int k,
                                                              input int w);
  import "DPI-C" function void frs_m_coef_put(input int w, input longint unsigned value);
  import "DPI-C" function int frs_m_check_coef(input int job, input int k, output int limb);
  import "DPI-C" function longint unsigned frs_m_powmod(input longint unsigned a,
                                                        input longint unsigned e,
                                                        input longint unsigned q);
  import "DPI-C" function int frs_m_is_prime(input longint unsigned n);

  // backing store of the memory model
  import "DPI-C" function void frs_mem_clear();
  import "DPI-C" function longint unsigned frs_mem_rd64(input longint unsigned addr);
  import "DPI-C" function void frs_mem_wr64(input longint unsigned addr,
                                            input longint unsigned value);
  import "DPI-C" function int frs_mem_written(input longint unsigned addr);
  import "DPI-C" function void frs_mem_rd_beat(input longint unsigned addr,
                                               output longint unsigned w0,
                                               output longint unsigned w1,
                                               output longint unsigned w2,
                                               output longint unsigned w3);
  import "DPI-C" function void frs_mem_wr_beat(input longint unsigned addr,
                                               input longint unsigned w0,
                                               input longint unsigned w1,
                                               input longint unsigned w2,
                                               input longint unsigned w3,
                                               input int unsigned strb);
  import "DPI-C" function void frs_mem_fill(input longint unsigned addr,
                                            input longint unsigned words,
                                            input longint unsigned value);
  import "DPI-C" function int frs_mem_load_input(input int job, input longint unsigned addr);

  // register map, from the C register header
  import "DPI-C" pure function int unsigned frs_r_id();
  import "DPI-C" pure function int unsigned frs_r_version();
  import "DPI-C" pure function int unsigned frs_r_build();
  import "DPI-C" pure function int unsigned frs_r_job_cfg();
  import "DPI-C" pure function int unsigned frs_r_job_tag();
  import "DPI-C" pure function int unsigned frs_r_job_in_lo();
  import "DPI-C" pure function int unsigned frs_r_job_in_hi();
  import "DPI-C" pure function int unsigned frs_r_job_scr_lo();
  import "DPI-C" pure function int unsigned frs_r_job_scr_hi();
  import "DPI-C" pure function int unsigned frs_r_job_out_lo();
  import "DPI-C" pure function int unsigned frs_r_job_out_hi();
  import "DPI-C" pure function int unsigned frs_r_submit();
  import "DPI-C" pure function int unsigned frs_r_abort();
  import "DPI-C" pure function int unsigned frs_r_queue_status();
  import "DPI-C" pure function int unsigned frs_r_cpl_info();
  import "DPI-C" pure function int unsigned frs_r_cpl_gen();
  import "DPI-C" pure function int unsigned frs_r_cpl_cycles();
  import "DPI-C" pure function int unsigned frs_r_cpl_pop();
  import "DPI-C" pure function int unsigned frs_r_irq_status();
  import "DPI-C" pure function int unsigned frs_r_irq_enable();
  import "DPI-C" pure function int unsigned frs_r_perf_xform();
  import "DPI-C" pure function int unsigned frs_r_perf_bfly();
  import "DPI-C" pure function int unsigned frs_r_perf_recon();
  import "DPI-C" pure function int unsigned frs_r_slot_status(input int slot);
  import "DPI-C" pure function int unsigned frs_r_slot_fail(input int slot);
  import "DPI-C" pure function int unsigned frs_r_slot_info(input int slot);
  import "DPI-C" pure function int unsigned frs_r_commit();
  import "DPI-C" pure function int unsigned frs_r_shadow_cfg(input int slot);
  import "DPI-C" pure function int unsigned frs_r_shadow_q_lo(input int slot, input int limb);
  import "DPI-C" pure function int unsigned frs_r_shadow_q_hi(input int slot, input int limb);
  import "DPI-C" pure function int unsigned frs_r_shadow_psi_lo(input int slot, input int limb);
  import "DPI-C" pure function int unsigned frs_r_shadow_psi_hi(input int slot, input int limb);
  import "DPI-C" pure function int unsigned frs_v_id();
  import "DPI-C" pure function int unsigned frs_v_version();
  import "DPI-C" pure function int unsigned frs_v_hi_big();
  import "DPI-C" pure function int unsigned frs_v_irq_cpl();
  import "DPI-C" pure function int unsigned frs_v_irq_commit();
  import "DPI-C" pure function int unsigned frs_f_job_cfg(input int slot, input int log_n,
                                                          input int lvl, input int coef);
  import "DPI-C" pure function int unsigned frs_f_shadow_cfg(input int log_n, input int lvl,
                                                             input int is_signed);
  import "DPI-C" pure function int unsigned frs_f_build_log_n_max(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_build_l_max(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_build_num_bf(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_qs_jobs(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_qs_cpl(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_qs_busy(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_tag(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_status(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_chan(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_resp(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_valid(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_gen(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_cpl_slot(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_ss_state(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_ss_lock(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_ss_gen(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_sf_code(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_sf_limb(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_si_log_n(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_si_lvl(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_f_si_signed(input int unsigned v);
  import "DPI-C" pure function int unsigned frs_c_st_ok();
  import "DPI-C" pure function int unsigned frs_c_st_bad_job();
  import "DPI-C" pure function int unsigned frs_c_st_slot_invalid();
  import "DPI-C" pure function int unsigned frs_c_st_input_range();
  import "DPI-C" pure function int unsigned frs_c_st_bus_error();
  import "DPI-C" pure function int unsigned frs_c_st_aborted();
  import "DPI-C" pure function int unsigned frs_c_chan_r();
  import "DPI-C" pure function int unsigned frs_c_chan_b();
  import "DPI-C" pure function int unsigned frs_c_resp_slverr();
  import "DPI-C" pure function int unsigned frs_c_resp_decerr();
  import "DPI-C" pure function int unsigned frs_c_slot_invalid();
  import "DPI-C" pure function int unsigned frs_c_slot_pending();
  import "DPI-C" pure function int unsigned frs_c_slot_deriving();
  import "DPI-C" pure function int unsigned frs_c_slot_valid();

  // model choices, as in the model header
  localparam int SIZES_MIXED = 0;
  localparam int SIZES_LARGE = 1;
  localparam int SIZES_SMALL = 2;
  localparam int PAT_RANDOM = 0;
  localparam int PAT_MINUS_ONE = 1;
  localparam int PAT_EXTREME = 2;
  localparam int PAT_SMALL = 3;
  localparam int PAT_LANES = 4;

  // pass and fail accounting
  int unsigned tb_errors;
  int unsigned tb_checks;
  int unsigned tb_expected_fails;

  // a self-test of a checker sets tb_expected_fails to take that many failures
  function automatic void tb_fail(string msg);
    if (tb_expected_fails > 0) begin
      tb_expected_fails--;
      $display("expected failure: %s", msg);
      return;
    end
    tb_errors++;
    $error("%s", msg);
  endfunction

  function automatic void tb_check(bit ok, string msg);
    tb_checks++;
    if (!ok)
      tb_fail(msg);
  endfunction

  function automatic void tb_finish_report();
    if (tb_errors == 0 && tb_checks > 0) begin
      $display("checks: %0d, errors: 0", tb_checks);
      $display("TEST PASSED");
    end else begin
      $display("checks: %0d, errors: %0d", tb_checks, tb_errors);
      $error("TEST FAILED");
    end
  endfunction

  class frs_job;
    int slot;
    int log_n;
    int lvl;
    int coef;
    int tag;
    int params;
    int model;
    int words;
    longint unsigned in_addr;
    longint unsigned scr_addr;
    longint unsigned out_addr;
    int unsigned admit_gen;
    int unsigned cpl_info;
    int unsigned cpl_gen;
    int unsigned cpl_cycles;
    int unsigned perf_xform;
    int unsigned perf_bfly;
    int unsigned perf_recon;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    function longint unsigned n();
      return 64'd1 << log_n;
    endfunction

    function longint unsigned in_bytes();
      return 8 * n() * longint'(lvl);
    endfunction

    function longint unsigned out_bytes();
      return 8 * n() * longint'(words);
    endfunction

    function string describe();
      string mode;
      if (coef)
        mode = "coefficient-domain";
      else
        mode = "NTT-domain";
      return $sformatf("tag %0d slot %0d logN %0d L %0d %s", tag, slot, log_n, lvl, mode);
    endfunction
  endclass

  class frs_scoreboard;
    int unsigned max_reports = 6;

    // Every output word against the model, and every output X against its
    // residues and the range of its encoding.
    function int unsigned check_output(frs_job job);
      int unsigned bad = 0;
      int unsigned reports = 0;
      longint unsigned n = job.n();
      for (longint unsigned k = 0; k < n; k++) begin
        int limb;
        int code;
        bit word_bad = 0;
        for (int w = 0; w < job.words; w++) begin
          longint unsigned addr = job.out_addr + 8 * (longint'(job.words) * k + longint'(w));
          longint unsigned got = frs_mem_rd64(addr);
          longint unsigned want = frs_m_job_out_word(job.model, int'(k), w);
          frs_m_coef_put(w, got);
          if (got != want) begin
            word_bad = 1;
            if (reports < max_reports) begin
              reports++;
              $display("  output mismatch %s: coefficient %0d word %0d at %h: got %h, expected %h",
                       job.describe(), k, w, addr, got, want);
            end
          end
        end
        code = frs_m_check_coef(job.model, int'(k), limb);
        if (code != 0 && reports < max_reports) begin
          reports++;
          $display("  coefficient %0d of %s: %s", k, job.describe(),
                   code == 1 ? "outside the output range" :
                   $sformatf("residue differs from x mod q_%0d", limb));
        end
        if (word_bad || code != 0)
          bad++;
      end
      tb_check(bad == 0, $sformatf("%s: %0d of %0d coefficients wrong", job.describe(), bad, n));
      return bad;
    endfunction

    // scratch holds a_j of every limb after an NTT-domain job
    function int unsigned check_scratch(frs_job job);
      int unsigned bad = 0;
      int unsigned reports = 0;
      longint unsigned n = job.n();
      for (int i = 0; i < job.lvl; i++)
        for (longint unsigned k = 0; k < n; k++) begin
          longint unsigned addr = job.scr_addr + 8 * (n * longint'(i) + k);
          longint unsigned got = frs_mem_rd64(addr);
          longint unsigned want = frs_m_job_scr_word(job.model, i, int'(k));
          if (got != want) begin
            bad++;
            if (reports < max_reports) begin
              reports++;
              $display("  scratch mismatch %s: limb %0d word %0d at %h: got %h, expected %h",
                       job.describe(), i, k, addr, got, want);
            end
          end
        end
      tb_check(bad == 0, $sformatf("%s: %0d scratch words wrong", job.describe(), bad));
      return bad;
    endfunction
  endclass

endpackage
