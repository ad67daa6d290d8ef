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
| doc/verification.rst | testbenches, reference model, test lists, mutants |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/known_issues.rst | open issues and unmet targets |
| sw/include/frs_regs.h | register header for software |
| tools/README.rst | tool versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`,
`make test-long`, `make elab`, `make mutants` and `make mutant-proofs`.
`.ci/run` installs the packages they need and runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | model cross-check against galois, then every unit and top-level test |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test-extra` | the unit testbenches under the second simulator |
| `make test-long` | the tests of dv/top/long.list |
| `make mutants` | planted one-line faults run against their tests |
| `make mutant-proofs` | equivalence proofs of the two surviving mutants |
| `make coverage` | line, branch and cover-point coverage of the coverage set under Verilator |

The shipped builds are the default (LOG_N_MAX 16, L_MAX 24, NUM_BF 8), LOG_N_MAX
12 with L_MAX 6, LOG_N_MAX 10 with L_MAX 2 and NUM_BF 2, and NUM_BF 4. The
synthesis, layout and equivalence flows are not part of this release yet (see
doc/known_issues.rst).

## Measured results

All figures below are printed by the named tests (lines starting with
`MEASURE` in their logs), with 200-cycle read latency and ready low on 25% of
the cycles of every AXI channel. Each test fails when its figure misses the
target. Timing at 384 MHz and the area have not been measured by a make target
of this release.

| Figure | Measured | Target | Test (make target) |
|---|---|---|---|
| Butterfly utilization, N = 2^16, L = 24, NUM_BF 8 | 97.2% | at least 85% | utilization_n16_l24 (`make test-long`) |
| Reconstruction cycles per coefficient, N = 2^10, L = 2 / 12 / 24 | 1.62 / 6.58 / 23.08 | at most L | recon_rate_n10 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^12, L = 2 / 12 / 24 | 1.20 / 5.21 / 19.18 | at most L | recon_rate_n12 (`make test`) |
| Reconstruction cycles per coefficient, N = 2^16, L = 24 | 17.96 | at most L | utilization_n16_l24 (`make test-long`) |
| Four back-to-back L = 24 commits, cycles from each COMMIT write | 9,296 / 18,733 / 27,610 / 36,739 | at most 50,000 | commit_burst_l24 (`make test`) |
| Job cycle count with commits on other slots, against the same job alone | 39,896 against 39,896 (0.0%) | within 2% | commit_during_job (`make test`) |

Every L from 2 to 24 meets the reconstruction target at N = 2^10 and 2^12;
the tightest case is N = 2^10 at L = 24, 4% under the limit.
