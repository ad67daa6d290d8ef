Forsterite-CRT interface specification
======================================

Forsterite-CRT reconstructs the integer coefficients of a polynomial from its
residues under an RNS basis of L primes q_0 to q_(L-1), each below 2^36. A
job reads L limbs, takes each out of the NTT domain by a negacyclic inverse
NTT of size N = 2^logN, writes them to a scratch area, and then combines the
limbs of every coefficient by the Chinese remainder theorem into an integer
below Q_L = q_0 q_1 ... q_(L-1), written as 64-bit words. The host controls
the block through 32-bit registers, keeps up to four parameter sets in
*slots*, and submits jobs to a 16-entry job queue. Every job that is accepted
produces exactly one entry in a 16-entry completion queue.

This document specifies everything that can be seen at the ports and in the
registers. Register offsets and field positions are repeated in the C header
``sw/include/frs_regs.h`` and in ``rtl/frs_defs.vh``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - LOG_N_MAX
     - 10 to 16
     - 16
     - largest log2 of the ring dimension
   * - L_MAX
     - 2 to 24
     - 24
     - largest number of limbs
   * - NUM_BF
     - 2, 4, 8
     - 8
     - butterflies in the transform engine

The parameters change capacity and speed. They change no register offset or
field position and no result.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - clock, every port is synchronous to its rising edge
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - s_axil_awvalid, s_axil_awready
     - in, out
     - 1
     - AXI4-Lite write address handshake
   * - s_axil_awaddr
     - in
     - 12
     - write byte address
   * - s_axil_awprot
     - in
     - 3
     - ignored
   * - s_axil_wvalid, s_axil_wready
     - in, out
     - 1
     - write data handshake
   * - s_axil_wdata
     - in
     - 32
     - write data
   * - s_axil_wstrb
     - in
     - 4
     - ignored, every write writes all 32 bits
   * - s_axil_bvalid, s_axil_bready
     - out, in
     - 1
     - write response handshake
   * - s_axil_bresp
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - s_axil_arvalid, s_axil_arready
     - in, out
     - 1
     - read address handshake
   * - s_axil_araddr
     - in
     - 12
     - read byte address
   * - s_axil_arprot
     - in
     - 3
     - ignored
   * - s_axil_rvalid, s_axil_rready
     - out, in
     - 1
     - read data handshake
   * - s_axil_rdata
     - out
     - 32
     - read data
   * - s_axil_rresp
     - out
     - 2
     - always OKAY (0)
   * - m_axi_ar*
     - out
     - 
     - read address: arvalid, arready (in), araddr [39:0], arlen [7:0],
       arsize [2:0], arburst [1:0], arid [3:0], arcache [3:0], arprot [2:0]
   * - m_axi_r*
     - in
     - 
     - read data: rvalid, rready (out), rdata [255:0], rresp [1:0], rlast,
       rid [3:0]
   * - m_axi_aw*
     - out
     - 
     - write address: awvalid, awready (in), awaddr [39:0], awlen [7:0],
       awsize [2:0], awburst [1:0], awid [3:0], awcache [3:0], awprot [2:0]
   * - m_axi_w*
     - out
     - 
     - write data: wvalid, wready (in), wdata [255:0], wstrb [31:0], wlast
   * - m_axi_b*
     - in
     - 
     - write response: bvalid, bready (out), bresp [1:0], bid [3:0]
   * - irq
     - out
     - 1
     - level interrupt, active high

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low and in
the cycle it rises, the block accepts no transfer on any port:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready``
and ``m_axi_bready`` are low, and every valid output (``s_axil_bvalid``,
``s_axil_rvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``) and
``irq`` are low. A register access presented in the first cycle after
``rst_n`` is sampled high is served normally.

Reset empties both queues, ends the running job without a completion entry,
makes every slot INVALID with generation 0, lock count 0 and failure code 0,
clears the shadows, the staging registers, the interrupt status and enable,
and the performance counters. A transaction that was in flight on either AXI
port when reset was asserted is abandoned. The memory system on ``m_axi`` must
be reset together with the block, since bursts that were issued before reset
are neither completed nor tracked after it.

