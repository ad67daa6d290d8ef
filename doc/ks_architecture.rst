Key-switching engine architecture
=================================

The key-switching engine is built from nine units around one sequencer. The
sequencer validates a job, starts the setup unit, and then feeds four
command streams in a fixed order: transform commands to ``frs_ks_xform``,
accumulator commands to ``frs_ks_mac``, conversion commands to
``frs_ks_bconv`` and table commands to ``frs_ks_setup``. Each unit runs its
own stream in order. Every dependency between the streams is resolved by
data, not by the sequencer: a read of scratch data waits in the read engine
for its B watermark, an accumulator load waits for the accumulator's last
product, and a raised limb waits in the transform unit until the
accumulator unit takes it. The sequencer therefore only generates commands,
with one generator a stream that stalls only on its own unit, and waits at
the end of a job for every unit to be idle. A single generator in one
global order would deadlock, because a transform command that waits for a
conversion would block the conversion command behind it.

::

   s_axil --> frs_ks_regs <--> frs_ks_queue --> frs_ks_seq --+--> frs_ks_setup (checks, constants, tables)
                 |                                           |        | limb table, matrix, tables
                irq                                          +--> frs_ks_xform <--acc-- frs_ks_mac
                                                             +--> frs_ks_mac   <--raised-- frs_ks_xform
                                                             +--> frs_ks_bconv
   m_axi R  --> frs_ks_dma_rd --> setup, xform, key0, key1, direct, bconv
   m_axi AW/W <-- frs_ks_dma_wr <-- xform, bconv, mac     (B counts --> frs_ks_dma_rd)

Arithmetic conventions
----------------------

Montgomery form means multiplied by R = 2^36 modulo the limb's modulus, and
the lanes multiply with ``frs_mont_mul``, which returns a b R^-1 mod q. A
residue on an internal bus is 36 bits, and a quad is four residues of four
consecutive words, word 4w + m in bits 36m + 35 to 36m. Every residue on a
bus is fully reduced.

Limbs are named by a limb id of five bits. Limb id i below 24 is the Q limb
q_i (parameter entry i), and limb id 24 + k is the special prime p_k
(parameter entry KL + k). The setup unit holds one limb record per used
limb id:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Q
     - the modulus q
   * - QINV
     - -q^-1 mod 2^36
   * - QINV40
     - -q^-1 mod 2^40
   * - SCALE
     - s R mod q, where s is the factor of the limb's inverse transform:
       N^-1 D̂_(j,i)^-1 for Q limb i of digit j, and N^-1 P̂_k^-1 R for p_k
   * - C1, C2
     - Q limbs only: P^-1 R^2 mod q_i and P^-1 R mod q_i

The accumulator unit multiplies a raised residue by a key residue with one
Montgomery product, so an accumulator holds the key product sum times
R^-1. The SCALE of a P limb carries the factor R that undoes this, and the
combine of a Q target forms (acc C1 - NTT(z) C2) R^-1 = (acc R - NTT(z))
P^-1, which is the output.

The conversion unit computes each output as the sum of S raw 72-bit
products x_s m_(s,t), followed by one Montgomery reduction with R' = 2^40
and QINV40 of the target. Each matrix entry m_(s,t) is therefore stored as
c_(s,t) 2^40 mod t, where c_(s,t) is the conversion constant. The sum is
below 2^39 t, so the reduction leaves a value below 1.5 t, and one
conditional subtraction completes it.

Job geometry
------------

For a job with L, K, α, KL and N = 2^logN, dnum = ceil(L/α), digit j holds
the Q limbs lo_j = jα to lo_j + cnt_j - 1 with cnt_j = min(α, L - jα). The
scratch layout, the key layout and the matrix layout are fixed by these
numbers. A limb of any array is N/4 beats, N/64 bursts of 16 beats, and
starts on a 4 KiB boundary, because every base is 4 KiB aligned and
8N is a multiple of 8 KiB.

Scratch limbs, numbered from the scratch base in units of 8N bytes:

.. list-table::
   :header-rows: 1

   * - Data
     - Scratch limb
   * - Y_i
     - i
   * - E_(j,p_k)
     - L + j(L + K - α) + k
   * - E_(j,q_t), t outside digit j
     - L + j(L + K - α) + K + t', where t' = t for t < lo_j and t - cnt_j
       otherwise
   * - W_(c,k)
     - dnum(L + K) + cK + k
   * - Z_(c,i)
     - dnum(L + K) + 2K + cL + i

