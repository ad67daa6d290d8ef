Verification
============

The block is verified by self-checking simulation at two levels. Each unit
with an interface of its own has a testbench that drives it as its neighbours
would and checks it against an independent model or computation. The top
level is verified by a testbench written from the interface specification
alone, which drives the register port, serves the AXI4 master from a memory
model and checks every output word against a C reference model. Bound
checkers under ``rtl/sva/`` are compiled into every simulation, and a failed
assertion fails the test.

A test passes only when the simulator exits with 0 and the log holds
``TEST PASSED``, which a testbench prints only after at least one check has
run and none has failed. Every testbench has a cycle watchdog.

Running the tests
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What runs
   * - ``make test``
     - the three model cross-checks and every test of the ``ci`` suite in
       the unit and top-level lists of the three blocks
   * - ``make test-extra``
     - the extra suite: the Verilator runs of the unit testbenches that CI
       leaves out, the key-switching engine's default and layout builds
       under Verilator, and the longest unit runs under the simulator
   * - ``make test-long``
     - the long lists of the three blocks
   * - ``make test-ks-extended``
     - the larger key-switching jobs of ``dv/ks/top/extended.list``, outside
       CI
   * - ``make mutants``
     - the planted faults of ``dv/mutants/mutants.tsv`` against their tests
   * - ``make mutant-proofs``
     - the equivalence proofs of the surviving mutants m08, m21, m34, m42,
       m74 and m84
   * - ``make garner-fault``
     - the planted Garner distance fault on a copy of the tree (see Mutants)
   * - ``make formal``
     - the proofs of the control properties, described under Formal proofs
   * - ``make coverage``
     - the coverage set under Verilator, then the line and branch figures
       and the cover points (see Coverage)

``dv/run_tests.py`` reads the lists, builds the C models into a shared
library and runs the simulations in parallel. A line of a list names the
test, the testbench top, its file list and options (seed, C sources, macros,
parameters, plusargs, time limit, simulator, suite, random start). Tests that
fail for a reason already recorded are named with that reason in
``dv/known_failures.txt``. They still run and are reported, and they do not
fail the run.

``.ci/run`` installs the Debian packages of the build, creates a virtual
environment in ``build/venv`` (or in ``CI_VENV``) with the ``python3`` that
comes first on PATH, installs galois there and runs ``make ci`` with
``PYTHON`` set to the interpreter of that environment. A distribution's own
``python3`` refuses a pip install outside a virtual environment
(``externally-managed-environment``), which is why the packages are not
installed into it. Make targets given to ``.ci/run`` run in place of
``make ci``. The install and ``make test-model`` were run this way from a
clean clone with an empty HOME twice, once with the Python of the current
PATH (3.11.7) and once with the distribution's ``python3`` (3.13.5) first on
PATH, and a unit test then passed under the environment's interpreter in
both. The whole ``.ci/run`` was not repeated after this change (Run time,
Measured runs).

Reference model
---------------

``dv/model/frs_model.c`` is called over DPI. It generates NTT-friendly primes
and primitive 2N-th roots, produces NTT-domain input from random
coefficients with the forward merged transform, and computes the expected
scratch area with a negacyclic inverse NTT in 128-bit arithmetic. It computes
each output coefficient by the direct CRT sum of
x_i (Q/q_i) ((Q/q_i)^-1 mod q_i) mod Q in OpenSSL BIGNUM, which is a
different algorithm from the Garner and Horner pair of the design, and
encodes it as the interface specification prescribes.
``dv/model/crosscheck.py`` compares the model at small sizes with the Python
package galois (its ``intt`` with psi weighting, and ``crt``) and runs as the
first step of ``make test``.

Top-level testbench
-------------------

``dv/tb/`` holds the AXI4 memory model (sparse memory, read latency of 200
cycles by default, ready low on 25% of the cycles of every channel, injected
SLVERR and DECERR, protocol checks and an access log), the AXI4-Lite driver
and the scoreboard. The register offsets come from ``sw/include/frs_regs.h``
through DPI, so a wrong offset fails a test. The scoreboard checks every
output word against the model and, independently, that every output X
equals x_i modulo q_i for each limb and lies in the range of its encoding.
``frs_top_chk`` checks at every cycle that each accepted job starts in order
and completes exactly once with its own tag, slot and generation, that the
lock count of each slot equals the number of queued and running jobs that
name it, that constants are written only for the slot being derived, and that
a running job reads only the generation it was admitted under.

The top-level tests are listed in ``dv/top/tests.list``. They cover the
normal flows (NTT and coefficient domain, signed and unsigned, L = 1 to
L_MAX, every log N of the build, back-to-back jobs on different slots), the corner values (every
residue q_i - 1, coefficients at and around +-(Q-1)/2, Q just below and
above a multiple of 64 bits), commits racing jobs, the error and abort paths,
reset in mid-traffic, random traffic, and the builds with NUM_BF 2 and 4,
LOG_N_MAX 12 with L_MAX 6, and LOG_N_MAX 10 with L_MAX 2. The measured
figures of the README come from the ``MEASURE`` lines these tests print.

``recon_lanes`` runs every L from 1 to L_MAX twice at N = 2^10, queued
behind one another on signed and unsigned slots in both input modes, while
the write channel answers late and refuses most W beats. Its coefficients
(pattern ``FRS_M_PAT_LANES`` of the model) take the values -1, +-(Q-1)/2 and
their neighbours, 0, 1, 2 or a random value in an order that differs within
every beat, every group of 16 and from one tile of 256 to the next, so a
swap of lanes, beat slots, tiles or digit halves in reconstruction changes
the output. It runs on the default build under Verilator in ``make
coverage`` (``cov_recon_lanes``), on the build with LOG_N_MAX 12 and L_MAX 6
under the simulator, and on the build with LOG_N_MAX 10, L_MAX 2 and NUM_BF 2
under Verilator (``cov_n10_l2_recon_lanes``).

Stream test
-----------

The stream test (``+test=stream``) runs a long random sequence on all four
slots from one thread of register accesses. Jobs use both input modes, every
level from 1 to the slot's L_s, and slots of logN 10 to 12 with L_s up to
L_MAX, within the limits of the build. A slot is recommitted by writing its new
shadow while its old jobs are still queued or running, holding back most new
jobs on it, and writing COMMIT now and then while the last of them may still
run, or once it has been popped. Some shadows
fail a commit check, so later jobs on the slot complete with SLOT_INVALID. In
between, the test writes COMMIT to locked and committing slots, shadow
registers of committing slots, SUBMIT three cycles after a COMMIT and COMMIT
right after a SUBMIT on the same slot, and ABORT with the tag of a running or
queued job or of no job. Of the jobs submitted on a VALID slot, about one in
five meets a SLVERR or DECERR on a read or write burst, one in ten an input
word out of range and one in five an ABORT. A few jobs do not fit their slot
and must complete with BAD_JOB. The memory latencies and ready rates change
at random. Once or twice per run the completion queue is not popped until it
is full and a job waits for room, and the job queue is then filled until
SUBMIT is refused.

Each job is predicted when its SUBMIT is accepted, from the slot state and
generation the test expects at that moment, and an OK job is checked word by
word against the model made from the constants of that generation. Entries
must arrive in submission order with the tag, slot, generation, status,
channel and response predicted. Outcomes that depend on timing the testbench
cannot see are resolved from the bus traffic of each job, taken from the
handshakes at the memory port, and from register reads after the write:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome required
   * - ABORT of a job with traffic both before and after the write
     - ABORTED
   * - ABORT of a job queued behind a job with traffic after the write
     - no effect
   * - ABORT of a job that failed its start checks and waits for room in
       the full completion queue
     - no effect
   * - any other ABORT of a job
     - ABORTED or the job's own outcome
   * - SUBMIT on a committing slot that still reads PENDING or DERIVING
       afterwards
     - SLOT_INVALID with the old generation
   * - SUBMIT on a slot whose commit ended close to the write
     - SLOT_INVALID with the old generation, or the outcome under the new
       generation
   * - COMMIT less than 200 cycles after the SUBMIT of an OK job on the slot
     - SLVERR
   * - COMMIT accepted while jobs on the slot are not yet popped
     - none of these jobs has bus traffic after the write
   * - second COMMIT of a committing slot, with IRQ_STATUS.COMMIT showing
       afterwards that no commit has ended
     - SLVERR, and a single generation step when the commit ends
   * - shadow write of a slot that still reads PENDING or DERIVING afterwards
     - SLVERR, and the register reads back unchanged

A lock count read at any time must lie between the number of jobs on the
slot that cannot yet have written their entry and the number not yet popped.
A job cannot have written its entry if it is the 17th or later not yet popped,
or if it or a job ahead of it has bus traffic after the read. While the
completion queue is full and a job waits for room, QUEUE_STATUS and every
lock count are checked exactly. The run ends by draining both queues and
checking that every slot has settled with the predicted state, generation,
SLOT_FAIL and SLOT_INFO. A run fails as well if a slot has no OK job or jobs
on all four slots were never in flight together.

``dv/top/tests.list`` runs four seeds on the default build, two of them with
logN up to 11 and L_s up to 8, and one seed on each other build, every seed
from a random two-state start of the design. ``dv/top/long.list`` runs seeds
of 300 jobs.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+stream_jobs=N``
     - 100
     - accepted jobs before the final drain
   * - ``+stream_log_n=N``
     - 12
     - largest logN of a slot, at most LOG_N_MAX
   * - ``+stream_levels=N``
     - 24
     - largest L_s of a slot, at most L_MAX
   * - ``+stream_case=composite``
     - 
     - instead of the stream, commit a composite q_0 and then a composite q_1
       at N = 2^10 against the verdict of the model

Composite moduli are committed only in the directed case. The interface
specification states the commit outcome for a composite modulus, and the
model derives the transform inverses as it does. ``stream_composite``
commits a composite q_0, which is VALID, and runs a job on it.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Unit
     - Reference
   * - dv/unit/wrappers
     - RAM and FIFO wrappers, behavioural and macro builds
     - queue and array models
   * - dv/unit/mont
     - Montgomery multiplier, with and without the Garner stage
       (``mont_a38_split``, ``MQ_SPLIT`` 1)
     - 128-bit C arithmetic
   * - dv/unit/intt
     - transform engine, polynomial buffer and twiddle unit, and one
       butterfly lane alone (``tb_intt_bf``)
     - C negacyclic inverse NTT, and for the lane the C Montgomery product
       of dv/unit/mont
   * - dv/unit/recon
     - Garner, reconstruction and packer chain, behavioural and macro builds
     - direct CRT sum in BIGNUM
   * - dv/unit/derive
     - derivation engine
     - C constants by extended Euclid and 128-bit arithmetic
   * - dv/unit/regs, dv/unit/slots
     - register block, queues and slots
     - a cycle model of the register map and slot rules
   * - dv/unit/seq
     - sequencer
     - behavioural engines and ordering checks
   * - dv/unit/dma
     - read and write engines
     - AXI4 memory model and command models

