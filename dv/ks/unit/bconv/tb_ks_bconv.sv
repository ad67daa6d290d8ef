`include "frs_ks_defs.vh"

module tb_ks_bconv;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;
  parameter K_MAX = 8;

  localparam RES_W = `FRS_KS_RES_W;
  localparam LIDS = 32;
  localparam MAT_DEPTH = 1024;
  localparam T_MAX = L_MAX + K_MAX - 1;
  localparam longint unsigned MASK36 = (64'd1 << 36) - 1;
  localparam longint WATCHDOG = 4000000;
  localparam int QUIET_MIN = 500;

  import "DPI-C" function longint unsigned frs_ks_bconv_ref_qinv40(input longint unsigned t);
  import "DPI-C" function longint unsigned frs_ks_bconv_ref_stored(
    input longint unsigned c,
    input longint unsigned t
  );
  import "DPI-C" function longint unsigned frs_ks_bconv_ref_constant(
    input longint unsigned m,
    input longint unsigned t
  );
  import "DPI-C" function void frs_ks_bconv_ref_clear();
  import "DPI-C" function void frs_ks_bconv_ref_add(
    input longint unsigned x,
    input longint unsigned c
  );
  import "DPI-C" function longint unsigned frs_ks_bconv_ref_result(input longint unsigned t);

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  logic                      job_start = 1'b0;
  logic                      stop = 1'b0;
  logic [`FRS_KS_LOGN_W-1:0] job_log_n = 5'd10;
  logic                      cmd_valid = 1'b0;
  logic                      cmd_ready;
  logic [  `FRS_KS_BC_W-1:0] cmd = '0;
  logic [ `FRS_KS_LID_W-1:0] lt_lid_s;
  logic [  `FRS_KS_LR_W-1:0] lt_rec_s;
  logic [ `FRS_KS_LID_W-1:0] lt_lid_t;
  logic [  `FRS_KS_LR_W-1:0] lt_rec_t;
  logic                      mat_rd_en;
  logic [ `FRS_KS_MAT_W-1:0] mat_rd_addr;
  logic [ `FRS_KS_RES_W-1:0] mat_rd_data = '0;
  logic                      bc_rd_valid;
  logic                      bc_rd_ready = 1'b0;
  logic [  `FRS_KS_RC_W-1:0] bc_rd_cmd;
  logic                      bc_rdata_valid = 1'b0;
  logic                      bc_rdata_ready;
  logic [`FRS_KS_AXI_DW-1:0] bc_rdata = '0;
  logic                      bc_wr_valid;
  logic                      bc_wr_ready = 1'b0;
  logic [  `FRS_KS_WC_W-1:0] bc_wr_cmd;
  logic                      bc_wdata_valid;
  logic                      bc_wdata_ready = 1'b0;
  logic [`FRS_KS_AXI_DW-1:0] bc_wdata;
  logic                      conv_busy;
  logic                      bconv_idle;

  frs_ks_bconv #(
      .LOG_N_MAX(LOG_N_MAX),
      .K_MAX    (K_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .stop          (stop),
      .job_log_n     (job_log_n),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .lt_lid_s      (lt_lid_s),
      .lt_rec_s      (lt_rec_s),
      .lt_lid_t      (lt_lid_t),
      .lt_rec_t      (lt_rec_t),
      .mat_rd_en     (mat_rd_en),
      .mat_rd_addr   (mat_rd_addr),
      .mat_rd_data   (mat_rd_data),
      .bc_rd_valid   (bc_rd_valid),
      .bc_rd_ready   (bc_rd_ready),
      .bc_rd_cmd     (bc_rd_cmd),
      .bc_rdata_valid(bc_rdata_valid),
      .bc_rdata_ready(bc_rdata_ready),
      .bc_rdata      (bc_rdata),
      .bc_wr_valid   (bc_wr_valid),
      .bc_wr_ready   (bc_wr_ready),
      .bc_wr_cmd     (bc_wr_cmd),
      .bc_wdata_valid(bc_wdata_valid),
      .bc_wdata_ready(bc_wdata_ready),
      .bc_wdata      (bc_wdata),
      .conv_busy     (conv_busy),
      .bconv_idle    (bconv_idle)
  );

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 30 || (errors % 256) == 0) $error("%0d: %s", cycle, text);
  endfunction

  // limb table of the setup unit; fields other than Q and QINV40 hold noise
  longint unsigned lid_q[LIDS];
  logic [`FRS_KS_LR_W-1:0] lid_rec[LIDS];

  always_comb begin
    lt_rec_s = lid_rec[lt_lid_s];
    lt_rec_t = lid_rec[lt_lid_t];
  end

  function automatic longint unsigned pick_modulus(input int mode);
    longint unsigned q;
    case (mode)
      1: q = MASK36 - 2 * longint'($urandom_range(200));
      2: q = 2 * longint'($urandom_range(2000, 1)) + 1;
      3: q = 3;
      default: q = ({$urandom, $urandom} & MASK36) | 64'd1;
    endcase
    if (q < 3) q = 3;
    return q;
  endfunction

  // modulus modes: 0 random, 1 just below 2^36, 2 small, 4 any of these per limb
  task automatic set_limbs(input int mode);
    for (int lid = 0; lid < LIDS; lid++) begin
      logic [`FRS_KS_LR_W-1:0] rec;
      longint unsigned q;
      int pick = mode;
      if (mode == 4) pick = $urandom_range(3);
      q = pick_modulus(pick);
      for (int k = 0; k < `FRS_KS_LR_W; k += 32) rec[k+:32] = $urandom;
      rec[`FRS_KS_LR_Q] = q[35:0];
      rec[`FRS_KS_LR_QINV40] = frs_ks_bconv_ref_qinv40(q);
      lid_q[lid] = q;
      lid_rec[lid] = rec;
    end
  endtask

  // matrix RAM of the setup unit; without an enable the read data turn to
  // noise, so a capture on the wrong cycle shows
  longint unsigned mat_mem[MAT_DEPTH];

  always @(posedge clk) begin
    if (mat_rd_en) begin
      mat_rd_data <= mat_mem[mat_rd_addr][RES_W-1:0];
    end else begin
      mat_rd_data <= {$urandom, $urandom} & MASK36;
    end
  end

  // source words, sparse
  logic [63:0] mem[longint unsigned];

  // one conversion command with everything the checks need
  class conv_t;
    int id;
    int s;
    int t;
    int src_lid;
    int tgt_lid;
    int skip_at;
    int skip_len;
    int src_limb;
    int mat_base;
    int step;
    int wm_en;
    int wm_client;
    int wm_count;
    int log_n;
    longint unsigned src_addr;
    longint unsigned tgt_addr;
    int target_lid[];
    longint unsigned target_q[];
    longint unsigned c[];
  endclass

  typedef struct {
    conv_t cmd;
    int tile;
    int index;
  } item_t;

  item_t rd_list[$];
  item_t wr_list[$];
  int rd_cmd_index = 0;
  int wr_cmd_index = 0;
  int wr_beat_index = 0;
  int wr_beat_count = 0;
  int conv_count = 0;

  longint beats_checked = 0;
  longint words_checked = 0;
  longint rd_cmds_checked = 0;
  longint wr_cmds_checked = 0;
  longint busy_cycles = 0;
  longint phase_beats = 0;
  longint first_beat = -1;
  longint last_beat = -1;

  // address space handed out in order, so that no two commands share words
  longint unsigned next_addr = 64'h10_0000_0000;

  function automatic longint unsigned take_area(input longint unsigned bytes);
    longint unsigned base = next_addr;
    next_addr = (next_addr + bytes + 64'hfff) & ~64'hfff;
    if (next_addr >= (64'd1 << 40)) next_addr = 64'h10_0000_0000;
    return base;
  endfunction

  // matrix rows likewise, for the commands of one batch
  int next_row = 0;

  function automatic int take_rows(input int count);
    int base = next_row + $urandom_range(3);
    if (base + count > MAT_DEPTH) base = next_row;
    if (base + count > MAT_DEPTH) begin
      fail("bench: the batch needs more matrix entries than the RAM holds");
      base = 0;
    end
    next_row = base + count;
    return base;
  endfunction

  function automatic int target_lid(input conv_t c, input int t);
    int skip = (t >= c.skip_at) ? c.skip_len : 0;
    return (c.tgt_lid + t + skip) % LIDS;
  endfunction

  // source patterns: 0 random below q_s, 1 q_s - 1, 2 2^36 - 1, 3 mixed,
  // 4 random below q_s with noise in bits 63:36
  function automatic logic [63:0] source_word(input int pattern, input longint unsigned q);
    longint unsigned value;
    int pick = pattern;
    if (pattern == 3) pick = $urandom_range(4) + 10;
    case (pick)
      1, 11: value = q - 1;
      2, 12: value = MASK36;
      10: value = 0;
      13: value = {$urandom, $urandom} & MASK36;
      4: value = ({$urandom, $urandom} % q) | ({32'd0, $urandom} << 36);
      default: value = {$urandom, $urandom} % q;
    endcase
    return value;
  endfunction

  // matrix patterns: 0 random, 1 t - 1 stored, 2 mixed
  function automatic longint unsigned matrix_entry(input int pattern, input longint unsigned q);
    int pick = pattern;
    if (pattern == 2) pick = $urandom_range(3) + 10;
    case (pick)
      1, 10: return q - 1;
      11: return 0;
      12: return frs_ks_bconv_ref_stored(1, q);
      default: return {$urandom, $urandom} % q;
    endcase
  endfunction

  function automatic conv_t make_conv(
      input int s, input int t, input int src_lid, input int tgt_lid, input int skip_at,
      input int skip_len, input int src_pattern, input int mat_pattern, input conv_t share = null);
    conv_t c = new();
    longint unsigned limb_bytes = 64'd8 << job_log_n;
    c.id = conv_count++;
    c.s = s;
    c.t = t;
    c.src_lid = src_lid;
    c.tgt_lid = tgt_lid;
    c.skip_at = skip_at;
    c.skip_len = skip_len;
    c.log_n = job_log_n;
    c.src_limb = $urandom_range(2047 - s);
    c.mat_base = (share != null) ? share.mat_base : take_rows(s * t);
    c.step = $urandom_range(4, 1);
    c.wm_en = $urandom_range(1);
    c.wm_client = $urandom_range(2);
    c.wm_count = $urandom & 24'hff_ffff;
    c.src_addr = take_area(limb_bytes * s);
    c.tgt_addr = take_area(limb_bytes * t);
    c.target_lid = new[t];
    c.target_q = new[t];
    c.c = new[t * s];
    for (int k = 0; k < t; k++) begin
      c.target_lid[k] = target_lid(c, k);
      c.target_q[k]   = lid_q[c.target_lid[k]];
      for (int j = 0; j < s; j++) begin
        if (share != null) begin
          c.c[k*s+j] = share.c[k*s+j];
        end else begin
          longint unsigned stored = matrix_entry(mat_pattern, c.target_q[k]);
          mat_mem[c.mat_base+k*s+j] = stored;
          c.c[k*s+j] = frs_ks_bconv_ref_constant(stored, c.target_q[k]);
        end
      end
    end
    for (int j = 0; j < s; j++) begin
      longint unsigned q = lid_q[(src_lid+j)%LIDS];
      for (longint n = 0; n < (64'd1 << job_log_n); n++) begin
        mem[c.src_addr+limb_bytes*j+8*n] = source_word(src_pattern, q);
      end
    end
    return c;
  endfunction

  function automatic logic [`FRS_KS_BC_W-1:0] pack(input conv_t c);
    logic [`FRS_KS_BC_W-1:0] word = '0;
    word[`FRS_KS_BC_S] = c.s;
    word[`FRS_KS_BC_T] = c.t;
    word[`FRS_KS_BC_SRC_LID] = c.src_lid;
    word[`FRS_KS_BC_TGT_LID] = c.tgt_lid;
    word[`FRS_KS_BC_SKIP_AT] = c.skip_at;
    word[`FRS_KS_BC_SKIP_LEN] = c.skip_len;
    word[`FRS_KS_BC_SRC_ADDR] = c.src_addr[39:0];
    word[`FRS_KS_BC_SRC_LIMB] = c.src_limb;
    word[`FRS_KS_BC_TGT_ADDR] = c.tgt_addr[39:0];
    word[`FRS_KS_BC_MAT_BASE] = c.mat_base;
    word[`FRS_KS_BC_WM_EN] = c.wm_en[0];
    word[`FRS_KS_BC_WM_CLIENT] = c.wm_client;
    word[`FRS_KS_BC_WM_COUNT] = c.wm_count;
    word[`FRS_KS_BC_STEP] = c.step;
    return word;
  endfunction

  // command stream
  int   cmd_gap_pct = 30;
  bit   abort_submit = 1'b0;
  logic cmd_took = 1'b0;

  always @(posedge clk) cmd_took <= cmd_valid && cmd_ready;

  task automatic submit(input conv_t c);
    int tiles = 1 << (c.log_n - 8);
    if (abort_submit) return;
    for (int tile = 0; tile < tiles; tile++) begin
      for (int j = 0; j < c.s; j++) rd_list.push_back('{c, tile, j});
      for (int k = 0; k < c.t; k++) wr_list.push_back('{c, tile, k});
    end
    while (!abort_submit && $urandom_range(99) < cmd_gap_pct) @(negedge clk);
    if (abort_submit) return;
    cmd_valid = 1'b1;
    cmd = pack(c);
    @(negedge clk);
    while (!cmd_took && !abort_submit) @(negedge clk);
    cmd_valid = 1'b0;
    cmd = 'x;
  endtask

  // read engine: commands in order, data after a latency, with gaps
  typedef struct {
    longint unsigned addr;
    int beat;
    longint ready_at;
  } burst_t;

  burst_t rd_active[$];
  int rd_ready_pct = 70;
  int rdata_pct = 70;
  int rd_latency_min = 4;
  int rd_latency_max = 60;
  bit rdata_pending = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !stop) begin
      if (bc_rd_valid && bc_rd_ready) begin
        if (rd_cmd_index >= rd_list.size()) begin
          fail("read command beyond the expected ones");
        end else begin
          automatic item_t item = rd_list[rd_cmd_index];
          automatic conv_t c = item.cmd;
          automatic longint unsigned limb_bytes = 64'd8 << c.log_n;
          automatic longint unsigned addr = c.src_addr + limb_bytes * item.index + 2048 * item.tile;
          automatic int lid = (c.src_lid + item.index) % LIDS;
          automatic logic [`FRS_KS_RC_W-1:0] want = '0;
          automatic burst_t burst;
          want[`FRS_KS_RC_ADDR] = addr[39:0];
          want[`FRS_KS_RC_BEATS] = 64;
          want[`FRS_KS_RC_Q] = lid_q[lid][35:0];
          want[`FRS_KS_RC_AREA] = `FRS_KS_AREA_SCRATCH;
          want[`FRS_KS_RC_LIMB] = c.src_limb + item.index;
          want[`FRS_KS_RC_STEP] = c.step;
          want[`FRS_KS_RC_WM_EN] = c.wm_en[0];
          want[`FRS_KS_RC_WM_CLIENT] = c.wm_client;
          want[`FRS_KS_RC_WM_COUNT] = c.wm_count;
          if (bc_rd_cmd !== want)
            fail($sformatf(
                 "command %0d tile %0d row %0d: read command %h, expected %h",
                 c.id,
                 item.tile,
                 item.index,
                 bc_rd_cmd,
                 want
                 ));
          burst.addr = bc_rd_cmd[`FRS_KS_RC_ADDR];
          burst.beat = 0;
          burst.ready_at = cycle + $urandom_range(rd_latency_max, rd_latency_min);
          rd_active.push_back(burst);
          rd_cmd_index++;
          rd_cmds_checked++;
        end
      end
      if (bc_rdata_valid && bc_rdata_ready) begin
        rdata_pending = 1'b0;
        rd_active[0].beat++;
        if (rd_active[0].beat == 64) void'(rd_active.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (stop || !rst_n) begin
      rd_active.delete();
      rdata_pending  = 1'b0;
      bc_rdata_valid = 1'b0;
      bc_rd_ready    = 1'b0;
    end else begin
      bc_rd_ready = ($urandom_range(99) < rd_ready_pct);
      if (!rdata_pending) begin
        if (rd_active.size() > 0 && rd_active[0].ready_at <= cycle && $urandom_range(
                99
            ) < rdata_pct) begin
          for (int m = 0; m < 4; m++) begin
            automatic longint unsigned addr = rd_active[0].addr + 32 * rd_active[0].beat + 8 * m;
            if (mem.exists(addr)) begin
              bc_rdata[64*m+:64] = mem[addr];
            end else begin
              fail($sformatf("read of %h, which holds no source word", addr));
              bc_rdata[64*m+:64] = '0;
            end
          end
          bc_rdata_valid = 1'b1;
          rdata_pending  = 1'b1;
        end else begin
          bc_rdata_valid = 1'b0;
          bc_rdata       = 'x;
        end
      end
    end
  end

  // write engine: commands and beats checked in order, beats against the
  // reference sums
  int wr_ready_pct = 70;
  int wdata_pct = 70;

  function automatic longint unsigned expected_word(input conv_t c, input int target,
                                                    input int tile, input int word);
    longint unsigned limb_bytes = 64'd8 << c.log_n;
    longint n = 256 * tile + word;
    frs_ks_bconv_ref_clear();
    for (int j = 0; j < c.s; j++) begin
      frs_ks_bconv_ref_add(mem[c.src_addr+limb_bytes*j+8*n], c.c[target*c.s+j]);
    end
    return frs_ks_bconv_ref_result(c.target_q[target]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && !stop) begin
      if (bc_wr_valid && bc_wr_ready) begin
        if (wr_cmd_index >= wr_list.size()) begin
          fail("write command beyond the expected ones");
        end else begin
          automatic item_t item = wr_list[wr_cmd_index];
          automatic conv_t c = item.cmd;
          automatic longint unsigned limb_bytes = 64'd8 << c.log_n;
          automatic longint unsigned addr = c.tgt_addr + limb_bytes * item.index + 2048 * item.tile;
          automatic logic [`FRS_KS_WC_W-1:0] want = '0;
          want[`FRS_KS_WC_ADDR]  = addr[39:0];
          want[`FRS_KS_WC_BEATS] = 64;
          want[`FRS_KS_WC_AREA]  = `FRS_KS_AREA_SCRATCH;
          want[`FRS_KS_WC_STEP]  = c.step;
          if (bc_wr_cmd !== want)
            fail($sformatf(
                 "command %0d tile %0d target %0d: write command %h, expected %h",
                 c.id,
                 item.tile,
                 item.index,
                 bc_wr_cmd,
                 want
                 ));
          wr_cmd_index++;
          wr_cmds_checked++;
        end
      end
      if (bc_wdata_valid && bc_wdata_ready) begin
        if (wr_beat_index >= wr_list.size()) begin
          fail("output beat beyond the expected ones");
        end else begin
          automatic item_t item = wr_list[wr_beat_index];
          automatic conv_t c = item.cmd;
          for (int m = 0; m < 4; m++) begin
            automatic
            longint unsigned
            want = expected_word(
                c, item.index, item.tile, 4 * wr_beat_count + m
            );
            if (bc_wdata[64*m+:64] !== want)
              fail($sformatf(
                   "command %0d (S %0d, T %0d) tile %0d target %0d (lid %0d, q %h) word %0d: %h, expected %h (source 0 %h, constant %h)",
                   c.id,
                   c.s,
                   c.t,
                   item.tile,
                   item.index,
                   c.target_lid[item.index],
                   c.target_q[item.index],
                   4 * wr_beat_count + m,
                   bc_wdata[64*m+:64],
                   want,
                   mem[c.src_addr+8*(256*item.tile+4*wr_beat_count+m)],
                   c.c[item.index*c.s]
                   ));
            words_checked++;
          end
          wr_beat_count++;
          if (wr_beat_count == 64) begin
            wr_beat_count = 0;
            wr_beat_index++;
          end
          beats_checked++;
          phase_beats++;
          if (first_beat < 0) first_beat = cycle;
          last_beat = cycle;
        end
      end
      if (conv_busy) busy_cycles++;
    end
  end

  always @(negedge clk) begin
    if (stop || !rst_n) begin
      bc_wr_ready    = 1'b0;
      bc_wdata_ready = 1'b0;
    end else begin
      bc_wr_ready    = ($urandom_range(99) < wr_ready_pct);
      bc_wdata_ready = ($urandom_range(99) < wdata_pct);
    end
  end

  // unit-level rules seen from outside
  logic   stop_seen = 1'b0;
  longint owed_beats = 0;

  always @(posedge clk) begin
    stop_seen <= stop;
    if (rst_n) begin
      if (stop && (bc_rd_valid || bc_wr_valid || bc_wdata_valid || cmd_ready || mat_rd_en))
        fail("request or ready while stopped");
      if (stop && stop_seen && !bconv_idle) fail("not idle in the second cycle of stop");
      if (!stop && bconv_idle && owed_beats > 0)
        fail($sformatf("idle with %0d output beats to come", owed_beats));
    end
    if (!rst_n || stop) begin
      owed_beats = 0;
    end else begin
      if (cmd_valid && cmd_ready) owed_beats += longint'(cmd[`FRS_KS_BC_T]) << (job_log_n - 2);
      if (bc_wdata_valid && bc_wdata_ready) owed_beats--;
    end
  end

  // stall settings
  task automatic set_stalls(input int pct);
    cmd_gap_pct  = pct;
    rd_ready_pct = 100 - pct;
    rdata_pct    = 100 - pct;
    wr_ready_pct = 100 - pct;
    wdata_pct    = 100 - pct;
  endtask

  task automatic clear_lists();
    rd_list.delete();
    wr_list.delete();
    rd_cmd_index  = 0;
    wr_cmd_index  = 0;
    wr_beat_index = 0;
    wr_beat_count = 0;
    next_row      = 0;
    mem.delete();
  endtask

  task automatic new_job(input int log_n, input int limb_mode);
    @(negedge clk);
    job_log_n = log_n[`FRS_KS_LOGN_W-1:0];
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    clear_lists();
    set_limbs(limb_mode);
    busy_cycles = 0;
    phase_beats = 0;
  endtask

  // last cycle with a transfer or a conversion beat at the ports
  longint last_move = 0;
  longint longest_quiet = 0;
  int quiet_cycles = -1;

  always @(posedge clk) begin
    if (conv_busy || (cmd_valid && cmd_ready) || (bc_rd_valid && bc_rd_ready)
        || (bc_rdata_valid && bc_rdata_ready) || (bc_wr_valid && bc_wr_ready)
        || (bc_wdata_valid && bc_wdata_ready))
      last_move <= cycle;
  end

  // wait for every expected transfer and for idle
  task automatic drain(input string what);
    longint start = cycle;
    longint quiet = 0;
    int bound = (quiet_cycles >= 0) ? quiet_cycles : 2 * rd_latency_max + QUIET_MIN;
    while ((wr_beat_index < wr_list.size() || wr_cmd_index < wr_list.size()
            || rd_cmd_index < rd_list.size() || rd_active.size() != 0 || !bconv_idle)
           && cycle - start < 4000000 && (bound == 0 || quiet <= bound)) begin
      @(negedge clk);
      quiet = cycle - ((last_move > start) ? last_move : start);
      if (quiet > longest_quiet) longest_quiet = quiet;
    end
    if (bound != 0 && quiet > bound) begin
      fail($sformatf("%s: nothing moved at the ports for %0d cycles", what, bound));
      $display("TEST FAILED");
      $finish;
    end
    if (wr_beat_index < wr_list.size() || wr_cmd_index < wr_list.size())
      fail($sformatf(
           "%s: %0d of %0d write commands and %0d of %0d targets of output",
           what,
           wr_cmd_index,
           wr_list.size(),
           wr_beat_index,
           wr_list.size()
           ));
    if (rd_cmd_index < rd_list.size())
      fail($sformatf("%s: %0d of %0d read commands", what, rd_cmd_index, rd_list.size()));
    if (!bconv_idle) fail($sformatf("%s: not idle", what));
    repeat (3) @(negedge clk);
    if (busy_cycles != phase_beats)
      fail($sformatf("%s: conv_busy in %0d cycles for %0d beats", what, busy_cycles, phase_beats));
    $display("%0d: %s done, %0d beats, %0d words checked", cycle, what, phase_beats, words_checked);
    busy_cycles = 0;
    phase_beats = 0;
  endtask

  // commands back to back, then a drain
  task automatic run_batch(input conv_t list[$], input string what);
    foreach (list[k]) submit(list[k]);
    drain(what);
    clear_lists();
  endtask

  // every S, and T at 1, S, random and the largest
  task automatic sweep();
    conv_t list[$];
    new_job(10, 4);
    set_stalls(25);
    for (int s = 1; s <= K_MAX; s++) begin
      int t_values[4] = '{1, s, $urandom_range(T_MAX, 1), T_MAX};
      list.delete();
      foreach (t_values[k]) begin
        list.push_back(make_conv(
                       s,
                       t_values[k],
                       $urandom_range(
                           LIDS - 1
                       ),
                       $urandom_range(
                           LIDS - 1
                       ),
                       0,
                       0,
                       $urandom_range(
                           3
                       ),
                       $urandom_range(
                           2)
                       ));
      end
      run_batch(list, $sformatf("sweep S %0d", s));
    end
  endtask

  // extreme moduli and values at the largest S and T
  task automatic edges();
    conv_t list[$];
    int patterns[5][2] = '{'{1, 1}, '{2, 1}, '{3, 2}, '{4, 0}, '{2, 0}};
    for (int mode = 1; mode <= 3; mode++) begin
      new_job(10, mode);
      set_stalls(20);
      foreach (patterns[k]) begin
        list.push_back(make_conv(
                       K_MAX,
                       (k == 0) ? T_MAX : $urandom_range(
                           T_MAX, 1
                       ),
                       $urandom_range(
                           LIDS - 1
                       ),
                       $urandom_range(
                           LIDS - 1
                       ),
                       0,
                       0,
                       patterns[k][0],
                       patterns[k][1]
                       ));
        if (k % 2 == 1 || k == 4) begin
          run_batch(list, $sformatf("edges, modulus mode %0d, patterns to %0d", mode, k));
          list.delete();
        end
      end
    end
  endtask

  // the commands of a job as the sequencer orders them, with the skip of
  // the digit's own limbs
  task automatic job_like(input int log_n, input int l, input int k, input int alpha);
    conv_t list[$];
    int dnum = (l + alpha - 1) / alpha;
    new_job(log_n, 4);
    set_stalls(20);
    for (int j = 0; j < dnum; j++) begin
      int lo = j * alpha;
      int cnt = (l - lo < alpha) ? l - lo : alpha;
      list.push_back(make_conv(cnt, k, lo, `FRS_KS_LID_P, 0, 0, 0, 0));
    end
    for (int j = 0; j < dnum; j++) begin
      int lo = j * alpha;
      int cnt = (l - lo < alpha) ? l - lo : alpha;
      if (l - cnt > 0) list.push_back(make_conv(cnt, l - cnt, lo, 0, lo, cnt, 3, 0));
    end
    // both ModDown conversions read one matrix block, as in the job
    list.push_back(make_conv(k, l, `FRS_KS_LID_P, 0, 0, 0, 0, 2));
    list.push_back(make_conv(k, l, `FRS_KS_LID_P, 0, 0, 0, 0, 2, list[list.size()-1]));
    run_batch(list, $sformatf("job L %0d K %0d alpha %0d", l, k, alpha));
  endtask

  // skips at every place, including before the first and after the last target
  task automatic skips();
    conv_t list[$];
    new_job(10, 0);
    set_stalls(30);
    for (int round = 0; round < 6; round++) begin
      int s = $urandom_range(K_MAX, 1);
      int t = $urandom_range(T_MAX - s + 1, 1);
      int at = (round == 0) ? 0 : ((round == 1) ? t : $urandom_range(t));
      list.push_back(
          make_conv(
          s, t, $urandom_range(LIDS - 1), $urandom_range(LIDS - 1), at, $urandom_range(15), 0, 0));
    end
    run_batch(list, "skips");
  endtask

  // output rate with nothing stalled: one beat a cycle when T >= S, and the
  // load rate of T/S beats a cycle otherwise
  task automatic rate(input int log_n);
    conv_t list[$];
    real measured;
    real floor;
    int s = K_MAX;
    int t = (T_MAX > K_MAX) ? T_MAX : K_MAX;
    for (int round = 0; round < 2; round++) begin
      new_job(log_n, 0);
      set_stalls(0);
      rd_latency_min = 200;
      rd_latency_max = 200;
      list.delete();
      if (round == 1) begin
        s = K_MAX;
        t = (K_MAX > 1) ? K_MAX / 2 : 1;
      end
      list.push_back(make_conv(s, t, 0, 0, 0, 0, 0, 0));
      list.push_back(make_conv(s, t, 0, 0, 0, 0, 0, 0));
      first_beat = -1;
      run_batch(list, $sformatf("rate S %0d T %0d", s, t));
      measured = real'(2 * t * (1 << log_n) / 4) / real'(last_beat - first_beat + 1);
      floor = (t >= s) ? 0.97 : 0.95 * real'(t) / real'(s);
      $display("rate S %0d T %0d logN %0d: %.3f beats a cycle, floor %.3f", s, t, log_n, measured,
               floor);
      if (measured < floor)
        fail($sformatf("rate %.3f at S %0d T %0d below %.3f", measured, s, t, floor));
    end
    rd_latency_min = 4;
    rd_latency_max = 60;
  endtask

  // stop after a number of cycles, or with after_beats set, that many beats
  // past the first output beat so that it lands inside a tile, then checked
  // commands
  task automatic stop_round(input int wait_cycles, input int restart, input int after_beats = 0);
    conv_t list[$];
    longint start;
    longint stop_cycle;
    new_job(10, 4);
    set_stalls(20);
    for (int k = 0; k < 3; k++) begin
      list.push_back(make_conv(
                     $urandom_range(
                         K_MAX, 1
                     ),
                     $urandom_range(
                         T_MAX, 1
                     ),
                     $urandom_range(
                         LIDS - 1
                     ),
                     $urandom_range(
                         LIDS - 1
                     ),
                     0,
                     0,
                     3,
                     2
                     ));
    end
    fork
      foreach (list[k]) submit(list[k]);
      begin
        start = cycle;
        if (after_beats == 0) begin
          repeat (wait_cycles) @(negedge clk);
        end else begin
          while (phase_beats < 1 + after_beats && cycle - start < 1000000) @(negedge clk);
          if (phase_beats != 1 + after_beats)
            fail($sformatf("stop meant for beat %0d of the first tile came at beat %0d",
                           1 + after_beats, phase_beats));
        end
        abort_submit = 1'b1;
        stop = 1'b1;
        stop_cycle = cycle;
        @(negedge clk);
        cmd_valid = 1'b0;
        repeat ($urandom_range(20, 1)) @(negedge clk);
        if (!bconv_idle) fail("not idle during stop");
        clear_lists();
        stop = 1'b0;
      end
    join
    $display("%0d: stopped after %0d cycles with %0d beats out", cycle, stop_cycle - start,
             phase_beats);
    abort_submit = 1'b0;
    clear_lists();
    busy_cycles = 0;
    phase_beats = 0;
    if (restart) begin
      new_job(10, 4);
    end
    list.delete();
    list.push_back(make_conv(
                   $urandom_range(
                       K_MAX, 1
                   ),
                   $urandom_range(
                       T_MAX, 1
                   ),
                   $urandom_range(
                       LIDS - 1
                   ),
                   $urandom_range(
                       LIDS - 1
                   ),
                   0,
                   0,
                   3,
                   2
                   ));
    list.push_back(make_conv(K_MAX, T_MAX, 0, 0, 0, 0, 3, 2));
    run_batch(list, "after stop");
  endtask

  // the largest ring of the build, so every tile count bit is used
  task automatic largest();
    conv_t list[$];
    new_job(LOG_N_MAX, 4);
    set_stalls(10);
    list.push_back(make_conv(K_MAX, 2, 3, 7, 1, 2, 3, 2));
    list.push_back(make_conv(1, 1, 0, 0, 0, 0, 1, 1));
    run_batch(list, $sformatf("logN %0d", LOG_N_MAX));
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($value$plusargs("quiet_cycles=%d", quiet_cycles));
    set_limbs(0);
    for (int k = 0; k < MAT_DEPTH; k++) mat_mem[k] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name == "all" || test_name == "sweep") sweep();
    if (test_name == "all" || test_name == "edges") edges();
    if (test_name == "all" || test_name == "skips") skips();
    if (test_name == "all" || test_name == "jobs") begin
      job_like(10, L_MAX, K_MAX, K_MAX);
      job_like((LOG_N_MAX > 10) ? 11 : 10, L_MAX, K_MAX, 1);
      job_like(10, 1, 1, 1);
      if (K_MAX > 2) job_like(10, L_MAX, K_MAX - 1, K_MAX / 2 + 1);
    end
    if (test_name == "all" || test_name == "stop") begin
      stop_round(40, 1);
      stop_round(0, 0, $urandom_range(63, 1));
      stop_round(0, 1, $urandom_range(63, 1));
      stop_round(0, 0, $urandom_range(63, 1));
    end
    if (test_name == "rate") rate(10);
    if (test_name == "rate_large") rate(LOG_N_MAX > 12 ? 12 : LOG_N_MAX);
    if (test_name == "largest") largest();

    $display(
        "bconv bench %s, LOG_N_MAX %0d, K_MAX %0d: %0d read and %0d write commands, %0d words checked",
        test_name, LOG_N_MAX, K_MAX, rd_cmds_checked, wr_cmds_checked, words_checked);
    $display("%0d cycles, longest quiet stretch %0d cycles", cycle, longest_quiet);
    if (errors == 0 && words_checked > 0 && rd_cmds_checked > 0 && wr_cmds_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
