Known issues
============

This list holds the targets that are not met, the checks that do not pass
and the weaknesses found while the block was verified. Tests that fail for a
recorded reason are also named in ``dv/known_failures.txt``.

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
   * - In the proof of the routed whole top, ``tw_col[1:0]`` of
       ``frs_dma_rd`` are held at 0 in both designs and left out, and the
       proof of the ``frs_top`` wiring keeps ``frs_dma_rd`` and
       ``frs_garner`` open with the Garner parts as black boxes.
     - The layout removed the buffers of these two bits, which the RTL ties
       to 0 and no module reads, so they have no driver in the routed
       netlist, and neither have the two Garner inputs they fed. The proof
       checks that no instance reads a bit it leaves out
       (syn/pnr/README.rst, Dead logic).
   * - The equivalence jobs let an X of the RTL (an X constant or a default
       case arm) take any value in the reference.
     - That is the rule for such references. Six small units were also
       proved without this allowance on an earlier netlist.
   * - The Forsterite-CRT top-level tests that have a coverage twin of the
       same seed (listed at the top of ``dv/top/tests.list``) run only under
       Verilator, in two states, so an X that reaches a checked value in
       these tests is not seen.
     - Each test runs once, to save CI time (doc/verification.rst, Run time).
       Every test left in ``dv/top/tests.list``, among them the random and
       stream tests, still runs under the simulator in four states.
   * - The NTT top-level tests run under Verilator only within the three
       multi-test runs of ``dv/ntt/top/tests.list``. A difference between
       the simulators in any other test would not be seen.
     - The per-test Verilator runs were dropped to save CI time.
   * - Mutant m34 of ``frs_ntt_core`` is proved equivalent only on a cut-down
       core at LOG_N_MAX 12 and 4 lanes.
     - The load, transform, buffer, twiddle and unload units are replaced by
       free outputs that are assumed alike in both copies while their inputs
       are asserted alike. The region logic that the mutant touches does not
       depend on either parameter. A miter of the whole core did not build
       its model in eight minutes.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - Synthesis spends the spare time of each path on area, so the layout
       estimate of ``make synth`` ends within a few ps of the 80 ps setup
       margin of the constraints (+17 ps for the default build, +10 ps for
       the layout build), and a change anywhere in the text moves the latest
       path. The timing report before repair misses by up to
       0.45 ns on wide nets whose buffers are left to layout and on the
       first stage of ``frs_mul36``.
     - The default build is not laid out, so its timing after layout is not
       measured. The whole top of the layout build meets 2.60 ns at both
       corners after layout.
   * - The whole-top layouts of both blocks keep the logic behind module
       outputs that no other module reads, so that every kept module can be
       proved with all its ports.
     - 19,475 more cells in the Forsterite-CRT top and 10,543 more in the
       four-step NTT top (about 2% and 3%), by the runs with and without it.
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
   * - The gate-level test of the NTT block (``make gls-ntt``) runs only
       jobs that complete OK, with two limbs each.
     - Error, abort and queue-full paths are left to the equivalence proofs
       at gate level. The bound checkers do not run on a netlist, and the
       cells are simulated without delays.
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
   * - The coverage of the block comes from its top-level tests alone. The
       unit benches of ``dv/ntt/unit`` are not part of ``make coverage``, and
       the default arms of the state cases of ``frs_ntt_seq`` and
       ``frs_ntt_regs`` are excluded as unreachable.
     - The top-level runs reach every other line and branch. Toggle and
       expression coverage are not measured, as for Forsterite-CRT.
   * - ``frs_ntt_cover`` repeats the state encoding of ``frs_ntt_seq`` and
       reads its ``state_reg``, ``pass_reg`` and ``err_now`` by name, and the
       shape points know the three test builds by their LOG_N_MAX and
       NUM_LANES.
     - A change of those names or states, or of the builds, must be made in
       the cover module too, or the phase and shape points are sampled
       wrongly or fail to compile. A gate-level testbench of the block must
       leave the module out.
   * - The window points count beats at ``m_axi`` (AR to R, AW to B), not
       the engines' own counters.
     - A window that is full only inside an engine, with a burst in the AR
       register not yet accepted, is not counted as full.
   * - The register block, queues and sequencer have no unit bench.
     - They are tested through the top-level list only, so their mutant rows
       run the slower top-level tests.
   * - The model is cross-checked against galois up to N = 256 only, and at
       the job level at N = 2^10.
     - Larger sizes rest on the model's own full-length transform.
   * - The mixed streams leave IRQ_ENABLE clear and never have a SUBMIT
       refused. An ABORT taken before the job's first request or after its
       last response may end either way, and its stop latency is then not
       checked. The memory comparison after a failed job does not cover the
       areas of the jobs queued around it. The saturation of the cycle
       count, the wrap of the performance counters and the exact one-cycle
       delay of ``irq`` are not tested. The lists run the mixed streams
       under the simulator only.
     - Directed tests cover the interrupt, the refused SUBMIT and the early
       ABORT. A stray write into a neighbour's area is still caught by the
       monitor, which checks every write address against the running job's
       areas. ``random_stream`` keeps its earlier limits.
   * - The long list runs under the simulator only.
     - The main list runs under Verilator in its three multi-test runs,
       and the coverage runs of ``make coverage`` run under Verilator too.
       The long tests were left to the simulator to keep ``make ci`` short.
   * - The restart suite of the setup bench finds its phases by reading
       ``state_reg``, ``rev_reg``, ``slot_reg`` and ``load_reg`` of
       ``frs_ntt_setup_check`` and ``state_reg``, ``limb_reg``, ``run_reg``,
       ``count_reg`` and ``pending_reg`` of ``frs_ntt_setup_table`` by name,
       and repeats their state encodings.
     - A change of those names or states must be made in the bench too. A
       phase that is no longer reached fails the test, but a phase whose
       encoding moved to another state would be tested in the wrong place.
   * - The layout, the routed-netlist proofs, the gate-level test, the
       synthesis of the default build and the coverage figures of the block
       are of the setup RTL before the live lines of ``frs_ntt_setup``.
     - The layout build was synthesized again from the current RTL
       (``make synth-ntt-pnr``, +1 ps, 300,046 cells), the 22 jobs of
       ``make equiv-ntt-synth`` proved its netlist against the RTL (the
       longest in 96 s, on a loaded machine) and ``make reset-x-ntt``
       passed on it. ``make pnr-ntt``, ``make equiv-ntt-pnr``,
       ``make gls-ntt``, ``make synth-ntt-full``, ``make coverage`` and
       the whole ``.ci/run`` were not run again.
   * - The reset testbench shared by both blocks has run on their
       synthesized netlists only.
     - Both routed netlists passed the two benches it replaced, which
       made the same checks (Gate-level testbenches, Reset from X).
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

