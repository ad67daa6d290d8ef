# Forsterite-CRT

Forsterite-CRT is the decryption back end of an RNS fully homomorphic
encryption system. It takes the residues of a polynomial under up to 24 primes
below 2^36, runs a negacyclic inverse NTT on every limb, and reconstructs each
coefficient by a Garner mixed-radix CRT and Horner evaluation into an integer of
up to 864 bits, written as 64-bit words. The block is written in Verilog-2005
and verified with a SystemVerilog testbench and a C reference model.

```
 s_axil --> frs_regs <--> frs_queue --> frs_seq (commands and status)
               |    \                      |
              irq    frs_slots <--> frs_derive
                        | constants
                        v
 m_axi R --> frs_dma_rd --+--> frs_intt (poly buffer, twiddles) --unload--+
                          |                                               |
                          +--> frs_garner --digits--> frs_recon --> frs_packer
                                                                          |
 m_axi AW/W <-- frs_dma_wr <----------------------------------------------+
```

## Features

- Negacyclic inverse NTT for N = 2^10 to 2^LOG_N_MAX with NUM_BF
  Gentleman-Sande butterflies on pipelined 36-bit Montgomery multipliers, a
  ping-pong polynomial buffer of 4 NUM_BF banks per half, and two-level
  twiddle tables rebuilt during the previous limb.
- Garner CRT on 16 lanes and Horner reconstruction on 16 lanes with 864-bit
  accumulators, with signed (centered) or unsigned output.
- Coefficient-domain input mode that skips the transform.
- Four parameter slots with shadow copies, commit-time derivation and checking
  of every constant on a dedicated engine, generation numbers and lock counts.
- 16-entry job queue and completion queue, abort by tag, a status for every
  job and a level interrupt.
- AXI4-Lite register port, and a 256-bit AXI4 master with 40-bit addresses and
  up to 16 read and 8 write bursts in flight.
- Build parameters LOG_N_MAX (10 to 16), L_MAX (2 to 24) and NUM_BF (2, 4, 8).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, registers, jobs, slots, memory formats, measured figures |
| doc/architecture.rst | units and their interfaces |
| doc/verification.rst | testbenches, reference model, test lists, coverage, proofs, mutants |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/known_issues.rst | unmet targets, failing checks and weaknesses |
| syn/pnr/README.rst | the layout of the layout build and its routed netlist |
| dv/gls/README.rst | the gate-level test and the reset test of the netlist |
| sw/include/frs_regs.h | register header for software |
| tools/README.rst | tool versions and which tool runs each step |

## Release

This is release 1.0 of the block, and the VERSION register reads 0x00010000.
Every feature of the interface specification is built and tested, and no
data corruption or hang is known. `make synth` passes: both builds meet
2.60 ns after the 80 ps setup uncertainty, since the Garner issue order
interleaves two rows and the Garner multiplier forms m q over one more stage
(doc/architecture.rst). The whole top of the layout build is laid out by
`make pnr-top` with every net routed, no router DRC violation, no violation
in the drawn layout and no negative slack at WC and BC, and every job of
`make signoff` passes on it: each unit and part of the synthesized and of
the routed netlist is proved against the RTL, and the gate-level test and
the reset test from X pass on the routed netlist. doc/known_issues.rst
lists the gaps and weaknesses.

## Building and testing

