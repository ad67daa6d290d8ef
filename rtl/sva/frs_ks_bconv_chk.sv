`include "frs_ks_defs.vh"

module frs_ks_bconv_chk #(
    parameter K_MAX     = 8,
    parameter PIPE_LAT  = 19,
    parameter OUT_DEPTH = 28,
    parameter OUT_CNT_W = 5
) (
    input                      clk,
    input                      rst_n,
    input                      job_start,
    input                      stop,
    input                      cmd_valid,
    input                      cmd_ready,
    input [  `FRS_KS_BC_W-1:0] cmd,
    input                      mat_rd_en,
    input                      bc_rd_valid,
    input                      bc_rd_ready,
    input [  `FRS_KS_RC_W-1:0] bc_rd_cmd,
    input                      bc_wr_valid,
    input                      bc_wr_ready,
    input [  `FRS_KS_WC_W-1:0] bc_wr_cmd,
    input                      bc_wdata_valid,
    input                      bc_wdata_ready,
    input [`FRS_KS_AXI_DW-1:0] bc_wdata,
    input                      conv_busy,
    input                      bconv_idle,
    input [               1:0] tile_full,
    input [         K_MAX-1:0] tile_wr_en,
    input [               6:0] tile_wr_addr,
    input                      tile_release,
    input                      issue,
    input                      swap,
    input                      bank_load,
    input                      cur_active,
    input                      cur_half,
    input [               5:0] cur_word,
    input                      par,
    input [     OUT_CNT_W-1:0] occ,
    input [     OUT_CNT_W-1:0] out_level,
    input                      out_push,
    input                      out_pop
);

  localparam ROW_BEATS = 64;

  wire clear = stop || job_start;

  // beats written into each row of each half since the half was last released
  int written[2][K_MAX];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int h = 0; h < 2; h++) begin
        for (int r = 0; r < K_MAX; r++) written[h][r] <= 0;
      end
    end else begin
      for (int r = 0; r < K_MAX; r++) begin
        if (tile_wr_en[r]) written[tile_wr_addr[6]][r] <= written[tile_wr_addr[6]][r] + 1;
      end
      if (tile_release) begin
        for (int r = 0; r < K_MAX; r++) written[cur_half][r] <= 0;
      end
    end
  end

  // a full half holds rows 0 to S - 1 complete and nothing else
  function automatic bit rows_whole(input int h);
    bit ended = 1'b0;
    if (written[h][0] != ROW_BEATS) return 1'b0;
    for (int r = 1; r < K_MAX; r++) begin
      if (written[h][r] == 0) ended = 1'b1;
      else if (ended || written[h][r] != ROW_BEATS) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [1:0] full_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) full_seen <= 2'b00;
    else full_seen <= tile_full;
  end

  // tile hand-over
  a_load_into_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (|tile_wr_en) |-> !tile_full[tile_wr_addr[6]])
  else $error("%m: tile write into full half %0d", $sampled(tile_wr_addr[6]));

  for (genvar h = 0; h < 2; h++) begin : g_half
    a_full_whole :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      tile_full[h] && !full_seen[h] |-> rows_whole(
        h
    ))
    else $error("%m: half %0d marked full without whole rows", h);

    for (genvar r = 0; r < K_MAX; r++) begin : g_row
      a_row_beats :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
        tile_wr_en[r] && tile_wr_addr[6] == h |-> written[h][r] < ROW_BEATS)
      else $error("%m: row %0d of half %0d written past its 64 beats", r, h);
    end
  end

  a_read_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> tile_full[cur_half])
  else $error("%m: output beat read from half %0d before its load ended", $sampled(cur_half));

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    tile_release |-> tile_full[cur_half] && issue)
  else $error("%m: release of half %0d that is not full", $sampled(cur_half));

  // output order: 64 beats a target in word order, targets whole
  int target_beats;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) target_beats <= 0;
    else if (swap) target_beats <= 0;
    else if (issue) target_beats <= target_beats + 1;
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    issue |-> cur_active && (int'(cur_word) == target_beats))
  else $error("%m: beat %0d issued as word %0d", $sampled(target_beats), $sampled(cur_word));

  a_target_whole :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    swap && cur_active |-> issue && (target_beats == ROW_BEATS - 1))
  else $error("%m: next target started after %0d beats", $sampled(target_beats));

  // constants: a bank is rewritten only when no beat of its parity is in flight
  logic [PIPE_LAT-1:0] flight;
  logic [PIPE_LAT-1:0] flight_par;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flight <= '0;
    end else begin
      flight <= {flight[PIPE_LAT-2:0], issue};
    end
    flight_par <= {flight_par[PIPE_LAT-2:0], par};
  end

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bank_load |-> (flight & ~(flight_par ^ {PIPE_LAT{par}})) == '0)
  else $error("%m: constants of parity %0b replaced with beats in flight", $sampled(par));

  a_bank_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || clear) swap |=> bank_load)
  else $error("%m: constants loaded late for the first beat of a target");

  a_push_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_push == flight[PIPE_LAT-1])
  else
    $error(
        "%m: output pushed %0b with beat valid %0b",
        $sampled(
            out_push
        ),
        $sampled(
            flight[PIPE_LAT-1]
        )
    );

  // output queue: the credit counts every beat in flight or queued
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    occ == out_level + OUT_CNT_W'($countones(
      flight
  )))
  else
    $error(
        "%m: credit %0d with %0d queued and %0d in flight",
        $sampled(
            occ
        ),
        $sampled(
            out_level
        ),
        $countones(
            $sampled(flight)
        )
    );

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) occ <= OUT_CNT_W'(OUT_DEPTH))
  else $error("%m: credit %0d above the queue depth", $sampled(occ));

  // no output beat ahead of its write command
  longint targets_started;
  longint beats_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      targets_started <= 0;
      beats_sent      <= 0;
    end else begin
      targets_started <= targets_started + longint'(swap);
      beats_sent      <= beats_sent + longint'(out_pop);
    end
  end

  a_beats_after_command :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    out_pop |-> beats_sent < ROW_BEATS * targets_started)
  else
    $error(
        "%m: output beat %0d with %0d targets started",
        $sampled(
            beats_sent
        ),
        $sampled(
            targets_started
        )
    );

  // commands
  a_cmd_sizes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cmd_valid && cmd_ready |->
      cmd[`FRS_KS_BC_S] >= 1 && cmd[`FRS_KS_BC_S] <= K_MAX && cmd[`FRS_KS_BC_T] >= 1)
  else
    $error(
        "%m: command with S %0d, T %0d", $sampled(cmd[`FRS_KS_BC_S]), $sampled(cmd[`FRS_KS_BC_T])
    );

  a_rd_fields :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_rd_valid |-> bc_rd_cmd[`FRS_KS_RC_BEATS] == ROW_BEATS
                 && bc_rd_cmd[`FRS_KS_RC_AREA] == `FRS_KS_AREA_SCRATCH)
  else
    $error(
        "%m: read command of %0d beats in area %0d",
        $sampled(
            bc_rd_cmd[`FRS_KS_RC_BEATS]
        ),
        $sampled(
            bc_rd_cmd[`FRS_KS_RC_AREA]
        )
    );

  a_wr_fields :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_wr_valid |-> bc_wr_cmd[`FRS_KS_WC_BEATS] == ROW_BEATS
                 && bc_wr_cmd[`FRS_KS_WC_AREA] == `FRS_KS_AREA_SCRATCH)
  else
    $error(
        "%m: write command of %0d beats in area %0d",
        $sampled(
            bc_wr_cmd[`FRS_KS_WC_BEATS]
        ),
        $sampled(
            bc_wr_cmd[`FRS_KS_WC_AREA]
        )
    );

  // handshakes held until taken
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_rd_valid && !bc_rd_ready |=> bc_rd_valid && $stable(
      bc_rd_cmd
  ))
  else $error("%m: read command withdrawn or changed before it was taken");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_wr_valid && !bc_wr_ready |=> bc_wr_valid && $stable(
      bc_wr_cmd
  ))
  else $error("%m: write command withdrawn or changed before it was taken");

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_wdata_valid && !bc_wdata_ready |=> bc_wdata_valid && $stable(
      bc_wdata
  ))
  else $error("%m: output beat withdrawn or changed before it was taken");

  a_wdata_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_wdata_valid |-> bc_wdata[63:36] == '0 && bc_wdata[127:100] == '0
                    && bc_wdata[191:164] == '0 && bc_wdata[255:228] == '0)
  else $error("%m: output word with bits 63:36 set");

  // stop and idle
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |-> !bc_rd_valid && !bc_wr_valid && !bc_wdata_valid && !cmd_ready && !mat_rd_en)
  else $error("%m: request or ready while stopped");

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stop ##1 stop |-> bconv_idle)
  else $error("%m: not idle one cycle into stop");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    bconv_idle |-> !bc_rd_valid && !bc_wr_valid && !bc_wdata_valid && !conv_busy)
  else $error("%m: idle with a request or a beat");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) conv_busy == issue)
  else $error("%m: conv_busy %0b with issue %0b", $sampled(conv_busy), $sampled(issue));

