Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each finding below was worked
through a concrete case, and the plan was changed before any RTL was written.
The last column names the tests that cover it. They are listed in
``dv/top/tests.list`` (top level) and ``dv/unit/*/tests.list`` (units) and
run by ``make test``, or in ``dv/coverage/tests.list`` and run by ``make
coverage`` where a top-level test has a coverage twin of the same seed, and
the checkers named are bound in every simulation of the block.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 2^16, L of 3 or more, with the write channel slowed by WREADY-low
       and late B responses. The load of limb i+1, whose R beats cannot be
       held back, overtakes the unload of limb i-1 in the shared buffer half
       and overwrites results not yet written to scratch. The output is
       wrong with status OK.
     - high
     - A load burst for words [a, a+64) is requested only after the unload
       has read word a+63. The sequencer holds the load limit at 0 while an
       unload of that half is owed and at the unload's word count while it
       runs.
     - ``load_unload_race`` (N = 2^LOG_N_MAX, L = 3, 600-cycle B latency,
       75% WREADY-low, fast reads), ``dma_rd_gate``, ``seq_ntt``, and the
       assertion in ``frs_poly_buf_chk`` that no load write reaches a word
       the unload has not read
   * - Slot 0 VALID with log N 12, L_s 6, signed, with two jobs queued. The
       host stages the next tenant in the shadow (log N 13, unsigned), and the
       queued jobs are validated and formatted from the shadow.
     - high
     - log N, L_s and SIGNED are copied into the committed slot state at the
       end of the derivation, and jobs read only that copy.
     - ``shadow_rewrite`` (every shadow field of a locked slot rewritten while
       its jobs are queued and running), ``regs_race``
   * - A slot committed with log N 7 passes every arithmetic check, and a job
       on it gathers 256-coefficient tiles from 128-word limbs. On an
       L_MAX = 2 build, L_s = 5 aliases the constant RAM.
     - medium-high
     - The commit fails unless 10 <= log N <= LOG_N_MAX and
       1 <= L_s <= L_MAX. A job needs 1 <= L <= L_s, the slot's log N and
       aligned addresses, or it completes with BAD_JOB without a memory
       access.
     - ``commit_checks``, ``bad_jobs`` (the memory model sees no access),
       ``derive_fail``, ``derive_l2_fail``, ``seq_bad``
   * - L = 1, signed, x_0 = q_0 - 1. The sign was decided in the last Horner
       step, which L = 1 does not have, so the output is q_0 - 1 instead of
       -1.
     - medium
     - The centering compare runs for every L, including L = 1.
     - ``l1_centering`` (x_0 = (q_0-1)/2, (q_0+1)/2 and q_0-1 signed, and
       unsigned), ``recon_l1``
   * - Commits to slots 1, 2, 3 and 0, all at L = 24, written back to back.
       On one multiplier each takes about 22k cycles, so the fourth ends
       about 87k cycles after its COMMIT write.
     - high
     - The exponentiation pipeline has a squaring lane and a multiply lane
       with 13 exponentiations in flight.
     - ``commit_burst_l24`` (each commit timed from its own write),
       ``derive_latency``
   * - Reconstruction at N = 2^10, L = 24 (4 tiles) takes about 25.2k cycles
       against 24,576 once fill and drain are counted. L = 22 and 23 also
       miss.
     - medium
     - Garner starts a tile once rows 0 and 1 have arrived. Horner writes a
       step's carry limb in the same cycle as the next step's first product.
     - ``recon_rate_n10`` and ``recon_rate_n12`` (every L from 2 to 24, 200-
       cycle read latency, 25% ready-low), ``recon_perf_n1024``,
       ``recon_perf_n4096``
   * - L = 24, signed, every residue q_i - 1 (X = -1). The packer would need
       2^(64W) - Q_L at about 7 limbs a cycle through the one read port of
       the slot RAM, which Garner and centering also use.
     - medium
     - Q_L and the moduli are copied into job-local registers at the start
       of reconstruction, where (Q_L + 1)/2 is formed. Garner prefetches its
       inverses and owns the RAM port during the phase.
     - ``minus_one_l24`` (NTT and coefficient domain, with the
       reconstruction rate checked against L), ``recon_l24``
   * - A SUBMIT naming slot 0 is accepted in the cycle in which a slot-0 job
       writes its completion entry. If either lock update is lost, the lock
       reads 0 with a job still queued, and a commit then changes its
       constants.
     - low
     - The lock count is updated as lock + admitted - released.
     - ``submit_at_completion``, ``regs_race``, the lock assertions of
       ``frs_slots_chk`` and ``frs_top_chk`` (the lock count equals the
       queued and running jobs that name the slot)

Findings on the built design
----------------------------

A later review of the built block, run the same way on the RTL, the tests and
the synthesis warnings, found the faults below. None changed the architecture.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A RAM or array whose depth is not a power of two (a 24-entry constant
       RAM, a 96-entry tile bank) is read at an address past its end. The
       simulator returns X and the netlist any value, so the two can differ.
       One simulator also wraps a write past the end onto a low entry.
     - medium
     - The RAM wrapper ignores a read or write at an address of DEPTH or
       more, and the read data keeps its last value. The wrapper checker
       still flags such an address, since no unit produces one.
     - ``wrappers_flop`` and ``wrappers_macro`` (the whole address range, with and
       without the macro mapping), ``make elab`` free of index warnings
   * - Coefficient-domain input with an out-of-range word in limb 0. The
       Garner checker's row-0 range assertion had a parameter to switch it
       off for range-error tests, but no test set it, so the case was never
       reached with the checker on.
     - low
     - The parameter is removed. The assertion is always on and is
       qualified by the sequencer's stop, and a second assertion requires a
       limb-0 word at or above q_0 to stop the job in the next cycle.
     - ``input_range_limb0`` (q_0 in words 0, 17 and N-1, bit 36 set, then
       two good jobs)
   * - Random top-level traffic ran 12 jobs per seed at log N 10 and 11 with
       no commit, abort or bus error inside the stream, so a job reading a
       generation other than its own under traffic would not be seen.
     - medium
     - A constrained-random stream test keeps jobs on all four slots in
       flight while shadows are rewritten and committed, commits and
       submissions race, and aborts, bus errors, range errors and full
       queues occur.
     - ``stream_1`` to ``stream_4``, ``stream_n12_l6``,
       ``stream_n10_l2_bf2``, ``stream_bf4``, the long stream seeds, the
       generation assertions of ``frs_top_chk``, the ``ctrl`` proof of
       ``make formal``

Review of the two-cycle butterfly adds and the shared Garner buffers
--------------------------------------------------------------------

The two-cycle adds of the butterfly lane and the Garner buffers shared by
the lanes were reviewed the same way, from the requirements and the
specification alone. The stage distance of the transform (at least 32 groups
against a read-to-write pipeline of 18 cycles), the Garner addresses and
macro counts at L_MAX 2, 6 and 24, and the reconstruction budget were worked
through and hold. The findings and one found by a new top-level test are
below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Eight write bursts outstanding, a ninth complete in the buffer and
       held by the limit, five of its W beats sent, then a bus error and a
       stop. The specification said that W beats may precede their AW, so
       the ninth burst could be left without an AW.
     - high as written, none in the design
     - The write engine raises AWVALID when it releases a burst, sends W
       beats only after that, and holds AWVALID until AWREADY also under
       stop. The interface specification now states that order.
     - ``dma_wr_stop``, ``abort``, ``bus_errors`` and the AWVALID
       stability assertion of ``frs_axi_chk``
   * - The Garner step forms t + K_i - v_j, a three-operand add, in one
       cycle, and its result is written one cycle before the next step of
       the group reads it. Splitting the add over two cycles would make that
       read return the old word.
     - medium
     - K_i - v_j is formed as the digit is registered, where the read has
       more than 1 ns to spare, so the add stage adds two operands and the
       schedule is unchanged.
     - the recon unit list, ``recon_rate_n10``, ``recon_rate_n12``,
       ``recon_lanes``, ``make synth-full``
   * - The last stage of the transform was described by butterfly leg, which
       reads the other way round by word address.
     - low
     - The architecture states that word j gets the sum times N^-1 and word
       j + N/2 the difference times psi^-(N/2) N^-1.
     - every NTT-domain top-level test against the model
   * - The read-to-write check of ``frs_intt_chk`` refuses a stage distance
       shorter than the pipeline but accepts an equal one.
     - low
     - None needed. The lane writes one cycle before the end of the
       pipeline, so at an equal distance the read comes one cycle after the
       write.
     - the per-word order assertion of ``frs_poly_buf_chk``
   * - Default build, N = 2^10, L 8 to 24 in the NTT domain, with the write
       channel held back (B latency of 400 to 1,200 cycles, WREADY low on up
       to 85% of cycles). A transform starts in the half of the limb that is
       still being unloaded, and ``a_xf_not_unloading`` fires although every
       word is right.
     - low (checker)
     - The unload stays busy until the write engine takes its last beat,
       after it has read every word, and the load gate already keeps the
       next limb out until then. The assertion now requires that the unload
       of that half has read every word, and it fires when the transform is
       let start before the load ends.
     - ``recon_lanes`` (seed 65), ``load_unload_race``

Review of the Garner issue order and the Garner multiplier stage
----------------------------------------------------------------

The default build missed 2.60 ns by under 1 ps in the Garner multiplier, and
the row-by-row Garner order had no cycle in which to add a stage: step
(i, j + 1) read the running value of step (i, j) 16 cycles after its issue,
the depth of the pipeline. The order was changed to interleave two rows, the
Garner multiplier was given one more stage for m q, and the cases below were
worked through before the RTL was written. The invariant is that every
result a Garner step reads was written at least 2 cycles before the cycle
in which it is read, that is 2 cycles beyond the 17-cycle pipeline of issue,
operands, add and multiplier, at every L from 1 to L_MAX.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The row order with one more multiplier stage. Step (i, j + 1) is
       issued 16 cycles after step (i, j), whose result is now written 16
       cycles after its issue, so group g reads its old running value and
       every digit from row 2 on is wrong.
     - high
     - Rows a and a + 1 of a pair alternate, and the last step of a pair
       follows the first step of the next pair, so a step reads no result of
       a step issued less than two slots (32 cycles) before it.
     - the issue-order and spare-cycle checks of ``frs_garner_chk``, the
       recon unit list (``recon_l1``, ``recon_l2l3``, ``recon_l24``, the
       ``small_build`` suites at every L from 1 to L_MAX 2 and 6,
       ``recon_random``)
   * - L of 3 or more, last step (L - 1, L - 2) of a tile. Its row has no
       other step left, so it follows (L - 1, L - 3) at 16 cycles, and no
       step of the tile is left to put between them.
     - high
     - ``frs_garner`` issues a step that reads the result of the step issued
       last only ``G_DIST`` = 19 cycles after it (``G_DEPTH`` 17 plus
       ``G_SPARE`` 2), a bubble of 3 cycles per tile.
     - the spare-cycle check (which reports 2 spare cycles as the fewest in
       every recon unit test from L = 3), ``make garner-fault`` (the distance
       shortened by one cycle on a copy is caught at L = 3 and L = 24)
   * - Two rows in flight with one running-value word per group: step
       (a + 1, j) overwrites the value of row a before (a, j + 1) reads it.
     - high
     - The running values hold a word per group and row parity (32 words,
       the same 32 x 46 macros). Step (a + 1, 0) shares the word of row
       a - 1, whose last step is issued just before it and reads the word 32
       cycles before it is written.
     - the running-value row check of ``frs_garner_chk`` (the word read was
       written by the step before in the same row), the recon unit list
   * - L even, from 4. The first step after the copy is (2, 0), whose
       inverse is the second of the table, but the prefetch at the start of
       the job and at the end of each tile pointed at the first.
     - medium
     - The inverse of step (i, j) is read from ``INV_BASE + i (i - 1) / 2 +
       j``, and the first step of a tile is (1, 0) at odd L and at L = 2,
       and (2, 0) at other even L.
     - ``recon_l24``, ``recon_l12``, the ``small_build`` suites, the
       constant address check of ``tb_recon``
   * - L = 2: (1, 0) follows the copy at 16 cycles and reads digit v_0.
     - low
     - None needed. The copy writes v_0 3 cycles after its issue, so 12
       cycles are spare; the copy is not counted as a step whose result
       needs the distance.
     - ``recon_l2l3``, ``recon_lmax2``, the spare-cycle check
   * - Step (a + 1, 0) reads tile row a + 1 before row a is finished, so a
       tile whose rows arrive slowly could wait longer than before.
     - low
     - None needed. ``recon_rate_n10`` and ``recon_rate_n12`` were measured
       again at every L from 2 to 24; the largest change is at N = 2^10,
       L = 24, from 23.10 to 23.16 cycles per coefficient.
     - ``recon_rate_n10``, ``recon_rate_n12``, ``recon_perf_n1024``,
       ``recon_perf_n4096``
   * - The butterflies share ``frs_mont_mul``. One more stage in all of them
       would cut into their 14 spare cycles and move the transform stage
       distance check.
     - medium
     - The stage is a parameter (``MQ_SPLIT``) that only the Garner lanes
       set. The butterflies and the twiddle unit keep 12 cycles.
     - ``mont_a38_split`` (the Garner setting against the C reference),
       ``mont_a36``, ``mont_a37``, ``mont_a38``, the latency assertion of
       ``frs_mont_mul_chk`` with the parameter, the intt unit list

Four-step NTT block
-------------------

The plan of the four-step NTT block was reviewed once before design work by
a reviewer who saw only the requirements and the plans, and who looked for
faults in ordinary operation, at the limits, in errors and mode changes, and
against the budgets. The fixes are part of the block's microarchitecture.
The tests are listed in ``dv/ntt/top/tests.list`` and
``dv/ntt/top/long.list`` (top level) and ``dv/ntt/unit/*/tests.list``
(units).

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 2^17, 16 lanes, 200-cycle read latency, a quarter of the bus
       cycles stalled. Pass 2 reads through a corner turn of two 64-beat
       tiles, which allows only 128 beats in flight, so pass 2 takes 51k to
       77k cycles and a limb up to 126k cycles against 100,000. At 4 lanes
       pass 2 reads about 0.04 beats a cycle.
     - high
     - The transpose is made on the pass-1 unload, where writes are posted,
       and the scratch area holds the pass-1 result transposed. Both passes
       then load whole segments straight into a buffer region under the full
       read window.
     - ``ntt_rate_forward`` and ``ntt_rate_inverse`` (8 limbs at N = 2^17,
       cycles per limb against 100,000), ``ntt_layout_rate_pass2`` and
       ``ntt_layout_read_rate`` (pass-2 read rate at 4 lanes)
   * - Inverse job at an odd logN (17, 16 lanes). Batch counts written for
       the forward direction run pass 1 over 16 batches instead of 32, so
       columns k1 of 256 and above are never transformed, and pass 2 over 32
       batches, reading past the end of the scratch area.
     - medium
     - The batch counts depend on the direction: forward N2/NUM_LANES then
       N1/NUM_LANES, inverse N1/NUM_LANES then N2/NUM_LANES.
     - ``ntt_logn_10_13`` and ``ntt_logn_14`` to ``ntt_logn_17`` (every
       logN, both directions), ``ntt_layout_logn_sweep``,
       ``ntt_n12l8_logn_sweep``, ``ntt_round_trip``, and the memory monitor,
       which fails any access outside the job's areas
   * - 4 or 8 lanes, where a window of 64 bursts is only 64 or 128 beats
       against 200 cycles of read latency, so reads are capped at 0.32 or
       0.64 beats a cycle.
     - low
     - The read window is counted in beats, at least 256 at every build.
     - ``ntt_layout_read_rate`` (4 lanes), ``ntt_n12l8_read_rate`` (8
       lanes), and the window assertion of ``frs_ntt_dma_rd_chk``
   * - Inverse at logN 10 on the LOG_N_MAX 17 build right after a logN 17
       job. psi^-0 is looked up as psi^(2N), an entry past the end of the
       job's T_hi that still holds the previous job's data, so column 0 and
       the first twiddle of every stage are wrong.
     - low, data corruption
     - Every exponent is reduced modulo 2N before the lookup.
     - ``ntt_inverse_after_max``, ``ntt_n12l8_inverse_after_max``, the
       core bench, and the table index assertion of ``frs_ntt_twiddle_chk``
   * - Forward job at logN 17 with L = 2 and the destination 1 MiB above the
       source. Pass 2 of limb 0 overwrites source limb 1 before pass 1 of
       limb 1 reads it, so limb 1 transforms limb 0's result and the job
       completes with OK.
     - low
     - The destination either equals the source or overlaps no other area,
       and no two of the source, scratch and parameter areas overlap. A job
       that breaks this completes with BAD_JOB at the head of the queue,
       without memory access.
     - ``ntt_bad_jobs`` (each kind of overlap, no access seen by the
       monitor), ``ntt_in_place``
   * - Found while the unload path was built: the last pass-1 product of a
       tile arrives 27 cycles after its factor request (table read and two
       Montgomery products),
       so a corner turn of two tiles cannot accept the next tile while the
       last products of a tile are outstanding, and at 4 lanes, where a tile
       is only 4 cycles long, the unload would run at a fraction of a beat a
       cycle.
     - medium
     - The corner turn holds 2 + ceil(29 / tile cycles) tiles (3 at 16
       lanes, 4 at 8, 10 at 4).
     - the pass-1 rate measured by the unload bench (one beat a cycle at 4
       and 16 lanes) and the rate tests above

