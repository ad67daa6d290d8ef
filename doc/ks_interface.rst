Key-switching engine interface specification
============================================

The key-switching engine performs hybrid key switching of one RNS
polynomial. A job takes a polynomial d over the Q basis q_0 to q_(L-1) in
the NTT domain and a switching key in memory, and returns the pair (u0, u1)
over the same basis, also in the NTT domain. The L limbs of d are split into
digits of α consecutive limbs. Each digit is raised to the extended basis
Q ∪ P by fast basis conversion, multiplied by the key and summed, and the
sum is brought back to Q by a second fast basis conversion. P is the product
of K special primes p_0 to p_(K-1). All intermediate limbs live in a scratch
area in memory. Jobs are submitted through 32-bit registers into an 8-entry
job queue, and every accepted job produces exactly one entry in an 8-entry
completion queue.

Register offsets and field positions are repeated in the block's register
header for software and in its RTL definitions.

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
     - largest number of Q limbs of a key (KL)
   * - K_MAX
     - 1 to 8
     - 8
     - largest number of special primes, and largest digit size
   * - NUM_BF
     - 2, 4, 8
     - 8
     - butterfly lanes of the transform unit

The parameters change capacity and speed. They change no register offset or
field position and no result.

Ports
-----

The ports are the same as those of the four-step NTT block. The register
port ``s_axil`` is an AXI4-Lite slave, and ``m_axi`` is an AXI4 master.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, every port is synchronous to its rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_awvalid``
     - in
     - 1
     - register write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - register write address ready
   * - ``s_axil_awaddr``
     - in
     - 12
     - register write address (byte offset)
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``
     - in
     - 1
     - register write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - register write data ready
   * - ``s_axil_wdata``
     - in
     - 32
     - register write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - ignored, every write writes all 32 bits
   * - ``s_axil_bvalid``
     - out
     - 1
     - write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - write response ready
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY, or SLVERR for a refused write
   * - ``s_axil_arvalid``
     - in
     - 1
     - register read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - register read address ready
   * - ``s_axil_araddr``
     - in
     - 12
     - register read address (byte offset)
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``
     - out
     - 1
     - read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - read data ready
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - always OKAY
   * - ``m_axi_arvalid``
     - out
     - 1
     - read address valid
   * - ``m_axi_arready``
     - in
     - 1
     - read address ready
   * - ``m_axi_araddr``
     - out
     - 40
     - read byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - beats of the read burst minus one
   * - ``m_axi_arsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_arid``
     - out
     - 4
     - always 0
   * - ``m_axi_arcache``
     - out
     - 4
     - always 0b0011
   * - ``m_axi_arprot``
     - out
     - 3
     - always 0
   * - ``m_axi_rvalid``
     - in
     - 1
     - read data valid
   * - ``m_axi_rready``
     - out
     - 1
     - read data ready
   * - ``m_axi_rdata``
     - in
     - 256
     - read data, four 64-bit words
   * - ``m_axi_rresp``
     - in
     - 2
     - read response
   * - ``m_axi_rlast``
     - in
     - 1
     - ignored, the block counts the beats of each burst
   * - ``m_axi_rid``
     - in
     - 4
     - ignored
   * - ``m_axi_awvalid``
     - out
     - 1
     - write address valid
   * - ``m_axi_awready``
     - in
     - 1
     - write address ready
   * - ``m_axi_awaddr``
     - out
     - 40
     - write byte address
   * - ``m_axi_awlen``
     - out
     - 8
     - beats of the write burst minus one
   * - ``m_axi_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awid``
     - out
     - 4
     - always 0
   * - ``m_axi_awcache``
     - out
     - 4
     - always 0b0011
   * - ``m_axi_awprot``
     - out
     - 3
     - always 0
   * - ``m_axi_wvalid``
     - out
     - 1
     - write data valid
   * - ``m_axi_wready``
     - in
     - 1
     - write data ready
   * - ``m_axi_wdata``
     - out
     - 256
     - write data, four 64-bit words
   * - ``m_axi_wstrb``
     - out
     - 32
     - always all ones
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of the write burst
   * - ``m_axi_bvalid``
     - in
     - 1
     - write response valid
   * - ``m_axi_bready``
     - out
     - 1
     - write response ready
   * - ``m_axi_bresp``
     - in
     - 2
     - write response
   * - ``m_axi_bid``
     - in
     - 4
     - ignored
   * - ``irq``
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
with the block. The contents of the scratch and output areas after a reset
in the middle of a job are undefined.

