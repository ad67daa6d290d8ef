`include "frs_ntt_defs.vh"

module ntt_region_props #(
    parameter LOG_N_MAX = 12,
    parameter NUM_LANES = 4
) (
    input                           clk,
    input                           rst_n,
    input                           stop,
    input                           bat_valid,
    input                           bat_inverse,
    input                           bat_pass,
    input  [   `FRS_NTT_LOGN_W-1:0] bat_log_n,
    input  [   `FRS_NTT_LIMB_W-1:0] bat_limb,
    input  [                   7:0] bat_index,
    input                           bat_last,
    input  [   `FRS_NTT_AXI_AW-1:0] bat_rd_base,
    input  [   `FRS_NTT_AXI_AW-1:0] bat_wr_base,
    input                           rd_cmd_ready,
    input                           ld_valid,
    input  [                   1:0] ld_region,
    input  [   (LOG_N_MAX+1)/2-1:0] ld_word,
    input  [                   1:0] ld_beat,
    input                           tbl_ready,
    input                           tbl_ready_buf,
    input                           wr_ready
);

  localparam WORD_W = (LOG_N_MAX + 1) / 2;
  localparam BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;
  localparam [1:0] LAST_BEAT = BEATS - 1;

  wire              rd_cmd_valid;
  wire [       1:0] rd_cmd_region;

  frs_ntt_core #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .bat_valid      (bat_valid),
      .bat_ready      (),
      .bat_inverse    (bat_inverse),
      .bat_pass       (bat_pass),
      .bat_log_n      (bat_log_n),
      .bat_limb       (bat_limb),
      .bat_index      (bat_index),
      .bat_last       (bat_last),
      .bat_rd_base    (bat_rd_base),
      .bat_wr_base    (bat_wr_base),
      .core_idle      (),
      .lane_busy      (),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (),
      .rd_cmd_region  (rd_cmd_region),
      .rd_cmd_word    (),
      .rd_cmd_limb    (),
      .rd_cmd_phase   (),
      .ld_valid       (ld_valid),
      .ld_region      (ld_region),
      .ld_word        (ld_word),
      .ld_beat        (ld_beat),
      .ld_data        ({`FRS_NTT_AXI_DW{1'b0}}),
      .tbl_we         (1'b0),
      .tbl_buf        (1'b0),
      .tbl_kind       (2'd0),
      .tbl_index      ({`FRS_NTT_TBL_IDX_W{1'b0}}),
      .tbl_data       ({`FRS_NTT_RES_W{1'b0}}),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (),
      .tbl_release_buf(),
      .wr_valid       (),
      .wr_ready       (wr_ready),
      .wr_data        (),
      .wr_last        (),
      .wr_addr        (),
      .wr_limb        (),
      .wr_phase       ()
  );

  wire            load_start = u_core.load_start;
  wire [     1:0] ld_ptr = u_core.ld_ptr_reg;
  wire            xf_start = u_core.xf_start;
  wire [     1:0] xf_ptr = u_core.xf_ptr_reg;
  wire            xf_done = u_core.xf_done;
  wire [     1:0] xf_done_region = u_core.xf_done_region;
  wire            ul_start = u_core.ul_start;
  wire [     1:0] ul_ptr = u_core.ul_ptr_reg;
  wire            ul_read_last = u_core.ul_read_last;
  wire [     1:0] ul_region = u_core.ul_region_reg;
  wire            cmd_fire = rd_cmd_valid && rd_cmd_ready;
  wire            seg_back = ld_valid && ld_beat == LAST_BEAT;

  // region states from the start and done events, segments read and returned, and the
  // batch size of each region
  localparam [2:0] FREE = 3'd0;
  localparam [2:0] LOADING = 3'd1;
  localparam [2:0] XFORMING = 3'd2;
  localparam [2:0] XFORMED = 3'd3;
  localparam [2:0] UNLOADING = 3'd4;

  reg init = 1'b1;
  reg [3:0][2:0] state_reg;
  reg [3:0][WORD_W:0] issued_reg;
  reg [3:0][WORD_W:0] returned_reg;
  reg [3:0][WORD_W:0] size_reg;

  wire [WORD_W:0] head_size = {{WORD_W{1'b0}}, 1'b1} << u_core.head_len_log;

  integer r;

  always @(posedge clk) begin
    init <= 1'b0;
    for (r = 0; r < 3; r = r + 1) begin
      if (!rst_n || stop) begin
        state_reg[r]    <= FREE;
        issued_reg[r]   <= {(WORD_W + 1) {1'b0}};
        returned_reg[r] <= {(WORD_W + 1) {1'b0}};
      end else begin
        if (load_start && ld_ptr == r) begin
          state_reg[r] <= LOADING;
          size_reg[r]  <= head_size;
        end else if (xf_start && xf_ptr == r) begin
          state_reg[r] <= XFORMING;
        end else if (xf_done && xf_done_region == r) begin
          state_reg[r] <= XFORMED;
        end else if (ul_start && ul_ptr == r) begin
          state_reg[r] <= UNLOADING;
        end else if (ul_read_last && ul_region == r) begin
          state_reg[r] <= FREE;
        end
        if (load_start && ld_ptr == r) begin
          issued_reg[r]   <= {(WORD_W + 1) {1'b0}};
          returned_reg[r] <= {(WORD_W + 1) {1'b0}};
        end else begin
          issued_reg[r]   <= issued_reg[r] + (cmd_fire && rd_cmd_region == r);
          returned_reg[r] <= returned_reg[r] + (seg_back && ld_region == r);
        end
      end
    end
  end

  // the sequencer sends batches of a valid logN, the read engine returns only segments it was
  // asked for, each into its own region, and the transform reports done only for a region it
  // is transforming
  always @* begin
    if (init) assume (!rst_n);
    assume (!bat_valid || (bat_log_n >= `FRS_NTT_LOGN_MIN && bat_log_n <= LOG_N_MAX));
    assume (!rst_n || stop || !ld_valid || (ld_region < 3
      && returned_reg[ld_region] < issued_reg[ld_region]));
    assume (!rst_n || stop || !xf_done || (xf_done_region < 3
      && state_reg[xf_done_region] == XFORMING));
  end

  // a read names a region held by the load and a row of its batch still unread
  a_cmd_region :
  assert property (@(posedge clk)
    !rst_n || stop || !rd_cmd_valid || (rd_cmd_region < 3
      && state_reg[rd_cmd_region] == LOADING));

  a_cmd_room :
  assert property (@(posedge clk)
    !rst_n || stop || !rd_cmd_valid || rd_cmd_region >= 3
      || issued_reg[rd_cmd_region] < size_reg[rd_cmd_region]);

  a_load_start :
  assert property (@(posedge clk) !rst_n || stop || !load_start || (ld_ptr < 3
    && state_reg[ld_ptr] == FREE));

  // induction invariants: the ghost states against the region bits, and the rows of the batch
  // being loaded, read, in the load's two command stages or still to come
  wire            load_active = u_core.u_load.active_reg;
  wire [     1:0] load_region = u_core.u_load.region_reg;
  wire [WORD_W:0] load_left = {1'b0, u_core.u_load.row_last_reg} - u_core.u_load.row_reg + 1'b1;
  wire            row_valid = u_core.u_load.row_valid_reg;
  wire [     1:0] row_region = u_core.u_load.row_region_reg;
  wire [     1:0] cmd_region = u_core.u_load.cmd_region_reg;
  wire            we_valid = u_core.u_load.we_reg;
  wire [     1:0] we_region = u_core.u_load.we_region_reg;

  a_load_stages :
  assert property (@(posedge clk)
    !rst_n || stop || ((!load_active || (load_region < 3 && state_reg[load_region] == LOADING
      && u_core.u_load.row_reg <= u_core.u_load.row_last_reg
      && {1'b0, u_core.u_load.row_last_reg} + 1'b1 == size_reg[load_region]))
    && (!row_valid || (row_region < 3 && state_reg[row_region] == LOADING))
    && (!we_valid || (we_region < 3 && state_reg[we_region] == LOADING))));

  a_pointers :
  assert property (@(posedge clk)
    !rst_n || stop || (ld_ptr < 3 && xf_ptr < 3 && ul_ptr < 3
      && (!u_core.ul_run_reg || (u_core.ul_region_reg < 3 && u_core.ul_hold_reg))));

  a_unload_region :
  assert property (@(posedge clk)
    !rst_n || stop || !u_core.ul_run_reg || state_reg[u_core.ul_region_reg] == UNLOADING);

  // induction invariants: the unload owns its region, and one last row is pending or queued
  // between the unload's last read and its pop, which keeps ul_start away from a running unload
  wire [1:0] out_rd_ptr = u_core.u_out.rd_ptr_reg;
  wire [1:0] out_wr_ptr = u_core.u_out.wr_ptr_reg;
  wire [2:0] out_level = u_core.u_out.level_reg;

  reg [2:0] out_lasts;
  reg [1:0] out_offset;
  integer e;

  always @* begin
    out_lasts = {2'd0, u_core.ul_pending_reg && u_core.ul_last_reg};
    for (e = 0; e < 4; e = e + 1) begin
      out_offset = e - out_rd_ptr;
      if (out_offset < out_level && u_core.u_out.mem_reg[e][u_core.OUT_W-1]) begin
        out_lasts = out_lasts + 1'b1;
      end
    end
  end

  a_out_queue :
  assert property (@(posedge clk)
    !rst_n || stop || (out_level <= 3'd4 && out_wr_ptr == out_rd_ptr + out_level[1:0]
      && out_lasts == {2'd0, u_core.ul_hold_reg && !u_core.ul_run_reg}));

  // every queued batch has a valid logN
  localparam CMD_W = 2 + `FRS_NTT_LOGN_W + `FRS_NTT_LIMB_W + 8 + 1 + 2 * `FRS_NTT_AXI_AW;
  wire [1:0] queue_rd_ptr = u_core.u_queue.rd_ptr_reg;
  wire [2:0] queue_level = u_core.u_queue.level_reg;
  wire [1:0] queue_wr_ptr = u_core.u_queue.wr_ptr_reg;

  a_queue :
  assert property (@(posedge clk)
    !rst_n || stop || (queue_level <= 3'd4 && queue_wr_ptr == queue_rd_ptr + queue_level[1:0]));

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_queue
      wire [1:0] offset = g - queue_rd_ptr;
      wire [CMD_W-1:0] entry = u_core.u_queue.mem_reg[g];
      wire [`FRS_NTT_LOGN_W-1:0] log_n = entry[CMD_W-3-:`FRS_NTT_LOGN_W];

      a_queued_log_n :
      assert property (@(posedge clk)
        !rst_n || stop || offset >= queue_level || (log_n >= `FRS_NTT_LOGN_MIN
          && log_n <= LOG_N_MAX));
    end
  endgenerate

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_region
      wire busy = u_core.busy[g];
      wire started = u_core.xf_started[g];
      wire done = u_core.xf_done_flag[g];
      wire unloading = u_core.ul_run_reg && u_core.ul_region_reg == g;
      wire [WORD_W:0] words = u_core.g_region[g].words_reg;
      wire [`FRS_NTT_LOGN_W-1:0] len_log = u_core.len_log_reg[g];
      wire [WORD_W:0] pending = (load_active && load_region == g ? load_left : 0)
          + (row_valid && row_region == g) + (rd_cmd_valid && cmd_region == g);

      a_state :
      assert property (@(posedge clk)
        !rst_n || stop || ((state_reg[g] == FREE) == !busy
          && (state_reg[g] == LOADING) == (busy && !started)
          && (state_reg[g] == XFORMING) == (busy && started && !done && !unloading)
          && (state_reg[g] == XFORMED) == (busy && done)
          && (state_reg[g] == UNLOADING) == (busy && started && !done && unloading)));

      a_done_busy :
      assert property (@(posedge clk) !rst_n || stop || !done || busy);

      a_free_quiet :
      assert property (@(posedge clk)
        !rst_n || stop || state_reg[g] != FREE || returned_reg[g] == issued_reg[g]);

      a_rows :
      assert property (@(posedge clk)
        !rst_n || stop || state_reg[g] == FREE || (size_reg[g] == ({{WORD_W{1'b0}}, 1'b1}
          << len_log) && returned_reg[g] <= issued_reg[g] && issued_reg[g] <= size_reg[g]
          && pending <= size_reg[g]
          && words + (we_valid && we_region == g) == returned_reg[g]
          && (state_reg[g] == LOADING ? issued_reg[g] + pending == size_reg[g]
            : (issued_reg[g] == size_reg[g] && returned_reg[g] == size_reg[g]
              && pending == 0))));
    end
  endgenerate

  c_two_loading :
  cover property (@(posedge clk) rst_n && !stop && rd_cmd_valid && state_reg[0] == UNLOADING
    && state_reg[1] == XFORMED);

endmodule
