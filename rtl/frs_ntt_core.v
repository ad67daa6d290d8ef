`include "frs_ntt_defs.vh"

module frs_ntt_core #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16
) (
    input                           clk,
    input                           rst_n,
    input                           stop,
    input                           bat_valid,
    output                          bat_ready,
    input                           bat_inverse,
    input                           bat_pass,
    input  [   `FRS_NTT_LOGN_W-1:0] bat_log_n,
    input  [   `FRS_NTT_LIMB_W-1:0] bat_limb,
    input  [                   7:0] bat_index,
    input                           bat_last,
    input  [   `FRS_NTT_AXI_AW-1:0] bat_rd_base,
    input  [   `FRS_NTT_AXI_AW-1:0] bat_wr_base,
    output                          core_idle,
    output                          lane_busy,
    output                          rd_cmd_valid,
    input                           rd_cmd_ready,
    output [   `FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    output [                   1:0] rd_cmd_region,
    output [   (LOG_N_MAX+1)/2-1:0] rd_cmd_word,
    output [   `FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    output [  `FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input                           ld_valid,
    input  [                   1:0] ld_region,
    input  [   (LOG_N_MAX+1)/2-1:0] ld_word,
    input  [                   1:0] ld_beat,
    input  [   `FRS_NTT_AXI_DW-1:0] ld_data,
    input                           tbl_we,
    input                           tbl_buf,
    input  [                   1:0] tbl_kind,
    input  [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    input  [    `FRS_NTT_RES_W-1:0] tbl_data,
    input                           tbl_ready,
    input                           tbl_ready_buf,
    output                          tbl_release,
    output                          tbl_release_buf,
    output                          wr_valid,
    input                           wr_ready,
    output [   `FRS_NTT_AXI_DW-1:0] wr_data,
    output                          wr_last,
    output [   `FRS_NTT_AXI_AW-1:0] wr_addr,
    output [   `FRS_NTT_LIMB_W-1:0] wr_limb,
    output [  `FRS_NTT_PHASE_W-1:0] wr_phase
);

  localparam WORD_W = (LOG_N_MAX + 1) / 2;
  localparam AW = `FRS_NTT_AXI_AW;
  localparam RES_W = `FRS_NTT_RES_W;
  localparam LOGN_W = `FRS_NTT_LOGN_W;
  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam EXP_W = `FRS_NTT_EXP_W;
  localparam DATA_W = RES_W * NUM_LANES;
  localparam REGIONS = 3;

  // per-region state is sized for every value of a 2-bit region index, the
  // fourth entry is never used
  localparam SLOTS = 4;
  localparam integer WORD_INT = WORD_W;
  localparam [`FRS_NTT_LOGN_W-1:0] WORD_LOG = WORD_INT[`FRS_NTT_LOGN_W-1:0];

  // batch queue
  localparam CMD_W = 2 + LOGN_W + LIMB_W + 8 + 1 + 2 * AW;
  localparam CMD_DEPTH = 4;

  wire             queue_rst_n = rst_n && !stop;
  wire             queue_full;
  wire             queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CMD_W-1:0] queue_head;
  wire             load_start;

  frs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH),
      .CNT_W(3)
  ) u_queue (
      .clk(clk),
      .rst_n(queue_rst_n),
      .push(bat_valid && !queue_full && !stop),
      .push_data({
        bat_inverse, bat_pass, bat_log_n, bat_limb, bat_index, bat_last, bat_rd_base, bat_wr_base
      }),
      .full(queue_full),
      .pop(load_start),
      .pop_data(queue_head),
      .empty(queue_empty),
      .level(queue_level)
  );

  assign bat_ready = !queue_full && !stop;

  wire              head_inverse = queue_head[CMD_W-1];
  wire              head_pass = queue_head[CMD_W-2];
  wire [LOGN_W-1:0] head_log_n = queue_head[CMD_W-3-:LOGN_W];
  wire [LIMB_W-1:0] head_limb = queue_head[CMD_W-3-LOGN_W-:LIMB_W];
  wire [       7:0] head_index = queue_head[2*AW+1+:8];
  wire              head_last = queue_head[2*AW];
  wire [    AW-1:0] head_rd_base = queue_head[AW+:AW];
  wire [    AW-1:0] head_wr_base = queue_head[0+:AW];

  // pass 1 forward and pass 2 inverse run over N1, the other two over N2
  wire              head_long = (head_pass == head_inverse);
  wire [LOGN_W-1:0] head_len_log = head_long ? (head_log_n + 1'b1) >> 1 : head_log_n >> 1;

  // logN of the running job for the twiddle lookups
  reg  [LOGN_W-1:0] job_log_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_log_n_reg <= {LOGN_W{1'b0}};
    end else if (bat_valid && bat_ready) begin
      job_log_n_reg <= bat_log_n;
    end
  end

  // regions, loaded, transformed and unloaded in turn
  reg  [       1:0] ld_ptr_reg;
  reg  [       1:0] xf_ptr_reg;
  reg  [       1:0] ul_ptr_reg;
  wire [ SLOTS-1:0] busy;
  wire [ SLOTS-1:0] xf_started;
  wire [ SLOTS-1:0] xf_done_flag;
  wire [  WORD_W:0] count        [0:SLOTS-1];
  reg               inverse_reg  [0:SLOTS-1];
  reg               pass_reg     [0:SLOTS-1];
  reg  [LOGN_W-1:0] log_n_reg    [0:SLOTS-1];
  reg  [LOGN_W-1:0] len_log_reg  [0:SLOTS-1];
  reg  [LIMB_W-1:0] limb_reg     [0:SLOTS-1];
  reg  [       7:0] index_reg    [0:SLOTS-1];
  reg               last_reg     [0:SLOTS-1];
  reg  [    AW-1:0] wr_base_reg  [0:SLOTS-1];

  function [1:0] next_region;
    input [1:0] region;
    begin
      next_region = (region == 2'd2) ? 2'd0 : region + 1'b1;
    end
  endfunction

  // load
  wire              load_busy;
  wire              load_we;
  wire [       1:0] load_region;
  wire [WORD_W-1:0] load_word;
  wire [DATA_W-1:0] load_data;

  assign load_start = !queue_empty && !busy[ld_ptr_reg] && !load_busy && !stop;

  frs_ntt_load #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES),
      .WORD_W   (WORD_W)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .start        (load_start),
      .start_region (ld_ptr_reg),
      .start_log_n  (head_log_n),
      .start_len_log(head_len_log),
      .start_inverse(head_inverse),
      .start_pass   (head_pass),
      .start_limb   (head_limb),
      .start_index  (head_index),
      .start_rd_base(head_rd_base),
      .busy         (load_busy),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_region(rd_cmd_region),
      .rd_cmd_word  (rd_cmd_word),
      .rd_cmd_limb  (rd_cmd_limb),
      .rd_cmd_phase (rd_cmd_phase),
      .ld_valid     (ld_valid),
      .ld_region    (ld_region),
      .ld_word      (ld_word),
      .ld_beat      (ld_beat),
      .ld_data      (ld_data),
      .buf_we       (load_we),
      .buf_region   (load_region),
      .buf_word     (load_word),
      .buf_data     (load_data)
  );

  // table buffers, valid from tbl_ready to the release
  reg  [1:0] tbl_valid_reg;
  reg        release_reg;
  reg        release_buf_reg;

  wire       xf_done;
  wire [1:0] xf_done_region;
  wire       xf_done_release;
  wire       xf_done_buf;

  genvar table_buf;
  generate
    for (table_buf = 0; table_buf < 2; table_buf = table_buf + 1) begin : g_table
      always @(posedge clk) begin
        if (!rst_n || stop) begin
          tbl_valid_reg[table_buf] <= 1'b0;
        end else if (tbl_ready && (tbl_ready_buf == table_buf)) begin
          tbl_valid_reg[table_buf] <= 1'b1;
        end else if (xf_done && xf_done_release && (xf_done_buf == table_buf)) begin
          tbl_valid_reg[table_buf] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      release_reg     <= 1'b0;
      release_buf_reg <= 1'b0;
    end else begin
      release_reg     <= xf_done && xf_done_release;
      release_buf_reg <= xf_done_buf;
    end
  end

  assign tbl_release     = release_reg;
  assign tbl_release_buf = release_buf_reg;

  // transform
  wire [1:0] xf = xf_ptr_reg;
  wire xf_busy;
  wire xf_active;
  wire xf_loaded = (count[xf] == ({{WORD_W{1'b0}}, 1'b1} << len_log_reg[xf]));
  wire xf_table = tbl_valid_reg[limb_reg[xf][0]];
  wire xf_start = busy[xf] && !xf_started[xf] && xf_loaded && xf_table && !xf_busy && !stop;

  wire tw_req_valid;
  wire tw_req_buf;
  wire [EXP_W-1:0] tw_req_exp;
  wire tw_out_valid;
  wire [RES_W-1:0] tw_out;
  wire [2*RES_W-1:0] buf_q;
  wire [2*RES_W-1:0] buf_qinv;

  wire xf_rd_en;
  wire [1:0] xf_rd_region;
  wire [WORD_W-2:0] xf_rd_addr0;
  wire [WORD_W-2:0] xf_rd_addr1;
  wire [DATA_W-1:0] xf_rd_data0;
  wire [DATA_W-1:0] xf_rd_data1;
  wire xf_wr_en;
  wire [1:0] xf_wr_region;
  wire [WORD_W-2:0] xf_wr_addr0;
  wire [WORD_W-2:0] xf_wr_addr1;
  wire [DATA_W-1:0] xf_wr_data0;
  wire [DATA_W-1:0] xf_wr_data1;

  frs_ntt_xform #(
      .NUM_LANES(NUM_LANES),
      .WORD_W   (WORD_W)
  ) u_xform (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .start        (xf_start),
      .start_region (xf),
      .start_log_n  (log_n_reg[xf]),
      .start_len_log(len_log_reg[xf]),
      .start_inverse(inverse_reg[xf]),
      .start_nega   (pass_reg[xf] == inverse_reg[xf]),
      .start_buf    (limb_reg[xf][0]),
      .start_release(last_reg[xf] && pass_reg[xf]),
      .busy         (xf_busy),
      .active       (xf_active),
      .done         (xf_done),
      .done_region  (xf_done_region),
      .done_release (xf_done_release),
      .done_buf     (xf_done_buf),
      .lane_busy    (lane_busy),
      .tw_req_valid (tw_req_valid),
      .tw_req_buf   (tw_req_buf),
      .tw_req_exp   (tw_req_exp),
      .tw_out_valid (tw_out_valid),
      .tw_out       (tw_out),
      .buf_q        (buf_q),
      .buf_qinv     (buf_qinv),
      .rd_en        (xf_rd_en),
      .rd_region    (xf_rd_region),
      .rd_addr0     (xf_rd_addr0),
      .rd_addr1     (xf_rd_addr1),
      .rd_data0     (xf_rd_data0),
      .rd_data1     (xf_rd_data1),
      .wr_en        (xf_wr_en),
      .wr_region    (xf_wr_region),
      .wr_addr0     (xf_wr_addr0),
      .wr_addr1     (xf_wr_addr1),
      .wr_data0     (xf_wr_data0),
      .wr_data1     (xf_wr_data1)
  );

  // unload reads, output order r = 0 .. n-1
  localparam OUT_DEPTH = 4;
  localparam OUT_W = DATA_W + 2;

  reg ul_hold_reg;
  reg ul_run_reg;
  reg [1:0] ul_region_reg;
  reg [WORD_W-1:0] ul_row_reg;
  reg [WORD_W-1:0] ul_row_last_reg;
  reg [LOGN_W-1:0] ul_len_log_reg;
  reg ul_inverse_reg;
  reg ul_pass_reg;
  reg [LOGN_W-1:0] ul_log_n_reg;
  reg [LIMB_W-1:0] ul_limb_reg;
  reg [7:0] ul_index_reg;
  reg [AW-1:0] ul_wr_base_reg;
  reg ul_pending_reg;
  reg ul_first_reg;
  reg ul_last_reg;

  // the read credit keeps the output queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_empty;
  wire [2:0] out_level;
  wire [OUT_W-1:0] out_head;
  wire ul_ready;
  wire ul_idle;
  wire [DATA_W-1:0] ul_rd_data;

  wire [1:0] ul = ul_ptr_reg;
  wire ul_start = xf_done_flag[ul] && !ul_hold_reg && !stop;
  wire ul_read = ul_run_reg && ({1'b0, out_level} + {3'b000, ul_pending_reg} < OUT_DEPTH);
  wire ul_read_last = ul_read && (ul_row_reg == ul_row_last_reg);
  wire out_pop = !out_empty && ul_ready;

  function [WORD_W-1:0] reverse;
    input [WORD_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[WORD_W-1-bit_index];
      end
    end
  endfunction

  // the forward transform leaves its output in bit-reversed order
  wire [WORD_W-1:0] ul_row_reversed = reverse(ul_row_reg) >> (WORD_LOG - ul_len_log_reg);
  wire [WORD_W-1:0] ul_word = ul_inverse_reg ? ul_row_reg : ul_row_reversed;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      ul_hold_reg    <= 1'b0;
      ul_run_reg     <= 1'b0;
      ul_pending_reg <= 1'b0;
    end else begin
      if (ul_start) begin
        ul_hold_reg <= 1'b1;
      end else if (out_pop && out_head[OUT_W-1]) begin
        ul_hold_reg <= 1'b0;
      end
      if (ul_start) begin
        ul_run_reg <= 1'b1;
      end else if (ul_read_last) begin
        ul_run_reg <= 1'b0;
      end
      ul_pending_reg <= ul_read;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ul_region_reg   <= 2'd0;
      ul_row_reg      <= {WORD_W{1'b0}};
      ul_row_last_reg <= {WORD_W{1'b0}};
      ul_len_log_reg  <= {LOGN_W{1'b0}};
      ul_inverse_reg  <= 1'b0;
      ul_pass_reg     <= 1'b0;
      ul_log_n_reg    <= {LOGN_W{1'b0}};
      ul_limb_reg     <= {LIMB_W{1'b0}};
      ul_index_reg    <= 8'd0;
      ul_wr_base_reg  <= {AW{1'b0}};
    end else if (ul_start) begin
      ul_region_reg   <= ul;
      ul_row_reg      <= {WORD_W{1'b0}};
      ul_row_last_reg <= ~({WORD_W{1'b1}} << len_log_reg[ul]);
      ul_len_log_reg  <= len_log_reg[ul];
      ul_inverse_reg  <= inverse_reg[ul];
      ul_pass_reg     <= pass_reg[ul];
      ul_log_n_reg    <= log_n_reg[ul];
      ul_limb_reg     <= limb_reg[ul];
      ul_index_reg    <= index_reg[ul];
      ul_wr_base_reg  <= wr_base_reg[ul];
    end else if (ul_read) begin
      ul_row_reg <= ul_row_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ul_read) begin
      ul_first_reg <= (ul_row_reg == {WORD_W{1'b0}});
      ul_last_reg  <= (ul_row_reg == ul_row_last_reg);
    end
  end

  frs_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(3)
  ) u_out (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (ul_pending_reg),
      .push_data({ul_last_reg, ul_first_reg, ul_rd_data}),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .level    (out_level)
  );

  // region bookkeeping
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      ld_ptr_reg <= 2'd0;
      xf_ptr_reg <= 2'd0;
      ul_ptr_reg <= 2'd0;
    end else begin
      if (load_start) begin
        ld_ptr_reg <= next_region(ld_ptr_reg);
      end
      if (xf_start) begin
        xf_ptr_reg <= next_region(xf_ptr_reg);
      end
      if (ul_start) begin
        ul_ptr_reg <= next_region(ul_ptr_reg);
      end
    end
  end

  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      localparam [1:0] REGION = region;

      reg            busy_bit_reg;
      reg            started_bit_reg;
      reg            done_bit_reg;
      reg [WORD_W:0] words_reg;

      always @(posedge clk) begin
        if (!rst_n || stop) begin
          busy_bit_reg    <= 1'b0;
          started_bit_reg <= 1'b0;
          done_bit_reg    <= 1'b0;
          words_reg       <= {(WORD_W + 1) {1'b0}};
        end else begin
          if (load_start && (ld_ptr_reg == REGION)) begin
            busy_bit_reg <= 1'b1;
          end else if (ul_read_last && (ul_region_reg == REGION)) begin
            busy_bit_reg <= 1'b0;
          end
          if (load_start && (ld_ptr_reg == REGION)) begin
            started_bit_reg <= 1'b0;
          end else if (xf_start && (xf == REGION)) begin
            started_bit_reg <= 1'b1;
          end
          if (xf_done && (xf_done_region == REGION)) begin
            done_bit_reg <= 1'b1;
          end else if (ul_start && (ul == REGION)) begin
            done_bit_reg <= 1'b0;
          end
          if (load_start && (ld_ptr_reg == REGION)) begin
            words_reg <= {(WORD_W + 1) {1'b0}};
          end else if (load_we && (load_region == REGION)) begin
            words_reg <= words_reg + 1'b1;
          end
        end
      end

      assign busy[region] = busy_bit_reg;
      assign xf_started[region] = started_bit_reg;
      assign xf_done_flag[region] = done_bit_reg;
      assign count[region] = words_reg;
    end
  endgenerate

  assign busy[SLOTS-1]         = 1'b1;
  assign xf_started[SLOTS-1]   = 1'b1;
  assign xf_done_flag[SLOTS-1] = 1'b0;
  assign count[SLOTS-1]        = {(WORD_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (load_start) begin
      inverse_reg[ld_ptr_reg] <= head_inverse;
      pass_reg[ld_ptr_reg]    <= head_pass;
      log_n_reg[ld_ptr_reg]   <= head_log_n;
      len_log_reg[ld_ptr_reg] <= head_len_log;
      limb_reg[ld_ptr_reg]    <= head_limb;
      index_reg[ld_ptr_reg]   <= head_index;
      last_reg[ld_ptr_reg]    <= head_last;
      wr_base_reg[ld_ptr_reg] <= head_wr_base;
    end
  end

  // lane buffer
  frs_ntt_buf #(
      .WORD_W   (WORD_W),
      .NUM_LANES(NUM_LANES)
  ) u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld_we       (load_we),
      .ld_region   (load_region),
      .ld_word     (load_word),
      .ld_data     (load_data),
      .xf_rd_en    (xf_rd_en),
      .xf_rd_region(xf_rd_region),
      .xf_rd_addr0 (xf_rd_addr0),
      .xf_rd_addr1 (xf_rd_addr1),
      .xf_rd_data0 (xf_rd_data0),
      .xf_rd_data1 (xf_rd_data1),
      .xf_wr_en    (xf_wr_en),
      .xf_wr_region(xf_wr_region),
      .xf_wr_addr0 (xf_wr_addr0),
      .xf_wr_addr1 (xf_wr_addr1),
      .xf_wr_data0 (xf_wr_data0),
      .xf_wr_data1 (xf_wr_data1),
      .ul_rd_en    (ul_read),
      .ul_rd_region(ul_region_reg),
      .ul_rd_word  (ul_word),
      .ul_rd_data  (ul_rd_data)
  );

  // twiddle tables
  wire               fac_req_valid;
  wire               fac_req_buf;
  wire [4*EXP_W-1:0] fac_req_exp;
  wire               fac_out_valid;
  wire [4*RES_W-1:0] fac_out;

  frs_ntt_twiddle #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_twiddle (
      .clk            (clk),
      .rst_n          (rst_n),
      .log_n          (job_log_n_reg),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (release_reg),
      .tbl_release_buf(release_buf_reg),
      .buf_q          (buf_q),
      .buf_qinv       (buf_qinv),
      .tw_req_valid   (tw_req_valid),
      .tw_req_buf     (tw_req_buf),
      .tw_req_exp     (tw_req_exp),
      .tw_out_valid   (tw_out_valid),
      .tw_out         (tw_out),
      .fac_req_valid  (fac_req_valid),
      .fac_req_buf    (fac_req_buf),
      .fac_req_exp    (fac_req_exp),
      .fac_out_valid  (fac_out_valid),
      .fac_out        (fac_out)
  );

  // factors, corner turn and write segments
  frs_ntt_unload #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_unload (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .ul_valid     (!out_empty),
      .ul_ready     (ul_ready),
      .ul_word      (out_head[DATA_W-1:0]),
      .ul_first     (out_head[DATA_W]),
      .ul_last      (out_head[DATA_W+1]),
      .ul_inverse   (ul_inverse_reg),
      .ul_pass      (ul_pass_reg),
      .ul_log_n     (ul_log_n_reg),
      .ul_limb      (ul_limb_reg),
      .ul_index     (ul_index_reg),
      .ul_wr_base   (ul_wr_base_reg),
      .fac_req_valid(fac_req_valid),
      .fac_req_buf  (fac_req_buf),
      .fac_req_exp  (fac_req_exp),
      .fac_out_valid(fac_out_valid),
      .fac_out      (fac_out),
      .buf_q        (buf_q),
      .buf_qinv     (buf_qinv),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_addr      (wr_addr),
      .wr_limb      (wr_limb),
      .wr_phase     (wr_phase),
      .ul_idle      (ul_idle)
  );

  assign core_idle = queue_empty && !(|busy[REGIONS-1:0]) && !load_busy && !xf_active && !ul_hold_reg && ul_idle;

endmodule