Register access
---------------

The register port serves one transaction at a time. A write is taken when
both ``s_axil_awvalid`` and ``s_axil_wvalid`` are high, with ``awready`` and
``wready`` high together for one cycle, and its response follows. A read is
taken with ``arready`` and its data follows. If a read and a write are
presented in the same cycle while the port is idle, the write is served
first. A new transaction is taken only after the previous response has been
accepted, so the effect of every write is visible to the next transaction.

Address bits 1:0 are ignored. Reads of offsets that hold no register and of
the write-only registers return 0, and bits outside the fields of a register
read as 0. Writes to unused
offsets and to read-only registers are ignored. Every response is OKAY except
the refused writes listed below, which get SLVERR and change nothing.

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
     - 0x4652534B
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00000001
     - [31:16] major and [15:0] minor release (0.1)
   * - 0x008
     - BUILD
     - RO
     - build
     - [4:0] LOG_N_MAX, [12:8] L_MAX, [19:16] K_MAX, [27:24] NUM_BF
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
     - [4:0] logN, [12:8] L, [20:16] KL, [27:24] K, [31:28] α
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
     - JOB_KEY_LO, JOB_KEY_HI
     - RW
     - 0
     - key address, as above
   * - 0x038, 0x03C
     - JOB_PRM_LO, JOB_PRM_HI
     - RW
     - 0
     - parameter array address, as above
   * - 0x040, 0x044
     - JOB_SCR_LO, JOB_SCR_HI
     - RW
     - 0
     - scratch address, as above
   * - 0x048, 0x04C
     - JOB_OUT_LO, JOB_OUT_HI
     - RW
     - 0
     - output address, as above
   * - 0x050
     - SUBMIT
     - WO
     -
     - any write submits the staged job
   * - 0x054
     - ABORT
     - WO
     -
     - [15:0] tag of the job to abort
   * - 0x058
     - CPL_INFO
     - RO
     - 0
     - head completion entry: [15:0] tag, [23:16] status, [31] entry valid
   * - 0x05C
     - CPL_DETAIL
     - RO
     - 0
     - head completion entry: [10:0] limb, [14:12] step, [18:16] check,
       [22:20] area, [24] channel, [27:26] response
   * - 0x060
     - CPL_CYCLES
     - RO
     - 0
     - head completion entry: cycle count of the job
   * - 0x064
     - CPL_POP
     - WO
     -
     - any write removes the head completion entry
   * - 0x068
     - IRQ_STATUS
     - RO
     - 0
     - [0] CPL (the completion queue is not empty)
   * - 0x06C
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
     - PERF_LANE_BUSY
     - RO
     - 0
     - cycles in which the transform lanes issued butterflies
   * - 0x078
     - PERF_RD_BEATS
     - RO
     - 0
     - R beats accepted on ``m_axi``
   * - 0x07C
     - PERF_WR_BEATS
     - RO
     - 0
     - W beats accepted on ``m_axi``
   * - 0x080
     - PERF_BCONV_BUSY
     - RO
     - 0
     - cycles in which the conversion unit started an output beat

The reads of CPL_INFO, CPL_DETAIL and CPL_CYCLES return 0 while the
completion queue is empty. The performance counters count from reset and
wrap at 2^32. A job is running from the cycle it leaves the job queue to the
cycle its completion entry is written, both included. ``irq`` is the AND of
IRQ_STATUS and IRQ_ENABLE, registered, so it rises or falls one cycle after
the status or enable changes.

Writes that are refused with SLVERR:

.. list-table::
   :header-rows: 1

   * - Write
     - Refused when
   * - SUBMIT
     - the job queue holds 8 jobs at the start of the cycle in which the
       write is taken, even if a job leaves the queue in that cycle
   * - CPL_POP
     - the completion queue is empty at the start of the cycle in which the
       write is taken, even if an entry is written in that cycle

A write to ABORT never fails.

Jobs
----

