Forsterite-CRT microarchitecture
================================

Forsterite-CRT turns the residues of a polynomial under an RNS basis of up to
24 primes below 2^36 back into integer coefficients. A job runs in two phases.
In the transform phase every limb is read from memory, taken out of the NTT
domain by a negacyclic inverse NTT and written to the scratch area. In the
reconstruction phase the scratch area is read back in tiles of 256
coefficients across all L limbs, the Garner unit computes mixed-radix digits,
and the reconstruction unit evaluates them by Horner's rule, centers the
result and hands it to the packer. In coefficient-domain mode the transform
phase is skipped and the reconstruction phase reads the input area.

What is visible at the ports and registers is specified in the interface
specification (``interface.rst``). This document describes the units and the
interfaces between them.

Block diagram
-------------

::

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

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - frs_top
     - integration only
   * - frs_regs
     - AXI4-Lite slave, register file, job staging, admission, interrupt
   * - frs_queue
     - 16-entry job queue and 16-entry completion queue
   * - frs_slots
     - shadows, slot state, generation and lock counts, one constant RAM per slot
   * - frs_derive
     - commit-time derivation and checking, with a squaring and a multiply lane
   * - frs_seq
     - validation, limb pipeline, tile pipeline, stop and drain, completion,
       job-local constants, performance counters
   * - frs_dma_rd
     - AXI4 read engine for limb loads and tile gathers, input range check
   * - frs_dma_wr
     - AXI4 write engine for limb unloads and packed output
   * - frs_intt
     - transform controller, with frs_intt_bf lanes, frs_poly_buf and frs_twiddle
   * - frs_garner
     - 16 Garner lanes, tile buffer and digit buffer
   * - frs_recon
     - 16 Horner lanes, centering
   * - frs_packer
     - conversion of coefficients to 64-bit words, one beat a cycle
   * - frs_mont_mul, frs_mul36
     - pipelined Montgomery multiplier and 36x36 product
   * - frs_ram_1r1w, frs_fifo
     - RAM and FIFO wrappers, the only places where memories are inferred

Conventions
-----------

Every unit has one clock ``clk`` and the synchronous active-low reset
``rst_n``. Named widths, status codes, register offsets and the constant RAM
layout are in ``rtl/frs_defs.vh``. A *pulse* is high for exactly one cycle. A
*start* input is taken only while the matching *busy* output is low, and busy
is high from the cycle after start until the operation ends. A valid/ready
pair transfers in every cycle in which both are high, and valid never drops
without a transfer except under flush or stop.

The stop and flush signals are levels driven by the sequencer. While
``flush`` is high a compute unit clears its control state, drives its valid
outputs low and forgets every command. While ``stop`` is high a DMA engine
issues no new burst, completes the bursts it has issued, drops data, and
raises ``idle`` once nothing is outstanding.

Shared arithmetic
-----------------

frs_mul36 forms the 72-bit product of two 36-bit operands in
``FRS_MUL36_LAT`` (3) cycles at an initiation interval of one.

::

   module frs_mul36 (
     input         clk,
     input         rst_n,
     input         in_valid,
     input  [35:0] in_a,
     input  [35:0] in_b,
     output        out_valid,
     output [71:0] out_p
   );

frs_mont_mul computes ``a * b * 2^-36 mod q`` in ``FRS_MONT_LAT`` (12) cycles
at an initiation interval of one, fully reduced below q, for any odd q with
2 < q < 2^36, any ``a < 2^A_W`` (A_W up to 38) and ``b < q``. The modulus and
``-q^-1 mod 2^36`` travel with each operation, and a sideband tag of TAG_W
bits travels beside it.

::

   module frs_mont_mul #(
     parameter A_W   = 36,
     parameter TAG_W = 1
   ) (
     input              clk,
     input              rst_n,
     input              in_valid,
     input  [A_W-1:0]   in_a,
     input  [35:0]      in_b,
     input  [35:0]      in_q,
     input  [35:0]      in_qinv,
     input  [TAG_W-1:0] in_tag,
     output             out_valid,
     output [35:0]      out_p,
     output [TAG_W-1:0] out_tag
   );

Memory wrappers
---------------

frs_ram_1r1w is a one-read, one-write RAM with a registered read. Data read
at ``rd_addr`` in a cycle with ``rd_en`` high appears on ``rd_data`` in the
next cycle and holds until the next read. A read of the address written in
the same cycle is not allowed, and its bound checker flags it. A read at an
address of DEPTH or above leaves ``rd_data`` unchanged and a write there is
dropped. The units never produce such an address, so the checker flags it as
an error too. Arrays over 4,096 bits are built from ASAP7 fakeregfile macros
when ``FRS_MACROS`` is defined (the layout build), and from a behavioural array
otherwise.

The macro is chosen by the depth of the array. A word is split into columns
of the macro width, with the spare bits of the last column written as zero,
and an array deeper than one macro takes several rows of macros with a row
select after the registered read.

.. list-table::
   :header-rows: 1

   * - Depth
     - Macro
   * - up to 63
     - fakeregfile_32x46, in rows of 32 words
   * - 64
     - fakeregfile_64x64
   * - 65 and more
     - fakeregfile_128x64, in rows of 128 words

A depth from 65 to 127 takes one row of 128-word macros rather than two rows
of 64-word macros, which is half the macros in less area. In the shipped
builds only the Garner digit buffer at L_MAX 6 (96 words) has such a depth.

::

   module frs_ram_1r1w #(
     parameter WIDTH  = 36,
     parameter DEPTH  = 256,
     parameter ADDR_W = 8
   ) (
     input               clk,
     input               wr_en,
     input  [ADDR_W-1:0] wr_addr,
     input  [WIDTH-1:0]  wr_data,
     input               rd_en,
     input  [ADDR_W-1:0] rd_addr,
     output [WIDTH-1:0]  rd_data
   );

frs_fifo is a show-ahead FIFO of flip-flops: ``pop_data`` is valid while
``empty`` is low. A push while full or a pop while empty is an error that the
bound checker flags. A push and a pop in the same cycle on a full FIFO is
allowed.

