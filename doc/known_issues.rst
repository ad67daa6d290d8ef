Known issues
============

This list holds the features not yet built, the targets not yet measured and
the weaknesses found while the block was verified. Tests that fail for a
recorded reason are also named in ``dv/known_failures.txt``.

Not yet built
-------------

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - Full-size synthesis (``make synth``), layout at LOG_N_MAX 12 and
       L_MAX 6 (``make pnr``), equivalence of the netlists and the gate-level
       test
     - No make target exists yet, so the 384 MHz clock, the hold and setup
       slack at both corners and the area have not been measured by the
       project. Trial synthesis of single units outside the project showed
       paths within about 0.2 ns of the 2.60 ns period, some on the negative
       side: the first stage and the final 36-bit add of ``frs_mul36``, the
       R^2 doubling loop of ``frs_derive_limb`` (a 37-bit subtract and select
       that feeds itself) and the 3q subtraction of ``frs_mont_mul`` after
       registers were merged across lanes. These are estimates, not results.
   * - Formal proofs
     - No ``formal`` target yet.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1

   * - Gap
     - Reason
   * - No top-level test runs a job with logN 13, 14 or 15, so
       ``make coverage`` fails on three of its cover points.
     - The directed tests use logN 10 to 12 and 16, and the random tests
       logN 10 and 11.
   * - ``bus_errors`` fails on the build with L_MAX 2
       (``cov_n10_l2_bus_errors``).
     - It injects a gather-read DECERR in limb 2, which that build never
       reads, so the job ends OK.
   * - ``slots_const_ram`` fails under Verilator with seed 4
       (``cov_slots_const_ram``).
     - The bench requires at least 500 random reads of the constant RAM and
       that seed gives 499. The check is on the amount of stimulus, and the
       test passes under the default simulator.
   * - The wrap of a slot generation at 2^16 and the saturation of the
       completion cycle count are not tested at the top level.
     - They take tens of millions of cycles there. The generation wrap is
       tested on ``frs_slots`` alone (``slots_generation_wrap``).
   * - The priority of two errors, or an error and an abort, in the same
       cycle is tested only on the sequencer alone (``seq_err``).
     - The top-level memory model cannot line up two such events in one
       cycle on demand.
   * - A reset while an AXI4-Lite transaction is in flight is tested only on
       the register block (``regs_random``).
     - The top-level reset test resets during AXI4 traffic.
   * - The Garner digit checker asserts every digit below its modulus, so it
       also fires when an out-of-range word in limb 0 reaches Garner before
       the job stops. Its parameter ``CHECK_INPUT`` turns that check off.
     - The design reports INPUT_RANGE correctly in that case. The check is
       stricter than the interface requires.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - Arrays whose depth is not a power of two (constant RAMs, shadows and
       the job-local buses indexed by a level) can be read past their end by
       an address that the control logic never produces. Synthesis warns
       about each (SV-276 in ``make elab``).
     - No effect on results. A read past the end gives X in simulation and an
       undefined value in a netlist.
   * - The seed build at LOG_N_MAX 16 takes 572 cycles against the shortest
       limb transform of 667 cycles (N = 2^10, NUM_BF 8).
     - A margin of 95 cycles. A longer build would stall the next transform.
   * - Each of the 17 Montgomery multipliers of the default transform engine
       carries q and 3q through its pipeline, and the seed tables are
       replicated per lane.
     - Area only.
   * - Reconstruction at N = 2^10 and L = 24 takes 23.1 cycles per
       coefficient against the limit of 24.
     - A margin of 4%, with 200-cycle read latency.