A job is staged in JOB_CFG, JOB_TAG and the ten address registers, and
submitted by a write to SUBMIT. The staging registers keep their values. The
tag is the host's own and need not be unique. In the cycle of an accepted
SUBMIT write the descriptor enters the job queue. Jobs run one at a time in
submission order. When a job reaches the head of the queue and no job is
running, it leaves the queue, starts and its cycle count begins.

The job fields are log N (N = 2^logN), L (the number of Q limbs of d and of
the output), KL (the number of Q limbs of the key and of the parameter
array), K (the number of special primes) and α (the digit size). The job has
dnum = ceil(L/α) digits. Digit j holds the Q limbs i with
jα <= i < min((j+1)α, L).

The job is first validated. It completes with BAD_JOB, without any memory
access, if any of these holds:

1. logN is below 10 or above LOG_N_MAX.
2. L is 0, or KL is below L or above L_MAX.
3. K is 0 or above K_MAX, or α is 0 or above K.
4. The input, key, scratch or output address is not a multiple of 4,096, or
   the parameter address is not a multiple of 32.
5. An area ends above 2^40. Ends are computed with their carry, so an area
   that would wrap past 2^40 is refused.
6. Two of the five areas overlap.

The areas, in bytes, are:

.. list-table::
   :header-rows: 1

   * - Area
     - Extent
   * - input
     - [in, in + 8NL)
   * - key
     - [key, key + 16N dnum (KL + K))
   * - parameter array
     - [prm, prm + 32 ceil((KL + K)/2)), the entries rounded up to whole
       32-byte beats
   * - scratch
     - [scr, scr + 8N (dnum (L + K) + 2K + 2L))
   * - output
     - [out, out + 16NL)

A valid job then runs its five steps (Job steps), and completes with OK once
every write of the job has its response.

Arithmetic
----------

Every limb t of Q ∪ P has a modulus below 2^36 with t = 1 mod 2N and a root
psi_t with psi_t^N = -1 mod t. All values are residues in [0, t). The NTT
domain and its word order are those of Forsterite-CRT: word k of a limb
holds A_k = sum over n of a_n psi^((2 brv(k) + 1) n) mod t, where brv
reverses the logN bits of k, and a_n is word n of the limb in the
coefficient domain, so that a_n = N^-1 sum over k of A_k
psi^(-(2 brv(k) + 1) n) mod t.

Write D_j for the product of the moduli of digit j, D̂_(j,i) = D_j / q_i for
q_i in digit j, P = p_0 ... p_(K-1) and P̂_k = P / p_k, and [x]_t for x mod
t. INTT and NTT are the transforms above. For c in {0, 1} (part c of the
key) the job computes:

1. y_i = INTT(d_i) D̂_(j,i)^-1 mod q_i for every q_i of digit j.
2. For every digit j and every limb t of Q ∪ P outside digit j:
   e_(j,t) = sum over q_i in digit j of y_i [D̂_(j,i)]_t mod t.
3. For every limb t of Q ∪ P: acc_(c,t) = sum over j of r_(j,t)
   key_(j,c,t) mod t, pointwise, where r_(j,t) = NTT_t(e_(j,t)), or d_t
   itself when t is in digit j.
4. w_(c,k) = INTT(acc_(c,p_k)) P̂_k^-1 mod p_k.
5. z_(c,i) = sum over k of w_(c,k) [P̂_k]_(q_i) mod q_i.
6. u_(c,i) = (acc_(c,q_i) - NTT(z_(c,i))) P^-1 mod q_i.

No correction term is added in either conversion, so the result is exactly
defined by these sums. Every inverse is taken modulo a single limb's
modulus. N^-1 mod t is q - (q - 1)/N, which is exact for every q = 1 mod
2N. The inverses D̂_(j,i)^-1 mod q_i, P̂_k^-1 mod p_k and P^-1 mod q_i are
computed as x^(t-2) mod t and checked by multiplying back (Parameter
checks).

Memory formats
--------------

Every array holds 64-bit little-endian words. A word holds a residue in bits
35:0, and bits 63:36 are zero. A limb is N words (8N bytes), and limb l of
an array starts at base + 8Nl. The block writes words in the same format.