Register access
---------------

The register port serves one transaction at a time. A write is taken when
both ``s_axil_awvalid`` and ``s_axil_wvalid`` are high, with ``awready`` and
``wready`` high together for one cycle, and its response follows. A read is
taken with ``arready`` and its data follows. If a read and a write are
presented in the same cycle while the port is idle, the write is served
first. A new transaction is taken only after the previous response has been
accepted, so the effect of every write, including the slot state it changes,
is visible to the next transaction.

Address bits 1:0 are ignored. Reads of offsets that hold no register and of
the write-only registers return 0, and bits outside the fields of a register
read as 0. Writes to offsets that hold no register and to read-only
registers are ignored. Every response is OKAY except the refused
writes listed below, which get SLVERR and change nothing.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x46525343
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major and [15:0] minor release (1.0)
   * - 0x008
     - BUILD
     - RO
     - build
     - [4:0] LOG_N_MAX, [12:8] L_MAX, [19:16] NUM_BF
   * - 0x020
     - JOB_CFG
     - RW
     - 0
     - [1:0] slot, [8:4] logN, [16:12] L, [20] COEF (coefficient-domain input)
   * - 0x024
     - JOB_TAG
     - RW
     - 0
     - [15:0] tag
   * - 0x028, 0x02C
     - JOB_IN_LO, JOB_IN_HI
     - RW
     - 0
     - input address bits 31:0, and bits 39:32 in [7:0]
   * - 0x030, 0x034
     - JOB_SCR_LO, JOB_SCR_HI
     - RW
     - 0
     - scratch address, as above
   * - 0x038, 0x03C
     - JOB_OUT_LO, JOB_OUT_HI
     - RW
     - 0
     - output address, as above
   * - 0x040
     - SUBMIT
     - WO
     - 
     - any write submits the staged job
   * - 0x044
     - ABORT
     - WO
     - 
     - [15:0] tag of the job to abort
   * - 0x048
     - QUEUE_STATUS
     - RO
     - 0
     - [4:0] jobs waiting in the job queue, [12:8] entries in the completion
       queue, [16] a job is running or waits with its entry
   * - 0x050
     - CPL_INFO
     - RO
     - 0
     - head completion entry: [15:0] tag, [23:16] status, [24] channel,
       [26:25] response, [31] entry valid
   * - 0x054
     - CPL_GEN
     - RO
     - 0
     - [15:0] slot generation, [17:16] slot
   * - 0x058
     - CPL_CYCLES
     - RO
     - 0
     - cycle count of the job
   * - 0x05C
     - CPL_POP
     - WO
     - 
     - any write removes the head completion entry
   * - 0x060
     - IRQ_STATUS
     - RO, W1C
     - 0
     - [0] CPL (completion queue not empty, read-only), [1] COMMIT (a commit
       has ended, write 1 to clear)
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - [1:0] enables for the causes of IRQ_STATUS
   * - 0x070
     - PERF_XFORM
     - RO
     - 0
     - transform-phase cycles of the last finished job
   * - 0x074
     - PERF_BFLY
     - RO
     - 0
     - butterflies issued by the last finished job
   * - 0x078
     - PERF_RECON
     - RO
     - 0
     - reconstruction-phase cycles of the last finished job
   * - 0x080 + 16 s
     - SLOT_STATUS[s]
     - RO
     - 0
     - [1:0] state, [8:4] lock count, [31:16] generation
   * - 0x084 + 16 s
     - SLOT_FAIL[s]
     - RO
     - 0
     - [3:0] failure code of the last commit, [12:8] limb
   * - 0x088 + 16 s
     - SLOT_INFO[s]
     - RO
     - 0
     - committed [4:0] logN, [12:8] L_s, [16] SIGNED
   * - 0x0C0
     - COMMIT
     - WO
     - 
     - [1:0] slot to commit
   * - 0x800 + 0x200 s
     - SHADOW_CFG[s]
     - RW
     - 0
     - [4:0] logN, [12:8] L_s, [16] SIGNED
   * - 0x880 + 0x200 s + 16 i
     - SHADOW_Q_LO[s][i]
     - RW
     - 0
     - bits 31:0 of q_i
   * - 0x884 + 0x200 s + 16 i
     - SHADOW_Q_HI[s][i]
     - RW
     - 0
     - [3:0] bits 35:32 of q_i; reads [4] as 1 if any of bits 31:4 was
       written as 1
   * - 0x888 + 0x200 s + 16 i
     - SHADOW_PSI_LO[s][i]
     - RW
     - 0
     - bits 31:0 of psi_i
   * - 0x88C + 0x200 s + 16 i
     - SHADOW_PSI_HI[s][i]
     - RW
     - 0
     - as SHADOW_Q_HI, for psi_i