The test command is `make ci`. `.ci/run` installs the Debian packages it
needs, creates a Python virtual environment in `build/venv` (or `CI_VENV`)
with the `python3` of the PATH, installs galois there and runs `make ci`
with `PYTHON` set to that environment's interpreter, so it also works where
`python3` is the distribution's own, which refuses pip installs. Make
targets given to `.ci/run` run instead of `make ci`. `make ci` runs the
first nine targets of this table in two lanes side by side, the simulations
(`test-model`, then `test-sims`, which runs `make test` and `make test-long`
in one pool, then `coverage`) and the checks (`lint`, `elab`, `formal`,
`mutant-proofs`, `mutants`, `garner-fault`), with as many jobs as the cores
it may use, and prints the wall and CPU time of every phase and the CPU time
of the whole run (doc/verification.rst, Run time). The three blocks are covered
where a target names them. With the key-switching engine, `.ci/run` took
1,675 s (27.9 minutes) on the idle 8-core machine with 10,988 s of CPU time,
and 5,543 s (92.4 minutes) limited to two cores on a slightly earlier tree,
against the aim of 30 minutes and the limit of 100 (Verification, Run time). Each test runs under one simulator only. A
top-level test that has a coverage twin of the same seed runs only in
`make coverage`, under Verilator, and every testbench still runs under both
simulators.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build of every block |
| `make test` | model cross-checks against galois, then the unit and top-level tests of the test lists |
| `make test-long` | the tests of dv/top/long.list, dv/ntt/top/long.list and dv/ks/top/long.list |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | planted one-line faults run against their tests |
| `make mutant-proofs` | equivalence proofs of the surviving mutants |
| `make formal` | SymbiYosys proofs of the ordering, ownership, completion and progress properties of Forsterite-CRT and the four-step NTT block |
| `make coverage` | line, branch and cover-point coverage of the coverage set under Verilator |
| `make garner-fault` | the Garner issue distance shortened by one cycle on a copy of the tree, which the Garner checker must catch |
| `make test-extra` | the extra suite: the Verilator runs of the unit testbenches that CI leaves out, the key-switching engine's default and layout builds under Verilator, and the longest unit runs under the simulator |
| `make synth` | synthesis of the default and the layout build for ASAP7 at the slow corner (`synth-full`, `synth-pnr`) |
| `make pnr` | layout of the whole top of the layout build, its report, then `make signoff` |
| `make signoff` | equivalence of the synthesized and routed netlists with the RTL, and the gate-level test and the reset test from X on the routed netlist |
| `make synth-ntt`, `make pnr-ntt`, `make signoff-ntt` | the same three steps for the four-step NTT block |
| `make synth-ks` | synthesis of the key-switching engine at its default and layout builds (`synth-ks-full`, `synth-ks-layout`) |
| `make test-ks-extended` | the larger jobs of the key-switching engine, dv/ks/top/extended.list |

`make synth`, `make pnr` and `make signoff`, their NTT twins, `make synth-ks`
and `make test-ks-extended` run outside CI. The shipped
builds are the default (LOG_N_MAX 16, L_MAX 24, NUM_BF 8), the layout build
(LOG_N_MAX 12, L_MAX 6), LOG_N_MAX 10 with L_MAX 2 and NUM_BF 2, and NUM_BF 4.
The full size is synthesized and timed by `make synth`. The layout runs at
the layout build only. `make pnr` lays out the whole top as one block, with
the units, and the parts of `frs_intt` and `frs_garner`, kept as modules, so
that the routed netlist is proved module by module (syn/pnr/README.rst).
The tools used for each step are listed in tools/README.rst.

## Measured results

The cycle figures are printed by the named tests (lines starting with
`MEASURE` in their logs), with 200-cycle read latency and ready low on 25% of
the cycles of every AXI channel. Each test fails when its figure misses the
target.

| Figure | Measured | Target | Test (make target) |
|---|---|---|---|
| Butterfly utilization, N = 2^16, L = 24, NUM_BF 8 | 97.2% | at least 85% | utilization_n16_l24 (`make test-long`) |
| Reconstruction cycles per coefficient, N = 2^10, L = 2 / 12 / 24 | 1.62 / 6.67 / 23.16 | at most L | recon_rate_n10 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^12, L = 2 / 12 / 24 | 1.21 / 5.23 / 19.19 | at most L | recon_rate_n12 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^16, L = 24 | 17.96 | at most L | utilization_n16_l24 (`make test-long`) |
| Four back-to-back L = 24 commits, cycles from each COMMIT write | 9,296 / 18,733 / 27,610 / 36,739 | at most 50,000 | commit_burst_l24 (`make test`) |
| Job cycle count with commits on other slots, against the same job alone | 39,931 against 39,931 (0.0%) | within 2% | commit_during_job (`make test`) |
| Line and branch coverage of the Forsterite-CRT files of rtl/, cover points of the test plan | 100% of lines (2,428 of 2,428), 100% of branches (908 of 908), 42 of 42 cover points | at least 90% each, every cover point | `make coverage` |

Every L from 2 to 24 meets the reconstruction target at N = 2^10 and 2^12
with the Garner issue order of two interleaved rows (doc/architecture.rst);
the tightest case is N = 2^10 at L = 24, 3.5% under the limit (23.10 with
the row order before it).

