`include "frs_defs.vh"

module frs_top_chk (
    input                        clk,
    input                        rst_n,
    input                        jq_push,
    input [     `FRS_DESC_W-1:0] jq_push_desc,
    input [`FRS_QUEUE_CNT_W-1:0] jq_level,
    input                        jq_pop,
    input [     `FRS_DESC_W-1:0] jq_head,
    input                        cq_push,
    input [      `FRS_CPL_W-1:0] cq_push_entry,
    input                        cq_full,
    input                        rel_valid,
    input [     `FRS_SLOT_W-1:0] rel_slot,
    input                        run_busy,
    input [             4*2-1:0] slot_state,
    input [    4*`FRS_GEN_W-1:0] slot_gen,
    input [   4*`FRS_LOCK_W-1:0] slot_lock,
    input                        cm_en,
    input [     `FRS_SLOT_W-1:0] cm_slot,
    input                        cm_ok,
    input                        dv_cw_en,
    input [     `FRS_SLOT_W-1:0] dv_slot,
    input                        jr_en,
    input [     `FRS_SLOT_W-1:0] jr_slot
);

  localparam TAG_W = `FRS_TAG_W;
  localparam GEN_W = `FRS_GEN_W;
  localparam SLOT_W = `FRS_SLOT_W;
  localparam LOCK_W = `FRS_LOCK_W;

  int unsigned failures;

  task automatic fail(input string message);
    failures++;
    $error("frs_top_chk: %s", message);
  endtask

  // constants of a slot change only while it derives
  a_derive_write_owns_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_cw_en |-> slot_state[dv_slot*2+:2] == `FRS_SLOT_DERIVING)
  else fail("constant RAM written for a slot that is not deriving");

  // admission records of the jobs accepted and not started, oldest first, and of the running
  // job, kept in registers so that the properties below read sampled values
  localparam DEPTH = `FRS_QUEUE_DEPTH;
  localparam CNT_W = `FRS_QUEUE_CNT_W;
  localparam REC_W = TAG_W + SLOT_W + 1 + GEN_W;
  localparam R_GEN = 0;
  localparam R_ADMIT = GEN_W;
  localparam R_SLOT = GEN_W + 1;
  localparam R_TAG = GEN_W + 1 + SLOT_W;

  wire [SLOT_W-1:0] push_slot = jq_push_desc[`FRS_D_SLOT_LSB+:SLOT_W];
  wire push_admit = slot_state[push_slot*2+:2] == `FRS_SLOT_VALID;
  wire [REC_W-1:0] push_rec = {
    jq_push_desc[`FRS_D_TAG_LSB+:TAG_W], push_slot, push_admit, slot_gen[push_slot*GEN_W+:GEN_W]
  };

  logic [REC_W-1:0] rec_queued[DEPTH];
  logic [CNT_W-1:0] rec_count;
  logic rec_running;
  logic [REC_W-1:0] rec_run;
  logic [1:0] rec_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_count   <= '0;
      rec_running <= 1'b0;
      rec_age     <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (jq_push && i == int'(rec_count) - int'(jq_pop)) begin
          rec_queued[i] <= push_rec;
        end else if (jq_pop && i < DEPTH - 1) begin
          rec_queued[i] <= rec_queued[i+1];
        end
      end
      rec_count <= rec_count + CNT_W'(jq_push) - CNT_W'(jq_pop);
      if (jq_pop) begin
        rec_running <= 1'b1;
        rec_run     <= rec_queued[0];
        rec_age     <= 2'd1;
      end else begin
        if (cq_push) begin
          rec_running <= 1'b0;
        end
        if (rec_age != 2'd3) begin
          rec_age <= rec_age + 1'b1;
        end
      end
    end
  end

  wire [TAG_W-1:0] run_tag = rec_run[R_TAG+:TAG_W];
  wire [SLOT_W-1:0] run_slot = rec_run[R_SLOT+:SLOT_W];
  wire run_admit = rec_run[R_ADMIT];
  wire [GEN_W-1:0] run_gen = rec_run[R_GEN+:GEN_W];
  wire [REC_W-1:0] head_rec = rec_queued[0];

  a_admit_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    jq_push |-> jq_push_desc[`FRS_D_ADMIT_BIT] == push_admit
      && jq_push_desc[`FRS_D_GEN_LSB+:GEN_W] == slot_gen[push_slot*GEN_W+:GEN_W])
  else fail("admission record differs from the slot at submission");

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    jq_pop |-> !rec_running && rec_count != '0
      && jq_head[`FRS_D_TAG_LSB+:TAG_W] == head_rec[R_TAG+:TAG_W]
      && jq_head[`FRS_D_SLOT_LSB+:SLOT_W] == head_rec[R_SLOT+:SLOT_W]
      && jq_head[`FRS_D_ADMIT_BIT] == head_rec[R_ADMIT]
      && jq_head[`FRS_D_GEN_LSB+:GEN_W] == head_rec[R_GEN+:GEN_W])
  else fail("job started out of order or while another runs");

  a_cpl_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push |-> rec_running && cq_push_entry[`FRS_C_TAG_LSB+:TAG_W] == run_tag
      && cq_push_entry[`FRS_C_SLOT_LSB+:SLOT_W] == run_slot
      && cq_push_entry[`FRS_C_GEN_LSB+:GEN_W] == run_gen)
  else fail("completion entry without its running job");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid == cq_push && (!rel_valid || rel_slot == run_slot))
  else fail("lock release apart from the completion entry of its job");

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) jq_level == rec_count)
  else fail("job queue level differs from the jobs accepted and not started");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy == rec_running)
  else fail("busy flag differs from the running job");

  for (genvar s = 0; s < 4; s++) begin : g_lock
    logic [LOCK_W-1:0] holders;

    always_comb begin
      holders = '0;
      for (int k = 0; k < DEPTH; k++) begin
        if (k < int'(rec_count) && rec_queued[k][R_SLOT+:SLOT_W] == s) holders++;
      end
      if (rec_running && run_slot == s) holders++;
    end

    a_lock :
    assert property (@(posedge clk) disable iff (!rst_n) slot_lock[s*LOCK_W+:LOCK_W] == holders)
    else fail($sformatf("slot %0d lock count differs from its queued and running jobs", s));
  end

  a_commit_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_en && slot_lock[cm_slot*LOCK_W+:LOCK_W] != '0 |-> !cm_ok)
  else fail("commit accepted on a locked slot");

  for (genvar q = 0; q < DEPTH; q++) begin : g_queued
    wire [ REC_W-1:0] rec = rec_queued[q];
    wire [SLOT_W-1:0] slot = rec[R_SLOT+:SLOT_W];

    a_queued_generation :
    assert property (@(posedge clk) disable iff (!rst_n)
      q < rec_count && rec[R_ADMIT] |-> slot_state[slot*2+:2] ==
    `FRS_SLOT_VALID
    && slot_gen[slot*GEN_W+:GEN_W] == rec[R_GEN+:GEN_W])
    else fail("slot of a queued admitted job left its generation");
  end

  a_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_running && run_admit |-> slot_state[run_slot*2+:2] ==
  `FRS_SLOT_VALID
  && slot_gen[run_slot*GEN_W+:GEN_W] == run_gen)
  else fail("slot of the running job left its generation");

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) jr_en && rec_running |-> jr_slot == run_slot)
  else fail("constant read for another slot than the running job's");

  // a job on a slot that was not valid at submission completes two cycles after it starts,
  // or in the first later cycle with room in the completion queue
  a_invalid_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_running && !run_admit && rec_age >= 2'd2 && !cq_full |-> cq_push)
  else fail("job on an invalid slot not completed in time");

  a_invalid_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_push && !run_admit |-> cq_push_entry[`FRS_C_STATUS_LSB+:`FRS_STATUS_W] == `FRS_ST_SLOT_INVALID)
  else fail("job on an invalid slot completed with another status");

endmodule

bind frs_top frs_top_chk u_frs_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jq_push      (jq_push),
    .jq_push_desc (jq_push_desc),
    .jq_level     (jq_level),
    .jq_pop       (jq_pop),
    .jq_head      (jq_head),
    .cq_push      (cq_push),
    .cq_push_entry(cq_push_entry),
    .cq_full      (cq_full),
    .rel_valid    (rel_valid),
    .rel_slot     (rel_slot),
    .run_busy     (run_busy),
    .slot_state   (slot_state),
    .slot_gen     (slot_gen),
    .slot_lock    (slot_lock),
    .cm_en        (cm_en),
    .cm_slot      (cm_slot),
    .cm_ok        (cm_ok),
    .dv_cw_en     (dv_cw_en),
    .dv_slot      (dv_slot),
    .jr_en        (jr_en),
    .jr_slot      (jr_slot)
);