::

   module frs_fifo #(
     parameter WIDTH = 8,
     parameter DEPTH = 16,
     parameter CNT_W = 5
   ) (
     input              clk,
     input              rst_n,
     input              push,
     input  [WIDTH-1:0] push_data,
     output             full,
     input              pop,
     output [WIDTH-1:0] pop_data,
     output             empty,
     output [CNT_W-1:0] level
   );

Registers, queues and slots
---------------------------

frs_regs serves one AXI4-Lite transaction at a time and decodes the register
map of the interface specification. In the cycle of a SUBMIT write it pushes
the staged descriptor with its admission record (whether the slot was VALID,
and its generation, taken from ``slot_state`` and ``slot_gen`` in that cycle)
and pulses ``adm_valid``, unless the job queue is full, in which case the
write gets SLVERR. COMMIT and shadow writes are decided combinationally by
frs_slots (``cm_ok``, ``sh_wr_ok``) in the cycle of the write. Shadow reads
return ``sh_rd_valid`` with the data, possibly some cycles after
``sh_rd_en``, because the derivation engine has priority on the shadow.

::

   module frs_regs #(
     parameter LOG_N_MAX = 16,
     parameter L_MAX     = 24,
     parameter NUM_BF    = 8
   ) (
     input                              clk,
     input                              rst_n,
     // s_axil_* as at frs_top
     output                             jq_push,
     output [`FRS_DESC_W-1:0]           jq_push_desc,
     input                              jq_full,
     input  [`FRS_QUEUE_CNT_W-1:0]      jq_level,
     output                             cq_pop,
     input                              cq_empty,
     input  [`FRS_CPL_W-1:0]            cq_head,
     input  [`FRS_QUEUE_CNT_W-1:0]      cq_level,
     input                              run_busy,
     output                             abort_valid,
     output [`FRS_TAG_W-1:0]            abort_tag,
     output                             adm_valid,
     output [`FRS_SLOT_W-1:0]           adm_slot,
     input  [4*2-1:0]                   slot_state,
     input  [4*`FRS_GEN_W-1:0]          slot_gen,
     input  [4*`FRS_LOCK_W-1:0]         slot_lock,
     input  [4*`FRS_FAIL_W-1:0]         slot_fail_code,
     input  [4*`FRS_LVL_W-1:0]          slot_fail_limb,
     input  [4*`FRS_LOGN_W-1:0]         slot_logn,
     input  [4*`FRS_LVL_W-1:0]          slot_lvl,
     input  [3:0]                       slot_signed,
     output                             sh_wr_en,
     output [`FRS_SLOT_W-1:0]           sh_wr_slot,
     output [6:0]                       sh_wr_index,
     output [31:0]                      sh_wr_data,
     input                              sh_wr_ok,
     output                             sh_rd_en,
     output [`FRS_SLOT_W-1:0]           sh_rd_slot,
     output [6:0]                       sh_rd_index,
     input                              sh_rd_valid,
     input  [31:0]                      sh_rd_data,
     output                             cm_en,
     output [`FRS_SLOT_W-1:0]           cm_slot,
     input                              cm_ok,
     input                              commit_done,
     input  [31:0]                      perf_xform,
     input  [31:0]                      perf_bfly,
     input  [31:0]                      perf_recon,
     output                             irq
   );

``sh_wr_index`` and ``sh_rd_index`` are the word index within the slot's
512-byte shadow window (offset bits 8:2). ``sh_wr_en`` and ``cm_en`` are
pulses, and ``sh_rd_en`` is held until ``sh_rd_valid``. Per-slot buses carry
slot s in bits ``[s*W +: W]``.

frs_queue holds the two queues. A push to a full queue or a pop of an empty
one does not happen, because frs_regs and frs_seq check the flags first.

::

   module frs_queue (
     input                          clk,
     input                          rst_n,
     input                          jq_push,
     input  [`FRS_DESC_W-1:0]       jq_push_desc,
     output                         jq_full,
     output [`FRS_QUEUE_CNT_W-1:0]  jq_level,
     input                          jq_pop,
     output                         jq_empty,
     output [`FRS_DESC_W-1:0]       jq_head,
     input                          cq_push,
     input  [`FRS_CPL_W-1:0]        cq_push_entry,
     output                         cq_full,
     input                          cq_pop,
     output                         cq_empty,
     output [`FRS_CPL_W-1:0]        cq_head,
     output [`FRS_QUEUE_CNT_W-1:0]  cq_level
   );

frs_slots holds four shadows, the committed state of each slot (log N, L_s,
signed flag, state, generation, failure code and limb) and one
frs_ram_1r1w constant RAM per slot of ``FRS_CR_DEPTH(L_MAX)`` words of 40
bits. A commit that is accepted moves the slot to PENDING in the cycle of the
write. The slot picks pending slots round-robin, starts the derivation engine
with ``dv_start`` and moves that slot to DERIVING, copying its shadow log N,
L_s and signed flag. The log N and L_s of that copy drive ``dv_logn`` and
``dv_lvl`` until ``dv_done``. At ``dv_done`` the committed log N, L_s and signed flag are
loaded from that copy, and the slot becomes VALID with its generation
incremented, or INVALID with the failure code and limb. ``commit_done``
pulses in the same cycle. The lock count of each slot is updated every cycle
as lock + admitted - released.

The derivation engine reads the shadow of the deriving slot through
``dv_sh_*`` with one cycle of latency, and writes and reads the constant RAM
of that slot through ``dv_cw_*`` and ``dv_cr_*``. Every other cycle the read
port of each RAM belongs to the job port ``jr_*``. Both read ports have
``FRS_CONST_RD_LAT`` (2) cycles of latency.

::

   module frs_slots #(
     parameter LOG_N_MAX = 16,
     parameter L_MAX     = 24
   ) (
     input                              clk,
     input                              rst_n,
     input                              sh_wr_en,
     input  [`FRS_SLOT_W-1:0]           sh_wr_slot,
     input  [6:0]                       sh_wr_index,
     input  [31:0]                      sh_wr_data,
     output                             sh_wr_ok,
     input                              sh_rd_en,
     input  [`FRS_SLOT_W-1:0]           sh_rd_slot,
     input  [6:0]                       sh_rd_index,
     output                             sh_rd_valid,
     output [31:0]                      sh_rd_data,
     input                              cm_en,
     input  [`FRS_SLOT_W-1:0]           cm_slot,
     output                             cm_ok,
     output                             commit_done,
     input                              adm_valid,
     input  [`FRS_SLOT_W-1:0]           adm_slot,
     input                              rel_valid,
     input  [`FRS_SLOT_W-1:0]           rel_slot,
     output [4*2-1:0]                   slot_state,
     output [4*`FRS_GEN_W-1:0]          slot_gen,
     output [4*`FRS_LOCK_W-1:0]         slot_lock,
     output [4*`FRS_FAIL_W-1:0]         slot_fail_code,
     output [4*`FRS_LVL_W-1:0]          slot_fail_limb,
     output [4*`FRS_LOGN_W-1:0]         slot_logn,
     output [4*`FRS_LVL_W-1:0]          slot_lvl,
     output [3:0]                       slot_signed,
     output                             dv_start,
     output [`FRS_SLOT_W-1:0]           dv_slot,
     output [`FRS_LOGN_W-1:0]           dv_logn,
     output [`FRS_LVL_W-1:0]            dv_lvl,
     input                              dv_busy,
     input                              dv_sh_rd_en,
     input  [`FRS_LVL_W-1:0]            dv_sh_rd_limb,
     output [35:0]                      dv_sh_q,
     output                             dv_sh_q_big,
     output [35:0]                      dv_sh_psi,
     output                             dv_sh_psi_big,
     input                              dv_cw_en,
     input  [CA_W-1:0]                  dv_cw_addr,
     input  [`FRS_CONST_W-1:0]          dv_cw_data,
     input                              dv_cr_en,
     input  [CA_W-1:0]                  dv_cr_addr,
     output [`FRS_CONST_W-1:0]          dv_cr_data,
     input                              dv_done,
     input                              dv_ok,
     input  [`FRS_FAIL_W-1:0]           dv_fail_code,
     input  [`FRS_LVL_W-1:0]            dv_fail_limb,
     input                              jr_en,
     input  [`FRS_SLOT_W-1:0]           jr_slot,
     input  [CA_W-1:0]                  jr_addr,
     output [`FRS_CONST_W-1:0]          jr_data
   );

