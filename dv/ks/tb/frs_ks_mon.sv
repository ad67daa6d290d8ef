interface frs_ks_mon (
  input logic         clk,
  input logic         rst_n,
  input logic         arvalid,
  input logic         arready,
  input logic [39:0]  araddr,
  input logic [7:0]   arlen,
  input logic         rvalid,
  input logic         rready,
  input logic [255:0] rdata,
  input logic [1:0]   rresp,
  input logic         rlast,
  input logic         awvalid,
  input logic         awready,
  input logic [39:0]  awaddr,
  input logic [7:0]   awlen,
  input logic         wvalid,
  input logic         wready,
  input logic [255:0] wdata,
  input logic         wlast,
  input logic         bvalid,
  input logic         bready,
  input logic [1:0]   bresp,
  input logic         irq
);
  import frs_tb_pkg::tb_fail;
  import frs_tb_pkg::frs_mem_wr64;

  localparam int JOBS = 256;
  localparam int SCR_MAX = 24 * 32 + 2 * 8 + 2 * 24;
  localparam int LIMB_MAX = 32;
  localparam int RING = 4096;

  localparam int AREA_PARAM = 0;
  localparam int AREA_INPUT = 1;
  localparam int AREA_KEY = 2;
  localparam int AREA_SCRATCH = 3;
  localparam int AREA_OUTPUT = 4;
  localparam int AREA_NONE = 7;

  localparam int SCR_Y = 0;
  localparam int SCR_EP = 1;
  localparam int SCR_EQ = 2;
  localparam int SCR_W = 3;
  localparam int SCR_Z = 4;

  // A stop may take this many cycles to reach the engines.
  int unsigned stop_slack = 16;

  // the spec's limit of read beats in flight
  int unsigned rd_beat_limit = 256;

  // B latency drawn per burst in [b_lat_lo, b_lat_hi] when b_lat_hi is set
  int unsigned b_lat_lo;
  int unsigned b_lat_hi;

  // cycles of a job in each step of the sequencer, for reports only
  bit step_count_on;
  longint unsigned step_cycles[8];

  // jobs that reach memory, in the order they run
  int log_n[JOBS];
  int job_l[JOBS];
  int job_kl[JOBS];
  int job_k[JOBS];
  int job_alpha[JOBS];
  int job_dnum[JOBS];
  longint unsigned base[JOBS][5];
  longint unsigned bytes[JOBS][5];
  longint unsigned q_of[JOBS][LIMB_MAX];
  longint unsigned p_of[JOBS][8];
  bit known_traffic[JOBS];
  longint unsigned want_rd[JOBS];
  longint unsigned want_wr[JOBS];

  int pushed;
  int active;

  // per job results
  longint unsigned rd_beats[JOBS];
  longint unsigned prm_beats[JOBS];
  longint unsigned wr_beats[JOBS];
  longint unsigned b_beats[JOBS];
  longint unsigned ar_bursts[JOBS];
  longint unsigned aw_bursts[JOBS];
  longint unsigned first_cycle[JOBS];
  longint unsigned first_in_cycle[JOBS];
  longint unsigned first_aw_cycle[JOBS];
  longint unsigned last_cycle[JOBS];
  longint unsigned last_resp_cycle[JOBS];
  longint unsigned end_cycle[JOBS];
  bit err_seen[JOBS];
  bit err_channel[JOBS];
  logic [1:0] err_resp[JOBS];
  int err_area[JOBS];
  int err_step[JOBS];
  bit range_seen[JOBS];
  int range_area[JOBS];
  int range_limb[JOBS];
  int range_step[JOBS];
  longint unsigned stop_cycle[JOBS];
  longint unsigned stop_gap_max[JOBS];
  int late_requests[JOBS];
  longint unsigned step_first[JOBS][5];
  int max_step[JOBS];

  // scratch, input and output limbs of the active job
  int scr_aw_beats[SCR_MAX];
  int scr_b_beats[SCR_MAX];
  int scr_rd_beats[SCR_MAX];
  longint unsigned scr_next[SCR_MAX];
  // The two reads of a d or Y limb may interleave, each in address order.
  // The offsets their next bursts start at tell them apart.
  longint unsigned first_next[SCR_MAX];
  longint unsigned second_next[SCR_MAX];
  longint unsigned in_first_next[LIMB_MAX];
  longint unsigned in_second_next[LIMB_MAX];
  int out_aw_beats[2 * LIMB_MAX];
  longint unsigned out_next[2 * LIMB_MAX];
  bit prm_entry_seen[LIMB_MAX + 8];

  // a scratch word changed once the write burst that carries it is answered
  bit corrupt_armed;
  longint unsigned corrupt_addr;
  longint unsigned corrupt_value;
  longint unsigned corrupt_cycle;

  // whole run
  longint unsigned cycle;
  longint unsigned total_r;
  longint unsigned total_w;
  longint unsigned stray;
  longint unsigned rd_beats_out;
  longint unsigned rd_beats_out_max;
  int wr_bursts_out_max;
  longint unsigned scr_read_checks;

  typedef struct packed {
    longint unsigned addr;
    int beats;
    int area;
    int limb;
    int step;
    int job;
  } burst_t;

  burst_t ar_ring[RING];
  burst_t aw_ring[RING];
  int ar_head;
  int ar_tail;
  int aw_head;
  int aw_tail;
  int r_beat;
  int w_beat;
  int aw_shown;
  int w_bursts_started;
  bit ar_pending;
  bit aw_pending;
  logic irq_q;

  function automatic void clear_limbs();
    for (int s = 0; s < SCR_MAX; s++) begin
      scr_aw_beats[s] = 0;
      scr_b_beats[s] = 0;
      scr_rd_beats[s] = 0;
      scr_next[s] = 0;
    end
    for (int s = 0; s < SCR_MAX; s++) begin
      first_next[s] = 0;
      second_next[s] = 0;
    end
    for (int i = 0; i < LIMB_MAX; i++) begin
      in_first_next[i] = 0;
      in_second_next[i] = 0;
    end
    for (int i = 0; i < 2 * LIMB_MAX; i++) begin
      out_aw_beats[i] = 0;
      out_next[i] = 0;
    end
    for (int e = 0; e < LIMB_MAX + 8; e++)
      prm_entry_seen[e] = 0;
  endfunction

  function automatic void clear();
    pushed = 0;
    active = 0;
    ar_head = 0;
    ar_tail = 0;
    aw_head = 0;
    aw_tail = 0;
    r_beat = 0;
    w_beat = 0;
    aw_shown = 0;
    w_bursts_started = 0;
    ar_pending = 0;
    aw_pending = 0;
    rd_beats_out = 0;
    corrupt_armed = 0;
    // the totals count from the last reset, as the PERF counters do
    total_r = 0;
    total_w = 0;
    clear_limbs();
  endfunction

  function automatic longint unsigned limb_bytes(int j);
    return 64'd8 << log_n[j];
  endfunction

  function automatic longint unsigned quarter(int j);
    return (64'd1 << log_n[j]) / 4;
  endfunction

  // Beats of data that an OK job reads (parameters aside) and writes
  function automatic void set_want(int j);
    longint unsigned lq = quarter(j);
    longint unsigned l = longint'(job_l[j]);
    longint unsigned k = longint'(job_k[j]);
    longint unsigned dnum = longint'(job_dnum[j]);
    longint unsigned limbs;
    limbs = 2 * l + 2 * dnum * (l + k) + l + (dnum > 1 ? l : 0) + dnum * k + (dnum - 1) * l +
            2 * k + 2 * l;
    want_rd[j] = limbs * lq;
    want_wr[j] = (dnum * (l + k) + 2 * k + 4 * l) * lq;
  endfunction

  function automatic int push_job(int job_log_n, int l, int kl, int k, int alpha,
                                  longint unsigned in_addr, longint unsigned key_addr,
                                  longint unsigned prm_addr, longint unsigned scr_addr,
                                  longint unsigned out_addr, bit traffic_known);
    int j = pushed % JOBS;
    longint unsigned n = 64'd1 << job_log_n;
    log_n[j] = job_log_n;
    job_l[j] = l;
    job_kl[j] = kl;
    job_k[j] = k;
    job_alpha[j] = alpha;
    job_dnum[j] = (l + alpha - 1) / alpha;
    base[j][AREA_PARAM] = prm_addr;
    base[j][AREA_INPUT] = in_addr;
    base[j][AREA_KEY] = key_addr;
    base[j][AREA_SCRATCH] = scr_addr;
    base[j][AREA_OUTPUT] = out_addr;
    bytes[j][AREA_PARAM] = 16 * longint'(kl + k);
    bytes[j][AREA_INPUT] = 8 * n * longint'(l);
    bytes[j][AREA_KEY] = 16 * n * longint'(job_dnum[j]) * longint'(kl + k);
    bytes[j][AREA_SCRATCH] = 8 * n * longint'(job_dnum[j] * (l + k) + 2 * k + 2 * l);
    bytes[j][AREA_OUTPUT] = 16 * n * longint'(l);
    known_traffic[j] = traffic_known;
    set_want(j);
    rd_beats[j] = 0;
    prm_beats[j] = 0;
    wr_beats[j] = 0;
    b_beats[j] = 0;
    ar_bursts[j] = 0;
    aw_bursts[j] = 0;
    first_cycle[j] = 0;
    first_in_cycle[j] = 0;
    first_aw_cycle[j] = 0;
    last_cycle[j] = 0;
    last_resp_cycle[j] = 0;
    end_cycle[j] = 0;
    err_seen[j] = 0;
    err_channel[j] = 0;
    err_resp[j] = 0;
    err_area[j] = 0;
    err_step[j] = 0;
    range_seen[j] = 0;
    range_area[j] = 0;
    range_limb[j] = 0;
    range_step[j] = 0;
    stop_cycle[j] = 0;
    stop_gap_max[j] = 0;
    late_requests[j] = 0;
    max_step[j] = -1;
    for (int s = 0; s < 5; s++)
      step_first[j][s] = 0;
    for (int i = 0; i < LIMB_MAX; i++)
      q_of[j][i] = 0;
    for (int i = 0; i < 8; i++)
      p_of[j][i] = 0;
    if (pushed == active)
      clear_limbs();
    pushed++;
    return pushed - 1;
  endfunction

  function automatic void set_modulus(int job, int limb_id, longint unsigned modulus);
    int j = job % JOBS;
    if (limb_id < 24)
      q_of[j][limb_id] = modulus;
    else if (limb_id - 24 < 8)
      p_of[j][limb_id - 24] = modulus;
  endfunction

  function automatic bit running();
    return active < pushed;
  endfunction

  function automatic void advance(string why);
    if (!running())
      return;
    end_cycle[active % JOBS] = cycle;
    active++;
    clear_limbs();
  endfunction

  // the test saw the completion of a job whose traffic was not known
  function automatic void retire(int job);
    if (active == job && running())
      advance("retired");
  endfunction

  function automatic void note_abort(int job);
    int j = job % JOBS;
    if (stop_cycle[j] == 0)
      stop_cycle[j] = cycle;
  endfunction

  function automatic void arm_corrupt(longint unsigned addr, longint unsigned value);
    corrupt_armed = 1;
    corrupt_addr = addr;
    corrupt_value = value;
    corrupt_cycle = 0;
  endfunction

  // The parameter base is 32-byte aligned and an entry is 16 bytes, so the
  // beat that holds the last entry of an odd count may be read whole.
  function automatic int area_of(int j, longint unsigned lo, longint unsigned hi, bit is_write);
    for (int a = 0; a < 5; a++)
      if (lo >= base[j][a] &&
          hi <= base[j][a] + (a == AREA_PARAM ? (bytes[j][a] + 31) / 32 * 32 : bytes[j][a])) begin
        if (is_write && a != AREA_SCRATCH && a != AREA_OUTPUT)
          return AREA_NONE;
        if (!is_write && a == AREA_OUTPUT)
          return AREA_NONE;
        return a;
      end
    return AREA_NONE;
  endfunction

  // kind, digit or part, and target of a scratch limb, as in the spec's table
  function automatic int scr_kind(int j, int limb, output int part, output int target);
    int l = job_l[j];
    int k = job_k[j];
    int alpha = job_alpha[j];
    int dnum = job_dnum[j];
    int m = l + k - alpha;
    int e_end = dnum * (l + k);
    part = 0;
    target = 0;
    if (limb < l) begin
      target = limb;
      part = limb / alpha;
      return SCR_Y;
    end
    if (limb < e_end) begin
      int jd = (limb - l) / m;
      int r;
      int lo;
      int cnt;
      if (jd > dnum - 1)
        jd = dnum - 1;
      r = limb - l - jd * m;
      part = jd;
      if (r < k) begin
        target = r;
        return SCR_EP;
      end
      lo = jd * alpha;
      cnt = l - lo < alpha ? l - lo : alpha;
      r -= k;
      target = r < lo ? r : r + cnt;
      return SCR_EQ;
    end
    if (limb < e_end + 2 * k) begin
      part = (limb - e_end) / k;
      target = (limb - e_end) % k;
      return SCR_W;
    end
    part = (limb - e_end - 2 * k) / l;
    target = (limb - e_end - 2 * k) % l;
    return SCR_Z;
  endfunction

  function automatic longint unsigned modulus_of(int j, int area, int limb);
    int part;
    int target;
    int kind;
    int kk;
    case (area)
      AREA_INPUT: return limb < LIMB_MAX ? q_of[j][limb] : 0;
      AREA_KEY: begin
        kk = limb % (job_kl[j] + job_k[j]);
        if (kk >= job_kl[j])
          return p_of[j][kk - job_kl[j]];
        return kk < job_l[j] ? q_of[j][kk] : 0;
      end
      AREA_SCRATCH: begin
        kind = scr_kind(j, limb, part, target);
        if (kind == SCR_EP || kind == SCR_W)
          return p_of[j][target];
        return q_of[j][target];
      end
      default: return 0;
    endcase
  endfunction

  // Which of the two reads of a limb a burst at this offset continues: the
  // first while it has not reached the end, else the second.
  function automatic bit second_read(int j, bit is_input, int limb, longint unsigned offset,
                                     int beats, string what);
    longint unsigned size = 32 * longint'(beats);
    longint unsigned first = is_input ? in_first_next[limb] : first_next[limb];
    longint unsigned second = is_input ? in_second_next[limb] : second_next[limb];
    bit is_second = 1;
    if (offset == first && first < limb_bytes(j)) begin
      first += size;
      is_second = 0;
    end else if (offset == second && second < limb_bytes(j)) begin
      second += size;
    end else begin
      tb_fail($sformatf("%s read at offset %0d follows neither of its reads (at %0d and %0d)",
                        what, offset, first, second));
    end
    if (is_input) begin
      in_first_next[limb] = first;
      in_second_next[limb] = second;
    end else begin
      first_next[limb] = first;
      second_next[limb] = second;
    end
    return is_second;
  endfunction

  // the step that a read of this burst belongs to
  function automatic int read_step(int j, int area, int limb, longint unsigned offset,
                                   int beats);
    int part;
    int target;
    case (area)
      AREA_PARAM: return 0;
      AREA_INPUT:
        return second_read(j, 1'b1, limb, offset, beats, $sformatf("d_%0d", limb)) ? 4 : 1;
      AREA_KEY: return limb % (job_kl[j] + job_k[j]) >= job_kl[j] ? 2 : 4;
      AREA_SCRATCH: begin
        case (scr_kind(j, limb, part, target))
          SCR_Y:
            return second_read(j, 1'b0, limb, offset, beats, $sformatf("Y_%0d", limb)) ? 2 : 1;
          SCR_EP: return 2;
          SCR_W: return 3;
          default: return 4;
        endcase
      end
      default: return 0;
    endcase
  endfunction

  function automatic int write_step(int j, int area, int limb);
    int part;
    int target;
    if (area == AREA_OUTPUT)
      return 4;
    case (scr_kind(j, limb, part, target))
      SCR_Y, SCR_EP: return 1;
      SCR_EQ, SCR_W: return 2;
      SCR_Z: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic void note_step(int j, int step);
    if (step_first[j][step] == 0)
      step_first[j][step] = cycle;
    if (step > max_step[j])
      max_step[j] = step;
  endfunction

  function automatic void record_error(int j, bit channel, logic [1:0] resp, int area, int step);
    if (err_seen[j])
      return;
    err_seen[j] = 1;
    err_channel[j] = channel;
    err_resp[j] = resp;
    err_area[j] = area;
    err_step[j] = step;
    if (stop_cycle[j] == 0)
      stop_cycle[j] = cycle;
  endfunction

  function automatic void check_late(int j, string channel, longint unsigned addr);
    if (stop_cycle[j] != 0) begin
      if (cycle - stop_cycle[j] > stop_gap_max[j])
        stop_gap_max[j] = cycle - stop_cycle[j];
      if (cycle > stop_cycle[j] + stop_slack) begin
        late_requests[j]++;
        tb_fail($sformatf("%s request at %h presented %0d cycles after the job was stopped",
                          channel, addr, cycle - stop_cycle[j]));
      end
    end
  endfunction

  function automatic void finish_if_done();
    int j;
    if (!running())
      return;
    j = active % JOBS;
    if (known_traffic[j] && rd_beats[j] == want_rd[j] && b_beats[j] == want_wr[j] &&
        !err_seen[j] && !range_seen[j] && aw_head == aw_tail && ar_head == ar_tail)
      advance("done");
  endfunction

  // A request outside the running job's areas and inside a later job's ends
  // a running job whose traffic is not known. Jobs passed over made no access.
  function automatic void follow(longint unsigned lo, longint unsigned hi, bit is_write);
    int j = active % JOBS;
    if (!running() || known_traffic[j] || area_of(j, lo, hi, is_write) != AREA_NONE)
      return;
    for (int k = active + 1; k < pushed; k++) begin
      if (area_of(k % JOBS, lo, hi, is_write) != AREA_NONE) begin
        if (ar_head != ar_tail || aw_head != aw_tail)
          tb_fail($sformatf("%s at %h of a later job with %0d read and %0d write bursts of the running job outstanding",
                            is_write ? "AW" : "AR", lo, ar_tail - ar_head, aw_tail - aw_head));
        while (active < k)
          advance("followed");
        return;
      end
      if (known_traffic[k % JOBS])
        return;
    end
  endfunction

  always @(posedge clk) begin : watch
    burst_t burst;
    int j;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned modulus;
    int area;
    int limb;
    int part;
    int target;

    cycle++;
    if (!rst_n) begin
      ar_head = 0;
      ar_tail = 0;
      aw_head = 0;
      aw_tail = 0;
      r_beat = 0;
      w_beat = 0;
      aw_shown = 0;
      w_bursts_started = 0;
      ar_pending = 0;
      aw_pending = 0;
      rd_beats_out = 0;
    end else begin
      if (arvalid && !ar_pending)
        follow(64'(araddr), 64'(araddr) + 32 * (64'(arlen) + 1), 1'b0);
      if (awvalid && !aw_pending)
        follow(64'(awaddr), 64'(awaddr) + 32 * (64'(awlen) + 1), 1'b1);
      j = active % JOBS;

      // new read request
      if (arvalid && !ar_pending) begin
        if (!running()) begin
          stray++;
          tb_fail($sformatf("AR at %h with no job running", araddr));
        end else begin
          check_late(j, "AR", 64'(araddr));
          if (first_cycle[j] == 0)
            first_cycle[j] = cycle;
          if (first_in_cycle[j] == 0 &&
              area_of(j, 64'(araddr), 64'(araddr) + 32, 1'b0) == AREA_INPUT)
            first_in_cycle[j] = cycle;
        end
      end
      ar_pending = arvalid && !arready;

      // read address taken
      if (arvalid && arready) begin
        lo = 64'(araddr);
        hi = lo + 32 * (64'(arlen) + 1);
        burst.addr = lo;
        burst.beats = int'(arlen) + 1;
        burst.area = AREA_NONE;
        burst.limb = 0;
        burst.step = 0;
        burst.job = active;
        rd_beats_out += 64'(burst.beats);
        if (rd_beats_out > rd_beats_out_max)
          rd_beats_out_max = rd_beats_out;
        if (rd_beats_out > rd_beat_limit)
          tb_fail($sformatf("%0d read beats in flight after the AR at %h", rd_beats_out, araddr));
        if (running()) begin
          area = area_of(j, lo, hi, 1'b0);
          burst.area = area;
          ar_bursts[j]++;
          if (area == AREA_NONE) begin
            tb_fail($sformatf("AR [%h, %h) is outside the job's parameter, input, key and scratch areas (parameters [%h, %h))",
                              lo, hi, base[j][AREA_PARAM], base[j][AREA_PARAM] + bytes[j][AREA_PARAM]));
          end else if (area != AREA_PARAM) begin
            limb = int'((lo - base[j][area]) / limb_bytes(j));
            if ((hi - 1 - base[j][area]) / limb_bytes(j) != longint'(limb))
              tb_fail($sformatf("AR [%h, %h) crosses a limb", lo, hi));
            burst.limb = limb;
            if (area == AREA_KEY && limb % (job_kl[j] + job_k[j]) >= job_l[j] &&
                limb % (job_kl[j] + job_k[j]) < job_kl[j])
              tb_fail($sformatf("AR at %h reads key limb %0d of an unused Q limb", lo, limb));
            if (area == AREA_SCRATCH) begin
              scr_read_checks++;
              if (scr_b_beats[limb] != int'(quarter(j)))
                tb_fail($sformatf("AR at %h reads scratch limb %0d with %0d of its %0d beats written and answered (%0d issued)",
                                  lo, limb, scr_b_beats[limb], quarter(j), scr_aw_beats[limb]));
            end
            burst.step = read_step(j, area, limb,
                                   lo - base[j][area] - longint'(limb) * limb_bytes(j),
                                   burst.beats);
            if (area == AREA_SCRATCH)
              scr_rd_beats[limb] += burst.beats;
            note_step(j, burst.step);
          end
        end
        ar_ring[ar_tail % RING] = burst;
        ar_tail++;
      end

      // read data taken
      if (rvalid && rready) begin
        total_r++;
        if (ar_head == ar_tail) begin
          tb_fail("R beat with no read burst outstanding");
        end else begin
          burst = ar_ring[ar_head % RING];
          if (rd_beats_out > 0)
            rd_beats_out--;
          if (running() && burst.job == active) begin
            if (burst.area == AREA_PARAM) begin
              prm_beats[j]++;
              lo = burst.addr + 32 * longint'(r_beat);
              for (int half = 0; half < 2; half++)
                if (lo + 16 * half >= base[j][AREA_PARAM] &&
                    lo + 16 * half < base[j][AREA_PARAM] + bytes[j][AREA_PARAM])
                  prm_entry_seen[int'((lo + 16 * half - base[j][AREA_PARAM]) / 16)] = 1;
            end else if (burst.area != AREA_NONE) begin
              rd_beats[j]++;
            end
            if (rresp != 2'd0)
              record_error(j, 1'b0, rresp, burst.area, burst.step);
            if (burst.area == AREA_INPUT || burst.area == AREA_KEY ||
                burst.area == AREA_SCRATCH) begin
              modulus = modulus_of(j, burst.area, burst.limb);
              for (int w = 0; w < 4; w++)
                if (rdata[64*w +: 64] >= modulus && !range_seen[j]) begin
                  range_seen[j] = 1;
                  range_area[j] = burst.area;
                  range_limb[j] = burst.limb;
                  range_step[j] = burst.step;
                  if (stop_cycle[j] == 0)
                    stop_cycle[j] = cycle;
                end
            end
            last_cycle[j] = cycle;
            last_resp_cycle[j] = cycle;
          end
          if (rlast !== (r_beat == burst.beats - 1))
            tb_fail($sformatf("RLAST %b on beat %0d of %0d", rlast, r_beat, burst.beats));
          if (r_beat == burst.beats - 1) begin
            ar_head++;
            r_beat = 0;
          end else begin
            r_beat++;
          end
        end
      end

      // new write request
      if (awvalid && !aw_pending) begin
        aw_shown++;
        if (!running()) begin
          stray++;
          tb_fail($sformatf("AW at %h with no job running", awaddr));
        end else begin
          check_late(j, "AW", 64'(awaddr));
          if (first_cycle[j] == 0)
            first_cycle[j] = cycle;
        end
      end
      aw_pending = awvalid && !awready;

      // write address taken
      if (awvalid && awready) begin
        lo = 64'(awaddr);
        hi = lo + 32 * (64'(awlen) + 1);
        burst.addr = lo;
        burst.beats = int'(awlen) + 1;
        burst.area = AREA_NONE;
        burst.limb = 0;
        burst.step = 0;
        burst.job = active;
        if (running()) begin
          area = area_of(j, lo, hi, 1'b1);
          burst.area = area;
          aw_bursts[j]++;
          if (first_aw_cycle[j] == 0)
            first_aw_cycle[j] = cycle;
          for (int e = 0; e < job_l[j] + job_k[j]; e++)
            if (!prm_entry_seen[e < job_l[j] ? e : job_kl[j] + e - job_l[j]]) begin
              tb_fail($sformatf("AW at %h before parameter entry %0d was read", awaddr,
                                e < job_l[j] ? e : job_kl[j] + e - job_l[j]));
              break;
            end
          if (area == AREA_NONE) begin
            tb_fail($sformatf("AW [%h, %h) is outside the job's output and scratch areas", lo,
                              hi));
          end else begin
            limb = int'((lo - base[j][area]) / limb_bytes(j));
            burst.limb = limb;
            if ((hi - 1 - base[j][area]) / limb_bytes(j) != longint'(limb))
              tb_fail($sformatf("AW [%h, %h) crosses a limb", lo, hi));
            if (area == AREA_SCRATCH) begin
              if (scr_rd_beats[limb] != 0)
                tb_fail($sformatf("AW at %h writes scratch limb %0d after it was read", lo, limb));
              if (lo != base[j][area] + longint'(limb) * limb_bytes(j) + scr_next[limb])
                tb_fail($sformatf("AW at %h is not the next beat of scratch limb %0d (offset %0d)",
                                  lo, limb, scr_next[limb]));
              scr_next[limb] += hi - lo;
              scr_aw_beats[limb] += burst.beats;
              if (scr_aw_beats[limb] > int'(quarter(j)))
                tb_fail($sformatf("scratch limb %0d written more than once", limb));
            end else begin
              if (lo != base[j][area] + longint'(limb) * limb_bytes(j) + out_next[limb])
                tb_fail($sformatf("AW at %h is not the next beat of output limb %0d", lo, limb));
              out_next[limb] += hi - lo;
              out_aw_beats[limb] += burst.beats;
              if (out_aw_beats[limb] > int'(quarter(j)))
                tb_fail($sformatf("output limb %0d written more than once", limb));
            end
            burst.step = write_step(j, area, limb);
            note_step(j, burst.step);
          end
        end
        aw_ring[aw_tail % RING] = burst;
        aw_tail++;
        if (aw_tail - aw_head > wr_bursts_out_max)
          wr_bursts_out_max = aw_tail - aw_head;
      end

      // write data: never ahead of its address, bits 63:36 of every word zero
      if (wvalid) begin
        if (w_beat == 0 && aw_shown <= w_bursts_started)
          tb_fail("W beat presented before the AWVALID of its burst");
        for (int w = 0; w < 4; w++)
          if (wdata[64*w+36 +: 28] != '0)
            tb_fail($sformatf("W beat word %0d is %h, bits 63:36 set", w, wdata[64*w +: 64]));
      end
      if (wvalid && wready) begin
        total_w++;
        if (running())
          wr_beats[j]++;
        if (w_beat == 0)
          w_bursts_started++;
        if (wlast)
          w_beat = 0;
        else
          w_beat++;
      end

      // write response taken, in the order of the addresses
      if (bvalid && bready) begin
        if (aw_head == aw_tail) begin
          tb_fail("B response with no write outstanding");
        end else begin
          burst = aw_ring[aw_head % RING];
          aw_head++;
          if (running() && burst.job == active) begin
            b_beats[j] += 64'(burst.beats);
            if (burst.area == AREA_SCRATCH)
              scr_b_beats[burst.limb] += burst.beats;
            if (bresp != 2'd0)
              record_error(j, 1'b1, bresp, burst.area, burst.step);
            last_cycle[j] = cycle;
            last_resp_cycle[j] = cycle;
          end
          if (corrupt_armed && corrupt_addr >= burst.addr &&
              corrupt_addr < burst.addr + 32 * longint'(burst.beats)) begin
            frs_mem_wr64(corrupt_addr, corrupt_value);
            corrupt_armed = 0;
            corrupt_cycle = cycle;
            $display("%0d: scratch word at %h set to %h after its write was answered", cycle,
                     corrupt_addr, corrupt_value);
          end
        end
      end

      finish_if_done();

      // With IRQ_ENABLE set and no entry unread, irq rises just after the
      // entry is written, before the next job can read. A job whose traffic
      // is not known ends there.
      if (irq === 1'b1 && irq_q !== 1'b1 && running() && !known_traffic[active % JOBS])
        advance("irq");
    end
    irq_q = irq;
  end

endinterface