The recon unit list runs the Garner issue order at L = 1 (``recon_l1``), 2
and 3 (``recon_l2l3``), 6, 12 and 24 (``recon_l24``, also unsigned and with
macros), at every L of the L_MAX 2 and 6 builds (``small_build``) and at
random L. ``frs_garner_chk`` rebuilds the order of the architecture from L
and fails a test when a step is issued out of it, when a step reads a
running value or a digit that is not yet written, that another row wrote,
or fewer than 2 cycles after the first cycle in which it could be read. It
prints the fewest spare cycles seen, which is 2 in every recon unit test
from L = 3 (the last step of a tile).

The recon testbench also times every Horner step from the digit reads of
recon and checks that each digit half is released in the cycle after its
last read, against the step lengths and release rule of the
microarchitecture (Garner, reconstruction and packer). ``intt_flush`` and
``recon_flush`` flush their engines in the middle of a job with products in
the multipliers, and fail on any write to the polynomial buffer, the digit
buffer or the running values in the 40 cycles after the flush. The
testbench of ``recon_flush`` also fails when no flush of the run comes with
lane results in flight.

The limb unit of the derivation engine is also tested alone, with the write
queue of ``frs_derive`` in its testbench. The consumer of the queue stands in
for the constant RAM port. In ``derive_queue_pressure`` it stalls at random
for up to 24 cycles. In ``derive_record_stall`` it stops for 150 cycles at
the first word of a limb record, so the queue fills and the next record waits
for room, and the test fails if no record word ever waited. Both tests
check every word the limb unit writes against the C reference.

Formal proofs
-------------

The control properties of the block are proved with SymbiYosys. Yosys reads
the RTL with ``read_slang``, and each harness under ``dv/formal/props/``
instantiates the units under proof at the smallest size at which their
requests collide. Inputs are free except where the interface specification
restricts them, and a ghost record in the harness follows the jobs or bursts
in flight. Every property is an assertion of one expression. The same property
is written as concurrent SVA in the bound checker named below, so it also runs
in every simulation. Assertions that only tie a ghost record to registers of
the design are induction invariants and are proved with the properties.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof assertions
     - Checker assertions
   * - The job and completion queues keep their order and lose or duplicate
       no entry.
     - ``queue``: ``a_order``, ``a_kept``, ``a_level``, ``a_flags``
     - ``frs_queue_chk``: ``a_order``, ``a_count``
   * - Jobs start in order and one at a time, and every started job gets
       exactly one completion entry, with its own tag, slot and generation,
       together with the release of its lock.
     - ``ctrl``: ``a_start_order``, ``a_cpl_owner``, ``a_release``,
       ``a_busy``, ``a_queue_level``
     - ``frs_top_chk``: ``a_start_order``, ``a_cpl_owner``, ``a_release``,
       ``a_busy``, ``a_level``
   * - The lock count of each slot equals the number of queued and running
       jobs that name it.
     - ``ctrl``: ``a_lock``
     - ``frs_top_chk``: ``a_lock``
   * - A commit is refused while the lock count of its slot is not zero.
     - ``ctrl``: ``a_commit_refused``
     - ``frs_top_chk``: ``a_commit_refused``, ``frs_slots_chk``:
       ``a_commit_locked``
   * - A job is admitted exactly when its slot is valid at submission, with
       the generation of that moment. While an admitted job waits or runs, its
       slot stays valid at that generation, and every constant read of the job
       names its slot.
     - ``ctrl``: ``a_admit_record``, ``a_queued_generation``,
       ``a_generation``, ``a_read_slot``
     - ``frs_top_chk``: the same names
   * - A job on a slot that was not valid at submission completes two cycles
       after it starts, or in the first later cycle with room in the
       completion queue, with status SLOT_INVALID.
     - ``ctrl``: ``a_invalid_progress``, ``a_invalid_status``
     - ``frs_top_chk``: the same names
   * - No two transform, load or unload requests of one cycle go to the same
       bank, in every stage.
     - ``banks``: ``a_read``, ``a_write``, ``a_load``, ``a_unload``,
       ``a_read_spread``, ``a_write_spread``
     - ``frs_poly_buf_chk``: ``a_xf_read_banks``, ``a_xf_write_banks``,
       ``a_load_banks``, ``a_unload_banks``, ``a_read_spread``,
       ``a_write_spread``
   * - The read engine has at most 16 bursts in flight, counted from the
       first cycle of AR to RLAST. While stopped the count does not rise, and
       16 cycles into a stop with no burst left the engine is idle.
     - ``dma_rd``: ``a_port_limit``, ``a_inflight``, ``a_stop_no_rise``,
       ``a_drain``
     - ``frs_dma_rd_chk``: ``a_port_limit``, ``a_inflight_port``,
       ``a_stop_no_rise``, ``a_drain``, ``a_track_level``
   * - The write engine has at most 8 bursts in flight, counted from the first
       cycle of AW to B, and a burst stays queued for W until its last beat is
       presented. While stopped the count does not rise, and 4 cycles into a
       stop with no burst left the engine is idle.
     - ``dma_wr``: ``a_port_limit``, ``a_outstanding``, ``a_released``,
       ``a_stop_no_rise``, ``a_drain``
     - ``frs_dma_wr_chk``: ``a_port_limit``, ``a_out_port``, ``a_released``,
       ``a_stop_no_rise``, ``a_drain``, ``a_plan_drain``

Every proof is complete, by k-induction with the smtbmc engine and Bitwuzla.
No property rests on a bounded check alone. Each harness also has a cover task
(``reach``) that shows the interesting cases reachable under its assumptions:
a full queue, an entry pushed while the watched one is popped, a commit
refused on a locked slot, a commit on another slot during an admitted job,
an admitted job at the second generation of its slot, the completion of
admitted and of refused jobs, the last stage of a transform,
16 read and 8 write bursts open, and an engine that becomes idle exactly at the
drain bound, which shows both bounds are tight.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design under proof
     - Sizes
     - Induction depth
     - Time
   * - ``queue``
     - ``frs_queue``
     - queue depth 2 and 4
     - 4 and 6
     - 4 s and 20 s
   * - ``ctrl``
     - ``frs_top`` with the units below cut
     - queue depth 2, four slots, LOG_N_MAX 10, L_MAX 2, NUM_BF 2
     - 4
     - 7 s
   * - ``banks``
     - ``frs_intt_agen`` feeding ``frs_poly_buf``, banks cut
     - LOG_N_MAX 10 and 16, each with NUM_BF 2, 4 and 8
     - 1
     - 2 s to 22 s each
   * - ``dma_rd``
     - ``frs_dma_rd``
     - LOG_N_MAX 10
     - 20
     - 7 s
   * - ``dma_wr``
     - ``frs_dma_wr``, beat buffer cut
     - as built
     - 4
     - 3 s

Times are those of one run of ``make formal`` with three proofs in parallel,
which took 1 minute in all, cover tasks included, before the NTT proofs below
were added. With them, the whole target took 95 s with ``FORMAL_JOBS=2``,
and the NTT times below are those of that run.

The ``ctrl`` proof reads ``frs_top`` with the derivation engine, both bus
engines, the transform engine, Garner, reconstruction, the packer, the two
phase engines of the sequencer and every RAM wrapper replaced by free outputs.
The register block, the queues, the slots and the job flow of the sequencer
are kept. The cut units can then do anything, which only widens the
behaviour, so every property is proved for every behaviour of the datapath.
The transform depth of the ``banks`` proof does not matter, because the
addresses of a smaller N are those of the largest with the upper group bits
at zero. The shipped queue depth of 16 is reached through the ``DEPTH``
parameter of ``frs_queue``, whose default is unchanged.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - reset in the first cycle
     - the block is reset at power-up, and reset is free after it
   * - a queue is pushed only when not full and popped only when not empty
     - the register block and the sequencer look at the flags first
       (``a_jq_push`` and its neighbours in ``frs_queue_chk``)
   * - the cut derivation engine is busy from ``dv_start`` to ``dv_done`` and
       raises ``dv_done`` only for a started commit
     - the contract of ``frs_derive_chk``
   * - the transform stage is below LOG_N_MAX and beat addresses are multiples
       of four words
     - the transform controller counts stages up to log N - 1, and the bus
       engines move whole beats
   * - read commands are whole beats of 64 to 2^LOG_N_MAX words, and write
       commands are not empty, both at beat-aligned addresses
     - ``a_rd_shape`` and ``a_wr_shape`` of ``frs_seq_chk``
   * - the slave returns R beats only for bursts it accepted, and B only for
       a burst whose address and last beat it has taken
     - the AXI4 protocol

The AXI4-Lite port, the bus slave's ready and data signals, the stop input
of the engines and the load limit are otherwise free. Not proved: that an
admitted job completes (the engines that finish it are cut), the time an
engine takes to drain after the slave has answered it apart from the bounds
above, and the datapath.

``make formal`` runs the twenty-six tasks, three at a time (``FORMAL_JOBS``),
each in ``$(BUILD)/formal/<proof>.<task>`` with its log next to it. The
``expect`` option of each task makes sby exit non-zero when a proof fails,
stays undecided or reaches its time-out, and the target then fails and
prints the failed assertions. It also fails at once when sby or Yosys is
missing.

Each property was shown to fail once, on a copy of the tree with a planted
fault that was not kept. The task was run as a bounded check (depth 12 to
30), so that the failure comes with a trace from reset rather than as an
induction step. Where an induction invariant failed first, the run was
repeated without it to show the property itself fail.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Proof
     - First failed assertion
   * - ``frs_fifo`` does not advance the read pointer on a pop with a push
     - ``queue`` at depth 2
     - ``a_pointers`` and ``a_stored`` at step 4, ``a_order`` at step 4
       without them
   * - the sequencer goes from ``S_CPL`` back to ``S_CHECK``, so a job is
       completed twice
     - ``ctrl``
     - ``a_busy`` at step 7, ``a_cpl_owner`` at step 8 without the
       invariants
   * - the lock count misses a release that meets an admission
     - ``ctrl``
     - ``a_lock`` of slot 0 at step 7
   * - a commit is accepted whatever the lock count
     - ``ctrl``
     - ``a_commit_refused`` at step 5, ``a_generation`` at step 10 without it
   * - constant reads name the slot of the queue head, not of the running job
     - ``ctrl``
     - ``a_read_slot`` at step 5
   * - a job that fails its checks passes through ``S_DRAIN``
     - ``ctrl``
     - ``a_invalid_progress`` at step 6
   * - the bank parity leaves out the lowest row bit
     - ``banks`` at NUM_BF 2, 4 and 8
     - ``a_read`` or ``a_write`` and the spread assertions at step 1
   * - the read engine takes a burst with 16 in flight
     - ``dma_rd``
     - ``a_inflight`` at step 22
   * - the read engine keeps its return queue on a stop
     - ``dma_rd``
     - ``a_drain`` at step 20
   * - the write engine takes a burst with 8 in flight
     - ``dma_wr``
     - ``a_outstanding`` at step 19
   * - the write engine keeps its planned bursts on a stop
     - ``dma_wr``
     - ``a_stop_clears`` at step 9, ``a_drain`` at step 9 without it