``CA_W`` is ``$clog2(FRS_CR_DEPTH(L_MAX))``, a localparam in every module that
addresses the constant RAM. ``dv_sh_q_big`` and ``dv_sh_psi_big`` are set
when a bit above bit 35 of the written value was set.

Constant RAM layout
-------------------

Every constant is stored in bits 35:0 of a 40-bit word unless stated, and
Montgomery form means multiplied by R = 2^36 modulo q_i.

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - 16 i + 0
     - q_i
   * - 16 i + 1
     - -q_i^-1 mod 2^36
   * - 16 i + 2
     - R^2 mod q_i
   * - 16 i + 3
     - R mod q_i (one in Montgomery form)
   * - 16 i + 4
     - psi_i^-1, Montgomery form
   * - 16 i + 5
     - psi_i^-(2^LO), Montgomery form, LO = ceil(LOG_N_MAX / 2)
   * - 16 i + 6
     - N^-1, Montgomery form
   * - 16 i + 7
     - psi_i^-(N/2) N^-1, Montgomery form
   * - 16 i + 8
     - K_i = q_i 2^(37 - bitlen(q_i)), 37 bits
   * - 16 i + 9
     - bit length of Q_(i+1), the product of q_0 to q_i
   * - 16 L_MAX + i(i-1)/2 + j, j < i
     - q_j^-1 mod q_i, Montgomery form modulo q_i
   * - 16 L_MAX + L_MAX(L_MAX-1)/2 + l(l-1)/2 + k, k < l
     - limb k (bits 36k to 36k+35) of Q_l

Words 10 to 15 of each limb record are unused. Because the Garner schedule
walks the pairs (i, j) in lexicographic order, its inverses are read at
consecutive addresses from ``FRS_CR_INV_BASE(L_MAX)``.

Derivation engine
-----------------

::

   module frs_derive #(
     parameter LOG_N_MAX = 16,
     parameter L_MAX     = 24
   ) (
     input                              clk,
     input                              rst_n,
     input                              dv_start,
     input  [`FRS_SLOT_W-1:0]           dv_slot,
     input  [`FRS_LOGN_W-1:0]           dv_logn,
     input  [`FRS_LVL_W-1:0]            dv_lvl,
     output                             dv_busy,
     output                             dv_sh_rd_en,
     output [`FRS_LVL_W-1:0]            dv_sh_rd_limb,
     input  [35:0]                      dv_sh_q,
     input                              dv_sh_q_big,
     input  [35:0]                      dv_sh_psi,
     input                              dv_sh_psi_big,
     output                             dv_cw_en,
     output [CA_W-1:0]                  dv_cw_addr,
     output [`FRS_CONST_W-1:0]          dv_cw_data,
     output                             dv_cr_en,
     output [CA_W-1:0]                  dv_cr_addr,
     input  [`FRS_CONST_W-1:0]          dv_cr_data,
     output                             dv_done,
     output                             dv_ok,
     output [`FRS_FAIL_W-1:0]           dv_fail_code,
     output [`FRS_LVL_W-1:0]            dv_fail_limb
   );

The engine checks, in this order, the range of log N, the range of L_s, and
then per limb in ascending order q_i range, q_i congruence, psi_i, distinct
moduli (q_i against every q_j with j < i) and the inverse check. The first
failure ends the derivation with its code and limb. The checks are defined in
the interface specification. ``dv_done`` pulses once per ``dv_start``.

