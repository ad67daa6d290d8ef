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
    input                        rel_valid,
    input [     `FRS_SLOT_W-1:0] rel_slot,
    input                        run_busy,
    input [             4*2-1:0] slot_state,
    input [    4*`FRS_GEN_W-1:0] slot_gen,
    input [   4*`FRS_LOCK_W-1:0] slot_lock,
    input                        dv_cw_en,
    input [     `FRS_SLOT_W-1:0] dv_slot,
    input                        jr_en,
    input [     `FRS_SLOT_W-1:0] jr_slot
);

  localparam TAG_W = `FRS_TAG_W;
  localparam GEN_W = `FRS_GEN_W;
  localparam SLOT_W = `FRS_SLOT_W;
  localparam LOCK_W = `FRS_LOCK_W;

  // jobs accepted and not yet started, in order
  logic [`FRS_DESC_W-1:0] queued[$];
  logic [`FRS_DESC_W-1:0] running_desc;
  logic running;
  int unsigned failures;

  function automatic int unsigned holders(input int slot);
    int unsigned count;
    count = 0;
    foreach (queued[k]) begin
      if (queued[k][`FRS_D_SLOT_LSB+:SLOT_W] == slot) count++;
    end
    if (running && running_desc[`FRS_D_SLOT_LSB+:SLOT_W] == slot) count++;
    return count;
  endfunction

  task automatic fail(input string message);
    failures++;
    $error("frs_top_chk: %s", message);
  endtask

  // job bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
      running = 1'b0;
      running_desc = '0;
    end else begin
      if (cq_push) begin
        if (!running) begin
          fail("completion entry with no job running");
        end else begin
          if (cq_push_entry[`FRS_C_TAG_LSB+:TAG_W] != running_desc[`FRS_D_TAG_LSB+:TAG_W])
            fail($sformatf(
                 "completion tag %0d, running job has tag %0d",
                 cq_push_entry[`FRS_C_TAG_LSB+:TAG_W],
                 running_desc[`FRS_D_TAG_LSB+:TAG_W]
                 ));
          if (cq_push_entry[`FRS_C_SLOT_LSB+:SLOT_W] != running_desc[`FRS_D_SLOT_LSB+:SLOT_W] ||
              cq_push_entry[`FRS_C_GEN_LSB+:GEN_W] != running_desc[`FRS_D_GEN_LSB+:GEN_W])
            fail("completion slot or generation differs from the admission record");
          if (!rel_valid || rel_slot != running_desc[`FRS_D_SLOT_LSB+:SLOT_W])
            fail("lock release missing or on another slot at completion");
        end
        running = 1'b0;
      end else if (rel_valid) begin
        fail("lock release without a completion entry");
      end
      if (jq_pop) begin
        if (running) fail("job started while another job runs");
        if (queued.size() == 0) begin
          fail("job started from an empty queue");
        end else begin
          if (jq_head != queued[0]) fail("job queue head differs from the oldest accepted job");
          running_desc = queued.pop_front();
          running = 1'b1;
        end
      end
      if (jq_push) queued.push_back(jq_push_desc);
    end
  end

  // lock counts and slot use, one cycle after each update
  always @(negedge clk) begin
    if (rst_n) begin
      if (jq_level != queued.size())
        fail($sformatf(
             "job queue level %0d, %0d jobs accepted and not started", jq_level, queued.size()));
      if (run_busy != running) fail("busy flag differs from the running job");
      for (int slot = 0; slot < 4; slot++) begin
        if (slot_lock[slot*LOCK_W+:LOCK_W] != holders(slot))
          fail($sformatf(
               "slot %0d lock count %0d, %0d queued or running jobs name it",
               slot,
               slot_lock[slot*LOCK_W+:LOCK_W],
               holders(
                   slot
               )
               ));
      end
    end
  end

  // constants of a slot change only while it derives
  property p_derive_write_owns_slot;
    @(posedge clk) disable iff (!rst_n) dv_cw_en |-> slot_state[dv_slot*2+:2] == `FRS_SLOT_DERIVING;
  endproperty
  a_derive_write_owns_slot :
  assert property (p_derive_write_owns_slot)
  else fail("constant RAM written for a slot that is not deriving");

  // a running job reads only the generation it was admitted under
  property p_job_reads_admitted_generation;
    @(posedge clk) disable iff (!rst_n)
      (jr_en && running && running_desc[`FRS_D_ADMIT_BIT]) |->
        (jr_slot == running_desc[`FRS_D_SLOT_LSB+:SLOT_W] &&
         slot_state[jr_slot*2+:2] == `FRS_SLOT_VALID &&
         slot_gen[jr_slot*GEN_W+:GEN_W] == running_desc[`FRS_D_GEN_LSB+:GEN_W]);
  endproperty
  a_job_reads_admitted_generation :
  assert property (p_job_reads_admitted_generation)
  else fail("running job read a slot other than its admitted generation");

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
    .rel_valid    (rel_valid),
    .rel_slot     (rel_slot),
    .run_busy     (run_busy),
    .slot_state   (slot_state),
    .slot_gen     (slot_gen),
    .slot_lock    (slot_lock),
    .dv_cw_en     (dv_cw_en),
    .dv_slot      (dv_slot),
    .jr_en        (jr_en),
    .jr_slot      (jr_slot)
);