Four-step NTT block proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Six harnesses state the ordering rules of the four-step NTT block in the same
way, at LOG_N_MAX 12, and five of them are proved. The assumptions of each harness, and the assertion that
checks each of them on its unit in simulation, are listed in
``dv/formal/README.rst``.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof assertions
     - Checker assertions
   * - Both queues keep their order, lose or duplicate no entry, and are
       pushed and popped by the register block only within their levels.
     - ``ntt_queue``: ``a_order``, ``a_kept``, ``a_level``, ``a_flags``,
       ``a_no_overflow``, ``a_no_underflow``, ``a_submit``, ``a_cpl_pop``
     - ``frs_ntt_top_chk``: ``a_jq_order``, ``a_cq_order``,
       ``frs_ntt_regs_chk``: ``a_push_full``, ``a_pop_empty``,
       ``frs_fifo_chk``: ``a_level``, ``a_flags``
   * - Every accepted job is queued, running or completed. Jobs start in
       order and one at a time, and each started job gets exactly one
       completion entry with its own tag.
     - ``ntt_ctrl``: ``a_jobs_owed``, ``a_pop_idle``, ``a_cpl_running``,
       ``a_busy``, ``a_start_order``, ``a_cpl_owner``
     - ``frs_ntt_top_chk``: ``a_jobs_owed``, ``a_start_once``,
       ``a_cpl_once``, ``a_busy``, ``a_jq_order``, ``frs_ntt_seq_chk``:
       ``a_entry``
   * - A job with an R error, a B error, a matching ABORT or a failed check
       phase completes under ``stop`` with the status of its first error.
       Any other job completes as OK or BAD_JOB without ``stop``.
     - ``ntt_ctrl``: ``a_fail_stop``, ``a_fail_status``, ``a_ok_status``,
       ``a_stop_in_job``
     - ``frs_ntt_seq_chk``: ``a_fail_stop``, ``a_fail_status``,
       ``a_ok_status``, ``a_stop_failed``
   * - ``stop`` rises within 5 cycles of the first error. Under ``stop`` the
       completion is written in the second cycle in a row in which setup, the
       core and both engines are idle and the completion queue has room, and
       an ended job completes in the first cycle with room.
     - ``ntt_ctrl``: ``a_fail_to_stop``, ``a_stop_exit``, ``a_ended_exit``
     - ``frs_ntt_seq_chk``: the same names
   * - No pass-2 read of a limb is issued while a pass-1 segment of that limb
       is held by the core or the write engine or awaits its B response.
     - ``ntt_barrier``: ``a_pass_barrier``
     - ``frs_ntt_top_chk``: ``a_pass_barrier``, ``frs_ntt_seq_chk``:
       ``a_pass_barrier``
   * - A read command names a region that the load holds and a row of its
       batch that has not been read, and a load starts only in a free region.
     - ``ntt_region``: ``a_cmd_region``, ``a_cmd_room``, ``a_load_start``
     - ``frs_ntt_core_chk``: ``a_cmd_region``, ``a_cmd_room``,
       ``a_load_free``
   * - The read engine keeps at most 256 beats in flight, counted from the
       AR register load to the R beat, issues bursts of at most 16 beats,
       takes and counts every R beat, issues nothing under ``stop``, and is
       idle only with nothing in flight.
     - ``ntt_dma_rd``: ``a_window``, ``a_window_port``, ``a_burst_len``,
       ``a_r_taken``, ``a_stop_no_ar``, ``a_idle``
     - ``frs_ntt_dma_rd_chk``: ``a_window``, ``a_window_port``,
       ``a_burst_len``, ``a_tag_under``, ``a_rready``,
       ``a_stop_no_burst``, ``a_idle``
   * - The write engine keeps at most 128 beats awaiting B. Every AW has
       NUM_LANES/4 W beats with WLAST on the last, no W beat comes before
       its AW is presented, every B is taken and counted, nothing is issued
       under ``stop``, and ``wr_idle`` is high only with nothing held or
       awaiting B.
     - ``ntt_dma_wr``: ``a_port_limit``, ``a_window``, ``a_awlen``,
       ``a_wlast``, ``a_w_after_aw``, ``a_b_taken``, ``a_stop_no_aw``,
       ``a_idle``
     - ``frs_ntt_dma_wr_chk``: ``a_tag_level``, ``a_window``,
       ``a_window_port``, ``a_aw_held``, ``a_wlast``, ``a_w_after_aw``,
       ``a_tag_under``, ``a_bready``, ``a_stop_no_burst``, ``a_idle``
   * - Once ``stop`` is high and nothing is open on the port (no AR or AW
       presented, every beat returned or every burst answered), the read
       engine is idle after 2 cycles and the write engine after
       64/(NUM_LANES/4) cycles, which is 16 at 16 lanes and 64 at 4 lanes.
     - ``ntt_dma_rd``: ``a_drain``, ``ntt_dma_wr``: ``a_drain``
     - ``frs_ntt_dma_rd_chk``: ``a_drain``, ``frs_ntt_dma_wr_chk``:
       ``a_drain``

.. list-table::
   :header-rows: 1

   * - Proof
     - Design under proof
     - Sizes
     - Induction depth
     - Result
   * - ``ntt_queue``
     - ``frs_ntt_regs`` and ``frs_ntt_queue``
     - queue depth 8 as built
     - 4
     - proved, 2 s, cover 2 s
   * - ``ntt_ctrl``
     - ``frs_ntt_top`` with setup, both engines and the core cut
     - NUM_LANES 4
     - 4
     - proved, 3 s, cover 20 s
   * - ``ntt_barrier``
     - ``frs_ntt_top`` with setup, both engines and the core cut
     - NUM_LANES 4
     - 4
     - proved, 2 s, cover 53 s
   * - ``ntt_region``
     - ``frs_ntt_core`` with the transform, twiddle unit, unload path and
       lane buffer cut
     - NUM_LANES 4
     - 3
     - proved, 4 s, cover not reached within 600 s
   * - ``ntt_dma_rd``
     - ``frs_ntt_dma_rd``, tag ring cut
     - NUM_LANES 16 (64 tags)
     - 3
     - not proved, no answer after 150 s
   * - ``ntt_dma_wr``
     - ``frs_ntt_dma_wr``, beat buffer cut
     - NUM_LANES 4 and 16
     - 3
     - proved, 5 s at 4 lanes and 2 s at 16 lanes, cover 2 s

``ntt_queue``, ``ntt_ctrl``, ``ntt_barrier``, ``ntt_region`` and
``ntt_dma_wr`` are complete proofs by k-induction with the smtbmc engine and
Bitwuzla, and they run in ``make formal``. The cover task of ``ntt_region``
does not reach ``c_two_loading`` within its 600 s time-out, so only its proof
task is in ``make formal``. ``ntt_dma_rd`` is not proved. Its induction gave
no answer with Bitwuzla or Yices, and abc pdr did not converge within 900 s,
so it stays out of ``make formal`` and its properties rest on the bound
checkers (Known issues, Four-step NTT block). The drain bound of the read
engine is therefore not proved.

The induction of ``ntt_region`` needs invariants on the unload path as well
as on the load. The unloader runs only on a region in the unloading state, a
region holds a done flag only while it is busy, a free region has every read
returned, and the output queue of the core holds one row marked last between
the last unload read and its pop, and none otherwise. Without the last of
these, the induction reaches a state in which an old last row clears
``ul_hold_reg`` while an unload runs, so that ``ul_start`` could fire again.

A cut unit can do anything, so ``ntt_ctrl`` holds for every behaviour of
setup, the engines and the core. ``ntt_barrier`` narrows the core by the two
promises listed in ``dv/formal/README.rst`` and takes ``wr_idle`` with the
meaning that ``ntt_dma_wr`` proves for it.

Coverage
--------