The engine is split into a limb unit (``frs_derive_limb``), a feed unit
(``frs_derive_feed``) and the exponentiation ring (``frs_derive_exp``). The
limb unit reads one shadow limb at a time, runs the range, congruence and
psi < q checks, computes -q^-1 by two Newton steps on its own frs_mul36
(q = 1 mod 2N makes -q correct to log N + 2 bits), R mod q and R^2 mod q by a
doubling loop, N^-1 as q - (q >> log N), K_i, and the prefix products with
their bit lengths. The ring has 13 positions, one more than the Montgomery
latency, so 13 exponentiations are in flight and one exponent bit issues
every cycle on the squaring lane and the multiply lane. psi^-1 is psi^(2N-1),
and the same squaring chain gives psi^N for the root check. A second
exponentiation raises psi^-1 to 2^LO + N/2, writes psi^-(2^LO) after bit LO
and ends on psi^-(N/2) N^-1. The feed unit converts values to Montgomery
form on free multiply-lane slots and runs the duplicate and multiply-back
checks. The engine keeps its own copies of the moduli and prefix products,
so it holds ``dv_cr_en`` low. An L = 24 commit takes about 11.2k cycles.

The limb unit multiplies the Newton result y back by q and reports INVERSE
at its limb if q y is not -1 modulo 2^36. No commit can make this check fail.
The limb unit starts only after log N has passed its range check, so log N is
at least 10, and the Newton steps run only for a q that has passed its range
and congruence checks. Such a q is odd, because q mod 2N is 1, and 1 - q^2 is
a multiple of 2^(log N + 2), so -q is correct to at least 12 bits. Each step
squares the error 1 + q y, and two steps give at least 48 correct bits (a
log N of 7 would still give 36). The check is kept as a guard on the
multiplier, and its two lines are excluded from coverage.

Sequencer
---------

::

   module frs_seq #(
     parameter LOG_N_MAX = 16,
     parameter L_MAX     = 24,
     parameter NUM_BF    = 8
   ) (
     input                              clk,
     input                              rst_n,
     input                              jq_empty,
     input  [`FRS_DESC_W-1:0]           jq_head,
     output                             jq_pop,
     output                             cq_push,
     output [`FRS_CPL_W-1:0]            cq_push_entry,
     input                              cq_full,
     output                             rel_valid,
     output [`FRS_SLOT_W-1:0]           rel_slot,
     input                              abort_valid,
     input  [`FRS_TAG_W-1:0]            abort_tag,
     output                             run_busy,
     input  [4*`FRS_LOGN_W-1:0]         slot_logn,
     input  [4*`FRS_LVL_W-1:0]          slot_lvl,
     input  [3:0]                       slot_signed,
     output                             jr_en,
     output [`FRS_SLOT_W-1:0]           jr_slot,
     output [CA_W-1:0]                  jr_addr,
     input  [`FRS_CONST_W-1:0]          jr_data,
     output                             rd_cmd_valid,
     input                              rd_cmd_ready,
     output [`FRS_AXI_AW-1:0]           rd_cmd_addr,
     output [16:0]                      rd_cmd_words,
     output [35:0]                      rd_cmd_q,
     output                             rd_cmd_dest,
     output                             rd_cmd_half,
     output [`FRS_LVL_W-1:0]            rd_cmd_row,
     output [16:0]                      rd_load_limit,
     input                              rd_seg_done,
     input                              rd_seg_dest,
     input                              rd_seg_half,
     input  [`FRS_LVL_W-1:0]            rd_seg_row,
     input                              rd_err_valid,
     input  [1:0]                       rd_err_resp,
     input                              rd_range_err,
     input                              rd_idle,
     output                             wr_cmd_valid,
     input                              wr_cmd_ready,
     output [`FRS_AXI_AW-1:0]           wr_cmd_addr,
     output [17:0]                      wr_cmd_beats,
     output                             wr_cmd_src,
     input                              wr_err_valid,
     input  [1:0]                       wr_err_resp,
     input                              wr_idle,
     output                             dma_stop,
     output                             eng_flush,
     output [`FRS_LOGN_W-1:0]           log_n,
     output                             sb_start,
     output                             sb_sel,
     output [35:0]                      sb_q,
     output [35:0]                      sb_qinv,
     output [35:0]                      sb_one,
     output [35:0]                      sb_psi_inv,
     output [35:0]                      sb_psi_inv_hi,
     input                              sb_busy,
     output                             xf_start,
     output                             xf_half,
     output                             xf_sel,
     output [35:0]                      xf_q,
     output [35:0]                      xf_qinv,
     output [35:0]                      xf_ninv,
     output [35:0]                      xf_last_tw,
     input                              xf_busy,
     output                             ul_start,
     output                             ul_half,
     input                              ul_busy,
     input  [LOG_N_MAX:0]               ul_count,
     input  [3:0]                       bf_issued,
     output                             rc_start,
     output [`FRS_LVL_W-1:0]            rc_lvl,
     output [8:0]                       rc_tiles,
     output                             rc_signed,
     output [`FRS_WORDS_W-1:0]          rc_words,
     output [L_MAX*36-1:0]              job_q,
     output [L_MAX*36-1:0]              job_qinv,
     output [L_MAX*`FRS_K_W-1:0]        job_k,
     output [L_MAX*36-1:0]              job_qbig,
     output [L_MAX*36-1:0]              job_half,
     input                              gc_rd_en,
     input  [CA_W-1:0]                  gc_rd_addr,
     input                              tb_release,
     input                              tb_release_half,
     input                              rc_done,
     output [31:0]                      perf_xform,
     output [31:0]                      perf_bfly,
     output [31:0]                      perf_recon
   );

The sequencer pops the head of the job queue when it is idle, holds the
descriptor, and validates it against the committed slot state (``slot_logn``,
``slot_lvl``) and the alignment of the three addresses. A job whose admission
record says the slot was not VALID completes with SLOT_INVALID, and one that
fails validation with BAD_JOB, both without any command to the DMA engines.

