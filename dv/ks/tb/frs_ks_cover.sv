interface frs_ks_cover (
  input logic       clk,
  input logic       rst_n,
  input logic       m_axi_arvalid,
  input logic       m_axi_arready,
  input logic [7:0] m_axi_arlen,
  input logic       m_axi_awvalid,
  input logic       m_axi_awready,
  input logic [7:0] m_axi_awlen,
  input logic       m_axi_bvalid,
  input logic       m_axi_bready,
  input logic       irq
);

  // One completed job, sampled by the environment. Sizes are classed by the
  // environment against the build: 0 smallest, 1 between, 2 largest.
  int sample_log_n_class;
  int sample_l_class;
  int sample_k_class;
  int sample_dnum;
  int sample_alpha;
  int sample_below_top;
  int sample_status;
  int sample_step;
  int sample_area;
  int sample_check;
  int sample_channel;
  int sample_resp;
  int sample_event;

  localparam int EV_JOB_QUEUE_FULL = 0;
  localparam int EV_CPL_QUEUE_FULL = 1;
  localparam int EV_CHAIN = 2;
  localparam int EV_ABORT_QUEUED = 3;
  localparam int EV_RESET_IN_JOB = 4;
  localparam int EV_AREA_AT_TOP = 5;
  localparam int EV_SCRATCH_CHANGED = 6;

  covergroup cg_shape;
    cp_log_n: coverpoint sample_log_n_class {
      bins smallest = {0};
      bins between = {1};
      bins largest = {2};
    }
    cp_l: coverpoint sample_l_class {
      bins one = {0};
      bins between = {1};
      bins largest = {2};
    }
    cp_k: coverpoint sample_k_class {
      bins one = {0};
      bins between = {1};
      bins largest = {2};
    }
    cp_digits: coverpoint sample_dnum {
      bins one = {1};
      bins two = {2};
      bins many = {[3 : 24]};
    }
    cp_alpha: coverpoint sample_alpha {
      bins one = {1};
      bins more = {[2 : 8]};
    }
    cp_level: coverpoint sample_below_top {
      bins top = {0};
      bins below = {1};
    }
    x_digits_k: cross cp_digits, cp_k;
  endgroup

  covergroup cg_status;
    cp_status: coverpoint sample_status {
      bins ok = {0};
      bins bad_job = {1};
      bins param = {2};
      bins input_range = {3};
      bins bus_error = {4};
      bins aborted = {5};
    }
    cp_step: coverpoint sample_step {
      bins step[] = {[0 : 4]};
    }
    cp_area: coverpoint sample_area {
      bins area[] = {[0 : 4]};
    }
    cp_check: coverpoint sample_check {
      bins check[] = {[1 : 7]};
    }
    cp_channel: coverpoint sample_channel {
      bins r = {0};
      bins b = {1};
    }
    cp_resp: coverpoint sample_resp {
      bins slverr = {2};
      bins decerr = {3};
    }
    x_status_step: cross cp_status, cp_step {
      ignore_bins others = binsof(cp_status) intersect {0, 1, 2};
    }
    x_channel_step: cross cp_channel, cp_step;
    x_range_area: cross cp_status, cp_area {
      ignore_bins others = binsof(cp_status) intersect {0, 1, 2, 5};
    }
  endgroup

  covergroup cg_event;
    cp_event: coverpoint sample_event {
      bins job_queue_full = {EV_JOB_QUEUE_FULL};
      bins cpl_queue_full = {EV_CPL_QUEUE_FULL};
      bins chain = {EV_CHAIN};
      bins abort_queued = {EV_ABORT_QUEUED};
      bins reset_in_job = {EV_RESET_IN_JOB};
      bins area_at_top = {EV_AREA_AT_TOP};
      bins scratch_changed = {EV_SCRATCH_CHANGED};
    }
  endgroup

  // bursts of every length and write bursts in flight
  int wr_in_flight;

  covergroup cg_bus @(posedge clk);
    cp_arlen: coverpoint m_axi_arlen iff (rst_n && m_axi_arvalid && m_axi_arready) {
      bins one = {0};
      bins some = {[1 : 14]};
      bins full = {15};
    }
    cp_awlen: coverpoint m_axi_awlen iff (rst_n && m_axi_awvalid && m_axi_awready) {
      bins one = {0};
      bins some = {[1 : 14]};
      bins full = {15};
    }
    cp_wr_in_flight: coverpoint wr_in_flight iff (rst_n) {
      bins none = {0};
      bins some = {[1 : 7]};
      bins full = {8};
    }
    cp_irq: coverpoint irq iff (rst_n);
  endgroup

  cg_shape shape_cg = new();
  cg_status status_cg = new();
  cg_event event_cg = new();
  cg_bus bus_cg = new();

  always @(posedge clk)
    if (!rst_n)
      wr_in_flight <= 0;
    else
      wr_in_flight <= wr_in_flight + int'(m_axi_awvalid && m_axi_awready) -
                      int'(m_axi_bvalid && m_axi_bready);

  function automatic void sample_job(int log_n_class, int l_class, int k_class, int dnum,
                                     int alpha, int below_top, int status, int step, int area,
                                     int check, int channel, int resp);
    sample_log_n_class = log_n_class;
    sample_l_class = l_class;
    sample_k_class = k_class;
    sample_dnum = dnum;
    sample_alpha = alpha;
    sample_below_top = below_top;
    sample_status = status;
    sample_step = step;
    sample_area = area;
    sample_check = check;
    sample_channel = channel;
    sample_resp = resp;
    if (status == 0)
      shape_cg.sample();
    status_cg.sample();
  endfunction

  function automatic void sample_ev(int ev);
    sample_event = ev;
    event_cg.sample();
  endfunction

endinterface
