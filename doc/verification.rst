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
