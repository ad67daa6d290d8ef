`include "frs_defs.vh"

module frs_ntt_setup_table_chk (
    input                     clk,
    input                     rst_n,
    input                     stop,
    input                     side_out_valid,
    input [`FRS_MONT_LAT-1:0] side_live,
    input                     chain_out_valid,
    input [`FRS_MONT_LAT-1:0] chain_live
);

  localparam LAT = `FRS_MONT_LAT;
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
  a_side_live :
  assert property (@(posedge clk) disable iff (!rst_n) side_live[LAT-1] |-> side_out_valid)
  else $error("%m: live side result without a multiplier result");

  a_chain_live :
  assert property (@(posedge clk) disable iff (!rst_n) chain_live[LAT-1] |-> chain_out_valid)
  else $error("%m: live chain result without a multiplier result");

  // only results issued before a stop are dropped
  a_side_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    side_out_valid && !side_live[LAT-1] |-> stop_age <= LAT)
  else $error("%m: side result dropped %0d cycles after a stop", stop_age);

  a_chain_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    chain_out_valid && !chain_live[LAT-1] |-> stop_age <= LAT)
  else $error("%m: chain result dropped %0d cycles after a stop", stop_age);

endmodule

bind frs_ntt_setup_table frs_ntt_setup_table_chk u_setup_table_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stop           (stop),
    .side_out_valid (side_out_valid),
    .side_live      (side_live_reg),
    .chain_out_valid(chain_out_valid),
    .chain_live     (chain_live_reg)
);
