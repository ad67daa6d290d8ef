Four-step NTT block interface specification
===========================================

The four-step NTT block moves RNS polynomials between the coefficient domain
and the evaluation (NTT) domain. A job names a direction, a ring dimension
N = 2^logN, a number of limbs L and four memory areas. For every limb l it
reads the limb's modulus q_l and root psi_l from a parameter array, and then
computes the negacyclic transform of the limb. Both domains are in natural
order:

- forward: â_k = sum over i of a_i psi^((2k+1) i) mod q
- inverse: a_i = N^-1 sum over k of â_k psi^(-(2k+1) i) mod q

for 0 <= i, k < N. A limb is transformed in two passes over external memory
with a scratch area between them, so only a batch of rows or columns is held
on chip. Jobs are submitted through 32-bit registers into an 8-entry job
queue, and every accepted job produces exactly one entry in an 8-entry
completion queue.

Register offsets and field positions are repeated in the C header
``sw/include/frs_ntt_regs.h`` and in ``rtl/frs_ntt_defs.vh``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - LOG_N_MAX
     - 12 to 17
     - 17
     - largest log2 of the ring dimension
   * - NUM_LANES
     - 4, 8, 16
     - 16
     - butterfly lanes, batch width and segment length

The parameters change capacity and speed. They change no register offset or
field position and no result.

Ports
-----

The ports are those of Forsterite-CRT (Forsterite-CRT interface
specification, Ports), with the same names, widths and meanings.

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
   * - s_axil_aw*, s_axil_w*, s_axil_b*
     - 
     - 
     - AXI4-Lite write: awvalid, awready (out), awaddr [11:0], awprot [2:0]
       (ignored), wvalid, wready (out), wdata [31:0], wstrb [3:0] (ignored,
       every write writes all 32 bits), bvalid (out), bready, bresp [1:0]
       (out, OKAY or SLVERR)
   * - s_axil_ar*, s_axil_r*
     - 
     - 
     - AXI4-Lite read: arvalid, arready (out), araddr [11:0], arprot [2:0]
       (ignored), rvalid (out), rready, rdata [31:0] (out), rresp [1:0] (out,
       always OKAY)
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
and clears the staging registers, the interrupt enable and the performance
counters. A transaction that was in flight on either AXI port when reset was
asserted is abandoned. The memory system on ``m_axi`` must be reset together
with the block. The contents of the scratch and destination areas after a
reset in the middle of a job are undefined.

Register access
---------------

The register port serves one transaction at a time, as in Forsterite-CRT. A
write is taken when both ``s_axil_awvalid`` and ``s_axil_wvalid`` are high,
with ``awready`` and ``wready`` high together for one cycle, and its response
follows. A read is taken with ``arready`` and its data follows. If a read and
a write are presented in the same cycle while the port is idle, the write is
served first. A new transaction is taken only after the previous response has
been accepted, so the effect of every write is visible to the next
transaction.