Transform phase. For each limb i the sequencer reads the limb record from the
constant RAM, starts the seed build for limb i into seed buffer ``i mod 2``
once the transform of limb i-2 has ended, and issues a poly-destination read
command for the N words of limb i into half ``i mod 2``. It drives
``rd_load_limit`` to ``ul_count`` while an unload of that half is pending or
running, and to N otherwise, which implements the load-after-unload rule. The
transform of limb i starts when its load segment is done, its seed build has
ended and the transform of limb i-1 has ended. When a transform ends, the
sequencer starts the unload of that half and issues an unload-source write
command of N/4 beats to ``scratch_addr + 8 N i``. The phase ends when every
write response of the phase has returned (``wr_idle``).

Reconstruction phase. The sequencer copies q_i, -q_i^-1 and K_i for i < L,
the limbs of Q_L and its bit length into job-local registers, forms
``(Q_L + 1) / 2`` limb-serially, computes W, and pulses ``rc_start``. It
then issues one packer-source write command of ``N W / 4`` beats at
``out_addr``, and gathers for tile t (L tile-destination read commands of 256
words, one per limb in ascending order) into tile half ``t mod 2`` whenever
that half is free. A half becomes busy when its first gather command is
issued and free again at ``tb_release``. While the phase runs, the constant
RAM port is driven from ``gc_rd_en`` and ``gc_rd_addr``. The phase ends when
``rc_done`` has pulsed and every write response has returned.

Stop. On an error or a matching ABORT the sequencer records the first cause,
raises ``dma_stop`` and ``eng_flush``, waits until both DMA engines are idle,
drops both, and writes the completion entry. ``run_busy`` is high from the pop
of a job until its completion entry is written, and ``rel_valid`` pulses in
that cycle with the job's slot.

The load limit is 0 while an unload of the target half is owed but not yet
started, because ``ul_count`` still shows the previous unload until
``ul_start``. Only one load command is in flight at a time. Stop is
registered, so it rises in the cycle after the first error. The performance
counters are written at every completion, so a job rejected at validation
reports zeros.

DMA engines
-----------

::

   module frs_dma_rd #(
     parameter LOG_N_MAX = 16
   ) (
     input                              clk,
     input                              rst_n,
     output                             m_axi_arvalid,
     input                              m_axi_arready,
     output [`FRS_AXI_AW-1:0]           m_axi_araddr,
     output [7:0]                       m_axi_arlen,
     output [2:0]                       m_axi_arsize,
     output [1:0]                       m_axi_arburst,
     output [3:0]                       m_axi_arid,
     output [3:0]                       m_axi_arcache,
     output [2:0]                       m_axi_arprot,
     input                              m_axi_rvalid,
     output                             m_axi_rready,
     input  [`FRS_AXI_DW-1:0]           m_axi_rdata,
     input  [1:0]                       m_axi_rresp,
     input                              m_axi_rlast,
     input  [3:0]                       m_axi_rid,
     input                              cmd_valid,
     output                             cmd_ready,
     input  [`FRS_AXI_AW-1:0]           cmd_addr,
     input  [16:0]                      cmd_words,
     input  [35:0]                      cmd_q,
     input                              cmd_dest,
     input                              cmd_half,
     input  [`FRS_LVL_W-1:0]            cmd_row,
     input  [16:0]                      load_limit,
     output                             ld_valid,
     output                             ld_half,
     output [LOG_N_MAX-1:0]             ld_addr,
     output [4*36-1:0]                  ld_data,
     output                             tw_valid,
     output                             tw_half,
     output [`FRS_LVL_W-1:0]            tw_row,
     output [7:0]                       tw_col,
     output [4*36-1:0]                  tw_data,
     output                             tw_row_done,
     output                             seg_done,
     output                             seg_dest,
     output                             seg_half,
     output [`FRS_LVL_W-1:0]            seg_row,
     output                             err_valid,
     output [1:0]                       err_resp,
     output                             range_err,
     input                              stop,
     output                             idle
   );

A command reads ``cmd_words`` consecutive 64-bit words (a multiple of 64)
from ``cmd_addr`` and checks each against ``cmd_q``. Commands are served in
order and their bursts may overlap in flight. A poly-destination command
writes its beats to the load port at word addresses from 0, and issues the
burst for command-relative words [a, a + n) only when ``a + n`` is at most
``load_limit``. A tile-destination command writes its beats to the tile port
at row ``cmd_row`` and columns from 0, with ``tw_row_done`` on the last beat.
``seg_done`` pulses with the command's destination, half and row in the
cycle of its last beat. Word k of a beat is ``rdata[64k +: 64]`` and goes to
``*_data[36k +: 36]``; it is a range error if bits 63:36 are not zero or the
value is not below ``cmd_q``. ``err_valid`` pulses on a beat with SLVERR or
DECERR and ``range_err`` on a beat with a range error; beats with either are
still written. ``m_axi_rready`` is high in every cycle out of reset. ``idle``
is high when no command is pending and no burst is outstanding.

