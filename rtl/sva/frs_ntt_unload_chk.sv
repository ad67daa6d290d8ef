`include "frs_ntt_defs.vh"

module frs_ntt_unload_chk #(
    parameter NUM_LANES = 16,
    parameter SLOTS     = 3,
    parameter SLOT_W    = 2
) (
    input                        clk,
    input                        rst_n,
    input                        stop,
    input                        ul_valid,
    input                        ul_ready,
    input                        ul_pass,
    input                        fac_out_valid,
    input                        mul_in_valid,
    input                        ct_we,
    input [          SLOT_W-1:0] ct_wr_slot,
    input                        ct_rd,
    input [          SLOT_W-1:0] ct_rd_slot,
    input                        wr_valid,
    input                        wr_ready,
    input [ `FRS_NTT_AXI_DW-1:0] wr_data,
    input                        wr_last,
    input [ `FRS_NTT_AXI_AW-1:0] wr_addr,
    input [ `FRS_NTT_LIMB_W-1:0] wr_limb,
    input [`FRS_NTT_PHASE_W-1:0] wr_phase,
    input                        ul_idle
);

  localparam GROUPS = NUM_LANES / 4;
  localparam TILE = NUM_LANES * GROUPS;
  localparam LAT = `FRS_NTT_TW_LAT;

  // products written and beats read of each tile slot
  int written[SLOTS];
  int read[SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      for (int s = 0; s < SLOTS; s++) begin
        written[s] <= 0;
        read[s]    <= 0;
      end
    end else begin
      if (ct_we) begin
        written[ct_wr_slot] <= written[ct_wr_slot] + 1;
      end
      if (ct_rd) begin
        if (read[ct_rd_slot] == TILE - 1) begin
          written[ct_rd_slot] <= 0;
          read[ct_rd_slot]    <= 0;
        end else begin
          read[ct_rd_slot] <= read[ct_rd_slot] + 1;
        end
      end
    end
  end

  // beats of the current segment, and the cycles since a pass-1 word
  int beat;
  int word_gap;
  logic [LAT:0] stop_seen;
  logic [`FRS_NTT_AXI_AW-1:0] segment_addr;
  logic [`FRS_NTT_LIMB_W-1:0] segment_limb;
  logic [`FRS_NTT_PHASE_W-1:0] segment_phase;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      beat <= 0;
    end else if (wr_valid && wr_ready) begin
      beat <= wr_last ? 0 : beat + 1;
      if (beat == 0) begin
        segment_addr  <= wr_addr;
        segment_limb  <= wr_limb;
        segment_phase <= wr_phase;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_gap  <= GROUPS;
      stop_seen <= '1;
    end else begin
      stop_seen <= {stop_seen[LAT-1:0], stop};
      if (ul_valid && ul_ready && !ul_pass && !stop) begin
        word_gap <= 1;
      end else if (word_gap < GROUPS) begin
        word_gap <= word_gap + 1;
      end
    end
  end

  // corner turn: a tile is read only once complete, and never overwritten
  // before its last beat has been read
  a_tile_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ct_we |-> written[ct_wr_slot] < TILE)
  else $error("%m: write into tile slot %0d before its segments were sent", $sampled(ct_wr_slot));

  a_tile_complete :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ct_rd |-> written[ct_rd_slot] == TILE)
  else
    $error(
        "%m: read of tile slot %0d with %0d of %0d products",
        $sampled(
            ct_rd_slot
        ),
        $sampled(
            written[ct_rd_slot]
        ),
        TILE
    );

  // coefficients meet their factors
  a_factor_align :
  assert property (@(posedge clk) disable iff (!rst_n || stop || (|stop_seen))
    mul_in_valid == fac_out_valid)
  else
    $error(
        "%m: factor valid %0b with coefficient valid %0b",
        $sampled(
            fac_out_valid
        ),
        $sampled(
            mul_in_valid
        )
    );

  // write beats held while not taken
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      wr_valid && !wr_ready && !stop && rst_n
  ) |-> wr_valid && $stable(
      wr_data
  ) && $stable(
      wr_last
  ) && $stable(
      wr_addr
  ) && $stable(
      wr_limb
  ) && $stable(
      wr_phase
  ))
  else $error("%m: write beat changed before it was taken");

  // segment length and fields
  a_segment_last :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    wr_valid |-> wr_last == (beat == GROUPS - 1))
  else
    $error(
        "%m: wr_last %0b on beat %0d of a %0d-beat segment",
        $sampled(
            wr_last
        ),
        $sampled(
            beat
        ),
        GROUPS
    );

  a_segment_fields :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    wr_valid && beat != 0 |->
      wr_addr == segment_addr && wr_limb == segment_limb && wr_phase == segment_phase)
  else
    $error(
        "%m: beat %0d of the segment at %0h names %0h",
        $sampled(
            beat
        ),
        $sampled(
            segment_addr
        ),
        $sampled(
            wr_addr
        )
    );

  a_segment_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> wr_phase == `FRS_NTT_PH_PASS1 || wr_phase == `FRS_NTT_PH_PASS2)
  else $error("%m: write beat of phase %0d", $sampled(wr_phase));

  a_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (wr_data[63:36] == '0) && (wr_data[127:100] == '0)
              && (wr_data[191:164] == '0) && (wr_data[255:228] == '0))
  else $error("%m: write word with bits 63:36 set");

  // pass-1 words no faster than the four factor multipliers
  a_word_rate :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ul_valid && ul_ready && !ul_pass |-> word_gap >= GROUPS)
  else $error("%m: pass-1 word taken %0d cycles after the previous one", $sampled(word_gap));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ul_idle |-> !wr_valid)
  else $error("%m: idle with a write beat offered");

endmodule

bind frs_ntt_unload frs_ntt_unload_chk #(
    .NUM_LANES(NUM_LANES),
    .SLOTS    (SLOTS),
    .SLOT_W   (SLOT_W)
) u_unload_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .stop         (stop),
    .ul_valid     (ul_valid),
    .ul_ready     (ul_ready),
    .ul_pass      (ul_pass),
    .fac_out_valid(fac_out_valid),
    .mul_in_valid (mul_in_valid),
    .ct_we        (ct_we),
    .ct_wr_slot   (ct_wr_slot),
    .ct_rd        (ct_rd),
    .ct_rd_slot   (ct_rd_slot),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (wr_last),
    .wr_addr      (wr_addr),
    .wr_limb      (wr_limb),
    .wr_phase     (wr_phase),
    .ul_idle      (ul_idle)
);
