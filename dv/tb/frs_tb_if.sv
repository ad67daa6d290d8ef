interface frs_tb_if (
  input logic clk
);
  logic rst_n = 1'b0;
  logic irq;
  longint unsigned cycle;
  longint unsigned max_cycles = 64'd3_000_000;

  // bursts in flight when irq last rose
  int unsigned irq_rise_reads;
  int unsigned irq_rise_writes;
  longint unsigned irq_rise_cycle;

  always @(posedge clk)
    cycle <= cycle + 1;
endinterface