::

   module frs_dma_wr (
     input                              clk,
     input                              rst_n,
     output                             m_axi_awvalid,
     input                              m_axi_awready,
     output [`FRS_AXI_AW-1:0]           m_axi_awaddr,
     output [7:0]                       m_axi_awlen,
     output [2:0]                       m_axi_awsize,
     output [1:0]                       m_axi_awburst,
     output [3:0]                       m_axi_awid,
     output [3:0]                       m_axi_awcache,
     output [2:0]                       m_axi_awprot,
     output                             m_axi_wvalid,
     input                              m_axi_wready,
     output [`FRS_AXI_DW-1:0]           m_axi_wdata,
     output [`FRS_AXI_DW/8-1:0]         m_axi_wstrb,
     output                             m_axi_wlast,
     input                              m_axi_bvalid,
     output                             m_axi_bready,
     input  [1:0]                       m_axi_bresp,
     input  [3:0]                       m_axi_bid,
     input                              cmd_valid,
     output                             cmd_ready,
     input  [`FRS_AXI_AW-1:0]           cmd_addr,
     input  [17:0]                      cmd_beats,
     input                              cmd_src,
     input                              ul_valid,
     output                             ul_ready,
     input  [4*36-1:0]                  ul_data,
     input                              pk_valid,
     output                             pk_ready,
     input  [`FRS_AXI_DW-1:0]           pk_data,
     output                             err_valid,
     output [1:0]                       err_resp,
     input                              stop,
     output                             idle
   );

A command writes ``cmd_beats`` beats from the named source to consecutive
addresses from ``cmd_addr``. Unload beats are zero-extended, word k to
``wdata[64k +: 64]``. Commands are served in order, and a later command may
start while bursts of an earlier one are outstanding. ``idle`` is high when
no command is pending, no beat is buffered and no burst is outstanding. While
``stop`` is high both source readies are high and their beats are dropped.
``m_axi_bready`` is high in every cycle out of reset.

The read engine keeps each 40-bit address as a 4 KB page and an offset, so
only a 28-bit increment is needed, and passes every burst through a register
where the load gate and the limit of 16 outstanding bursts are checked. R
beats go through three register stages, and the range check is split into
two 18-bit compares, so a beat, its ``err_valid`` and its ``range_err``
leave three cycles after the R handshake. While ``stop`` is high the read
engine reports no errors. The write engine plans bursts into a buffer of 64
beats and issues AW only once a burst is complete in it.

Transform engine
----------------

::

   module frs_intt #(
     parameter LOG_N_MAX = 16,
     parameter NUM_BF    = 8
   ) (
     input                              clk,
     input                              rst_n,
     input                              flush,
     input  [`FRS_LOGN_W-1:0]           log_n,
     input                              sb_start,
     input                              sb_sel,
     input  [35:0]                      sb_q,
     input  [35:0]                      sb_qinv,
     input  [35:0]                      sb_one,
     input  [35:0]                      sb_psi_inv,
     input  [35:0]                      sb_psi_inv_hi,
     output                             sb_busy,
     input                              xf_start,
     input                              xf_half,
     input                              xf_sel,
     input  [35:0]                      xf_q,
     input  [35:0]                      xf_qinv,
     input  [35:0]                      xf_ninv,
     input  [35:0]                      xf_last_tw,
     output                             xf_busy,
     output [3:0]                       bf_issued,
     input                              ld_valid,
     input                              ld_half,
     input  [LOG_N_MAX-1:0]             ld_addr,
     input  [4*36-1:0]                  ld_data,
     input                              ul_start,
     input                              ul_half,
     output                             ul_busy,
     output [LOG_N_MAX:0]               ul_count,
     output                             ul_valid,
     input                              ul_ready,
     output [4*36-1:0]                  ul_data
   );

The seed build fills seed buffer ``sb_sel`` for the limb whose constants it
is given: T_lo[k] = psi^-k for k < 2^LO and T_hi[k] = psi^-(k 2^LO) for
k < 2^(LOG_N_MAX - LO), in Montgomery form. The transform runs the merged
Gentleman-Sande inverse over ``log_n`` stages in poly half ``xf_half`` with
seed buffer ``xf_sel``. Stage twiddles are psi^-brv(h + i), formed from the
seeds. The last stage pairs words j and j + N/2. There the difference,
written to word j + N/2, is multiplied by ``xf_last_tw`` (psi^-(N/2) N^-1), and
the sum, written to word j, by ``xf_ninv``. Input words are in bit-reversed order and
output words in natural order, both at word address k of the half.
``bf_issued`` is the number of butterflies issued in the cycle.

The load port writes four words at ``ld_addr`` to ``ld_addr + 3`` of half
``ld_half`` in the cycle it is valid; that half is never the one being
transformed. The unload reads the N words of half ``ul_half`` in ascending
order, four per beat, and ``ul_count`` counts the words read from the half
since ``ul_start``. The polynomial buffer has 4 NUM_BF banks per half and a
conflict-free mapping for the 2 NUM_BF reads and writes of every transform
cycle and for four consecutive addresses.

Each lane (``frs_intt_bf``) spends two cycles on its adds before its
Montgomery multipliers start. It forms U + V - q and U - V + q in carry-save
form, so that q, which all lanes share, passes a single full-adder level.
Synthesis builds the adds as ripple-carry chains, and a 37-bit chain fills
the clock period, so U + V and both carry-save pairs are added in their low
18 bits in the first cycle and in their upper 19 bits in the second. The butterfly multiplier then
takes U - V + q (below 2q) and the twiddle that the other multiplier has
formed from the two seeds, and in the last stage the twiddle multiplier takes
U + V and ``xf_ninv`` instead. The sign of U + V - q picks the reduced
U + V in the third cycle, and a delay line brings it to the write beside the
product.

Stages follow each other without a drain. Every word that a stage reads was
written by the previous stage at least N/(4 NUM_BF) groups earlier, which is
32 cycles or more in every build, and the read-to-write pipeline of a lane is
18 cycles, so no read can overtake a pending write. The checker of the
polynomial buffer checks the per-word order in simulation, and
``frs_intt_chk`` refuses a build in which the distance at N = 2^10 is shorter
than the pipeline. The seed tables are replicated per lane, and a seed build
takes 2^LO + 2^(LOG_N_MAX-LO) plus about 60 cycles.

Garner, reconstruction and packer
---------------------------------

