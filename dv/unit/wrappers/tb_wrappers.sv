`timescale 1ns / 1ps

module tb_wrappers #(
    parameter RAM_W        = 100,
    parameter RAM_D        = 300,
    parameter RAM_AW       = 10,
    parameter MACRO_DEPTH  = 128,
    parameter MACRO_COUNT  = 6
);

  localparam FIFO_W = 20;
  localparam FIFO_D = 5;
  localparam RAM_SPAN = 1 << RAM_AW;
  localparam CYCLES = 20000;
  localparam PAST_CYCLES = 4000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer checks = 0;
  integer errors = 0;

  // fifo under test
  reg                 push;
  reg  [FIFO_W-1:0]   push_data;
  wire                full;
  reg                 pop;
  wire [FIFO_W-1:0]   pop_data;
  wire                empty;
  wire [2:0]          level;

  frs_fifo #(
    .WIDTH(FIFO_W),
    .DEPTH(FIFO_D),
    .CNT_W(3)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .level    (level)
  );

  // ram under test
  reg                 wr_en;
  reg  [RAM_AW-1:0]   wr_addr;
  reg  [RAM_W-1:0]    wr_data;
  reg                 rd_en;
  reg  [RAM_AW-1:0]   rd_addr;
  wire [RAM_W-1:0]    rd_data;

  frs_ram_1r1w #(
    .WIDTH (RAM_W),
    .DEPTH (RAM_D),
    .ADDR_W(RAM_AW)
  ) u_ram (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  // reference state
  reg [FIFO_W-1:0] queue[$];
  reg [RAM_W-1:0] ram_ref[0:RAM_D-1];
  reg [RAM_D-1:0] ram_known;
  reg [RAM_W-1:0] expect_data;
  reg expect_valid;
  reg expect_known;

  function automatic [RAM_W-1:0] random_word();
    reg [RAM_W-1:0] value;
    integer k;
    for (k = 0; k < RAM_W; k = k + 32) value[k+:32] = $urandom;
    return value;
  endfunction

  task automatic check(input bit ok, input string what);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      $error("%s", what);
    end
  endtask

  integer cycle;
  reg [FIFO_W-1:0] head;
  reg past_depth;
  integer past_reads = 0;
  integer past_writes = 0;

  initial begin
    push = 0;
    pop = 0;
    push_data = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = 0;
    rd_addr = 0;
    wr_data = 0;
    ram_known = 0;
    expect_valid = 0;
    expect_known = 0;
    past_depth = 0;
`ifdef FRS_MACROS
    // macro shape and count chosen by the wrapper
    check(u_ram.g_macro.u_macro.MACRO_DEPTH == MACRO_DEPTH, $sformatf(
          "macro depth %0d, expected %0d", u_ram.g_macro.u_macro.MACRO_DEPTH, MACRO_DEPTH));
    check(u_ram.g_macro.u_macro.ROWS * u_ram.g_macro.u_macro.COLS == MACRO_COUNT, $sformatf(
          "%0d macros, expected %0d",
          u_ram.g_macro.u_macro.ROWS * u_ram.g_macro.u_macro.COLS,
          MACRO_COUNT
          ));
`endif
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.1;

    for (cycle = 0; cycle < CYCLES + PAST_CYCLES; cycle = cycle + 1) begin
      // the last phase drives the whole address range, where a read past the
      // depth leaves rd_data unchanged and a write there is dropped, so the
      // checker's range assertions are switched off for it
      if (cycle == CYCLES) begin
        $assertoff(0, u_ram.u_ram_chk.a_write_range);
        $assertoff(0, u_ram.u_ram_chk.a_read_range);
        past_depth = 1'b1;
      end

      // sample outputs of the previous edge
      check(empty == (queue.size() == 0), "fifo empty flag");
      check(full == (queue.size() == FIFO_D), "fifo full flag");
      check(level == queue.size(), $sformatf("fifo level %0d vs %0d at cycle %0d", level, queue.size(), cycle));
      if (queue.size() != 0) check(pop_data == queue[0], "fifo head data");
      if (expect_valid && expect_known) check(rd_data == expect_data, "ram read data");

      // drive the next cycle
      pop = ($urandom % 3) != 0 && queue.size() != 0;
      push = ($urandom % 3) != 0 && (queue.size() < FIFO_D || pop);
      push_data = $urandom;
      wr_en = $urandom % 2;
      wr_addr = $urandom % (past_depth ? RAM_SPAN : RAM_D);
      wr_data = random_word();
      rd_en = $urandom % 2;
      rd_addr = $urandom % (past_depth ? RAM_SPAN : RAM_D);
      if (rd_en && wr_en && rd_addr == wr_addr) rd_addr = rd_addr ^ 1'b1;
      if (rd_en && rd_addr >= RAM_D) past_reads = past_reads + 1;
      if (wr_en && wr_addr >= RAM_D) past_writes = past_writes + 1;

      @(posedge clk);
      #0.1;
      if (pop) head = queue.pop_front();
      if (push) queue.push_back(push_data);
      if (rd_en && rd_addr < RAM_D) begin
        expect_valid = 1;
        expect_known = ram_known[rd_addr];
        expect_data = ram_ref[rd_addr];
      end
      if (wr_en && wr_addr < RAM_D) begin
        ram_ref[wr_addr] = wr_data;
        ram_known[wr_addr] = 1'b1;
      end
      push = 0;
      pop = 0;
      wr_en = 0;
      rd_en = 0;
    end

    check(past_reads > 100 && past_writes > 100, "too few accesses past the depth");
    if (errors == 0 && checks > 0) begin
      $display("checks: %0d, reads past the depth: %0d, writes: %0d", checks, past_reads,
               past_writes);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #((CYCLES + PAST_CYCLES) * 4 + 1000);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