Address bits 1:0 are ignored. Reads of offsets that hold no register return
0, and bits outside the fields of a register read as 0. Writes to unused
offsets and to read-only registers are ignored. Every response is
OKAY except the refused writes listed below, which get SLVERR and change
nothing.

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
     - 0x4652534E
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
     - [4:0] LOG_N_MAX, [12:8] NUM_LANES
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [3:0] jobs waiting in the job queue, [11:8] entries in the completion
       queue, [16] a job is running
   * - 0x020
     - JOB_CFG
     - RW
     - 0
     - [0] INVERSE (0 forward, 1 inverse), [8:4] logN, [22:16] L
   * - 0x024
     - JOB_TAG
     - RW
     - 0
     - [15:0] tag
   * - 0x028, 0x02C
     - JOB_SRC_LO, JOB_SRC_HI
     - RW
     - 0
     - source address bits 31:0, and bits 39:32 in [7:0]
   * - 0x030, 0x034
     - JOB_DST_LO, JOB_DST_HI
     - RW
     - 0
     - destination address, as above
   * - 0x038, 0x03C
     - JOB_SCR_LO, JOB_SCR_HI
     - RW
     - 0
     - scratch address, as above
   * - 0x040, 0x044
     - JOB_PRM_LO, JOB_PRM_HI
     - RW
     - 0
     - parameter array address, as above
   * - 0x048
     - SUBMIT
     - WO
     - 
     - any write submits the staged job
   * - 0x04C
     - ABORT
     - WO
     - 
     - [15:0] tag of the job to abort
   * - 0x050
     - CPL_INFO
     - RO
     - 0
     - head completion entry: [15:0] tag, [23:16] status, [31] entry valid
   * - 0x054
     - CPL_DETAIL
     - RO
     - 0
     - head completion entry: [5:0] limb, [9:8] phase, [14:12] check,
       [16] channel, [19:18] response
   * - 0x058
     - CPL_CYCLES
     - RO
     - 0
     - head completion entry: cycle count of the job
   * - 0x05C
     - CPL_POP
     - WO
     - 
     - any write removes the head completion entry
   * - 0x060
     - IRQ_STATUS
     - RO
     - 0
     - [0] CPL (the completion queue is not empty)
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - [0] enable of CPL
   * - 0x070
     - PERF_CYCLES
     - RO
     - 0
     - cycles in which a job was running
   * - 0x074
     - PERF_RD_BEATS
     - RO
     - 0
     - R beats accepted on ``m_axi``
   * - 0x078
     - PERF_WR_BEATS
     - RO
     - 0
     - W beats accepted on ``m_axi``
   * - 0x07C
     - PERF_LANE_BUSY
     - RO
     - 0
     - cycles in which the lanes issued a butterfly

The reads of CPL_INFO, CPL_DETAIL and CPL_CYCLES return 0 while the
completion queue is empty. The performance counters count from reset and
wrap at 2^32. A job is running from the cycle it leaves the job queue to the
cycle its completion entry is written, both included. A read of STATUS is
made in the cycle after its AR handshake and shows the queue counts at the
start of that cycle, so a job that leaves the job queue in that cycle is
counted as waiting and as running. ``irq`` is the AND of IRQ_STATUS and
IRQ_ENABLE, registered, so it rises or falls one cycle after the status or
enable changes.

Writes that are refused with SLVERR:

.. list-table::
   :header-rows: 1

   * - Write
     - Refused when
   * - SUBMIT
     - the job queue holds 8 jobs
   * - CPL_POP
     - the completion queue is empty at the start of the cycle in which the
       write is taken, even if an entry is written in that cycle

A write to ABORT never fails.

Jobs
----

A job is staged in JOB_CFG, JOB_TAG and the eight address registers, and
submitted by a write to SUBMIT. The staging registers keep their values. The
tag is the host's own and need not be unique. In the cycle of an accepted
SUBMIT write the descriptor enters the job queue. Jobs run one at a time in
submission order. When a job reaches the head of the queue and no job is
running, it leaves the queue, starts and its cycle count begins. A job
submitted to an idle block with an empty job queue leaves the queue in the
cycle after its SUBMIT write.

The job is first validated. It completes with BAD_JOB, without any memory
access, if any of these holds:

1. logN is below 10 or above LOG_N_MAX.
2. L is 0 or above 64.
3. The source, destination or scratch address is not a multiple of 4,096, or
   the parameter address is not a multiple of 32.
4. An area ends above 2^40.
5. Two areas overlap, other than a destination address equal to the source
   address.

The areas are the source [src, src + 8NL), the destination [dst, dst +
8NL), the scratch [scr, scr + 8N) and the parameter array [prm, prm + 16L),
in bytes. A destination equal to the source is an in-place job. Any other
overlap is refused, because pass 2 of one limb would otherwise overwrite the
source of a later limb, or a pass would overwrite its own parameters.

