`include "frs_defs.vh"

module queue_watch #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input                             clk,
    input                             rst_n,
    input                             pick,
    input                             push,
    input      [           WIDTH-1:0] push_data,
    input                             full,
    input                             pop,
    input      [           WIDTH-1:0] head,
    input                             empty,
    input      [`FRS_QUEUE_CNT_W-1:0] level,
    input      [     DEPTH*WIDTH-1:0] mem,
    input      [           PTR_W-1:0] rd_ptr,
    input      [           PTR_W-1:0] wr_ptr,
    output reg                        armed,
    output reg                        passed
);

  localparam CNT_W = `FRS_QUEUE_CNT_W;

  reg  [CNT_W-1:0] count;
  reg  [WIDTH-1:0] watch_data;
  reg  [CNT_W-1:0] ahead;

  wire [  PTR_W:0] slot_sum = {1'b0, rd_ptr} + ahead[PTR_W:0];
  wire [  PTR_W:0] slot = (slot_sum >= DEPTH) ? slot_sum - DEPTH : slot_sum;
  wire [  PTR_W:0] end_sum = {1'b0, rd_ptr} + count[PTR_W:0];
  wire [  PTR_W:0] end_slot = (end_sum >= DEPTH) ? end_sum - DEPTH : end_sum;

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

  a_order :
  assert property (@(posedge clk) !rst_n || !(armed && pop && ahead == 0) || head == watch_data);

  a_kept :
  assert property (@(posedge clk) !rst_n || !armed || ahead < count);

  a_level :
  assert property (@(posedge clk) !rst_n || level == count);

  a_flags :
  assert property (@(posedge clk)
    !rst_n || (count <= DEPTH && full == (count == DEPTH) && empty == (count == 0)));

  // pointer invariant
  a_pointers :
  assert property (@(posedge clk) !rst_n || (rd_ptr < DEPTH && end_slot == wr_ptr));

  // the watched entry sits where the read pointer will reach it
  a_stored :
  assert property (@(posedge clk) !rst_n || !armed || mem[slot*WIDTH+:WIDTH] == watch_data);

  c_full :
  cover property (@(posedge clk) rst_n && armed && full);

  c_push_pop :
  cover property (@(posedge clk) rst_n && armed && ahead == 0 && push && pop && count > 1);

  c_passed_full :
  cover property (@(posedge clk) rst_n && passed && full);

endmodule

module queue_props #(
    parameter DEPTH = 2
) (
    input                   clk,
    input                   rst_n,
    input                   jq_pick,
    input                   jq_push,
    input [`FRS_DESC_W-1:0] jq_push_desc,
    input                   jq_pop,
    input                   cq_pick,
    input                   cq_push,
    input [ `FRS_CPL_W-1:0] cq_push_entry,
    input                   cq_pop
);

  localparam PTR_W = $clog2(DEPTH);

  wire                        jq_full;
  wire                        jq_empty;
  wire [     `FRS_DESC_W-1:0] jq_head;
  wire [`FRS_QUEUE_CNT_W-1:0] jq_level;
  wire                        cq_full;
  wire                        cq_empty;
  wire [      `FRS_CPL_W-1:0] cq_head;
  wire [`FRS_QUEUE_CNT_W-1:0] cq_level;

  reg                         init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  // producers and consumers look at the flags first
  always @* begin
    if (init) assume (!rst_n);
    assume (!jq_push || !jq_full);
    assume (!jq_pop || !jq_empty);
    assume (!cq_push || !cq_full);
    assume (!cq_pop || !cq_empty);
  end

  frs_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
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

  wire [DEPTH*`FRS_DESC_W-1:0] jq_mem;
  wire [ DEPTH*`FRS_CPL_W-1:0] cq_mem;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_mem
      assign jq_mem[i*`FRS_DESC_W+:`FRS_DESC_W] = u_queue.u_job_fifo.mem_reg[i];
      assign cq_mem[i*`FRS_CPL_W+:`FRS_CPL_W]   = u_queue.u_cpl_fifo.mem_reg[i];
    end
  endgenerate

  wire jq_armed;
  wire jq_passed;
  wire cq_armed;
  wire cq_passed;

  queue_watch #(
      .WIDTH(`FRS_DESC_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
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
      .mem      (jq_mem),
      .rd_ptr   (u_queue.u_job_fifo.rd_ptr_reg),
      .wr_ptr   (u_queue.u_job_fifo.wr_ptr_reg),
      .armed    (jq_armed),
      .passed   (jq_passed)
  );

  queue_watch #(
      .WIDTH(`FRS_CPL_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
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
      .mem      (cq_mem),
      .rd_ptr   (u_queue.u_cpl_fifo.rd_ptr_reg),
      .wr_ptr   (u_queue.u_cpl_fifo.wr_ptr_reg),
      .armed    (cq_armed),
      .passed   (cq_passed)
  );

endmodule
