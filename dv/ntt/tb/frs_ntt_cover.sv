`include "frs_ntt_defs.vh"

module frs_ntt_cover #(
  parameter int LOG_N_MAX = 17,
  parameter int NUM_LANES = 16
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        jq_pop,
  input logic [`FRS_NTT_DESC_W-1:0]  jq_head,
  input logic                        jq_full,
  input logic                        cq_push,
  input logic [`FRS_NTT_CPL_W-1:0]   cq_push_entry,
  input logic                        cq_full,
  input logic [3:0]                  seq_state,
  input logic                        seq_pass,
  input logic                        seq_err_now,
  input logic                        m_axi_arvalid,
  input logic                        m_axi_arready,
  input logic [7:0]                  m_axi_arlen,
  input logic                        m_axi_rvalid,
  input logic                        m_axi_rready,
  input logic                        m_axi_awvalid,
  input logic                        m_axi_awready,
  input logic [7:0]                  m_axi_awlen,
  input logic                        m_axi_bvalid,
  input logic                        m_axi_bready
);

  // sequencer state encoding of frs_ntt_seq, which keeps it local
  localparam logic [3:0] SEQ_IDLE = 4'd0;
  localparam logic [3:0] SEQ_VAL_SIZE = 4'd1;
  localparam logic [3:0] SEQ_VAL_DECIDE = 4'd5;
  localparam logic [3:0] SEQ_SETUP = 4'd6;
  localparam logic [3:0] SEQ_CHECK = 4'd7;
  localparam logic [3:0] SEQ_BATCH = 4'd8;
  localparam logic [3:0] SEQ_BARRIER = 4'd9;
  localparam logic [3:0] SEQ_FINISH = 4'd10;

  localparam int PH_VALIDATION = 0;
  localparam int PH_CHECK = 1;
  localparam int PH_PASS1 = 2;
  localparam int PH_BARRIER = 3;
  localparam int PH_PASS2 = 4;
  localparam int PH_FINISH = 5;

  localparam int RULE_LOG_N = 1;
  localparam int RULE_LIMBS = 2;
  localparam int RULE_ALIGN = 3;
  localparam int RULE_END = 4;
  localparam int RULE_OVERLAP = 5;

  localparam int EV_JOB_QUEUE_FULL = 0;
  localparam int EV_CPL_QUEUE_FULL = 1;
  localparam int EV_READ_WINDOW_FULL = 2;
  localparam int EV_WRITE_WINDOW_FULL = 3;
  localparam int EV_IN_PLACE = 4;

  // builds of the test lists, as in the names of their tests
  localparam int BUILD = (LOG_N_MAX == 17 && NUM_LANES == 16) ? 0 :
                         (LOG_N_MAX == 13 && NUM_LANES == 4) ? 1 :
                         (LOG_N_MAX == 12 && NUM_LANES == 8) ? 2 : 3;

  int sample_status;
  int sample_rule;
  int sample_check;
  int sample_phase;
  int sample_chan;
  int sample_resp;
  int sample_stop;
  int sample_event;
  int sample_shape;

  covergroup cg_ntt_status;
    cp_status: coverpoint sample_status {
      bins ok = {0};
      bins bad_job = {1};
      bins param = {2};
      bins input_range = {3};
      bins bus_error = {4};
      bins aborted = {5};
    }
  endgroup

  covergroup cg_ntt_bad_job;
    cp_rule: coverpoint sample_rule {
      bins log_n = {RULE_LOG_N};
      bins limbs = {RULE_LIMBS};
      bins align = {RULE_ALIGN};
      bins area_end = {RULE_END};
      bins overlap = {RULE_OVERLAP};
    }
  endgroup

  covergroup cg_ntt_param;
    cp_check: coverpoint sample_check {
      bins q_range = {1};
      bins q_even = {2};
      bins q_mod = {3};
      bins psi_range = {4};
      bins psi_order = {5};
    }
  endgroup

  covergroup cg_ntt_input_range;
    cp_phase: coverpoint sample_phase {
      bins pass1 = {1};
      bins pass2 = {2};
    }
  endgroup

  covergroup cg_ntt_bus_error;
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

  covergroup cg_ntt_stop;
    cp_phase: coverpoint sample_stop {
      bins validation = {PH_VALIDATION};
      bins check = {PH_CHECK};
      bins pass1 = {PH_PASS1};
      bins barrier = {PH_BARRIER};
      bins pass2 = {PH_PASS2};
      bins finish = {PH_FINISH};
    }
  endgroup

  covergroup cg_ntt_event;
    cp_event: coverpoint sample_event {
      bins job_queue_full = {EV_JOB_QUEUE_FULL};
      bins cpl_queue_full = {EV_CPL_QUEUE_FULL};
      bins read_window_full = {EV_READ_WINDOW_FULL};
      bins write_window_full = {EV_WRITE_WINDOW_FULL};
      bins in_place = {EV_IN_PLACE};
    }
  endgroup

  // build, logN and direction of an OK job, as build * 64 + logN * 2 + inverse
  covergroup cg_ntt_shape;
    cp_shape: coverpoint sample_shape {
      bins default_log_n_10_forward = {20};
      bins default_log_n_10_inverse = {21};
      bins default_log_n_11_forward = {22};
      bins default_log_n_11_inverse = {23};
      bins default_log_n_12_forward = {24};
      bins default_log_n_12_inverse = {25};
      bins default_log_n_13_forward = {26};
      bins default_log_n_13_inverse = {27};
      bins default_log_n_14_forward = {28};
      bins default_log_n_14_inverse = {29};
      bins default_log_n_15_forward = {30};
      bins default_log_n_15_inverse = {31};
      bins default_log_n_16_forward = {32};
      bins default_log_n_16_inverse = {33};
      bins default_log_n_17_forward = {34};
      bins default_log_n_17_inverse = {35};
      bins layout_log_n_10_forward = {84};
      bins layout_log_n_10_inverse = {85};
      bins layout_log_n_11_forward = {86};
      bins layout_log_n_11_inverse = {87};
      bins layout_log_n_12_forward = {88};
      bins layout_log_n_12_inverse = {89};
      bins layout_log_n_13_forward = {90};
      bins layout_log_n_13_inverse = {91};
      bins n12l8_log_n_10_forward = {148};
      bins n12l8_log_n_10_inverse = {149};
      bins n12l8_log_n_11_forward = {150};
      bins n12l8_log_n_11_inverse = {151};
      bins n12l8_log_n_12_forward = {152};
      bins n12l8_log_n_12_inverse = {153};
    }
  endgroup

  cg_ntt_status status_cg = new();
  cg_ntt_bad_job bad_job_cg = new();
  cg_ntt_param param_cg = new();
  cg_ntt_input_range input_range_cg = new();
  cg_ntt_bus_error bus_error_cg = new();
  cg_ntt_stop stop_cg = new();
  cg_ntt_event event_cg = new();
  cg_ntt_shape shape_cg = new();

  function automatic void hit(int code);
    sample_event = code;
    event_cg.sample();
  endfunction

  // descriptor of the running job
  logic job_inverse;
  int job_log_n;
  int job_limbs;
  longint unsigned job_src;
  longint unsigned job_dst;
  longint unsigned job_scr;
  longint unsigned job_prm;

  // the rules of a valid descriptor that the running job breaks
  function automatic bit [5:1] broken_rules();
    longint unsigned data_bytes;
    longint unsigned begins[4];
    longint unsigned ends[4];
    bit [5:1] rules = '0;
    rules[RULE_LOG_N] = job_log_n < `FRS_NTT_LOGN_MIN || job_log_n > LOG_N_MAX;
    rules[RULE_LIMBS] = job_limbs == 0 || job_limbs > `FRS_NTT_L_MAX;
    rules[RULE_ALIGN] = job_src % 4096 != 0 || job_dst % 4096 != 0 || job_scr % 4096 != 0 ||
                        job_prm % 32 != 0;
    data_bytes = (64'd8 << job_log_n) * longint'(job_limbs);
    begins = '{job_src, job_dst, job_scr, job_prm};
    ends = '{job_src + data_bytes, job_dst + data_bytes, job_scr + (64'd8 << job_log_n),
             job_prm + 16 * longint'(job_limbs)};
    foreach (ends[a])
      if (ends[a] > 64'd1 << 40)
        rules[RULE_END] = 1;
    for (int a = 0; a < 4; a++)
      for (int b = a + 1; b < 4; b++)
        if (begins[a] < ends[b] && begins[b] < ends[a] && !(a == 0 && b == 1 && job_src == job_dst))
          rules[RULE_OVERLAP] = 1;
    return rules;
  endfunction

  function automatic int stop_phase();
    if (seq_state == SEQ_IDLE || (seq_state >= SEQ_VAL_SIZE && seq_state <= SEQ_VAL_DECIDE))
      return PH_VALIDATION;
    if (seq_state == SEQ_SETUP || seq_state == SEQ_CHECK)
      return PH_CHECK;
    if (seq_state == SEQ_BATCH)
      return seq_pass ? PH_PASS2 : PH_PASS1;
    if (seq_state == SEQ_BARRIER)
      return PH_BARRIER;
    if (seq_state == SEQ_FINISH)
      return PH_FINISH;
    return -1;
  endfunction

  // beats of the read window and beats awaiting B, at the port
  longint unsigned read_beats;
  longint unsigned write_beats;
  bit jq_full_q;
  bit cq_full_q;
  bit [5:1] bad_rules;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_beats <= 0;
      write_beats <= 0;
      jq_full_q <= 0;
      cq_full_q <= 0;
    end else begin
      read_beats <= read_beats + (m_axi_arvalid && m_axi_arready ? 64'(m_axi_arlen) + 1 : 0) -
                    (m_axi_rvalid && m_axi_rready ? 1 : 0);
      write_beats <= write_beats + (m_axi_awvalid && m_axi_awready ? 64'(m_axi_awlen) + 1 : 0) -
                     (m_axi_bvalid && m_axi_bready ? 64'(NUM_LANES / 4) : 0);
      if (read_beats >= `FRS_NTT_RD_WINDOW)
        hit(EV_READ_WINDOW_FULL);
      if (write_beats >= `FRS_NTT_WR_WINDOW)
        hit(EV_WRITE_WINDOW_FULL);

      // queues
      jq_full_q <= jq_full;
      cq_full_q <= cq_full;
      if (jq_full && !jq_full_q)
        hit(EV_JOB_QUEUE_FULL);
      if (cq_full && !cq_full_q)
        hit(EV_CPL_QUEUE_FULL);

      // job start
      if (jq_pop) begin
        job_inverse = jq_head[`FRS_NTT_D_INV_BIT];
        job_log_n = int'(jq_head[`FRS_NTT_D_LOGN_LSB+:`FRS_NTT_LOGN_W]);
        job_limbs = int'(jq_head[`FRS_NTT_D_L_LSB+:`FRS_NTT_L_W]);
        job_src = 64'(jq_head[`FRS_NTT_D_SRC_LSB+:`FRS_NTT_AXI_AW]);
        job_dst = 64'(jq_head[`FRS_NTT_D_DST_LSB+:`FRS_NTT_AXI_AW]);
        job_scr = 64'(jq_head[`FRS_NTT_D_SCR_LSB+:`FRS_NTT_AXI_AW]);
        job_prm = 64'(jq_head[`FRS_NTT_D_PRM_LSB+:`FRS_NTT_AXI_AW]);
      end

      // first error or abort
      if (seq_err_now) begin
        sample_stop = stop_phase();
        stop_cg.sample();
      end

      // completion entry
      if (cq_push) begin
        sample_status = int'(cq_push_entry[`FRS_NTT_C_STATUS_LSB+:`FRS_NTT_STATUS_W]);
        status_cg.sample();
        case (sample_status)
          0: begin
            sample_shape = BUILD * 64 + job_log_n * 2 + int'(job_inverse);
            shape_cg.sample();
            if (job_src == job_dst)
              hit(EV_IN_PLACE);
          end
          1: begin
            bad_rules = broken_rules();
            if ($countones(bad_rules) == 1) begin
              for (int r = 1; r <= 5; r++)
                if (bad_rules[r])
                  sample_rule = r;
              bad_job_cg.sample();
            end
          end
          2: begin
            sample_check = int'(cq_push_entry[`FRS_NTT_C_CHECK_LSB+:`FRS_NTT_CHECK_W]);
            param_cg.sample();
          end
          3: begin
            sample_phase = int'(cq_push_entry[`FRS_NTT_C_PHASE_LSB+:`FRS_NTT_PHASE_W]);
            input_range_cg.sample();
          end
          4: begin
            sample_chan = int'(cq_push_entry[`FRS_NTT_C_CHAN_BIT]);
            sample_resp = int'(cq_push_entry[`FRS_NTT_C_RESP_LSB+:2]);
            bus_error_cg.sample();
          end
          default: ;
        endcase
      end
    end
  end

endmodule

bind frs_ntt_top frs_ntt_cover #(
  .LOG_N_MAX(LOG_N_MAX),
  .NUM_LANES(NUM_LANES)
) u_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .jq_pop       (jq_pop),
  .jq_head      (jq_head),
  .jq_full      (jq_full),
  .cq_push      (cq_push),
  .cq_push_entry(cq_push_entry),
  .cq_full      (cq_full),
  .seq_state    (u_seq.state_reg),
  .seq_pass     (u_seq.pass_reg),
  .seq_err_now  (u_seq.err_now),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_arready(m_axi_arready),
  .m_axi_arlen  (m_axi_arlen),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready),
  .m_axi_awvalid(m_axi_awvalid),
  .m_axi_awready(m_axi_awready),
  .m_axi_awlen  (m_axi_awlen),
  .m_axi_bvalid (m_axi_bvalid),
  .m_axi_bready (m_axi_bready)
);
