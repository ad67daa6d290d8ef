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
specification does not say which inverses are derived or how. The model tests
the inverses of N and psi_i by Fermat's little theorem, which fails for the
composite moduli it makes, and expects INVERSE, but the block commits a
composite q_0 as VALID. The case ``stream_composite`` fails for that reason
and is listed in ``dv/known_failures.txt``.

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
