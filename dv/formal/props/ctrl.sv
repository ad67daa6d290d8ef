`include "frs_defs.vh"

module ctrl_props #(
    parameter DEPTH = 2
) (
    input                      clk,
    input                      rst_n,
    input                      s_axil_awvalid,
    input [  `FRS_AXIL_AW-1:0] s_axil_awaddr,
    input [               2:0] s_axil_awprot,
    input                      s_axil_wvalid,
    input [  `FRS_AXIL_DW-1:0] s_axil_wdata,
    input [`FRS_AXIL_DW/8-1:0] s_axil_wstrb,
    input                      s_axil_bready,
    input                      s_axil_arvalid,
    input [  `FRS_AXIL_AW-1:0] s_axil_araddr,
    input [               2:0] s_axil_arprot,
    input                      s_axil_rready,
    input                      m_axi_arready,
    input                      m_axi_rvalid,
    input [   `FRS_AXI_DW-1:0] m_axi_rdata,
    input [               1:0] m_axi_rresp,
    input                      m_axi_rlast,
    input [               3:0] m_axi_rid,
    input                      m_axi_awready,
    input                      m_axi_wready,
    input                      m_axi_bvalid,
    input [               1:0] m_axi_bresp,
    input [               3:0] m_axi_bid
);

  localparam TAG_W = `FRS_TAG_W;
  localparam GEN_W = `FRS_GEN_W;
  localparam SLOT_W = `FRS_SLOT_W;
  localparam LOCK_W = `FRS_LOCK_W;
  localparam CNT_W = `FRS_QUEUE_CNT_W;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // job record: tag, slot, admitted, generation
  localparam REC_W = TAG_W + SLOT_W + 1 + GEN_W;
  localparam R_GEN = 0;
  localparam R_ADMIT = GEN_W;
  localparam R_SLOT = GEN_W + 1;
  localparam R_TAG = GEN_W + 1 + SLOT_W;

  frs_top #(
      .LOG_N_MAX(10),
      .L_MAX    (2),
      .NUM_BF   (2)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .m_axi_arvalid (),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arid    (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rid     (m_axi_rid),
      .m_axi_awvalid (),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awid    (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_wvalid  (),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bid     (m_axi_bid),
      .irq           ()
  );

  defparam u_top.u_queue.DEPTH = DEPTH;

  // signals between the units
  wire                   jq_push = u_top.jq_push;
  wire [`FRS_DESC_W-1:0] jq_push_desc = u_top.jq_push_desc;
  wire                   jq_pop = u_top.jq_pop;
  wire [`FRS_DESC_W-1:0] jq_head = u_top.jq_head;
  wire                   cq_push = u_top.cq_push;
  wire                   cq_full = u_top.cq_full;
  wire [ `FRS_CPL_W-1:0] cq_entry = u_top.cq_push_entry;
  wire                   rel_valid = u_top.rel_valid;
  wire [     SLOT_W-1:0] rel_slot = u_top.rel_slot;
  wire                   run_busy = u_top.run_busy;
  wire [        4*2-1:0] slot_state = u_top.slot_state;
  wire [    4*GEN_W-1:0] slot_gen = u_top.slot_gen;
  wire [   4*LOCK_W-1:0] slot_lock = u_top.slot_lock;
  wire                   cm_en = u_top.cm_en;
  wire [     SLOT_W-1:0] cm_slot = u_top.cm_slot;
  wire                   cm_ok = u_top.cm_ok;
  wire                   jr_en = u_top.jr_en;
  wire [     SLOT_W-1:0] jr_slot = u_top.jr_slot;
  wire                   dv_start = u_top.dv_start;
  wire                   dv_busy = u_top.dv_busy;
  wire                   dv_done = u_top.dv_done;

  reg                    init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  // derivation engine, cut: busy from start to done, and done only for a started commit
  reg dv_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      dv_open <= 1'b0;
    end else if (dv_start) begin
      dv_open <= 1'b1;
    end else if (dv_done) begin
      dv_open <= 1'b0;
    end
  end

  always @* begin
    if (init) assume (!rst_n);
    assume (!dv_done || dv_open);
    assume (!dv_open || dv_busy);
  end

  // admission record of a submitted job
  wire [SLOT_W-1:0] push_slot = jq_push_desc[`FRS_D_SLOT_LSB+:SLOT_W];
  wire push_admit = (slot_state[push_slot*2+:2] == `FRS_SLOT_VALID);
  wire [REC_W-1:0] push_rec = {
    jq_push_desc[`FRS_D_TAG_LSB+:TAG_W], push_slot, push_admit, slot_gen[push_slot*GEN_W+:GEN_W]
  };

  // jobs accepted and not started, oldest first, and the running job
  reg [DEPTH*REC_W-1:0] queued_reg;
  reg [DEPTH*REC_W-1:0] queued_next;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_left;
  reg running_reg;
  reg [REC_W-1:0] run_reg;
  reg [1:0] age_reg;

  integer i;

  always @* begin
    queued_next = queued_reg;
    count_left  = count_reg;
    if (jq_pop) begin
      queued_next = queued_reg >> REC_W;
      count_left  = count_reg - 1'b1;
    end
    if (jq_push) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (count_left == i) begin
          queued_next[i*REC_W+:REC_W] = push_rec;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= {CNT_W{1'b0}};
      running_reg <= 1'b0;
      age_reg     <= 2'd0;
    end else begin
      queued_reg <= queued_next;
      count_reg  <= count_left + jq_push;
      if (jq_pop) begin
        running_reg <= 1'b1;
        run_reg     <= queued_reg[REC_W-1:0];
        age_reg     <= 2'd1;
      end else begin
        if (cq_push) begin
          running_reg <= 1'b0;
        end
        if (age_reg != 2'd3) begin
          age_reg <= age_reg + 1'b1;
        end
      end
    end
  end

  wire [TAG_W-1:0] run_tag = run_reg[R_TAG+:TAG_W];
  wire [SLOT_W-1:0] run_slot = run_reg[R_SLOT+:SLOT_W];
  wire run_admit = run_reg[R_ADMIT];
  wire [GEN_W-1:0] run_gen = run_reg[R_GEN+:GEN_W];
  wire [REC_W-1:0] head_rec = queued_reg[REC_W-1:0];

  // admission
  a_admit_record :
  assert property (@(posedge clk)
    !rst_n || !jq_push || (jq_push_desc[`FRS_D_ADMIT_BIT] == push_admit
      && jq_push_desc[`FRS_D_GEN_LSB+:GEN_W] == slot_gen[push_slot*GEN_W+:GEN_W]));

  // jobs start in order, one at a time
  a_start_order :
  assert property (@(posedge clk)
    !rst_n || !jq_pop || (!running_reg && count_reg != 0
      && jq_head[`FRS_D_TAG_LSB+:TAG_W] == head_rec[R_TAG+:TAG_W]
      && jq_head[`FRS_D_SLOT_LSB+:SLOT_W] == head_rec[R_SLOT+:SLOT_W]
      && jq_head[`FRS_D_ADMIT_BIT] == head_rec[R_ADMIT]
      && jq_head[`FRS_D_GEN_LSB+:GEN_W] == head_rec[R_GEN+:GEN_W]));

  // exactly one completion entry for each started job, with its own tag, slot and generation
  a_cpl_owner :
  assert property (@(posedge clk)
    !rst_n || !cq_push || (running_reg && cq_entry[`FRS_C_TAG_LSB+:TAG_W] == run_tag
      && cq_entry[`FRS_C_SLOT_LSB+:SLOT_W] == run_slot
      && cq_entry[`FRS_C_GEN_LSB+:GEN_W] == run_gen));

  a_release :
  assert property (@(posedge clk)
    !rst_n || (rel_valid == cq_push && (!rel_valid || rel_slot == run_slot)));

  a_busy :
  assert property (@(posedge clk) !rst_n || run_busy == running_reg);

  // lock counts and commits
  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_slot
      reg [LOCK_W-1:0] holders;
      integer k;

      always @* begin
        holders = {LOCK_W{1'b0}};
        for (k = 0; k < DEPTH; k = k + 1) begin
          if (k < count_reg && queued_reg[k*REC_W+R_SLOT+:SLOT_W] == s) begin
            holders = holders + 1'b1;
          end
        end
        if (running_reg && run_slot == s) begin
          holders = holders + 1'b1;
        end
      end

      a_lock :
      assert property (@(posedge clk) !rst_n || slot_lock[s*LOCK_W+:LOCK_W] == holders);
    end
  endgenerate

  a_commit_refused :
  assert property (@(posedge clk)
    !rst_n || !cm_en || slot_lock[cm_slot*LOCK_W+:LOCK_W] == 0 || !cm_ok);

  // generation of an admitted job, queued and running
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_queued
      wire [ REC_W-1:0] rec = queued_reg[s*REC_W+:REC_W];
      wire [SLOT_W-1:0] slot = rec[R_SLOT+:SLOT_W];

      a_queued_generation :
      assert property (@(posedge clk)
        !rst_n || s >= count_reg || !rec[R_ADMIT] || (slot_state[slot*2+:2] ==
      `FRS_SLOT_VALID
      && slot_gen[slot*GEN_W+:GEN_W] == rec[R_GEN+:GEN_W]));
    end
  endgenerate

  a_generation :
  assert property (@(posedge clk)
    !rst_n || !running_reg || !run_admit || (slot_state[run_slot*2+:2] ==
  `FRS_SLOT_VALID
  && slot_gen[run_slot*GEN_W+:GEN_W] == run_gen));

  a_read_slot :
  assert property (@(posedge clk) !rst_n || !jr_en || !running_reg || jr_slot == run_slot);

  // a job on a slot that was not valid at submission completes two cycles after it starts,
  // or in the first later cycle with room in the completion queue
  a_invalid_progress :
  assert property (@(posedge clk)
    !rst_n || !running_reg || run_admit || age_reg < 2 || cq_full || cq_push);

  a_invalid_status :
  assert property (@(posedge clk)
    !rst_n || !cq_push || run_admit
      || cq_entry[`FRS_C_STATUS_LSB+:`FRS_STATUS_W] == `FRS_ST_SLOT_INVALID);

  // induction invariants that tie the records to the queue and the sequencer
  wire [PTR_W-1:0] rd_ptr = u_top.u_queue.u_job_fifo.rd_ptr_reg;
  wire [PTR_W-1:0] wr_ptr = u_top.u_queue.u_job_fifo.wr_ptr_reg;
  wire [  PTR_W:0] end_sum = {1'b0, rd_ptr} + count_reg[PTR_W:0];

  a_queue_level :
  assert property (@(posedge clk)
    !rst_n || (u_top.jq_level == count_reg && count_reg <= DEPTH && rd_ptr < DEPTH
      && wr_ptr == ((end_sum >= DEPTH) ? end_sum - DEPTH : end_sum)));

  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_entry
      wire [PTR_W:0] sum = {1'b0, rd_ptr} + s;
      wire [PTR_W:0] slot = (sum >= DEPTH) ? sum - DEPTH : sum;
      wire [`FRS_DESC_W-1:0] desc = u_top.u_queue.u_job_fifo.mem_reg[slot];
      wire [REC_W-1:0] rec = queued_reg[s*REC_W+:REC_W];

      a_entry :
      assert property (@(posedge clk)
        !rst_n || s >= count_reg || (desc[`FRS_D_TAG_LSB+:TAG_W] == rec[R_TAG+:TAG_W]
          && desc[`FRS_D_SLOT_LSB+:SLOT_W] == rec[R_SLOT+:SLOT_W]
          && desc[`FRS_D_ADMIT_BIT] == rec[R_ADMIT]
          && desc[`FRS_D_GEN_LSB+:GEN_W] == rec[R_GEN+:GEN_W]));
    end
  endgenerate

  a_invalid_path :
  assert property (@(posedge clk)
    !rst_n || !running_reg || run_admit || (age_reg == 2'd1 && u_top.u_seq.state_reg == 3'd1)
      || (age_reg >= 2'd2 && u_top.u_seq.state_reg == 3'd5
        && u_top.u_seq.status_reg == `FRS_ST_SLOT_INVALID));

  a_running :
  assert property (@(posedge clk)
    !rst_n || !running_reg || (u_top.u_seq.tag_reg == run_tag
      && u_top.u_seq.slot_reg == run_slot && u_top.u_seq.admit_reg == run_admit
      && u_top.u_seq.gen_reg == run_gen));

  // reachability
  c_commit_refused :
  cover property (@(posedge clk) rst_n && cm_en && slot_lock[cm_slot*LOCK_W+:LOCK_W] != 0);

  c_admitted_cpl :
  cover property (@(posedge clk) rst_n && cq_push && run_admit);

  c_invalid_cpl :
  cover property (@(posedge clk) rst_n && cq_push && !run_admit);

  c_full_running :
  cover property (@(posedge clk) rst_n && running_reg && u_top.jq_full);

  c_commit_in_job :
  cover property (@(posedge clk) rst_n && running_reg && run_admit && cm_en && cm_ok);

  c_second_generation :
  cover property (@(posedge clk) rst_n && running_reg && run_admit && run_gen == 2);

endmodule