Reconstruction cycles per coefficient at every L, from `recon_rate_n10` and
`recon_rate_n12` (`make test`):

| L | N = 2^10 | N = 2^12 |
|---|---|---|
| 2 | 1.62 | 1.21 |
| 3 | 1.78 | 1.29 |
| 4 | 2.15 | 1.54 |
| 5 | 2.58 | 1.89 |
| 6 | 2.96 | 2.24 |
| 7 | 3.37 | 2.60 |
| 8 | 3.90 | 2.98 |
| 9 | 4.37 | 3.35 |
| 10 | 4.99 | 3.83 |
| 11 | 5.79 | 4.50 |
| 12 | 6.67 | 5.23 |
| 13 | 7.61 | 6.02 |
| 14 | 8.64 | 6.89 |
| 15 | 9.73 | 7.82 |
| 16 | 10.92 | 8.81 |
| 17 | 12.15 | 9.88 |
| 18 | 13.50 | 11.02 |
| 19 | 14.91 | 12.21 |
| 20 | 16.42 | 13.48 |
| 21 | 17.98 | 14.80 |
| 22 | 19.65 | 16.21 |
| 23 | 21.37 | 17.67 |
| 24 | 23.16 | 19.19 |

Synthesis for ASAP7 (RVT, slow corner) at 2.60 ns, with a setup uncertainty
of 80 ps in the constraints. The slack is that of the synthesis tool's layout
estimate, which counts the buffers, wires and clock tree that layout adds.

| Build | Worst setup slack | Cells | Area | Make target |
|---|---|---|---|---|
| default (LOG_N_MAX 16, L_MAX 24, NUM_BF 8) | +17 ps | 766,077 | 463,491 um^2 | `make synth-full` |
| layout (LOG_N_MAX 12, L_MAX 6, NUM_BF 8) | +10 ps | 677,213 | 137,505 um^2 | `make synth-pnr` |

The latest path of the default build runs in `frs_garner`, from the read
register of a digit macro to the K_i - v_j operand register of a lane, and
that of the layout build in a multiplier of a butterfly lane, from the
product a b to a partial product of m q. Both runs are of the final RTL,
and the layout build keeps the parts of `frs_intt` and `frs_garner` as
modules, which is the netlist that `make pnr-top` lays out and `make
equiv-synth` proves.

Cells and area by unit, from the same runs (area in um^2):

| Unit | Default cells | Default area | Layout cells | Layout area |
|---|---|---|---|---|
| frs_regs | 1,072 | 146.4 | 1,073 | 146.8 |
| frs_queue | 14,118 | 2,068.3 | 14,118 | 2,068.1 |
| frs_slots | 29,476 | 13,107.3 | 8,814 | 3,468.6 |
| frs_derive | 51,858 | 8,088.8 | 47,963 | 7,524.4 |
| frs_seq | 21,514 | 3,191.3 | 11,171 | 1,623.6 |
| frs_dma_rd | 6,220 | 921.3 | 6,226 | 918.5 |
| frs_dma_wr | 2,464 | 1,264.7 | 2,464 | 1,264.6 |
| frs_intt | 243,625 | 336,512.8 | 306,704 | 64,074.7 |
| frs_garner | 184,260 | 65,009.8 | 180,979 | 41,349.4 |
| frs_recon | 203,563 | 32,146.3 | 94,444 | 14,612.3 |
| frs_packer | 7,896 | 1,032.6 | 3,246 | 453.0 |
| frs_top glue | 11 | 1.0 | 11 | 1.0 |

The layout build is laid out whole by `make pnr-top`, from the netlist of
`make synth-pnr` of the final RTL with the parts of `frs_intt` and
`frs_garner` kept as modules and the logic behind unread module outputs
kept (syn/pnr/README.rst, Dead logic). It is timed at 2.60 ns with the same
80 ps setup uncertainty and the port delays of the top-level constraints, at
the slow (WC) and fast (BC) corners. The figures are printed by `make
pnr-top-report`, and slack is in ps (worst, with the total in parentheses).
The flow took 2,151 s with 8 threads on an 8-core machine whose one-minute
load averaged 12.2 (single simulations and proofs at the lowest priority
beside it).

