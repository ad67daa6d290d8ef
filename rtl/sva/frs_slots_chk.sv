`include "frs_defs.vh"

module frs_slots_chk (
    input                     clk,
    input                     rst_n,
    input                     cm_en,
    input [  `FRS_SLOT_W-1:0] cm_slot,
    input                     cm_ok,
    input                     sh_wr_en,
    input [  `FRS_SLOT_W-1:0] sh_wr_slot,
    input                     sh_wr_ok,
    input                     adm_valid,
    input [  `FRS_SLOT_W-1:0] adm_slot,
    input                     rel_valid,
    input [  `FRS_SLOT_W-1:0] rel_slot,
    input [          4*2-1:0] slot_state,
    input [ 4*`FRS_GEN_W-1:0] slot_gen,
    input [4*`FRS_LOCK_W-1:0] slot_lock,
    input [4*`FRS_LOGN_W-1:0] slot_logn,
    input [ 4*`FRS_LVL_W-1:0] slot_lvl,
    input [              3:0] slot_signed,
    input                     dv_start,
    input [  `FRS_SLOT_W-1:0] dv_slot,
    input                     dv_busy,
    input                     commit_done
);

  localparam LOCK_W = `FRS_LOCK_W;
  localparam [LOCK_W-1:0] LOCK_MAX = `FRS_QUEUE_DEPTH + 1;

  wire [3:0] deriving;

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_slot
      wire [1:0] state = slot_state[s*2+:2];
      wire [LOCK_W-1:0] lock = slot_lock[s*LOCK_W+:LOCK_W];
      wire admit = adm_valid && (adm_slot == s);
      wire release_job = rel_valid && (rel_slot == s);
      wire [`FRS_GEN_W+`FRS_LOGN_W+`FRS_LVL_W:0] committed = {
        slot_gen[s*`FRS_GEN_W+:`FRS_GEN_W],
        slot_logn[s*`FRS_LOGN_W+:`FRS_LOGN_W],
        slot_lvl[s*`FRS_LVL_W+:`FRS_LVL_W],
        slot_signed[s]
      };
      wire locked_valid = (state == `FRS_SLOT_VALID) && (lock != '0);

      logic [LOCK_W-1:0] jobs;
      logic was_locked_valid;
      logic [`FRS_GEN_W+`FRS_LOGN_W+`FRS_LVL_W:0] was_committed;

      assign deriving[s] = (state == `FRS_SLOT_DERIVING);

      // jobs admitted and not yet released, and the previous cycle of the slot
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          jobs             <= '0;
          was_locked_valid <= 1'b0;
        end else begin
          jobs             <= jobs + LOCK_W'(admit) - LOCK_W'(release_job);
          was_locked_valid <= locked_valid;
        end
        was_committed <= committed;
      end

      a_lock_count :
      assert property (@(posedge clk) disable iff (!rst_n) lock == jobs)
      else $error("%m: lock count %0d, %0d jobs admitted and not released", lock, jobs);

      a_lock_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) release_job |-> lock != '0)
      else $error("%m: release with lock count 0");

      a_lock_max :
      assert property (@(posedge clk) disable iff (!rst_n) lock <= LOCK_MAX)
      else $error("%m: lock count %0d above %0d", lock, LOCK_MAX);

      a_locked_state :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_locked_valid |-> state == `FRS_SLOT_VALID)
      else $error("%m: state of a locked slot changed");

      a_locked_params :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_locked_valid |-> committed == was_committed)
      else $error("%m: committed parameters of a locked slot changed");
    end
  endgenerate

  a_commit_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_en && cm_ok |-> (slot_lock[cm_slot*LOCK_W+:LOCK_W] == '0)
      && (slot_state[cm_slot*2+:2] != `FRS_SLOT_PENDING)
      && (slot_state[cm_slot*2+:2] != `FRS_SLOT_DERIVING))
  else $error("%m: commit accepted on slot %0d while locked or busy", cm_slot);

  a_shadow_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    sh_wr_en && sh_wr_ok |-> (slot_state[sh_wr_slot*2+:2] != `FRS_SLOT_PENDING)
      && (slot_state[sh_wr_slot*2+:2] != `FRS_SLOT_DERIVING))
  else $error("%m: shadow write accepted on busy slot %0d", sh_wr_slot);

  a_one_deriving :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(deriving))
  else $error("%m: more than one slot deriving");

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_start |-> !dv_busy && (deriving == '0) && (slot_state[dv_slot*2+:2] == `FRS_SLOT_PENDING))
  else $error("%m: derivation started on slot %0d out of turn", dv_slot);

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_done |-> slot_state[dv_slot*2+:2] == `FRS_SLOT_DERIVING)
  else $error("%m: commit ended on slot %0d that was not deriving", dv_slot);

endmodule

bind frs_slots frs_slots_chk u_slots_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cm_en      (cm_en),
    .cm_slot    (cm_slot),
    .cm_ok      (cm_ok),
    .sh_wr_en   (sh_wr_en),
    .sh_wr_slot (sh_wr_slot),
    .sh_wr_ok   (sh_wr_ok),
    .adm_valid  (adm_valid),
    .adm_slot   (adm_slot),
    .rel_valid  (rel_valid),
    .rel_slot   (rel_slot),
    .slot_state (slot_state),
    .slot_gen   (slot_gen),
    .slot_lock  (slot_lock),
    .slot_logn  (slot_logn),
    .slot_lvl   (slot_lvl),
    .slot_signed(slot_signed),
    .dv_start   (dv_start),
    .dv_slot    (dv_slot),
    .dv_busy    (dv_busy),
    .commit_done(commit_done)
);
