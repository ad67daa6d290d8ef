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
    input [`FRS_KS_LOGN_W-1:0] job_log_n,
    input                      cmd_valid,
    input                      cmd_ready,
    input [  `FRS_KS_BC_W-1:0] cmd,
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
    input                      out_pop
);

  localparam ROW_BEATS = 64;
  localparam RING = 16;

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
  function automatic bit rows_whole(input int h, input int rows);
    for (int r = 0; r < K_MAX; r++) begin
      if (written[h][r] != ((r < rows) ? ROW_BEATS : 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [1:0] full_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) full_seen <= 2'b00;
    else full_seen <= tile_full;
  end

  // S and T of each accepted command, and of the tile each half holds
  int cmd_rows[RING];
  int cmd_targets[RING];
  int cmds;
  int tiles_filled;
  int tiles_released;
  int half_rows[2];
  int half_targets[2];
  bit half_held[2];
  int half_beats[2];
  int tile_shift;
  int fill_cmd;

  wire cmd_take = cmd_valid && cmd_ready;
  wire [1:0] fill = tile_full & ~full_seen;

  // a half can be read in the cycle it is marked full
  bit held_now[2];
  int rows_now[2];
  int beats_now[2];
  int limit_now[2];
  bit whole_now[2];
  bit whole_fill[2];

  // log N of the commands taken, since job_log_n takes the next job's value
  // during its validation, before job_start clears this model
  int shift_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) shift_reg <= 0;
    else if (cmd_take) shift_reg <= int'(job_log_n) - 8;
  end

  always_comb begin
    tile_shift = cmd_take ? int'(job_log_n) - 8 : shift_reg;
    fill_cmd   = (tiles_filled >> tile_shift) % RING;
    for (int h = 0; h < 2; h++) begin
      held_now[h]   = half_held[h] || fill[h];
      rows_now[h]   = fill[h] ? cmd_rows[fill_cmd] : half_rows[h];
      beats_now[h]  = fill[h] ? 0 : half_beats[h];
      limit_now[h]  = ROW_BEATS * (fill[h] ? cmd_targets[fill_cmd] : half_targets[h]);
      whole_now[h]  = rows_whole(h, rows_now[h]);
      whole_fill[h] = rows_whole(h, cmd_rows[fill_cmd]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cmds           <= 0;
      tiles_filled   <= 0;
      tiles_released <= 0;
      for (int h = 0; h < 2; h++) begin
        half_held[h]  <= 1'b0;
        half_beats[h] <= 0;
      end
    end else begin
      if (cmd_take) begin
        cmd_rows[cmds%RING]    <= int'(cmd[`FRS_KS_BC_S]);
        cmd_targets[cmds%RING] <= int'(cmd[`FRS_KS_BC_T]);
        cmds                   <= cmds + 1;
      end
      for (int h = 0; h < 2; h++) begin
        if (fill[h]) begin
          half_rows[h]    <= cmd_rows[fill_cmd];
          half_targets[h] <= cmd_targets[fill_cmd];
          half_held[h]    <= 1'b1;
          half_beats[h]   <= 0;
        end
      end
      if (|fill) tiles_filled <= tiles_filled + 1;
      if (issue) half_beats[cur_half] <= beats_now[cur_half] + 1;
      if (tile_release) begin
        half_held[cur_half] <= 1'b0;
        tiles_released      <= tiles_released + 1;
      end
    end
  end

  // tile hand-over
  a_load_into_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (|tile_wr_en) |-> !tile_full[tile_wr_addr[6]])
  else $error("%m: tile write into full half %0d", $sampled(tile_wr_addr[6]));

  for (genvar h = 0; h < 2; h++) begin : g_half
    a_full_whole :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      fill[h] |-> fill != 2'b11 && tiles_filled[0] == h && (tiles_filled >> tile_shift) < cmds
                  && whole_fill[h])
    else
      $error(
          "%m: half %0d marked full as tile %0d without rows 0 to %0d whole",
          h,
          $sampled(
              tiles_filled
          ),
          $sampled(
              cmd_rows[fill_cmd]
          ) - 1
      );

    for (genvar r = 0; r < K_MAX; r++) begin : g_row
      a_row_beats :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
        tile_wr_en[r] && tile_wr_addr[6] == h |-> written[h][r] < ROW_BEATS)
      else $error("%m: row %0d of half %0d written past its 64 beats", r, h);
    end
  end

  // a half is read by T targets of 64 beats, and released with the last of them
  a_read_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    issue |-> held_now[cur_half] && whole_now[cur_half]
              && beats_now[cur_half] < limit_now[cur_half])
  else
    $error(
        "%m: output beat read from half %0d, which holds no whole tile for it", $sampled(cur_half)
    );

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    issue && beats_now[cur_half] == limit_now[cur_half] - 1 |-> tile_release)
  else $error("%m: last beat of half %0d read without a release", $sampled(cur_half));

  a_release_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    tile_release |-> issue && beats_now[cur_half] == limit_now[cur_half] - 1)
  else $error("%m: half %0d released before its last beat", $sampled(cur_half));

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

  // the bank of a target's parity is loaded after its swap and before its first beat
  // reaches the lanes, which read the banks from the cycle after the tile read
  bit bank_loaded[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bank_loaded[0] <= 1'b0;
      bank_loaded[1] <= 1'b0;
    end else begin
      if (swap) bank_loaded[!par] <= 1'b0;
      if (bank_load) bank_loaded[par] <= 1'b1;
    end
  end

  a_bank_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |=> bank_loaded[$past(par)])
  else $error("%m: beat issued before the constants of its target were loaded");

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
  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stop ##1 stop |-> bconv_idle)
  else $error("%m: not idle one cycle into stop");

  // every accepted command is finished when the unit reports idle
  longint expected_targets;
  longint wr_taken;
  longint beats_out;
  longint busy_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expected_targets <= 0;
      wr_taken         <= 0;
      beats_out        <= 0;
      busy_cycles      <= 0;
    end else begin
      if (cmd_take) begin
        expected_targets <= expected_targets
                          + (longint'(cmd[`FRS_KS_BC_T]) << (int'(job_log_n) - 8));
      end
      wr_taken    <= wr_taken + longint'(bc_wr_valid && bc_wr_ready);
      beats_out   <= beats_out + longint'(bc_wdata_valid && bc_wdata_ready);
      busy_cycles <= busy_cycles + longint'(conv_busy);
    end
  end

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bconv_idle |-> wr_taken == expected_targets && beats_out == ROW_BEATS * expected_targets
                   && tiles_released == tiles_filled
                   && longint'(tiles_filled) == (longint'(cmds) << tile_shift)
                   && !bc_rd_valid && !bc_wr_valid && !bc_wdata_valid)
  else
    $error(
        "%m: idle with %0d of %0d write commands and %0d of %0d beats sent",
        $sampled(
            wr_taken
        ),
        $sampled(
            expected_targets
        ),
        $sampled(
            beats_out
        ),
        ROW_BEATS * $sampled(
            expected_targets
        )
    );

  // conv_busy marks the cycles that start an output beat
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bc_wdata_valid && bc_wdata_ready |-> beats_out < busy_cycles)
  else
    $error("%m: output beat %0d after %0d busy cycles", $sampled(beats_out), $sampled(busy_cycles));

  a_busy_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    bconv_idle |-> beats_out == busy_cycles)
  else
    $error(
        "%m: idle after %0d output beats and %0d busy cycles",
        $sampled(
            beats_out
        ),
        $sampled(
            busy_cycles
        )
    );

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
    .job_log_n     (job_log_n),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd           (cmd),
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
    .out_pop       (out_pop)
);