``make coverage`` runs the tests of ``dv/coverage/tests.list`` and the
``extra`` suite of ``dv/unit/*/tests.list`` under Verilator, built with
``--coverage-line`` and ``--coverage-user``. Tests that share a testbench,
macros and parameters share one model, and the models are built before any
test runs. The top-level tests run on the default build and on the build with
LOG_N_MAX 10, L_MAX 2 and NUM_BF 2. The unit tests add NUM_BF 2 and 4 in the
transform engine, the macro build of the RAM wrappers and the small builds of
the sequencer. ``dv/coverage/check.py`` merges the data of every test with
verilator_coverage and converts it to lcov format. It takes the line figure
from the lcov file and the branch figure from the merged data, because the
lcov file lists every coverage point as a branch.

The target fails when a test fails, when a test writes no coverage data,
when a data file holds a line that cannot be parsed, when line or branch
coverage is below 90%, or when a cover point of the test plan is not hit. A
test named in ``dv/known_failures.txt`` is the exception to the first two.
Its data is not counted, and the check prints its name and reason.
The per-file figures and uncovered lines are printed and written to
``build/coverage/files.txt``.

The figures count the Verilog files under ``rtl/`` only, and those of the
four-step NTT block are given apart (Four-step NTT block, Coverage of the
four-step NTT block). The checkers under ``rtl/sva/`` and the testbench are
not counted. Lines listed in ``dv/coverage/exclusions.txt`` are not counted
either, and each is given there with its reason.

Verilator counts the following:

- A line is counted when it lies in a block of procedural statements (the
  body of an always or initial process, an if or else arm, or a case item).
  It is hit when its block has run at least once in any instance.
  Continuous assignments, declarations and module instances are not counted
  as lines.
- A branch is each arm of an if, including an else that is not written,
  each arm of a conditional operator, in procedural code and in continuous
  assignments, and each case item. Verilator records case items as lines,
  and ``check.py`` counts them in both figures.
- ``frs_top.v``, ``frs_queue.v`` and ``frs_intt_agen.v`` hold neither, so
  they add nothing to the figures.
- Only code that some simulated build elaborates is instrumented. A generate
  branch that no build selects is absent from the data, so it is neither hit
  nor missed.

The following is not measured:

- Toggle and expression coverage (``--coverage-toggle``,
  ``--coverage-expr``). The terms of a condition are not covered one by one.
- The coverage method ``get_coverage()``, which returns 0 under Verilator.
  ``binsof`` is ignored, so a cross holds every pair of its coverpoints'
  bins. Bin hits are counted from the data file by ``check.py``.
- Cover properties that use the sequence operators ``or``, ``within`` or
  ``[->N]``, which Verilator does not check. No cover point uses them.

Cover points
------------

The cover points are covergroup bins of ``frs_cover``
(``dv/tb/frs_cover.sv``), which the top-level testbench instantiates. It
watches the register port and the memory port and keeps the host's view of
the block: the shadow and committed parameters of each slot, whether a commit
is in progress (from the accepted COMMIT to the SLOT_STATUS read that shows
VALID or INVALID), and each submitted job in order, with whether it has read
its input and reached reconstruction. The points of a job are sampled when its
completion entry is popped, from the entry last read from CPL_INFO. Since
jobs complete in submission order, the test fails if that entry's tag is not
the tag of the oldest job outstanding. Bins of several builds are merged by
name.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests that hit it
   * - ``cg_job.cp_lvl.one``
     - a job with L = 1 ends OK
     - l1_centering, back_to_back
   * - ``cg_job.cp_lvl.max``
     - a job with L = L_MAX ends OK
     - lmax_n12, minus_one_l24, half_q_l24
   * - ``cg_job.cp_log_n.log_n_10``
     - a job with logN 10 ends OK
     - most tests
   * - ``cg_job.cp_log_n.log_n_11``
     - a job with logN 11 ends OK
     - unsigned_output, back_to_back
   * - ``cg_job.cp_log_n.log_n_12``
     - a job with logN 12 ends OK
     - lmax_n12, abort
   * - ``cg_job.cp_log_n.log_n_13``
     - a job with logN 13 ends OK
     - none
   * - ``cg_job.cp_log_n.log_n_14``
     - a job with logN 14 ends OK
     - none
   * - ``cg_job.cp_log_n.log_n_15``
     - a job with logN 15 ends OK
     - none
   * - ``cg_job.cp_log_n.log_n_16``
     - a job with logN 16 ends OK
     - load_unload_race
   * - ``cg_job.cp_mode.ntt``
     - an NTT-domain job ends OK
     - most tests
   * - ``cg_job.cp_mode.coef``
     - a coefficient-domain job ends OK
     - coef_domain, abort_at_end
   * - ``cg_job.cp_output.signed_out``
     - a job on a signed slot ends OK
     - most tests
   * - ``cg_job.cp_output.unsigned_out``
     - a job on an unsigned slot ends OK
     - unsigned_output, half_q_l24
   * - ``cg_value.cp_value.minus_one``
     - a coefficient of a job with L = L_MAX that ends OK is -1 (signed)
       or Q_L - 1 (unsigned), so each of its residues is q_i - 1
     - minus_one_l24, half_q_l24
   * - ``cg_value.cp_value.half_pos``
     - a coefficient of a signed job with L of at least 2 that ends OK is
       (Q_L - 1)/2
     - half_q_l24, back_to_back
   * - ``cg_value.cp_value.half_neg``
     - as above, -(Q_L - 1)/2
     - half_q_l24, back_to_back
   * - ``cg_status.cp_status.ok``
     - an entry with status OK is popped
     - most tests
   * - ``cg_status.cp_status.bad_job``
     - an entry with status BAD_JOB is popped
     - bad_jobs
   * - ``cg_status.cp_status.slot_invalid``
     - an entry with status SLOT_INVALID is popped
     - bad_jobs, commit_checks, queues
   * - ``cg_status.cp_status.input_range``
     - an entry with status INPUT_RANGE is popped
     - input_range, bus_errors
   * - ``cg_status.cp_status.bus_error``
     - an entry with status BUS_ERROR is popped
     - bus_errors, random_faults_1
   * - ``cg_status.cp_status.aborted``
     - an entry with status ABORTED is popped
     - abort, abort_at_end
   * - ``cg_bus_error.chan_resp.r_x_slverr``
     - a BUS_ERROR entry names channel R and SLVERR
     - bus_errors
   * - ``cg_bus_error.chan_resp.r_x_decerr``
     - a BUS_ERROR entry names channel R and DECERR
     - bus_errors
   * - ``cg_bus_error.chan_resp.b_x_slverr``
     - a BUS_ERROR entry names channel B and SLVERR
     - bus_errors
   * - ``cg_bus_error.chan_resp.b_x_decerr``
     - a BUS_ERROR entry names channel B and DECERR
     - bus_errors
   * - ``cg_event.cp_event.slverr_limb_end``
     - an R beat answered with SLVERR is the last beat of a limb in the
       input of a submitted job
     - bus_errors
   * - ``cg_event.cp_event.abort_transform``
     - an ABORT names the running NTT-domain job before its first scratch
       read, and the job ends ABORTED
     - abort
   * - ``cg_event.cp_event.abort_recon_writes``
     - an ABORT names the running job after it reached reconstruction,
       with more AW than B handshakes so far, and the job ends ABORTED
     - abort, abort_at_end
   * - ``cg_event.cp_event.submit_then_commit``
     - a COMMIT is refused right after an accepted SUBMIT that names the
       same slot, with no other write between them
     - commit_order
   * - ``cg_event.cp_event.commit_then_submit``
     - a job is submitted on a slot whose commit is in progress and ends
       SLOT_INVALID
     - commit_order
   * - ``cg_event.cp_event.job_queue_full``
     - QUEUE_STATUS reads 16 jobs waiting
     - queues
   * - ``cg_event.cp_event.cpl_queue_full``
     - QUEUE_STATUS reads 16 completion entries
     - queues
   * - ``cg_event.cp_event.reset_transform``
     - reset falls while the newest started job has not reached
       reconstruction
     - reset_mid_job
   * - ``cg_event.cp_event.reset_recon``
     - reset falls while the newest started job is in reconstruction
     - reset_mid_recon
   * - ``cg_event.cp_event.reset_derive``
     - reset falls while a commit is in progress
     - reset_mid_job
   * - ``cg_event.cp_event.refused_submit``
     - a SUBMIT is answered SLVERR
     - queues
   * - ``cg_event.cp_event.refused_commit_locked``
     - a COMMIT of a slot named by an outstanding job is answered SLVERR
     - shadow_rewrite, commit_order
   * - ``cg_event.cp_event.refused_commit_busy``
     - a COMMIT of a slot whose commit is in progress is answered SLVERR
     - commit_order
   * - ``cg_event.cp_event.refused_shadow_cfg``
     - a SHADOW_CFG write is answered SLVERR
     - commit_order
   * - ``cg_event.cp_event.refused_shadow_limb``
     - a write of a SHADOW_Q or SHADOW_PSI register is answered SLVERR
     - commit_order
   * - ``cg_event.cp_event.refused_cpl_pop``
     - a CPL_POP is answered SLVERR
     - queues

The tests are those of ``dv/top/tests.list`` run under Verilator. The logN
bins of a build above its LOG_N_MAX cannot be hit in it, and the bins of all
builds are summed. ``cov_log_n_sweep`` runs a job at every logN of the
default build, so the bins of logN 13, 14 and 15 are hit there.

Four-step NTT block
-------------------

The four-step NTT block has a verification of its own, written from its
interface specification by engineers who did not read its RTL. Its
reference model, top-level testbench and test lists are described in
``dv/ntt/README.rst``. ``make test-model`` runs its cross-check against
galois, ``make test`` its unit benches (``dv/ntt/unit/*/tests.list``) and
top-level tests (``dv/ntt/top/tests.list``), and ``make test-long`` the tests
of ``dv/ntt/top/long.list``, among them the throughput tests of the
interface specification.

.. list-table::
   :header-rows: 1

   * - Bench
     - Unit
     - Expected values from
   * - dv/ntt/unit/core
     - ``frs_ntt_core`` with the twiddle unit and the unload path, with
       emulated read and write engines and setup
     - C direct sums of the pass formulas and a full-length transform
   * - dv/ntt/unit/setup
     - ``frs_ntt_setup``
     - C checks and table entries in 128-bit arithmetic
   * - dv/ntt/unit/unload
     - ``frs_ntt_twiddle`` and ``frs_ntt_unload``
     - C table products and factors, computed as direct powers of psi
   * - dv/ntt/unit/dma
     - ``frs_ntt_dma_rd`` and ``frs_ntt_dma_wr``
     - the bench's own memory and tag records

Its queues, job completion, pass barrier and write engine, with the write
engine's stop drain, are proved with SymbiYosys (Formal proofs, Four-step NTT
block proofs). The region ownership of reads, the read window, the read
engine's stop drain, the next-limb rule and the job barrier are checked by
the bound checkers in every simulation only.

The monitor clears its read and write beat totals at every reset, together
with the rest of its state, so ``perf`` compares the PERF counters with the
traffic since the last reset in any position of a multi-test run.
``ntt_perf_later`` runs it after ``smoke`` and ``abort``. Before the totals
were cleared that run failed with PERF_RD_BEATS 4,100 against 12,228 beats
seen.

Restart of the setup unit
~~~~~~~~~~~~~~~~~~~~~~~~~

The restart suite of the setup bench (``+suite=restart``) stops a job in
each phase of both setup units and starts the next job in the first cycle
that the unit's rule allows, with ``stop`` low and ``setup_idle`` high
(Four-step NTT block microarchitecture, frs_ntt_setup, Stop). The bench
finds the phases from the state registers of the check and table units.
Its parameter engine answers at once in this suite, so the new job loads
its slots while results of the stopped job can still leave the multipliers.
Each new job (two limbs, the other direction) is checked against the C
reference of the bench: the result of its check phase and every entry of
both tables, the CONST entries included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Phases in which the stop falls
   * - check unit
     - parameter command, parameter beats, slot load, Newton steps 0, 3 and
       7, the psi conversion (revolution 8) at each of its 16 slots, the
       first, a middle and the last squaring, the store of the first and
       of the last slot, the drain
   * - table unit
     - fetch, latch, the wait for a held buffer, the CONST writes, the LO,
       HI_TW and HI_FAC runs, the flush, a pending ``tbl_ready``

``setup_restart_n10`` stops for one cycle at logN 10, and
``setup_restart_n13_stop3`` for three cycles at logN 13, the shortest stop
of the sequencer. ``setup_restart_n10_verilator`` repeats the first under
Verilator. All three pass. On a copy of the tree outside the repository
with the setup RTL as it was before the live lines, the first fails after a
stop at slots 0 to 7 of the psi conversion and the second after slots 0 to
5, each time with a PSI_ORDER failure of limb 0 or 1 of the new job,
because a psi R mod q of the stopped job overwrote the psi just loaded.

Random streams of the four-step NTT block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mixed stream (``+test=mixed_stream``, ``dv/ntt/top/frs_ntt_stream.svh``)
runs good jobs and failing jobs of every kind in one sequence, from one
thread of register accesses. Up to nine jobs are submitted and not yet
popped, so up to eight can wait in the job queue behind the running one, and
failing jobs have others queued behind them. A good job is an ordinary
job, an in-place job, or a chained job that reads the destination of the job
submitted just before it, with its own scratch and a copy of its moduli, in
either direction. The first job of a stream runs at the stream's largest
logN and the second at its largest L. Other shapes are drawn at random,
limited by ``+log_n_hi``, ``+limbs_hi`` and ``+words_max`` (the largest N L).
The memory model's read latency (8 to 250 cycles), B latency (1 to 250) and
ready and valid rate (low on up to 40% of the cycles) change every few jobs.

About half of the jobs after the first two take a failure card from a
shuffled deck that holds each of the following once. The deck is refilled
when it is empty, and a stream fails unless it has used the whole first
deck.

