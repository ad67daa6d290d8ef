`include "frs_ntt_defs.vh"

module frs_ntt_core_chk #(
    parameter LOG_N_MAX = 17,
    parameter NUM_LANES = 16,
    parameter WORD_W    = 9,
    parameter READ_TO_MUL = 4
) (
    input                       clk,
    input                       rst_n,
    input                       stop,
    input                       bat_valid,
    input                       bat_ready,
    input                       core_idle,
    input                       rd_cmd_valid,
    input                       rd_cmd_ready,
    input [`FRS_NTT_AXI_AW-1:0] rd_cmd_addr,
    input [                1:0] rd_cmd_region,
    input [         WORD_W-1:0] rd_cmd_word,
    input                       ld_valid,
    input [                1:0] ld_region,
    input [         WORD_W-1:0] ld_word,
    input [                1:0] ld_beat,
    input                       tbl_ready,
    input                       tbl_ready_buf,
    input                       tbl_release,
    input                       tbl_release_buf,
    input                       load_start,
    input [                1:0] ld_ptr,
    input                       load_we,
    input [                1:0] load_region,
    input                       xf_start,
    input [                1:0] xf_ptr,
    input                       xf_issue,
    input [`FRS_NTT_LOGN_W-1:0] xf_len_log,
    input                       xf_done,
    input [                1:0] xf_done_region,
    input                       xf_rd_en,
    input [                1:0] xf_rd_region,
    input [         WORD_W-2:0] xf_rd_addr0,
    input [         WORD_W-2:0] xf_rd_addr1,
    input                       xf_wr_en,
    input [                1:0] xf_wr_region,
    input [         WORD_W-2:0] xf_wr_addr0,
    input [         WORD_W-2:0] xf_wr_addr1,
    input                       lane_busy,
    input                       tw_req_valid,
    input                       tw_req_buf,
    input [ `FRS_NTT_EXP_W-1:0] tw_req_exp,
    input [`FRS_NTT_LOGN_W-1:0] job_log_n,
    input                       ul_start,
    input [                1:0] ul_ptr,
    input                       ul_read,
    input                       ul_read_last,
    input [                1:0] ul_region,
    input                       ul_valid,
    input                       ul_ready,
    input                       ul_first,
    input                       ul_last,
    input [               60:0] ul_fields,
    input                       bat_pass,
    input [`FRS_NTT_LIMB_W-1:0] bat_limb,
    input [`FRS_NTT_PHASE_W-1:0] rd_cmd_phase,
    input [`FRS_NTT_LIMB_W-1:0] rd_cmd_limb,
    input                       wr_valid,
    input [`FRS_NTT_PHASE_W-1:0] wr_phase,
    input [`FRS_NTT_LIMB_W-1:0] wr_limb,
    input [`FRS_NTT_LOGN_W-1:0] head_len_log,
    input [`FRS_NTT_LOGN_W-1:0] bat_log_n
);

  localparam DEPTH = 1 << (WORD_W - 1);
  localparam BEATS = NUM_LANES / `FRS_NTT_BEAT_WORDS;

  // region states as seen from the start and done events
  typedef enum logic [2:0] {
    FREE,
    LOADING,
    XFORMING,
    XFORMED,
    UNLOADING
  } region_state_t;

  region_state_t state[4];

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      for (int r = 0; r < 4; r++) state[r] <= FREE;
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (load_start && ld_ptr == r) state[r] <= LOADING;
        else if (xf_start && xf_ptr == r) state[r] <= XFORMING;
        else if (xf_done && xf_done_region == r) state[r] <= XFORMED;
        else if (ul_start && ul_ptr == r) state[r] <= UNLOADING;
        else if (ul_read_last && ul_region == r) state[r] <= FREE;
      end
    end
  end

  // region ownership
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n || stop) load_start |-> state[ld_ptr] == FREE)
  else $error("%m: load started in region %0d, state %s", ld_ptr, state[ld_ptr].name());

  a_cmd_region :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    rd_cmd_valid |-> state[rd_cmd_region] == LOADING)
  else
    $error(
        "%m: read command into region %0d, state %s", rd_cmd_region, state[rd_cmd_region].name()
    );

  a_load_write :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load_we |-> state[load_region] == LOADING)
  else $error("%m: load wrote region %0d, state %s", load_region, state[load_region].name());

  a_xf_start :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_start |-> state[xf_ptr] == LOADING)
  else $error("%m: transform started in region %0d, state %s", xf_ptr, state[xf_ptr].name());

  a_xf_read :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_rd_en |-> state[xf_rd_region] == XFORMING)
  else $error("%m: transform read region %0d, state %s", xf_rd_region, state[xf_rd_region].name());

  a_xf_write :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_wr_en |-> state[xf_wr_region] == XFORMING)
  else $error("%m: transform wrote region %0d, state %s", xf_wr_region, state[xf_wr_region].name());

  a_ul_start :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ul_start |-> state[ul_ptr] == XFORMED)
  else $error("%m: unload started in region %0d, state %s", ul_ptr, state[ul_ptr].name());

  a_ul_read :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ul_read |-> state[ul_region] == UNLOADING)
  else $error("%m: unload read region %0d, state %s", ul_region, state[ul_region].name());

  // each bank has one read and one write port, shared by region
  a_write_port :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (load_we && xf_wr_en) |-> load_region != xf_wr_region)
  else $error("%m: load and transform write region %0d in one cycle", load_region);

  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (ul_read && xf_rd_en) |-> ul_region != xf_rd_region)
  else $error("%m: unload and transform read region %0d in one cycle", ul_region);

  // a word read by a butterfly is in flight until that
  // butterfly writes it back, and no other butterfly may read it meanwhile
  logic [DEPTH-1:0] in_flight[4][2];

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      for (int r = 0; r < 4; r++) begin
        in_flight[r][0] <= '0;
        in_flight[r][1] <= '0;
      end
    end else begin
      if (xf_wr_en) begin
        in_flight[xf_wr_region][0][xf_wr_addr0] <= 1'b0;
        in_flight[xf_wr_region][1][xf_wr_addr1] <= 1'b0;
      end
      if (xf_rd_en) begin
        in_flight[xf_rd_region][0][xf_rd_addr0] <= 1'b1;
        in_flight[xf_rd_region][1][xf_rd_addr1] <= 1'b1;
      end
    end
  end

  a_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_rd_en |-> !in_flight[xf_rd_region][0][xf_rd_addr0] && !in_flight[xf_rd_region][1][xf_rd_addr1])
  else
    $error(
        "%m: region %0d words %0d/%0d read before their last write",
        xf_rd_region,
        xf_rd_addr0,
        xf_rd_addr1
    );

  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_wr_en |-> in_flight[xf_wr_region][0][xf_wr_addr0] && in_flight[xf_wr_region][1][xf_wr_addr1])
  else
    $error(
        "%m: region %0d words %0d/%0d written without a read",
        xf_wr_region,
        xf_wr_addr0,
        xf_wr_addr1
    );

  a_unload_settled :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ul_start |-> in_flight[ul_ptr][0] == '0 && in_flight[ul_ptr][1] == '0)
  else $error("%m: unload started with butterflies of region %0d in flight", ul_ptr);

  // every butterfly of a batch once, len_log stages of n/2
  int issued;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      issued <= 0;
    end else if (xf_start) begin
      issued <= 0;
    end else if (xf_issue) begin
      issued <= issued + 1;
    end
  end

  // the transform still holds the fields of the previous batch when the next one starts
  a_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (xf_start && issued != 0) |-> issued == int'(xf_len_log) << (int'(xf_len_log) - 1))
  else
    $error(
        "%m: %0d butterflies in a batch of length 2^%0d", $sampled(issued), $sampled(xf_len_log)
    );

  // buffer readiness as setup and the core report it
  logic [1:0] ready;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      ready <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (tbl_ready && tbl_ready_buf == b) ready[b] <= 1'b1;
        else if (tbl_release && tbl_release_buf == b) ready[b] <= 1'b0;
      end
    end
  end

  a_tw_ready :
  assert property (@(posedge clk) disable iff (!rst_n || stop) tw_req_valid |-> ready[tw_req_buf])
  else $error("%m: stage twiddle from buffer %0d before it is ready", tw_req_buf);

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n || stop) tbl_release |-> ready[tbl_release_buf])
  else $error("%m: release of buffer %0d, which is not ready", tbl_release_buf);

  a_ready_twice :
  assert property (@(posedge clk) disable iff (!rst_n || stop) tbl_ready |-> !ready[tbl_ready_buf])
  else $error("%m: buffer %0d made ready twice without a release", tbl_ready_buf);

  a_tw_exp :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    tw_req_valid |-> int'(tw_req_exp) < (2 << int'(job_log_n)))
  else $error("%m: twiddle exponent %0d at logN %0d", tw_req_exp, job_log_n);

  // one butterfly a cycle enters the lanes, READ_TO_MUL cycles after its read
  logic [READ_TO_MUL-1:0] read_line;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) read_line <= '0;
    else read_line <= {read_line[READ_TO_MUL-2:0], xf_rd_en};
  end

  a_lane_busy :
  assert property (@(posedge clk) disable iff (!rst_n || stop) lane_busy == read_line[READ_TO_MUL-1])
  else $error("%m: lanes busy out of step with the buffer reads");

  // read commands and beats
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (rd_cmd_valid && !rd_cmd_ready) |=> stop || (rd_cmd_valid && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_region
  ) && $stable(
      rd_cmd_word
  )))
  else $error("%m: read command dropped or changed before its transfer");

  a_cmd_align :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    rd_cmd_valid |-> rd_cmd_addr[2:0] == 3'd0)
  else $error("%m: read command address %h not word aligned", rd_cmd_addr);

  logic [1:0] next_beat;
  logic [1:0] beat_region;
  logic [WORD_W-1:0] beat_word;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      next_beat <= '0;
    end else if (ld_valid) begin
      next_beat   <= (int'(ld_beat) == BEATS - 1) ? 2'd0 : ld_beat + 1'b1;
      beat_region <= ld_region;
      beat_word   <= ld_word;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ld_valid |-> ld_beat == next_beat)
  else $error("%m: beat %0d of a segment, expected %0d", ld_beat, next_beat);

  a_beat_segment :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (ld_valid && ld_beat != 2'd0) |-> ld_region == beat_region && ld_word == beat_word)
  else $error("%m: beats of two segments interleaved");

  a_beat_region :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ld_valid |-> state[ld_region] == LOADING)
  else $error("%m: beat for region %0d, state %s", ld_region, state[ld_region].name());

  // words to the unload path
  a_ul_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (ul_valid && !ul_ready) |=> stop || ul_valid)
  else $error("%m: word to the unload path withdrawn");

  logic ul_inside;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) ul_inside <= 1'b0;
    else if (ul_valid && ul_ready && ul_first && !ul_last) ul_inside <= 1'b1;
    else if (ul_valid && ul_ready && ul_last) ul_inside <= 1'b0;
  end

  a_ul_first :
  assert property (@(posedge clk) disable iff (!rst_n || stop) (ul_valid && ul_first) |-> !ul_inside)
  else $error("%m: first word of a batch inside another batch");

  a_ul_fields :
  assert property (@(posedge clk) disable iff (!rst_n || stop) ul_inside |-> $stable(ul_fields))
  else $error("%m: batch fields changed inside a batch");

  // idle
  a_idle_after_command :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (bat_valid && bat_ready) |=> !core_idle)
  else $error("%m: core_idle high after a batch command");

  // segments read into each region and returned since its load started, against its batch size
  int seg_issued[4];
  int seg_returned[4];
  int seg_size[4];

  always_ff @(posedge clk) begin
    for (int r = 0; r < 4; r++) begin
      if (!rst_n || stop) begin
        seg_issued[r]   <= 0;
        seg_returned[r] <= 0;
      end else if (load_start && ld_ptr == r) begin
        seg_issued[r]   <= 0;
        seg_returned[r] <= 0;
        seg_size[r]     <= 1 << head_len_log;
      end else begin
        seg_issued[r] <= seg_issued[r] + int'(rd_cmd_valid && rd_cmd_ready && rd_cmd_region == r);
        seg_returned[r] <= seg_returned[r] + int'(ld_valid && int'(ld_beat) == BEATS - 1 &&
                                                  ld_region == r);
      end
    end
  end

  a_bat_log_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    bat_valid |-> bat_log_n >= `FRS_NTT_LOGN_MIN && int'(bat_log_n) <= LOG_N_MAX)
  else $error("%m: batch of logN %0d", bat_log_n);

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    rd_cmd_valid |-> seg_issued[rd_cmd_region] < seg_size[rd_cmd_region])
  else $error("%m: read into region %0d past its %0d rows", rd_cmd_region, seg_size[rd_cmd_region]);

  // promises of the read engine and the transform that the formal region proof assumes
  a_ld_requested :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    ld_valid |-> seg_returned[ld_region] < seg_issued[ld_region])
  else $error("%m: segment returned into region %0d that was not read", ld_region);

  a_xf_done :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    xf_done |-> state[xf_done_region] == XFORMING)
  else $error("%m: transform done in region %0d, state %s", xf_done_region,
              state[xf_done_region].name());

  // pass-1 writes and pass-2 reads of a limb only for batches of that pass and limb taken since
  // core_idle was last high, which the formal barrier proof assumes of the core
  logic [`FRS_NTT_L_MAX-1:0] held[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held[0] <= '0;
      held[1] <= '0;
    end else begin
      if (core_idle) begin
        held[0] <= '0;
        held[1] <= '0;
      end
      if (bat_valid && bat_ready) held[bat_pass][bat_limb] <= 1'b1;
    end
  end

  a_wr_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_phase == `FRS_NTT_PH_PASS1 |-> held[0][wr_limb])
  else $error("%m: pass-1 write of limb %0d with no such batch held", wr_limb);

  a_rd_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_cmd_valid && rd_cmd_phase == `FRS_NTT_PH_PASS2 |-> held[1][rd_cmd_limb])
  else $error("%m: pass-2 read of limb %0d with no such batch held", rd_cmd_limb);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !rd_cmd_valid && !tw_req_valid)
  else $error("%m: request issued under stop");

endmodule

bind frs_ntt_core frs_ntt_core_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .NUM_LANES(NUM_LANES),
    .WORD_W   (WORD_W)
) u_core_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stop(stop),
    .bat_valid(bat_valid),
    .bat_ready(bat_ready),
    .core_idle(core_idle),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd_addr(rd_cmd_addr),
    .rd_cmd_region(rd_cmd_region),
    .rd_cmd_word(rd_cmd_word),
    .ld_valid(ld_valid),
    .ld_region(ld_region),
    .ld_word(ld_word),
    .ld_beat(ld_beat),
    .tbl_ready(tbl_ready),
    .tbl_ready_buf(tbl_ready_buf),
    .tbl_release(tbl_release),
    .tbl_release_buf(tbl_release_buf),
    .load_start(load_start),
    .ld_ptr(ld_ptr_reg),
    .load_we(load_we),
    .load_region(load_region),
    .xf_start(xf_start),
    .xf_ptr(xf_ptr_reg),
    .xf_issue(u_xform.issue),
    .xf_len_log(u_xform.len_log_reg),
    .xf_done(xf_done),
    .xf_done_region(xf_done_region),
    .xf_rd_en(xf_rd_en),
    .xf_rd_region(xf_rd_region),
    .xf_rd_addr0(xf_rd_addr0),
    .xf_rd_addr1(xf_rd_addr1),
    .xf_wr_en(xf_wr_en),
    .xf_wr_region(xf_wr_region),
    .xf_wr_addr0(xf_wr_addr0),
    .xf_wr_addr1(xf_wr_addr1),
    .lane_busy(lane_busy),
    .tw_req_valid(tw_req_valid),
    .tw_req_buf(tw_req_buf),
    .tw_req_exp(tw_req_exp),
    .job_log_n(job_log_n_reg),
    .ul_start(ul_start),
    .ul_ptr(ul_ptr_reg),
    .ul_read(ul_read),
    .ul_read_last(ul_read_last),
    .ul_region(ul_region_reg),
    .ul_valid(!out_empty),
    .ul_ready(ul_ready),
    .ul_first(out_head[DATA_W]),
    .ul_last(out_head[DATA_W+1]),
    .ul_fields({
      ul_inverse_reg, ul_pass_reg, ul_log_n_reg, ul_limb_reg, ul_index_reg, ul_wr_base_reg
    }),
    .bat_pass(bat_pass),
    .bat_limb(bat_limb),
    .rd_cmd_phase(rd_cmd_phase),
    .rd_cmd_limb(rd_cmd_limb),
    .wr_valid(wr_valid),
    .wr_phase(wr_phase),
    .wr_limb(wr_limb),
    .head_len_log(head_len_log),
    .bat_log_n(bat_log_n)
);