| Block | Cells | Area (um^2) | WC setup | WC hold | BC setup | BC hold | Unrouted nets | Router DRC | Drawn DRC |
|---|---|---|---|---|---|---|---|---|---|
| frs_top, whole | 896,762 | 154,525 | 118.2 (0) | 24.4 (0) | 766.0 (0) | 13.0 (0) | 0 | 0 | 0 |

This is the one layout of the block. The units are no longer laid out on
their own.

Equivalence of the synthesized netlist (`make equiv-synth`) and of the
routed netlist of the whole top (`make equiv-pnr`) with the final RTL. Every
job proved within the budget that tools/README.rst gives. A unit with parts
is proved as each part alone and as the unit with its parts as black boxes.
The proof of the `frs_top` wiring keeps `frs_dma_rd` and `frs_garner` open,
with the Garner parts as black boxes, and the proof of `frs_dma_rd` in the
routed netlist leaves out `tw_col[1:0]`, which the RTL ties to 0, no module
reads, and layout left without a driver (syn/pnr/README.rst, Dead logic).
Both sets ran together as 6 jobs of 2 threads each on 8 cores, beside other
proofs, in 1,428 s of wall time.

| Job | Synthesized, proved in (s) | Routed, proved in (s) | Budget (s) |
|---|---|---|---|
| frs_regs | 2 | 1 | 3,600 |
| frs_queue | 2 | 3 | 3,600 |
| frs_slots | 12 | 9 | 3,600 |
| frs_derive | 78 | 83 | 3,600 |
| frs_seq | 7 | 9 | 3,600 |
| frs_dma_rd | 3 | 3 | 3,600 |
| frs_dma_wr | 2 | 2 | 3,600 |
| frs_intt: frs_intt_bf | 3 | 2 | 600 |
| frs_intt: frs_mont_mul-lane | 13 | 13 | 900 |
| frs_intt: frs_mont_mul-twiddle | 11 | 6 | 900 |
| frs_intt: frs_twiddle | 210 | 203 | 2,400 |
| frs_intt: frs_poly_buf | 86 | 83 | 1,800 |
| frs_intt: frs_intt_unload | 1 | 2 | 600 |
| frs_intt: frs_intt_agen | 1 | 1 | 600 |
| frs_intt, parts as black boxes | 2 | 2 | 600 |
| frs_garner: frs_garner_lane | 1 | 1 | 900 |
| frs_garner: frs_mont_mul-garner | 6 | 6 | 900 |
| frs_garner, parts as black boxes | 3 | 4 | 3,600 |
| frs_recon | 485 | 1,392 | 3,600 |
| frs_packer | 2 | 2 | 3,600 |
| frs_top wiring, other units as black boxes | 3 | 4 | 3,600 |

`make gls` (`ntt_n10_l3_signed`, every scratch and output word checked) and
`make reset-x` (resets of 1 and 8 cycles) pass on the routed netlist, in
22 s, 4 s and 2 s, the reset test with the Forsterite-CRT bench from before
it served both blocks. The shared reset bench (Gate-level testbenches, Reset from X) passes
both resets on the synthesized netlist of `make synth-pnr` of the current
RTL, in 13 s and 16 s on a loaded machine, and has not been run on the
routed netlist.

## Four-step NTT block

The repository also holds the four-step NTT block, a companion of
Forsterite-CRT with its own top `frs_ntt_top`, the same ports and the same
clock. It runs forward and inverse negacyclic NTTs, both in natural order,
for N = 2^10 to 2^LOG_N_MAX over up to 64 limbs of 36-bit moduli, and
streams every limb twice through the chip from external memory, with a
scratch area between the passes.

```
 s_axil --> frs_ntt_regs <--> frs_ntt_queue --> frs_ntt_seq (commands and status)
               |                                   |
              irq                            frs_ntt_setup (checks, constants, psi tables)
                                                   | tables, constants
                                                   v
 m_axi R --> frs_ntt_dma_rd --> frs_ntt_core (load, lanes, buffer, unload) --+
                                                                              |
 m_axi AW/W <-- frs_ntt_dma_wr <----------------------------------------------+
```

Features:

- N = N1 N2 split into columns and rows, pass 1 over N1-point (forward) or
  N2-point (inverse) columns and pass 2 over the other dimension, with the
  pass-1 factors and the N^-1 of the inverse applied on the way out of pass 1
  and the scratch area written transposed.
