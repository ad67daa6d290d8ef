`include "frs_ks_defs.vh"

module frs_ks_mac_chk #(
    parameter LOG_N_MAX = 16
) (
    input                      clk,
    input                      rst_n,
    input                      clear,
    input [     LOG_N_MAX-3:0] quad_max,
    input                      cmd_valid,
    input                      cmd_ready,
    input [  `FRS_KS_MC_W-1:0] cmd,
    input                      key0_rd_valid,
    input                      key0_rd_ready,
    input [  `FRS_KS_RC_W-1:0] key0_rd_cmd,
    input                      key1_rd_valid,
    input                      key1_rd_ready,
    input [  `FRS_KS_RC_W-1:0] key1_rd_cmd,
    input                      direct_rd_valid,
    input                      direct_rd_ready,
    input [  `FRS_KS_RC_W-1:0] direct_rd_cmd,
    input                      out_wr_valid,
    input                      out_wr_ready,
    input [  `FRS_KS_WC_W-1:0] out_wr_cmd,
    input                      out_wdata_valid,
    input                      out_wdata_ready,
    input [`FRS_KS_AXI_DW-1:0] out_wdata,
    input                      acc_valid,
    input                      acc_ready,
    input [`FRS_KS_QUAD_W-1:0] acc_data,
    input [               2:0] free_mask,
    input                      alloc_go,
    input [               1:0] alloc_a0,
    input [               1:0] alloc_a1,
    input                      raised_fire,
    input                      raised_final,
    input [               1:0] tgt_a0,
    input [               1:0] tgt_a1,
    input [               2:0] ram_wr_en,
    input                      rmw_valid,
    input                      rmw_first,
    input [               1:0] rmw_a0,
    input [               1:0] rmw_a1,
    input [     LOG_N_MAX-3:0] rmw_word,
    input                      comb_fire,
    input                      comb_last,
    input                      comb_part,
    input [               1:0] comb_id,
    input                      load_rd,
    input [               1:0] load_id,
    input                      load_free,
    input [               1:0] load_free_id,
    input                      comb_free,
    input [               1:0] comb_free_id,
    input                      lane_raised,
    input                      lane_comb,
    input                      mac_idle
);

  localparam QW = LOG_N_MAX - 2;
  localparam NUM_ACC = 3;
  localparam RING = 32;
  localparam PEND = 8;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_OPEN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  // accumulator model: free, open for products of one target, or complete
  logic [1:0] state[NUM_ACC];
  int owner[NUM_ACC];
  int reads[NUM_ACC];
  int target_count;

  // targets of fired quads in flight, and the words between the
  // read-modify-write read and its write
  int fire_target[RING];
  logic fire_final[RING];
  int fire_wr;
  int fire_rd;
  logic [1:0] pend_a0[PEND];
  logic [1:0] pend_a1[PEND];
  logic [QW-1:0] pend_word[PEND];
  int pend_wr;
  int pend_rd;

  logic expect_part;
  int quads;

  wire [QW:0] quads_ext = {1'b0, quad_max} + 1'b1;
  assign quads = int'(quads_ext);

  wire  write_event = ram_wr_en != 3'b000;
  int   head_target;
  logic head_final;

  assign head_target = fire_target[fire_rd%RING];
  assign head_final  = fire_final[fire_rd%RING];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int i = 0; i < NUM_ACC; i++) begin
        state[i] <= ST_FREE;
        owner[i] <= -1;
        reads[i] <= 0;
      end
      target_count <= 0;
      fire_wr      <= 0;
      fire_rd      <= 0;
      pend_wr      <= 0;
      pend_rd      <= 0;
      expect_part  <= 1'b0;
    end else begin
      if (alloc_go) begin
        state[alloc_a0] <= ST_OPEN;
        state[alloc_a1] <= ST_OPEN;
        owner[alloc_a0] <= target_count;
        owner[alloc_a1] <= target_count;
        reads[alloc_a0] <= 0;
        reads[alloc_a1] <= 0;
        target_count    <= target_count + 1;
      end
      if (raised_fire) begin
        fire_target[fire_wr%RING] <= target_count - 1;
        fire_final[fire_wr%RING]  <= raised_final;
        fire_wr                   <= fire_wr + 1;
      end
      if (write_event) begin
        fire_rd <= fire_rd + 1;
        if (head_final) begin
          for (int i = 0; i < NUM_ACC; i++) begin
            if (ram_wr_en[i]) state[i] <= ST_DONE;
          end
        end
      end
      if (rmw_valid) begin
        pend_a0[pend_wr%PEND]   <= rmw_a0;
        pend_a1[pend_wr%PEND]   <= rmw_a1;
        pend_word[pend_wr%PEND] <= rmw_word;
        pend_wr                 <= pend_wr + 1;
      end
      if (write_event) begin
        pend_rd <= pend_rd + 1;
      end
      if (load_rd) begin
        reads[load_id] <= reads[load_id] + 1;
      end
      if (comb_fire) begin
        reads[comb_id] <= reads[comb_id] + 1;
        if (comb_last) expect_part <= !expect_part;
      end
      if (load_free) begin
        state[load_free_id] <= ST_FREE;
        owner[load_free_id] <= -1;
      end
      if (comb_free) begin
        state[comb_free_id] <= ST_FREE;
        owner[comb_free_id] <= -1;
      end
    end
  end

  // flags on the model
  logic write_owner_ok;
  logic hazard;
  logic mirror_ok;
  logic [1:0] ram_users[NUM_ACC];
  logic users_ok;

  always_comb begin
    write_owner_ok = (fire_rd != fire_wr);
    for (int i = 0; i < NUM_ACC; i++) begin
      if (ram_wr_en[i] && (state[i] != ST_OPEN || owner[i] != head_target)) write_owner_ok = 1'b0;
    end
    hazard = 1'b0;
    for (int k = 0; k < PEND; k++) begin
      if (((k - pend_rd % PEND + PEND) % PEND) < (pend_wr - pend_rd) && pend_word[k] == rmw_word
          && (pend_a0[k] == rmw_a0 || pend_a1[k] == rmw_a1 || pend_a0[k] == rmw_a1
              || pend_a1[k] == rmw_a0)) begin
        hazard = 1'b1;
      end
    end
    mirror_ok = 1'b1;
    users_ok  = 1'b1;
    for (int i = 0; i < NUM_ACC; i++) begin
      if (free_mask[i] != (state[i] == ST_FREE)) mirror_ok = 1'b0;
      ram_users[i] = 2'(rmw_valid && !rmw_first && (rmw_a0 == 2'(i) || rmw_a1 == 2'(i)))
                   + 2'(comb_fire && comb_id == 2'(i)) + 2'(load_rd && load_id == 2'(i));
      if (ram_users[i] > 2'd1) users_ok = 1'b0;
    end
  end

  // free list
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    alloc_go |-> alloc_a0 != alloc_a1 && free_mask[alloc_a0] && free_mask[alloc_a1]
      && state[alloc_a0] == ST_FREE && state[alloc_a1] == ST_FREE)
  else $error("%m: allocation of %0d and %0d, free list %b", alloc_a0, alloc_a1, free_mask);

  a_free_twice :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    load_free |-> !free_mask[load_free_id] && state[load_free_id] == ST_DONE
      && !(comb_free && load_free_id == comb_free_id))
  else $error("%m: accumulator freed while already on the free list");

  a_comb_free_twice :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    comb_free |-> !free_mask[comb_free_id] && state[comb_free_id] == ST_DONE)
  else $error("%m: accumulator freed while already on the free list");

  a_free_mirror :
  assert property (@(posedge clk) disable iff (!rst_n || clear) mirror_ok)
  else $error("%m: free list %b disagrees with the accumulator states", free_mask);

  // products land only in the pair of their own target
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    write_event |-> write_owner_ok && $countones(
      ram_wr_en
  ) == 2)
  else
    $error(
        "%m: product written into accumulators %b not allocated to target %0d",
        ram_wr_en,
        head_target
    );

  a_fire_pair :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    raised_fire |-> tgt_a0 != tgt_a1 && state[tgt_a0] == ST_OPEN && state[tgt_a1] == ST_OPEN
      && owner[tgt_a0] == target_count - 1 && owner[tgt_a1] == target_count - 1)
  else $error("%m: raised quad fired without an open pair");

  // loads and combines read complete accumulators only, each word once
  a_load_complete :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    load_rd |-> state[load_id] == ST_DONE && reads[load_id] < quads)
  else $error("%m: accumulator %0d loaded before its last product", load_id);

  a_comb_complete :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    comb_fire |-> state[comb_id] == ST_DONE && reads[comb_id] < quads)
  else $error("%m: accumulator %0d combined before its last product", comb_id);

  a_free_read_all :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    load_free |-> reads[load_free_id] == quads)
  else $error("%m: accumulator freed before every word was read");

  a_comb_free_read_all :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    comb_free |-> reads[comb_free_id] == quads)
  else $error("%m: accumulator freed before every word was read");

  a_comb_part :
  assert property (@(posedge clk) disable iff (!rst_n || clear) comb_fire |-> comb_part == expect_part)
  else $error("%m: COMBINE part %0d out of order", comb_part);

  // RAM ports
  a_ram_users :
  assert property (@(posedge clk) disable iff (!rst_n || clear) users_ok)
  else $error("%m: two reads of one accumulator in a cycle");

  a_rmw_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rmw_valid && !rmw_first |-> !hazard)
  else $error("%m: read of word %0d before its previous write", rmw_word);

  a_lane_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_raised && lane_comb))
  else $error("%m: raised and combine quads enter the lanes together");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    mac_idle |-> fire_rd == fire_wr && free_mask == 3'b111)
  else $error("%m: idle with work left");

  // handshakes held until taken
  a_key0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    key0_rd_valid && !key0_rd_ready && !clear |=> clear || (key0_rd_valid && $stable(
      key0_rd_cmd
  )))
  else $error("%m: key0 read command changed before it was taken");

  a_key1_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    key1_rd_valid && !key1_rd_ready && !clear |=> clear || (key1_rd_valid && $stable(
      key1_rd_cmd
  )))
  else $error("%m: key1 read command changed before it was taken");

  a_direct_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    direct_rd_valid && !direct_rd_ready && !clear
      |=> clear || (direct_rd_valid && $stable(
      direct_rd_cmd
  )))
  else $error("%m: direct read command changed before it was taken");

  a_out_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_wr_valid && !out_wr_ready && !clear |=> clear || (out_wr_valid && $stable(
      out_wr_cmd
  )))
  else $error("%m: write command changed before it was taken");

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_wdata_valid && !out_wdata_ready && !clear
      |=> clear || (out_wdata_valid && $stable(
      out_wdata
  )))
  else $error("%m: output beat changed before it was taken");

  a_acc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && !acc_ready && !clear |=> clear || (acc_valid && $stable(
      acc_data
  )))
  else $error("%m: accumulator quad changed before it was taken");

  a_cmd_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready && !clear |=> clear || (cmd_valid && $stable(
      cmd
  )))
  else $error("%m: accumulator command changed before it was taken");

  // no bus command and no output during stop
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> !(key0_rd_valid || key1_rd_valid || direct_rd_valid || out_wr_valid || out_wdata_valid
      || acc_valid) || !clear)
  else $error("%m: bus request during stop");

