interface frs_ntt_mon (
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

  localparam int JOBS = 256;

  // set by the testbench to the block's lane count
  int num_lanes = 16;

  // A stop may take this many cycles to reach the engines. Bursts presented
  // later than this after an error or an abort are reported.
  int unsigned stop_slack = 16;

  // Set by a test that queues jobs behind failing ones. A request in the areas
  // of a later job then ends a running job whose traffic is not known, since
  // irq cannot mark its end while older entries are unread.
  bit follow_areas;

  typedef enum int {
    AREA_NONE,
    AREA_PRM,
    AREA_SRC,
    AREA_DST,
    AREA_SCR
  } area_e;

  // jobs that reach memory, in the order they run
  bit inverse[JOBS];
  int log_n[JOBS];
  int limbs[JOBS];
  longint unsigned src[JOBS];
  longint unsigned dst[JOBS];
  longint unsigned scr[JOBS];
  longint unsigned prm[JOBS];
  // traffic of a job that completes OK or PARAM is known, so the monitor moves
  // to the next job by itself; others are retired by the test
  bit known_traffic[JOBS];
  longint unsigned want_r[JOBS];
  longint unsigned want_b[JOBS];

  int pushed;
  int active;

  // per job results
  longint unsigned r_beats[JOBS];
  longint unsigned w_beats[JOBS];
  longint unsigned aw_bursts[JOBS];
  longint unsigned ar_bursts[JOBS];
  longint unsigned b_done[JOBS];
  longint unsigned prm_beats[JOBS];
  longint unsigned first_cycle[JOBS];
  longint unsigned last_cycle[JOBS];
  bit err_seen[JOBS];
  bit err_channel[JOBS];
  logic [1:0] err_resp[JOBS];
  int err_limb[JOBS];
  int err_phase[JOBS];
  longint unsigned stop_cycle[JOBS];
  int late_bursts[JOBS];

  // moduli of the active job, from its parameter beats
  longint unsigned q_of[64];

  // scratch bookkeeping of the active job
  longint unsigned scr_aw;
  longint unsigned scr_b;
  longint unsigned scr_r;

  // pass-2 read rate per limb of the measured job
  longint unsigned p2_first[64];
  longint unsigned p2_last[64];
  longint unsigned p2_beats[64];

  // whole run
  longint unsigned cycle;
  longint unsigned total_r;
  longint unsigned total_w;
  longint unsigned rd_beats_out;
  longint unsigned rd_beats_out_max;
  longint unsigned wr_beats_out;
  longint unsigned wr_beats_out_max;
  longint unsigned stray;

  typedef struct packed {
    longint unsigned addr;
    int beats;
    int limb;
    int phase;
    area_e area;
  } burst_t;

  // bursts awaiting their data or response, oldest at the head
  localparam int RING = 4096;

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
    wr_beats_out = 0;
    follow_areas = 0;
    // the totals count from the last reset, as the PERF counters do
    total_r = 0;
    total_w = 0;
    start_job_state();
  endfunction

  // the pass-2 figures stay until the next call, past the end of the job
  function automatic void clear_measures();
    rd_beats_out_max = 0;
    wr_beats_out_max = 0;
    for (int l = 0; l < 64; l++) begin
      p2_first[l] = 0;
      p2_last[l] = 0;
      p2_beats[l] = 0;
    end
  endfunction

  function automatic void start_job_state();
    scr_aw = 0;
    scr_b = 0;
    scr_r = 0;
  endfunction

  function automatic int push_job(bit is_inverse, int job_log_n, int job_limbs,
                                  longint unsigned job_src, longint unsigned job_dst,
                                  longint unsigned job_scr, longint unsigned job_prm,
                                  bit traffic_known, bit param_only);
    int j = pushed % JOBS;
    longint unsigned prm_total = longint'((job_limbs + 1) / 2);
    longint unsigned seg = (64'd1 << job_log_n) / num_lanes;
    inverse[j] = is_inverse;
    log_n[j] = job_log_n;
    limbs[j] = job_limbs;
    src[j] = job_src;
    dst[j] = job_dst;
    scr[j] = job_scr;
    prm[j] = job_prm;
    known_traffic[j] = traffic_known;
    want_r[j] = param_only ? prm_total : prm_total + 2 * longint'(job_limbs) * seg * (num_lanes / 4);
    want_b[j] = param_only ? 0 : 2 * longint'(job_limbs) * seg;
    r_beats[j] = 0;
    w_beats[j] = 0;
    aw_bursts[j] = 0;
    ar_bursts[j] = 0;
    b_done[j] = 0;
    prm_beats[j] = 0;
    first_cycle[j] = 0;
    last_cycle[j] = 0;
    err_seen[j] = 0;
    err_channel[j] = 0;
    err_resp[j] = 0;
    err_limb[j] = 0;
    err_phase[j] = 0;
    stop_cycle[j] = 0;
    late_bursts[j] = 0;
    pushed++;
    return pushed - 1;
  endfunction

  // the test saw the completion of a job whose traffic was not known
  function automatic void retire(int job);
    if (active == job && active < pushed) begin
      active++;
      start_job_state();
    end
  endfunction

  function automatic void note_abort(int job);
    int j = job % JOBS;
    if (stop_cycle[j] == 0)
      stop_cycle[j] = cycle;
  endfunction

  function automatic bit running();
    return active < pushed;
  endfunction

  function automatic longint unsigned seg_count(int j);
    return (64'd1 << log_n[j]) / num_lanes;
  endfunction

  function automatic area_e area_of(int j, longint unsigned lo, longint unsigned hi,
                                    bit is_write);
    longint unsigned limb_bytes = 64'd8 << log_n[j];
    longint unsigned data_bytes = limb_bytes * longint'(limbs[j]);
    if (!is_write && lo >= prm[j] && hi <= prm[j] + 16 * longint'(limbs[j]) + 16)
      return AREA_PRM;
    if (!is_write && lo >= src[j] && hi <= src[j] + data_bytes)
      return AREA_SRC;
    if (is_write && lo >= dst[j] && hi <= dst[j] + data_bytes)
      return AREA_DST;
    if (lo >= scr[j] && hi <= scr[j] + limb_bytes)
      return AREA_SCR;
    return AREA_NONE;
  endfunction

  function automatic void record_error(int j, bit channel, logic [1:0] resp, int limb, int phase);
    if (err_seen[j])
      return;
    err_seen[j] = 1;
    err_channel[j] = channel;
    err_resp[j] = resp;
    err_limb[j] = limb;
    err_phase[j] = phase;
    if (stop_cycle[j] == 0)
      stop_cycle[j] = cycle;
  endfunction

  function automatic void finish_if_done();
    int j;
    if (!running())
      return;
    j = active % JOBS;
    if (known_traffic[j] && r_beats[j] == want_r[j] && b_done[j] == want_b[j] && !err_seen[j] &&
        aw_head == aw_tail) begin
      active++;
      start_job_state();
    end
  endfunction

  // jobs passed over made no access, which only an unknown job may do
  function automatic void follow(longint unsigned lo, longint unsigned hi, bit is_write);
    int j = active % JOBS;
    if (!follow_areas || !running() || known_traffic[j] ||
        area_of(j, lo, hi, is_write) != AREA_NONE)
      return;
    for (int k = active + 1; k < pushed; k++) begin
      if (area_of(k % JOBS, lo, hi, is_write) != AREA_NONE) begin
        if (ar_head != ar_tail || aw_head != aw_tail)
          tb_fail($sformatf("%s at %h of a later job with %0d read and %0d write bursts of the running job outstanding",
                            is_write ? "AW" : "AR", lo, ar_tail - ar_head, aw_tail - aw_head));
        active = k;
        start_job_state();
        return;
      end
      if (known_traffic[k % JOBS])
        return;
    end
  endfunction

  function automatic void check_late(int j, string channel, longint unsigned addr);
    if (stop_cycle[j] != 0 && cycle > stop_cycle[j] + stop_slack) begin
      late_bursts[j]++;
      tb_fail($sformatf("%s burst at %h presented %0d cycles after the job was stopped", channel,
                        addr, cycle - stop_cycle[j]));
    end
  endfunction

  always @(posedge clk) begin : watch
    burst_t burst;
    int j;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned seg;
    int limb;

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
      wr_beats_out = 0;
    end else begin
      if (arvalid && !ar_pending)
        follow(64'(araddr), 64'(araddr) + 32 * (64'(arlen) + 1), 1'b0);
      if (awvalid && !aw_pending)
        follow(64'(awaddr), 64'(awaddr) + 32 * (64'(awlen) + 1), 1'b1);
      j = active % JOBS;
      seg = running() ? seg_count(j) : 1;

      // new read request
      if (arvalid && !ar_pending) begin
        lo = 64'(araddr);
        hi = lo + 32 * (64'(arlen) + 1);
        if (!running()) begin
          stray++;
          tb_fail($sformatf("AR at %h with no job running", araddr));
        end else begin
          check_late(j, "AR", lo);
          if (first_cycle[j] == 0)
            first_cycle[j] = cycle;
          if (area_of(j, lo, hi, 0) == AREA_SCR) begin
            limb = int'(scr_aw / seg) - 1;
            if (limb >= 0 && limb < 64 && p2_first[limb] == 0)
              p2_first[limb] = cycle;
          end
        end
      end
      ar_pending = arvalid && !arready;

      // read address taken
      if (arvalid && arready && running()) begin
        lo = 64'(araddr);
        hi = lo + 32 * (64'(arlen) + 1);
        burst.addr = lo;
        burst.beats = int'(arlen) + 1;
        burst.area = area_of(j, lo, hi, 0);
        burst.limb = 0;
        burst.phase = 0;
        ar_bursts[j]++;
        rd_beats_out += 64'(burst.beats);
        if (rd_beats_out > rd_beats_out_max)
          rd_beats_out_max = rd_beats_out;
        case (burst.area)
          AREA_PRM: begin
            if (lo < prm[j] - (prm[j] % 32) || lo >= prm[j] + 16 * longint'(limbs[j]))
              tb_fail($sformatf("parameter read at %h outside the array", araddr));
          end
          AREA_SRC: begin
            burst.limb = int'((lo - src[j]) / (64'd8 << log_n[j]));
            burst.phase = 1;
          end
          AREA_SCR: begin
            burst.limb = int'(scr_aw / seg) - 1;
            burst.phase = 2;
            if (scr_aw == 0 || scr_aw % seg != 0 || scr_b != scr_aw)
              tb_fail($sformatf("scratch read at %h with %0d of %0d scratch writes answered",
                                araddr, scr_b, scr_aw));
          end
          default:
            tb_fail($sformatf("AR [%h, %h) is outside the job's source, scratch and parameters",
                              lo, hi));
        endcase
        if (burst.area == AREA_SRC || burst.area == AREA_SCR)
          if (burst.beats != (num_lanes / 4) || lo % (8 * num_lanes) != 0)
            tb_fail($sformatf("data read at %h of %0d beats is not one segment", araddr,
                              burst.beats));
        ar_ring[ar_tail % RING] = burst;
        ar_tail++;
      end else if (arvalid && arready) begin
        burst.addr = 64'(araddr);
        burst.beats = int'(arlen) + 1;
        burst.limb = 0;
        burst.phase = 0;
        burst.area = AREA_NONE;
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
          if (running()) begin
            r_beats[j]++;
            if (burst.area == AREA_PRM)
              prm_beats[j]++;
            if (burst.area == AREA_SCR) begin
              scr_r++;
              if (burst.limb >= 0 && burst.limb < 64) begin
                p2_beats[burst.limb]++;
                p2_last[burst.limb] = cycle;
              end
            end
            if (rresp != 2'd0)
              record_error(j, 1'b0, rresp, burst.limb, burst.phase);
            if (burst.area == AREA_PRM) begin
              limb = int'((burst.addr - prm[j]) / 16) + 2 * r_beat;
              for (int w = 0; w < 4; w += 2)
                if (limb + w / 2 >= 0 && limb + w / 2 < 64)
                  q_of[limb + w / 2] = rdata[64*w +: 64];
            end else if (burst.phase != 0 && burst.limb >= 0 && burst.limb < 64 && stop_cycle[j] == 0)
              for (int w = 0; w < 4; w++)
                if (rdata[64*w +: 64] >= q_of[burst.limb])
                  stop_cycle[j] = cycle;
            last_cycle[j] = cycle;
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
        burst.limb = 0;
        burst.phase = 0;
        burst.area = AREA_NONE;
        if (running()) begin
          burst.area = area_of(j, lo, hi, 1);
          aw_bursts[j]++;
          if (prm_beats[j] < longint'((limbs[j] + 1) / 2))
            tb_fail($sformatf("write at %h before the parameter array was read", awaddr));
          case (burst.area)
            AREA_DST: begin
              burst.limb = int'((lo - dst[j]) / (64'd8 << log_n[j]));
              burst.phase = 2;
            end
            AREA_SCR: begin
              burst.limb = int'(scr_aw / seg);
              burst.phase = 1;
              if (scr_r < longint'(burst.limb) * seg * (num_lanes / 4))
                tb_fail($sformatf("scratch write at %h of limb %0d with %0d of its %0d pass-2 beats read",
                                  awaddr, burst.limb, scr_r, longint'(burst.limb) * seg * (num_lanes / 4)));
              scr_aw++;
            end
            default:
              tb_fail($sformatf("AW [%h, %h) is outside the job's destination and scratch", lo, hi));
          endcase
          if (burst.beats != (num_lanes / 4) || lo % (8 * num_lanes) != 0)
            tb_fail($sformatf("write at %h of %0d beats is not one segment", awaddr, burst.beats));
        end
        wr_beats_out += 64'(burst.beats);
        if (wr_beats_out > wr_beats_out_max)
          wr_beats_out_max = wr_beats_out;
        aw_ring[aw_tail % RING] = burst;
        aw_tail++;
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
          w_beats[j]++;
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
          if (wr_beats_out >= 64'(burst.beats))
            wr_beats_out -= 64'(burst.beats);
          if (running()) begin
            b_done[j]++;
            if (burst.area == AREA_SCR)
              scr_b++;
            if (bresp != 2'd0)
              record_error(j, 1'b1, bresp, burst.limb, burst.phase);
            last_cycle[j] = cycle;
          end
        end
      end

      finish_if_done();

      // With IRQ_ENABLE set and no entry unread, irq rises just after the
      // entry is written, before the next job can read. A job whose traffic
      // is not known ends there.
      if (irq === 1'b1 && irq_q !== 1'b1 && running() && !known_traffic[active % JOBS]) begin
        active++;
        start_job_state();
      end
    end
    irq_q = irq;
  end

endinterface