A valid job then runs its check phase, which reads the whole parameter array
and checks every limb before the block writes anything. A limb fails if any
of these checks fails. The failing job completes with PARAM, the lowest
failing limb and the lowest failing check of that limb:

.. list-table::
   :header-rows: 1

   * - Check
     - Name
     - Fails when
   * - 1
     - Q_RANGE
     - q < 3 or q >= 2^36 (the whole 64-bit word is compared)
   * - 2
     - Q_EVEN
     - q is even
   * - 3
     - Q_MOD
     - q mod 2N is not 1
   * - 4
     - PSI_RANGE
     - psi <= 1 or psi >= q (the whole 64-bit word is compared)
   * - 5
     - PSI_ORDER
     - psi^N mod q is not q - 1

Because N is a power of two and q is odd, psi^N = -1 makes psi a principal
2N-th root of unity whether or not q is prime, so the block makes no
primality test. A composite q that passes is transformed as any other.

After the check phase the block transforms limbs 0 to L - 1 in order, each in
pass 1 and then pass 2, and completes the job with OK once every write of the
job has its response.

Memory formats
--------------

Every array holds 64-bit little-endian words. A word holds a residue below
the limb's q in bits 35:0, and bits 63:36 are zero. Limb l of the source and
of the destination starts at base + 8Nl. The block writes words in the same
format.

.. list-table::
   :header-rows: 1

   * - Area
     - Forward job
     - Inverse job
   * - source limb
     - a_i at word i
     - â_k at word k
   * - destination limb
     - â_k at word k
     - a_i at word i
   * - scratch
     - c[k1, i2] at word i2 N1 + k1
     - d[k1, i2] at word k1 N2 + i2
   * - parameter array
     - q_l at byte prm + 16l, psi_l at byte prm + 16l + 8
     - the same

N1 = 2^ceil(logN/2) and N2 = 2^floor(logN/2), so N = N1 N2, and indices are
split as i = N2 i1 + i2 and k = k1 + N1 k2 with 0 <= i1, k1 < N1 and
0 <= i2, k2 < N2. The scratch area holds one limb. After a job that completes
with OK it holds the pass-1 result of limb L - 1:

- forward: c[k1, i2] = psi^((2k1+1) i2) sum over i1 of a[N2 i1 + i2]
  psi^(N2 (2k1+1) i1) mod q
- inverse: d[k1, i2] = N^-1 psi^(-(2k1+1) i2) sum over k2 of â[k1 + N1 k2]
  psi^(-2N1 k2 i2) mod q

Pass 2 of a forward limb computes â[k1 + N1 k2] as the sum over i2 of
c[k1, i2] psi^(2N1 k2 i2), and pass 2 of an inverse limb computes
a[N2 i1 + i2] as the sum over k1 of d[k1, i2] psi^(-N2 (2k1+1) i1). Every
value written is fully reduced, in [0, q).

Every word that the block reads from the source in pass 1 or from the scratch
in pass 2 is checked. A word with a bit of 63:36 set or a value of at least
q_l fails the job with INPUT_RANGE, the limb and the phase of that word. The
parameter words are checked only by the check phase.

Completion
----------

A completion entry is written when a job ends. If the completion queue is
full, the ended job waits with its entry, and no other job starts until the
entry is written.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - tag
     - JOB_TAG of the job
   * - status
     - outcome, below
   * - limb
     - PARAM, INPUT_RANGE and BUS_ERROR: the limb of the failing word or
       burst (0 for a burst of the parameter array); 0 otherwise
   * - phase
     - INPUT_RANGE and BUS_ERROR: 0 for the parameter read, 1 for pass 1,
       2 for pass 2; PARAM: 0; 0 otherwise
   * - check
     - PARAM: the check that failed; 0 otherwise
   * - channel, response
     - BUS_ERROR: 0 for a read response (R) or 1 for a write response (B),
       and the response, 2 for SLVERR or 3 for DECERR; 0 otherwise
   * - cycles
     - clock cycles from the cycle the job started to the cycle its entry is
       written, both counted, saturating at 2^32 - 1

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - OK
     - 0
     - every limb transformed and written
   * - BAD_JOB
     - 1
     - the descriptor breaks a rule of Jobs, no memory access was made
   * - PARAM
     - 2
     - a limb failed a parameter check, nothing was written
   * - INPUT_RANGE
     - 3
     - a source or scratch word was out of range
   * - BUS_ERROR
     - 4
     - a read or write response was SLVERR or DECERR
   * - ABORTED
     - 5
     - the job was aborted

