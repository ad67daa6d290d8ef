Known issues
============

This list holds the targets that are not met, the checks that do not pass
and the weaknesses found while the block was verified. Tests that fail for a
recorded reason are also named in ``dv/known_failures.txt``.

Unmet targets and failing checks
--------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - The whole top of the final RTL has not been laid out, so the proof of
       its routed netlist (``make equiv-pnr``) and the gate-level test and
       the reset test on it (``make gls``, ``make reset-x``) have no result,
       and ``make pnr`` and ``make signoff`` are not shown to pass.
     - ``make pnr-top`` was started with the parts of ``frs_intt`` and
       ``frs_garner`` kept as modules, once on the RTL before the Garner
       issue order change and once on the final RTL, on an 8-core machine
       with a load of up to 65. The first run was stopped in clock tree
       synthesis after 47 minutes so that the final RTL could be laid out,
       and the second in floorplanning after 15 minutes, when it could no
       longer finish in the time left. The routed proof and the gate-level
       targets have therefore never run on a routed netlist with the parts
       kept. The gate-level test and the reset test pass on the synthesized
       netlist of the final RTL (``make gls reset-x
       GLS_NETLIST=build/synth/pnr/frs_top.v``). The whole top of the RTL before the
       Garner change, with both units flat, routed and met 2.60 ns at both
       corners.
   * - ``frs_intt`` laid out on its own, with its parts kept as modules,
       misses setup at WC by 5.6 ps (total -9.7 ps), from the input
       ``ld_addr`` to a write data register of the polynomial buffer.
     - The path starts at an input with the unit port budget of 40% of the
       period. In the whole top, where the same path has its real source,
       every path meets. ``make pnr-report`` fails on this unit. The units are
       still laid out on their own until the routed whole top is proved.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1

   * - Gap
     - Reason
   * - The INVERSE failure of the Newton multiply-back in ``frs_derive_limb``
       is never simulated.
     - No commit can make that check fail (microarchitecture, Derivation
       engine), so its two lines are excluded from ``make coverage``. A fault
       in the path that reports it would not be seen by any test.
   * - ``.ci/run`` on a clean clone with an empty HOME took 2,659 s (44.3
       minutes) for both blocks on an otherwise idle 8-core machine, against
       the aim of half an hour. The share of Forsterite-CRT alone was not
       timed.
     - The simulation lane sets the time: ``make test-sims`` took 2,033 s
       and ``make coverage`` 583 s (doc/verification.rst, Run time). The
       longest item is the build of Forsterite-CRT's default top-level
       Verilator model with coverage, whose largest C++ file is compiled by
       one process, followed by ``recon_lanes_verilator`` on that model.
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
   * - The stream test checks lock counts exactly only while both queues are
       held full or the block is idle, and between those points against
       bounds. Composite moduli are left out of its random stimulus.
     - A lock read races admissions and completions that the testbench
       cannot order. Composite moduli are covered by ``stream_composite``.
   * - The formal proofs of ``make formal`` cut the datapath and the bus
       engines out of the control proof, so that an admitted job eventually
       completes is not proved. The write engine proof assumes the AXI rule
       that B follows the last W beat.
     - The datapath is too large for the proof engines. Completion of every
       job is checked in every simulation by ``frs_top_chk``.
   * - The equivalence jobs let an X of the RTL (an X constant or a default
       case arm) take any value in the reference.
     - That is the rule for such references. Six small units were also
       proved without this allowance on an earlier netlist.
   * - Mutant m34 of ``frs_ntt_core`` (reset value of ``started_bit_reg``)
       survives and is not proved equivalent, so the rows of ntt_core do not
       run in ``make mutants``.
     - The bit is read only while the region is busy, and the load start
       that makes it busy clears the bit, so no test can kill it. The proof
       at ``frs_ntt_core`` did not finish in the time available.
   * - Mutant m49 of ``frs_ntt_dma_rd`` survives, so the rows of ntt_dma do not
       run in ``make mutants``.
     - A beat taken under ``stop`` enters the first stage and is dropped at
       the second, which delays ``rd_idle`` by one cycle. No unit test checks
       the cycle in which ``rd_idle`` rises after a stop.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - Synthesis spends the spare time of each path on area, so the layout
       estimate of ``make synth`` ends within a few ps of the 80 ps setup
       margin of the constraints (+17 ps for the default build, +9 ps for
       the layout build), and a change anywhere in the text moves the latest
       path. The timing report before repair misses by up to
       0.45 ns on wide nets whose buffers are left to layout and on the
       first stage of ``frs_mul36``.
     - The default build is not laid out, so its timing after layout is not
       measured. The whole top of the layout build meets 2.60 ns at both
       corners after layout.
   * - The last step of each Garner tile from L = 3 on follows the step
       whose running value it reads, and waits 3 cycles for the distance of
       19 cycles (2 spare). No step of the tile is left to put between them.
     - 3 cycles per tile. The next tile's copy could fill the gap but is not
       issued before the tile ends. The distance and the issue order are
       checked in simulation by ``frs_garner_chk``, not proved.
   * - The seed build at LOG_N_MAX 16 takes 572 cycles against the shortest
       limb transform of 667 cycles (N = 2^10, NUM_BF 8).
     - A margin of 95 cycles. A longer build would stall the next transform.
   * - Each of the 17 Montgomery multipliers of the default transform engine
       carries q and 3q through its pipeline, and the seed tables are
       replicated per lane.
     - Area only.
   * - Reconstruction at N = 2^10 and L = 24 takes 23.16 cycles per
       coefficient against the limit of 24 (``recon_rate_n10``).
     - A margin of 3.5%, with 200-cycle read latency.
   * - The twiddle seed tables are the largest arrays left in flip-flops
       (32 tables of 64 by 36 bits at the layout build, 73,728 bits).
     - Each lane reads its own address in the same cycle, so the copies
       cannot share a word. The job and completion queues and the unload
       buffer (16 by 166, 16 by 77 and 8 by 144 bits) are read without a
       clock edge and stay in flip-flops too.

