`include "frs_defs.vh"

module tb_intt_bf;

  localparam LAT = `FRS_MONT_LAT;
  localparam ADD_LAT = 2;
  localparam LANE_LAT = ADD_LAT + LAT;
  localparam TW_LEAD = LAT - ADD_LAT;
  localparam longint unsigned R = 64'd1 << 36;
  localparam int WATCHDOG = 400000;

  import "DPI-C" function longint unsigned frs_ref_mont(
    input longint unsigned q,
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function longint unsigned frs_ref_qinv(input longint unsigned q);

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [35:0] q = '0;
  logic [35:0] qinv = '0;
  logic [35:0] ninv = '0;
  logic [35:0] last_tw = '0;
  logic        tw_valid = 1'b0;
  logic [35:0] tw_hi = '0;
  logic [35:0] tw_lo = '0;
  logic        in_valid = 1'b0;
  logic        in_last = 1'b0;
  logic [35:0] in_u = '0;
  logic [35:0] in_v = '0;
  logic        out_valid;
  logic [35:0] out_upper;
  logic [35:0] out_lower;

  always #1 clk = ~clk;

  frs_intt_bf dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .q        (q),
      .qinv     (qinv),
      .ninv     (ninv),
      .last_tw  (last_tw),
      .tw_valid (tw_valid),
      .tw_hi    (tw_hi),
      .tw_lo    (tw_lo),
      .in_valid (in_valid),
      .in_last  (in_last),
      .in_u     (in_u),
      .in_v     (in_v),
      .out_valid(out_valid),
      .out_upper(out_upper),
      .out_lower(out_lower)
  );

  typedef struct {
    longint unsigned q;
    longint unsigned u;
    longint unsigned v;
    longint unsigned hi;
    longint unsigned lo;
    bit              last;
    longint unsigned upper;
    longint unsigned lower;
    longint          cycle;
  } op_t;

  op_t             pending       [$];
  longint unsigned moduli        [$];
  longint          cycle = 0;
  int              checks = 0;
  int              errors = 0;
  int              issued = 0;
  longint unsigned modulus_value;
  longint unsigned ninv_value;
  longint unsigned last_tw_value;

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint unsigned rand_below(longint unsigned bound);
    return rand64() % bound;
  endfunction

  // small moduli, moduli near 2^18 and 2^36, and random odd values
  task automatic build_moduli();
    moduli.push_back(64'd3);
    moduli.push_back(64'd5);
    moduli.push_back((64'd1 << 18) - 1);
    moduli.push_back((64'd1 << 18) + 1);
    moduli.push_back(R - 1);
    moduli.push_back(R - 59);
    moduli.push_back((R >> 1) + 1);
    for (int k = 0; k < 6; k++) begin
      moduli.push_back((R - 1) - 2 * rand_below(64'd1 << 20));
      moduli.push_back((rand_below(R - 8) + 5) | 64'd1);
    end
  endtask

  // residues that carry into or stop at bit 18, and the ends of the range
  function automatic void edges(input longint unsigned modulus, ref longint unsigned values[$]);
    longint unsigned candidates[$];
    candidates = '{
        0,
        1,
        modulus - 1,
        modulus >> 1,
        (modulus >> 1) + 1,
        (64'd1 << 18) - 1,
        64'd1 << 18,
        R - 1,
        (R - 1) & ~((64'd1 << 18) - 1),
        rand_below(modulus)
    };
    values.delete();
    foreach (candidates[k]) begin
      values.push_back(candidates[k] % modulus);
    end
  endfunction

  function automatic op_t make_op(input longint unsigned u, input longint unsigned v,
                                  input bit last);
    longint unsigned m = modulus_value;
    op_t op;
    op.q    = m;
    op.u    = u;
    op.v    = v;
    op.hi   = rand64() & (R - 1);
    op.lo   = rand_below(m);
    op.last = last;
    if (last) begin
      op.upper = frs_ref_mont(m, u + v, ninv_value);
      op.lower = frs_ref_mont(m, u + m - v, last_tw_value);
    end else begin
      op.upper = (u + v) % m;
      op.lower = frs_ref_mont(m, u + m - v, frs_ref_mont(m, op.hi, op.lo));
    end
    return op;
  endfunction

  // one batch under one modulus: the twiddle seeds of a normal operation lead its operands by
  // TW_LEAD cycles, and the last-stage operations follow every normal one, as in frs_intt
  task automatic run_batch(ref op_t ops[$], input bit gaps);
    op_t slot[longint];
    longint position = TW_LEAD;
    longint finish;

    foreach (ops[k]) begin
      slot[position] = ops[k];
      position += (gaps && $urandom_range(3) == 0) ? $urandom_range(4, 2) : 1;
    end
    finish = position + 2;

    for (longint offset = 0; offset < finish; offset++) begin
      if (slot.exists(offset + TW_LEAD) && !slot[offset+TW_LEAD].last) begin
        tw_valid <= 1'b1;
        tw_hi    <= slot[offset+TW_LEAD].hi[35:0];
        tw_lo    <= slot[offset+TW_LEAD].lo[35:0];
      end else begin
        tw_valid <= 1'b0;
        tw_hi    <= 'x;
        tw_lo    <= 'x;
      end
      if (slot.exists(offset)) begin
        op_t op;
        op       = slot[offset];
        op.cycle = cycle;
        pending.push_back(op);
        issued++;
        in_valid <= 1'b1;
        in_last  <= op.last;
        in_u     <= op.u[35:0];
        in_v     <= op.v[35:0];
      end else begin
        in_valid <= 1'b0;
        in_last  <= 1'b0;
        in_u     <= 'x;
        in_v     <= 'x;
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;
    tw_valid <= 1'b0;
    repeat (LANE_LAT + 2) @(posedge clk);
  endtask

  // the constants change only while the lane is empty
  task automatic set_modulus(input longint unsigned modulus);
    modulus_value = modulus;
    ninv_value    = rand_below(modulus);
    last_tw_value = rand_below(modulus);
    q       <= modulus[35:0];
    qinv    <= frs_ref_qinv(modulus);
    ninv    <= ninv_value[35:0];
    last_tw <= last_tw_value[35:0];
    repeat (2) @(posedge clk);
  endtask

  // scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        $error("unexpected result %0h %0h", out_upper, out_lower);
        errors++;
      end else begin
        op_t op;
        int  latency;
        op = pending.pop_front();
        latency = int'(cycle - op.cycle) - 1;
        checks++;
        if (out_upper !== op.upper[35:0] || out_lower !== op.lower[35:0] || latency != LANE_LAT)
        begin
          errors++;
          if (errors < 20) begin
            $error("q %0h u %0h v %0h last %0b: got %0h %0h after %0d, expected %0h %0h after %0d",
                   op.q, op.u, op.v, op.last, out_upper, out_lower, latency, op.upper, op.lower,
                   LANE_LAT);
          end
        end
      end
    end
  end

  initial begin
    longint unsigned values[$];
    op_t             ops   [$];

    build_moduli();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    foreach (moduli[m]) begin
      set_modulus(moduli[m]);
      edges(moduli[m], values);

      // every pair of edge residues, back to back and then with gaps
      for (int pass = 0; pass < 2; pass++) begin
        ops.delete();
        foreach (values[a]) begin
          foreach (values[b]) begin
            ops.push_back(make_op(values[a], values[b], 1'b0));
          end
        end
        foreach (values[a]) begin
          foreach (values[b]) begin
            ops.push_back(make_op(values[a], values[b], 1'b1));
          end
        end
        run_batch(ops, pass == 1);
      end

      // random residues, and U + V equal to q
      ops.delete();
      repeat (400) begin
        automatic longint unsigned u = rand_below(moduli[m]);
        automatic longint unsigned v = rand_below(moduli[m]);
        if ($urandom_range(1)) begin
          v = (moduli[m] - u) % moduli[m];
        end
        ops.push_back(make_op(u, v, 1'b0));
      end
      repeat (100) begin
        ops.push_back(make_op(rand_below(moduli[m]), rand_below(moduli[m]), 1'b1));
      end
      run_batch(ops, 1'b1);
    end

    if (pending.size() != 0) begin
      $error("%0d results missing", pending.size());
      errors++;
    end
    $display("intt_bf: %0d butterflies, %0d moduli, latency %0d", checks, moduli.size(), LANE_LAT);
    if (errors == 0 && checks > 0 && checks == issued) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