The conversion matrix lives in the setup unit's matrix RAM. The block of
digit j starts at mb_j = sum over j' < j of cnt_j'(L + K - cnt_j'), and its
entry for target index t and source s is at mb_j + t cnt_j + s, where the
targets are first p_0 to p_(K-1) (t = k) and then the Q limbs outside digit
j in increasing order (t = K + t'). The entry holds [D̂_(j,lo_j+s)]_target in
the stored form above. The ModDown block starts at md = the sum over all
digits, and its entry for target q_i and source p_k is at md + iK + k,
holding [P̂_k]_(q_i). The RAM has L_MAX(L_MAX + K_MAX - 1) + K_MAX L_MAX
entries.

Command streams
---------------

The sequencer starts the table stream when a job leaves validation and the
other three streams when setup reports done. Counts of the write engine's B
responses are kept per write client and in bursts. A watermark (client,
count) holds a read command in the read engine until that client's count
reaches the count. Since every limb is N/64 bursts and every client's
writes are issued in its command order, the sequencer knows each count
exactly:

- xform client: the n-th limb that the transform unit unloads to memory is
  complete at n N/64. Its memory unloads are Y_0 to Y_(L-1), then W_(0,0),
  W_(1,0), W_(0,1), ..., W_(1,K-1).
- bconv client: conversion command m is complete at the sum of T times N/64
  over commands up to m.

Transform stream, one command per line:

1. For i = 0 to L - 1: inverse, limb id i, scaled, load d_i from memory
   (area INPUT, limb i), unload to memory Y_i. Step 1.
2. For k = 0 to K - 1: for j = 0 to dnum - 1, except j = 0 when k > 0
   (issued early, below): forward, limb id 24 + k, load E_(j,p_k) with
   watermark (bconv, end of P conversion j), unload to mac. After the last
   j, first the next target's first transform (E_(0,p_(k+1)), or after
   p_(K-1) the first E limb of q_0, E_(1,q_0), when dnum > 1), then inverse,
   limb id 24 + k, scaled, load accumulator, unload to memory W_(0,k), and
   the same for W_(1,k). Step 2, except the early E_(1,q_0), which is step
   4.
3. For i = 0 to L - 1: for every digit j other than the digit of q_i, in
   increasing j: forward, limb id i, load E_(j,q_i) with watermark (bconv,
   end of Q conversion j), unload to mac (E_(1,q_0) was issued in step 2).
   Then forward, limb id i, load Z_(0,i) with watermark (bconv, end of
   ModDown conversion 0), unload to mac, and the same for Z_(1,i) with
   ModDown conversion 1. Step 4.

Table stream: the limb id of every transform command, in the same order.

Accumulator stream:

1. Step 2: for k, for j = 0 to dnum - 1: RAISED from xform, limb id 24 + k,
   kind P, FIRST when j = 0, LAST when j = dnum - 1, key limbs
   (2j)(KL + K) + KL + k and (2j + 1)(KL + K) + KL + k.
2. Step 4: for each q_i: RAISED from direct input d_i (area INPUT, limb i),
   FIRST, key limbs of its own digit j_i, (2j_i + c)(KL + K) + i; then
   RAISED from xform for each other digit in increasing order, LAST on the
   last contribution (the direct one when dnum = 1); then COMBINE part 0 to
   output u_(0,i); then, when i < L - 1, the direct RAISED of q_(i+1); then
   COMBINE part 1 to u_(1,i). Only q_0 has its direct RAISED at the head of
   its group, because every later one was issued between the combines of
   the target before it.

The direct RAISED of q_(i+1) sits between the two combines so that its
products run on the spare accumulator while the transform unit works on
z_(1,i).

Conversion stream:

1. Step 1, P conversions: for j, S = cnt_j sources Y_(lo_j) onward (limb
   ids lo_j onward), T = K targets E_(j,p_0) onward (limb ids 24 onward),
   matrix base mb_j, SKIP_LEN 0, watermark (xform, (lo_j + cnt_j) N/64).
2. Step 2, Q conversions: for j with L - cnt_j > 0, the same sources,
   T = L - cnt_j targets E_(j,q_t) in scratch order, limb ids from 0 with
   the skip (SKIP_AT lo_j, SKIP_LEN cnt_j), matrix base mb_j + K cnt_j,
   watermark (xform, L N/64).
3. Step 3, ModDown conversions: for c = 0, 1, S = K sources W_(c,0) onward
   (limb ids 24 onward), T = L targets Z_(c,0) onward (limb ids 0 onward),
   matrix base md, SKIP_LEN 0, watermark (xform, (L + 2K - 1 + c) N/64).

Every command carries the step it belongs to, and the units pass it to
their read and write commands, so an error reports the step of the data
that failed.

Job-level signals
-----------------

The sequencer drives these to every unit:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - job_start
     - one-cycle pulse when a validated job begins step 0; every unit
       clears its job state
   * - stop
     - high from the cycle after an error or abort is taken until the
       completion entry is written; every unit drops its work, sends no new
       command to the bus engines and raises its idle output
   * - job_log_n, job_l, job_kl, job_k, job_alpha
     - the running job's fields, stable from job_start to the next job
   * - job_dnum
     - ceil(L/α), valid from job_start

Every unit reports ``*_idle``, high when it holds no command, no data and no
operation of the current job. Idle falls in the cycle in which a unit takes
a command. The sequencer writes the completion entry of a job that ran to
its end when every stream has issued its last command and every unit has
been idle for four cycles, and that of a stopped job when every unit has
been idle for four cycles with stop high.

Unit interfaces
---------------

Ports are listed without clk and rst_n, which every unit has. Field layouts
of the packed buses are in ``rtl/frs_ks_defs.vh``. A valid/ready pair moves
one item in each cycle where both are high. A valid stays high and its data
stay stable until taken.

Bus engine client ports
~~~~~~~~~~~~~~~~~~~~~~~

A read client has ``<c>_rd_valid``, ``<c>_rd_ready`` and ``<c>_rd_cmd``
(``FRS_KS_RC_*``: byte address, beats, modulus for the range check or 0 for
none, area, limb, step, watermark), and receives ``<c>_rdata_valid``,
``<c>_rdata_ready`` and ``<c>_rdata`` (256 bits, one beat, in address
order). A write client has ``<c>_wr_valid``, ``<c>_wr_ready``,
``<c>_wr_cmd`` (``FRS_KS_WC_*``: byte address, beats, area, step) and
sends ``<c>_wdata_valid``, ``<c>_wdata_ready``, ``<c>_wdata``. The beats of
the write commands follow in command order.

frs_ks_dma_rd
~~~~~~~~~~~~~

Six clients, numbered by ``FRS_KS_RDC_*``. Each has a command queue and a
receive buffer. A command is split into INCR bursts of at most 16 beats that
never cross 4 KiB. A burst is issued only when its client's buffer has room
for all its beats (buffers of 16 beats for setup, 256 for the transform
and conversion clients and 128 for each key and the direct client, so that
every data client can keep its share of 200 cycles of latency in flight), at most 16 bursts and 256 beats are in flight, and
``m_axi_rready`` is high whenever a burst is outstanding. A command with
WM_EN waits at the head of its client's queue until ``b_count[client]`` of
the write engine reaches WM_COUNT. The clients are served round robin among
those with a burst that may issue. Every 64-bit word of a beat whose command
has a non-zero Q is checked: bits 63:36 zero and bits 35:0 below Q.

Other ports: the AXI4 read channels, ``b_count_xform``, ``b_count_bconv``,
``b_count_mac`` (``FRS_KS_WM_W`` each), ``rd_err_valid`` (one-cycle pulse
for the first error after job_start), ``rd_err_status`` (INPUT_RANGE or
BUS_ERROR), ``rd_err_area``, ``rd_err_limb``, ``rd_err_step``,
``rd_err_resp``, ``job_start``, ``stop``, ``rd_idle``. On stop the engine
drops every queued command and buffered beat, accepts and drops the R beats
of issued bursts, issues no new burst from the cycle after stop, and raises
rd_idle when no burst is outstanding.

frs_ks_dma_wr
~~~~~~~~~~~~~

Three clients (``FRS_KS_WRC_*``). Each has a command queue and a data buffer
of at least two bursts. AW is issued only when every W beat of the burst is
held, at most 8 bursts await B, and W beats follow AW order. Bursts never cross a 512-byte boundary, so a limb
is always N/64 bursts of 16 beats, which the watermark counts rely on. The
client of every AW is recorded in order and B responses are counted per client in
``b_count_*``, cleared at job_start. Ports: the AXI4 write channels, the
three client ports, the three counts, ``wr_err_valid``, ``wr_err_resp``,
``wr_err_area``, ``wr_err_step`` (of the burst whose B failed), ``job_start``,
``stop``, ``wr_idle``. On stop, bursts whose AW has not been issued are
dropped, issued bursts complete, and wr_idle rises when every B has been
received.

frs_ks_setup
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - job_start, stop, job_log_n, job_l, job_kl, job_k, job_alpha, job_dnum
     - in
     - job-level signals
   * - job_prm_addr [39:0]
     - in
     - parameter array base
   * - setup_done, setup_fail
     - out
     - one-cycle pulses, exactly one of them per job that is not stopped
   * - setup_fail_limb [10:0], setup_fail_check [2:0]
     - out
     - parameter entry and check of a failure, valid with setup_fail
   * - prm read client
     - 
     - read client 0
   * - lt_lid_x, lt_rec_x; lt_lid_m, lt_rec_m; lt_lid_s, lt_rec_s;
       lt_lid_t, lt_rec_t
     - in, out
     - four limb table read ports (transform, accumulator, conversion
       sources, conversion targets), combinational from registers
   * - mat_rd_en, mat_rd_addr [9:0], mat_rd_data [35:0]
     - in, out
     - matrix RAM read port, data one cycle after the enable
   * - tb_valid, tb_ready, tb_lid [4:0]
     - in, out
     - table stream
   * - tw_wr_en, tw_wr_buf, tw_wr_hi, tw_wr_idx [8:0], tw_wr_data [35:0]
     - out
     - table entry write to the transform unit
   * - tw_built, tw_freed
     - out, in
     - one pulse per table command when its table is ready, one pulse per
       transform command when its transform no longer reads its table
   * - setup_idle
     - out
     - no operation of the job left

Table command n uses buffer n mod 2, counted from job_start. It may be built
only when fewer than two built tables are not yet freed. A build writes
lo[e] = psi^e R for e < 512 and hi[h] = psi^(512h) R for h < 2N/512. It is
skipped, and tw_built pulses at once, when the buffer's tag (job sequence,
limb id, log N) matches. Tags are cleared at job_start and on stop.
setup_done pulses after the checks, the constants and the first table.