Four-step NTT block
-------------------

The block meets its throughput target (``ntt_rate_forward``,
``ntt_rate_inverse``) and every test of its lists passes. The following are
not done or are weak.

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - The block is not laid out and its netlists are not checked for
       equivalence, and it has no gate-level or reset test from X.
     - Only synthesis has run (``make synth-ntt``). Layout, equivalence and
       the gate-level checks of the layout build (LOG_N_MAX 13, NUM_LANES 4)
       are still to be set up.
   * - Line and branch coverage of the block's RTL is not measured.
     - The core bench's two Verilator tests reach every line of the core's
       own files, and the setup bench every line of the setup unit, in runs
       that are not part of ``make coverage``.
   * - The ``ntt_dma_rd`` harness (read window and stop drain of the read
       engine) is not proved and stays out of ``make formal``. At 16 lanes
       (64 tags) the induction step at depth 3 gave no answer with Bitwuzla
       within 150 s or with Yices within 13 minutes, and abc pdr had not
       converged after 900 s. The invariant ``a_tags`` sums the lengths of
       every queued tag, which the solvers do not handle at this depth. The
       4-lane build is no smaller, because it holds 256 tags.
     - The same properties are asserted by ``frs_ntt_dma_rd_chk`` in every
       simulation.
   * - The cover task of ``ntt_region`` does not reach ``c_two_loading``
       within its 600 s time-out (depth 55 of 60 checked), so it is not in
       ``make formal``.
     - The proof task of ``ntt_region`` runs in ``make formal``. That its
       assumptions leave the cover reachable is not shown.
   * - The proofs cut the datapath. That an accepted job eventually
       completes is proved only from the point where every unit is idle
       under ``stop``. The drain of the core and of setup, the next-limb rule
       and the job barrier have no proof.
     - The transform, twiddle, unload and setup units are too large for the
       proof engines. These rules are checked by the bound checkers in every
       simulation.
   * - The register block, queues and sequencer have no unit bench.
     - They are tested through the top-level list only, so their mutant rows
       run the slower top-level tests.
   * - The model is cross-checked against galois up to N = 256 only, and at
       the job level at N = 2^10.
     - Larger sizes rest on the model's own full-length transform.
   * - The random streams inject bus errors only with the job queue drained,
       and no aborts or out-of-range words, and stay at logN up to 12 (14 in
       the long list) and L up to 4. The job barrier is checked only by the
       chain test. The saturation of the cycle count, the wrap of the
       performance counters and the exact one-cycle delay of ``irq`` are not
       tested.
     - Directed tests cover each error, abort and queue case on its own.
   * - The long list runs under the simulator only.
     - Every test of the main list also runs under Verilator. The long
       tests were left to the simulator to keep ``make ci`` short.
   * - The stop drain counter of ``frs_ntt_setup`` (24 cycles) is not
       exercised by any test.
     - A planted removal of it was not caught, because results left in the
       multipliers cannot reach a new job at the spacing that the sequencer
       allows.
   * - The corner turn of the unload path holds 2 + ceil(29 / tile cycles)
       tiles (3 at 16 lanes, 27 kbit) where the plan budgeted two (18 kbit).
     - Two tiles cannot keep one beat a cycle, because a tile's last factor
       product arrives 27 cycles after its request (doc/ntt_architecture.rst,
       frs_ntt_unload).
   * - At logN 10 to 13 a batch of n = 32 or 64 waits between its stages,
       and at 4 lanes pass 2 reads about 0.32 beats a cycle
       (``ntt_layout_read_rate``), limited by the lanes and not by the read
       window.
     - No throughput is required at these sizes. The target at N = 2^17 is
       met with about 7% to spare.
   * - The write engine relies on the core ending every segment with
       ``wr_last`` on its last beat.
     - The bound checker flags a misplaced ``wr_last``. The engine does not
       recover from one.
