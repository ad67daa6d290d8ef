`include "frs_defs.vh"

module frs_derive_chk #(
    parameter LOG_N_MAX = 16,
    parameter L_MAX     = 24,
    parameter BOUND     = 12500
) (
    input                                    clk,
    input                                    rst_n,
    input                                    dv_start,
    input [                  `FRS_LVL_W-1:0] dv_lvl,
    input                                    dv_busy,
    input                                    dv_sh_rd_en,
    input [                  `FRS_LVL_W-1:0] dv_sh_rd_limb,
    input                                    dv_cw_en,
    input [$clog2(`FRS_CR_DEPTH(L_MAX))-1:0] dv_cw_addr,
    input                                    dv_cr_en,
    input                                    dv_done,
    input                                    dv_ok,
    input [                 `FRS_FAIL_W-1:0] dv_fail_code,
    input [                  `FRS_LVL_W-1:0] dv_fail_limb
);

  localparam DEPTH = `FRS_CR_DEPTH(L_MAX);

  logic                         running;
  int unsigned                  age;
  logic        [`FRS_LVL_W-1:0] lvl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      age     <= 0;
      lvl     <= '0;
    end else if (dv_start) begin
      running <= 1'b1;
      age     <= 0;
      lvl     <= dv_lvl;
    end else if (dv_done) begin
      running <= 1'b0;
    end else if (running) begin
      age <= age + 1;
    end
  end

  // start and done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dv_start |-> !dv_busy && !running)
  else $error("derive: dv_start while busy");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) dv_start |=> dv_busy)
  else $error("derive: not busy after dv_start");

  a_busy_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> dv_busy)
  else $error("derive: busy dropped before dv_done");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) dv_done |-> running)
  else $error("derive: dv_done without a dv_start");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dv_done |=> !dv_done && !dv_busy)
  else $error("derive: dv_done longer than a cycle, or busy after it");

  // a quarter of the commit bound, so that four commits written back to back all meet it
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> age < BOUND)
  else $error("derive: running for %0d cycles", age);

  // result
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_done |-> (dv_ok == (dv_fail_code == `FRS_FAIL_NONE))
             && (dv_fail_code <= `FRS_FAIL_INVERSE))
  else $error("derive: ok %0d with code %0d", dv_ok, dv_fail_code);

  a_fail_limb :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_done && dv_fail_code > `FRS_FAIL_LEVEL |-> dv_fail_limb < lvl)
  else $error("derive: failure at limb %0d of %0d", dv_fail_limb, lvl);

  a_range_limb :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_done && dv_fail_code inside {`FRS_FAIL_LOGN, `FRS_FAIL_LEVEL} |-> dv_fail_limb == '0)
  else $error("derive: range failure at limb %0d", dv_fail_limb);

  // ports
  a_shadow_limb :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_sh_rd_en |-> running && dv_sh_rd_limb < lvl && dv_sh_rd_limb < L_MAX)
  else $error("derive: shadow read of limb %0d", dv_sh_rd_limb);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) dv_cw_en |-> running && dv_cw_addr < DEPTH)
  else $error("derive: constant write at %0d", dv_cw_addr);

  a_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dv_cr_en)
  else $error("derive: constant read, the engine keeps its own copies");

endmodule

bind frs_derive frs_derive_chk #(
    .LOG_N_MAX(LOG_N_MAX),
    .L_MAX    (L_MAX)
) u_derive_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dv_start     (dv_start),
    .dv_lvl       (dv_lvl),
    .dv_busy      (dv_busy),
    .dv_sh_rd_en  (dv_sh_rd_en),
    .dv_sh_rd_limb(dv_sh_rd_limb),
    .dv_cw_en     (dv_cw_en),
    .dv_cw_addr   (dv_cw_addr),
    .dv_cr_en     (dv_cr_en),
    .dv_done      (dv_done),
    .dv_ok        (dv_ok),
    .dv_fail_code (dv_fail_code),
    .dv_fail_limb (dv_fail_limb)
);
