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
     - the model cross-check and every test of the ``ci`` suite in
       ``dv/unit/*/tests.list`` and ``dv/top/tests.list``
   * - ``make test-extra``
     - the unit testbenches under the second simulator (Verilator)
   * - ``make test-long``
     - the tests of ``dv/top/long.list``
   * - ``make mutants``
     - the planted faults of ``dv/mutants/mutants.tsv`` against their tests
   * - ``make mutant-proofs``
     - the equivalence proofs of the surviving mutants m08 and m21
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
L_MAX, back-to-back jobs on different slots), the corner values (every
residue q_i - 1, coefficients at and around +-(Q-1)/2, Q just below and
above a multiple of 64 bits), commits racing jobs, the error and abort paths,
reset in mid-traffic, random traffic, and the builds with NUM_BF 2 and 4,
LOG_N_MAX 12 with L_MAX 6, and LOG_N_MAX 10 with L_MAX 2. The measured
figures of the README come from the ``MEASURE`` lines these tests print.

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
     - Montgomery multiplier
     - 128-bit C arithmetic
   * - dv/unit/intt
     - transform engine, polynomial buffer and twiddle unit
     - C negacyclic inverse NTT
   * - dv/unit/recon
     - Garner, reconstruction and packer chain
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

The figures count the Verilog files under ``rtl/`` only. The checkers under
``rtl/sva/`` and the testbench are not counted. Lines listed in
``dv/coverage/exclusions.txt`` are not counted either, and each is given
there with its reason.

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
builds are summed. No test of the coverage set runs a job with logN 13, 14 or
15, so those three points are missed and ``make coverage`` fails on them.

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