Key-switching engine
--------------------

The plan of the key-switching engine was reviewed once before design work
by a reviewer who saw only the requirements and the plan, hunting faults in
ordinary operation, at limits, errors and mode changes, and against the
budgets. The fixes are in the key-switching engine architecture. The tests
are listed in ``dv/ks/top/tests.list``, ``dv/ks/top/long.list`` and
``dv/ks/unit/*/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Smallest job (L = 1, K = 1, α = 1, log N 10). The inverse transform
       of acc_0(p_k) must load into the free half while the last raised limb
       of p_k still transforms in the other, but acc_0 is final only after
       that limb unloads. The ping-pong either hangs, or the lanes idle for
       the unload and the load, about 60k cycles a P target at full size.
     - high
     - After the last raised limb of p_k the sequencer issues the next
       target's first raised limb, then the two accumulator transforms. A
       half unloads as soon as its transform ends, an accumulator load waits
       for its last product, and three accumulators are handed out from a
       free list.
     - ``ks_l1``, ``ks_k_bounds``, ``ks_layout_k_bounds``,
       ``ks_small_shapes`` (smallest and largest K on each build, against
       the model), the utilization measurement, and the accumulator
       assertions of ``frs_ks_mac_chk``
   * - Budget job (N = 2^16, L = 24, K = 8, α = 8, every ready and valid
       low on a quarter of the cycles). With one accumulator pair, step 4
       waits about 44k cycles a target for d_i's direct products, step 1
       needs a full beat a cycle of writes when the Q-target conversions run
       there, and the previous finding adds 0.48M cycles: about 13.7M
       cycles, 77% against 80%.
     - high
     - The spare accumulator lets the direct products of d_(i+1) start
       after the combine of z_0(i). Step 1 converts each digit to the P
       targets only, and the Q-target conversions run in step 2.
     - ``ks_utilization`` (``make test-long``), with the cycles of each
       step reported
   * - log N 10, L = 2, α = 1, K = 1. With one global count of B
       responses, the bursts of Y_1 interleave with those of E_0, the count
       reaches the watermark of E_0 while its last tiles are outstanding,
       and step 2 reads stale scratch. The output is wrong with status OK.
     - high
     - The write engine records the client of every AW and counts B
       responses per client. A watermark is (client, count) in that
       client's own order.
     - ``ks_b_latency``, ``ks_layout_b_latency``, ``ks_small_b_latency``
       (long random B latency, against the model), and the scratch-read
       assertion of ``frs_ks_top_chk``
   * - Job A (L = 1, or aborted during the inverse transform of d_0), then
       job B of another tenant whose first transform is also on limb 0.
       The table build is skipped because the limb matches, and B transforms
       with the psi powers of A. The output is wrong with status OK.
     - high
     - Tables carry the job sequence, the limb and log N. The tags are
       cleared at job start and on every stop, and the first transform's
       tables are built in step 0.
     - ``ks_tenants``, ``ks_layout_tenants``, and the table tests of the
       setup bench (``ks_setup_k4``)
   * - log N 10, L = 2, α = 1, K = 1, scratch base 16 KiB below 2^40. The
       96 KiB scratch area wraps onto the input at 0, the overlap check on
       wrapped ends misses it, and step 4 reads E words as d. The output is
       wrong with status OK, and the job writes outside its areas.
     - medium
     - Area ends are computed with their carry. An end above 2^40 or any
       overlap of the unwrapped ends gives BAD_JOB without memory access.
     - ``ks_area_top``, ``ks_bad_jobs`` (each area ending past 2^40, each
       pair overlapping, each range and alignment rule, no access seen by
       the monitor), and the validation bench (``dv/ks/unit/seq``)

The detailed architecture (unit interfaces, command streams, watermarks and
the external timing) was reviewed once more, before integration, by a
reviewer who saw only the requirements, the plan and the two specification
documents, not the RTL. Its findings were fixed in the documents before the
units were integrated.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Read buffers of two bursts a client. At 200 cycles of latency a key
       client streams about 0.145 beats a cycle, a raised limb takes about
       113k cycles against 65k, and the budget job reaches about 65%
       utilization.
     - medium
     - Receive buffers of 128 beats for each key and the direct client and
       256 for the transform and conversion clients.
     - ``ks_utilization``, ``ks_dma_rd_perf`` and ``ks_dma_rd_perf_stalls``
   * - log N 10, L = KL = K = α = 1, p_0 = 12289 · 40961, a composite that
       passes every check. An N^-1 taken by Fermat is wrong, so W, Z and
       the output are wrong with status OK.
     - medium
     - N^-1 is q - (q - 1)/N, exact for every q = 1 mod 2N.
     - the SCALE of every limb record against the reference in the setup
       bench (``ks_setup_good``). No job runs on a composite modulus that
       passes every check (Known issues, Key-switching engine).
   * - A write engine that issues 8-beat bursts when a client stalls. A
       limb is then more than N/64 bursts, and a conversion is released
       after half of Y_0 is written.
     - medium
     - Bursts never cross a 512-byte boundary, so every limb is N/64 bursts
       of 16 beats.
     - the write engine bench, which fails on any burst of a limb that is
       not 16 beats (``ks_dma_wr_limbs``, ``ks_dma_wr_basic``)
   * - ABORT taken one cycle before an out-of-range word reaches the
       sequencer over a shorter path. The order of same-cycle events at the
       ports cannot be kept over paths of unequal latency.
     - medium
     - Every event is taken at most 8 cycles after it occurs at the ports,
       and events closer than that may be reported either way.
     - ``ks_abort``, ``ks_input_range``, ``ks_bus_error``,
       ``ks_layout_meet_two_events``, ``ks_layout_meet_later_error``
   * - ABORT right after SUBMIT, during validation, and after the last B
       response of a job. The outcome depends on latencies the
       specification did not give.
     - medium
     - The dequeue latency (4 cycles), the validation length (at most 40
       cycles) and the completion latency of a finished job (64 cycles) are
       specified, and an ABORT after the last B response may give either
       status.
     - ``ks_abort``, ``ks_layout_meet_abort_after_b``,
       ``ks_small_meet_abort_at_leave``, ``ks_small_meet_abort_at_entry``
   * - K = 2, dnum = 2, read literally. The early E_(0,p_(k+1)) is issued
       again in the loop of p_(k+1), and the direct RAISED of d_(i+1) is
       issued twice, so the job hangs.
     - medium
     - The stream loops are written as they run. The early transform and
       the early direct RAISED are not issued again in their own loops.
     - ``ks_k_bounds``, ``ks_alpha1``, the stream order checks of the
       sequencer bench
   * - L = KL = 1, K = 2. The last parameter beat reads 16 bytes past the
       parameter array, and a monitor that checks every access against the
       job's areas flags a valid job.
     - low
     - The parameter area is the entries rounded up to whole 32-byte beats,
       in the overlap checks too.
     - ``ks_smoke``, ``ks_bad_jobs``, the validation bench
