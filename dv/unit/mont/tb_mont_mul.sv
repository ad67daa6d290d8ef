`include "frs_defs.vh"

module tb_mont_mul;

  parameter A_W = 38;
  // 1 as in the Garner lanes: m q over one more stage
  parameter MQ_SPLIT = 0;

  localparam TAG_W = 16;
  localparam LAT = `FRS_MONT_LAT + MQ_SPLIT;
  localparam longint unsigned R = 64'd1 << 36;
  localparam longint unsigned A_MAX = (64'd1 << A_W) - 1;
  localparam int WATCHDOG = 200000;

  import "DPI-C" function longint unsigned frs_ref_mont(
    input longint unsigned q,
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function longint unsigned frs_ref_qinv(input longint unsigned q);

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  logic [  A_W-1:0] in_a = '0;
  logic [     35:0] in_b = '0;
  logic [     35:0] in_q = '0;
  logic [     35:0] in_qinv = '0;
  logic [TAG_W-1:0] in_tag = '0;
  logic             out_valid;
  logic [     35:0] out_p;
  logic [TAG_W-1:0] out_tag;

  always #1 clk = ~clk;

  frs_mont_mul #(
      .A_W     (A_W),
      .TAG_W   (TAG_W),
      .MQ_SPLIT(MQ_SPLIT)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (in_a),
      .in_b     (in_b),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_p    (out_p),
      .out_tag  (out_tag)
  );

  typedef struct {
    longint unsigned q;
    longint unsigned a;
    longint unsigned b;
    longint unsigned expected;
    logic [TAG_W-1:0] tag;
    longint cycle;
  } op_t;

  op_t             pending            [$];
  longint unsigned moduli             [$];
  longint          cycle = 0;
  int              checks = 0;
  int              errors = 0;
  int              issued = 0;
  int              first_latency = -1;

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint unsigned rand_below(longint unsigned bound);
    return rand64() % bound;
  endfunction

  // moduli: small, near 2^18, near 2^36 and random odd values
  task automatic build_moduli();
    moduli.push_back(64'd3);
    moduli.push_back(64'd5);
    moduli.push_back((64'd1 << 18) + 1);
    moduli.push_back((64'd1 << 18) - 1);
    moduli.push_back((64'd1 << 18) + 3);
    moduli.push_back(R - 1);
    moduli.push_back(R - 3);
    moduli.push_back(R - 59);
    moduli.push_back((R >> 1) + 1);
    for (int k = 0; k < 8; k++) begin
      moduli.push_back((R - 1) - 2 * rand_below(64'd1 << 20));
      moduli.push_back((64'd1 << 18) + 2 * rand_below(64'd1 << 10) + 1);
      moduli.push_back((rand_below(R - 8) + 5) | 64'd1);
    end
  endtask

  task automatic issue(input longint unsigned q, input longint unsigned a,
                       input longint unsigned b);
    op_t op;
    op.q        = q;
    op.a        = a;
    op.b        = b;
    op.expected = frs_ref_mont(q, a, b);
    op.tag      = issued[TAG_W-1:0];
    op.cycle    = cycle;
    pending.push_back(op);
    in_valid <= 1'b1;
    in_a     <= a[A_W-1:0];
    in_b     <= b[35:0];
    in_q     <= q[35:0];
    in_qinv  <= frs_ref_qinv(q);
    in_tag   <= op.tag;
    issued++;
    @(posedge clk);
  endtask

  task automatic idle(input int cycles);
    in_valid <= 1'b0;
    in_a     <= 'x;
    in_b     <= 'x;
    in_tag   <= 'x;
    repeat (cycles) @(posedge clk);
  endtask

  // scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        $error("unexpected result %0h", out_p);
        errors++;
      end else begin
        op_t op;
        int  latency;
        op = pending.pop_front();
        latency = int'(cycle - op.cycle) - 1;
        if (first_latency < 0) begin
          first_latency = latency;
        end
        checks++;
        if (out_p !== op.expected[35:0] || out_tag !== op.tag || latency != LAT) begin
          errors++;
          if (errors < 20) begin
            $error(
                "q %0h a %0h b %0h: got %0h tag %0h after %0d cycles, expected %0h tag %0h after %0d",
                op.q, op.a, op.b, out_p, out_tag, latency, op.expected, op.tag, LAT);
          end
        end
      end
    end
  end

  initial begin
    longint unsigned a_edges[$];
    longint unsigned q;

    build_moduli();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // edge operands, issued back to back
    foreach (moduli[m]) begin
      q = moduli[m];
      a_edges = '{0, 1, q - 1, q, 2 * q - 1, R - 1, A_MAX, A_MAX - 1};
      if (A_W > 36) begin
        a_edges.push_back(2 * R - 1);
      end
      if (A_W > 37) begin
        a_edges.push_back(4 * R - 1);
        a_edges.push_back(3 * R + 5);
      end
      foreach (a_edges[k]) begin
        automatic longint unsigned a = a_edges[k] & A_MAX;
        issue(q, a, 0);
        issue(q, a, 1);
        issue(q, a, q - 1);
        issue(q, a, q >> 1);
        issue(q, a, rand_below(q));
      end
    end

    // random operands with a new modulus on every cycle
    repeat (30000) begin
      q = moduli[$urandom_range(moduli.size()-1)];
      issue(q, rand64() & A_MAX, rand_below(q));
    end

    // random gaps
    repeat (3000) begin
      q = moduli[$urandom_range(moduli.size()-1)];
      if ($urandom_range(1)) begin
        issue(q, rand64() & A_MAX, rand_below(q));
      end else begin
        idle($urandom_range(3, 1));
      end
    end

    idle(LAT + 4);
    if (pending.size() != 0) begin
      $error("%0d results missing", pending.size());
      errors++;
    end
    $display("mont_mul A_W %0d: %0d operations, %0d moduli, latency %0d", A_W, checks,
             moduli.size(), first_latency);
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
