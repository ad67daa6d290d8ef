  // snapshots and release of the memory model's backing store
  import "DPI-C" function int frs_mem_snap_take();
  import "DPI-C" function void frs_mem_snap_free(input int handle);
  import "DPI-C" function int frs_mem_snap_exclude(input int handle, input longint unsigned addr,
                                                   input longint unsigned bytes);
  import "DPI-C" function int frs_mem_snap_diff(input int handle, input int reports);
  import "DPI-C" function void frs_mem_forget(input longint unsigned addr,
                                              input longint unsigned bytes);

  // cards of the failure deck
  localparam int CARD_PARAM = 0;
  localparam int CARD_BAD = 1;
  localparam int CARD_RANGE_SOURCE = 2;
  localparam int CARD_RANGE_SCRATCH = 3;
  localparam int CARD_BUS = 4;
  localparam int CARD_ABORT = 5;
  localparam int CARD_ABORT_EARLY = 6;
  localparam int CARD_ABORT_SAME_TAG = 7;
  localparam int CARD_ABORT_PARAM = 8;

  // places of an injected bus error
  localparam int BUS_R_PARAM = 0;
  localparam int BUS_R_SOURCE = 1;
  localparam int BUS_R_SCRATCH = 2;
  localparam int BUS_B_SCRATCH = 3;
  localparam int BUS_B_DEST = 4;

  class frs_ntt_stream_entry;
    frs_ntt_job job;
    string kind;
    int seq;
    bit good_source;
    bit bad;
    frs_ntt_stream_entry source;
    int readers;
    bit popped;
    bit released;

    // areas the test wrote, in the shape they were allocated
    longint unsigned own_addr[$];
    longint unsigned own_bytes[$];

    int snapshot = -1;
    int oldest_live;

    bit abort_planned;
    bit abort_written;
    bit abort_early;
    longint unsigned abort_beats;
    bit either_aborted;
    frs_ntt_stream_entry same_tag;

    int bus_place = -1;
    int bus_limb;
    longint unsigned bus_addr;
    logic [1:0] bus_resp;

    int corrupt_limb = -1;
    int corrupt_word;
    longint unsigned corrupt_value;

    function void own(longint unsigned addr, longint unsigned bytes);
      own_addr.push_back(addr);
      own_bytes.push_back(bytes);
    endfunction
  endclass

  class frs_ntt_stream;
    frs_ntt_env env;
    int jobs;
    int log_n_hi;
    int limbs_hi;
    longint unsigned words_max;
    int depth;
    int fail_pct;
    bit full_deck;

    frs_ntt_stream_entry entries[$];
    frs_ntt_stream_entry live[$];
    int deck[$];
    int deck_rounds;
    int made;
    bit r_injection_busy;
    bit b_injection_busy;
    int kind_count[string];
    int aborts_definite;
    int aborts_either;
    int aborts_queued;
    int aborts_stray;
    int snapshots_compared;

    function new(frs_ntt_env env);
      this.env = env;
      jobs = plusarg_int("jobs", 60);
      log_n_hi = plusarg_int("log_n_hi", 12);
      if (log_n_hi > env.log_n_max)
        log_n_hi = env.log_n_max;
      limbs_hi = plusarg_int("limbs_hi", 8);
      words_max = longint'(plusarg_int("words_max", 1 << 15));
      depth = plusarg_int("depth", 9);
      fail_pct = plusarg_int("fail_pct", 45);
      full_deck = plusarg_int("full_deck", 1) != 0;
    endfunction

    function int plusarg_int(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value))
        return value;
      return fallback;
    endfunction

    // shapes

    function int limbs_cap(int log_n);
      longint unsigned cap = words_max >> log_n;
      if (cap < 1)
        cap = 1;
      if (cap > longint'(limbs_hi))
        cap = longint'(limbs_hi);
      return int'(cap);
    endfunction

    function void pick_shape(output int log_n, output int limbs);
      log_n = $urandom_range(0, 99) < 15 ? log_n_hi : $urandom_range(10, log_n_hi);
      limbs = $urandom_range(0, 99) < 15 ? limbs_cap(log_n) : $urandom_range(1, limbs_cap(log_n));
    endfunction

    function longint unsigned read_beats(frs_ntt_job job);
      return longint'((job.limbs + 1) / 2) + job.n() / 2 * longint'(job.limbs);
    endfunction

    // entries

    function frs_ntt_stream_entry add_entry(string kind, frs_ntt_job job);
      frs_ntt_stream_entry e = new();
      e.job = job;
      e.kind = kind;
      e.seq = entries.size();
      entries.push_back(e);
      return e;
    endfunction

    function frs_ntt_stream_entry make_plain(string kind, int log_n, int limbs, bit in_place);
      int patterns[6] = '{FILL_RANDOM, FILL_EDGE, FILL_ZERO, FILL_MINUS_ONE, FILL_IMPULSE,
                          FILL_INDEX};
      int pattern = $urandom_range(0, 99) < 70 ? FILL_RANDOM : patterns[$urandom_range(1, 5)];
      frs_ntt_job job = env.make_job($urandom_range(0, 1), log_n, limbs, pattern,
                                     $urandom_range(0, 2), in_place);
      frs_ntt_stream_entry e = add_entry(kind, job);
      e.own(job.src, job.data_bytes());
      if (!in_place)
        e.own(job.dst, job.data_bytes());
      e.own(job.scr, 8 * job.n());
      e.own(job.prm, 16 * longint'(limbs));
      env.predict(job);
      return e;
    endfunction

    function frs_ntt_stream_entry make_good(int log_n, int limbs, bit in_place);
      frs_ntt_stream_entry e = make_plain(in_place ? "in_place" : "good", log_n, limbs, in_place);
      tb_check(e.job.want_status == ST_OK,
               $sformatf("%s: model status %0d for a good job", e.job.describe(),
                         e.job.want_status));
      e.good_source = 1;
      return e;
    endfunction

    function frs_ntt_stream_entry make_random_good();
      int log_n;
      int limbs;
      pick_shape(log_n, limbs);
      return make_good(log_n, limbs, $urandom_range(0, 3) == 0);
    endfunction

    // reads the destination of the last job made, with its own moduli
    function frs_ntt_stream_entry make_chain();
      frs_ntt_stream_entry from = entries.size() > 0 ? entries[entries.size() - 1] : null;
      frs_ntt_stream_entry e;
      frs_ntt_job job;
      if (from == null || !from.good_source || from.popped)
        return make_random_good();
      job = env.new_job($urandom_range(0, 1), from.job.log_n, from.job.limbs);
      job.src = from.job.dst;
      job.dst = env.alloc(job.data_bytes());
      job.scr = env.alloc(8 * job.n());
      job.prm = env.alloc(16 * longint'(job.limbs), 32);
      for (longint unsigned w = 0; w < 2 * longint'(job.limbs); w++)
        frs_mem_wr64(job.prm + 8 * w, frs_mem_rd64(from.job.prm + 8 * w));
      frs_ntt_m_fill_marker(job.dst, job.n() * longint'(job.limbs));
      e = add_entry("chain", job);
      e.own(job.dst, job.data_bytes());
      e.own(job.scr, 8 * job.n());
      e.own(job.prm, 16 * longint'(job.limbs));
      e.source = from;
      from.readers++;
      env.predict(job, from.job.model);
      tb_check(job.want_status == ST_OK,
               $sformatf("%s: model status %0d for a chained job", job.describe(),
                         job.want_status));
      e.good_source = 1;
      return e;
    endfunction

    function frs_ntt_stream_entry make_param(int check, int log_n, int limbs);
      frs_ntt_stream_entry e = make_plain($sformatf("param_check_%0d", check), log_n, limbs, 0);
      frs_ntt_job job = e.job;
      int limb = $urandom_range(0, limbs - 1);
      longint unsigned q = frs_mem_rd64(job.prm + 16 * longint'(limb));
      longint unsigned psi = frs_mem_rd64(job.prm + 16 * longint'(limb) + 8);
      longint unsigned q_range[4] = '{64'd1 << 36, 64'h8000_0000_0000_0001, 64'd2, 64'd0};
      longint unsigned psi_range[4] = '{64'd0, 64'd1, q, 64'hFFFF_FFFF_FFFF_FFFF};
      case (check)
        1: q = q_range[$urandom_range(0, 3)];
        2: q = q + 1;
        3: q = q - job.n();
        4: psi = psi_range[$urandom_range(0, 3)];
        default: psi = $urandom_range(0, 1) ? q - 1 : frs_ntt_m_powmod(psi, 2, q);
      endcase
      frs_mem_wr64(job.prm + 16 * longint'(limb), q);
      frs_mem_wr64(job.prm + 16 * longint'(limb) + 8, psi);
      env.predict(job);
      tb_check(job.want_status == ST_PARAM && job.want_limb == limb && job.want_check == check,
               $sformatf("%s: model gives status %0d limb %0d check %0d for check %0d at limb %0d",
                         job.describe(), job.want_status, job.want_limb, job.want_check, check,
                         limb));
      return e;
    endfunction

    // a descriptor that breaks one rule of Jobs, built on allocated areas
    function frs_ntt_stream_entry make_bad(int rule);
      int log_n = $urandom_range(10, log_n_hi < 12 ? log_n_hi : 12);
      frs_ntt_stream_entry e = make_plain($sformatf("bad_job_rule_%0d", rule), log_n, 3, 0);
      frs_ntt_job job = e.job;
      longint unsigned top = 64'd1 << 40;
      longint unsigned limb_bytes = 8 * job.n();
      int logs[4] = '{9, 0, env.log_n_max + 1, 31};
      int counts[3] = '{0, 65, 127};
      int variant;
      case (rule)
        1: job.log_n = logs[$urandom_range(0, 3)];
        2: job.limbs = counts[$urandom_range(0, 2)];
        3: begin
          variant = $urandom_range(0, 3);
          case (variant)
            0: job.src += 8 * longint'($urandom_range(1, 511));
            1: job.dst += 32 * longint'($urandom_range(1, 127));
            2: job.scr += 2048;
            default: job.prm += 16;
          endcase
        end
        4: begin
          variant = $urandom_range(0, 3);
          case (variant)
            0: job.src = top - 4096;
            1: job.dst = top - job.data_bytes() + 4096;
            2: job.scr = top - 4096;
            default: job.prm = top - 32;
          endcase
        end
        default: begin
          variant = $urandom_range(0, 5);
          case (variant)
            0: job.dst = job.src + limb_bytes;
            1: job.dst = job.src - 4096;
            2: job.scr = job.src + limb_bytes;
            3: job.scr = job.dst;
            4: job.prm = job.dst + 64;
            default: job.prm = job.scr + limb_bytes - 32;
          endcase
        end
      endcase
      env.predict(job);
      tb_check(job.want_status == ST_BAD_JOB,
               $sformatf("%s: model status %0d for a descriptor breaking rule %0d",
                         job.describe(), job.want_status, rule));
      e.bad = 1;
      return e;
    endfunction

    function longint unsigned out_of_range(longint unsigned q);
      longint unsigned values[5] = '{q, q + longint'($urandom_range(1, 1000)),
                                     (64'd1 << 36) | longint'($urandom_range(0, 1000)),
                                     64'd1 << 63, 64'hFFFF_FFFF_FFFF_FFFF};
      return values[$urandom_range(0, 4)];
    endfunction

    function frs_ntt_stream_entry make_range_source();
      int log_n;
      int limbs;
      frs_ntt_stream_entry e;
      frs_ntt_job job;
      int limb;
      longint unsigned word;
      pick_shape(log_n, limbs);
      e = make_plain("input_range_source", log_n, limbs, $urandom_range(0, 3) == 0);
      job = e.job;
      limb = $urandom_range(0, limbs - 1);
      word = longint'($urandom_range(0, int'(job.n()) - 1));
      frs_mem_wr64(job.src + 8 * (job.n() * longint'(limb) + word),
                   out_of_range(frs_mem_rd64(job.prm + 16 * longint'(limb))));
      env.predict(job);
      tb_check(job.want_status == ST_INPUT_RANGE && job.want_limb == limb &&
               job.want_phase == 1,
               $sformatf("%s: model gives status %0d limb %0d phase %0d for a source word of limb %0d",
                         job.describe(), job.want_status, job.want_limb, job.want_phase, limb));
      return e;
    endfunction

    function frs_ntt_stream_entry make_range_scratch();
      int log_n;
      int limbs;
      frs_ntt_stream_entry e;
      frs_ntt_job job;
      pick_shape(log_n, limbs);
      e = make_plain("input_range_scratch", log_n, limbs, $urandom_range(0, 3) == 0);
      job = e.job;
      e.corrupt_limb = $urandom_range(0, limbs - 1);
      e.corrupt_word = $urandom_range(0, int'(job.n()) - 1);
      e.corrupt_value = out_of_range(frs_mem_rd64(job.prm + 16 * longint'(e.corrupt_limb)));
      frs_ntt_m_job_set(job.model, int'(job.inverse), job.log_n, job.limbs, job.tag, job.src,
                        job.dst, job.scr, job.prm);
      frs_ntt_m_job_corrupt_scratch(job.model, e.corrupt_limb, e.corrupt_word, e.corrupt_value);
      void'(frs_ntt_m_job_run(job.model, -1));
      job.want_status = frs_ntt_m_job_status(job.model);
      job.want_limb = frs_ntt_m_job_limb(job.model);
      job.want_phase = frs_ntt_m_job_phase(job.model);
      job.want_check = 0;
      job.traffic_known = 0;
      tb_check(job.want_status == ST_INPUT_RANGE && job.want_limb == e.corrupt_limb &&
               job.want_phase == 2,
               $sformatf("%s: model gives status %0d limb %0d phase %0d for a scratch word of limb %0d",
                         job.describe(), job.want_status, job.want_limb, job.want_phase,
                         e.corrupt_limb));
      return e;
    endfunction

    function frs_ntt_stream_entry make_bus(int place, logic [1:0] resp);
      string names[5] = '{"r_param", "r_source", "r_scratch", "b_scratch", "b_dest"};
      int log_n;
      int limbs;
      frs_ntt_stream_entry e;
      frs_ntt_job job;
      longint unsigned word;
      pick_shape(log_n, limbs);
      e = make_plain($sformatf("bus_%s_%s", names[place], resp == 2'd2 ? "slverr" : "decerr"),
                     log_n, limbs, $urandom_range(0, 3) == 0);
      job = e.job;
      word = longint'($urandom_range(0, int'(job.n()) - 1));
      e.bus_place = place;
      e.bus_resp = resp;
      e.bus_limb = place == BUS_R_PARAM || place == BUS_B_SCRATCH ? 0 :
                   $urandom_range(0, limbs - 1);
      case (place)
        BUS_R_PARAM: e.bus_addr = job.prm + 16 * longint'($urandom_range(0, limbs - 1));
        BUS_R_SOURCE: e.bus_addr = job.src + 8 * (job.n() * longint'(e.bus_limb) + word);
        BUS_B_DEST: e.bus_addr = job.dst + 8 * (job.n() * longint'(e.bus_limb) + word);
        default: e.bus_addr = job.scr + 8 * word;
      endcase
      job.traffic_known = 0;
      job.fields_from_monitor = 1;
      job.want_status = ST_BUS_ERROR;
      job.want_channel = place >= BUS_B_SCRATCH;
      job.want_resp = int'(resp);
      job.want_limb = e.bus_limb;
      job.want_phase = place == BUS_R_PARAM ? 0 :
                       place == BUS_R_SOURCE || place == BUS_B_SCRATCH ? 1 : 2;
      return e;
    endfunction

    // the ABORT goes out after the parameter beats and a share of the rest,
    // or at the job's first request when no share is given
    function frs_ntt_stream_entry make_abort(string kind, bit early, int min_percent,
                                             int max_percent);
      int log_n;
      int limbs;
      frs_ntt_stream_entry e;
      longint unsigned beats;
      pick_shape(log_n, limbs);
      e = make_plain(kind, log_n, limbs, $urandom_range(0, 3) == 0);
      beats = read_beats(e.job);
      e.job.traffic_known = 0;
      e.abort_planned = 1;
      e.abort_early = early;
      if (max_percent > 0)
        e.abort_beats = longint'((limbs + 1) / 2) + 1 +
                        beats * longint'($urandom_range(min_percent, max_percent)) / 100;
      if (e.abort_beats >= beats)
        e.abort_beats = beats - 1;
      return e;
    endfunction

    // a PARAM job aborted while its parameter array is read
    function frs_ntt_stream_entry make_abort_param();
      int log_n = $urandom_range(10, log_n_hi < 12 ? log_n_hi : 12);
      int limbs = $urandom_range(3, limbs_cap(log_n) < 3 ? 3 : limbs_cap(log_n));
      frs_ntt_stream_entry e = make_param($urandom_range(1, 5), log_n, limbs);
      e.kind = "abort_param";
      e.job.traffic_known = 0;
      e.abort_planned = 1;
      return e;
    endfunction

    // deck

    function int card(int kind, int variant);
      return kind * 32 + variant;
    endfunction

    function void fill_deck();
      int cards[$];
      for (int check = 1; check <= 5; check++)
        cards.push_back(card(CARD_PARAM, check));
      for (int rule = 1; rule <= 5; rule++)
        cards.push_back(card(CARD_BAD, rule));
      cards.push_back(card(CARD_RANGE_SOURCE, 0));
      cards.push_back(card(CARD_RANGE_SCRATCH, 0));
      for (int place = BUS_R_PARAM; place <= BUS_B_DEST; place++)
        for (int resp = 2; resp <= 3; resp++)
          cards.push_back(card(CARD_BUS, place * 4 + resp));
      cards.push_back(card(CARD_ABORT, 0));
      cards.push_back(card(CARD_ABORT, 1));
      cards.push_back(card(CARD_ABORT_EARLY, 0));
      cards.push_back(card(CARD_ABORT_SAME_TAG, 0));
      cards.push_back(card(CARD_ABORT_PARAM, 0));
      deck.delete();
      while (cards.size() > 0) begin
        int pick = $urandom_range(0, cards.size() - 1);
        deck.push_back(cards[pick]);
        cards.delete(pick);
      end
      deck_rounds++;
    endfunction

    // a failing job from the deck, or null when its injection channel is taken
    function frs_ntt_stream_entry draw(output frs_ntt_stream_entry follower);
      int next = deck.pop_front();
      int kind = next / 32;
      int variant = next % 32;
      int log_n;
      int limbs;
      follower = null;
      case (kind)
        CARD_PARAM: begin
          pick_shape(log_n, limbs);
          return make_param(variant, log_n, limbs);
        end
        CARD_BAD:
          return make_bad(variant);
        CARD_RANGE_SOURCE:
          return make_range_source();
        CARD_RANGE_SCRATCH:
          return make_range_scratch();
        CARD_BUS: begin
          if ((variant / 4 < BUS_B_SCRATCH && r_injection_busy) ||
              (variant / 4 >= BUS_B_SCRATCH && b_injection_busy)) begin
            deck.push_back(next);
            return null;
          end
          return make_bus(variant / 4, 2'(variant % 4));
        end
        CARD_ABORT:
          return variant == 0 ? make_abort("abort", 0, 1, 75) :
                                make_abort("abort_check_phase", 0, 0, 0);
        CARD_ABORT_EARLY:
          return make_abort("abort_early", 1, 0, 0);
        CARD_ABORT_SAME_TAG: begin
          frs_ntt_stream_entry e = make_abort("abort_same_tag", 0, 5, 50);
          follower = make_random_good();
          follower.kind = "same_tag_follower";
          follower.good_source = 0;
          follower.job.tag = e.job.tag;
          follower.job.traffic_known = 0;
          e.same_tag = follower;
          return e;
        end
        default:
          return make_abort_param();
      endcase
    endfunction

    // submission

    task start_entry(frs_ntt_stream_entry e);
      frs_ntt_job job = e.job;
      if (job.want_status != ST_OK || e.abort_planned || e.kind == "same_tag_follower") begin
        e.snapshot = frs_mem_snap_take();
        tb_check(e.snapshot >= 0, "no free snapshot of the memory model");
        e.oldest_live = live.size() > 0 ? live[0].seq : e.seq;
      end
      if (e.bus_place == BUS_R_PARAM || e.bus_place == BUS_R_SOURCE) begin
        env.mem.arm_r_error_at(e.bus_addr, e.bus_resp);
        r_injection_busy = 1;
      end else if (e.bus_place == BUS_R_SCRATCH) begin
        r_injection_busy = 1;
      end else if (e.bus_place >= BUS_B_SCRATCH) begin
        env.mem.arm_b_error_at(e.bus_addr, e.bus_resp);
        b_injection_busy = 1;
      end
      env.submit(job);
      live.push_back(e);
      made++;
      if (kind_count.exists(e.kind))
        kind_count[e.kind]++;
      else
        kind_count[e.kind] = 1;
      $display("%0d: stream job %0d %s: %s src %h dst %h scr %h prm %h, expected status %0d",
               env.tb.cycle, e.seq, e.kind, job.describe(), job.src, job.dst, job.scr, job.prm,
               job.want_status);
      if (e.corrupt_limb >= 0 || e.bus_place == BUS_R_SCRATCH)
        fork
          between_passes(e);
        join_none
    endtask

    // Wait until every pass-1 write of the limb is answered, then change a
    // scratch word or arm a read error on it. Pass 2 reads only after that,
    // and the memory answers a read 8 cycles or more later.
    task between_passes(frs_ntt_stream_entry e);
      frs_ntt_job job = e.job;
      int limb = e.corrupt_limb >= 0 ? e.corrupt_limb : e.bus_limb;
      longint unsigned want = longint'(limb + 1) * job.n() / longint'(env.num_lanes);
      while (env.mon.active < job.mon)
        @(posedge env.tb.clk);
      while (env.mon.active == job.mon && env.mon.scr_b < want)
        @(posedge env.tb.clk);
      if (env.mon.active != job.mon) begin
        tb_fail($sformatf("%s ended before pass 1 of limb %0d was answered", job.describe(),
                          limb));
        return;
      end
      if (e.corrupt_limb >= 0)
        frs_mem_wr64(job.scr + 8 * longint'(e.corrupt_word), e.corrupt_value);
      else
        env.mem.arm_r_error_at(e.bus_addr, e.bus_resp);
    endtask

    task change_timing();
      if ($urandom_range(0, 2) == 0) begin
        env.mem_fast();
      end else begin
        env.mem.rd_latency = $urandom_range(8, 250);
        env.mem.b_latency = $urandom_range(1, 250);
        env.mem.set_backpressure($urandom_range(0, 40));
      end
    endtask

    task make_next();
      frs_ntt_stream_entry e;
      frs_ntt_stream_entry follower;
      if ($urandom_range(0, 5) == 0)
        change_timing();
      if (made == 0) begin
        e = make_good(log_n_hi, limbs_cap(log_n_hi), 0);
      end else if (made == 1) begin
        int log_n = log_n_hi;
        while (log_n > 10 && limbs_cap(log_n) < limbs_hi)
          log_n--;
        e = make_good(log_n, limbs_cap(log_n), $urandom_range(0, 1));
      end else if ($urandom_range(0, 99) < fail_pct) begin
        if (deck.size() == 0)
          fill_deck();
        e = draw(follower);
      end
      if (e == null)
        e = $urandom_range(0, 2) == 0 ? make_chain() : make_random_good();
      start_entry(e);
      if (follower != null)
        start_entry(follower);
      if (live.size() >= 3 && $urandom_range(0, 5) == 0)
        abort_queued();
      if (live.size() >= 1 && $urandom_range(0, 7) == 0)
        abort_stray();
    endtask

    // aborts

    // An ABORT for the last job submitted while the job ahead of it still
    // waits too, so that it cannot have started. It must have no effect.
    task abort_queued();
      frs_ntt_stream_entry last = live[live.size() - 1];
      frs_ntt_stream_entry ahead = live[live.size() - 2];
      int unsigned status;
      foreach (live[i])
        if (live[i] != last && live[i].job.tag == last.job.tag)
          return;
      if (ahead.bad || ahead.abort_early)
        return;
      env.reg_read(`FRS_NTT_R_STATUS, status);
      if (status[3:0] < 2)
        return;
      env.reg_write(`FRS_NTT_R_ABORT, 32'(last.job.tag[15:0]));
      aborts_queued++;
      $display("%0d: ABORT of queued job %0d, tag %h", env.tb.cycle, last.seq, last.job.tag);
    endtask

    // tags below 0x4000 are never given to a job
    task abort_stray();
      int tag = $urandom_range(0, 16'h3FFF);
      env.reg_write(`FRS_NTT_R_ABORT, 32'(tag));
      aborts_stray++;
    endtask

    task service_aborts();
      foreach (live[i]) begin
        frs_ntt_stream_entry e = live[i];
        int j;
        if (!e.abort_planned || e.abort_written)
          continue;
        j = e.job.mon % MON_JOBS;
        if (env.mon.active > e.job.mon ||
            (env.mon.active == e.job.mon &&
             (e.abort_early ||
              (env.mon.first_cycle[j] != 0 && env.mon.r_beats[j] >= e.abort_beats))))
          write_abort(e);
        return;
      end
    endtask

    // The job is surely running when it has been seen to start and still has
    // an R beat or two B responses to take. Otherwise it may have ended, or
    // not left the queue, and either outcome is allowed.
    task write_abort(frs_ntt_stream_entry e);
      frs_ntt_job job = e.job;
      int j = job.mon % MON_JOBS;
      longint unsigned taken;
      bit running;
      fork
        env.reg_write(`FRS_NTT_R_ABORT, 32'(job.tag[15:0]));
        begin
          do
            @(posedge env.tb.clk);
          while (!(env.axil.vif.awvalid === 1'b1 && env.axil.vif.awready === 1'b1 &&
                   env.axil.vif.wvalid === 1'b1 && env.axil.vif.wready === 1'b1));
          taken = env.tb.cycle;
          running = env.mon.active == job.mon && env.mon.first_cycle[j] != 0 &&
                    (env.mon.r_beats[j] < env.mon.want_r[j] ||
                     env.mon.b_done[j] + 2 <= env.mon.want_b[j]);
          if (running)
            env.mon.note_abort(job.mon);
        end
      join
      e.abort_written = 1;
      if (running) begin
        set_aborted(job);
        aborts_definite++;
      end else begin
        e.either_aborted = 1;
        if (e.same_tag != null)
          e.same_tag.either_aborted = 1;
        aborts_either++;
      end
      $display("%0d: ABORT of job %0d taken in cycle %0d after %0d of %0d R beats and %0d of %0d B responses, %s",
               env.tb.cycle, e.seq, taken, env.mon.r_beats[j], env.mon.want_r[j],
               env.mon.b_done[j], env.mon.want_b[j],
               running ? "job running" : "job may have ended or not started");
    endtask

    function void set_aborted(frs_ntt_job job);
      job.want_status = ST_ABORTED;
      job.want_limb = 0;
      job.want_phase = 0;
      job.want_check = 0;
      job.want_channel = 0;
      job.want_resp = 0;
      job.fields_from_monitor = 0;
    endfunction

    // completion

    task pop_head();
      frs_ntt_stream_entry e = live.pop_front();
      frs_ntt_job job = e.job;
      int j = job.mon % MON_JOBS;
      env.pop_cpl(job);
      if (e.either_aborted && job.cpl_info[23:16] == ST_ABORTED)
        set_aborted(job);

      // an OK job whose traffic the monitor did not follow must be whole
      if (job.mon >= 0 && !job.traffic_known && job.want_status == ST_OK &&
          job.cpl_info[23:16] == ST_OK) begin
        tb_check(env.mon.r_beats[j] == env.mon.want_r[j] &&
                 env.mon.b_done[j] == env.mon.want_b[j],
                 $sformatf("%s: %0d R beats and %0d B responses seen, expected %0d and %0d",
                           job.describe(), env.mon.r_beats[j], env.mon.b_done[j],
                           env.mon.want_r[j], env.mon.want_b[j]));
        env.mon.retire(job.mon);
      end
      env.check_entry(job);
      if (job.mon >= 0 && !job.traffic_known)
        env.mon.retire(job.mon);
      env.check_image(job);
      if (e.snapshot >= 0)
        compare_snapshot(e);

      if (e.bus_place >= BUS_B_SCRATCH) begin
        env.mem.inj_b_addr_en = 0;
        b_injection_busy = 0;
      end else if (e.bus_place >= 0) begin
        env.mem.inj_r_addr_en = 0;
        r_injection_busy = 0;
      end
      env.free(job);
      e.popped = 1;
      release_areas(e);
      if (e.source != null) begin
        e.source.readers--;
        release_areas(e.source);
      end
    endtask

    function void exclude(int handle, longint unsigned addr, longint unsigned bytes);
      tb_check(frs_mem_snap_exclude(handle, addr, bytes) == 0,
               "too many ranges excluded from a memory snapshot");
    endfunction

    // Outside its own destination and scratch, only the jobs around it and
    // the test may have written since the snapshot.
    function void compare_snapshot(frs_ntt_stream_entry e);
      frs_ntt_job job = e.job;
      int changed;
      if (job.want_status != ST_BAD_JOB && job.want_status != ST_PARAM) begin
        exclude(e.snapshot, job.dst, job.data_bytes());
        exclude(e.snapshot, job.scr, 8 * job.n());
      end
      for (int s = e.oldest_live; s < entries.size(); s++) begin
        frs_ntt_stream_entry other = entries[s];
        if (s < e.seq && !other.bad) begin
          exclude(e.snapshot, other.job.dst, other.job.data_bytes());
          exclude(e.snapshot, other.job.scr, 8 * other.job.n());
        end else if (s > e.seq) begin
          foreach (other.own_addr[a])
            exclude(e.snapshot, other.own_addr[a], other.own_bytes[a]);
        end
      end

      // the first comparison must also find a word planted in the gap that
      // follows the job's last allocation
      if (snapshots_compared == 0) begin
        int last = e.own_addr.size() - 1;
        longint unsigned planted = (e.own_addr[last] + e.own_bytes[last] + 64'd4095) & ~64'd4095;
        longint unsigned kept = frs_mem_rd64(planted);
        bit was_written = frs_mem_written(planted) != 0;
        $display("%0d: word planted at %h to test the snapshot comparison", env.tb.cycle,
                 planted);
        frs_mem_wr64(planted, kept ^ 64'h5EED);
        changed = frs_mem_snap_diff(e.snapshot, 1);
        tb_check(changed == 1, $sformatf("a word planted at %h gives %0d changed words", planted,
                                         changed));
        if (was_written)
          frs_mem_wr64(planted, kept);
        else
          frs_mem_forget(planted, 8);
      end

      changed = frs_mem_snap_diff(e.snapshot, 6);
      tb_check(changed == 0,
               $sformatf("%s: %0d words outside its destination and scratch changed (status %0d)",
                         job.describe(), changed, job.cpl_info[23:16]));
      frs_mem_snap_free(e.snapshot);
      e.snapshot = -1;
      snapshots_compared++;
    endfunction

    function void release_areas(frs_ntt_stream_entry e);
      if (!e.popped || e.readers > 0 || e.released)
        return;
      foreach (e.own_addr[a])
        frs_mem_forget(e.own_addr[a], e.own_bytes[a]);
      e.released = 1;
    endfunction

    task run();
      int unsigned status;
      env.mon.follow_areas = 1;
      env.reg_write(`FRS_NTT_R_IRQ_ENABLE, 0);
      $display("mixed stream: %0d jobs, logN up to %0d, L up to %0d, N L up to %0d, depth %0d",
               jobs, log_n_hi, limbs_hi, words_max, depth);
      while (made < jobs || live.size() > 0) begin
        bit busy = 0;
        service_aborts();
        env.reg_read(`FRS_NTT_R_STATUS, status);
        if (status[11:8] != 0) begin
          if (live.size() == 0) begin
            tb_fail($sformatf("STATUS %h: a completion entry with no job submitted", status));
            env.reg_write(`FRS_NTT_R_CPL_POP, 0);
          end else begin
            pop_head();
          end
          busy = 1;
        end else if (made < jobs && live.size() < depth - 1) begin
          make_next();
          busy = 1;
        end
        if (!busy)
          repeat (8) @(posedge env.tb.clk);
      end

      env.reg_read(`FRS_NTT_R_STATUS, status);
      tb_check(status == 0, $sformatf("STATUS %h at the end of the stream", status));
      tb_check(env.mon.stray == 0,
               $sformatf("%0d accesses with no job running", env.mon.stray));
      foreach (kind_count[kind])
        $display("MIX %s %0d", kind, kind_count[kind]);
      $display("MIX aborts: %0d of running jobs, %0d that may have missed, %0d of queued jobs, %0d of unused tags",
               aborts_definite, aborts_either, aborts_queued, aborts_stray);
      $display("MIX %0d memory snapshots compared", snapshots_compared);
      if (full_deck)
        tb_check(deck_rounds > 1 || (deck_rounds == 1 && deck.size() == 0),
                 $sformatf("the stream ended with %0d failure cards of the first round unused",
                           deck.size()));
    endtask
  endclass

  task automatic run_mixed_stream(frs_ntt_env env);
    frs_ntt_stream stream = new(env);
    stream.run();
  endtask