Key-switching engine
--------------------

The block is at version 0.1 and is not released. Every unit of its
architecture is built, its tests pass, both measured figures meet their
targets (``ks_utilization``, ``ks_setup_cycles``) and both syntheses meet
2.60 ns. The following are not done or are weak.

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - No layout, equivalence proof, gate-level test, reset test from X,
       coverage measurement or formal proof of the block's properties. Only
       the mutant proofs m74 and m84 run on its RTL.
     - Not started. The bound checkers carry the invariants in every
       simulation only.
   * - The larger jobs of ``dv/ks/top/extended.list`` (log N 13 to 15,
       L = L_MAX with K = K_MAX, a level below the key's top, long random
       streams) and the Verilator runs of the default and layout builds
       (``ks_default_verilator``, ``ks_layout_verilator``) run outside CI,
       in ``make test-ks-extended`` and ``make test-extra``.
     - They take too long for CI's time on two cores. CI runs the smallest
       build under Verilator (``ks_small_verilator``: smoke, bad_jobs, irq)
       and log N 16 under the simulator.
   * - Mutant m79 (``frs_ks_bconv_plan``) is waived with an argument
       (``dv/mutants/waivers.tsv``), not proved.
     - A proof needs invariants that tie the planner's counters to the
       loader and the issue stage of the conversion unit.
   * - Both syntheses build the units in place (Tools, Synthesis). Built
       apart, the units missed the clock by up to 83 ps.
     - The layout and the sign-off of the block will have to follow the
       same choice. The timing report before repair shows -621 ps on the
       beat-issue path of the conversion unit, which fans out to every tile
       macro.
   * - At log N 12 and 13, unloading a raised limb at two coefficients a
       cycle and loading the next do not fit in one transform at 0.75 read
       beats a cycle, so the lanes wait.
     - No target is set at those sizes. The budget job at log N 16 meets
       its target.
   * - The write engine's rate is capped by its 8 outstanding bursts at
       about 128 / (B latency + 20) beats a cycle, 0.58 at 200 cycles of B
       latency (``ks_dma_wr_perf_slow_b``, 0.5792).
     - The measured figures are defined with B responses 1 to 40 cycles
       after the last W beat.
   * - The setup bench reads two internal signals of the unit: the item
       phase, to place a stop in phases 3 to 5, and the ring's step and kind,
       to count the PSI and SPOW products of each job. The per-step cycle
       report of ``ks_utilization`` reads the sequencer's step.
     - No port event marks those phases or counts. A rework of the ring's
       internals must update the bench. The step report checks nothing.
   * - The memory model answers every write with one ID, so B responses
       return in issue order. Under the measured figures' conditions a
       response can come more than 40 cycles after its last W beat when it
       waits behind an earlier one.
     - AXI requires this order for one ID. The clients' responses still
       interleave in varied order (``ks_b_latency``).
   * - After a failed or aborted job with IRQ_ENABLE clear, the top-level
       monitor takes the first access in the next job's areas as the start
       of that job.
     - A stray read of the stopped job into the next job's areas would be
       counted as that job's traffic. A stray write still fails the check.
   * - The top-level tests wait for each completion up to the test's cycle
       limit (3M cycles by default, up to 60M in the long and extended
       lists), not a limit of the job's size.
     - A hang in a long test runs to that limit, which can take most of an
       hour for the longest streams outside CI.
   * - The 16-cycle bound on requests after an event and the 8-cycle take
       bound are measured from the port events by the top-level monitor
       only. The bound checkers measure from ``stop``, and the sequencer's
       checker lets ``stop`` follow a failure one cycle late.
     - Every top-level abort and error test reports the bound it measured
       (1 to 2 cycles).
   * - The meet tests find the cycle of a job's events in a first run with a
       steady memory and present the second request over a window of five
       or six cycles. An ABORT meeting a B error is not tested, only one
       meeting an R error.
     - Each fails unless the boundary cycles are hit, so a change of timing
       fails loudly.
   * - The conversion unit's checker assumes that tiles fill in command
       order and that at most 16 commands are outstanding, and does not
       check either.
     - Both hold in the RTL as read. A change of the fetch order must
       update the checker.
   * - The buffer sizes of the bus engines are parameters that no
       elaboration check holds to their minimum.
     - ``frs_ks_top`` keeps the defaults.
   * - INPUT_RANGE at a limb's own modulus in the key catches a compare
       against a wrong, larger modulus only where the job holds a small
       special prime, so not on the smallest build (K = 1).
     - The layout and default builds run those cases.
   * - No test runs a job on a composite modulus that passes every
       parameter check (for example p_0 = 12289 · 40961 with K = 1).
     - The composite cases of the tests all fail the INVERSE check. The
       N^-1 that such a job needs is the exact q - (q - 1)/N, checked
       against the reference for prime moduli only.
   * - The run of ``.ci/run`` on two cores (5,543 s, 92.4 minutes, against
       the limit of 100) was made on a tree a few commits before the final
       one, with the other six cores busy, and its ``make mutants`` failed on
       runs without a verdict, which a later commit of the simulator front
       end fixed. The final tree ran on eight idle cores only (1,675 s).
     - The later commits add about 80 s of CPU time and remove more. The
       margin on two cores is under 8 minutes, and the Verilator model
       builds of the coverage runs (about 2,300 s of CPU time there) are the
       largest single item left.
   * - ``frs_ks_top.v`` is 689 lines, almost all port maps.
     - It holds no logic beyond the reset gating of the memory handshakes.
