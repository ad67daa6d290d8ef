`include "frs_ntt_defs.vh"

module ntt_barrier_props #(
    parameter NUM_LANES = 4
) (
    input                          clk,
    input                          rst_n,
    input                          s_axil_awvalid,
    input  [ `FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input                          s_axil_wvalid,
    input  [ `FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input                          s_axil_bready,
    input                          s_axil_arvalid,
    input  [ `FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input                          s_axil_rready,
    input                          m_axi_arready,
    input                          m_axi_rvalid,
    input  [                  1:0] m_axi_rresp,
    input                          m_axi_awready,
    input                          m_axi_wready,
    input                          m_axi_bvalid,
    input  [                  1:0] m_axi_bresp
);

  localparam LIMB_W = `FRS_NTT_LIMB_W;
  localparam [3:0] SEQ_BATCH = 4'd8;
  localparam [3:0] SEQ_BARRIER = 4'd9;
  localparam [3:0] SEQ_FINISH = 4'd10;
  localparam [3:0] SEQ_STOP = 4'd11;

  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_wlast;
  wire m_axi_bready;

  `include "ntt_top_inst.svh"

  wire                        stop = u_top.stop;
  wire                        bat_fire = u_top.bat_valid && u_top.bat_ready;
  wire                        bat_pass = u_top.bat_pass;
  wire [          LIMB_W-1:0] bat_limb = u_top.bat_limb;
  wire                        core_idle = u_top.core_idle;
  wire                        wr_idle = u_top.wr_idle;
  wire                        rd_cmd_valid = u_top.rd_cmd_valid;
  wire [`FRS_NTT_PHASE_W-1:0] rd_cmd_phase = u_top.rd_cmd_phase;
  wire [          LIMB_W-1:0] rd_cmd_limb = u_top.rd_cmd_limb;
  wire                        wr_take = u_top.wr_valid && u_top.wr_ready;
  wire [`FRS_NTT_PHASE_W-1:0] wr_phase = u_top.wr_phase;
  wire [          LIMB_W-1:0] wr_limb = u_top.wr_limb;
  wire [               3:0] state = u_top.u_seq.state_reg;
  wire [          LIMB_W-1:0] seq_limb = u_top.u_seq.limb_reg;
  wire                        seq_pass = u_top.u_seq.pass_reg;

  // a limb chosen once, at random
  reg [LIMB_W-1:0] limb;

  always @(posedge clk) begin
    limb <= limb;
  end

  // batches of the limb that the core has taken since it was last idle, and pass-1 beats of the
  // limb handed to the write engine since it was last idle
  reg init = 1'b1;
  reg p1_held_reg;
  reg p2_held_reg;
  reg p1_written_reg;

  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      p1_held_reg    <= 1'b0;
      p2_held_reg    <= 1'b0;
      p1_written_reg <= 1'b0;
    end else begin
      if (bat_fire && !bat_pass && bat_limb == limb) begin
        p1_held_reg <= 1'b1;
      end else if (core_idle) begin
        p1_held_reg <= 1'b0;
      end
      if (bat_fire && bat_pass && bat_limb == limb) begin
        p2_held_reg <= 1'b1;
      end else if (core_idle) begin
        p2_held_reg <= 1'b0;
      end
      if (wr_take && wr_phase == `FRS_NTT_PH_PASS1 && wr_limb == limb) begin
        p1_written_reg <= 1'b1;
      end else if (wr_idle) begin
        p1_written_reg <= 1'b0;
      end
    end
  end

  // the core writes a limb's pass-1 segments and reads its pass-2 segments only for batches of
  // that pass and limb that it has taken and not finished
  always @* begin
    if (init) assume (!rst_n);
    assume (!rst_n || !u_top.wr_valid || wr_phase != `FRS_NTT_PH_PASS1 || wr_limb != limb
      || p1_held_reg);
    assume (!rst_n || !rd_cmd_valid || rd_cmd_phase != `FRS_NTT_PH_PASS2 || rd_cmd_limb != limb
      || p2_held_reg);
  end

  // no pass-2 read of the limb while one of its pass-1 writes is held or awaits its response
  a_pass_barrier :
  assert property (@(posedge clk)
    !rst_n || stop || !rd_cmd_valid || rd_cmd_phase != `FRS_NTT_PH_PASS2 || rd_cmd_limb != limb
      || !(p1_held_reg || p1_written_reg));

  // induction invariants on the sequencer's loops
  wire pass1_open = (state == SEQ_BATCH && !seq_pass) || state == SEQ_BARRIER;
  wire in_batches = state == SEQ_BATCH || state == SEQ_BARRIER;

  a_pass1_pending :
  assert property (@(posedge clk)
    !rst_n || !(p1_held_reg || p1_written_reg) || state == SEQ_STOP
      || (pass1_open && seq_limb == limb));

  a_pass2_held :
  assert property (@(posedge clk)
    !rst_n || !p2_held_reg || state == SEQ_STOP || state == SEQ_FINISH
      || (in_batches && (seq_limb > limb
      || (seq_limb == limb && seq_pass && state != SEQ_BARRIER))));

  wire [`FRS_NTT_L_W-1:0] job_l = u_top.u_seq.job_l_reg;

  a_limbs :
  assert property (@(posedge clk)
    !rst_n || ((!in_batches || (job_l != 0 && job_l <= `FRS_NTT_L_MAX && {1'b0, seq_limb} < job_l))
      && (state < 4'd2 || state > 4'd7 || (seq_limb == 0 && !seq_pass))
      && (state < 4'd2 || state > 4'd5 || u_top.u_seq.format_bad_reg
        || (job_l != 0 && job_l <= `FRS_NTT_L_MAX))
      && (state < 4'd6 || state > 4'd7 || (job_l != 0 && job_l <= `FRS_NTT_L_MAX))));

  a_barrier_seen :
  assert property (@(posedge clk)
    !rst_n || !((state == SEQ_BARRIER || state == SEQ_STOP || state == SEQ_FINISH)
      && u_top.u_seq.idle_seen_reg) || !(p1_held_reg || p2_held_reg));

  c_pass2_read :
  cover property (@(posedge clk)
    rst_n && rd_cmd_valid && rd_cmd_phase == `FRS_NTT_PH_PASS2 && rd_cmd_limb == limb
      && u_top.wr_valid && wr_phase == `FRS_NTT_PH_PASS1);

  c_barrier_wait :
  cover property (@(posedge clk) rst_n && state == SEQ_BARRIER && p1_written_reg && core_idle);

endmodule
