`include "frs_defs.vh"
`include "frs_ks_defs.vh"

module frs_ks_xform_ctrl_chk #(
    parameter LOG_N_MAX     = 16,
    parameter NUM_BF        = 8,
    parameter READ_TO_WRITE = 20
) (
    input                      clk,
    input                      rst_n,
    input                      stop,
    input                      start,
    input                      ready,
    input                      start_inv,
    input                      start_scale,
    input [`FRS_KS_LOGN_W-1:0] start_log_n,
    input                      run_reg,
    input                      issue_end,
    input                      xf_rd_en,
    input                      xf_wr_en,
    input                      mul_en,
    input                      done
);

  localparam LOGN_MAX_INT = LOG_N_MAX;
  localparam MONT_LAT = `FRS_MONT_LAT;
  localparam RING = 4;

  // every word a stage reads was written by the stage before at least N / (4 NUM_BF) groups
  // earlier, which must exceed the cycles from a group's read request to its write request
  localparam int MIN_DISTANCE = (1 << `FRS_KS_LOGN_MIN) / (4 * NUM_BF);

  initial begin
    if (MIN_DISTANCE <= READ_TO_WRITE) begin
      $error("xform_ctrl: NUM_BF %0d is too large for back-to-back stages", NUM_BF);
    end
  end

  wire accept = start && ready;

  // log N stages of N / (2 NUM_BF) groups each
  function automatic longint groups_of(input int log_n);
    return longint'(log_n) * ((longint'(1) << (log_n - 1)) / NUM_BF);
  endfunction

  a_log_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> (start_log_n >= `FRS_KS_LOGN_MIN && int'(start_log_n) <= LOGN_MAX_INT))
  else $error("xform_ctrl: log N %0d out of range", start_log_n);

  // group totals from the accepted commands
  longint accepted_groups;
  longint ends[RING];
  longint recorded[RING];
  int accepted;
  int issue_ends;
  int finished;

  longint issued;
  longint reads;
  longint muls;
  longint writes;

  logic last_scaled_inv;
  int since_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      accepted_groups <= 0;
      accepted        <= 0;
      issue_ends      <= 0;
      finished        <= 0;
      issued          <= 0;
      reads           <= 0;
      muls            <= 0;
      writes          <= 0;
      last_scaled_inv <= 1'b0;
      since_issue     <= MONT_LAT + 1;
    end else begin
      if (accept) begin
        accepted_groups     <= accepted_groups + groups_of(int'(start_log_n));
        ends[accepted%RING] <= accepted_groups + groups_of(int'(start_log_n));
        accepted            <= accepted + 1;
        last_scaled_inv     <= start_inv && start_scale;
      end
      if (issue_end) begin
        recorded[issue_ends%RING] <= issued + 1;
        issue_ends                <= issue_ends + 1;
      end
      if (done) finished <= finished + 1;
      issued <= issued + longint'(run_reg);
      reads  <= reads + longint'(xf_rd_en);
      muls   <= muls + longint'(mul_en);
      writes <= writes + longint'(xf_wr_en);
      if (run_reg) since_issue <= 1;
      else if (since_issue <= MONT_LAT) since_issue <= since_issue + 1;
    end
  end

  // a new transform waits for the last issue of the one before, and for the twiddle
  // multiplier after a scaled inverse
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    accept |-> (issued == accepted_groups) && !run_reg
               && (!last_scaled_inv || since_issue > MONT_LAT))
  else
    $error(
        "xform_ctrl: transform %0d taken with %0d of %0d groups issued, gap %0d",
        $sampled(
            accepted
        ),
        $sampled(
            issued
        ),
        $sampled(
            accepted_groups
        ),
        $sampled(
            since_issue
        )
    );

  // group count of each transform
  a_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    issue_end |-> run_reg && (issue_ends < accepted) && (issued + 1 == ends[issue_ends % RING]))
  else
    $error(
        "xform_ctrl: transform %0d ended its issue after %0d groups, expected %0d",
        $sampled(
            issue_ends
        ),
        $sampled(
            issued
        ) + 1,
        $sampled(
            ends[issue_ends%RING]
        )
    );

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || stop) run_reg |-> issued < accepted_groups)
  else $error("xform_ctrl: group %0d issued beyond the accepted transforms", $sampled(issued));

  // no stream runs ahead of the accepted work
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (reads <= accepted_groups) && (muls <= accepted_groups) && (writes <= accepted_groups))
  else
    $error(
        "xform_ctrl: %0d reads, %0d products and %0d writes for %0d groups",
        $sampled(
            reads
        ),
        $sampled(
            muls
        ),
        $sampled(
            writes
        ),
        $sampled(
            accepted_groups
        )
    );

  // done comes after the last write of its transform and before the first of the next
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    done |-> (finished < issue_ends) && (writes == recorded[finished % RING])
             && (muls >= recorded[finished % RING]) && (reads >= recorded[finished % RING]))
  else
    $error(
        "xform_ctrl: done of transform %0d after %0d writes, expected %0d",
        $sampled(
            finished
        ),
        $sampled(
            writes
        ),
        $sampled(
            recorded[finished%RING]
        )
    );

endmodule

bind frs_ks_xform_ctrl frs_ks_xform_ctrl_chk #(
    .LOG_N_MAX    (LOG_N_MAX),
    .NUM_BF       (NUM_BF),
    .READ_TO_WRITE(TAP_WRITE - TAP_READ)
) u_xform_ctrl_chk (.*);
