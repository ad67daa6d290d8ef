`include "frs_ks_defs.vh"

module tb_ks_xform;

  parameter LOG_N_MAX = 12;
  parameter NUM_BF = 8;

  localparam RES_W = `FRS_KS_RES_W;
  localparam QUAD_W = `FRS_KS_QUAD_W;
  localparam DW = `FRS_KS_AXI_DW;
  localparam XC_W = `FRS_KS_XC_W;
  localparam RC_W = `FRS_KS_RC_W;
  localparam WC_W = `FRS_KS_WC_W;
  localparam LR_W = `FRS_KS_LR_W;
  localparam LIMBS = 32;
  localparam MAX_CMDS = 4096;
  localparam STOP_IDLE_BOUND = 4;

  // kinds of the reference model
  localparam int FIELD_Q = 0;
  localparam int FIELD_QINV = 1;
  localparam int FIELD_SCALE = 2;
  localparam int SCALE_RANDOM = 0;
  localparam int SCALE_N_INV = 1;

  import "DPI-C" function int xf_ref_selftest();
  import "DPI-C" function int xf_ref_limb(
    input int lid,
    input int log_n,
    input int qsel,
    input int scale_kind,
    input int seed
  );
  import "DPI-C" function longint unsigned xf_ref_field(
    input int lid,
    input int field
  );
  import "DPI-C" function longint unsigned xf_ref_table(
    input int lid,
    input int hi,
    input int idx
  );
  import "DPI-C" function int xf_ref_vec_new(input int log_n);
  import "DPI-C" function void xf_ref_vec_free(input int h);
  import "DPI-C" function void xf_ref_vec_fill(
    input int h,
    input int lid,
    input int pattern,
    input int seed
  );
  import "DPI-C" function longint unsigned xf_ref_vec_get(
    input int h,
    input int idx
  );
  import "DPI-C" function void xf_ref_vec_set(
    input int h,
    input int idx,
    input longint unsigned value
  );
  import "DPI-C" function int xf_ref_run(
    input int h_in,
    input int lid,
    input int inverse_dir,
    input int scale_en
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // unit ports
  logic                        job_start = 1'b0;
  logic                        stop = 1'b0;
  logic [  `FRS_KS_LOGN_W-1:0] job_log_n = 5'd10;
  logic                        cmd_valid = 1'b0;
  logic                        cmd_ready;
  logic [            XC_W-1:0] cmd = '0;
  logic [   `FRS_KS_LID_W-1:0] lt_lid;
  logic [            LR_W-1:0] lt_rec;
  logic                        tw_wr_en = 1'b0;
  logic                        tw_wr_buf = 1'b0;
  logic                        tw_wr_hi = 1'b0;
  logic [`FRS_KS_TW_IDX_W-1:0] tw_wr_idx = '0;
  logic [           RES_W-1:0] tw_wr_data = '0;
  logic                        tw_built = 1'b0;
  logic                        tw_freed;
  logic                        rd_valid;
  logic                        rd_ready = 1'b0;
  logic [            RC_W-1:0] rd_cmd;
  logic                        rdata_valid = 1'b0;
  logic                        rdata_ready;
  logic [              DW-1:0] rdata = '0;
  logic                        wr_valid;
  logic                        wr_ready = 1'b0;
  logic [            WC_W-1:0] wr_cmd;
  logic                        wdata_valid;
  logic                        wdata_ready = 1'b0;
  logic [              DW-1:0] wdata;
  logic                        acc_valid = 1'b0;
  logic                        acc_ready;
  logic [          QUAD_W-1:0] acc_data = '0;
  logic                        ul_valid;
  logic                        ul_ready = 1'b0;
  logic [          QUAD_W-1:0] ul_data;
  logic                        lane_busy;
  logic                        xform_idle;

  frs_ks_xform #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_BF   (NUM_BF)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job_start),
      .stop       (stop),
      .job_log_n  (job_log_n),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd        (cmd),
      .lt_lid     (lt_lid),
      .lt_rec     (lt_rec),
      .tw_wr_en   (tw_wr_en),
      .tw_wr_buf  (tw_wr_buf),
      .tw_wr_hi   (tw_wr_hi),
      .tw_wr_idx  (tw_wr_idx),
      .tw_wr_data (tw_wr_data),
      .tw_built   (tw_built),
      .tw_freed   (tw_freed),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .rdata_valid(rdata_valid),
      .rdata_ready(rdata_ready),
      .rdata      (rdata),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_cmd     (wr_cmd),
      .wdata_valid(wdata_valid),
      .wdata_ready(wdata_ready),
      .wdata      (wdata),
      .acc_valid  (acc_valid),
      .acc_ready  (acc_ready),
      .acc_data   (acc_data),
      .ul_valid   (ul_valid),
      .ul_ready   (ul_ready),
      .ul_data    (ul_data),
      .lane_busy  (lane_busy),
      .xform_idle (xform_idle)
  );

  // options
  int seed = 1;
  int log_n_min = 10;
  int log_n_max = LOG_N_MAX;
  int rounds = 1;
  int cmds_per_job = 6;
  int stall_pct = 25;
  int rd_latency = 20;
  int mac_rate = 1;
  int inv_pct = 50;
  int scale_pct = 70;
  int acc_pct = 40;
  int mac_pct = 50;
  int rt_pct = 20;
  int same_pct = 20;
  int dir_cycle = 0;
  int qsel = 0;
  int pattern = 0;
  int stop_job = -1;
  int stop_at = 0;
  int stop_len = 20;
  int measure = 0;
  int min_busy_pm = 0;
  int max_cycles = 4000000;
  int quiet_cycles = 0;

  int cycles = 0;
  int errors = 0;
  int checked_words = 0;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycles, message);
    if (errors >= 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // commands
  int c_job[MAX_CMDS];
  int c_log_n[MAX_CMDS];
  int c_inv[MAX_CMDS];
  int c_scale[MAX_CMDS];
  int c_lid[MAX_CMDS];
  int c_src[MAX_CMDS];
  int c_dst[MAX_CMDS];
  longint unsigned c_ld_addr[MAX_CMDS];
  int c_ld_area[MAX_CMDS];
  int c_ld_limb[MAX_CMDS];
  int c_step[MAX_CMDS];
  int c_wm_en[MAX_CMDS];
  int c_wm_client[MAX_CMDS];
  int c_wm_count[MAX_CMDS];
  longint unsigned c_ul_addr[MAX_CMDS];
  int c_ul_area[MAX_CMDS];
  int c_in_h[MAX_CMDS];
  int c_in_from[MAX_CMDS];
  int c_exp_h[MAX_CMDS];
  int c_out_h[MAX_CMDS];
  int c_got[MAX_CMDS];
  int n_cmds = 0;

  function automatic logic [XC_W-1:0] pack_cmd(input int c);
    logic [XC_W-1:0] w = '0;
    w[`FRS_KS_XC_DIR]          = c_inv[c] ? `FRS_KS_DIR_INV : `FRS_KS_DIR_FWD;
    w[`FRS_KS_XC_SCALE_EN]     = c_scale[c][0];
    w[`FRS_KS_XC_LD_SRC]       = c_src[c][0];
    w[`FRS_KS_XC_UL_DST]       = c_dst[c][0];
    w[`FRS_KS_XC_LID]          = c_lid[c][4:0];
    w[`FRS_KS_XC_STEP]         = c_step[c][2:0];
    w[`FRS_KS_XC_LD_ADDR]      = c_ld_addr[c][39:0];
    w[`FRS_KS_XC_LD_AREA]      = c_ld_area[c][2:0];
    w[`FRS_KS_XC_LD_LIMB]      = c_ld_limb[c][10:0];
    w[`FRS_KS_XC_LD_WM_EN]     = c_wm_en[c][0];
    w[`FRS_KS_XC_LD_WM_CLIENT] = c_wm_client[c][1:0];
    w[`FRS_KS_XC_LD_WM_COUNT]  = c_wm_count[c][23:0];
    w[`FRS_KS_XC_UL_ADDR]      = c_ul_addr[c][39:0];
    w[`FRS_KS_XC_UL_AREA]      = c_ul_area[c][2:0];
    return w;
  endfunction

  // word w of the input of command c; -1 while the command it comes from is incomplete
  function automatic longint get_input(input int c, input int w);
    int from = c_in_from[c];
    if (from >= 0) begin
      if (c_got[from] < (1 << (c_log_n[from] - 2))) begin
        return -1;
      end
      return longint'(xf_ref_vec_get(c_out_h[from], w));
    end
    return longint'(xf_ref_vec_get(c_in_h[c], w));
  endfunction

  // limb table of the setup unit
  logic [LR_W-1:0] lt_table[LIMBS];

  assign lt_rec = lt_table[lt_lid];

  // stop state
  bit stop_armed = 1'b0;
  bit job_stopped = 1'b0;
  int stop_cycles = 0;
  longint job_busy = 0;

  // expectations, in the unit's own order
  int rd_expect_q[$];
  int acc_expect_q[$];
  int wr_expect_q[$];
  int mac_expect_q[$];
  int table_q[$];

  // read engine: commands, latency, then beats with gaps
  int rd_pending_q[$];
  logic [QUAD_W-1:0] rd_words;
  bit rd_ok;

  // the four words of beat b of command c, not ok while they are not known yet
  task automatic make_beat(input int c, input int b, output logic [QUAD_W-1:0] words,
                           output bit ok);
    ok = 1'b1;
    words = '0;
    for (int m = 0; m < 4; m++) begin
      longint value = get_input(c, 4 * b + m);
      if (value < 0) ok = 1'b0;
      words[RES_W*m+:RES_W] = RES_W'(value);
    end
  endtask
  int rd_ready_at_q[$];
  int rd_beat = 0;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      rd_ready <= 1'b0;
      rdata_valid <= 1'b0;
      rd_pending_q.delete();
      rd_ready_at_q.delete();
      rd_beat = 0;
    end else begin
      if (rd_valid && rd_ready) begin
        check_rd_cmd();
      end
      rd_ready <= !chance(stall_pct);
      if (rdata_valid && rdata_ready) begin
        rd_beat++;
        if (rd_beat == (1 << (c_log_n[rd_pending_q[0]] - 2))) begin
          void'(rd_pending_q.pop_front());
          void'(rd_ready_at_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!(rdata_valid && !rdata_ready)) begin
        rdata_valid <= 1'b0;
        if (rd_pending_q.size() > 0 && cycles >= rd_ready_at_q[0] && !chance(stall_pct)) begin
          make_beat(rd_pending_q[0], rd_beat, rd_words, rd_ok);
          if (rd_ok) begin
            rdata_valid <= 1'b1;
            for (int m = 0; m < 4; m++) rdata[64*m+:64] <= {28'd0, rd_words[RES_W*m+:RES_W]};
          end
        end
      end
    end
  end

  task automatic check_rd_cmd();
    int c;
    if (rd_expect_q.size() == 0) begin
      fail("read command with no memory load expected");
      return;
    end
    c = rd_expect_q.pop_front();
    if (rd_cmd[`FRS_KS_RC_ADDR] != c_ld_addr[c][39:0]) fail($sformatf("cmd %0d: read address", c));
    if (rd_cmd[`FRS_KS_RC_BEATS] != 16'(1 << (c_log_n[c] - 2)))
      fail($sformatf("cmd %0d: read beats %0d", c, rd_cmd[`FRS_KS_RC_BEATS]));
    if (rd_cmd[`FRS_KS_RC_Q] != xf_ref_field(c_lid[c], FIELD_Q))
      fail($sformatf("cmd %0d: read modulus", c));
    if (rd_cmd[`FRS_KS_RC_AREA] != c_ld_area[c][2:0]) fail($sformatf("cmd %0d: read area", c));
    if (rd_cmd[`FRS_KS_RC_LIMB] != c_ld_limb[c][10:0]) fail($sformatf("cmd %0d: read limb", c));
    if (rd_cmd[`FRS_KS_RC_STEP] != c_step[c][2:0]) fail($sformatf("cmd %0d: read step", c));
    if (rd_cmd[`FRS_KS_RC_WM_EN] != c_wm_en[c][0] ||
        rd_cmd[`FRS_KS_RC_WM_CLIENT] != c_wm_client[c][1:0] ||
        rd_cmd[`FRS_KS_RC_WM_COUNT] != c_wm_count[c][23:0])
      fail($sformatf("cmd %0d: read watermark", c));
    rd_pending_q.push_back(c);
    rd_ready_at_q.push_back(cycles + rd_latency);
  endtask

  // accumulator unit: quads of the next accumulator, with gaps
  int acc_beat = 0;
  logic [QUAD_W-1:0] acc_words;
  bit acc_ok;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      acc_valid <= 1'b0;
      acc_beat = 0;
    end else begin
      if (acc_valid && acc_ready) begin
        acc_beat++;
        if (acc_beat == (1 << (c_log_n[acc_expect_q[0]] - 2))) begin
          void'(acc_expect_q.pop_front());
          acc_beat = 0;
        end
      end
      if (!(acc_valid && !acc_ready)) begin
        acc_valid <= 1'b0;
        if (acc_expect_q.size() > 0 && !chance(stall_pct)) begin
          make_beat(acc_expect_q[0], acc_beat, acc_words, acc_ok);
          if (acc_ok) begin
            acc_valid <= 1'b1;
            acc_data  <= acc_words;
          end
        end
      end
    end
  end

  // results are compared word by word and kept for the round trips
  task automatic take_result(input int c, input int beat, input logic [4*RES_W-1:0] words,
                             input logic [4*28-1:0] upper, input string where);
    for (int m = 0; m < 4; m++) begin
      int w = 4 * beat + m;
      longint unsigned got = {28'd0, words[RES_W*m+:RES_W]};
      longint unsigned want = xf_ref_vec_get(c_exp_h[c], w);
      if (upper[28*m+:28] != 28'd0) begin
        fail($sformatf("cmd %0d %s word %0d: upper bits set", c, where, w));
      end
      if (got != want) begin
        fail($sformatf(
             "cmd %0d (%s, lid %0d, log n %0d) %s word %0d: %h, expected %h",
             c,
             c_inv[c] ? (c_scale[c] ? "inverse scaled" : "inverse") : "forward",
             c_lid[c],
             c_log_n[c],
             where,
             w,
             got,
             want
             ));
      end
      xf_ref_vec_set(c_out_h[c], w, got);
      checked_words++;
    end
    c_got[c]++;
  endtask

  // write engine: commands, then beats
  int wr_data_q[$];
  int wr_beat = 0;
  int wr_c;
  logic [QUAD_W-1:0] wr_words;
  logic [4*28-1:0] wr_upper;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      wr_ready <= 1'b0;
      wdata_ready <= 1'b0;
      wr_data_q.delete();
      wr_beat = 0;
    end else begin
      if (wr_valid && wr_ready) begin
        if (wr_expect_q.size() == 0) begin
          fail("write command with no memory unload expected");
        end else begin
          wr_c = wr_expect_q.pop_front();
          if (wr_cmd[`FRS_KS_WC_ADDR] != c_ul_addr[wr_c][39:0])
            fail($sformatf("cmd %0d: write address", wr_c));
          if (wr_cmd[`FRS_KS_WC_BEATS] != 16'(1 << (c_log_n[wr_c] - 2)))
            fail($sformatf("cmd %0d: write beats", wr_c));
          if (wr_cmd[`FRS_KS_WC_AREA] != c_ul_area[wr_c][2:0])
            fail($sformatf("cmd %0d: write area", wr_c));
          if (wr_cmd[`FRS_KS_WC_STEP] != c_step[wr_c][2:0])
            fail($sformatf("cmd %0d: write step", wr_c));
          wr_data_q.push_back(wr_c);
        end
      end
      if (wdata_valid && wdata_ready) begin
        if (wr_data_q.size() == 0) begin
          fail("write beat ahead of its command");
        end else begin
          for (int m = 0; m < 4; m++) begin
            wr_words[RES_W*m+:RES_W] = wdata[64*m+:RES_W];
            wr_upper[28*m+:28] = wdata[64*m+RES_W+:28];
          end
          take_result(wr_data_q[0], wr_beat, wr_words, wr_upper, "memory");
          wr_beat++;
          if (wr_beat == (1 << (c_log_n[wr_data_q[0]] - 2))) begin
            void'(wr_data_q.pop_front());
            wr_beat = 0;
          end
        end
      end
      wr_ready <= !chance(stall_pct);
      wdata_ready <= !chance(stall_pct);
    end
  end

  // accumulator unit's intake of raised limbs: at most two coefficients a cycle
  int mac_beat = 0;
  int mac_credit = 0;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      ul_ready <= 1'b0;
      mac_beat   = 0;
      mac_credit = 0;
    end else begin
      if (ul_valid && ul_ready) begin
        if (mac_expect_q.size() == 0) begin
          fail("accumulator quad with no unload expected");
        end else begin
          take_result(mac_expect_q[0], mac_beat, ul_data, '0, "accumulator");
          mac_beat++;
          if (mac_beat == (1 << (c_log_n[mac_expect_q[0]] - 2))) begin
            void'(mac_expect_q.pop_front());
            mac_beat = 0;
          end
        end
        mac_credit = mac_credit - 2;
      end
      if (mac_credit < 2) mac_credit++;
      ul_ready <= (mac_rate == 0 || mac_credit >= 2) && !chance(stall_pct);
    end
  end

  // setup unit's table stream: table n into buffer n mod 2 while fewer than two built tables
  // are not freed, skipped when the buffer already holds the same job, limb and log N
  int tb_index = 0;
  int tb_built = 0;
  int tb_freed = 0;
  int tb_state = 0;
  int tb_entry = 0;
  int tb_lid = 0;
  int tb_log_n = 10;
  int tb_job = 0;
  int tag_job[2] = '{-1, -1};
  int tag_lid[2] = '{-1, -1};
  int tag_log_n[2] = '{-1, -1};
  int tb_delay = 0;
  int tb_buf = 0;
  int tb_idx = 0;
  bit tb_hi = 1'b0;

  task automatic table_reset();
    tb_index = 0;
    tb_built = 0;
    tb_freed = 0;
    tb_state = 0;
    for (int b = 0; b < 2; b++) begin
      tag_job[b]   = -1;
      tag_lid[b]   = -1;
      tag_log_n[b] = -1;
    end
  endtask

  always @(posedge clk) begin
    tw_wr_en <= 1'b0;
    tw_built <= 1'b0;
    if (!rst_n || stop) begin
      table_q.delete();
      table_reset();
    end else if (job_start) begin
      table_reset();
    end else begin
      if (tw_freed) begin
        tb_freed++;
        if (tb_freed > tb_built) fail("tw_freed without a built table");
      end
      case (tb_state)
        0: begin
          if (table_q.size() > 0 && tb_built - tb_freed < 2) begin
            tb_buf = tb_index % 2;
            tb_lid = table_q.pop_front();
            if (tag_job[tb_buf] == tb_job && tag_lid[tb_buf] == tb_lid &&
                tag_log_n[tb_buf] == tb_log_n) begin
              tb_state = 2;
              tb_delay = $urandom_range(3);
            end else begin
              tag_job[tb_buf] = -1;
              tb_state = 1;
              tb_entry = 0;
            end
          end
        end
        1: begin
          if (!chance(stall_pct / 2)) begin
            tb_hi  = (tb_entry >= 512);
            tb_idx = tb_hi ? tb_entry - 512 : tb_entry;
            tw_wr_en   <= 1'b1;
            tw_wr_buf  <= tb_index[0];
            tw_wr_hi   <= tb_hi;
            tw_wr_idx  <= 9'(tb_idx);
            tw_wr_data <= RES_W'(xf_ref_table(tb_lid, tb_hi, tb_idx));
            tb_entry++;
            if (tb_entry == 512 + (1 << (tb_log_n - 8))) begin
              tag_job[tb_index%2] = tb_job;
              tag_lid[tb_index%2] = tb_lid;
              tag_log_n[tb_index%2] = tb_log_n;
              tb_state = 2;
              tb_delay = 0;
            end
          end
        end
        default: begin
          if (tb_delay > 0) begin
            tb_delay--;
          end else begin
            tw_built <= 1'b1;
            tb_built++;
            tb_index++;
            tb_state = 0;
          end
        end
      endcase
    end
  end

  // stop in the middle of a job
  bit stop_idle_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !stop && lane_busy) job_busy++;
    if (rst_n && stop_armed && !stop && job_busy >= stop_at) begin
      stop <= 1'b1;
      stop_cycles = 0;
      stop_idle_seen = 1'b0;
      job_stopped = 1'b1;
      stop_armed = 1'b0;
      $display("stop raised at cycle %0d after %0d lane-busy cycles", cycles, job_busy);
    end else if (stop) begin
      stop_cycles++;
      rd_expect_q.delete();
      acc_expect_q.delete();
      wr_expect_q.delete();
      mac_expect_q.delete();
      if (xform_idle) stop_idle_seen = 1'b1;
      if (!stop_idle_seen && stop_cycles > STOP_IDLE_BOUND) begin
        fail($sformatf("not idle %0d cycles after stop", stop_cycles));
        stop_idle_seen = 1'b1;
      end
      if (stop_cycles > 1 && (rd_valid || wr_valid || wdata_valid || ul_valid || acc_ready ||
                              rdata_ready || tw_freed || cmd_ready || lane_busy))
        fail("activity while stopped");
      if (stop_cycles >= stop_len) stop <= 1'b0;
    end
  end

  // sequencer: the commands of drive_q in order, with gaps
  int drive_q[$];

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      cmd_valid <= 1'b0;
      drive_q.delete();
    end else begin
      if (cmd_valid && cmd_ready) void'(drive_q.pop_front());
      if (!cmd_valid || cmd_ready) begin
        if (drive_q.size() > 0 && (measure || !chance(stall_pct))) begin
          cmd_valid <= 1'b1;
          cmd <= pack_cmd(drive_q[0]);
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  // command generation
  int job_lids[$];
  int rt_lids [$];

  task automatic plan_job(input int job, input int log_n, input int count);
    int prev_lid = -1;
    int first = n_cmds;
    job_lids.delete();
    rt_lids.delete();
    for (int lid = 0; lid < LIMBS; lid++) begin
      if (chance(25) || lid == 0 || lid == 24 || lid == 31) begin
        int kind = (lid == 31 || lid == 7) ? SCALE_N_INV : SCALE_RANDOM;
        if (xf_ref_limb(lid, log_n, qsel, kind, seed * 1000 + job) != 0) fail("limb setup");
        lt_table[lid] = {
          36'($urandom()),
          36'($urandom()),
          36'(xf_ref_field(lid, FIELD_SCALE)),
          40'({$urandom(), $urandom()}),
          36'(xf_ref_field(lid, FIELD_QINV)),
          36'(xf_ref_field(lid, FIELD_Q))
        };
        if (kind == SCALE_N_INV) rt_lids.push_back(lid);
        else job_lids.push_back(lid);
      end
    end
    while (n_cmds < first + count && n_cmds < MAX_CMDS - 2) begin
      int c = n_cmds;
      bit rt = chance(rt_pct) && (n_cmds + 2 <= first + count);
      new_cmd(c, job, log_n);
      if (rt) begin
        c_lid[c]   = rt_lids[$urandom_range(rt_lids.size()-1)];
        c_inv[c]   = 0;
        c_scale[c] = 0;
        finish_cmd(c, -1);
        n_cmds++;
        new_cmd(n_cmds, job, log_n);
        c_lid[n_cmds]   = c_lid[c];
        c_inv[n_cmds]   = 1;
        c_scale[n_cmds] = 1;
        finish_cmd(n_cmds, c);
        prev_lid = c_lid[c];
        n_cmds++;
      end else begin
        if (prev_lid >= 0 && chance(same_pct)) c_lid[c] = prev_lid;
        else c_lid[c] = job_lids[$urandom_range(job_lids.size()-1)];
        finish_cmd(c, -1);
        prev_lid = c_lid[c];
        n_cmds++;
      end
    end
  endtask

  task automatic new_cmd(input int c, input int job, input int log_n);
    c_job[c]   = job;
    c_log_n[c] = log_n;
    if (dir_cycle) begin
      c_inv[c]   = (c % 3) != 0;
      c_scale[c] = (c % 3) == 1;
    end else begin
      c_inv[c]   = chance(inv_pct);
      c_scale[c] = c_inv[c] && chance(scale_pct);
    end
    c_src[c] = chance(acc_pct) ? 1 : 0;
    c_dst[c] = chance(mac_pct) ? 1 : 0;
    c_ld_addr[c] = {$urandom(), $urandom()} & 40'hFF_FFFF_F000;
    c_ld_area[c] = $urandom_range(7);
    c_ld_limb[c] = $urandom_range(2047);
    c_step[c] = $urandom_range(7);
    c_wm_en[c] = $urandom_range(1);
    c_wm_client[c] = $urandom_range(3);
    c_wm_count[c] = $urandom_range(24'hFFFFFF);
    c_ul_addr[c] = {$urandom(), $urandom()} & 40'hFF_FFFF_F000;
    c_ul_area[c] = $urandom_range(7);
    c_got[c] = 0;
  endtask

  // the expected result, and the order in which every side sees the command
  task automatic finish_cmd(input int c, input int from);
    c_in_from[c] = from;
    c_out_h[c]   = xf_ref_vec_new(c_log_n[c]);
    if (from >= 0) begin
      c_in_h[c]  = -1;
      c_exp_h[c] = c_in_h[from];
    end else begin
      c_in_h[c] = xf_ref_vec_new(c_log_n[c]);
      xf_ref_vec_fill(c_in_h[c], c_lid[c], pattern, seed * 7919 + c);
      c_exp_h[c] = xf_ref_run(c_in_h[c], c_lid[c], c_inv[c], c_scale[c]);
    end
  endtask

  function automatic longint ideal_busy(input int c);
    return longint'(c_log_n[c]) * ((longint'(1) << c_log_n[c]) / (2 * NUM_BF));
  endfunction

  // one job: start, commands with gaps, then wait for every result and for idle
  longint run_busy = 0;
  longint run_ideal = 0;
  longint run_cycles = 0;
  int first_busy = -1;
  int last_busy = -1;

  always @(posedge clk) begin
    if (lane_busy) begin
      if (first_busy < 0) first_busy = cycles;
      last_busy = cycles;
    end
  end

  // last cycle with a transfer or a butterfly at any port
  int last_move = 0;
  int longest_quiet = 0;

  always @(posedge clk) begin
    if (lane_busy || (cmd_valid && cmd_ready) || (rd_valid && rd_ready)
        || (rdata_valid && rdata_ready) || (wr_valid && wr_ready) || (wdata_valid && wdata_ready)
        || (acc_valid && acc_ready) || (ul_valid && ul_ready) || tw_wr_en || tw_built || tw_freed)
      last_move <= cycles;
  end

  function automatic int quiet_bound();
    return 2 * rd_latency + 500;
  endfunction

  task automatic run_job(input int job, input int log_n, input int count);
    int first = n_cmds;
    int start_cycle;
    int quiet;
    longint ideal = 0;
    bit all_done;

    @(posedge clk);
    job_log_n <= 5'(log_n);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    job_busy = 0;
    job_stopped = 1'b0;
    stop_armed = (job == stop_job);
    plan_job(job, log_n, count);
    for (int c = first; c < n_cmds; c++) begin
      if (c_src[c] == 0) rd_expect_q.push_back(c);
      else acc_expect_q.push_back(c);
      if (c_dst[c] == 0) wr_expect_q.push_back(c);
      else mac_expect_q.push_back(c);
      table_q.push_back(c_lid[c]);
      ideal += ideal_busy(c);
    end
    tb_job = job;
    tb_log_n = log_n;
    start_cycle = cycles;
    first_busy = -1;
    $display("job %0d: log N %0d, %0d commands", job, log_n, n_cmds - first);

    for (int c = first; c < n_cmds; c++) drive_q.push_back(c);

    forever begin
      all_done = 1'b1;
      for (int c = first; c < n_cmds; c++) begin
        if (c_got[c] < (1 << (c_log_n[c] - 2))) all_done = 1'b0;
      end
      quiet = cycles - ((last_move > start_cycle) ? last_move : start_cycle);
      if (quiet > longest_quiet) longest_quiet = quiet;
      if (all_done || job_stopped || cycles - start_cycle > max_cycles) break;
      if ((quiet_cycles > 0) && (quiet > quiet_cycles)) break;
      @(posedge clk);
    end

    if (job_stopped) begin
      while (stop) @(posedge clk);
      repeat (3) @(posedge clk);
      if (!xform_idle) fail("not idle after stop");
      $display("job %0d stopped", job);
      return;
    end
    if (!all_done) begin
      if ((quiet_cycles > 0) && (quiet > quiet_cycles))
        fail($sformatf("job %0d: nothing moved at the ports for %0d cycles", job, quiet_cycles));
      for (int c = first; c < n_cmds; c++) begin
        if (c_got[c] < (1 << (c_log_n[c] - 2)))
          fail($sformatf(
               "cmd %0d: %0d of %0d beats after %0d cycles",
               c,
               c_got[c],
               1 << (c_log_n[c] - 2),
               cycles - start_cycle
               ));
      end
      $display("TEST FAILED: job %0d did not finish", job);
      $finish;
    end

    for (int wait_cycles = 0; !xform_idle && wait_cycles < 100; wait_cycles++) @(posedge clk);
    if (!xform_idle) fail($sformatf("job %0d: not idle after its last result", job));
    if (job_busy != ideal)
      fail($sformatf("job %0d: %0d lane-busy cycles, expected %0d", job, job_busy, ideal));
    if (tb_freed != n_cmds - first || tb_built != n_cmds - first)
      fail($sformatf(
           "job %0d: %0d tables built, %0d freed, %0d commands",
           job,
           tb_built,
           tb_freed,
           n_cmds - first
           ));
    run_busy += job_busy;
    run_ideal += ideal;
    run_cycles += cycles - start_cycle;
    if (measure) begin
      $write("MEASURE job %0d log N %0d NUM_BF %0d: lane busy %0d of %0d cycles (%.4f), ", job,
             log_n, NUM_BF, job_busy, cycles - start_cycle,
             real'(job_busy) / real'(cycles - start_cycle));
      $display("%0d of %0d from the first to the last busy cycle (%.4f)", job_busy,
               last_busy - first_busy + 1, real'(job_busy) / real'(last_busy - first_busy + 1));
    end
  endtask

  function automatic int job_log_n_pick(input int index);
    int span = log_n_max - log_n_min + 1;
    return log_n_min + index % span;
  endfunction

  initial begin
    automatic int job = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("log_n_min=%d", log_n_min));
    void'($value$plusargs("log_n_max=%d", log_n_max));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("cmds=%d", cmds_per_job));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("rd_latency=%d", rd_latency));
    void'($value$plusargs("mac_rate=%d", mac_rate));
    void'($value$plusargs("inv_pct=%d", inv_pct));
    void'($value$plusargs("scale_pct=%d", scale_pct));
    void'($value$plusargs("acc_pct=%d", acc_pct));
    void'($value$plusargs("mac_pct=%d", mac_pct));
    void'($value$plusargs("rt_pct=%d", rt_pct));
    void'($value$plusargs("same_pct=%d", same_pct));
    void'($value$plusargs("dir_cycle=%d", dir_cycle));
    void'($value$plusargs("qsel=%d", qsel));
    void'($value$plusargs("pattern=%d", pattern));
    void'($value$plusargs("stop_job=%d", stop_job));
    void'($value$plusargs("stop_at=%d", stop_at));
    void'($value$plusargs("stop_len=%d", stop_len));
    void'($value$plusargs("measure=%d", measure));
    void'($value$plusargs("min_busy_pm=%d", min_busy_pm));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    quiet_cycles = quiet_bound();
    void'($value$plusargs("quiet_cycles=%d", quiet_cycles));
    if (log_n_max > LOG_N_MAX) log_n_max = LOG_N_MAX;
    process::self().srandom(seed);
    $display("tb_ks_xform: LOG_N_MAX %0d NUM_BF %0d, log N %0d to %0d, seed %0d", LOG_N_MAX,
             NUM_BF, log_n_min, log_n_max, seed);

    if (xf_ref_selftest() != 0) fail("reference model self test");

    for (int lid = 0; lid < LIMBS; lid++) lt_table[lid] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!xform_idle) fail("not idle after reset");

    for (int round = 0; round < rounds; round++) begin
      for (int index = 0; index < log_n_max - log_n_min + 1; index++) begin
        run_job(job, job_log_n_pick(index), cmds_per_job);
        job++;
      end
    end
    // a job after the stop, whose results are checked
    if (stop_job >= 0 && stop_job < job) begin
      run_job(job, log_n_max, 3);
      job++;
    end

    if (measure) begin
      $display("MEASURE lane busy %0d of %0d job cycles (%.4f), ideal %0d", run_busy, run_cycles,
               real'(run_busy) / real'(run_cycles), run_ideal);
      if (min_busy_pm > 0 && run_busy * 1000 < longint'(min_busy_pm) * run_cycles)
        fail($sformatf("lane-busy fraction below %0d per mille", min_busy_pm));
    end
    if (checked_words == 0) fail("no result was checked");
    $display("%0d words checked in %0d cycles, longest quiet stretch %0d cycles", checked_words,
             cycles, longest_quiet);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
