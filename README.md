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
| syn/pnr/README.rst | the layout of the layout build, unit by unit |
| dv/gls/README.rst | the gate-level test and the reset test of the netlist |
| sw/include/frs_regs.h | register header for software |
| tools/README.rst | tool versions and which tool runs each step |

## Release

This is release 1.0 of the block, and the VERSION register reads 0x00010000.
Every feature of the interface specification is built and tested, and no
data corruption or hang is known. Two sign-off checks are not met: the
synthesis of the layout build misses its setup margin by 30 ps, and the
equivalence of `frs_intt` with its RTL is undecided, so `make synth` and
`make pnr` fail. doc/known_issues.rst lists both with their figures.

## Building and testing

The test command is `make ci`. `.ci/run` installs the packages it needs and
runs it. The targets it runs are the first seven of this table.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | model cross-check against galois, then every unit and top-level test |
| `make test-long` | the tests of dv/top/long.list |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | planted one-line faults run against their tests |
| `make mutant-proofs` | equivalence proofs of the two surviving mutants |
| `make formal` | SymbiYosys proofs of the queue, lock, generation, bank and burst properties |
| `make coverage` | line, branch and cover-point coverage of the coverage set under Verilator |
| `make test-extra` | the unit testbenches under the second simulator |
| `make synth` | synthesis of the default and the layout build for ASAP7 at the slow corner (`synth-full`, `synth-pnr`) |
| `make pnr` | layout of every unit of the layout build, then `make signoff` |
| `make signoff` | equivalence of the synthesized and routed netlists, the gate-level test and the reset test from X |

`make synth`, `make pnr` and `make signoff` run outside CI. The shipped
builds are the default (LOG_N_MAX 16, L_MAX 24, NUM_BF 8), the layout build
(LOG_N_MAX 12, L_MAX 6), LOG_N_MAX 10 with L_MAX 2 and NUM_BF 2, and NUM_BF 4.
The full size is synthesized and timed by `make synth`. The layout runs at
the layout build only, and unit by unit, because that build has about 1.06
million cells. The wiring of `frs_top` between the units is not laid out.
The tools used for each step are listed in tools/README.rst.

## Measured results

The cycle figures are printed by the named tests (lines starting with
`MEASURE` in their logs), with 200-cycle read latency and ready low on 25% of
the cycles of every AXI channel. Each test fails when its figure misses the
target.

| Figure | Measured | Target | Test (make target) |
|---|---|---|---|
| Butterfly utilization, N = 2^16, L = 24, NUM_BF 8 | 97.2% | at least 85% | utilization_n16_l24 (`make test-long`) |
| Reconstruction cycles per coefficient, N = 2^10, L = 2 / 12 / 24 | 1.62 / 6.60 / 23.10 | at most L | recon_rate_n10 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^12, L = 2 / 12 / 24 | 1.20 / 5.21 / 19.17 | at most L | recon_rate_n12 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^16, L = 24 | 17.96 | at most L | utilization_n16_l24 (`make test-long`) |
| Four back-to-back L = 24 commits, cycles from each COMMIT write | 9,296 / 18,733 / 27,610 / 36,739 | at most 50,000 | commit_burst_l24 (`make test`) |
| Job cycle count with commits on other slots, against the same job alone | 39,931 against 39,931 (0.0%) | within 2% | commit_during_job (`make test`) |
| Line and branch coverage of rtl/, cover points of the test plan | 99.96% of lines (2,358 of 2,359), 99.78% of branches (898 of 900), 42 of 42 cover points | at least 90% each, every cover point | `make coverage` |

Every L from 2 to 24 meets the reconstruction target at N = 2^10 and 2^12;
the tightest case is N = 2^10 at L = 24, 4% under the limit.

Synthesis for ASAP7 (RVT, slow corner) at 2.60 ns, with a setup uncertainty
of 80 ps in the constraints. The slack is that of the synthesis tool's layout
estimate, which counts the buffers, wires and clock tree that layout adds.

| Build | Worst setup slack | Cells | Area | Make target |
|---|---|---|---|---|
| default (LOG_N_MAX 16, L_MAX 24, NUM_BF 8) | +28 ps | 782,911 | 482,808 um^2 | `make synth-full` |
| layout (LOG_N_MAX 12, L_MAX 6, NUM_BF 8) | -30 ps (missed inside the 80 ps margin, in the `frs_intt` butterfly add) | 1,060,351 | 191,561 um^2 | `make synth-pnr` |

Layout of the layout build, unit by unit, at 2.60 ns with the same 80 ps
setup uncertainty, at the slow (WC) and fast (BC) corners. Slack is in ps.

| Unit | Cells | Area (um^2) | WC setup | WC hold | BC setup | BC hold | Unrouted nets | Router DRC |
|---|---|---|---|---|---|---|---|---|
| frs_regs | 2,132 | 222 | 169.6 | 40.1 | 310.6 | 11.5 | 0 | 0 |
| frs_packer | 4,957 | 574 | 780.8 | 43.2 | 1,148.2 | 13.0 | 0 | 0 |
| frs_dma_wr | 6,563 | 1,574 | 106.2 | 65.7 | 279.2 | 17.1 | 0 | 0 |
| frs_dma_rd | 9,294 | 1,153 | 188.6 | 49.0 | 321.8 | 14.6 | 0 | 0 |
| frs_slots | 15,840 | 3,967 | 42.2 | 89.2 | 252.3 | 40.7 | 0 | 0 |
| frs_seq | 16,313 | 1,992 | 187.2 | 55.9 | 315.8 | 24.1 | 0 | 0 |
| frs_queue | 17,689 | 2,333 | 692.0 | 73.1 | 1,085.4 | 20.2 | 0 | 0 |
| frs_derive | 53,605 | 7,795 | 254.7 | 47.6 | 1,034.7 | 19.1 | 0 | 0 |
| frs_recon | 113,712 | 16,170 | 302.1 | 40.8 | 974.1 | 19.0 | 0 | 0 |
| frs_intt | 337,917 | 64,110 | 38.0 | 27.4 | 269.1 | 11.2 | 0 | 0 |
| frs_garner | 689,811 | 105,822 | 132.2 | 42.3 | 842.9 | 18.8 | 0 | 0 |

Every unit passes (`make pnr`, figures printed by `make pnr-report`). Total
negative slack is 0 at both corners in every unit.

Equivalence of the layout build's netlists with the RTL (`make signoff`):

| Unit | Synthesized netlist (`make equiv-synth`) | Routed netlist (`make equiv-pnr`) |
|---|---|---|
| frs_regs, frs_queue, frs_seq, frs_slots, frs_dma_rd, frs_dma_wr, frs_packer | proved | proved |
| frs_derive | proved | proved |
| frs_recon | proved | proved |
| frs_garner | proved | proved |
| frs_intt | not run on the final netlist (undecided twice on an earlier one, in 2,739 s and 3,601 s) | undecided in its 2,700 s budget |
| frs_top wiring, units as black boxes | proved | not laid out |

The gate-level test (`make gls`, ntt_n10_l3_signed at the layout build, every
word checked) and the reset test from X (`make reset-x`) pass on the
synthesized netlist. Because the equivalence of `frs_intt` is undecided,
`make signoff`, and with it `make pnr`, fails.