Slot s ranges over 0 to 3 and limb i over 0 to 23. Shadow limbs at or above
L_MAX read 0 and ignore writes. A value written with any of bits 31:4 of its
HI register set counts as at least 2^36. CPL_INFO, CPL_GEN and CPL_CYCLES
read 0 while the completion queue is empty.

Writes that are refused with SLVERR:

.. list-table::
   :header-rows: 1

   * - Write
     - Refused when
   * - SUBMIT
     - the job queue holds 16 jobs
   * - COMMIT
     - the slot's lock count is not 0, or the slot is PENDING or DERIVING
   * - any SHADOW register of slot s
     - slot s is PENDING or DERIVING
   * - CPL_POP
     - the completion queue is empty at the start of the cycle in which the
       write is taken, even if an entry is written in that cycle

A write to ABORT never fails.

Jobs
----

A job is staged in JOB_CFG, JOB_TAG and the six address registers, and
submitted by a write to SUBMIT. The staging registers keep their values, so a
job that differs only in some fields needs only those written. The tag is the
host's own and need not be unique, though ABORT acts on the running job only
when its tag matches.

In the cycle of an accepted SUBMIT write the descriptor enters the job queue
together with an admission record: whether the named slot was VALID at the
start of that cycle, and its generation. The lock count of the slot
increments in the same cycle. Jobs run one at a time in submission order.
When a job reaches the head of the queue and the block is idle, it leaves
the job queue and starts, and its cycle count begins. It is checked in this
order:

1. If the slot was not VALID at admission, the job completes with
   SLOT_INVALID.
2. If L is 0 or above the slot's committed L_s, logN differs from the slot's
   committed logN, or any of the three addresses is not a multiple of 32,
   the job completes with BAD_JOB.

A job that completes in either way makes no memory access. Otherwise it runs
the transform phase (unless COEF is set) and then the reconstruction phase,
both with the slot's committed constants, logN, L and SIGNED flag. Since a
slot cannot be committed while a job names it, these are the constants of the
generation recorded at admission.

The input, scratch and output regions must not overlap, and each must lie
below 2^40. The block does not check either.

Completion
----------

A completion entry is written when a job ends, in the same cycle as its
slot's lock count decrements. If the completion queue is full, the ended job
waits with its entry, and no other job starts until the entry is written.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - tag
     - JOB_TAG of the job
   * - status
     - outcome, below
   * - channel, response
     - for BUS_ERROR: 0 for a read response (R) or 1 for a write response
       (B), and the response, 2 for SLVERR or 3 for DECERR; 0 otherwise
   * - generation, slot
     - the slot named by the job and its generation recorded at admission
   * - cycles
     - clock cycles from the cycle the job started to the cycle its entry is
       written, saturating at 2^32 - 1

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Cause
   * - 0
     - OK
     - the output is complete and every write response was OKAY
   * - 1
     - BAD_JOB
     - the descriptor does not fit the slot (see Jobs)
   * - 2
     - SLOT_INVALID
     - the slot was not VALID when the job was submitted
   * - 3
     - INPUT_RANGE
     - a word read had a bit set in 63:36 or a value not below its limb's
       modulus
   * - 4
     - BUS_ERROR
     - a read or write response was SLVERR or DECERR
   * - 5
     - ABORTED
     - ABORT was written with the tag of the running job