Errors and abort
----------------

An ABORT write whose tag equals the running job's tag aborts it, from the
cycle the job leaves the job queue on. An ABORT during validation completes
the job with ABORTED, without memory access, even if the descriptor is bad.
An ABORT whose tag matches no running job has no effect. An ABORT has no
effect if it is taken in or after the cycle in which the job's completion
entry is written, or while the ended job waits for a free completion queue
slot. An ABORT taken after the last B response of a job and before its
completion entry is written may complete the job with ABORTED or with its
own status, and its output is complete in memory either way. Queued jobs
are never aborted.

An error or an abort stops the job. No read or write request is first
presented on ``m_axi`` later than 16 cycles after the failing response beat,
the failing input word or the accepted ABORT write, the R beats of
issued read bursts are accepted and dropped, the write bursts whose address
has been issued complete and their responses are collected, and the job then
completes. Writes made before the stop stay in memory. The block takes an
ABORT in the cycle of its write, a B response one cycle after its handshake
and an R beat three cycles after its handshake, and the job completes with
the first error or abort taken. Among those taken in one cycle the order is:
a bus error on R, INPUT_RANGE, a bus error on B, ABORT. A later error of the
same job is not reported.

Memory ordering
---------------

- No write of a job is issued before its check phase has passed.
- Pass 2 of a limb reads the scratch area only after every pass-1 write of
  that limb has its B response.
- Pass 1 of the next limb writes the scratch area only after the R data of
  every pass-2 read of the current limb has been received.
- A job's completion entry is written only after every write of the job has
  its B response, and the next job's first read is issued after that, so
  jobs may chain through memory (the destination of one as the source of the
  next).

Within these rules the order of reads and writes is free.

AXI4 master
-----------

Every burst is INCR with a size of 32 bytes (``arsize`` and ``awsize`` 5),
never crosses a 4 KiB boundary, and writes carry full strobes. ``arid`` and
``awid`` are 0, ``arcache`` and ``awcache`` 0b0011, and ``arprot`` and
``awprot`` 0. A segment is NUM_LANES consecutive words of an array, and
every data burst moves one segment, NUM_LANES/4 beats. The parameter array
is read in bursts of at most 16 beats. ceil(L/2) beats in all, and the
unused half of the last beat of an odd L is ignored.

The read channel keeps at least 256 beats in flight when it has them to
issue, and ``m_axi_rready`` is high whenever a burst is outstanding. At least
128 write beats can await their B responses. The W beats of a burst are
presented no earlier than the cycle its ``m_axi_awvalid`` rises, and W beats
follow the order of the AW requests.

Interrupt
---------

``irq`` is high while the completion queue is not empty and IRQ_ENABLE[0] is
set, one cycle after each changes.

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Requirement
   * - cycles per limb
     - cycle count of an 8-limb job at N = 2^17 with 16 lanes, divided by 8,
       in each direction, with 200-cycle read latency and every ready and
       valid output of the memory model low at random on a quarter of the
       cycles
     - at most 100,000
   * - pass-2 read rate
     - R beats of pass 2 of a limb divided by the cycles from its first
       pass-2 read request to its last pass-2 R beat, at 4 lanes, under the
       same memory conditions
     - measured, no requirement