- NUM_LANES lanes in lockstep, one radix-2 butterfly per lane per cycle on a
  pipelined Montgomery multiplier, with a three-region lane buffer so that
  load, transform and unload of consecutive batches overlap.
- Per-limb modulus and root read from a parameter array and checked before
  any write (q range and parity, q = 1 mod 2N, psi range, psi^N = -1), with
  the Montgomery constants and two-level psi tables of the next limb built on
  the setup unit's own multipliers while the current limb runs.
- 8-entry job queue and completion queue, abort by tag, a status with the
  failing limb, phase and check for every job, performance counters and a
  level interrupt.
- A read window of at least 256 beats and at least 128 write beats awaiting
  their responses at every build.
- Build parameters LOG_N_MAX (12 to 17) and NUM_LANES (4, 8, 16).

| Document | Contents |
|---|---|
| doc/ntt_interface.rst | ports, registers, jobs, memory formats, errors, ordering, measured figures |
| doc/ntt_architecture.rst | units, passes and batches, unit interfaces and implementation |
| sw/include/frs_ntt_regs.h | register header for software |

The NTT builds of `make lint` and `make elab` are the default (LOG_N_MAX 17,
NUM_LANES 16), the layout build (LOG_N_MAX 13, NUM_LANES 4) and LOG_N_MAX 12
with NUM_LANES 8. `make test` runs the model cross-check against galois, the
unit benches of `dv/ntt/unit` and the top-level tests of
`dv/ntt/top/tests.list`, and `make test-long` the tests of
`dv/ntt/top/long.list`. The block is synthesized by `make synth-ntt`
(`synth-ntt-full`, `synth-ntt-pnr`). `make pnr-ntt` lays out the layout
build whole and prints its figures (`make pnr-ntt-report`), and `make
signoff-ntt` proves its synthesized and routed netlists against the RTL unit
by unit and runs the gate-level and reset tests on the routed netlist
(syn/pnr/README.rst, tools/README.rst). `make coverage` measures its RTL apart
from that of Forsterite-CRT, `make formal` proves its queues, the completion
of every job, the pass barrier, the region ownership of reads and the write
engine at small sizes (the read window proof does not pass yet,
doc/known_issues.rst), and
its 30 mutant rows run in `make mutants` (doc/verification.rst).

This is release 1.0 of the block, and its VERSION register reads
0x00010000. Every feature of its interface specification is built and
tested, and no data corruption or hang is known. Its layout build is laid
out whole by `make pnr-ntt` (syn/pnr/README.rst gives both runs), and every
job of `make signoff-ntt` passed on the RTL before the live lines of the
setup unit:
each unit and part of the synthesized and of the routed netlist was proved
against the RTL, and the gate-level test and the reset test from X passed on
the routed netlist. doc/known_issues.rst keeps the gaps.

A stop now drops every operation that the setup unit's multipliers still
hold, through a live line beside each multiplier, and `setup_idle` rises
only when none is left, so a new job may start in any cycle with
`setup_idle` high and `stop` low (Four-step NTT block microarchitecture,
frs_ntt_setup, Stop). The unit bench restarts a job after a stop in every phase of the
setup unit, and those restarts failed on the earlier RTL. The layout build
of the current RTL was synthesized again (`make synth-ntt-pnr`, in the table
below), proved against the RTL by `make equiv-ntt-synth`, and passes `make
reset-x-ntt` with the shared reset bench. The layout, the proofs of the
routed netlist, `make gls-ntt`, `make synth-ntt-full` and the coverage
figures are of the earlier RTL and were not run again.

| Block | Cells | Area (um^2) | WC setup | WC hold | BC setup | BC hold | Unrouted nets | Router DRC | Drawn DRC |
|---|---|---|---|---|---|---|---|---|---|
| frs_ntt_top, whole (LOG_N_MAX 13, NUM_LANES 4) | 363,112 | 62,928 | 203.0 (0) | 37.0 (0) | 760.8 (0) | 11.5 (0) | 0 | 0 | 0 |

