`include "frs_defs.vh"

module frs_slots_tb;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;

  localparam CR_DEPTH = `FRS_CR_DEPTH(L_MAX);
  localparam CA_W = $clog2(CR_DEPTH);
  localparam LOCK_MAX = `FRS_QUEUE_DEPTH + 1;
  localparam MAX_CYCLES = 2000000;

  localparam [1:0] INVALID = `FRS_SLOT_INVALID;
  localparam [1:0] PENDING = `FRS_SLOT_PENDING;
  localparam [1:0] DERIVING = `FRS_SLOT_DERIVING;
  localparam [1:0] VALID = `FRS_SLOT_VALID;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  logic                    sh_wr_en = 1'b0;
  logic [             1:0] sh_wr_slot = '0;
  logic [             6:0] sh_wr_index = '0;
  logic [            31:0] sh_wr_data = '0;
  logic                    sh_rd_en = 1'b0;
  logic [             1:0] sh_rd_slot = '0;
  logic [             6:0] sh_rd_index = '0;
  logic                    cm_en = 1'b0;
  logic [             1:0] cm_slot = '0;
  logic                    adm_valid = 1'b0;
  logic [             1:0] adm_slot = '0;
  logic                    rel_valid = 1'b0;
  logic [             1:0] rel_slot = '0;
  logic                    dv_busy;
  logic                    dv_sh_rd_en = 1'b0;
  logic [             4:0] dv_sh_rd_limb = '0;
  logic                    dv_cw_en = 1'b0;
  logic [        CA_W-1:0] dv_cw_addr = '0;
  logic [`FRS_CONST_W-1:0] dv_cw_data = '0;
  logic                    dv_cr_en = 1'b0;
  logic [        CA_W-1:0] dv_cr_addr = '0;
  logic                    dv_done = 1'b0;
  logic                    dv_ok = 1'b0;
  logic [             3:0] dv_fail_code = '0;
  logic [             4:0] dv_fail_limb = '0;
  logic                    jr_en = 1'b0;
  logic [             1:0] jr_slot = '0;
  logic [        CA_W-1:0] jr_addr = '0;

  // responses
  wire                     sh_wr_ok;
  wire                     sh_rd_valid;
  wire  [            31:0] sh_rd_data;
  wire                     cm_ok;
  wire                     commit_done;
  wire  [             7:0] slot_state;
  wire  [            63:0] slot_gen;
  wire  [            19:0] slot_lock;
  wire  [            15:0] slot_fail_code;
  wire  [            19:0] slot_fail_limb;
  wire  [            19:0] slot_logn;
  wire  [            19:0] slot_lvl;
  wire  [             3:0] slot_signed;
  wire                     dv_start;
  wire  [             1:0] dv_slot;
  wire  [             4:0] dv_logn;
  wire  [             4:0] dv_lvl;
  wire  [            35:0] dv_sh_q;
  wire                     dv_sh_q_big;
  wire  [            35:0] dv_sh_psi;
  wire                     dv_sh_psi_big;
  wire  [`FRS_CONST_W-1:0] dv_cr_data;
  wire  [`FRS_CONST_W-1:0] jr_data;

  frs_slots #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sh_wr_en      (sh_wr_en),
      .sh_wr_slot    (sh_wr_slot),
      .sh_wr_index   (sh_wr_index),
      .sh_wr_data    (sh_wr_data),
      .sh_wr_ok      (sh_wr_ok),
      .sh_rd_en      (sh_rd_en),
      .sh_rd_slot    (sh_rd_slot),
      .sh_rd_index   (sh_rd_index),
      .sh_rd_valid   (sh_rd_valid),
      .sh_rd_data    (sh_rd_data),
      .cm_en         (cm_en),
      .cm_slot       (cm_slot),
      .cm_ok         (cm_ok),
      .commit_done   (commit_done),
      .adm_valid     (adm_valid),
      .adm_slot      (adm_slot),
      .rel_valid     (rel_valid),
      .rel_slot      (rel_slot),
      .slot_state    (slot_state),
      .slot_gen      (slot_gen),
      .slot_lock     (slot_lock),
      .slot_fail_code(slot_fail_code),
      .slot_fail_limb(slot_fail_limb),
      .slot_logn     (slot_logn),
      .slot_lvl      (slot_lvl),
      .slot_signed   (slot_signed),
      .dv_start      (dv_start),
      .dv_slot       (dv_slot),
      .dv_logn       (dv_logn),
      .dv_lvl        (dv_lvl),
      .dv_busy       (dv_busy),
      .dv_sh_rd_en   (dv_sh_rd_en),
      .dv_sh_rd_limb (dv_sh_rd_limb),
      .dv_sh_q       (dv_sh_q),
      .dv_sh_q_big   (dv_sh_q_big),
      .dv_sh_psi     (dv_sh_psi),
      .dv_sh_psi_big (dv_sh_psi_big),
      .dv_cw_en      (dv_cw_en),
      .dv_cw_addr    (dv_cw_addr),
      .dv_cw_data    (dv_cw_data),
      .dv_cr_en      (dv_cr_en),
      .dv_cr_addr    (dv_cr_addr),
      .dv_cr_data    (dv_cr_data),
      .dv_done       (dv_done),
      .dv_ok         (dv_ok),
      .dv_fail_code  (dv_fail_code),
      .dv_fail_limb  (dv_fail_limb),
      .jr_en         (jr_en),
      .jr_slot       (jr_slot),
      .jr_addr       (jr_addr),
      .jr_data       (jr_data)
  );

  // check bookkeeping
  int checks = 0;
  int errors = 0;

  // the message is formatted only when the check fails
  `define TB_CHECK(cond, msg) \
  begin \
    checks++; \
    if (!(cond)) begin \
      errors++; \
      $error msg; \
    end \
  end

  // reference model of the slots
  logic [ 1:0] m_state           [4];
  logic [15:0] m_gen             [4];
  int          m_lock            [4];
  logic [ 3:0] m_fail_code       [4];
  logic [ 4:0] m_fail_limb       [4];
  logic [ 4:0] m_logn            [4];
  logic [ 4:0] m_lvl             [4];
  logic        m_signed          [4];
  logic [ 4:0] m_sh_logn         [4];
  logic [ 4:0] m_sh_lvl          [4];
  logic        m_sh_signed       [4];
  logic [31:0] m_q_lo            [4] [   L_MAX];
  logic [ 4:0] m_q_hi            [4] [   L_MAX];
  logic [31:0] m_psi_lo          [4] [   L_MAX];
  logic [ 4:0] m_psi_hi          [4] [   L_MAX];
  logic [39:0] m_cr              [4] [CR_DEPTH];
  bit          m_cr_set          [4] [CR_DEPTH];
  int          m_last;
  int          m_deriving;
  logic [ 4:0] m_copy_logn;
  logic [ 4:0] m_copy_lvl;
  logic        m_copy_signed;

  // observed derivation order
  int          start_log         [$];
  int          idle_wait;

  // expected delayed read data
  bit          dvsh_check;
  bit          dvsh_match;
  bit          start_match;
  logic [35:0] dvsh_q;
  logic        dvsh_q_big;
  logic [35:0] dvsh_psi;
  logic        dvsh_psi_big;
  bit          dvcr_pipe         [2];
  logic [39:0] dvcr_data         [2];
  bit          jr_pipe           [2];
  logic [39:0] jr_exp            [2];
  int          dvcr_compares = 0;
  int          jr_compares = 0;
  int          dvsh_compares = 0;
  int          shrd_compares = 0;
  bit          prev_dv_sh_rd;

  function automatic bit busy_state(input logic [1:0] state);
    return (state == PENDING) || (state == DERIVING);
  endfunction

  function automatic int rr_pick();
    for (int k = 1; k <= 4; k++) begin
      int cand = (m_last + k) % 4;
      if (m_state[cand] == PENDING) return cand;
    end
    return -1;
  endfunction

  function automatic logic [31:0] model_shadow_word(input int slot, input logic [6:0] index);
    int limb;
    if (index == 0) begin
      return {15'd0, m_sh_signed[slot], 3'd0, m_sh_lvl[slot], 3'd0, m_sh_logn[slot]};
    end
    if (index < 32) return 32'd0;
    limb = (index - 32) / 4;
    if (limb >= L_MAX) return 32'd0;
    case (index % 4)
      0: return m_q_lo[slot][limb];
      1: return {27'd0, m_q_hi[slot][limb]};
      2: return m_psi_lo[slot][limb];
      default: return {27'd0, m_psi_hi[slot][limb]};
    endcase
  endfunction

  function automatic void model_shadow_write(input int slot, input logic [6:0] index,
                                             input logic [31:0] data);
    int limb;
    logic [4:0] hi;
    hi = {|data[31:4], data[3:0]};
    if (index == 0) begin
      m_sh_logn[slot]   = data[4:0];
      m_sh_lvl[slot]    = data[12:8];
      m_sh_signed[slot] = data[16];
      return;
    end
    if (index < 32) return;
    limb = (index - 32) / 4;
    if (limb >= L_MAX) return;
    case (index % 4)
      0: m_q_lo[slot][limb] = data;
      1: m_q_hi[slot][limb] = hi;
      2: m_psi_lo[slot][limb] = data;
      default: m_psi_hi[slot][limb] = hi;
    endcase
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 4; s++) begin
      m_state[s]     = INVALID;
      m_gen[s]       = '0;
      m_lock[s]      = 0;
      m_fail_code[s] = '0;
      m_fail_limb[s] = '0;
      m_logn[s]      = '0;
      m_lvl[s]       = '0;
      m_signed[s]    = 1'b0;
      m_sh_logn[s]   = '0;
      m_sh_lvl[s]    = '0;
      m_sh_signed[s] = 1'b0;
      for (int i = 0; i < L_MAX; i++) begin
        m_q_lo[s][i]   = '0;
        m_q_hi[s][i]   = '0;
        m_psi_lo[s][i] = '0;
        m_psi_hi[s][i] = '0;
      end
    end
    m_last       = 3;
    m_deriving   = -1;
    idle_wait    = 0;
    dvsh_check   = 1'b0;
    dvcr_pipe[0] = 1'b0;
    dvcr_pipe[1] = 1'b0;
    jr_pipe[0]   = 1'b0;
    jr_pipe[1]   = 1'b0;
  endfunction

  function automatic bit port_owned(input int slot);
    return (m_deriving == slot) || (dv_start && (dv_slot == slot));
  endfunction

  // model step and comparison, sampled at every rising edge
  int pick_now;
  int pick_before;

  always @(posedge clk) begin
    bit exp_cm_ok;
    bit exp_sh_ok;
    if (!rst_n) begin
      model_reset();
      pick_before   = -1;
      prev_dv_sh_rd = 1'b0;
    end else begin
      // visible state
      for (int s = 0; s < 4; s++) begin
        `TB_CHECK(slot_state[s*2+:2] == m_state[s],
                  ("slot %0d state %0d, expected %0d", s, slot_state[s*2+:2], m_state[s]))
        `TB_CHECK(slot_gen[s*16+:16] == m_gen[s],
                  ("slot %0d generation %0d, expected %0d", s, slot_gen[s*16+:16], m_gen[s]))
        `TB_CHECK(slot_lock[s*5+:5] == m_lock[s],
                  ("slot %0d lock %0d, expected %0d", s, slot_lock[s*5+:5], m_lock[s]))
        `TB_CHECK(
            slot_fail_code[s*4+:4] == m_fail_code[s] && slot_fail_limb[s*5+:5] == m_fail_limb[s],
            ("slot %0d failure %0d/%0d, expected %0d/%0d", s, slot_fail_code[s*4+:4],
                        slot_fail_limb[s*5+:5], m_fail_code[s], m_fail_limb[s]))
        `TB_CHECK(
            slot_logn[s*5+:5] == m_logn[s] && slot_lvl[s*5+:5] == m_lvl[s]
              && slot_signed[s] == m_signed[s],
            ("slot %0d committed parameters differ", s))
      end

      // decisions of this cycle
      if (cm_en) begin
        exp_cm_ok = (m_lock[cm_slot] == 0) && !busy_state(m_state[cm_slot]);
        `TB_CHECK(cm_ok == exp_cm_ok,
                  ("commit of slot %0d answered %0d, expected %0d", cm_slot, cm_ok, exp_cm_ok))
      end
      if (sh_wr_en) begin
        exp_sh_ok = !busy_state(m_state[sh_wr_slot]);
        `TB_CHECK(sh_wr_ok == exp_sh_ok,
                  ("shadow write to slot %0d answered %0d", sh_wr_slot, sh_wr_ok))
      end
      `TB_CHECK(commit_done == (dv_done && (m_deriving >= 0)), ("commit_done differs from dv_done"))

      // delayed reads
      if (dvsh_check) begin
        dvsh_match = {dv_sh_q_big, dv_sh_q, dv_sh_psi_big, dv_sh_psi}
            == {dvsh_q_big, dvsh_q, dvsh_psi_big, dvsh_psi};
        `TB_CHECK(dvsh_match, ("engine shadow read q %h, expected %h", dv_sh_q, dvsh_q))
        dvsh_compares++;
      end
      dvsh_check = 1'b0;
      if (sh_rd_valid) begin
        logic [31:0] expected;
        expected = model_shadow_word(sh_rd_slot, sh_rd_index);
        `TB_CHECK(sh_rd_en, ("shadow read data without a request"))
        `TB_CHECK(!prev_dv_sh_rd, ("register read served in a cycle the engine read the shadow"))
        `TB_CHECK(sh_rd_data == expected,
                  ("shadow read of index %0d: %h, expected %h", sh_rd_index, sh_rd_data, expected))
        shrd_compares++;
      end
      prev_dv_sh_rd = dv_sh_rd_en;
      if (dvcr_pipe[1]) begin
        `TB_CHECK(dv_cr_data == dvcr_data[1],
                  ("engine constant read %h, expected %h", dv_cr_data, dvcr_data[1]))
        dvcr_compares++;
      end
      if (jr_pipe[1]) begin
        `TB_CHECK(jr_data == jr_exp[1], ("job constant read %h, expected %h", jr_data, jr_exp[1]))
        jr_compares++;
      end
      dvcr_pipe[1] = dvcr_pipe[0];
      dvcr_data[1] = dvcr_data[0];
      jr_pipe[1]   = jr_pipe[0];
      jr_exp[1]    = jr_exp[0];
      dvcr_pipe[0] = 1'b0;
      jr_pipe[0]   = 1'b0;

      // constant RAM ports
      if (dv_cr_en && m_deriving >= 0) begin
        dvcr_pipe[0] = m_cr_set[m_deriving][dv_cr_addr];
        dvcr_data[0] = m_cr[m_deriving][dv_cr_addr];
      end
      if (jr_en && !port_owned(jr_slot)) begin
        jr_pipe[0] = m_cr_set[jr_slot][jr_addr];
        jr_exp[0]  = m_cr[jr_slot][jr_addr];
      end
      if (dv_cw_en && m_deriving >= 0) begin
        m_cr[m_deriving][dv_cw_addr]     = dv_cw_data;
        m_cr_set[m_deriving][dv_cw_addr] = 1'b1;
      end

      // engine shadow port
      if (dv_sh_rd_en && m_deriving >= 0) begin
        dvsh_check = 1'b1;
        if (dv_sh_rd_limb < L_MAX) begin
          dvsh_q = {m_q_hi[m_deriving][dv_sh_rd_limb][3:0], m_q_lo[m_deriving][dv_sh_rd_limb]};
          dvsh_q_big = m_q_hi[m_deriving][dv_sh_rd_limb][4];
          dvsh_psi = {
            m_psi_hi[m_deriving][dv_sh_rd_limb][3:0], m_psi_lo[m_deriving][dv_sh_rd_limb]
          };
          dvsh_psi_big = m_psi_hi[m_deriving][dv_sh_rd_limb][4];
        end else begin
          dvsh_q       = '0;
          dvsh_q_big   = 1'b0;
          dvsh_psi     = '0;
          dvsh_psi_big = 1'b0;
        end
      end

      // derivation end
      if (dv_done && m_deriving >= 0) begin
        m_logn[m_deriving]   = m_copy_logn;
        m_lvl[m_deriving]    = m_copy_lvl;
        m_signed[m_deriving] = m_copy_signed;
        if (dv_ok) begin
          m_state[m_deriving]     = VALID;
          m_gen[m_deriving]       = m_gen[m_deriving] + 16'd1;
          m_fail_code[m_deriving] = '0;
          m_fail_limb[m_deriving] = '0;
        end else begin
          m_state[m_deriving]     = INVALID;
          m_fail_code[m_deriving] = dv_fail_code;
          m_fail_limb[m_deriving] = dv_fail_limb;
        end
        m_deriving = -1;
      end

      // derivation start, the pick may be made one cycle ahead of dv_start
      pick_now = rr_pick();
      if (dv_start) begin
        `TB_CHECK(m_deriving < 0 && !dv_busy, ("derivation started while the engine was busy"))
        `TB_CHECK(dv_slot == pick_now || dv_slot == pick_before,
                  ("derivation started on slot %0d, expected %0d", dv_slot, pick_now))
        start_match = {dv_logn, dv_lvl} == {m_sh_logn[dv_slot], m_sh_lvl[dv_slot]};
        `TB_CHECK(start_match, ("derivation parameters differ from the shadow"))
        m_state[dv_slot] = DERIVING;
        m_deriving       = dv_slot;
        m_last           = dv_slot;
        m_copy_logn      = dv_logn;
        m_copy_lvl       = dv_lvl;
        m_copy_signed    = m_sh_signed[dv_slot];
        start_log.push_back(dv_slot);
      end

      pick_before = pick_now;

      // commits and shadow writes
      if (cm_en && exp_cm_ok) m_state[cm_slot] = PENDING;
      if (sh_wr_en && exp_sh_ok) model_shadow_write(sh_wr_slot, sh_wr_index, sh_wr_data);

      // lock counts
      if (adm_valid) m_lock[adm_slot]++;
      if (rel_valid) m_lock[rel_slot]--;

      // a pending slot must be taken soon once the engine is free
      if (!dv_start && !dv_busy && m_deriving < 0 && rr_pick() >= 0) begin
        idle_wait++;
        `TB_CHECK(idle_wait <= 3, ("pending slot not started"))
      end else begin
        idle_wait = 0;
      end
    end
  end

  // behavioural derivation engine
  typedef enum {
    E_IDLE,
    E_BEGIN,
    E_SHADOW,
    E_CONST,
    E_DELAY,
    E_DONE,
    E_END
  } engine_state_e;

  engine_state_e       eng_state = E_IDLE;
  int                  eng_slot;
  int                  eng_count;
  int                  eng_base;
  bit                  eng_busy = 1'b0;
  bit                  busy_hold = 1'b0;
  bit                  eng_shadow_reads = 1'b1;
  int                  eng_shadow_gap = 0;
  int                  eng_words = 8;
  int                  eng_delay = 4;
  bit                  plan_ok                 [4] = '{1'b1, 1'b1, 1'b1, 1'b1};
  logic          [3:0] plan_code               [4];
  logic          [4:0] plan_limb               [4];

  assign dv_busy = eng_busy || busy_hold;

  // reset as the design saw it at the last rising edge
  logic rst_seen_n = 1'b0;

  always @(posedge clk) rst_seen_n <= rst_n;

  always @(negedge clk) begin
    dv_done     = 1'b0;
    dv_sh_rd_en = 1'b0;
    dv_cw_en    = 1'b0;
    dv_cr_en    = 1'b0;
    if (!rst_seen_n) begin
      eng_state     = E_IDLE;
      eng_busy      = 1'b0;
      dv_ok         = 1'b0;
      dv_fail_code  = '0;
      dv_fail_limb  = '0;
      dv_sh_rd_limb = '0;
      dv_cw_addr    = '0;
      dv_cw_data    = '0;
      dv_cr_addr    = '0;
    end else begin
      case (eng_state)
        E_IDLE: begin
          if (dv_start) begin
            eng_slot  = dv_slot;
            eng_state = E_BEGIN;
          end
        end
        E_BEGIN: begin
          eng_busy  = 1'b1;
          eng_count = 0;
          eng_base  = $urandom_range(CR_DEPTH - 1);
          eng_state = eng_shadow_reads ? E_SHADOW : E_CONST;
        end
        E_SHADOW: begin
          if (eng_count < L_MAX + 1) begin
            if (eng_shadow_gap == 0 || $urandom_range(eng_shadow_gap) == 0) begin
              dv_sh_rd_en   = 1'b1;
              dv_sh_rd_limb = eng_count[4:0];
              eng_count++;
            end
          end else begin
            eng_count = 0;
            eng_state = E_CONST;
          end
        end
        E_CONST: begin
          if (eng_count <= eng_words) begin
            if (eng_count < eng_words) begin
              dv_cw_en   = 1'b1;
              dv_cw_addr = CA_W'((eng_base + eng_count) % CR_DEPTH);
              dv_cw_data = {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
            end
            if (eng_count > 0) begin
              dv_cr_en   = 1'b1;
              dv_cr_addr = CA_W'((eng_base + eng_count - 1) % CR_DEPTH);
            end
            eng_count++;
          end else begin
            eng_count = 0;
            eng_state = E_DELAY;
          end
        end
        E_DELAY: begin
          if (eng_count < eng_delay) begin
            eng_count++;
          end else begin
            eng_state = E_DONE;
          end
        end
        E_DONE: begin
          dv_done      = 1'b1;
          dv_ok        = plan_ok[eng_slot];
          dv_fail_code = plan_ok[eng_slot] ? 4'd0 : plan_code[eng_slot];
          dv_fail_limb = plan_ok[eng_slot] ? 5'd0 : plan_limb[eng_slot];
          eng_state    = E_END;
        end
        default: begin
          eng_busy  = 1'b0;
          eng_state = E_IDLE;
        end
      endcase
    end
  end

  // job port reads at random
  int jr_percent = 0;

  always @(negedge clk) begin
    jr_en = 1'b0;
    if (rst_seen_n && jr_percent > 0 && $urandom_range(99) < jr_percent) begin
      jr_en   = 1'b1;
      jr_slot = $urandom_range(3);
      jr_addr = CA_W'($urandom_range(CR_DEPTH - 1));
    end
  end

  // stimulus helpers, each starts and ends at a falling edge
  task automatic reset_block(input int cycles);
    rst_n     = 1'b0;
    sh_wr_en  = 1'b0;
    sh_rd_en  = 1'b0;
    cm_en     = 1'b0;
    adm_valid = 1'b0;
    rel_valid = 1'b0;
    busy_hold = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic commit(input int slot, output bit ok);
    cm_en   = 1'b1;
    cm_slot = slot[1:0];
    #1;
    ok = cm_ok;
    @(negedge clk);
    cm_en = 1'b0;
  endtask

  task automatic shadow_write(input int slot, input logic [6:0] index, input logic [31:0] data,
                              output bit ok);
    sh_wr_en    = 1'b1;
    sh_wr_slot  = slot[1:0];
    sh_wr_index = index;
    sh_wr_data  = data;
    #1;
    ok = sh_wr_ok;
    @(negedge clk);
    sh_wr_en = 1'b0;
  endtask

  task automatic shadow_read(input int slot, input logic [6:0] index, output logic [31:0] data,
                             output int wait_cycles);
    sh_rd_en    = 1'b1;
    sh_rd_slot  = slot[1:0];
    sh_rd_index = index;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
    end while (!sh_rd_valid);
    data = sh_rd_data;
    @(negedge clk);
    sh_rd_en = 1'b0;
  endtask

  task automatic admit(input int slot);
    adm_valid = 1'b1;
    adm_slot  = slot[1:0];
    @(negedge clk);
    adm_valid = 1'b0;
  endtask

  task automatic release_job(input int slot);
    rel_valid = 1'b1;
    rel_slot  = slot[1:0];
    @(negedge clk);
    rel_valid = 1'b0;
  endtask

  task automatic wait_settled();
    int cycles = 0;
    while (cycles < 100000) begin
      bit busy_any = 1'b0;
      for (int s = 0; s < 4; s++) begin
        if (busy_state(slot_state[s*2+:2])) busy_any = 1'b1;
      end
      if (!busy_any && !dv_busy) break;
      @(negedge clk);
      cycles++;
    end
    `TB_CHECK(cycles < 100000, ("commits did not end"))
  endtask

  task automatic wait_state(input int slot, input logic [1:0] state);
    int cycles = 0;
    while (slot_state[slot*2+:2] != state && cycles < 10000) begin
      @(negedge clk);
      cycles++;
    end
    `TB_CHECK(cycles < 10000, ("slot %0d never reached state %0d", slot, state))
  endtask

  function automatic logic [31:0] cfg_word(input int logn, input int lvl, input bit signed_flag);
    return (32'(logn) & 32'h1F) | ((32'(lvl) & 32'h1F) << 8) | (32'(signed_flag) << 16);
  endfunction

  function automatic logic [6:0] limb_index(input int limb, input logic [1:0] field);
    return 7'(`FRS_SH_LIMB_BASE + 4 * limb + field);
  endfunction

  task automatic load_shadow(input int slot, input int logn, input int lvl, input bit signed_flag);
    bit ok;
    shadow_write(slot, `FRS_SH_CFG, cfg_word(logn, lvl, signed_flag), ok);
    `TB_CHECK(ok, ("shadow configuration write refused"))
    for (int i = 0; i < L_MAX; i++) begin
      shadow_write(slot, limb_index(i, `FRS_SH_Q_LO), $urandom, ok);
      shadow_write(slot, limb_index(i, `FRS_SH_Q_HI), $urandom_range(15), ok);
      shadow_write(slot, limb_index(i, `FRS_SH_PSI_LO), $urandom, ok);
      shadow_write(slot, limb_index(i, `FRS_SH_PSI_HI), $urandom_range(15), ok);
    end
  endtask

  function automatic int state_of(input int slot);
    return slot_state[slot*2+:2];
  endfunction

  function automatic int lock_of(input int slot);
    return slot_lock[slot*5+:5];
  endfunction

  function automatic int gen_of(input int slot);
    return slot_gen[slot*16+:16];
  endfunction

  // commit, lock and generation rules
  task automatic test_commit();
    bit ok;
    logic [31:0] data;
    int waited;

    load_shadow(0, 12, 3, 1'b1);
    commit(0, ok);
    `TB_CHECK(ok, ("commit of an idle slot refused"))
    `TB_CHECK(state_of(0) == PENDING, ("slot not PENDING after its commit"))
    commit(0, ok);
    `TB_CHECK(!ok, ("commit accepted while PENDING"))
    shadow_write(0, `FRS_SH_CFG, cfg_word(13, 1, 1'b0), ok);
    `TB_CHECK(!ok, ("shadow write accepted while PENDING"))
    wait_settled();
    `TB_CHECK(state_of(0) == VALID && gen_of(0) == 1,
                  ("first commit did not give VALID generation 1"))
    `TB_CHECK(slot_logn[4:0] == 12 && slot_lvl[4:0] == 3 && slot_signed[0],
              ("committed parameters"))

    // locks
    admit(0);
    admit(0);
    `TB_CHECK(lock_of(0) == 2, ("lock count after two admissions"))
    commit(0, ok);
    `TB_CHECK(!ok, ("commit accepted with lock 2"))
    adm_valid = 1'b1;
    adm_slot  = 2'd0;
    rel_valid = 1'b1;
    rel_slot  = 2'd0;
    @(negedge clk);
    adm_valid = 1'b0;
    rel_valid = 1'b0;
    `TB_CHECK(lock_of(0) == 2, ("admission and release in one cycle changed the lock"))

    // the shadow of a locked slot is writable and does not reach the committed state
    shadow_write(0, `FRS_SH_CFG, cfg_word(14, 2, 1'b0), ok);
    `TB_CHECK(ok, ("shadow write refused on a locked VALID slot"))
    `TB_CHECK(slot_logn[4:0] == 12 && slot_lvl[4:0] == 3 && slot_signed[0],
              ("shadow write changed the committed parameters"))
    release_job(0);
    commit(0, ok);
    `TB_CHECK(!ok, ("commit accepted with lock 1"))

    // release in the cycle of a commit: the lock of that cycle decides
    rel_valid = 1'b1;
    rel_slot  = 2'd0;
    commit(0, ok);
    rel_valid = 1'b0;
    `TB_CHECK(!ok, ("commit accepted in the cycle of the last release"))
    `TB_CHECK(lock_of(0) == 0, ("lock not zero after the last release"))

    // commit while DERIVING, with an admission during the derivation
    eng_delay = 60;
    commit(0, ok);
    `TB_CHECK(ok, ("commit refused with lock 0"))
    wait_state(0, DERIVING);
    commit(0, ok);
    `TB_CHECK(!ok, ("commit accepted while DERIVING"))
    shadow_write(0, limb_index(0, `FRS_SH_Q_LO), 32'h1234_5678, ok);
    `TB_CHECK(!ok, ("shadow write accepted while DERIVING"))
    admit(0);
    `TB_CHECK(dv_logn == 14 && dv_lvl == 2, ("engine was not given the shadow copy"))
    wait_settled();
    `TB_CHECK(state_of(0) == VALID && gen_of(0) == 2, ("second commit result"))
    `TB_CHECK(slot_logn[4:0] == 14 && slot_lvl[4:0] == 2 && !slot_signed[0],
              ("committed parameters after the second commit"))
    release_job(0);
    eng_delay = 4;

    // failure leaves the generation and reports the code
    plan_ok[0] = 1'b0;
    plan_code[0] = `FRS_FAIL_ROOT;
    plan_limb[0] = 5'd1;
    shadow_write(0, `FRS_SH_CFG, cfg_word(11, 2, 1'b1), ok);
    commit(0, ok);
    wait_settled();
    `TB_CHECK(state_of(0) == INVALID && gen_of(0) == 2, ("failed commit state or generation"))
    `TB_CHECK(slot_fail_code[3:0] == `FRS_FAIL_ROOT && slot_fail_limb[4:0] == 1, ("failure report"))
    `TB_CHECK(slot_logn[4:0] == 11 && slot_lvl[4:0] == 2 && slot_signed[0],
              ("committed parameters not taken at the end of a failed commit"))
    plan_ok[0] = 1'b1;
    commit(0, ok);
    wait_settled();
    `TB_CHECK(state_of(0) == VALID && gen_of(0) == 3, ("commit after a failure"))
    `TB_CHECK(slot_fail_code[3:0] == 0 && slot_fail_limb[4:0] == 0,
              ("success did not clear the failure"))

    // the lock reaches 16 queued and one running job
    for (int i = 0; i < LOCK_MAX; i++) admit(2);
    `TB_CHECK(lock_of(2) == LOCK_MAX, ("lock count at its maximum"))
    commit(2, ok);
    `TB_CHECK(!ok, ("commit accepted with a full lock"))
    for (int i = 0; i < LOCK_MAX; i++) release_job(2);
    `TB_CHECK(lock_of(2) == 0, ("lock count after every release"))

    // jobs admitted on an INVALID slot lock it as well
    admit(3);
    commit(3, ok);
    `TB_CHECK(!ok, ("commit accepted on a locked INVALID slot"))
    release_job(3);
    shadow_read(0, `FRS_SH_CFG, data, waited);
    `TB_CHECK(data == cfg_word(11, 2, 1'b1), ("shadow configuration readback"))
  endtask

  // round-robin order of pending slots
  task automatic commit_set(input int order[$]);
    bit ok;
    foreach (order[i]) begin
      commit(order[i], ok);
      `TB_CHECK(ok, ("commit of slot %0d refused", order[i]))
    end
  endtask

  task automatic expect_order(input int expected[$]);
    `TB_CHECK(start_log.size() == expected.size(),
              ("%0d derivations started, expected %0d", start_log.size(), expected.size()))
    foreach (expected[i]) begin
      if (i < start_log.size()) begin
        `TB_CHECK(start_log[i] == expected[i],
                  ("derivation %0d on slot %0d, expected %0d", i, start_log[i], expected[i]))
      end
    end
    start_log.delete();
  endtask

  task automatic test_round_robin();
    for (int s = 0; s < 4; s++) load_shadow(s, 10 + s, 1 + s, s[0]);

    // one slot deriving while three others become pending
    eng_delay = 40;
    commit_set('{2});
    wait_state(2, DERIVING);
    commit_set('{0, 1, 3});
    wait_settled();
    expect_order('{2, 3, 0, 1});

    // four pending while the engine is held busy
    busy_hold = 1'b1;
    eng_delay = 3;
    commit_set('{3, 1, 0, 2});
    repeat (5) @(negedge clk);
    `TB_CHECK(start_log.size() == 0, ("derivation started while the engine was busy"))
    busy_hold = 1'b0;
    wait_settled();
    expect_order('{2, 3, 0, 1});

    busy_hold = 1'b1;
    commit_set('{0, 2});
    @(negedge clk);
    busy_hold = 1'b0;
    wait_settled();
    expect_order('{2, 0});

    busy_hold = 1'b1;
    commit_set('{2, 3, 0, 1});
    @(negedge clk);
    busy_hold = 1'b0;
    wait_settled();
    expect_order('{1, 2, 3, 0});
  endtask

  // failure codes and limbs
  task automatic test_fail();
    bit ok;
    int expected_gen[4];
    for (int s = 0; s < 4; s++) begin
      load_shadow(s, 10, L_MAX, 1'b0);
      expected_gen[s] = 0;
    end
    for (int round = 0; round < 24; round++) begin
      int slot = round % 4;
      bit pass = (round % 3 == 2);
      logic [3:0] code = 4'(1 + (round % 7));
      logic [4:0] limb = 5'((round * 5) % L_MAX);
      int logn = 10 + (round % 7);
      plan_ok[slot]   = pass;
      plan_code[slot] = code;
      plan_limb[slot] = limb;
      shadow_write(slot, `FRS_SH_CFG, cfg_word(logn, 1 + round % L_MAX, round[0]), ok);
      `TB_CHECK(ok, ("shadow write refused"))
      commit(slot, ok);
      `TB_CHECK(ok, ("commit refused"))
      wait_settled();
      if (pass) expected_gen[slot]++;
      `TB_CHECK(gen_of(slot) == expected_gen[slot], ("slot %0d generation", slot))
      `TB_CHECK(state_of(slot) == (pass ? VALID : INVALID), ("slot %0d state", slot))
      `TB_CHECK(slot_fail_code[slot*4+:4] == (pass ? 4'd0 : code), ("slot %0d code", slot))
      `TB_CHECK(slot_fail_limb[slot*5+:5] == (pass ? 5'd0 : limb), ("slot %0d limb", slot))
      `TB_CHECK(slot_logn[slot*5+:5] == logn, ("slot %0d committed log N", slot))
    end
    for (int s = 0; s < 4; s++) plan_ok[s] = 1'b1;
  endtask

  // constant RAM ports
  task automatic test_const_ram();
    for (int s = 0; s < 4; s++) load_shadow(s, 12, 2, 1'b0);
    eng_shadow_reads = 1'b0;
    eng_words = CR_DEPTH;
    for (int s = 0; s < 4; s++) begin
      bit ok;
      commit(s, ok);
      wait_settled();
    end
    jr_percent = 70;
    eng_words  = 48;
    eng_delay  = 20;

    // 24 commits give about a thousand compared job reads, twice the 500 required
    for (int round = 0; round < 24; round++) begin
      bit ok;
      commit(round % 4, ok);
      `TB_CHECK(ok, ("commit refused"))
      wait_settled();
    end
    repeat (50) @(negedge clk);
    jr_percent = 0;
    repeat (3) @(negedge clk);
    $display("%0d engine reads and %0d job reads compared", dvcr_compares, jr_compares);
    `TB_CHECK(dvcr_compares >= 24 * 48, ("only %0d engine reads compared", dvcr_compares))
    `TB_CHECK(jr_compares >= 500, ("only %0d job reads compared", jr_compares))
    eng_shadow_reads = 1'b1;
    eng_words = 8;
    eng_delay = 4;
  endtask

  // shadow storage and the two read ports
  task automatic test_shadow();
    bit ok;
    logic [31:0] data;
    int waited;

    for (int s = 0; s < 4; s++) begin
      shadow_read(s, `FRS_SH_CFG, data, waited);
      `TB_CHECK(data == 0, ("shadow configuration not 0 after reset"))
      shadow_read(s, limb_index(L_MAX - 1, `FRS_SH_PSI_HI), data, waited);
      `TB_CHECK(data == 0, ("shadow limb not 0 after reset"))
    end

    // the big flag and the fields of a configuration word
    shadow_write(1, limb_index(0, `FRS_SH_Q_HI), 32'h0000_0010, ok);
    shadow_read(1, limb_index(0, `FRS_SH_Q_HI), data, waited);
    `TB_CHECK(data == 32'h10, ("Q_HI big flag readback %h", data))
    shadow_write(1, limb_index(0, `FRS_SH_Q_HI), 32'h8000_000A, ok);
    shadow_read(1, limb_index(0, `FRS_SH_Q_HI), data, waited);
    `TB_CHECK(data == 32'h1A, ("Q_HI readback %h", data))
    shadow_write(1, limb_index(0, `FRS_SH_Q_HI), 32'h0000_0005, ok);
    shadow_read(1, limb_index(0, `FRS_SH_Q_HI), data, waited);
    `TB_CHECK(data == 32'h05, ("Q_HI rewrite clears the big flag, read %h", data))
    shadow_write(1, limb_index(0, `FRS_SH_Q_LO), 32'hFFFF_FFFF, ok);
    shadow_read(1, limb_index(0, `FRS_SH_Q_LO), data, waited);
    `TB_CHECK(data == 32'hFFFF_FFFF, ("Q_LO readback"))
    shadow_write(1, `FRS_SH_CFG, 32'hFFFF_FFFF, ok);
    shadow_read(1, `FRS_SH_CFG, data, waited);
    `TB_CHECK(data == 32'h0001_1F1F, ("configuration readback %h", data))

    // words between the configuration and limb 0 hold nothing
    shadow_write(2, 7'd5, 32'hDEAD_BEEF, ok);
    shadow_read(2, 7'd5, data, waited);
    `TB_CHECK(data == 0, ("unused shadow word reads back"))

    // limbs at or above L_MAX
    if (L_MAX < 24) begin
      shadow_write(2, limb_index(L_MAX, `FRS_SH_Q_LO), 32'h1111_2222, ok);
      shadow_read(2, limb_index(L_MAX, `FRS_SH_Q_LO), data, waited);
      `TB_CHECK(data == 0, ("limb at L_MAX reads back"))
      shadow_read(2, limb_index(0, `FRS_SH_Q_LO), data, waited);
      `TB_CHECK(data == 0, ("write above L_MAX reached another limb"))
    end

    // engine reads in every cycle keep the register read waiting
    load_shadow(3, 13, L_MAX, 1'b1);
    eng_delay = 30;
    eng_shadow_gap = 0;
    commit(3, ok);
    wait_state(3, DERIVING);
    @(negedge clk);
    shadow_read(1, limb_index(0, `FRS_SH_Q_LO), data, waited);
    `TB_CHECK(data == 32'hFFFF_FFFF, ("register read during engine reads"))
    `TB_CHECK(waited > L_MAX / 2, ("register read waited only %0d cycles", waited))
    wait_settled();

    // engine reads with gaps
    eng_shadow_gap = 2;
    commit(3, ok);
    wait_state(3, DERIVING);
    for (int i = 0; i < 20; i++) begin
      shadow_read(i % 3, limb_index(i % L_MAX, 2'(i)), data, waited);
    end
    wait_settled();
    eng_shadow_gap = 0;
    eng_delay = 4;

    // reset clears every shadow
    reset_block(3);
    for (int s = 0; s < 4; s++) begin
      shadow_read(s, `FRS_SH_CFG, data, waited);
      `TB_CHECK(data == 0, ("shadow configuration survived reset"))
      for (int i = 0; i < L_MAX; i++) begin
        shadow_read(s, limb_index(i, 2'(i)), data, waited);
        `TB_CHECK(data == 0, ("shadow limb survived reset"))
      end
    end
    `TB_CHECK(shrd_compares > 0 && dvsh_compares > 0, ("no shadow read compared"))
  endtask

  // reset in the middle of a derivation with locks held
  task automatic test_reset();
    bit ok;
    for (int s = 0; s < 4; s++) load_shadow(s, 12, 4, 1'b1);
    commit_set('{0, 1});
    wait_settled();
    admit(0);
    admit(1);
    release_job(1);
    eng_delay = 200;
    commit_set('{1, 2, 3});
    wait_state(1, DERIVING);
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < 4; s++) begin
      `TB_CHECK(state_of(s) == INVALID && gen_of(s) == 0 && lock_of(s) == 0,
                ("slot %0d not cleared by reset", s))
      `TB_CHECK(slot_fail_code[s*4+:4] == 0, ("failure code not cleared by reset"))
    end
    `TB_CHECK(!dv_start, ("derivation start pending through reset"))

    // commit in the first cycle after reset
    eng_delay = 4;
    commit(2, ok);
    `TB_CHECK(ok, ("commit refused in the first cycle after reset"))
    wait_settled();
    `TB_CHECK(state_of(2) == VALID && gen_of(2) == 1, ("commit after reset"))
  endtask

  // random traffic
  task automatic test_random();
    int outstanding[4] = '{0, 0, 0, 0};
    for (int s = 0; s < 4; s++) load_shadow(s, 10 + s, 1 + s, 1'b0);
    jr_percent = 30;
    eng_shadow_gap = 1;
    for (int step = 0; step < 3000; step++) begin
      int slot = $urandom_range(3);
      int pick = $urandom_range(99);
      bit ok;
      logic [31:0] data;
      int waited;
      eng_delay = $urandom_range(30);
      plan_ok[slot] = $urandom_range(3) != 0;
      plan_code[slot] = 4'($urandom_range(1, 7));
      plan_limb[slot] = 5'($urandom_range(L_MAX - 1));
      if (pick < 15) begin
        commit(slot, ok);
      end else if (pick < 35) begin
        if (outstanding[slot] < LOCK_MAX) begin
          admit(slot);
          outstanding[slot]++;
        end
      end else if (pick < 55) begin
        if (outstanding[slot] > 0) begin
          if ($urandom_range(1) == 0) begin
            int other = $urandom_range(3);
            adm_valid = outstanding[other] < LOCK_MAX;
            adm_slot  = other[1:0];
            if (adm_valid) outstanding[other]++;
          end
          release_job(slot);
          adm_valid = 1'b0;
          outstanding[slot]--;
        end
      end else if (pick < 80) begin
        logic [6:0] index = $urandom_range(1) ? 7'd0 : 7'($urandom_range(32, 127));
        shadow_write(slot, index, $urandom, ok);
      end else if (pick < 95) begin
        shadow_read(slot, 7'($urandom_range(127)), data, waited);
      end else begin
        repeat ($urandom_range(20)) @(negedge clk);
      end
    end
    jr_percent = 0;
    wait_settled();
    `TB_CHECK(shrd_compares > 100, ("too few shadow reads compared"))
  endtask

  // generation wrap at 2^16
  task automatic test_generation_wrap();
    bit ok;
    eng_shadow_reads = 1'b0;
    eng_words = 0;
    eng_delay = 0;
    load_shadow(1, 10, 1, 1'b0);
    for (int i = 0; i < 65537; i++) begin
      commit(1, ok);
      wait_settled();
    end
    `TB_CHECK(gen_of(1) == 1, ("generation after 65537 commits is %0d", gen_of(1)))
  endtask

  // watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", MAX_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "commit";
    for (int s = 0; s < 4; s++) begin
      plan_code[s] = '0;
      plan_limb[s] = '0;
    end
    @(negedge clk);
    reset_block(4);
    case (test_name)
      "commit": test_commit();
      "round_robin": test_round_robin();
      "fail": test_fail();
      "const_ram": test_const_ram();
      "shadow": test_shadow();
      "reset": test_reset();
      "random": test_random();
      "generation_wrap": test_generation_wrap();
      default: `TB_CHECK(1'b0, ("unknown test %s", test_name))
    endcase
    repeat (5) @(negedge clk);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  `undef TB_CHECK

endmodule
