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
   * - The layout build misses 2.60 ns by 30 ps in synthesis (``make
       synth-pnr``), on the add of U + V - q in the butterfly of
       ``frs_intt``.
     - The figure is the layout estimate of synthesis with the 80 ps setup
       uncertainty of the constraints, so the path has 50 ps to spare against
       the clock itself. The default build meets with 28 ps, and the routed
       ``frs_intt`` of the layout build meets with 38 ps at WC under the
       same uncertainty. Before the RAM wrapper change the same build met
       with 6 ps, so the figure moves by tens of ps with changes elsewhere
       in the text. ``make synth`` fails while it is missed.
   * - The wiring of ``frs_top`` between the units is not laid out.
     - The layout build has about 1.06 million cells, so every unit is laid
       out on its own with port budgets of 40% of the period and a minimum
       delay of 0 (``syn/pnr/unit_ports.sdc``). A path from a register of
       one unit to a register of another is not timed after layout.
   * - The equivalence of ``frs_intt`` with its RTL is undecided
       (``make equiv-pnr``, ``make equiv-synth``).
     - The routed netlist ran out of its 2,700 s budget. The synthesized
       netlist of the final RTL was not run; on an earlier netlist it ran
       out of 2,739 s and 3,601 s. From every power-up state the checker
       finds no relation between the registers, so the unit is proved only
       after one cycle of ``rst_n`` low. ``make signoff`` and ``make pnr``
       fail while it is undecided. Every other unit is proved, routed and
       synthesized.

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
   * - ``make ci`` took 54 minutes on an 8-core machine that was running
       other simulations, synthesis and layout at the same time, against an
       aim of half an hour. ``make coverage`` took 28 minutes of that.
     - Most of the time is the build of the default top-level model under
       Verilator. No run on an idle machine was timed.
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

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - Synthesis spends the spare time of each path on area, so the layout
       estimate of ``make synth`` ends a few ps above the 80 ps setup margin
       of the constraints. The timing report before repair misses by up to
       0.37 ns (default build) and 3.3 ns (layout build) on wide nets whose
       buffers are left to layout and on the first stage of ``frs_mul36``.
     - The default build is not laid out, so its timing after layout is not
       measured. At the layout build every unit that was laid out meets
       2.60 ns at both corners.
   * - The result of a Garner step is written one cycle before the next step
       of its group reads it.
     - No spare cycle. A longer Garner pipeline would break the schedule,
       and the read-during-write assertion of the RAM checker would catch
       it.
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
   * - The Garner tile buffer of the layout build is held in flip-flops
       (96 by 36 bits per bank, under the macro threshold of 4,096 bits).
     - About half of the layout build's cells are in ``frs_garner``.