The 22 jobs of `make equiv-ntt-synth` and the 22 of `make equiv-ntt-pnr`
proved in 64 s in all (the longest 17 s, against budgets of 600 s to
2,400 s, syn/pnr/README.rst). The figures are printed by `make
pnr-ntt-report`, with slack in ps (worst,
with the total in parentheses) at 2.60 ns, the 80 ps setup uncertainty and
the port delays of Forsterite-CRT. The flow took 578 s with 8 threads on
an 8-core machine whose one-minute load averaged 8.9. `make gls-ntt` runs
`logn_sweep` (logN 10 to 13 in both directions, every destination and
scratch word checked) on the routed netlist in 60 s, and `make reset-x-ntt`
passed with resets of 1 and 8 cycles on it with the NTT copy of the reset
bench. The shared reset bench passes both resets on the synthesized netlist
of `make synth-ntt-pnr` of the current RTL, in 4 s and 6 s.

Measured with 200-cycle read latency and every ready and valid output of the
memory model low at random on a quarter of the cycles:

| Figure | Measured | Target | Test (make target) |
|---|---|---|---|
| Cycles per limb, 8 limbs at N = 2^17, 16 lanes, forward / inverse | 93,372.8 / 93,412.1 | at most 100,000 | ntt_rate_forward, ntt_rate_inverse (`make test-long`) |
| Pass-2 read rate in the same jobs, forward / inverse (beats a cycle) | 0.747 / 0.746 | measured | ntt_rate_forward, ntt_rate_inverse (`make test-long`) |
| Pass-2 read rate, N = 2^13, 4 lanes, 2 limbs, forward / inverse (beats a cycle) | 0.319 / 0.303 | measured | ntt_layout_read_rate (`make test`) |
| Pass-2 read rate, N = 2^13, 4 lanes, 8 limbs, forward (beats a cycle) | 0.319 | measured | ntt_layout_rate_pass2 (`make test-long`) |
| Pass-2 read rate, N = 2^12, 8 lanes, 2 limbs, forward / inverse (beats a cycle) | 0.504 / 0.500 | measured | ntt_n12l8_read_rate (`make test`) |
| Line and branch coverage of rtl/frs_ntt_*.v, cover points of the block | 100% of lines (1,349 of 1,349), 100% of branches (603 of 603), 63 of 63 cover points, 2 lines excluded | at least 90% each, every cover point | `make coverage` |

Synthesis for ASAP7 (RVT, slow corner) at 2.60 ns with the 80 ps setup
uncertainty, slack by the synthesis tool's layout estimate:

| Build | Worst setup slack | Cells | Area | Make target |
|---|---|---|---|---|
| default (LOG_N_MAX 17, NUM_LANES 16), setup RTL before the live lines | +9 ps | 414,263 | 121,640 um^2 | `make synth-ntt-full` |
| layout (LOG_N_MAX 13, NUM_LANES 4), parts kept for layout, setup RTL before the live lines (the netlist that was laid out) | +3 ps | 299,809 | 57,951 um^2 | `make synth-ntt-pnr` |
| layout, parts kept for layout, current RTL | +1 ps | 300,046 | 57,975 um^2 | `make synth-ntt-pnr` |

The pass-2 read rate at 4 and 8 lanes is limited by the lanes, not by the
read window, which reaches 256 beats in flight at every build. The latest
path of the default build is in a lane multiplier of `frs_ntt_core`, and that
of the layout build in a Montgomery multiplier, from an operand register to
a partial product. Both builds meet the clock by only a few ps, as
Forsterite-CRT's do. The NTT mutant rows of `make mutants` and the block's
verification gaps are in doc/verification.rst and doc/known_issues.rst.

## Key-switching engine

The repository also holds the key-switching engine, a second companion of
Forsterite-CRT with its own top `frs_ks_top`, the ports of the four-step NTT
block and the same clock. It performs hybrid key switching of one RNS
polynomial in the NTT domain: the limbs are split into digits of α limbs,
each digit is raised to the Q and P basis by fast basis conversion,
multiplied by the switching key and summed, and the sum is brought back to Q
by a second conversion. It handles N = 2^10 to 2^LOG_N_MAX, up to L_MAX Q
limbs and K_MAX special primes of below 2^36, and keeps every intermediate
limb in a scratch area in memory.

```
 s_axil --> frs_ks_regs <--> frs_ks_queue --> frs_ks_seq (validation, four command streams, status)
               |                                 |
              irq                          frs_ks_setup (checks, constants, matrix, twiddle tables)
                                                 |
 m_axi R --> frs_ks_dma_rd --+--> frs_ks_xform (NUM_BF lanes, ping-pong buffer) --unload--+
                             |          ^ accumulator loads                               |
                             +--> frs_ks_mac (key products, three accumulators, ModDown) <-+
                             |
                             +--> frs_ks_bconv (tiles, 4 x K_MAX products, reducers)
 m_axi AW/W <-- frs_ks_dma_wr <-- xform unload, bconv output, mac output  (B counts per client)
```

