`include "frs_defs.vh"

module frs_ntt_setup_check_chk (
    input                      clk,
    input                      rst_n,
    input                      stop,
    input                      nt_out_valid,
    input [`FRS_MUL36_LAT-1:0] nt_live,
    input                      mm_out_valid,
    input [ `FRS_MONT_LAT-1:0] mm_live
);

  localparam NT_LAT = `FRS_MUL36_LAT;
  localparam MM_LAT = `FRS_MONT_LAT;
  localparam [4:0] AGE_MAX = 5'd31;

  // cycles since the last stop cycle
  logic [4:0] stop_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_age <= AGE_MAX;
    end else if (stop) begin
      stop_age <= 5'd1;
    end else if (stop_age != AGE_MAX) begin
      stop_age <= stop_age + 5'd1;
    end
  end

  // live lines follow the multipliers
  a_nt_live :
  assert property (@(posedge clk) disable iff (!rst_n) nt_live[NT_LAT-1] |-> nt_out_valid)
  else $error("%m: live newton result without a multiplier result");

  a_mm_live :
  assert property (@(posedge clk) disable iff (!rst_n) mm_live[MM_LAT-1] |-> mm_out_valid)
  else $error("%m: live Montgomery result without a multiplier result");

  // only results issued before a stop are dropped
  a_nt_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    nt_out_valid && !nt_live[NT_LAT-1] |-> stop_age <= NT_LAT)
  else $error("%m: newton result dropped %0d cycles after a stop", stop_age);

  a_mm_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    mm_out_valid && !mm_live[MM_LAT-1] |-> stop_age <= MM_LAT)
  else $error("%m: Montgomery result dropped %0d cycles after a stop", stop_age);

endmodule

bind frs_ntt_setup_check frs_ntt_setup_check_chk u_setup_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .stop        (stop),
    .nt_out_valid(nt_out_valid),
    .nt_live     (nt_live_reg),
    .mm_out_valid(mm_out_valid),
    .mm_live     (mm_live_reg)
);