The block takes an ABORT in the cycle of its write, a B response one cycle
after its handshake, and an R beat, with its response and the range of its
words, three cycles after its handshake. The first error or abort taken
decides the status. Among those taken in one cycle the order of priority is
ABORTED, BUS_ERROR on R, BUS_ERROR on B, INPUT_RANGE. No read or write burst
of the job is first presented on ``m_axi`` later than 16 cycles after the
failing response beat, the failing input word or the accepted ABORT write.
After the first error or abort the job accepts and drops the data of read
bursts already issued, completes the write bursts already issued and waits
for their responses, and only then writes its entry. The output region then
holds partial data.

ABORT with a tag that does not match the running job, or with no job running,
has no effect. An ABORT written in the same cycle as the running job's entry
is written has no effect on it, and neither has one written while an ended
job waits for room in the completion queue. An ABORT has no effect on a job
that completes with SLOT_INVALID or BAD_JOB. Queued jobs cannot be aborted.

Parameter slots
---------------

Each of the four slots has a shadow, written by the host, and a committed
state that jobs use. The committed state holds logN, L_s, SIGNED, the derived
constants, a state, a generation number and a lock count (the number of
queued and running jobs that name the slot).

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - INVALID
     - 0
     - after reset, or after a failed commit
   * - PENDING
     - 1
     - committed, waiting for the derivation engine
   * - DERIVING
     - 2
     - constants being derived and checked
   * - VALID
     - 3
     - usable by jobs admitted from now on

A write to COMMIT for slot s is refused with SLVERR if the lock count of s is
not 0 or s is PENDING or DERIVING. Otherwise s becomes PENDING in the cycle
of the write, and IRQ_STATUS.COMMIT is not changed until the commit ends.
Pending slots are taken by the derivation engine one at a time, in
round-robin order from the slot after the last one taken. At the end the
slot's committed logN, L_s and SIGNED are those of the shadow when the
derivation started, and the slot becomes VALID with its generation
incremented (wrapping at 2^16), or INVALID with a failure code and limb in
SLOT_FAIL. IRQ_STATUS.COMMIT is set in either case. A successful commit
clears SLOT_FAIL. A commit that fails leaves the generation unchanged.

The shadow can be written at any time except while the slot is PENDING or
DERIVING, including while jobs use the slot, since no job reads the shadow.

Because the register port serves one write at a time and both the admission
and the commit act in the cycle of their write, a SUBMIT and a COMMIT naming
one slot take effect in the order written. A SUBMIT written first locks the
slot, so the COMMIT is refused. A COMMIT written first makes the slot
PENDING, so the job is admitted with the slot not VALID and completes with
SLOT_INVALID. A SUBMIT and the completion of a job on the same slot in one
cycle change the lock count by +1 and -1 together.

Commit checks, in order of precedence:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The commit fails when
   * - 1
     - LOGN
     - logN is below 10 or above LOG_N_MAX (limb 0)
   * - 2
     - LEVEL
     - L_s is 0 or above L_MAX (limb 0)
   * - 3
     - MOD_RANGE
     - q_i is 2^36 or more, or at most 2N
   * - 4
     - MOD_CONGRUENCE
     - q_i mod 2N is not 1
   * - 5
     - ROOT
     - psi_i is not below q_i, or psi_i^N mod q_i is not q_i - 1
   * - 6
     - DUPLICATE
     - q_i equals q_j for some j < i
   * - 7
     - INVERSE
     - a derived inverse multiplied by its operand is not 1
   
The limb checks run for i from 0 to L_s - 1, and the failure reported is the
one with the lowest limb, and within a limb the lowest code.