Features:

- Forward and inverse negacyclic transforms on NUM_BF lanes of both
  directions, with a banked ping-pong buffer of two limbs, per-lane
  two-level twiddle tables built by the setup unit for the next command, and
  the scale of every inverse folded into its last stage.
- Fast basis conversion of 256-coefficient tiles across up to K_MAX source
  limbs, one output beat a cycle, each output reduced once.
- Three accumulator limbs handed out from a free list, two Montgomery
  multipliers on each of four coefficient lanes, and the ModDown combine
  into the output.
- Step 0 reads and checks the used parameter entries (range, parity, q = 1
  mod 2N, psi range and order, distinct moduli, and every Fermat inverse
  multiplied back) before any write, and derives every constant on the
  setup unit's own multiplier.
- Reads of job-written scratch wait for B watermarks counted per write
  client. Every word read is range-checked.
- 8-entry job queue and completion queue, abort by tag, a status with the
  failing limb, step, check and area for every job, performance counters and
  a level interrupt.
- Build parameters LOG_N_MAX (10 to 16), L_MAX (2 to 24), K_MAX (1 to 8) and
  NUM_BF (2, 4, 8).

| Document | Contents |
|---|---|
| doc/ks_interface.rst | ports, registers, jobs, arithmetic, memory formats, errors, ordering, measured figures |
| doc/ks_architecture.rst | command streams, unit interfaces, budgets and each unit as built |
| dv/ks/README.rst | reference model, testbench and tests |
| sw/include/frs_ks_regs.h | register header for software |

The block is at version 0.1 and is not released. Its builds in `make lint`
and `make elab` are the default (LOG_N_MAX 16, L_MAX 24, K_MAX 8, NUM_BF 8),
the layout build (12, 6, 2, 4) and the smallest (10, 2, 1, 2). `make test`
runs its model cross-check against galois, the unit benches of `dv/ks/unit`
and the top-level tests of `dv/ks/top/tests.list`, `make test-long` runs the
two measured figures and log N 16 of `dv/ks/top/long.list`, and
`make test-ks-extended` runs the larger jobs of `dv/ks/top/extended.list`
outside CI. The block is synthesized by `make synth-ks` (`synth-ks-full`,
`synth-ks-layout`). It has no layout, equivalence, gate-level or coverage
runs and no formal proof of its properties yet. Its 30 mutant rows run in
`make mutants`, and the survivors m74 and m84 are proved equivalent in
`make mutant-proofs`.

Measured as the interface specification defines the figures: read data 200
cycles after the request, each write response 1 to 40 cycles after the last
W beat of its burst, and every ready and valid output of the memory model low
at random on a quarter of the cycles:

| Figure | Measured | Target | Test (make target) |
|---|---|---|---|
| Butterfly utilization, N = 2^16, L = 24, K = 8, α = 8, default build | 88.2% (10,485,760 lane-busy cycles in 11,886,063) | at least 80% | ks_utilization (`make test-long`) |
| Setup cycles, L = 24, K = 8, α = 1 to 8, worst | 12,763 (α = 8) | at most 50,000 | ks_setup_cycles (`make test-long`) |

Synthesis for ASAP7 (RVT, slow corner) at 2.60 ns with the 80 ps setup
uncertainty, slack by the synthesis tool's layout estimate, units built in
place (tools/README.rst):

| Build | Worst setup slack | Cells | Area | Make target |
|---|---|---|---|---|
| default (LOG_N_MAX 16, L_MAX 24, K_MAX 8, NUM_BF 8) | +31 ps | 710,549 | 753,353 um^2 | `make synth-ks-full` |
| layout (LOG_N_MAX 12, L_MAX 6, K_MAX 2, NUM_BF 4) | +83 ps | 449,579 | 127,731 um^2 | `make synth-ks-layout` |

The latest path of both builds is in the accumulator unit, from its
accumulator line register to a lane operand. Macros take most of the area of
the default build (2,332 fakeregfile_128x64 and 12 fakeregfile_64x64). The
block's gaps are listed in Known issues, Key-switching engine.