.. list-table::
   :header-rows: 1

   * - Cards
     - Job
   * - PARAM, checks 1 to 5
     - one limb at random fails the check
   * - BAD_JOB, rules 1 to 5
     - logN 0, 9, LOG_N_MAX + 1 or 31, L 0, 65 or 127, one area not
       aligned, one area ending above 2^40, or one of six overlaps
   * - INPUT_RANGE, source
     - a source word of a random limb equal to q, above q, or with bit 36 or
       bit 63 set
   * - INPUT_RANGE, scratch
     - a scratch word changed as above once every pass-1 write of a random
       limb has its response, before pass 2 reads it
   * - BUS_ERROR, SLVERR and DECERR at five places
     - R on a parameter beat, on a source beat of a random limb and on a
       scratch beat of a random limb, B on a scratch write of limb 0 and on a
       destination write of a random limb
   * - ABORT, five cards
     - after a random share (up to three quarters) of the job's R beats, in
       the check phase after its first request, right after SUBMIT, with a
       good job of the same tag queued behind it, and a PARAM job while its
       parameter array is read

Between jobs the stream also writes ABORT with tags that no job has, and
with the tag of the job just submitted while STATUS shows that the job ahead
of it still waits too. Neither may change any outcome.

Every entry is popped in submission order and its tag, status, limb, phase,
check, channel and response are compared with the model. A bus error's
limb and phase follow from the address of the injection, and must also
match the response the monitor saw. An OK job must have every destination
word and the whole scratch image of the model, and a failed job must leave
the destination as the environment's image check requires
(``dv/ntt/README.rst``). Before a job that is planned to fail or may be
aborted is submitted, the stream takes a snapshot of the memory model's
backing store (``frs_mem_snap_take`` in ``dv/tb/frs_mem.c``). When the job
has been popped, every word written or changed since must lie in one of
these areas:

- the job's own destination and scratch, unless it ended with BAD_JOB or
  PARAM,
- the destination and scratch of the jobs that were ahead of it and not yet
  popped when the snapshot was taken,
- any area of the jobs submitted after it, which the test fills before
  submitting them.

The first comparison of a run also plants a word in the gap after the job's
last area, and must report exactly that word. The areas of a popped job are
returned to the unwritten state in the store and in every snapshot, so long
streams stay small.

The interface specification does not let the testbench see the cycle a job
leaves the queue or the cycle its entry is written, so an ABORT is judged by
the job's traffic at the cycle its write is taken:

.. list-table::
   :header-rows: 1

   * - Traffic of the job when the ABORT write is taken
     - Outcome required
   * - a first request seen, and still an R beat or two B responses to come
     - ABORTED, and no request later than 16 cycles after it
   * - no request yet, or all its traffic done
     - ABORTED or the model's outcome, and a job of the same tag queued
       behind it may also end ABORTED

Each build runs a short stream in ``make test`` and a long one in ``make
test-long``. The wall time is that of one simulation under the simulator on
the shared machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Build (LOG_N_MAX, NUM_LANES)
     - Jobs
     - logN, L, N L
     - Result
     - Wall time (s)
   * - ntt_mixed_stream
     - 17, 16
     - 120
     - 10 to 12, 1 to 8, up to 2^15
     - pass
     - 20
   * - ntt_layout_mixed_stream
     - 13, 4
     - 120
     - 10 to 12, 1 to 8, up to 2^14
     - pass
     - 15
   * - ntt_n12l8_mixed_stream
     - 12, 8
     - 120
     - 10 to 12, 1 to 8, up to 2^14
     - pass
     - 11
   * - ntt_mixed_stream_long
     - 17, 16
     - 150
     - 10 to 17, 1 to 64, up to 2^19
     - pass
     - 248
   * - ntt_layout_mixed_stream_long
     - 13, 4
     - 150
     - 10 to 13, 1 to 64, up to 2^17
     - pass
     - 133
   * - ntt_n12l8_mixed_stream_long
     - 12, 8
     - 150
     - 10 to 12, 1 to 64, up to 2^17
     - pass
     - 85

The lists run the mixed streams under the simulator only. A Verilator
model of the default build (the build command of ``dv/run_tests.py`` with one
job) passed the stream of ``ntt_mixed_stream`` once, with the same plusargs,
in 197 s. The model was built with the lint and style warnings off, as
the runner builds it, and Verilator gave no other warning.

