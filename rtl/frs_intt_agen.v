`include "frs_defs.vh"

module frs_intt_agen #(
    parameter LOG_N_MAX = 16,
    parameter NUM_BF    = 8
) (
    input  [             `FRS_LOGN_W-1:0] stage,
    input  [LOG_N_MAX-2-$clog2(NUM_BF):0] group,
    output [      2*NUM_BF*LOG_N_MAX-1:0] addr
);

  localparam LANE_LOG = $clog2(NUM_BF);

  wire [LOG_N_MAX-1:0] low_mask = ({{(LOG_N_MAX - 1) {1'b0}}, 1'b1} << stage) - 1'b1;
  wire [LOG_N_MAX-1:0] span = {{(LOG_N_MAX - 1) {1'b0}}, 1'b1} << stage;

  // butterfly b of a stage of distance 2^s reads the words b with a 0 and a 1 inserted at bit s
  genvar lane;

  generate
    for (lane = 0; lane < NUM_BF; lane = lane + 1) begin : g_lane
      localparam [LANE_LOG-1:0] LANE_ID = lane;

      wire [LOG_N_MAX-1:0] index = {1'b0, group, LANE_ID};
      wire [LOG_N_MAX-1:0] addr_u = ((index & ~low_mask) << 1) | (index & low_mask);

      assign addr[(2*lane)*LOG_N_MAX+:LOG_N_MAX]   = addr_u;
      assign addr[(2*lane+1)*LOG_N_MAX+:LOG_N_MAX] = addr_u | span;
    end
  endgenerate

endmodule