.. list-table::
   :header-rows: 1

   * - Area
     - Contents
   * - input
     - limb i: d_i, NTT domain, for i < L
   * - parameter array
     - entry n at prm + 16n: the modulus (one word) and then its psi (one
       word). Entries 0 to KL - 1 are q_0 to q_(KL-1), entries KL to
       KL + K - 1 are p_0 to p_(K-1). The job uses entries 0 to L - 1 and
       KL to KL + K - 1 only.
   * - key
     - limb (2j + c)(KL + K) + t is key_(j,c,q_t) for t < KL, and limb
       (2j + c)(KL + K) + KL + k is key_(j,c,p_k), NTT domain, for every
       digit j < dnum and part c. Limbs of Q limbs at or above L are not read.
   * - output
     - limb i: u_(0,i), limb L + i: u_(1,i), NTT domain
   * - scratch
     - the limbs below, coefficient domain

Scratch limbs (``m`` = L + K - α):

.. list-table::
   :header-rows: 1

   * - Scratch limb
     - Contents
   * - i, for i < L
     - Y_i = y_i
   * - L + jm + k
     - E_(j,p_k) = e_(j,p_k)
   * - L + jm + K + t', for each q_t outside digit j, t' = t for t below
       the digit and t - (limbs of digit j) above it
     - E_(j,q_t) = e_(j,q_t)
   * - dnum (L + K) + cK + k
     - W_(c,k) = w_(c,k)
   * - dnum (L + K) + 2K + cL + i
     - Z_(c,i) = z_(c,i)

After a job that completes with OK, every scratch limb above holds its
value. Tests may read them. The block reads the scratch limbs back after it
has written them (Memory ordering).

Every word that the block reads from the input, the key or the scratch area
is checked. A word with a bit of 63:36 set, or a value of at least the
modulus of its limb, fails the job with INPUT_RANGE. The modulus of a key
limb or an E limb is that of its target t, of Y_i and Z_(c,i) it is q_i, and
of W_(c,k) it is p_k. The parameter words are checked only by the parameter
checks.

Job steps
---------

.. list-table::
   :header-rows: 1

   * - Step
     - Work
     - Reads
     - Writes
   * - 0, setup
     - read and check the used parameter entries, derive every constant
     - parameters
     -
   * - 1, ModUp
     - Y from d, then the conversions of each digit to the P limbs
     - input, Y
     - Y, E of the P limbs
   * - 2, P targets
     - the accumulators of every p_k and W, and beside them the conversions
       of each digit to the Q limbs outside it
     - E, key, Y
     - W, E of the Q limbs
   * - 3, ModDown conversion
     - Z from W
     - W
     - Z
   * - 4, Q targets
     - the accumulators of every q_i and the output
     - E, input, key, Z
     - output

The steps overlap where the data allow, so reads and writes of different
steps interleave on the bus. Every read and write belongs to one step, given
in this table, and an error reports that step. The input is read in step 1
and again in step 4, and the two reads of a limb may be in flight together,
so an out-of-range input word reports the step of the read that delivered it
first.

Parameter checks
----------------

Step 0 reads the used parameter entries and checks them before the block
writes anything. A failing job completes with PARAM, the check and the entry
index (in the parameter array) as below. The checks run in three groups, and
the first group that fails is reported:

1. Per entry, over every used entry: the lowest failing entry, with its
   lowest failing check.
2. DISTINCT: the lowest used entry b whose modulus equals that of a used
   entry a < b.
3. INVERSE: the lowest entry among the failing multiply-back checks of the
   inverses D̂_(j,i)^-1 mod q_i (entry i), P̂_k^-1 mod p_k (entry KL + k) and
   P^-1 mod q_i (entry i).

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
   * - 6
     - DISTINCT
     - two used moduli are equal
   * - 7
     - INVERSE
     - an inverse computed as x^(q-2) mod q does not give 1 when multiplied
       back by x

No primality test is made. A composite modulus that passes every check is
used as any other, and the result is the one defined by the sums above.

Completion
----------

A completion entry is written when a job ends, into a slot that is free at
the start of that cycle. If the completion queue is full, the ended job
waits with its entry, and no other job starts until the entry is written.

Every entry holds the JOB_TAG of the job, its status (below) and its cycle
count. The count runs from the cycle the job started to the cycle its entry
is written, both counted, and saturates at 2^32 - 1. The detail fields
depend on the status as shown below, and are 0 for OK, BAD_JOB and ABORTED.