Coverage of the four-step NTT block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` also runs the tests of ``dv/coverage/ntt_tests.list`` on
the top-level testbench of the block, at the default build (LOG_N_MAX 17,
NUM_LANES 16), the layout build (13, 4) and LOG_N_MAX 12 with NUM_LANES 8,
from one Verilator model per build. Each run takes several tests in turn,
each from reset. The figures of the block count the files
``rtl/frs_ntt_*.v`` and are reported apart from those of Forsterite-CRT,
against the same targets of 90% of lines and 90% of branches. The shared
building blocks (``frs_mont_mul``, ``frs_mul36``, ``frs_fifo`` and
``frs_ram_1r1w``) stay in the Forsterite-CRT figures, with the hits of both
blocks. ``frs_ntt_queue.v`` holds no procedural code and adds nothing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Make target
   * - lines of ``rtl/frs_ntt_*.v``
     - 100% (1,349 of 1,349)
     - at least 90%
     - ``make coverage``
   * - branches of ``rtl/frs_ntt_*.v``
     - 100% (603 of 603)
     - at least 90%
     - ``make coverage``
   * - cover points below
     - 63 of 63
     - every point
     - ``make coverage``
   * - excluded lines
     - 2, the default arms of the state cases of ``frs_ntt_seq`` and
       ``frs_ntt_regs``
     - unreachable only
     - ``make coverage``

The cover points are covergroup bins of ``frs_ntt_cover``
(``dv/ntt/tb/frs_ntt_cover.sv``), which is bound to ``frs_ntt_top`` and so
is compiled into every top-level simulation of the block. It reads the
descriptor of the job queue head when a job starts, the completion entry
when it is written, the sequencer state in the cycle of the first error or
abort of a job, and the handshakes at ``m_axi``. The window points count
beats at the port, from the AR handshake to the R beat and from the AW
handshake to the B response. A BAD_JOB rule is counted only for a
descriptor that breaks that rule alone, from the rules of the interface
specification (Jobs), and the shape bins name the build and are summed
over the builds by name.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
     - Tests that hit them
   * - ``cg_ntt_status.cp_status.ok``, ``cg_ntt_status.cp_status.bad_job``,
       ``cg_ntt_status.cp_status.param``,
       ``cg_ntt_status.cp_status.input_range``,
       ``cg_ntt_status.cp_status.bus_error``,
       ``cg_ntt_status.cp_status.aborted``
     - a completion entry with that status is written
     - OK in every run, the others in the error tests below
   * - ``cg_ntt_bad_job.cp_rule.log_n``, ``cg_ntt_bad_job.cp_rule.limbs``,
       ``cg_ntt_bad_job.cp_rule.align``, ``cg_ntt_bad_job.cp_rule.area_end``,
       ``cg_ntt_bad_job.cp_rule.overlap``
     - a BAD_JOB entry is written for a descriptor that breaks only the
       rule on logN, on L, on alignment, on the end of an area or on overlap
     - bad_jobs
   * - ``cg_ntt_param.cp_check.q_range``, ``cg_ntt_param.cp_check.q_even``,
       ``cg_ntt_param.cp_check.q_mod``, ``cg_ntt_param.cp_check.psi_range``,
       ``cg_ntt_param.cp_check.psi_order``
     - a PARAM entry names that check
     - param_checks
   * - ``cg_ntt_input_range.cp_phase.pass1``,
       ``cg_ntt_input_range.cp_phase.pass2``
     - an INPUT_RANGE entry names that phase
     - input_range
   * - ``cg_ntt_bus_error.chan_resp.r_x_slverr``,
       ``cg_ntt_bus_error.chan_resp.r_x_decerr``,
       ``cg_ntt_bus_error.chan_resp.b_x_slverr``,
       ``cg_ntt_bus_error.chan_resp.b_x_decerr``
     - a BUS_ERROR entry names that channel and response
     - bus_error
   * - ``cg_ntt_stop.cp_phase.validation``, ``cg_ntt_stop.cp_phase.check``,
       ``cg_ntt_stop.cp_phase.pass1``, ``cg_ntt_stop.cp_phase.barrier``,
       ``cg_ntt_stop.cp_phase.pass2``, ``cg_ntt_stop.cp_phase.finish``
     - the first error or abort of a job comes while the sequencer validates
       (from the pop to VAL_DECIDE), in SETUP or CHECK, in BATCH of pass 1,
       in BARRIER, in BATCH of pass 2 or in FINISH
     - abort and abort_sweep (validation, check), param_checks (check),
       bus_error (every phase but validation)
   * - ``cg_ntt_event.cp_event.job_queue_full``,
       ``cg_ntt_event.cp_event.cpl_queue_full``
     - the job queue or the completion queue becomes full
     - job_queue_full, cpl_queue_full
   * - ``cg_ntt_event.cp_event.in_place``
     - an in-place job ends OK
     - in_place, bad_jobs
   * - ``cg_ntt_event.cp_event.read_window_full``,
       ``cg_ntt_event.cp_event.write_window_full``
     - 256 read beats are in flight, or 128 write beats await their B
       response
     - read_rate, logn_sweep
   * - ``cg_ntt_shape.cp_shape.default_log_n_10_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_10_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_11_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_11_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_12_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_12_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_13_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_13_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_14_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_14_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_15_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_15_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_16_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_16_inverse``,
       ``cg_ntt_shape.cp_shape.default_log_n_17_forward``,
       ``cg_ntt_shape.cp_shape.default_log_n_17_inverse``
     - a job of that logN and direction ends OK on the default build
     - ``cov_ntt_default_sweep``
   * - ``cg_ntt_shape.cp_shape.layout_log_n_10_forward``,
       ``cg_ntt_shape.cp_shape.layout_log_n_10_inverse``,
       ``cg_ntt_shape.cp_shape.layout_log_n_11_forward``,
       ``cg_ntt_shape.cp_shape.layout_log_n_11_inverse``,
       ``cg_ntt_shape.cp_shape.layout_log_n_12_forward``,
       ``cg_ntt_shape.cp_shape.layout_log_n_12_inverse``,
       ``cg_ntt_shape.cp_shape.layout_log_n_13_forward``,
       ``cg_ntt_shape.cp_shape.layout_log_n_13_inverse``
     - the same on the layout build
     - ``cov_ntt_layout_sweep``
   * - ``cg_ntt_shape.cp_shape.n12l8_log_n_10_forward``,
       ``cg_ntt_shape.cp_shape.n12l8_log_n_10_inverse``,
       ``cg_ntt_shape.cp_shape.n12l8_log_n_11_forward``,
       ``cg_ntt_shape.cp_shape.n12l8_log_n_11_inverse``,
       ``cg_ntt_shape.cp_shape.n12l8_log_n_12_forward``,
       ``cg_ntt_shape.cp_shape.n12l8_log_n_12_inverse``
     - the same on the build with LOG_N_MAX 12 and NUM_LANES 8
     - ``cov_ntt_n12l8_sweep``

Two directed tests were written for lines that no other test reached. Both
check every entry and image against the model, and both also run under the
simulator in ``dv/ntt/top/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - abort_sweep
     - ABORT after a good and a bad descriptor, one cycle later each time,
       so that it lands in every cycle of validation, in the one cycle of
       SETUP and early in the check phase
   * - param_page
     - parameter arrays of 3 and 36 limbs that start 32 and 64 bytes before
       a 4 KiB page ends, so that the read engine cuts a burst at the page

The three models and the six runs were timed one at a time at the lowest
priority, beside a layout that held the machine, so they are upper bounds.
The models were built with one compile job each, where ``dv/run_tests.py``
gives a coverage build four.

.. list-table::
   :header-rows: 1

   * - Build
     - Model build (s)
     - Run
     - Tests
     - Run time (s)
   * - default
     - 289
     - ``cov_ntt_default_sweep``
     - logn_sweep at L = 1
     - 56.7
   * - default
     - 
     - ``cov_ntt_default_errors``
     - perf, bad_jobs, param_checks, input_range, bus_error, abort,
       abort_sweep, param_page, in_place
     - 30.1
   * - layout
     - 106
     - ``cov_ntt_layout_sweep``
     - logn_sweep at L = 1, read_rate
     - 15.3
   * - layout
     - 
     - ``cov_ntt_layout_errors``
     - bus_error, abort, input_range, job_queue_full, cpl_queue_full,
       reset_mid_job
     - 26.9
   * - LOG_N_MAX 12, NUM_LANES 8
     - 117
     - ``cov_ntt_n12l8_sweep``
     - logn_sweep at L = 1, read_rate
     - 5.7
   * - LOG_N_MAX 12, NUM_LANES 8
     - 
     - ``cov_ntt_n12l8_mix``
     - perf, registers, bad_jobs, param_checks, input_range, bus_error,
       abort, abort_sweep, param_page, reset_mid_job, job_queue_full,
       cpl_queue_full, in_place, chain, irq, edge_residues, alternate,
       round_trip, random_stream
     - 75.7

The models took 512 s and the runs 210 s in all. The whole coverage set of
both blocks (87 runs) then passed from prebuilt models in 992 s with one
run at a time, and the Forsterite-CRT figures stayed at 2,428 of 2,428
lines, 908 of 908 branches and 42 of 42 cover points.

Key-switching engine
--------------------

The key-switching engine is verified at the top level by a testbench written
from its interface specification and the port list of ``frs_ks_top`` alone.
It drives the register port, serves ``m_axi`` from the Forsterite-CRT memory
model and checks every completion entry, the whole output and, after a job
that ends OK, every scratch limb (Y, E, W and Z) against a C reference
model. The bound checkers of ``rtl/frs_ks_sva.f`` are compiled into every
test. The files are in ``dv/ks``, described in Key-switching engine
verification.

Reference model
~~~~~~~~~~~~~~~

``dv/ks/model/frs_ks_model.c`` is called over DPI. It computes the sums of
the specification by other means than the block: every transform is a
full-length radix-2 transform in 128-bit arithmetic with the word order of
the specification, every conversion is a 128-bit sum of raw products reduced
once at the end, and ModDown is computed as written, with inverses by
extended Euclid. It also gives BAD_JOB, PARAM with its entry and check (the
INVERSE group by the Fermat multiply-back), and INPUT_RANGE with its area,
limb and step. ``dv/ks/model/crosscheck.py`` runs in ``make test-model``. It
compares the transforms with galois, every scratch limb and the output of
small jobs with a Python computation whose conversions are exact integer
(CRT) sums, the descriptor rules and parameter checks with Python's own
statement of them, and it checks the meaning of the result: with a hybrid
switching key for s' under s over Q and P, u0 + u1 s - d s' mod Q stays
below its noise bound for five (L, KL, K, α), and fails it when one
output word is changed.

Top-level testbench
~~~~~~~~~~~~~~~~~~~

``dv/ks/tb/tb_ks_top.sv`` runs the memory with 200 cycles of read latency
and every ready and valid low on a quarter of the cycles, and can draw the B
latency per burst from a long range so that write responses of different
units return late and in varied order against their issue. Its monitor
places every burst in a job, an area, a limb and a step, and fails a test on
an access outside the running job's areas, a read of a scratch limb before
every write of that limb has its response, a write before the used
parameter entries are read, a request later than 16 cycles after an error
or an abort, and ``irq`` rising with a burst outstanding. After every job,
memory outside its output and scratch areas must be unchanged.

Tests
~~~~~

``dv/ks/top/tests.list`` runs the main path first (log N 10, L = 3, K = 2,
α = 2), the shapes (L = 1, one digit, α = 1, K = 1 and K_MAX, KL
above L, every log N of a range, residues q - 1, chained jobs), long random
B latency, two tenants on limb 0 and a job after an abort, every descriptor
rule and overlap, every parameter check, INPUT_RANGE in d, the key and each
scratch datum, bus errors on R and B in each step, ABORT in each step, reset
in each step, the queues, the interrupt, the counters and random streams, at
the default, layout and smallest builds. The smallest build also runs under
Verilator in CI, and the default and layout builds in ``make test-extra``.
``dv/ks/top/long.list`` holds the two measured figures and log N 16, run by
``make test-long``, and ``dv/ks/top/extended.list`` the jobs at log N 13 to
15, the largest shapes and long streams, run by ``make test-ks-extended``
outside CI.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Requirement
     - Target and test
   * - butterfly utilization, N = 2^16, L = 24, K = 8, α = 8
     - 88.2%, 11,886,063 cycles
     - at least 80%
     - ``make test-long``, ks_utilization
   * - setup cycles, L = 24, K = 8, α 1 to 8
     - 12,763 at most
     - at most 50,000
     - ``make test-long``, ks_setup_cycles

The meet tests of ``tests.list`` present a request in the cycle in which it
meets another event on the same port or resource, for the cases whose
outcome the interface specification decides. Most of them first run the job alone with
a steady memory (24 cycles of read latency, 16 of B latency and no stalls)
to find the cycle of the event, then present the request at each cycle of a
window around it. Such a test fails unless one try is taken in the cycle of
the event itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Rule checked
   * - ks_small_meet_registers
     - smallest
     - A read waits while a write response is held and a write waits while
       read data are held, the read returning the old value. A bad job
       completes while the response of its SUBMIT is held, because the
       descriptor enters the queue with the write.
   * - ks_small_meet_abort_stray
     - smallest
     - An ABORT given while idle, one naming a job whose entry waits unread
       and one naming an unused tag all have no effect.
   * - ks_small_meet_submit_at_leave
     - smallest
     - A SUBMIT to a full job queue is refused in and before the cycle in
       which a job leaves it, and taken after that cycle.
   * - ks_small_meet_abort_at_leave
     - smallest
     - An ABORT of a queued job aborts it only when taken in or after the
       cycle in which the job leaves the queue.
   * - ks_small_meet_submit_at_entry
     - smallest
     - A SUBMIT taken in the cycle the running job writes its entry starts
       the next job after that cycle, and PERF_CYCLES grows by the cycle
       counts of both entries.
   * - ks_small_meet_abort_at_entry
     - smallest
     - An ABORT of a good or a bad job taken in or after the cycle of its
       completion entry leaves its status unchanged.
   * - ks_layout_meet_abort_after_b
     - layout
     - An ABORT taken after the last B response and before the entry gives
       ABORTED or the job's own status, with the output and scratch area
       complete either way.
   * - ks_small_meet_pop_at_entry
     - smallest
     - A CPL_POP is refused in and before the cycle in which an entry is
       written into the empty completion queue, and removes the entry after
       that cycle.
   * - ks_small_meet_pop_full
     - smallest
     - A slot freed by CPL_POP in the cycle a job ends is not free for that
       job's entry, which is written later, while a slot freed a cycle
       earlier takes the entry at once.
   * - ks_small_meet_pop_keeps_irq
     - smallest
     - A CPL_POP of the only entry in the cycle the next entry is written
       leaves ``irq`` high.
   * - ks_layout_meet_two_events
     - layout
     - An R beat that is both SLVERR and out of range, and an ABORT taken
       0 or 4 cycles after a failing R beat, may each be reported either
       way, and the entry carries the fields of the event it reports.
   * - ks_layout_meet_later_error
     - layout
     - An error more than 8 cycles after the first one of a job (a DECERR
       after a word out of range, or a word out of range after a SLVERR) is
       not reported.

Unit testbenches of the key-switching engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit has a bench of its own in ``dv/ks/unit``, with expected values from
a C reference written from the definitions over DPI or from the bench's own
model of the unit's protocol. ``xform`` checks both directions at every log N
of each NUM_BF, scaled
and unscaled inverses, round trips, loads from both sources and unloads to
both destinations with random stalls, and stop in mid-transform, and measures
the lane-busy fraction (``xf_measure``). ``bconv`` covers every S from 1 to
K_MAX, T up to L_MAX + K_MAX - 1, moduli just below 2^36 and small ones,
extreme source values, the skip rule of the target limb ids and stop mid-tile.
``mac`` runs the step-2 hand-over with three accumulators, the step-4 order
with the direct products between the combines, and stop. ``setup`` checks
every limb record, matrix entry and table against the reference, every
parameter check and its order, composite moduli, the tag rule of the tables
and stop in each phase followed by a job started in the first allowed cycle,
and measures the setup cycles (``ks_setup_measure``). ``dma`` runs both
engines against an AXI4 slave model with long random latencies and error
injection, and the two together so that the B counts drive the watermarks.
``seq`` checks the validation rules and the four command streams against its
own reference of the streams, and ``regs`` the register map, the refusals, the
interrupt, the counters and reset, with an access held across the rise of
reset. The Verilator runs of the sequencer and register benches, and of the
conversion bench at the layout build, are in CI, and the other Verilator runs
of the unit benches in ``make test-extra``.

Every wait of a unit bench has a bound in cycles, taken from a figure of the
specification with a margin (twice the setup target for a setup result) or
from the longest wait measured in passing runs with a margin of at least two,
and the transform, conversion and accumulator benches also fail when none of
the unit's ports moves for twice the memory latency plus 500 cycles. A hung
unit therefore ends its run by the bench's own check, in seconds. The
default-build runs of the transform and accumulator benches, like the
default-build top-level tests, simulate the RAM arrays as the macros that
synthesis maps them to (``FRS_MACROS``), which cut their simulation time by
half or more with the same cycle counts. One default-build run of each
(``xf_l16_bf8``, ``ks_mac_moduli_default``) keeps the flip-flop arrays.

Required tests
~~~~~~~~~~~~~~

Each required test of the block is traced below to the tests that check it.
A test is counted only when its checks can fail and when it compares every
field of the completion entry and, where the item asks for it, the whole
output and scratch area with the reference model. ``tests.list`` and
``long.list`` run in CI, except the runs of ``tests.list`` marked for the
extra suite, which run in ``make test-extra``. ``extended.list`` runs outside
CI.

.. list-table::
   :header-rows: 1

   * - Item
     - Tests
     - Builds
     - List
     - Result
   * - Reference model: full-length transforms, conversions as 128-bit sums
       reduced at the end, ModDown as in the Arithmetic section, expected Y,
       E, W and Z, and a cross-check with galois and of the noise of
       u0 + u1 s - d s' for several (L, K, α)
     - crosscheck.py
     - none (C model)
     - ``make test-model``
     - checked
   * - Top-level testbench: sparse memory, random ready and valid on every
       channel, 200 cycles of read latency, long random B latency, and every
       write address against the running job's output and scratch areas
     - every top-level test
     - default, layout, smallest
     - tests.list
     - checked
   * - 1, main path at log N 10, L 3, K 2, α 2
     - ks_smoke, ks_layout_smoke, ks_small_smoke
     - default, layout, smallest
     - tests.list
     - checked. The smallest build runs L 2, K 1, α 1, the largest shape
       it takes.
   * - 2, shapes: L = 1, α at or above L, α = 1, K = 1 and K_MAX,
       KL above L, log N 10 and LOG_N_MAX, residues q - 1 in d and the key,
       two chained key switches
     - ks_l1, ks_one_digit, ks_alpha1, ks_k_bounds, ks_kl_below,
       ks_logn_10_12, ks_minus_one, ks_chain, the layout and smallest runs of
       the same tests, ks_logn_16
     - default, layout, smallest
     - tests.list, with log N 16 in long.list and log N 13 to 15 in
       extended.list
     - checked
   * - 3, smallest and largest K on every build with the accumulator
       checker compiled in
     - ks_k_bounds, ks_layout_k_bounds, ks_small_shapes
     - default, layout, smallest
     - tests.list
     - checked
   * - 4, B responses of different clients in varied order under long B
       latency
     - ks_b_latency, ks_layout_b_latency, ks_small_b_latency
     - default, layout, smallest
     - tests.list
     - checked. The memory model answers B in issue order, as AXI requires
       for the single write ID, so only the interleaving of the clients'
       responses and their delays vary.
   * - 5, two tenants on limb 0 at the same log N back to back, and a job
       right after an abort in step 1
     - ks_tenants, ks_layout_tenants, ks_small_chain
     - default, layout, smallest
     - tests.list
     - checked
   * - 6, BAD_JOB for every range and alignment rule, every area ending past
       2^40 and every pair of overlapping areas, with no memory access
     - ks_bad_jobs, ks_area_top, ks_layout_bad_jobs, ks_small_bad_jobs
     - default, layout, smallest
     - tests.list
     - checked
   * - 7, PARAM for every entry check, equal Q moduli in two digits, a Q
       modulus equal to a P modulus and a composite modulus caught by
       INVERSE
     - ks_param_checks, ks_layout_param_checks, ks_small_param_checks
     - default, layout, smallest
     - tests.list
     - checked
   * - 8, INPUT_RANGE in d, in the key and in each scratch datum, with
       scratch changed between its write and its read-back
     - ks_input_range, ks_scratch_changed, ks_layout_input_range,
       ks_small_input_range
     - default, layout, smallest
     - tests.list
     - checked. Key limbs with a P and with a Q target and the scratch
       data Y, E, W and Z are also tried at exactly their own limb's modulus
       and at 2^36 - 1, with the job's moduli distinct. On the smallest
       build p_0 is a large prime, so a compare against a wrong, larger
       modulus is caught only at the other builds.
   * - 9, BUS_ERROR on R and on B in each step
     - ks_bus_error, ks_layout_bus_error, ks_small_bus_error
     - default, layout, smallest
     - tests.list
     - checked. B errors are injected in steps 1 to 4, because step 0
       writes nothing.
   * - 10, ABORT in each step, and the stop bound measured
     - ks_abort, ks_layout_abort, ks_small_abort, ks_perf_later
     - default, layout, smallest
     - tests.list
     - checked
   * - 11, reset in each step, and an access in the first cycle after reset
     - ks_reset_mid_job, ks_small_abort
     - default, smallest
     - tests.list
     - checked
   * - 12, full queues, a refused SUBMIT, the interrupt, the performance
       counters, and perf in any position of a run of several tests
     - ks_job_queue_full, ks_cpl_queue_full, ks_irq, ks_perf, ks_perf_later,
       ks_small_queues
     - default, smallest
     - tests.list
     - checked. PERF_LANE_BUSY must equal N log N / (2 NUM_BF) for each
       transform that the job's steps give, in ks_perf and in
       ks_utilization.
   * - 13, random streams of mixed shapes with failing, aborted and chained
       jobs queued behind good ones, and memory outside each job's output
       and scratch areas unchanged
     - ks_random_1, ks_layout_random, ks_small_random, and the long streams
       ks_random_long, ks_layout_random_long, ks_small_random_long
     - default, layout, smallest
     - tests.list, with the long streams in extended.list
     - checked
   * - 14, utilization of at least 80% over the budget job with the cycles
       of each step, and setup within 50,000 cycles at L 24, K 8 for every
       α
     - ks_utilization, ks_setup_cycles
     - default
     - long.list
     - checked, under the memory conditions that define the figures. The
       write responses share one ID and return in order, so a response can
       come more than 40 cycles after its last W beat when it waits behind
       an earlier one.
   * - Transform unit: both directions at every log N of NUM_BF 2, 4 and 8,
       scale, round trip, both sources and destinations with stalls,
       changing commands, stop, lane-busy fraction
     - the xf runs of the unit's list
     - LOG_N_MAX 10, 12, 13 and 16
     - tests.list
     - checked. Log N changes only from one job to the next, with the unit
       idle in between, as in the block.
   * - Conversion unit: every S and T, moduli near 2^36 and small, source
       values q_s - 1 and 2^36 - 1, stalls on every port, stop in a tile
     - the ks_bconv runs of the unit's list
     - default, layout, smallest, K_MAX 1 at LOG_N_MAX 16, K_MAX 8 at
       LOG_N_MAX 10
     - tests.list
     - checked. One stop of each run comes 40 cycles after the command,
       before the first output beat, and the others after the first output
       beat and 1 to 63 more, which the bench checks.

Mutants
-------

Thirty one-line faults were drawn once from the RTL by ``dv/mutants/draw.py``
and are listed with the test expected to catch each in
``dv/mutants/mutants.tsv``. They are deliberate test bugs and are applied
only to copies of the tree. ``dv/mutants/README.rst`` describes the draw, the
outcomes and the waivers. Of the thirty, 26 are killed by their tests, two
(m05, m09) are waived as equivalent with their reasons, and two (m08, m21)
are proved equivalent by SymbiYosys under the assumptions written in
``dv/formal/mutants/README.rst``.

Thirty more rows (m31 to m60) were drawn from the RTL of the four-step NTT
block alone, 15 of control logic and 15 of datapath. The rows of the DMA,
setup, core and unload units run against their own unit lists and those of
the register block, job queue and sequencer (ntt_ctrl) against the NTT
top-level list, because these have no bench of their own. Each row was run
with ``python3 dv/mutants/run.py --unit <unit> -j 1`` after the last change
to its unit's files, and every unit of the block is in ``make mutants``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Survivors
     - In ``make mutants``
   * - ntt_ctrl
     - 7
     - 6
     - m42, proved equivalent
     - yes
   * - ntt_dma
     - 7
     - 7
     - none
     - yes
   * - ntt_setup
     - 5
     - 5
     - none
     - yes
   * - ntt_core
     - 9
     - 8
     - m34, proved equivalent on a cut-down core
     - yes
   * - ntt_unload
     - 2
     - 2
     - none
     - yes

Three survivors were killed once a check was added for them: m56 of the core
by ``core_overlap``, a cycles-a-limb bound, m41 of the sequencer by
``ntt_param_checks`` on the new two-cycle stop check of ``frs_ntt_seq_chk``,
and m49 of the read engine by ``ntt_dma_rd_stop_idle``, which checks the
cycle in which ``rd_idle`` rises under ``stop``.
Every unit list of the block (``dv/ntt/unit/*/tests.list``) and the NTT
top-level list passed unmutated on the same RTL.
``dv/mutants/README.rst`` describes each survivor. No NTT row is waived.

Thirty more rows (m61 to m90) were drawn from the RTL of the key-switching
engine, 15 of control logic and 15 of datapath. Like the rows above, they
are deliberate test bugs and are applied only to copies of the tree. Each
row runs against a test of its unit's bench in ``dv/ks/unit``. The table
gives the last run of ``make mutants`` over these rows, and every unit of
the block is in it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Survivors
     - In ``make mutants``
   * - ks_ctrl
     - 1
     - 1
     - none
     - yes
   * - ks_seq
     - 5
     - 4
     - m74, proved equivalent
     - yes
   * - ks_setup
     - 8
     - 7
     - m84, proved equivalent
     - yes
   * - ks_dma
     - 4
     - 4
     - none
     - yes
   * - ks_xform
     - 4
     - 4
     - none
     - yes
   * - ks_mac
     - 4
     - 4
     - none
     - yes
   * - ks_bconv
     - 4
     - 3
     - m79, waived as equivalent
     - yes

m79 widens the idle condition of the conversion unit's planner, which the
unit's idle output masks in every reachable state. It is waived with that
argument in ``dv/mutants/waivers.tsv``, because a proof would need
invariants that tie the planner's counters to the loader and the issue
stage. The proofs of m74 and m84 and their assumptions are described in
Mutant proofs, with those of the other blocks.

``make garner-fault`` (``dv/garner_fault/run.py``) plants one more fault by
hand, on a copy of the tree: ``G_SPARE`` of ``frs_garner`` from 2 to 1,
which issues the last step of each tile one cycle earlier, 18 cycles after
the step whose running value it reads. It runs ``recon_l2l3`` and
``recon_l24`` on an unchanged copy, which must pass, and on the faulty copy,
where both must fail on the spare-cycle check of ``frs_garner_chk``. The
data stay right with one spare cycle, so only the check can catch it.

Run time
--------

``make ci`` runs two lanes side by side. The simulation lane runs
``test-model``, then ``test-sims`` (the tests of ``make test`` and ``make
test-long`` in one pool) and ``coverage``. The check lane, a second process,
runs ``lint``, ``elab``, ``formal``, ``mutant-proofs``, ``mutants`` and
``garner-fault``. The job count is the number of cores that ``nproc``
reports, which follows ``taskset``. When both lanes are done,
``dv/ci_times.py`` prints the wall and CPU time of every phase, the time of
each lane and the CPU time of all phases together.

``dv/run_tests.py`` builds each Verilator model once per testbench, macros
and parameters, on threads of its own, with line and branch coverage
compiled in, and keeps it in ``build/models``. ``test-sims`` also builds the
models of ``make coverage``, so that coverage starts with its models ready.
A model is reused only while its build command, apart from the job count,
and every source file under ``rtl``, ``dv`` and ``sw/include`` are
unchanged. Each command runs in a process group of its own, and a time-out
stops the whole group.

Tests start longest first, and a worker never waits for a model while
another test could run. The expected time of a test is its row in
``dv/test_times.tsv``, or its time limit when the table has none. Models
start in order of their recorded build time plus the longest test that needs
them. Every run writes the wall and CPU time of each test and model build to
``times.tsv`` in its build folder, and ``make test-times`` generates
``dv/test_times.tsv`` from those of ``make ci`` with ``dv/update_times.py``.
The table is not edited by hand. It now holds every test and model build
of the idle 8-core run recorded under Measured runs.

Each test runs once
~~~~~~~~~~~~~~~~~~~

Every testbench still runs under both simulators, and the coverage figures
come from the Verilator runs, but a test is no longer repeated.

.. list-table::
   :header-rows: 1

   * - Change
     - Lines
   * - The NTT top-level tests no longer run a second time under Verilator.
       ``ntt_default_verilator``, ``ntt_layout_verilator`` and
       ``ntt_n12l8_verilator`` remain, so the NTT testbench still runs under
       Verilator at every build of the list.
     - 40 lines of ``dv/ntt/top/tests.list``
   * - A Forsterite-CRT top-level test with a twin of the same seed in
       ``dv/coverage/tests.list`` runs only there, under Verilator with
       coverage, with the same checks and seed.
     - 25 simulator lines and the Verilator lines
       ``ntt_n10_l3_signed_verilator`` and ``recon_lanes_verilator`` of
       ``dv/top/tests.list``

Four tests with a coverage twin still run under the simulator as well.
``commit_burst_l24`` and ``load_unload_race`` print figures that are taken
from the simulator run, and ``random_1`` and ``random_faults_1`` start from a
random two-state design state, which only the simulator run sets. The list
of moved tests is given at the top of ``dv/top/tests.list``.

A failure of a moved test fails ``make coverage`` and with it ``make ci``,
because the runner exits with 1 and ``check.py`` fails on a test without
data. This was checked with a copy of ``cov_registers`` whose cycle watchdog
was set to 300 cycles, run by ``make coverage`` from a list of its own under
``dv/ci_times.py``. The test failed on the watchdog, the target exited with 2,
and the phase was recorded as failed, which stops the simulation lane.

Model build
~~~~~~~~~~~

Verilator registers every coverage point of a model in one start-up
function. For the default top-level model it is 16,000 lines long
(``Vtb_top___024root__7__Slow.cpp``, 3.2 MB), and gcc spent more than ten
minutes on the output group that holds it at -O1. That compile was the long
one of CI, not the 5.2 MB file of per-cycle code
(``Vtb_top___024root__6.cpp``), which compiles in under a minute.
``dv/run_tests.py`` therefore passes ``OPT_FAST=-O1 OPT_GLOBAL=-O1
OPT_SLOW=-O0`` to the model's make, instead of -O1 in the C++ flags. Code
that runs once at start-up is compiled without optimization, and the
per-cycle code and the Verilator runtime stay at -O1. The three per-cycle
objects compared between the one-job builds, ``Vtb_top___024root__6.o``
among them, were identical byte for byte. Start-up code and
the C model, now compiled at -O1 instead of -Os, took under 0.2% of a
profiled run of ``lmax_n12``. Verilator's options that split output files
and functions were not tried.

The default top-level model with coverage (``tb_top``, LOG_N_MAX 16, L_MAX 24,
NUM_BF 8) was built with the runner's command before and after the change,
on the same 8-core machine, at the lowest priority, with per-file compile
times recorded. The one-job builds were given four output groups by hand
(``--output-groups 4``), as a four-job build makes them, while a layout and
other builds kept the load average between 12 and 16. The three-job builds
ran one after the other, at a load average between 6 and 14.

.. list-table::
   :header-rows: 1

   * - Build
     - Jobs
     - Wall time (s)
     - CPU time (s)
     - Longest compile (s)
   * - -O1 throughout
     - 1
     - 974
     - 962
     - 622, the group with the coverage registration
   * - start-up code at -O0
     - 1
     - 249
     - 246
     - 48, ``Vtb_top___024root__6.cpp``
   * - -O1 throughout
     - 3
     - 740
     - 913
     - 613, the group with the coverage registration
   * - start-up code at -O0
     - 3
     - 198
     - 298
     - 94, ``Vtb_top___024root__6.cpp``

Verilation itself took 34 to 44 s of each build.

Simulation threads, compiler cache and RAM macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each simulator run uses one thread (Tools). With the pool filling every
core, the simulator's own threads had more than doubled the CPU time of a
run without shortening the pool. A run also ends at its 20th error, so that
a faulted design whose assertion fires on every cycle ends by itself rather
than at the runner's time-out.

The Verilator runtime and the C models are compiled alike for every model,
so ``dv/run_tests.py`` builds the models through a compiler cache when one is
installed (``.ci/run`` installs ccache), kept beside the models. Only models
built at the same time compile those objects more than once.

The simulation time of the key-switching engine's default build was set by
the RAM wrapper's flip-flop arrangement of its 2^16-word arrays, not by its
logic: a job at log N 10 ran several times slower than at the layout
build. Its default-build top-level tests and most default-build runs of the
transform and accumulator benches therefore simulate the arrays as the
macros that synthesis maps them to (``FRS_MACROS``), with the same cycle
counts. The layout and smallest builds, and one default-build run of each of
those two benches, keep the flip-flop arrays.

Measured runs
~~~~~~~~~~~~~

With the key-switching engine, ``.ci/run`` was run from clean clones with an
empty HOME on the 8-core machine (23 GiB) three times.

The first run, on the idle machine before the simulator ran on one thread,
took 2,380 s (39.7 minutes) with 16,381 s of CPU time and failed in ``make
mutant-proofs`` on the time-out of the control task of proof m74, which was
then given a shorter depth.

The second run, limited to two cores by ``taskset -c 0,1``, ran on the tree
that first had one simulator thread a run, the compiler cache and the macro
arrangement of the default-build tests. The other six cores carried other
simulations and builds throughout, with a load average of the machine between
11 and 27 in its first half hour and 4 to 8 later. It took 5,543 s (92.4
minutes, against the limit of 100), ``make ci`` 5,513 s, and the phases used
10,996 s of CPU time. The simulation lane set the time (test-model 81 s,
test-sims 4,795 s with 8,065 s of CPU time, coverage 637 s), and every
simulation in it passed: 6,442, 338 and 1,088 model cross-checks, 444 unit,
top-level and long tests, and 87 coverage runs. The check lane passed lint,
elab, the formal proofs and the mutant proofs, and failed in ``make mutants``:
the faulted designs that the new error limit of the simulator had stopped
left no verdict of their bench in the log, and the mutant runner counts a run
without a verdict as an error (47 rows), so ``make garner-fault`` did not run
there. The simulator front end then gave such a run a failing verdict line,
and ``make mutants`` alone closed with 81 passed and 0 failed in 105 s on
the other six cores. The later commits of the final tree add the transform
bench's four log N 16 runs to CI (about 80 s of CPU time) and move the
default-build runs of the transform and accumulator benches to the macro
arrangement, which saves more than that.

The third run, of the final tree on the idle machine, is given in the table
below.

.. list-table::
   :header-rows: 1

   * - Run
     - Cores
     - ``.ci/run`` (s)
     - ``make ci`` (s)
     - CPU time of the phases (s)
     - Target
   * - final tree, idle machine
     - 8
     - 1,675 (27.9 minutes)
     - 1,647
     - 10,988
     - at most 30 minutes (aim)
   * - one thread, cache and macros, ``taskset -c 0,1``
     - 2
     - 5,543 (92.4 minutes)
     - 5,513
     - 10,996
     - at most 100 minutes

The final-tree run passed every phase: 6,442, 338 and 1,088 model
cross-checks, 448 unit, top-level and long tests, 87 coverage runs (100% of
the lines and branches of Forsterite-CRT and of the four-step NTT block), 26
formal proofs, the mutant proofs, ``make mutants`` with 81 passed and 0
failed (the key-switching rows: 27 killed, m74 and m84 proved, m79 waived)
and the Garner distance fault. The
simulation lane set the time (test-model 71 s, test-sims 1,172 s with
8,471 s of CPU time, coverage 405 s), and the check lane ended after 1,327 s
(lint 249 s, elab 10 s, formal 377 s, mutant-proofs 544 s, mutants 132 s,
garner-fault 15 s). The machine's load average rose to 33 while it ran.

The figures below are from before the key-switching engine.

``.ci/run`` was run twice on the tree of both blocks before the virtual
environment of ``.ci/run``, the live lines of the setup unit and the tests
that came with them, each time from a clean clone with an empty HOME, on the
same machine with 8 cores and 23 GiB of memory: once on the otherwise idle
machine, and once limited to two cores by ``taskset -c 0,1`` while the other
six cores stayed idle. Both passed, with 6,442 and 338 model cross-checks,
266 unit, top-level and long tests, 87 coverage runs (100% of the lines and
branches of both blocks, 42 and 63 cover points), 26 formal proofs, 4 mutant
proofs, 54 mutants killed, 4 proved and 2 waived, and the Garner distance
fault caught.

.. list-table::
   :header-rows: 1

   * - Run
     - Cores
     - ``.ci/run`` (s)
     - ``make ci`` (s)
     - CPU time of the phases (s)
     - Target
   * - idle machine
     - 8
     - 725 (12.1 minutes)
     - 721
     - 4,386
     - at most 30 minutes
   * - ``taskset -c 0,1``
     - 2
     - 2,205 (36.8 minutes)
     - 2,201
     - 4,229
     - at most 100 minutes

.. list-table::
   :header-rows: 1

   * - Lane
     - Phase
     - idle, 8 cores, wall (s)
     - 2 cores, wall (s)
     - idle, 8 cores, CPU (s)
     - 2 cores, CPU (s)
   * - simulations
     - ``test-model``
     - 17
     - 17
     - 18
     - 17
   * - simulations
     - ``test-sims``
     - 459
     - 1,778
     - 3,162
     - 3,019
   * - simulations
     - ``coverage``
     - 246
     - 405
     - 727
     - 704
   * - checks
     - ``lint``
     - 88
     - 119
     - 57
     - 67
   * - checks
     - ``elab``
     - 4
     - 4
     - 2
     - 2
   * - checks
     - ``formal``
     - 233
     - 269
     - 129
     - 135
   * - checks
     - ``mutant-proofs``
     - 86
     - 148
     - 66
     - 73
   * - checks
     - ``mutants``
     - 62
     - 278
     - 211
     - 199
   * - checks
     - ``garner-fault``
     - 7
     - 21
     - 14
     - 13
   * - both
     - ``make ci``, whole
     - 721
     - 2,201
     - 4,386
     - 4,229


On two cores the check lane ends after 839 s, and ``test-sims`` (1,778 s)
and ``coverage`` (405 s) set the time. The longest chain of either run is
the build of the default top-level model with coverage followed by its
coverage tests. No test is left out on machines with fewer cores. A
validation run of the same tree on 8 cores, at the lowest priority beside
equivalence proofs, took 1,038 s.

