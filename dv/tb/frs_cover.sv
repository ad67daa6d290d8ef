module frs_cover #(
  parameter int LOG_N_MAX = 16,
  parameter int L_MAX     = 24
) (
  input logic clk,
  input logic rst_n,
  frs_axil_if axil,
  frs_axi_mem mem
);
  import frs_tb_pkg::*;

  // job shape of a job seen from SUBMIT to its completion entry
  class frs_cover_job;
    int slot;
    int log_n;
    int lvl;
    bit coef;
    bit is_signed;
    int unsigned tag;
    longint unsigned in_addr;
    longint unsigned scr_addr;
    longint unsigned out_addr;
    logic [895:0] q_product;
    bit started;
    bit recon;
    bit ended;
    bit admitted_committing;
    int abort_kind;

    function longint unsigned n();
      return 64'd1 << log_n;
    endfunction

    function bit reads_input(longint unsigned addr);
      return addr >= in_addr && addr < in_addr + 8 * n() * longint'(lvl);
    endfunction

    function bit reads_scratch(longint unsigned addr);
      return !coef && addr >= scr_addr && addr < scr_addr + 8 * n() * longint'(lvl);
    endfunction
  endclass

  // event codes of cg_event
  localparam int EV_SLVERR_LIMB_END = 0;
  localparam int EV_ABORT_TRANSFORM = 1;
  localparam int EV_ABORT_RECON_WRITES = 2;
  localparam int EV_SUBMIT_THEN_COMMIT = 3;
  localparam int EV_COMMIT_THEN_SUBMIT = 4;
  localparam int EV_JOB_QUEUE_FULL = 5;
  localparam int EV_CPL_QUEUE_FULL = 6;
  localparam int EV_RESET_TRANSFORM = 7;
  localparam int EV_RESET_RECON = 8;
  localparam int EV_RESET_DERIVE = 9;
  localparam int EV_REFUSED_SUBMIT = 10;
  localparam int EV_REFUSED_COMMIT_LOCKED = 11;
  localparam int EV_REFUSED_COMMIT_BUSY = 12;
  localparam int EV_REFUSED_SHADOW_CFG = 13;
  localparam int EV_REFUSED_SHADOW_LIMB = 14;
  localparam int EV_REFUSED_CPL_POP = 15;

  // output values of cg_value
  localparam int VAL_MINUS_ONE = 0;
  localparam int VAL_HALF_POS = 1;
  localparam int VAL_HALF_NEG = 2;

  // abort kinds recorded on a job
  localparam int ABORT_NONE = 0;
  localparam int ABORT_TRANSFORM = 1;
  localparam int ABORT_RECON_WRITES = 2;
  localparam int ABORT_OTHER = 3;

  int sample_lvl;
  int sample_log_n;
  int sample_coef;
  int sample_signed;
  int sample_status;
  int sample_chan;
  int sample_resp;
  int sample_event;
  int sample_value;

  covergroup cg_job;
    cp_lvl: coverpoint sample_lvl {
      bins one = {1};
      bins max = {L_MAX};
    }
    cp_log_n: coverpoint sample_log_n {
      bins log_n_10 = {10};
      bins log_n_11 = {11};
      bins log_n_12 = {12};
      bins log_n_13 = {13};
      bins log_n_14 = {14};
      bins log_n_15 = {15};
      bins log_n_16 = {16};
    }
    cp_mode: coverpoint sample_coef {
      bins ntt = {0};
      bins coef = {1};
    }
    cp_output: coverpoint sample_signed {
      bins unsigned_out = {0};
      bins signed_out = {1};
    }
  endgroup

  covergroup cg_value;
    cp_value: coverpoint sample_value {
      bins minus_one = {VAL_MINUS_ONE};
      bins half_pos = {VAL_HALF_POS};
      bins half_neg = {VAL_HALF_NEG};
    }
  endgroup

  covergroup cg_status;
    cp_status: coverpoint sample_status {
      bins ok = {0};
      bins bad_job = {1};
      bins slot_invalid = {2};
      bins input_range = {3};
      bins bus_error = {4};
      bins aborted = {5};
    }
  endgroup

  covergroup cg_bus_error;
    cp_chan: coverpoint sample_chan {
      bins r = {0};
      bins b = {1};
    }
    cp_resp: coverpoint sample_resp {
      bins slverr = {2};
      bins decerr = {3};
    }
    chan_resp: cross cp_chan, cp_resp;
  endgroup

  covergroup cg_event;
    cp_event: coverpoint sample_event {
      bins slverr_limb_end = {EV_SLVERR_LIMB_END};
      bins abort_transform = {EV_ABORT_TRANSFORM};
      bins abort_recon_writes = {EV_ABORT_RECON_WRITES};
      bins submit_then_commit = {EV_SUBMIT_THEN_COMMIT};
      bins commit_then_submit = {EV_COMMIT_THEN_SUBMIT};
      bins job_queue_full = {EV_JOB_QUEUE_FULL};
      bins cpl_queue_full = {EV_CPL_QUEUE_FULL};
      bins reset_transform = {EV_RESET_TRANSFORM};
      bins reset_recon = {EV_RESET_RECON};
      bins reset_derive = {EV_RESET_DERIVE};
      bins refused_submit = {EV_REFUSED_SUBMIT};
      bins refused_commit_locked = {EV_REFUSED_COMMIT_LOCKED};
      bins refused_commit_busy = {EV_REFUSED_COMMIT_BUSY};
      bins refused_shadow_cfg = {EV_REFUSED_SHADOW_CFG};
      bins refused_shadow_limb = {EV_REFUSED_SHADOW_LIMB};
      bins refused_cpl_pop = {EV_REFUSED_CPL_POP};
    }
  endgroup

  cg_job job_cg = new();
  cg_value value_cg = new();
  cg_status status_cg = new();
  cg_bus_error bus_error_cg = new();
  cg_event event_cg = new();

  function automatic void hit(int code);
    sample_event = code;
    event_cg.sample();
  endfunction

  // register map, from the C header through the testbench package
  int shadow_map[int unsigned];

  initial begin
    for (int s = 0; s < 4; s++) begin
      shadow_map[frs_r_shadow_cfg(s)] = (s << 16) | 0;
      for (int i = 0; i < 24; i++) begin
        shadow_map[frs_r_shadow_q_lo(s, i)] = (s << 16) | (i << 8) | 1;
        shadow_map[frs_r_shadow_q_hi(s, i)] = (s << 16) | (i << 8) | 2;
        shadow_map[frs_r_shadow_psi_lo(s, i)] = (s << 16) | (i << 8) | 3;
        shadow_map[frs_r_shadow_psi_hi(s, i)] = (s << 16) | (i << 8) | 4;
      end
    end
  end

  // host view of the slots and jobs
  int unsigned shadow_cfg[4];
  longint unsigned shadow_q[4][24];
  int unsigned slot_cfg[4];
  longint unsigned slot_q[4][24];
  bit committing[4];
  int unsigned job_cfg;
  int unsigned job_tag;
  longint unsigned job_in;
  longint unsigned job_scr;
  longint unsigned job_out;
  frs_cover_job jobs[$];
  int unsigned last_cpl_info;
  bit cpl_info_seen;
  int unsigned last_write;
  int last_submit_slot;

  // memory traffic
  longint unsigned ar_addr[$];
  int unsigned ar_len[$];
  int unsigned r_beat;
  longint unsigned aw_handshakes;
  longint unsigned b_handshakes;

  function automatic void clear_state();
    for (int s = 0; s < 4; s++) begin
      shadow_cfg[s] = 0;
      slot_cfg[s] = 0;
      committing[s] = 0;
      for (int i = 0; i < 24; i++) begin
        shadow_q[s][i] = 0;
        slot_q[s][i] = 0;
      end
    end
    job_cfg = 0;
    job_tag = 0;
    job_in = 0;
    job_scr = 0;
    job_out = 0;
    jobs.delete();
    cpl_info_seen = 0;
    last_write = 32'hFFFF_FFFF;
    last_submit_slot = -1;
    ar_addr.delete();
    ar_len.delete();
    r_beat = 0;
    aw_handshakes = 0;
    b_handshakes = 0;
  endfunction

  function automatic int running_index();
    for (int k = jobs.size() - 1; k >= 0; k--)
      if (jobs[k].started && !jobs[k].ended)
        return k;
    return -1;
  endfunction

  function automatic bit slot_has_job(int slot);
    foreach (jobs[k])
      if (jobs[k].slot == slot)
        return 1;
    return 0;
  endfunction

  // output scan of a job that ended OK
  function automatic void scan_output(frs_cover_job job);
    logic [895:0] q = job.q_product;
    logic [895:0] half;
    logic [895:0] want[3];
    bit found[3];
    int bits = 0;
    int words;
    for (int b = 895; b >= 0; b--)
      if (q[b]) begin
        bits = b + 1;
        break;
      end
    words = (bits + 63) / 64;
    if (words == 0 || job.lvl < 2)
      return;
    half = (q - 1) >> 1;
    want[VAL_MINUS_ONE] = job.is_signed ? '1 : q - 1;
    want[VAL_HALF_POS] = half;
    want[VAL_HALF_NEG] = -half;
    for (longint unsigned k = 0; k < job.n(); k++) begin
      longint unsigned base = job.out_addr + 8 * longint'(words) * k;
      longint unsigned word0 = frs_mem_rd64(base);
      for (int v = 0; v < 3; v++) begin
        bit same = word0 == want[v][63:0];
        if (found[v] || (v != VAL_MINUS_ONE && !job.is_signed) ||
            (v == VAL_MINUS_ONE && job.lvl != L_MAX))
          continue;
        for (int w = 1; w < words && same; w++)
          same = frs_mem_rd64(base + 8 * longint'(w)) == want[v][64 * w +: 64];
        found[v] = same;
      end
    end
    for (int v = 0; v < 3; v++)
      if (found[v]) begin
        sample_value = v;
        value_cg.sample();
      end
  endfunction

  // completion entry removed by an accepted CPL_POP
  function automatic void popped();
    frs_cover_job job;
    int status;
    if (jobs.size() == 0)
      return;
    job = jobs.pop_front();
    if (!cpl_info_seen)
      return;
    cpl_info_seen = 0;
    if (frs_f_cpl_tag(last_cpl_info) != job.tag) begin
      tb_fail($sformatf("cover: entry of tag %0d popped where tag %0d was submitted next",
                        frs_f_cpl_tag(last_cpl_info), job.tag));
      return;
    end
    status = int'(frs_f_cpl_status(last_cpl_info));
    sample_status = status;
    status_cg.sample();
    if (status == int'(frs_c_st_bus_error())) begin
      sample_chan = int'(frs_f_cpl_chan(last_cpl_info));
      sample_resp = int'(frs_f_cpl_resp(last_cpl_info));
      bus_error_cg.sample();
    end
    if (status == int'(frs_c_st_aborted())) begin
      if (job.abort_kind == ABORT_TRANSFORM)
        hit(EV_ABORT_TRANSFORM);
      else if (job.abort_kind == ABORT_RECON_WRITES)
        hit(EV_ABORT_RECON_WRITES);
    end
    if (status == int'(frs_c_st_slot_invalid()) && job.admitted_committing)
      hit(EV_COMMIT_THEN_SUBMIT);
    if (status == int'(frs_c_st_ok())) begin
      sample_lvl = job.lvl;
      sample_log_n = job.log_n;
      sample_coef = job.coef;
      sample_signed = job.is_signed;
      job_cg.sample();
      scan_output(job);
    end
  endfunction

  function automatic void submitted();
    frs_cover_job job = new();
    job.slot = int'(job_cfg[1:0]);
    job.log_n = int'(job_cfg[8:4]);
    job.lvl = int'(job_cfg[16:12]);
    job.coef = job_cfg[20];
    job.tag = job_tag & 32'hFFFF;
    job.in_addr = job_in;
    job.scr_addr = job_scr;
    job.out_addr = job_out;
    job.is_signed = frs_f_si_signed(slot_cfg[job.slot]) != 0;
    job.admitted_committing = committing[job.slot];
    job.q_product = 1;
    for (int i = 0; i < job.lvl && i < 24; i++)
      job.q_product = job.q_product * 896'(slot_q[job.slot][i]);
    jobs.push_back(job);
  endfunction

  function automatic void register_write(int unsigned addr, int unsigned data, logic [1:0] resp);
    bit ok = resp == 2'd0;
    int unsigned previous = last_write;
    addr = addr & 32'hFFC;
    last_write = addr;
    if (addr == frs_r_submit()) begin
      if (ok) begin
        submitted();
        last_submit_slot = int'(job_cfg[1:0]);
      end else begin
        hit(EV_REFUSED_SUBMIT);
      end
    end else if (addr == frs_r_commit()) begin
      int slot = int'(data & 3);
      if (ok) begin
        committing[slot] = 1;
        slot_cfg[slot] = shadow_cfg[slot];
        for (int i = 0; i < 24; i++)
          slot_q[slot][i] = shadow_q[slot][i];
      end else begin
        if (committing[slot])
          hit(EV_REFUSED_COMMIT_BUSY);
        else if (slot_has_job(slot))
          hit(EV_REFUSED_COMMIT_LOCKED);
        if (!committing[slot] && previous == frs_r_submit() && last_submit_slot == slot)
          hit(EV_SUBMIT_THEN_COMMIT);
      end
    end else if (addr == frs_r_cpl_pop()) begin
      if (ok)
        popped();
      else
        hit(EV_REFUSED_CPL_POP);
    end else if (addr == frs_r_abort()) begin
      int k = running_index();
      if (k >= 0 && jobs[k].tag == (data & 32'hFFFF) && jobs[k].abort_kind == ABORT_NONE) begin
        if (!jobs[k].coef && !jobs[k].recon)
          jobs[k].abort_kind = ABORT_TRANSFORM;
        else if (jobs[k].recon && aw_handshakes > b_handshakes)
          jobs[k].abort_kind = ABORT_RECON_WRITES;
        else
          jobs[k].abort_kind = ABORT_OTHER;
      end
    end else if (ok) begin
      if (addr == frs_r_job_cfg())
        job_cfg = data;
      else if (addr == frs_r_job_tag())
        job_tag = data;
      else if (addr == frs_r_job_in_lo())
        job_in[31:0] = data;
      else if (addr == frs_r_job_in_hi())
        job_in[63:32] = data & 32'hFF;
      else if (addr == frs_r_job_scr_lo())
        job_scr[31:0] = data;
      else if (addr == frs_r_job_scr_hi())
        job_scr[63:32] = data & 32'hFF;
      else if (addr == frs_r_job_out_lo())
        job_out[31:0] = data;
      else if (addr == frs_r_job_out_hi())
        job_out[63:32] = data & 32'hFF;
    end
    if (shadow_map.exists(addr)) begin
      int code = shadow_map[addr];
      int slot = code >> 16;
      int limb = (code >> 8) & 8'hFF;
      if (!ok) begin
        hit((code & 8'hFF) == 0 ? EV_REFUSED_SHADOW_CFG : EV_REFUSED_SHADOW_LIMB);
      end else begin
        case (code & 8'hFF)
          0: shadow_cfg[slot] = data;
          1: shadow_q[slot][limb][31:0] = data;
          2: shadow_q[slot][limb][63:32] = data;
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void register_read(int unsigned addr, int unsigned data);
    addr = addr & 32'hFFC;
    if (addr == frs_r_cpl_info() && frs_f_cpl_valid(data)) begin
      last_cpl_info = data;
      cpl_info_seen = 1;
      if (jobs.size() > 0)
        jobs[0].ended = 1;
    end else if (addr == frs_r_queue_status()) begin
      if (frs_f_qs_jobs(data) == 16)
        hit(EV_JOB_QUEUE_FULL);
      if (frs_f_qs_cpl(data) == 16)
        hit(EV_CPL_QUEUE_FULL);
    end else begin
      for (int s = 0; s < 4; s++)
        if (addr == frs_r_slot_status(s) &&
            (frs_f_ss_state(data) == frs_c_slot_valid() ||
             frs_f_ss_state(data) == frs_c_slot_invalid()))
          committing[s] = 0;
    end
  endfunction

  function automatic void read_beat(longint unsigned addr, logic [1:0] resp);
    foreach (jobs[k])
      if (jobs[k].reads_input(addr)) begin
        if (resp == 2'd2 && (addr + 32 - jobs[k].in_addr) % (8 * jobs[k].n()) == 0)
          hit(EV_SLVERR_LIMB_END);
        break;
      end
  endfunction

  function automatic void read_request(longint unsigned addr);
    foreach (jobs[k])
      if (!jobs[k].started && jobs[k].reads_input(addr)) begin
        jobs[k].started = 1;
        if (jobs[k].coef)
          jobs[k].recon = 1;
        return;
      end
    for (int k = jobs.size() - 1; k >= 0; k--)
      if (jobs[k].started && jobs[k].reads_scratch(addr)) begin
        jobs[k].recon = 1;
        return;
      end
  endfunction

  function automatic void reset_seen();
    int k = running_index();
    if (k >= 0 && jobs[k].recon)
      hit(EV_RESET_RECON);
    else if (k >= 0)
      hit(EV_RESET_TRANSFORM);
    if (committing[0] || committing[1] || committing[2] || committing[3])
      hit(EV_RESET_DERIVE);
  endfunction

  // port sampling
  longint unsigned aw_queue[$];
  int unsigned w_queue[$];
  longint unsigned ar_queue[$];
  logic rst_q;

  initial
    clear_state();

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n) begin
      if (rst_q === 1'b1)
        reset_seen();
      clear_state();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
    end else begin
      if (axil.awvalid && axil.awready)
        aw_queue.push_back(64'(axil.awaddr));
      if (axil.wvalid && axil.wready)
        w_queue.push_back(axil.wdata);
      if (axil.bvalid && axil.bready && aw_queue.size() > 0 && w_queue.size() > 0)
        register_write(32'(aw_queue.pop_front()), w_queue.pop_front(), axil.bresp);
      if (axil.arvalid && axil.arready)
        ar_queue.push_back(64'(axil.araddr));
      if (axil.rvalid && axil.rready && ar_queue.size() > 0)
        register_read(32'(ar_queue.pop_front()), axil.rdata);

      if (mem.arvalid && mem.arready) begin
        ar_addr.push_back(64'(mem.araddr));
        ar_len.push_back(int'(mem.arlen));
        read_request(64'(mem.araddr));
      end
      if (mem.rvalid && mem.rready && ar_addr.size() > 0) begin
        read_beat(ar_addr[0] + 32 * longint'(r_beat), mem.rresp);
        if (r_beat == ar_len[0]) begin
          void'(ar_addr.pop_front());
          void'(ar_len.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (mem.awvalid && mem.awready) begin
        aw_handshakes++;
        foreach (jobs[k])
          if (jobs[k].started && 64'(mem.awaddr) >= jobs[k].out_addr &&
              64'(mem.awaddr) < jobs[k].out_addr + 8 * jobs[k].n() * 14)
            jobs[k].recon = 1;
      end
      if (mem.bvalid && mem.bready)
        b_handshakes++;
    end
  end

endmodule
