`include "frs_ks_defs.vh"

module tb_ks_setup;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;
  parameter K_MAX = 8;

  localparam int RW = 36;
  localparam int LID_P = 24;
  localparam int LO_SIZE = 512;
  localparam int SETUP_LIMIT = 50000;
  localparam int STOP_IDLE = 13;
  localparam int TABLE_CYCLES = 887;

  // hang bounds, each twice the figure it is derived from
  localparam int RESULT_BOUND = 2 * SETUP_LIMIT;
  localparam int STOP_BOUND = 2 * STOP_IDLE;

  // about four times the longest passing run
  localparam int WATCHDOG = 2000000;

  // faults of the reference model
  localparam int F_Q_BIG = 1;
  localparam int F_Q_LOW = 2;
  localparam int F_Q_TOP = 3;
  localparam int F_Q_EVEN = 4;
  localparam int F_Q_MOD = 5;
  localparam int F_Q_HALF_MOD = 6;
  localparam int F_PSI_EQ_Q = 7;
  localparam int F_PSI_ONE = 8;
  localparam int F_PSI_ZERO = 9;
  localparam int F_PSI_BIG = 10;
  localparam int F_PSI_SQUARE = 11;
  localparam int F_PSI_MINUS_ONE = 12;
  localparam int F_COMPOSITE = 13;

  // record fields of the reference model
  localparam int R_Q = 0;
  localparam int R_QINV = 1;
  localparam int R_QINV40 = 2;
  localparam int R_SCALE = 3;
  localparam int R_C1 = 4;
  localparam int R_C2 = 5;

  import "DPI-C" function int sref_job(
    input int seed,
    input int logn,
    input int l,
    input int kl,
    input int k,
    input int alpha,
    input int junk
  );
  import "DPI-C" function int sref_fault(
    input int fault,
    input int entry
  );
  import "DPI-C" function int sref_copy(
    input int dst,
    input int src
  );
  import "DPI-C" function longint unsigned sref_word(input int w);
  import "DPI-C" function int sref_entries();
  import "DPI-C" function int sref_expect(
    output int entry,
    output int check
  );
  import "DPI-C" function longint unsigned sref_record(
    input int lid,
    input int field
  );
  import "DPI-C" function int sref_mat_size();
  import "DPI-C" function longint unsigned sref_mat(input int addr);
  import "DPI-C" function longint unsigned sref_table(
    input int lid,
    input int hi,
    input int idx
  );
  import "DPI-C" function int sref_hi_size(input int logn);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                        job_start = 1'b0;
  logic                        stop = 1'b0;
  logic [  `FRS_KS_LOGN_W-1:0] job_log_n = 5'd10;
  logic [  `FRS_KS_LCNT_W-1:0] job_l = 5'd1;
  logic [  `FRS_KS_LCNT_W-1:0] job_kl = 5'd1;
  logic [  `FRS_KS_KCNT_W-1:0] job_k = 4'd1;
  logic [  `FRS_KS_KCNT_W-1:0] job_alpha = 4'd1;
  logic [  `FRS_KS_LCNT_W-1:0] job_dnum = 5'd1;
  logic [  `FRS_KS_AXI_AW-1:0] job_prm_addr = '0;
  logic                        setup_done;
  logic                        setup_fail;
  logic [  `FRS_KS_LIMB_W-1:0] setup_fail_limb;
  logic [ `FRS_KS_CHECK_W-1:0] setup_fail_check;
  logic                        prm_rd_valid;
  logic                        prm_rd_ready = 1'b0;
  logic [    `FRS_KS_RC_W-1:0] prm_rd_cmd;
  logic                        prm_rdata_valid = 1'b0;
  logic                        prm_rdata_ready;
  logic [  `FRS_KS_AXI_DW-1:0] prm_rdata = '0;
  logic [   `FRS_KS_LID_W-1:0] lt_lid_x = '0;
  logic [    `FRS_KS_LR_W-1:0] lt_rec_x;
  logic [   `FRS_KS_LID_W-1:0] lt_lid_m = '0;
  logic [    `FRS_KS_LR_W-1:0] lt_rec_m;
  logic [   `FRS_KS_LID_W-1:0] lt_lid_s = '0;
  logic [    `FRS_KS_LR_W-1:0] lt_rec_s;
  logic [   `FRS_KS_LID_W-1:0] lt_lid_t = '0;
  logic [    `FRS_KS_LR_W-1:0] lt_rec_t;
  logic                        mat_rd_en = 1'b0;
  logic [   `FRS_KS_MAT_W-1:0] mat_rd_addr = '0;
  logic [   `FRS_KS_RES_W-1:0] mat_rd_data;
  logic                        tb_valid = 1'b0;
  logic                        tb_ready;
  logic [   `FRS_KS_LID_W-1:0] tb_lid = '0;
  logic                        tw_wr_en;
  logic                        tw_wr_buf;
  logic                        tw_wr_hi;
  logic [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx;
  logic [   `FRS_KS_RES_W-1:0] tw_wr_data;
  logic                        tw_built;
  logic                        tw_freed = 1'b0;
  logic                        setup_idle;

  frs_ks_setup #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .stop            (stop),
      .job_log_n       (job_log_n),
      .job_l           (job_l),
      .job_kl          (job_kl),
      .job_k           (job_k),
      .job_alpha       (job_alpha),
      .job_dnum        (job_dnum),
      .job_prm_addr    (job_prm_addr),
      .setup_done      (setup_done),
      .setup_fail      (setup_fail),
      .setup_fail_limb (setup_fail_limb),
      .setup_fail_check(setup_fail_check),
      .prm_rd_valid    (prm_rd_valid),
      .prm_rd_ready    (prm_rd_ready),
      .prm_rd_cmd      (prm_rd_cmd),
      .prm_rdata_valid (prm_rdata_valid),
      .prm_rdata_ready (prm_rdata_ready),
      .prm_rdata       (prm_rdata),
      .lt_lid_x        (lt_lid_x),
      .lt_rec_x        (lt_rec_x),
      .lt_lid_m        (lt_lid_m),
      .lt_rec_m        (lt_rec_m),
      .lt_lid_s        (lt_lid_s),
      .lt_rec_s        (lt_rec_s),
      .lt_lid_t        (lt_lid_t),
      .lt_rec_t        (lt_rec_t),
      .mat_rd_en       (mat_rd_en),
      .mat_rd_addr     (mat_rd_addr),
      .mat_rd_data     (mat_rd_data),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_lid          (tb_lid),
      .tw_wr_en        (tw_wr_en),
      .tw_wr_buf       (tw_wr_buf),
      .tw_wr_hi        (tw_wr_hi),
      .tw_wr_idx       (tw_wr_idx),
      .tw_wr_data      (tw_wr_data),
      .tw_built        (tw_built),
      .tw_freed        (tw_freed),
      .setup_idle      (setup_idle)
  );

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail_msg(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 30) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // a wait past its bound ends the run, because every later job would wait out the same bound
  function automatic bit overdue(input longint since, input int bound, input string what);
    if (cycle - since <= bound) return 1'b0;
    fail_msg($sformatf("%s after %0d cycles", what, bound));
    $display("TEST FAILED: %0d errors", errors);
    $finish;
    return 1'b1;
  endfunction

  // job as the bench sees it
  int j_logn = 10;
  int j_l = 1;
  int j_kl = 1;
  int j_k = 1;
  int j_alpha = 1;
  longint unsigned j_prm = 0;
  int seed_base = 1;
  int latency = 200;
  int gap_pct = 25;
  int hold_min = 0;
  int hold_max = 100;
  int stream_max = 0;

  // stop as the sequencer drives it, and the cycles of it in which nothing may move
  bit stop_quiet = 1'b0;

  always @(posedge clk) begin
    stop_quiet <= stop;
  end

  // parameter reads: commands wait their latency, then return their beats in order
  typedef struct {
    longint ready_at;
    longint unsigned addr;
  } beat_t;

  beat_t beat_queue[$];
  int cmd_count = 0;
  int beats_asked = 0;
  int beats_taken = 0;
  bit beat_read[int];

  function automatic logic [`FRS_KS_AXI_DW-1:0] make_beat(input longint unsigned addr);
    logic [`FRS_KS_AXI_DW-1:0] data;
    int word = int'((addr - j_prm) / 8);
    for (int m = 0; m < 4; m++) begin
      data[64*m+:64] = sref_word(word + m);
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      prm_rd_ready    <= 1'b0;
      prm_rdata_valid <= 1'b0;
      beat_queue.delete();
    end else begin
      prm_rd_ready <= ($urandom_range(0, 99) >= gap_pct);
      if (prm_rd_valid && prm_rd_ready) begin
        longint unsigned addr;
        int beats;
        addr  = 64'(prm_rd_cmd[`FRS_KS_RC_ADDR]);
        beats = int'(prm_rd_cmd[`FRS_KS_RC_BEATS]);
        cmd_count++;
        beats_asked += beats;
        if ((prm_rd_cmd[`FRS_KS_RC_Q] != '0) || (prm_rd_cmd[`FRS_KS_RC_AREA] != `FRS_KS_AREA_PARAM)
            || (prm_rd_cmd[`FRS_KS_RC_STEP] != `FRS_KS_STEP_SETUP) || prm_rd_cmd[`FRS_KS_RC_WM_EN]
            || (addr[4:0] != 5'd0) || (beats == 0) || (addr < j_prm)) begin
          fail_msg($sformatf("parameter command %h", prm_rd_cmd));
        end
        for (int b = 0; b < beats; b++) begin
          beat_t beat;
          beat.ready_at = cycle + latency;
          beat.addr = addr + 32 * b;
          beat_queue.push_back(beat);
          beat_read[int'((beat.addr-j_prm)/32)] = 1'b1;
        end
      end
      if (prm_rdata_valid && prm_rdata_ready) begin
        void'(beat_queue.pop_front());
        beats_taken++;
        prm_rdata_valid <= 1'b0;
      end
      if ((!prm_rdata_valid || prm_rdata_ready) && (beat_queue.size() != 0)
          && (beat_queue[0].ready_at <= cycle) && ($urandom_range(
              0, 99
          ) >= gap_pct)) begin
        prm_rdata_valid <= 1'b1;
        prm_rdata       <= make_beat(beat_queue[0].addr);
      end
    end
  end

  // table stream of the sequencer
  int lids[$];
  int accepted[$];
  int tb_pos = 0;
  bit stream_on = 1'b0;

  always @(posedge clk) begin
    if (tb_valid && tb_ready && !stop) begin
      accepted.push_back(int'(tb_lid));
      tb_pos++;
    end
    if (stream_on && !stop && (tb_pos < lids.size())) begin
      tb_valid <= 1'b1;
      tb_lid   <= lids[tb_pos][`FRS_KS_LID_W-1:0];
    end else begin
      tb_valid <= 1'b0;
    end
  end

  // transform unit: two table buffers, each held for a while after it is built
  logic [RW-1:0] tw_lo[2][LO_SIZE];
  logic [RW-1:0] tw_hi[2][256];
  bit tw_lo_set[2][LO_SIZE];
  bit tw_hi_set[2][256];
  int built_count = 0;
  int freed_count = 0;
  int write_count = 0;
  int rebuilt_count = 0;
  int skipped_count = 0;
  longint release_at[$];
  bit held[2];
  longint first_built_cycle = 0;

  task automatic check_table(input int buffer, input int lid);
    int wrong = 0;
    int hi_size = sref_hi_size(j_logn);
    for (int idx = 0; idx < LO_SIZE + hi_size; idx++) begin
      bit hi = (idx >= LO_SIZE);
      int at = hi ? idx - LO_SIZE : idx;
      longint unsigned expected = sref_table(lid, int'(hi), at);
      logic [RW-1:0] value = hi ? tw_hi[buffer][at] : tw_lo[buffer][at];
      bit set = hi ? tw_hi_set[buffer][at] : tw_lo_set[buffer][at];
      if (!set || (value != expected[RW-1:0])) begin
        if (wrong < 4) begin
          fail_msg($sformatf(
                   "table of limb %0d in buffer %0d: %s[%0d] is %h, expected %h",
                   lid,
                   buffer,
                   hi ? "hi" : "lo",
                   at,
                   value,
                   expected
                   ));
        end
        wrong++;
      end
    end
    if (wrong != 0) begin
      fail_msg($sformatf("limb %0d: %0d wrong table entries", lid, wrong));
    end
  endtask

  always @(posedge clk) begin
    tw_freed <= 1'b0;
    if (job_start || stop) begin
      built_count = 0;
      freed_count = 0;
      write_count = 0;
      release_at.delete();
      held[0] = 1'b0;
      held[1] = 1'b0;
    end else if (rst_n) begin
      if (tw_wr_en) begin
        if (held[tw_wr_buf]) begin
          fail_msg($sformatf("table write into buffer %0d while it is held", tw_wr_buf));
        end
        if (tw_wr_buf != built_count[0]) begin
          fail_msg($sformatf("table %0d written into buffer %0d", built_count, tw_wr_buf));
        end
        if (tw_wr_hi) begin
          tw_hi[tw_wr_buf][tw_wr_idx[7:0]] = tw_wr_data;
          tw_hi_set[tw_wr_buf][tw_wr_idx[7:0]] = 1'b1;
          if (tw_wr_idx >= sref_hi_size(j_logn)) begin
            fail_msg($sformatf("hi table index %0d", tw_wr_idx));
          end
        end else begin
          tw_lo[tw_wr_buf][tw_wr_idx] = tw_wr_data;
          tw_lo_set[tw_wr_buf][tw_wr_idx] = 1'b1;
        end
        write_count++;
      end
      if (tw_built) begin
        int lid;
        bit skip;
        if (built_count >= accepted.size()) begin
          fail_msg("tw_built without a table command");
        end else begin
          lid  = accepted[built_count];
          skip = (built_count >= 2) && (accepted[built_count-2] == lid);
          if (skip && (write_count != 0)) begin
            fail_msg($sformatf(
                     "table %0d of limb %0d written, expected to be skipped", built_count, lid));
          end
          if (!skip && (write_count != LO_SIZE + sref_hi_size(j_logn))) begin
            fail_msg($sformatf("table %0d of limb %0d: %0d writes", built_count, lid, write_count));
          end
          if (skip) skipped_count++;
          else rebuilt_count++;
          check_table(built_count % 2, lid);
        end
        if (held[built_count%2]) begin
          fail_msg("table built into a buffer that is held");
        end
        if (built_count == 0) begin
          first_built_cycle = cycle;
        end
        held[built_count%2] = 1'b1;
        release_at.push_back(cycle + $urandom_range(hold_min, hold_max));
        built_count++;
        write_count = 0;
      end
      if ((release_at.size() != 0) && (release_at[0] <= cycle)) begin
        tw_freed <= 1'b1;
        held[freed_count%2] = 1'b0;
        freed_count++;
        void'(release_at.pop_front());
      end
    end
  end

  // nothing may move while stop is held
  always @(posedge clk) begin
    if (rst_n && stop && stop_quiet) begin
      if (prm_rd_valid || tw_wr_en || tw_built || setup_done || setup_fail) begin
        fail_msg("activity during stop");
      end
    end
    if (rst_n && setup_done && setup_fail) begin
      fail_msg("setup_done and setup_fail together");
    end
  end

  // the transform order of a job's table stream
  function automatic void real_stream(output int list[$]);
    int dnum = (j_l + j_alpha - 1) / j_alpha;
    list.delete();
    for (int i = 0; i < j_l; i++) list.push_back(i);
    list.push_back(LID_P);
    for (int k = 0; k < j_k; k++) begin
      for (int j = 1; j < dnum; j++) list.push_back(LID_P + k);
      if (k < j_k - 1) list.push_back(LID_P + k + 1);
      else if (dnum > 1) list.push_back(0);
      list.push_back(LID_P + k);
      list.push_back(LID_P + k);
    end
    for (int i = 0; i < j_l; i++) begin
      for (int j = 0; j < dnum; j++) begin
        if ((j != i / j_alpha) && !((i == 0) && (j == 1))) list.push_back(i);
      end
      list.push_back(i);
      list.push_back(i);
    end
  endfunction

  function automatic void random_stream(input int count, output int list[$]);
    list.delete();
    list.push_back($urandom_range(0, 1) ? 0 : LID_P);
    for (int n = 1; n < count; n++) begin
      int pick = $urandom_range(0, 5);
      if ((pick < 2) && (n >= 2)) list.push_back(list[n-2]);
      else if (pick == 2) list.push_back(list[n-1]);
      else if (pick == 3) list.push_back(LID_P + $urandom_range(0, j_k - 1));
      else list.push_back($urandom_range(0, j_l - 1));
    end
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // reference job; returns nonzero when the model refused it
  function automatic int prepare(input int logn, input int l, input int kl, input int k,
                                 input int alpha, input int junk);
    j_logn  = logn;
    j_l     = l;
    j_kl    = kl;
    j_k     = k;
    j_alpha = alpha;
    seed_base++;
    return sref_job(seed_base, logn, l, kl, k, alpha, junk);
  endfunction

  // job_start in the current cycle's edge; the stream starts with it
  task automatic launch(input int stream_kind);
    int list[$];
    if (stream_kind == 0) real_stream(list);
    else random_stream(stream_kind, list);
    if ((stream_max != 0) && (list.size() > stream_max)) list = list[0:stream_max-1];
    lids = list;
    accepted.delete();
    tb_pos = 0;
    cmd_count = 0;
    beats_asked = 0;
    beats_taken = 0;
    beat_read.delete();
    rebuilt_count = 0;
    skipped_count = 0;
    j_prm = {$urandom_range(0, 127), $urandom} & 40'hFF_FFFF_FFE0;
    job_log_n    <= j_logn[4:0];
    job_l        <= j_l[4:0];
    job_kl       <= j_kl[4:0];
    job_k        <= j_k[3:0];
    job_alpha    <= j_alpha[3:0];
    job_dnum     <= 5'((j_l + j_alpha - 1) / j_alpha);
    job_prm_addr <= j_prm[39:0];
    job_start    <= 1'b1;
    stream_on = 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // ring products of the power items, read inside the unit because no port shows them
  int psi_products;
  int spow_products;

  always @(posedge clk) begin
    if (job_start) begin
      psi_products  <= 0;
      spow_products <= 0;
    end else if (dut.u_ring.step) begin
      if (dut.u_ring.cur_kind == 3'd0) psi_products <= psi_products + 1;
      if (dut.u_ring.cur_kind == 3'd1) spow_products <= spow_products + 1;
    end
  end

  // every used slot runs 1 + log N products of PSI and max(alpha, K) of SPOW
  task automatic check_products();
    int used = j_l + j_k;
    int spow_each = (j_alpha > j_k) ? j_alpha : j_k;
    if (psi_products != used * (1 + j_logn)) begin
      fail_msg($sformatf("%0d PSI products, expected %0d", psi_products, used * (1 + j_logn)));
    end
    if (spow_products != used * spow_each) begin
      fail_msg($sformatf("%0d SPOW products, expected %0d", spow_products, used * spow_each));
    end
  endtask

  task automatic check_records();
    int used  [$];
    int fields[6] = '{R_Q, R_QINV, R_QINV40, R_SCALE, R_C1, R_C2};
    for (int i = 0; i < j_l; i++) used.push_back(i);
    for (int k = 0; k < j_k; k++) used.push_back(LID_P + k);
    for (int u = 0; u < used.size(); u++) begin
      logic [`FRS_KS_LR_W-1:0] rec[4];
      int lid = used[u];
      lt_lid_x <= lid[4:0];
      lt_lid_m <= used[(u+1)%used.size()][4:0];
      lt_lid_s <= used[(u+2)%used.size()][4:0];
      lt_lid_t <= used[(u+3)%used.size()][4:0];
      @(negedge clk);
      rec[0] = lt_rec_x;
      rec[1] = lt_rec_m;
      rec[2] = lt_rec_s;
      rec[3] = lt_rec_t;
      for (int port = 0; port < 4; port++) begin
        int plid = used[(u+port)%used.size()];
        longint unsigned got;
        longint unsigned expected;
        for (int f = 0; f < 6; f++) begin
          if ((fields[f] >= R_C1) && (plid >= LID_P)) continue;
          case (fields[f])
            R_Q: got = rec[port][`FRS_KS_LR_Q];
            R_QINV: got = rec[port][`FRS_KS_LR_QINV];
            R_QINV40: got = rec[port][`FRS_KS_LR_QINV40];
            R_SCALE: got = rec[port][`FRS_KS_LR_SCALE];
            R_C1: got = rec[port][`FRS_KS_LR_C1];
            default: got = rec[port][`FRS_KS_LR_C2];
          endcase
          expected = sref_record(plid, fields[f]);
          if (got != expected) begin
            fail_msg($sformatf(
                     "limb %0d field %0d on port %0d is %h, expected %h",
                     plid,
                     fields[f],
                     port,
                     got,
                     expected
                     ));
          end
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic check_matrix();
    int size = sref_mat_size();
    int wrong = 0;
    for (int addr = 0; addr < size; addr++) begin
      longint unsigned expected = sref_mat(addr);
      mat_rd_en   <= 1'b1;
      mat_rd_addr <= addr[`FRS_KS_MAT_W-1:0];
      @(posedge clk);
      mat_rd_en <= 1'b0;
      @(negedge clk);
      if (mat_rd_data != expected[RW-1:0]) begin
        if (wrong < 5) begin
          fail_msg($sformatf("matrix entry %0d is %h, expected %h", addr, mat_rd_data, expected));
        end
        wrong++;
      end
    end
    if (wrong != 0) fail_msg($sformatf("%0d of %0d matrix entries wrong", wrong, size));
  endtask

  // waits for the job's setup result and checks it; returns 1 when the job passed
  task automatic finish_job(input longint start_cycle, input bit measure, output bit passed);
    int expect_fail;
    int expect_entry;
    int expect_check;
    longint waited = cycle;
    passed = 1'b0;
    expect_fail = sref_expect(expect_entry, expect_check);
    while (!setup_done && !setup_fail) begin
      @(posedge clk);
      if (overdue(waited, RESULT_BOUND, "no setup result")) return;
    end
    $display("setup result after %0d cycles: %s (logN %0d L %0d KL %0d K %0d alpha %0d)",
             cycle - start_cycle, setup_done ? "done" : "fail", j_logn, j_l, j_kl, j_k, j_alpha);
    if (measure) begin
      $display("MEASURE setup_cycles=%0d logn=%0d L=%0d K=%0d alpha=%0d latency=%0d gap=%0d",
               cycle - start_cycle, j_logn, j_l, j_k, j_alpha, latency, gap_pct);
      if (cycle - start_cycle > SETUP_LIMIT) begin
        fail_msg($sformatf("setup took %0d cycles", cycle - start_cycle));
      end
    end
    if (setup_fail != expect_fail[0]) begin
      fail_msg($sformatf(
               "setup %s, expected %s (entry %0d check %0d)",
               setup_fail ? "failed" : "passed",
               expect_fail ? "a failure" : "a pass",
               expect_entry,
               expect_check
               ));
    end else if (setup_fail && ((setup_fail_limb != expect_entry)
               || (setup_fail_check != expect_check))) begin
      fail_msg($sformatf(
               "failure at entry %0d check %0d, expected entry %0d check %0d",
               setup_fail_limb,
               setup_fail_check,
               expect_entry,
               expect_check
               ));
    end
    if (cmd_count != 2) begin
      fail_msg($sformatf("%0d parameter commands", cmd_count));
    end
    if (setup_done) begin
      passed = 1'b1;
      check_products();
      if (built_count == 0) fail_msg("setup_done before the first table");
    end
    @(posedge clk);
    if (setup_done || setup_fail) fail_msg("setup result longer than a cycle");
  endtask

  // the beats read are those that hold a used entry
  task automatic check_beats();
    bit needed[int];
    for (int e = 0; e < j_l; e++) needed[e/2] = 1'b1;
    for (int e = j_kl; e < j_kl + j_k; e++) needed[e/2] = 1'b1;
    foreach (needed[b]) begin
      if (!beat_read.exists(b)) fail_msg($sformatf("parameter beat %0d not read", b));
    end
    foreach (beat_read[b]) begin
      if (!needed.exists(b)) fail_msg($sformatf("parameter beat %0d read", b));
    end
  endtask

  // the stream ends, every table is freed, and the unit goes idle
  task automatic drain_job();
    longint moved = cycle;
    int taken = tb_pos;
    int built = built_count;
    int freed = freed_count;
    while ((tb_pos < lids.size()) || (built_count < accepted.size()) || (release_at.size() != 0)
           || !setup_idle) begin
      @(posedge clk);
      if ((tb_pos != taken) || (built_count != built) || (freed_count != freed)) begin
        moved = cycle;
        taken = tb_pos;
        built = built_count;
        freed = freed_count;
      end else if (cycle - moved > stream_bound()) begin
        void'(overdue(moved, stream_bound(), $sformatf(
                      "stream stuck at %0d of %0d commands taken, %0d built",
                      tb_pos,
                      lids.size(),
                      built_count
                      )));
        break;
      end
    end
    stream_on = 1'b0;
    @(posedge clk);
    $display("stream of %0d table commands: %0d built, %0d skipped", lids.size(), rebuilt_count,
             skipped_count);
  endtask

  // the sequencer stops a job that failed its checks
  task automatic stop_until_idle();
    longint waited;
    stop <= 1'b1;
    @(posedge clk);
    waited = cycle;
    while (!setup_idle) begin
      @(posedge clk);
      if (overdue(waited, STOP_BOUND, "setup not idle under stop")) break;
    end
    stream_on = 1'b0;
    stop <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_job(input int stream_kind, input bit measure);
    longint start_cycle;
    bit passed;
    launch(stream_kind);
    start_cycle = cycle - 1;
    finish_job(start_cycle, measure, passed);
    check_beats();
    if (passed) begin
      check_records();
      check_matrix();
      drain_job();
    end else begin
      stop_until_idle();
    end
  endtask

  function automatic int small_logn(input int logn);
    return (logn > LOG_N_MAX) ? LOG_N_MAX : logn;
  endfunction

  function automatic int pick_k();
    return $urandom_range(1, K_MAX);
  endfunction

  // a random legal job of the build
  function automatic int random_job(input int junk);
    int logn = $urandom_range(10, LOG_N_MAX);
    int k = pick_k();
    int l = $urandom_range(1, L_MAX);
    int kl = $urandom_range(l, L_MAX);
    int alpha = $urandom_range(1, k);
    return prepare(logn, l, kl, k, alpha, junk);
  endfunction

  task automatic good_job(input int logn, input int l, input int kl, input int k, input int alpha,
                          input int stream_kind);
    if (prepare(logn, l, kl, k, alpha, 1) != 0) begin
      fail_msg("reference refused a job");
      return;
    end
    run_job(stream_kind, 1'b0);
  endtask

  task automatic fault_job(input int logn, input int l, input int kl, input int k, input int alpha,
                           input int fault, input int entry);
    int expect_entry;
    int expect_check;
    if (prepare(logn, l, kl, k, alpha, 1) != 0) begin
      fail_msg("reference refused a job");
      return;
    end
    if (sref_fault(fault, entry) != 0) begin
      fail_msg($sformatf("reference could not apply fault %0d", fault));
      return;
    end
    if (sref_expect(expect_entry, expect_check) == 0) begin
      fail_msg($sformatf("fault %0d at entry %0d leaves the job passing", fault, entry));
    end
    run_job(8, 1'b0);
  endtask

  task automatic copy_job(input int logn, input int l, input int kl, input int k, input int alpha,
                          input int dst, input int src);
    if (prepare(logn, l, kl, k, alpha, 1) != 0) begin
      fail_msg("reference refused a job");
      return;
    end
    void'(sref_copy(dst, src));
    run_job(8, 1'b0);
  endtask

  // a table waits at most one hold for its buffer, then builds
  function automatic int stream_bound();
    return 2 * (TABLE_CYCLES + hold_max);
  endfunction

  // the item phases show at no port, so a stop in them is placed by the unit's own phase
  function automatic bit item_phase(input int phase);
    case (phase)
      3: return dut.u_items.phase_reg == 3'd1;
      4: return (dut.u_items.phase_reg >= 3'd3) && (dut.u_items.phase_reg <= 3'd5);
      default: return dut.u_items.phase_reg >= 3'd6;
    endcase
  endfunction

  // stop placement: first beat, last beat, item phases, first table write, tables built
  task automatic wait_phase(input int phase, input longint since);
    bit reached = 1'b0;
    while (!reached) begin
      case (phase)
        1: reached = (beats_taken != 0);
        2: reached = (cmd_count == 2) && (beats_taken == beats_asked);
        3, 4, 5: reached = item_phase(phase);
        6: reached = tw_wr_en && (built_count == 0);
        7: reached = (built_count >= 1);
        default: reached = (built_count >= 3);
      endcase
      if (reached) break;
      if (cycle - since > RESULT_BOUND) begin
        void'(overdue(since, RESULT_BOUND, $sformatf("stop phase %0d not reached", phase)));
        break;
      end
      @(posedge clk);
    end
  endtask

  // stop at a point of the job, then a checked job from the first cycle allowed
  task automatic stop_job(input int phase);
    longint waited;
    int logn = small_logn(12);
    if (prepare(logn, L_MAX, L_MAX, K_MAX, K_MAX, 1) != 0) begin
      fail_msg("reference refused a job");
      return;
    end
    launch(0);
    waited = cycle;
    // the bench's own counts of the job restart at this edge
    @(posedge clk);
    case (phase)
      0: wait_cycles($urandom_range(0, 2));
      // prep starts two cycles after the last beat
      2: begin
        wait_phase(phase, waited);
        wait_cycles(2);
      end
      8: begin
        while (!setup_done && !overdue(waited, RESULT_BOUND, "no setup result")) @(posedge clk);
        wait_phase(phase, waited);
      end
      default: wait_phase(phase, waited);
    endcase
    if (phase != 7) wait_cycles($urandom_range(0, 20));
    $display("stop in phase %0d, %0d cycles after the start", phase, cycle - waited);
    stop <= 1'b1;
    @(posedge clk);
    waited = cycle;
    while (!setup_idle) begin
      @(posedge clk);
      if (overdue(waited, STOP_BOUND, "setup not idle under stop")) break;
    end
    stream_on = 1'b0;
    // another tenant's job, whose first table is also limb 0, in the first cycle allowed
    if (prepare(logn, L_MAX, L_MAX, K_MAX, 1, 1) != 0) begin
      fail_msg("reference refused a job");
      return;
    end
    stop <= 1'b0;
    begin
      longint start_cycle;
      bit passed;
      launch(0);
      start_cycle = cycle - 1;
      finish_job(start_cycle, 1'b0, passed);
      check_beats();
      if (passed) begin
        check_records();
        check_matrix();
        drain_job();
      end else begin
        stop_until_idle();
      end
    end
  endtask

  initial begin
    string suite;
    int count;
    void'($value$plusargs("suite=%s", suite));
    if (suite.len() == 0) suite = "good";
    if (!$value$plusargs("seed=%d", seed_base)) seed_base = 1;
    if (!$value$plusargs("jobs=%d", count)) count = 4;
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("hold_min=%d", hold_min));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("stream=%d", stream_max));

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);
    if (!setup_idle) fail_msg("not idle after reset");

    case (suite)
      "good": begin
        int first_k;
        first_k = (K_MAX > 1) ? 2 : 1;
        // alpha 1, alpha at least L, K 1, K the largest, KL above L
        good_job(10, L_MAX, L_MAX, K_MAX, 1, 0);
        good_job(LOG_N_MAX, (L_MAX < K_MAX) ? L_MAX : K_MAX, L_MAX, K_MAX, K_MAX, 0);
        good_job(small_logn(11), L_MAX, L_MAX, 1, 1, 0);
        good_job(LOG_N_MAX, 1, 1, first_k, first_k, 0);
        good_job(10, (L_MAX > 1) ? L_MAX - 1 : 1, L_MAX, K_MAX, (K_MAX > 2) ? 3 : K_MAX, 0);
        for (int n = 0; n < count; n++) begin
          if (random_job(1) != 0) fail_msg("reference refused a job");
          else run_job(0, 1'b0);
        end
      end
      "measure": begin
        for (int alpha = 1; alpha <= K_MAX; alpha++) begin
          if (prepare(LOG_N_MAX, L_MAX, L_MAX, K_MAX, alpha, 1) != 0) begin
            fail_msg("reference refused a job");
          end else begin
            run_job(0, 1'b1);
          end
        end
      end
      "tables": begin
        for (int n = 0; n < count; n++) begin
          if (random_job(0) != 0) fail_msg("reference refused a job");
          else run_job(60, 1'b0);
        end
      end
      "fail": begin
        int l;
        int k;
        int e_last;
        int logn;
        l = L_MAX;
        k = K_MAX;
        e_last = L_MAX + K_MAX - 1;
        logn = small_logn(12);
        for (int fault = F_Q_BIG; fault <= F_PSI_MINUS_ONE; fault++) begin
          fault_job(logn, l, l, k, 1, fault, 0);
          fault_job(logn, l, l, k, k, fault, e_last);
          fault_job(logn, l, l, k, 1, fault, l - 1);
        end
        // a Q limb equal to one of another digit, and one equal to a P limb
        if (L_MAX > 1) copy_job(logn, l, l, k, 1, l - 1, 0);
        copy_job(logn, l, l, k, k, l + k - 1, l - 1);
        copy_job(logn, l, l, k, k, 0, l);
        // a lower entry's order failure before a higher entry's range failure, and the
        // lowest check of one entry
        if (L_MAX > 1) begin
          if (prepare(logn, l, l, k, 1, 1) == 0) begin
            void'(sref_fault(F_PSI_SQUARE, 0));
            void'(sref_fault(F_Q_EVEN, l - 1));
            run_job(4, 1'b0);
          end
        end
        if (prepare(logn, l, l, k, 1, 1) == 0) begin
          void'(sref_fault(F_PSI_BIG, e_last));
          void'(sref_fault(F_Q_MOD, e_last));
          run_job(4, 1'b0);
        end
        // a repeated modulus reported after a per-entry failure of a higher entry
        if (L_MAX > 1) begin
          if (prepare(logn, l, l, k, 1, 1) == 0) begin
            void'(sref_copy(1, 0));
            void'(sref_fault(F_PSI_ONE, e_last));
            run_job(4, 1'b0);
          end
        end
        // composite moduli that the inverse checks catch
        fault_job(10, l, l, k, k, F_COMPOSITE, 0);
        if (K_MAX > 1) fault_job(small_logn(11), l, l, k, k, F_COMPOSITE, e_last);
        fault_job(small_logn(12), l, l, k, 1, F_COMPOSITE, l - 1);
        good_job(logn, l, l, k, 1, 8);
      end
      "k4": begin
        // back to back at one log N, each job ending on limb 0 in both buffers and the next
        // starting on limb 0
        for (int n = 0; n < count; n++) begin
          good_job(10, 1, 1 + n % L_MAX, 1 + n % K_MAX, 1, 0);
        end
      end
      "stop": begin
        for (int phase = 0; phase < 9; phase++) begin
          stop_job(phase);
        end
      end
      default: fail_msg({"unknown suite ", suite});
    endcase

    wait_cycles(10);
    $display("%0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