::

   module frs_garner #(
     parameter L_MAX = 24
   ) (
     input                              clk,
     input                              rst_n,
     input                              flush,
     input                              rc_start,
     input  [`FRS_LVL_W-1:0]            rc_lvl,
     input  [8:0]                       rc_tiles,
     input  [L_MAX*36-1:0]              job_q,
     input  [L_MAX*36-1:0]              job_qinv,
     input  [L_MAX*`FRS_K_W-1:0]        job_k,
     input                              tw_valid,
     input                              tw_half,
     input  [`FRS_LVL_W-1:0]            tw_row,
     input  [7:0]                       tw_col,
     input  [4*36-1:0]                  tw_data,
     input                              tw_row_done,
     output                             tb_release,
     output                             tb_release_half,
     output                             gc_rd_en,
     output [CA_W-1:0]                  gc_rd_addr,
     input  [`FRS_CONST_W-1:0]          gc_rd_data,
     input                              dig_rd_en,
     input                              dig_rd_half,
     input  [`FRS_LVL_W-1:0]            dig_rd_row,
     input  [3:0]                       dig_rd_group,
     output [16*36-1:0]                 dig_rd_data,
     output [1:0]                       dig_full,
     input                              dig_release,
     input                              dig_release_half
   );

Tile t of a job uses tile half and digit half ``t mod 2``. Garner starts tile
t when rows 0 and 1 of its tile half have arrived (row 0 alone when L = 1)
and its digit half is not full, and reads each later row only once it has
arrived. It writes digit row i of the 16 groups into the digit half, sets
``dig_full`` for the half when the tile is complete and pulses
``tb_release`` for the tile half once no row of it will be read again. Digit
``dig_rd_data[36k +: 36]`` is v_row of coefficient 16 group + k, valid
``FRS_DIG_RD_LAT`` (2) cycles after ``dig_rd_en``. ``gc_rd_data`` is valid
``FRS_CONST_RD_LAT`` cycles after ``gc_rd_en``.

::

   module frs_recon #(
     parameter L_MAX = 24
   ) (
     input                              clk,
     input                              rst_n,
     input                              flush,
     input                              rc_start,
     input  [`FRS_LVL_W-1:0]            rc_lvl,
     input  [8:0]                       rc_tiles,
     input                              rc_signed,
     input  [L_MAX*36-1:0]              job_q,
     input  [L_MAX*36-1:0]              job_qbig,
     input  [L_MAX*36-1:0]              job_half,
     output                             dig_rd_en,
     output                             dig_rd_half,
     output [`FRS_LVL_W-1:0]            dig_rd_row,
     output [3:0]                       dig_rd_group,
     input  [16*36-1:0]                 dig_rd_data,
     input  [1:0]                       dig_full,
     output                             dig_release,
     output                             dig_release_half,
     output                             pk_valid,
     input                              pk_ready,
     output [L_MAX*36-1:0]              pk_value,
     output                             pk_neg,
     output                             rc_done
   );

Recon evaluates X = v_0 + q_0 (v_1 + q_1 (... + q_(L-2) v_(L-1))) for the 16
coefficients of a group in lockstep, decides the sign by the borrow of
X - (Q_L + 1)/2 when ``rc_signed`` is set (also at L = 1), and delivers the
coefficients in ascending order. ``pk_value`` holds the low 36 L_MAX bits of
the output integer (X, or X - Q_L when negative) and ``pk_neg`` its sign, and
every higher bit of the output equals ``pk_neg``. ``rc_done`` pulses after
the last coefficient of the job has been delivered.

::

   module frs_packer #(
     parameter L_MAX = 24
   ) (
     input                              clk,
     input                              rst_n,
     input                              flush,
     input  [`FRS_WORDS_W-1:0]          rc_words,
     input                              pk_valid,
     output                             pk_ready,
     input  [L_MAX*36-1:0]              pk_value,
     input                              pk_neg,
     output                             po_valid,
     input                              po_ready,
     output [`FRS_AXI_DW-1:0]           po_data
   );

The packer emits the ``rc_words`` (W) words of each coefficient, low word
first, packed contiguously four words to a beat, so coefficient j starts at
word ``W j`` of the stream. It sustains one beat a cycle.

Garner spends one extra step per tile copying row 0 into the digit buffer,
and step (i, j), for 0 <= j < i < L, turns the running value t_i of row i
into (t_i + K_i - v_j) (q_j^-1 mod q_i) R mod q_i. Step (i, j) reads the
running value that step (i, j - 1) wrote (the tile word when j = 0) and the
digit v_j that step (j, j - 1) wrote (the copy when j = 0). A lane registers
the operands of a step in the cycle after its issue, adds them in the next
cycle and starts the multiplier in the third, because the reads through the
row select of the macros leave no time for the whole add. K_i - v_j is
formed as the digit is registered, so the add stage adds two operands, t and
K_i - v_j. The Garner multiplier takes 13 cycles, one more than the
butterflies' (below), so the result of a step is written 16 cycles after its
issue and can be read 17 cycles after it. This is the pipeline depth
``G_DEPTH`` of ``frs_garner``.

Issue order. The rows of a tile are taken in pairs (a, a + 1) that end at
row L - 1: (L - 2, L - 1), (L - 4, L - 3) and so on down to (1, 2) when L is
odd, or to (0, 1) when L is even, where row 0 is the copy and the pair (0, 1)
has only the step (1, 0). The copy comes first, then the pairs from the
lowest up. Within a pair the two rows alternate, (a, 0),
(a + 1, 0), (a, 1), (a + 1, 1), ..., (a, a - 1), (a + 1, a - 1), and the
last step (a + 1, a) of a pair is issued right after the first step of the
next pair. A tile at L = 5, for example, issues the copy, (1, 0), (2, 0),
(3, 0), (2, 1), (4, 0), (3, 1), (4, 1), (3, 2), (4, 2) and (4, 3). Each step
then reads results of steps issued at least two slots (32 cycles) earlier,
except the last step of the tile (L >= 3), whose row has no other step left
and whose tile no other step. It waits until 19 cycles after the step before
it, a bubble of 3 cycles. ``frs_garner`` issues a step that reads the result
of the step issued last only ``G_DIST`` = ``G_DEPTH`` + ``G_SPARE`` = 19
cycles after it, so every read of a result comes at least 2 cycles
(``G_SPARE``) after the first cycle in which it could, at every L. The order
keeps the step count of 1 + L (L - 1) / 2, so a tile takes 16 (L (L - 1) / 2
+ 1) cycles plus 3 from L = 3 on, and the reconstruction rate at N = 2^10,
L = 24 changes from 23.10 to 23.16 cycles per coefficient. The inverse of
step (i, j) is read from ``INV_BASE + i (i - 1) / 2 + j`` of the constant
RAM, one step ahead as before. The running values hold a word per group and
row parity, because the two rows of a pair are in flight together. Step
(a + 1, 0) shares its word with row a - 1, whose last step is issued just
before it and has read the word before (a + 1, 0) writes it.
``frs_garner_chk`` rebuilds the order from L and checks every issued step
against it, and checks that every read of a running value or a digit comes
after the right step wrote the word and at least 2 cycles after the first
cycle in which it could be read.

Garner multiplier. The latest path of the default build ran in the
Garner multiplier, from the register of q to a partial product of m q, and
the row order above left no cycle to add a stage. With the pair order the
Garner lanes instantiate ``frs_mont_mul`` with ``MQ_SPLIT`` = 1
(``FRS_GARNER_MQ_SPLIT``), which has ``frs_mul36`` (``PP_SPLIT``) form each
18 by 18 bit partial product of m q from two 9 by 18 bit products in one
stage and their sum in the next. The butterflies keep ``MQ_SPLIT`` = 0 and
their 12-cycle multiplier, because their schedule is fixed by the transform
stage distance and their path did not fail. A stage in the multiplier was
chosen over a recoded q or multiples of q formed a slot ahead because it
does not depend on how synthesis builds the multiply, leaves the operands
and the checker of ``frs_mont_mul`` as they are, and costs registers only
in the 16 Garner lanes (frs_garner grows from 173,307 to 184,260 cells in
the default build). The default build now meets 2.60 ns with 17 ps to
spare, and its latest path has left the multiplier.

The multiplier operands that all lanes share (the inverse, q_i and -q_i^-1)
are passed to the lanes on nets marked ``keep``, and synthesis is told not to
join registers behind such nets. Each lane then keeps its own operand
registers. Joined into one, they drove the multipliers of all 16 lanes and
set the latest path of the default build.

The 16 lanes read their buffers at the same address in the same cycle, and
write the digit buffer and the running values together, so each of these
RAMs holds a word of all 16 lanes (lane k in bits ``36k +: 36``). A tile
beat writes the four lanes of one beat slot (lane / 4), so the tile buffer
has one RAM per beat slot with a word of four lanes. The digit buffer has one
RAM per half, so Garner and recon read in parallel. The lanes keep the
adder, the multiplier and the read registers.

.. list-table::
   :header-rows: 1

   * - RAM
     - Count
     - Words x bits
     - Macros at L_MAX 2, 6, 24
   * - tile buffer ``g_tile[s].u_tile``
     - 4
     - 32 L_MAX x 144
     - 3, 6, 18
   * - digit buffer ``g_dig[h].u_dig``
     - 2
     - 16 L_MAX x 576
     - 13, 9, 27
   * - running values ``u_temp``
     - 1
     - 32 x 576
     - 13, 13, 13

A tile RAM holds both tile halves, and row i and group g of half h are at
word ``16 L_MAX h + 16 i + g``. A digit RAM holds row i and group g at word
``16 i + g``. The macro counts of the table are per RAM. The tile buffer at
L_MAX 2 is built from 64 x 64 macros, the digit buffer at L_MAX 2 and the
running values from 32 x 46 macros, and the other RAMs of the table from
128 x 64 macros.

Recon registers the multiplier operand and centers in a separate result
buffer, from which a 16-coefficient staging register feeds the packer.
``rc_done`` pulses when the last coefficient enters the packer.

Recon evaluates a group in L - 1 Horner steps (one step at L = 1). Step s
multiplies an accumulator of s limbs by q_(L-1-s) and adds the digit
v_(L-1-s), and it issues one limb of the accumulator a cycle. A step reads
limbs that the step before writes five cycles after reading them, and the
last step of a group has no successor that reads them, so the cycles of a
step are:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - s < L - 1
     - max(s, 5)
   * - s = L - 1, the last of the group
     - max(L - 1, 3), or more while the result buffer is not free

A group of 16 coefficients at L = 24 thus takes 286 cycles when recon never
waits for digits, 17.9 cycles per coefficient. ``tb_recon`` times every step
from the digit reads of recon, which read the carry digit of step s from row
L - 1 - s in the second cycle of the step, and fails on a step of another
length. Every test of the recon unit list runs this check. ``recon_l6``
times steps padded to 5 cycles, and ``recon_l12`` and ``recon_l24`` also
time steps of more than 5 limbs, which take one cycle per limb.

Recon reads a digit half for the last time when it reads the carry digit of
the last step of group 15 of a tile, and pulses ``dig_release`` for that
half in the next cycle. Garner clears ``dig_full`` of the half with the
release, so it can start the next tile of that half one cycle after the
pulse. The data of the last read leaves the RAM ``FRS_DIG_RD_LAT`` cycles
after the read, before Garner writes the first digit of the new tile.
``tb_recon`` fails when a release does not follow the last read of its half
by exactly one cycle, or when a job ends with other than one release a
tile. Every test of the recon unit list runs this check (``recon_l24`` and
``recon_random``, for example), and the bound checkers of both units
(``a_recon_reads_full``, ``a_own_reads_free`` and ``a_reads_full``) fail on
a read of a half that the reading unit does not own, in every test that
contains the units.

A flush masks every buffer write that the transform and Garner pipelines
still hold. The multipliers have no flush input and finish the products
they hold, but the writes are enabled from valid bits that the flush clears
(the group valid line and the bank write registers of the transform engine,
and the slot pipeline and result delay line of Garner), never from the
multiplier outputs. A job after a flush therefore finds the polynomial
buffer, the digit buffer and the running values written by itself alone.
``intt_flush`` and ``recon_flush`` flush the engines in the middle of a job
with products in flight and fail on any write to these buffers in the 40
cycles after the flush. At the top level, ``abort`` aborts a job in each
phase and checks the jobs that follow against the reference model.