frs_ks_xform
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - job_start, stop, job_log_n
     - in
     - job-level signals
   * - cmd_valid, cmd_ready, cmd [135:0]
     - in, out
     - transform stream (``FRS_KS_XC_*``)
   * - lt_lid, lt_rec
     - out, in
     - limb table port
   * - tw_wr_*, tw_built, tw_freed
     - in, in, out
     - tables, above
   * - load read client
     - 
     - read client 1
   * - unload write client
     - 
     - write client 0
   * - acc_valid, acc_ready, acc_data [143:0]
     - in, out, in
     - accumulator quads for a load from an accumulator, word order
   * - ul_valid, ul_ready, ul_data [143:0]
     - out, in, out
     - raised or NTT(z) quads to the accumulator unit, word order
   * - lane_busy
     - out
     - high in every cycle in which the lanes issue butterflies
   * - xform_idle
     - out
     - no command, data or operation left

A forward command takes natural order to the NTT-domain order of the
specification, and an inverse command takes it back. A scaled inverse
multiplies every output by the SCALE factor s of its limb id. A load from
memory issues one read command of N/4 beats with the limb's Q, and an unload
to memory issues one write command of N/4 beats. A command may issue its
read command as soon as it is taken.

frs_ks_mac
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - job_start, stop, job_log_n
     - in
     - job-level signals
   * - cmd_valid, cmd_ready, cmd [166:0]
     - in, out
     - accumulator stream (``FRS_KS_MC_*``)
   * - lt_lid, lt_rec
     - out, in
     - limb table port
   * - key0, key1, direct read clients
     - 
     - read clients 2, 3 and 4
   * - output write client
     - 
     - write client 2
   * - ul_valid, ul_ready, ul_data
     - in, out, in
     - quads from the transform unit
   * - acc_valid, acc_ready, acc_data
     - out, in, out
     - accumulator quads to the transform unit
   * - mac_idle
     - out
     - no command, data or operation left