.. list-table::
   :header-rows: 1

   * - Field
     - PARAM
     - INPUT_RANGE
     - BUS_ERROR
   * - limb
     - the parameter entry
     - the limb of the failing word within its area (input limb i, key
       limb number or scratch limb number)
     - 0
   * - step
     - 0
     - the step of the failing word
     - the step of the failing burst
   * - check
     - the check that failed
     - 0
     - 0
   * - area
     - 0
     - the area of the failing word
     - the area of the failing burst
   * - channel
     - 0
     - 0
     - 0 for a read response (R), 1 for a write response (B)
   * - response
     - 0
     - 0
     - 2 for SLVERR, 3 for DECERR

Areas are coded 0 for the parameter array, 1 for the input, 2 for the key,
3 for the scratch area and 4 for the output.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - OK
     - 0
     - the output is written
   * - BAD_JOB
     - 1
     - the descriptor breaks a rule of Jobs, no memory access was made
   * - PARAM
     - 2
     - a parameter check failed, nothing was written
   * - INPUT_RANGE
     - 3
     - an input, key or scratch word was out of range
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
An ABORT whose tag matches no running job has no effect, and neither has one
that is taken in or after the cycle in which the job's completion entry is
written or while the ended job waits for a free completion slot. Queued jobs
are never aborted, even when their tag equals the running job's.

An error or an abort stops the job. No read or write request is first
presented on ``m_axi`` later than 16 cycles after the failing response beat,
the failing input word or the accepted ABORT write. The R beats of issued
read bursts are accepted and dropped, the write bursts whose address has
been issued complete and their responses are collected, and the job then
completes with the first error or abort that occurred. The completion entry
is written within 256 cycles after the last of these responses, when a
completion slot is free. Writes made before the stop stay in memory.

The job completes with the first error or abort that the block takes. An
event is taken at most 8 cycles after it occurs at the ports (the failing R
beat or word, the failing B response, the accepted ABORT write), so when two
events of a job occur within 8 cycles of each other, either may be
reported. A later error of the same job is not reported.

When the block is idle, a submitted job leaves the job queue within 4 cycles
of its SUBMIT write, and its validation takes at most 40 cycles. A job whose
last write has its B response completes within 64 cycles, when a completion
slot is free. An ABORT taken after the last B response of a job and before
its completion entry is written may complete the job with ABORTED or with
its own status, and its output is complete in memory either way.

Memory ordering
---------------

- No write of a job is issued before its parameter checks have passed.
- Every read of a scratch limb is issued after every write burst of that
  limb has its B response.
- A job's completion entry is written only after every write of the job has
  its B response, and the next job's first read is issued after that, so
  jobs may chain through memory (the output of one as the input of the
  next).

Within these rules the order of reads and writes is free.

AXI4 master
-----------

Every burst is INCR with a size of 32 bytes (``arsize`` and ``awsize`` 5),
never crosses a 4 KiB boundary, and writes carry full strobes. ``arid`` and
``awid`` are 0, ``arcache`` and ``awcache`` 0b0011, and ``arprot`` and
``awprot`` 0. Bursts are of 1 to 16 beats. At most 16 read bursts and 256
read beats, and at most 8 write bursts, are outstanding, and
``m_axi_rready`` is high whenever a read burst is outstanding. A burst
never crosses a 512-byte boundary, so the bursts of a limb are 16 beats
each, and the parameter entries are read in bursts of 1 to 16 beats. The W
beats of a burst are presented no earlier than the cycle its
``m_axi_awvalid`` rises, and W beats follow the order of the AW requests.
Within a limb the beats are in address order.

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
   * - butterfly utilization
     - PERF_LANE_BUSY over the cycles from the SUBMIT write to the
       completion entry, for a job submitted to an idle block at N = 2^16,
       L = 24, K = 8, α = 8 on the default build, with 200-cycle read
       latency, write responses 1 to 40 cycles after the last W beat of
       their burst, and every ready and valid output of the memory model
       low at random on a quarter of the cycles
     - at least 80%
   * - setup cycles
     - cycles from the start of a job to its first read of the input, at
       L = 24, K = 8, for every α from 1 to 8, under the same memory
       conditions
     - at most 50,000
