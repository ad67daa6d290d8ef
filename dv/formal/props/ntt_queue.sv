`include "frs_ntt_defs.vh"

module ntt_queue_watch #(
    parameter WIDTH = 8
) (
    input                                 clk,
    input                                 rst_n,
    input                                 pick,
    input                                 push,
    input      [               WIDTH-1:0] push_data,
    input                                 full,
    input                                 pop,
    input      [               WIDTH-1:0] head,
    input                                 empty,
    input      [`FRS_NTT_QUEUE_CNT_W-1:0] level,
    input      [               WIDTH-1:0] stored,
    input      [                     2:0] rd_ptr,
    input      [                     2:0] wr_ptr,
    output     [                     2:0] slot,
    output reg                            armed,
    output reg                            passed
);

  localparam DEPTH = `FRS_NTT_QUEUE_DEPTH;
  localparam CNT_W = `FRS_NTT_QUEUE_CNT_W;

  reg [CNT_W-1:0] count;
  reg [WIDTH-1:0] watch_data;
  reg [CNT_W-1:0] ahead;

  // entries pushed and not popped, and one watched entry
  always @(posedge clk) begin
    if (!rst_n) begin
      count  <= {CNT_W{1'b0}};
      armed  <= 1'b0;
      passed <= 1'b0;
    end else begin
      count <= count + push - pop;
      if (push && pick && !armed && !passed) begin
        armed      <= 1'b1;
        watch_data <= push_data;
        ahead      <= count - pop;
      end else if (armed && pop) begin
        if (ahead == {CNT_W{1'b0}}) begin
          armed  <= 1'b0;
          passed <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // the depth is a power of two, so the pointers wrap by themselves
  assign slot = rd_ptr + ahead[2:0];

  a_order :
  assert property (@(posedge clk) !rst_n || !(armed && pop && ahead == 0) || head == watch_data);

  a_kept :
  assert property (@(posedge clk) !rst_n || !armed || ahead < count);

  a_level :
  assert property (@(posedge clk) !rst_n || level == count);

  a_flags :
  assert property (@(posedge clk)
    !rst_n || (count <= DEPTH && full == (count == DEPTH) && empty == (count == 0)));

  a_no_overflow :
  assert property (@(posedge clk) !rst_n || !(push && full && !pop));

  a_no_underflow :
  assert property (@(posedge clk) !rst_n || !(pop && empty));

  // induction invariants
  a_pointers :
  assert property (@(posedge clk) !rst_n || wr_ptr == rd_ptr + count[2:0]);

  a_stored :
  assert property (@(posedge clk) !rst_n || !armed || stored == watch_data);

  c_full :
  cover property (@(posedge clk) rst_n && armed && full);

  c_push_pop :
  cover property (@(posedge clk) rst_n && armed && ahead == 0 && push && pop && count > 1);

  c_passed_full :
  cover property (@(posedge clk) rst_n && passed && full);

endmodule

module ntt_queue_props (
    input                         clk,
    input                         rst_n,
    input                         s_axil_awvalid,
    input  [`FRS_NTT_AXIL_AW-1:0] s_axil_awaddr,
    input  [                 2:0] s_axil_awprot,
    input                         s_axil_wvalid,
    input  [`FRS_NTT_AXIL_DW-1:0] s_axil_wdata,
    input  [                 3:0] s_axil_wstrb,
    input                         s_axil_bready,
    input                         s_axil_arvalid,
    input  [`FRS_NTT_AXIL_AW-1:0] s_axil_araddr,
    input  [                 2:0] s_axil_arprot,
    input                         s_axil_rready,
    input                         jq_pick,
    input                         jq_pop,
    input                         cq_pick,
    input                         cq_push,
    input  [  `FRS_NTT_CPL_W-1:0] cq_push_entry,
    input                         run_busy
);

  localparam CNT_W = `FRS_NTT_QUEUE_CNT_W;

  wire                       jq_push;
  wire [`FRS_NTT_DESC_W-1:0] jq_push_desc;
  wire                       jq_full;
  wire                       jq_empty;
  wire [`FRS_NTT_DESC_W-1:0] jq_head;
  wire [          CNT_W-1:0] jq_level;
  wire                       cq_pop;
  wire                       cq_full;
  wire                       cq_empty;
  wire [ `FRS_NTT_CPL_W-1:0] cq_head;
  wire [          CNT_W-1:0] cq_level;
  wire                       s_axil_awready;
  wire                       s_axil_wready;

  reg                        init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  // the sequencer starts a job only from a non-empty queue and completes into a non-full one
  always @* begin
    if (init) assume (!rst_n);
    assume (!jq_pop || !jq_empty);
    assume (!cq_push || !cq_full);
  end

  frs_ntt_regs #(
      .LOG_N_MAX(12),
      .NUM_LANES(4)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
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
      .jq_push       (jq_push),
      .jq_push_desc  (jq_push_desc),
      .jq_full       (jq_full),
      .jq_level      (jq_level),
      .cq_pop        (cq_pop),
      .cq_empty      (cq_empty),
      .cq_head       (cq_head),
      .cq_level      (cq_level),
      .run_busy      (run_busy),
      .abort_valid   (),
      .abort_tag     (),
      .perf_rd_beat  (1'b0),
      .perf_wr_beat  (1'b0),
      .perf_lane_busy(1'b0),
      .irq           ()
  );

  frs_ntt_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .jq_push      (jq_push),
      .jq_push_desc (jq_push_desc),
      .jq_full      (jq_full),
      .jq_level     (jq_level),
      .jq_pop       (jq_pop),
      .jq_empty     (jq_empty),
      .jq_head      (jq_head),
      .cq_push      (cq_push),
      .cq_push_entry(cq_push_entry),
      .cq_full      (cq_full),
      .cq_pop       (cq_pop),
      .cq_empty     (cq_empty),
      .cq_head      (cq_head),
      .cq_level     (cq_level)
  );

  // register writes that reach the queues
  wire       wr_fire = s_axil_awready && s_axil_wready;
  wire [11:0] wr_word = {s_axil_awaddr[11:2], 2'b00};

  a_submit :
  assert property (@(posedge clk)
    !rst_n || jq_push == (wr_fire && wr_word == `FRS_NTT_R_SUBMIT && !jq_full));

  a_cpl_pop :
  assert property (@(posedge clk)
    !rst_n || cq_pop == (wr_fire && wr_word == `FRS_NTT_R_CPL_POP && !cq_empty));

  wire [2:0] jq_slot;
  wire [2:0] cq_slot;
  wire       jq_armed;
  wire       jq_passed;
  wire       cq_armed;
  wire       cq_passed;

  ntt_queue_watch #(
      .WIDTH(`FRS_NTT_DESC_W)
  ) u_jq_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (jq_pick),
      .push     (jq_push),
      .push_data(jq_push_desc),
      .full     (jq_full),
      .pop      (jq_pop),
      .head     (jq_head),
      .empty    (jq_empty),
      .level    (jq_level),
      .stored   (u_queue.u_job_fifo.mem_reg[jq_slot]),
      .rd_ptr   (u_queue.u_job_fifo.rd_ptr_reg),
      .wr_ptr   (u_queue.u_job_fifo.wr_ptr_reg),
      .slot     (jq_slot),
      .armed    (jq_armed),
      .passed   (jq_passed)
  );

  ntt_queue_watch #(
      .WIDTH(`FRS_NTT_CPL_W)
  ) u_cq_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (cq_pick),
      .push     (cq_push),
      .push_data(cq_push_entry),
      .full     (cq_full),
      .pop      (cq_pop),
      .head     (cq_head),
      .empty    (cq_empty),
      .level    (cq_level),
      .stored   (u_queue.u_cpl_fifo.mem_reg[cq_slot]),
      .rd_ptr   (u_queue.u_cpl_fifo.rd_ptr_reg),
      .wr_ptr   (u_queue.u_cpl_fifo.wr_ptr_reg),
      .slot     (cq_slot),
      .armed    (cq_armed),
      .passed   (cq_passed)
  );

endmodule