RAISED multiplies each raised quad by the quads of the two key limbs (read
as two commands of N/4 beats on the key clients, modulus of the target) and
writes (FIRST) or adds the two products into the target's accumulator
pair. The first RAISED of a target waits until two accumulators are free.
After the LAST RAISED of a P target, the pair is queued for loading, and the
transform unit's next two accumulator loads take part 0 and then part 1.
Loads are served from the queue independently of the command path, so a
RAISED waiting for two free accumulators never blocks the load that frees
one.
After the LAST RAISED of a Q target, the pair waits for the two COMBINE
commands. COMBINE part c reads the NTT(z) quads from the transform unit and
the accumulator of part c, computes (acc C1 - NTT(z) C2) R^-1 mod q, and
writes N/4 output beats to ADDR. An accumulator returns to the free list
when its last word has been loaded or combined. A direct RAISED reads d
from ADDR (N/4 beats, modulus of the target, area INPUT, limb LIMB).

frs_ks_bconv
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - job_start, stop, job_log_n
     - in
     - job-level signals
   * - cmd_valid, cmd_ready, cmd [158:0]
     - in, out
     - conversion stream (``FRS_KS_BC_*``)
   * - lt_lid_s, lt_rec_s, lt_lid_t, lt_rec_t
     - out, in
     - limb table ports for sources and targets
   * - mat_rd_en, mat_rd_addr, mat_rd_data
     - out, out, in
     - matrix RAM port
   * - tile read client, output write client
     - 
     - read client 5 and write client 1
   * - conv_busy
     - out
     - high in every cycle in which an output beat is started
   * - bconv_idle
     - out
     - no command, data or operation left