The moduli are not tested for primality. Once checks 3 to 5 pass, psi_i has
order 2N modulo every prime factor of q_i, so the transform of this
specification is defined and invertible, and psi_i^-1 = psi_i^(2N-1) and
N^-1 = q_i - (q_i - 1)/N exist and are exact. The inverse of q_j modulo q_i
for j < i is derived as q_j^(q_i - 2) mod q_i, which is the inverse whenever
q_i is prime. For a composite q_i the commit fails with INVERSE at limb i
unless that power is an inverse of q_j for every j < i. A composite q_0 is
never the modulus of such an inverse, so a slot whose only composite modulus
is q_0 commits VALID when no other check fails. Every pair of moduli of a
VALID slot is coprime, because each pair inverse was multiplied back, so the
results specified below are defined for its jobs. A commit of
slot s at L_s = 24 ends within 50,000 cycles of its COMMIT write even when
the three other slots are committed just before it.

Memory formats
--------------

Every word is 64 bits, little-endian. Limb i of a polynomial of N = 2^logN
coefficients occupies N words from ``base + 8 N i``. A limb word holds a
residue below q_i in bits 35:0, and bits 63:36 are zero.

In the NTT domain (COEF = 0) word k of input limb i holds

  A_k = sum over j < N of a_j psi_i^((2 brv(k) + 1) j) mod q_i

where a_j is coefficient j of the polynomial modulo q_i and brv reverses the
logN bits of k. This is the output order of the merged Cooley-Tukey forward
negacyclic transform. The transform phase writes a_j to word j of limb i of
the scratch area. With COEF = 1 the input area holds a_j in that layout and
the scratch area is not used.

Let Q_L be the product of the job's first L moduli and
W = ceil(bitlen(Q_L) / 64), at most 14. Coefficient j of the output occupies
W words from ``out_addr + 8 W j``, low word first. The integer X is the
unique value in [0, Q_L) with X mod q_i = a_j mod q_i for every i < L. With
SIGNED = 0 the output is X. With SIGNED = 1 it is X if X < (Q_L + 1)/2 and
X - Q_L otherwise, as a two's complement number of 64 W bits, so it lies in
[-(Q_L - 1)/2, (Q_L - 1)/2].

The job writes the scratch area (NTT-domain jobs) and the output area, and
nothing else.

AXI master behaviour
--------------------

Every burst is INCR (``AxBURST`` = 1) with 32-byte beats (``AxSIZE`` = 5), 1
to 16 beats long, never crossing a 4 KB boundary, with all 32 write strobes
set. ``AxID`` is 0, ``AxCACHE`` is 0b0011 and ``AxPROT`` is 0. At most 16 read
bursts and 8 write bursts are outstanding. An AW is issued only once every W
beat of its burst is held in the block, so a write burst that has been
issued always completes. The W beats of a burst are sent only after its
AWVALID is raised, and AWVALID stays high until AWREADY, also while a job is
stopped, so a W handshake may precede the AW handshake of its burst but a
W beat is never sent for a burst whose AW is not pending or done. ``RREADY`` and
``BREADY`` are high in every cycle out of reset, and RID and BID are ignored.

Within the transform phase the block reads limb i+1 of the input while it
writes limb i-1 to the scratch area, and it requests input words for a half
of its polynomial buffer only after the previous limb in that half has been
read out, so the order of write completion never affects results. The
reconstruction phase starts only once every write response of the transform
phase has returned, and a job completes only once every write response has
returned.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.
IRQ_STATUS.CPL follows the completion queue, and IRQ_STATUS.COMMIT is set
when any commit ends and cleared by writing 1 to it. A commit that ends in
the cycle of a write of 1 to IRQ_STATUS.COMMIT leaves the bit set.

Measured figures
----------------

The transform-phase cycles run from the cycle in which the job's first read
request is handed to the read engine, up to three cycles before its ARVALID,
to the cycle of the last write response of the phase. Butterfly utilization
is PERF_BFLY divided by NUM_BF times PERF_XFORM. The reconstruction-phase
cycles run from the cycle after the transform phase ends (or after the job
starts, in coefficient-domain mode) to the cycle of the last write response.
Reconstruction cycles per coefficient are PERF_RECON divided by N.