endmodule

bind frs_ks_mac frs_ks_mac_chk #(
    .LOG_N_MAX(LOG_N_MAX)
) u_mac_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .quad_max       (quad_max_reg),
    .cmd_valid      (cmd_valid),
    .cmd_ready      (cmd_ready),
    .cmd            (cmd),
    .key0_rd_valid  (key0_rd_valid),
    .key0_rd_ready  (key0_rd_ready),
    .key0_rd_cmd    (key0_rd_cmd),
    .key1_rd_valid  (key1_rd_valid),
    .key1_rd_ready  (key1_rd_ready),
    .key1_rd_cmd    (key1_rd_cmd),
    .direct_rd_valid(direct_rd_valid),
    .direct_rd_ready(direct_rd_ready),
    .direct_rd_cmd  (direct_rd_cmd),
    .out_wr_valid   (out_wr_valid),
    .out_wr_ready   (out_wr_ready),
    .out_wr_cmd     (out_wr_cmd),
    .out_wdata_valid(out_wdata_valid),
    .out_wdata_ready(out_wdata_ready),
    .out_wdata      (out_wdata),
    .acc_valid      (acc_valid),
    .acc_ready      (acc_ready),
    .acc_data       (acc_data),
    .free_mask      (free_mask_reg),
    .alloc_go       (alloc_go),
    .alloc_a0       (alloc_a0),
    .alloc_a1       (alloc_a1),
    .raised_fire    (raised_fire),
    .raised_final   (cur_last_reg && word_last),
    .tgt_a0         (tgt_a0_reg),
    .tgt_a1         (tgt_a1_reg),
    .ram_wr_en      (ram_wr_en_reg),
    .rmw_valid      (line_valid_reg[RMW_AT] && !rmw_ctl[L_COMB]),
    .rmw_first      (rmw_ctl[L_FIRST]),
    .rmw_a0         (rmw_ctl[L_A0+:ID_W]),
    .rmw_a1         (rmw_ctl[L_A1+:ID_W]),
    .rmw_word       (rmw_ctl[L_WORD+:QW]),
    .comb_fire      (comb_fire),
    .comb_last      (word_last),
    .comb_part      (cur_part_reg),
    .comb_id        (comb_id),
    .load_rd        (load_rd_valid),
    .load_id        (load_rd_id),
    .load_free      (load_free),
    .load_free_id   (load_free_id),
    .comb_free      (comb_free),
    .comb_free_id   (comb_free_id),
    .lane_raised    (s1_valid_reg),
    .lane_comb      (comb_in),
    .mac_idle       (mac_idle)
);