endmodule

bind frs_ks_bconv frs_ks_bconv_chk #(
    .K_MAX    (K_MAX),
    .PIPE_LAT (PIPE_LAT),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_CNT_W(OUT_CNT_W)
) u_bconv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .stop          (stop),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd           (cmd),
    .mat_rd_en     (mat_rd_en),
    .bc_rd_valid   (bc_rd_valid),
    .bc_rd_ready   (bc_rd_ready),
    .bc_rd_cmd     (bc_rd_cmd),
    .bc_wr_valid   (bc_wr_valid),
    .bc_wr_ready   (bc_wr_ready),
    .bc_wr_cmd     (bc_wr_cmd),
    .bc_wdata_valid(bc_wdata_valid),
    .bc_wdata_ready(bc_wdata_ready),
    .bc_wdata      (bc_wdata),
    .conv_busy     (conv_busy),
    .bconv_idle    (bconv_idle),
    .tile_full     (tile_full),
    .tile_wr_en    (tile_wr_en),
    .tile_wr_addr  (tile_wr_addr),
    .tile_release  (tile_release),
    .issue         (issue),
    .swap          (swap),
    .bank_load     (load_reg),
    .cur_active    (cur_active_reg),
    .cur_half      (cur_half_reg),
    .cur_word      (cur_word_reg),
    .par           (par_reg),
    .occ           (occ_reg),
    .out_level     (out_level),
    .out_push      (out_push),
    .out_pop       (out_pop)
);