For each tile τ of 256 coefficients (N/256 tiles) the unit reads source
rows s = 0 to S - 1 at SRC_ADDR + 8Ns + 2048τ (64 beats each, modulus of
source limb id SRC_LID + s, area SCRATCH, limb SRC_LIMB + s, with the
command's watermark on each read), and writes for t = 0 to T - 1 the 64
output beats of target t at TGT_ADDR + 8Nt + 2048τ. Target t has limb id
TGT_LID + t, plus SKIP_LEN when t is at least SKIP_AT, and its matrix row
starts at MAT_BASE + tS.

frs_ks_seq
~~~~~~~~~~

The sequencer takes the queue head (``job_valid``, ``job_desc``,
``job_pop``), ABORT requests (``abort_valid``, ``abort_tag``), and writes
completion entries (``cpl_valid``, ``cpl_ready``, ``cpl_entry``,
``FRS_KS_CE_*``). It drives the job-level signals (job_start also starts the setup unit),
``job_prm_addr``, the four streams, and observes every
unit's idle, the setup result and the two engines' errors. It reports
``running`` and ``job_step`` (the step of the latest transform command
issued, 0 in setup) for the performance counters and the testbench.

frs_ks_regs and frs_ks_queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register unit implements the register map of the interface
specification. SUBMIT pushes ``{tag, cfg, in, key, prm, scr, out}``
(``FRS_KS_JD_*``) into the 8-entry job queue, ABORT passes its tag to the
sequencer, and CPL_POP pops the 8-entry completion queue. Its counter inputs
are ``running``, ``lane_busy``, ``conv_busy``, and the R and W handshakes of
``m_axi``.

Budgets
-------

The figures are for N = 2^16, L = 24, K = 8, α = 8 (dnum = 3) on the default
build, with 200-cycle read latency and every ready and valid of the memory
low on a quarter of the cycles.

.. list-table::
   :header-rows: 1

   * - Item
     - Estimate
   * - transforms
     - L + K(dnum + 2) + L(dnum + 1) = 160, each N logN / (2 NUM_BF) = 65,536
       lane cycles, 10.49M lane cycles in all
   * - reads
     - 424 limbs (Y is read twice), 6.95M beats
   * - writes
     - 208 limbs, 3.41M beats
   * - conversion products
     - step 1: N L K = 12.6M, step 2: 25.2M, step 3: 25.2M, at 4 K_MAX a
       cycle
   * - step 2 traffic
     - unloading one raised limb and loading the next takes 48k beats in a
       65.5k-cycle transform, 0.73 of the 0.75 beats a cycle available
   * - step 4
     - in the slot of Z_1(i) the direct d_(i+1) (49k beats with its keys)
       and the next E load need about 65k beats, so the combine and the
       following load slip by about 21k cycles a target, about 0.5M cycles
       a job
   * - exposed time
     - the last digit's P conversion (about 0.2M cycles), step 3 (about
       1.05M cycles less the first Q target's transforms) and the step-4
       slip
   * - job
     - about 12.0M cycles, about 87% lane utilization
   * - setup
     - about 12k products at α = 8 (matrix, P̂ products, 56 inverses of
       about 71 products each, PSI_ORDER squarings and the first table),
       far under 50,000 cycles
   * - storage
     - transform buffer 2 × 2^16 × 36 = 4.7 Mbit, accumulators 3 × 2^16 × 36
       = 7.1 Mbit, read buffers 912 beats (233 kbit), tiles 147 kbit,
       matrix 34 kbit, twiddle tables 2 × 2 × 512 × 36 per lane copy

Unloading a raised limb at two coefficients a cycle and loading the next
fit within one transform from log N 14 up. At log N 12 and 13 they do not
at 0.75 beats a cycle, and the lanes wait there. No target is set at those
sizes.
