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
operation of the current job. A unit's idle output falls no later than the
cycle after it takes a command, so four idle cycles cannot miss one. The
sequencer writes the completion entry of a job that ran to its end when
every stream has issued its last command and every unit has been idle for
four cycles, and that of a stopped job when every unit has been idle for
four cycles with stop high.

Unit interfaces
---------------

Ports are listed without clk and rst_n, which every unit has. Field layouts
of the packed buses are in the block's RTL definitions (``FRS_KS_*``). A
valid/ready pair moves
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
every data client can keep its share of 200 cycles of latency in flight), at
most 16 bursts and 256 beats are in flight, and ``m_axi_rready`` is high
whenever a burst is outstanding. A command with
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
of at least one burst (16 beats). AW is issued only when every W beat of the
burst is held, at most 8 bursts await B, and W beats follow AW order. Bursts
never cross a 512-byte boundary, so a limb is always N/64 bursts of 16
beats, which the watermark counts rely on. The client of every AW is
recorded in order and B responses are counted per client in ``b_count_*``,
cleared at job_start. Ports: the AXI4 write channels, the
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
``FRS_KS_CE_*``). It drives the job-level signals (job_start also starts the
setup unit), ``job_prm_addr``, the four streams, and observes every unit's
idle, the setup result and the two engines' errors. It reports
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

Units as built
--------------

Sequencer, registers and queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control path of the key-switching engine is made of three units.
``frs_ks_regs`` serves the AXI4-Lite port, ``frs_ks_queue`` holds the job and
completion queues, and ``frs_ks_seq`` runs one job at a time from the head of
the job queue to its completion entry. ``frs_ks_top`` only connects the nine
units and gates the memory handshakes while reset is low and in the cycle it
rises.

Sequencer
^^^^^^^^^

The sequencer is split into a job controller (``frs_ks_seq``), the
validation pipeline (``frs_ks_seq_check``), one walker of the transform order
(``frs_ks_seq_xwalk``) and three command generators (``frs_ks_seq_xgen``,
``frs_ks_seq_mgen`` and ``frs_ks_seq_bgen``). The job controller has these
states:

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Left
   * - IDLE
     - after a completion entry is written, or at reset
     - when the job queue is not empty; the head is popped and its fields are
       registered
   * - CHECK
     - in the cycle after the pop
     - on the validation result (SETUP, or DONE with BAD_JOB), or on an abort
   * - SETUP
     - with the job_start pulse
     - on setup_done (RUN), or on an error or abort
   * - RUN
     - after setup_done
     - when every stream has issued its last command and every unit has been
       idle for four cycles (DONE), or on an error or abort
   * - STOP
     - in the cycle after the first error or abort
     - when every unit has been idle for four cycles
   * - DONE
     - with the outcome decided
     - when the completion queue has room and the entry is written

An abort that arrives in the cycle of the pop, with the head's tag, sends the
job straight to STOP. Nothing is validated and no unit is started, so the job
completes with ABORTED after the four idle cycles.

Validation
""""""""""

Validation runs while the controller is in CHECK and takes between 10 and 34
cycles. Its steps are:

1. The field ranges and the alignment of the five bases are checked, and the
   sums L + K, KL + K and m = L + K - α are registered.
2. dnum is counted one digit a cycle by adding α to a running sum until the
   sum reaches L. The loop is skipped when a field is out of range, so it
   ends after at most 24 cycles on any descriptor.
3. The products dnum (KL + K), dnum (L + K), α m and dnum K, and the size of
   the last digit, are registered.
4. The five area sizes are formed as limb counts shifted by log N + 3, and the
   two products of the ModDown matrix base are registered.
5. Each end is the 40-bit base plus the size, added in two halves of 20 bits
   over two cycles. The ends keep their carry as bit 40.
6. An end above 2^40 is flagged, and every base is compared with every other
   end, again in halves.
7. Two areas overlap when each begins below the end of the other, which is
   evaluated for all ten pairs. The job is bad when a field, an alignment, an
   end or a pair fails.

The check stays in a hold step after its result until the controller leaves
CHECK, and it restarts from step 1 whenever it is not enabled, so a stopped
check never leaks into the next job. The registered job geometry (dnum, m,
the size of the last digit, α m, dnum K, the W and Z limb bases and the
ModDown matrix base) is kept until the next check and feeds the generators.

Command streams
"""""""""""""""

Each stream is a walker of counters followed by a two-stage elastic pipeline.
The first stage forms limb numbers, flags and watermarks in limbs from the
walker's registers with small adds. The second stage forms the addresses as
the base page plus the limb number shifted by log N - 9 and the watermark
counts as limbs shifted by log N - 6, and holds the command for the unit. A
stage loads whenever it is empty or its successor loads, so a stream issues
one command a cycle while its unit accepts them. A walker position that
issues no command (the target's own digit, and E_(1,q_0) for q_0, which went
out in step 2) is passed in one cycle without a command.

The walker registers are:

.. list-table::
   :header-rows: 1

   * - Stream
     - Positions
     - Counters
   * - transform and table
     - Y, P, NEXT, ACC, Q, Z
     - i, j, k, c, digit of i and position in it, j m, (j + 1) K,
       (j + 1) L, min((j + 1) α, L)
   * - accumulator
     - P, DIRECT, RAISED, COMBINE0, DIRECT_NEXT, COMBINE1
     - i, j, k, digit of i and position in it, 2j (KL + K),
       2 d_i (KL + K)
   * - conversion
     - P, Q, DOWN
     - j, c, jα, j m, j α m

The table stream uses a second instance of the transform walker and a
one-entry output register, so it issues the limb ids in exactly the
transform order from job_start, while the other three streams start in the
cycle after setup_done. Every stream counts with fixed widths (five bits for
Q limbs and digits, four for P limbs, ten for scratch limbs and eleven for key
limbs), so the build parameters only enter validation.

The watermark counts, in bursts of the write client, are:

.. list-table::
   :header-rows: 1

   * - Read
     - Client
     - Count in limbs, times N/64
   * - E_(j,p_k)
     - conversion
     - (j + 1) K
   * - E_(j,q_i)
     - conversion
     - dnum K + (j + 1) L - min((j + 1) α, L)
   * - Z_(c,i)
     - conversion
     - dnum (L + K) + c L
   * - sources of P conversion j
     - transform
     - min((j + 1) α, L)
   * - sources of Q conversion j
     - transform
     - L
   * - sources of ModDown conversion c
     - transform
     - L + 2K - 1 + c

Errors, stop and completion
"""""""""""""""""""""""""""

An error is taken while the job is in CHECK, SETUP or RUN and no earlier
error was taken. In one cycle the read engine's error wins over the write
engine's, which wins over setup_fail, which wins over an abort. setup_fail is
taken in SETUP only. The generators are disabled in the same cycle, and stop
is high from the next cycle until the completion entry is written. Stop is
low for BAD_JOB and OK.

The detail fields are filled from the winning source. INPUT_RANGE keeps the
limb, step and area. A bus error keeps the step, area and response, with
channel 1 for B, and its limb field is 0. PARAM keeps the parameter entry and
the check.

The job ends only after all six idle inputs have been high for four
consecutive cycles in RUN with every stream done, or in STOP. The cycle count
starts at 1 in the pop cycle, saturates at 2^32 - 1, and keeps counting while
an ended job waits for a free completion slot, so the entry holds the count of
the cycle in which it is written.

job_step is 0 from the pop and then follows the step field of each transform
command as the transform unit takes it.

Registers and queues
^^^^^^^^^^^^^^^^^^^^

``frs_ks_regs`` is the register unit of the four-step NTT block with the
register map of this block. It serves one transaction at a time and a write
before a read. SUBMIT pushes the staged descriptor unless the job queue is
full at the start of the cycle, and CPL_POP pops unless the completion queue
is empty at the start of the cycle, and both answer SLVERR otherwise. JOB_CFG
keeps only its field bits. ABORT passes its tag to the sequencer for one
cycle. The five performance counters count from reset and wrap.

``frs_ks_queue`` holds two ``frs_fifo`` of eight entries. The completion entry
is pushed when ``cpl_valid`` is high and the completion queue is not full at
the start of the cycle.

Checkers
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - frs_ks_regs_chk
     - AXI4-Lite handshakes, one transaction at a time, responses and SLVERR,
       side effects only from their own offsets, reset, irq timing
   * - frs_ks_queue_chk
     - order and levels of both queues against a reference queue, flags, no
       push into a full queue
   * - frs_ks_seq_chk
     - one completion per popped job, tag and cycle count, first error and its
       detail, stop until the completion and never in a job without an error,
       no command before setup passed or during stop, command stability, the
       table stream against the transform stream, the stream lengths of an OK
       job, a drained stop ends within eight cycles
   * - frs_ks_top_chk
     - accepted jobs against queued and running ones, memory traffic only in
       a job and writes only after setup passed, no burst first presented
       during stop, rready high while reads are outstanding, every scratch
       read after the B responses of the bursts that wrote its blocks; binds
       frs_ks_axi_chk to the m_axi port

Unit benches
^^^^^^^^^^^^

``tb_ks_seq`` (dv/ks/unit/seq) drives the sequencer with random descriptors,
a third of them broken in one of fourteen ways (each range, alignment, an
area straddling or wrapping past 2^40, overlap of a random pair, and valid
jobs whose last area ends exactly at 2^40), and with stub units that take
commands at random and stay busy for random times. It builds the four
expected command lists of every job from the formulas of the specification,
with plain multiplications and loops, and compares every command taken. It
injects read errors, write errors, PARAM, aborts (at the pop, during
validation, later, and with another tag) and several sources in one cycle,
and checks every completion entry with its cycle count. Its nine tests run
on the three builds and once under Verilator.

``tb_ks_regs`` (dv/ks/unit/regs) checks the register map, reset values,
field masks, read-only and unused offsets, SUBMIT and CPL_POP refusals
including the cycles in which a pop or a push lands, an entry that waits on
a full completion queue, ABORT, the interrupt timing, the five counters and
reset, on the three builds and once under Verilator.

Interface decisions
^^^^^^^^^^^^^^^^^^^

- The transform of E_(1,q_0) that is issued in step 2 belongs to the
  accumulation of q_0 and carries step 4, like its accumulator command.
- The cycle field of a completion entry keeps counting while the entry waits
  for a free slot, so only the tag, status and detail are held stable.
- An abort taken in RUN after the last command, while the units drain, ends
  the job with ABORTED. The job has ended only once its outcome is decided
  (state DONE).
- A bus error reports limb 0, since the specification gives a limb only for
  PARAM and INPUT_RANGE.

Setup unit
~~~~~~~~~~

``frs_ks_setup`` reads the used parameter entries of a job, checks them,
derives every per-limb constant and the conversion matrix, and builds the
twiddle tables of the transform stream for the whole job. It has its own
arithmetic: one 36x36 product (``frs_mul36``) for the Newton iteration, one
Montgomery multiplier (``frs_mont_mul``) for all derivations, and one more
for the tables. Its submodules are:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - frs_ks_setup
     - job fields, phase control, check results and their report, matrix RAM
   * - frs_ks_setup_fetch
     - the two parameter read commands, entry capture, per-entry word checks
   * - frs_ks_setup_store
     - per-limb registers: the limb records and the working constants
   * - frs_ks_setup_prep
     - -q^-1 mod 2^36 and 2^40, R mod q and R^2 mod q, the distinct check
   * - frs_ks_setup_items
     - the list of products the ring computes, one item a cycle
   * - frs_ks_setup_ring
     - 13 interleaved product chains on one Montgomery multiplier
   * - frs_ks_setup_table
     - table commands, tags, credits and the power runs of a table

Limbs are held in slots: Q limb i in slot i, p_k in slot L_MAX + k. The slot
order is the entry order of the parameter array, so the lowest failing slot
is the lowest failing entry. A limb id maps to its slot on the four limb table
ports, which are multiplexers on registers.

Phases
^^^^^^

A job runs through four phases after ``job_start``. The table builder is
enabled at the end of the third and runs until the next job.

1. Fetch. Two read commands cover the 32-byte beats that hold entries 0 to
   L - 1 and KL to KL + K - 1. Each beat is registered, its two entries are
   stored in their slots, and the word checks Q_RANGE, Q_EVEN, Q_MOD and
   PSI_RANGE are evaluated on the full 64-bit words. The first entry to fail
   one of them is kept with its check. Beats are never held back. Because
   the reads are whole beats, the entry before KL when KL is odd and entry L
   when L is odd are read and ignored, and when KL + K is odd the last beat
   also covers the 16 bytes after the array. The commands carry area PARAM,
   step 0, no range check and no watermark, and their limb field is the
   first used entry of each (0 and KL).
2. Prep. One slot at a time, 39 cycles a slot. R mod q and R^2 mod q come
   from a doubling loop that forms 4r mod q from 4r - q, 4r - 2q and 4r - 3q
   in one cycle, 36 steps from r = 1. The Newton iteration
   z <- z (2 + q z) from z = -q takes four steps on the low products, and a
   ninth product q z gives bits 39:36, from which the four upper bits of
   -q^-1 mod 2^40 are (1 + h) z mod 16. In the same cycles the slot's modulus
   is compared with those of all lower used slots, one a cycle.
3. Ring. The item list is computed, and the per-entry and distinct checks are
   decided once every PSI item is back.
4. Table. setup_done waits for the first table. In practice that table is
   ready long before the ring ends.

When an entry fails a word check, only the PSI items of the entries below it
run, because the multiplier needs an odd modulus of at least 3 and operands
below it. The report is then that entry's check, unless a lower entry fails
PSI_ORDER.

Ring
^^^^

The ring holds 13 contexts, one per cycle of the loop through the
multiplier (issue register, 12 cycles of ``frs_mont_mul``). Each position
issues one product a revolution, and its result returns exactly when the
position comes round again, carrying the position as its tag. A position
whose item ends takes the next item and issues its first product in the same
cycle, so the multiplier is busy every cycle while items remain. Results that
leave the ring are written one cycle later into the store, the check flags
or the matrix RAM.

.. list-table::
   :header-rows: 1

   * - Item
     - Per
     - Products
     - Result
   * - PSI
     - used slot
     - 1 + logN: psi R, then logN squarings, compared with q - (R mod q)
     - psi R for the tables, PSI_ORDER flag
   * - SPOW
     - used slot
     - max(α, K): 2^40 R^m for m up to max(α, K) - 1
     - the start values of the matrix chains for m = α - 1, c - 1 and K - 1
   * - DHAT, PHAT, PINV
     - Q slot, P slot, Q slot
     - 2m + 72 + 1 + 1 to 3
     - SCALE, or C1 and C2, INVERSE flag
   * - MAT
     - matrix entry
     - m, at least one
     - c 2^40 mod t

c is the limb count of the last digit and m the number of moduli in the
product. A matrix chain starts from 2^40 R^m mod t and multiplies the m raw
moduli, each product dropping one R, so it ends at c 2^40 mod t. An inverse
item builds its base x R with one raw product and one product by R^2 per
modulus, then runs the Fermat exponentiation x^(q-2): a square and a multiply
for each of the 36 bits of q - 2, the multiply by x R for a one bit and by
R mod q for a zero bit, so that every inverse takes the same 72 products. The
product of the inverse with the base is compared with R mod q, and the scale
products follow (N^-1 = q - (q >> logN)). Several inverses are interleaved
because each position carries its own item.

Items are issued in the order PSI, SPOW, DHAT, PHAT, PINV, MAT. MAT items
wait until every SPOW result is in the store. At L = 24 and K = 8 the ring
runs 800 products for PSI and SPOW, which the setup bench counts for every
job, about 5,000 inverse products, and between 2,100 (α = 1) and 5,400
(α = 8) matrix products. No test prints the inverse and matrix counts.

Tables
^^^^^^

Table command n uses buffer n mod 2 and is taken only when fewer than two
announced tables are unfreed. When the buffer's tag (job sequence, limb id,
logN) matches, tw_built pulses in the next cycle and nothing is written.
Otherwise the tag is cleared and two power runs fill the buffer. A run forms
T[x] = b^x R from T[0] = R and T[1] = b: x = 2 to 16 by products of earlier
powers (four steps of the loop latency), then T[x] = T[x - 16] T[16] at one
product a cycle from a file of the last 16 results. The LO run (b = psi R)
goes to x = 512 and its last product is the base of the HI run. The build
writes 512 + 2N/512 entries, sets the tag, and pulses tw_built a cycle after
the last write. A build takes 599 cycles at logN 10 and 887 at logN 16, from
taking the command to tw_built. No test prints the build time, and the setup
bench uses the 887 cycles in its hang bound for tables. Tags are cleared at
job_start and on stop, and the sequence number also changes at every
job_start.

Check order
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Decided
     - Report
   * - all PSI items back
     - the lowest of: an entry failing PSI_ORDER, the first entry failing a
       word check with that check
   * - same cycle
     - DISTINCT, the lowest slot equal to a lower used slot
   * - ring empty
     - INVERSE, the lowest slot with a failing multiply-back check
   * - ring empty, first table built
     - setup_done

A failure pulses setup_fail with the entry and check, and the unit stops its
own work as under stop. The first table may already have been announced when
INVERSE fails.

Stop
^^^^

On stop every context, item and phase is dropped and the table tags and
credits are cleared. The position count keeps running, so products still in
flight return in step and are discarded. setup_idle rises when no product is
in flight in any of the three multipliers, which takes at most 13 cycles, so
a job may start in the cycle after it.

Cycle figures
^^^^^^^^^^^^^

Measured by ``ks_setup_measure`` (``make test``) from job_start to setup_done
at logN 16, L = 24, K = 8, with a 200-cycle read latency and valid and ready
low on a quarter of the cycles:

.. list-table::
   :header-rows: 1

   * - α
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - cycles
     - 9,080
     - 9,122
     - 9,828
     - 10,498
     - 11,012
     - 11,707
     - 11,923
     - 12,727

Fetch takes about 225 of these cycles, prep 1,248 and the ring the rest. The
per-entry checks are decided about 670 cycles into the ring.
``ks_setup_measure`` prints only the totals, and no test measures this split.

Bus engines
~~~~~~~~~~~

frs_ks_dma_rd
^^^^^^^^^^^^^

Each of the six read clients has a port (``frs_ks_dma_rd_port``) with a
two-entry command queue, a splitter and a receive buffer in frs_ram_1r1w of
``BUF_SETUP``, ``BUF_XFORM``, ``BUF_KEY0``, ``BUF_KEY1``, ``BUF_DIRECT`` and
``BUF_BCONV`` beats (16, 256, 128, 128, 128 and 256 by default, each a power
of two of at least 16). ``frs_ks_top`` keeps the defaults of both engines, and
neither engine checks its buffer sizes at elaboration. The splitter cuts the
command at its head into bursts that end at the next 16-beat (512-byte)
boundary or at the end of the command, so no burst crosses 4 KiB and a limb on
a 2 KiB boundary is N/64 bursts of 16 beats. A new command is loaded in the
cycle the last burst of the previous one issues.

A port offers its next burst when its client's buffer has room for every beat
and, for a command with WM_EN, when the selected B count of the write engine
has reached WM_COUNT. The count is compared one cycle ahead and the result is
cleared when a command is loaded, at job_start and during stop. Room is one
counter per port, raised by the burst length when the burst issues and lowered
when the client takes a beat, so it covers beats in flight, in the buffer and
in the port's two-entry output stage. The engine issues one burst a cycle to
the lowest-numbered offering client above the one served last, or else to the
lowest offering client, while at most 256 beats and 16 bursts are in flight.
The window is counted from the AR register load to the R beat, and a tag of
client, length, modulus, area, limb and step is pushed into a 16-entry
frs_fifo for every burst. ``m_axi_rready`` is high from the second cycle after
reset, and the engine counts the beats of the head burst itself, so RLAST and
RID are not used.

An R beat accepted in cycle t is written into its client's buffer in cycle
t + 1, when the 18-bit halves of its four words are also compared with the
burst's modulus. ``rd_err_valid`` follows in cycle t + 3 for the first failing
beat after job_start. A SLVERR or DECERR response gives BUS_ERROR with the
response and takes precedence over the range of the same beat. A word with a
bit of 63:36 set or a value of at least the modulus gives INPUT_RANGE when the
command's Q is not zero. Area, limb and step come from the burst's command.
The failing beat is still delivered.

While ``stop`` is high, command readies and ``<c>_rdata_valid`` are low, the
queues and splitters are cleared, room counters and buffer pointers return to
zero, the output stages are emptied one beat a cycle, and no burst enters the
AR register (a burst already presented stays valid until accepted). R beats
are accepted and dropped, and so are the beats of every burst that was
outstanding when the stop began, should it end earlier. A beat is reported
only if ``stop`` is low in the cycle it is accepted and in the two cycles
after. ``rd_idle`` is high when no command is held, every buffer and
output stage is empty, no burst is presented or in flight and the beat
pipeline is empty.

frs_ks_dma_wr
^^^^^^^^^^^^^

Each of the three write clients has a port (``frs_ks_dma_wr_port``) with a
two-entry command queue, the same splitter as the read engine, and a data
buffer of ``BUF_XFORM``, ``BUF_BCONV`` and ``BUF_MAC`` beats (64 by default,
at least 16) in frs_ram_1r1w with fill, issue and read pointers. A client may
send beats before their command is taken. A port offers a burst once the
beats between its issue and fill pointers cover it, and the engine loads the
AW register round robin, as the read engine does, while fewer than 8 bursts
await B. Each AW pushes its client, area and step into an 8-entry response
FIFO and its client and length into an 8-entry data FIFO. The W side reads
the buffer of the client at the head of the data FIFO one beat a cycle into a
two-entry output stage, so the first W beat of a burst is presented at least
one cycle after its AW rises, and bursts follow back to back in AW order.

Every B response pops the response FIFO and raises the count of its client,
``b_count_xform``, ``b_count_bconv`` or ``b_count_mac`` (24 bits, in bursts,
cleared at job_start). The first SLVERR or DECERR after job_start raises
``wr_err_valid`` three cycles after the response, with the response and the
burst's area and step, so that an error on B and one on R of the same bus
cycle are reported in the same cycle. It is not gated by ``stop``.

While ``stop`` is high, command readies are low, the queues and splitters are
cleared, and each fill pointer returns to its issue pointer, which drops every
beat of a burst whose AW was not issued. ``<c>_wdata_ready`` stays high and
beats presented are taken and dropped. Issued bursts send their W beats and
collect their responses. ``wr_idle`` is high when no command or beat is held,
no AW or W is presented, no burst awaits B and no error report is pending.

Transform unit
~~~~~~~~~~~~~~

The transform unit takes its commands into a two-entry queue and passes each
one through three engines in order: the load engine fills a half of the
polynomial buffer, the controller runs the transform on the NUM_BF lanes, and
the unload engine empties the half again. Command n always uses half n mod 2
and table buffer n mod 2, so the three engines never need to agree on more
than a turn. The submodules are ``frs_ks_xform_load``, ``frs_ks_xform_ctrl``,
``frs_ks_xform_lane`` (one per lane), ``frs_ks_xform_buf`` and
``frs_ks_xform_unload``. The unit reuses ``frs_mont_mul``, ``frs_ntt_addsub``,
``frs_intt_agen``, ``frs_ram_1r1w`` and ``frs_fifo`` unchanged.

The bus engine client ports carry no client prefix inside the unit:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - rd_valid, rd_ready, rd_cmd [135:0]
     - out, in, out
     - read command of a load from memory (``FRS_KS_RC_*``), read client 1
   * - rdata_valid, rdata_ready, rdata [255:0]
     - in, out, in
     - load beats
   * - wr_valid, wr_ready, wr_cmd [61:0]
     - out, in, out
     - write command of an unload to memory (``FRS_KS_WC_*``), write client 0
   * - wdata_valid, wdata_ready, wdata [255:0]
     - out, in, out
     - unload beats, bits 63:36 of each word zero

Lanes
^^^^^

A lane holds its own copy of both table buffers, a twiddle multiplier that
forms T_hi T_lo, a butterfly multiplier, and an adder before and after the
butterfly multiplier. A forward group bypasses the first adder and feeds the
odd word to the multiplier, and the second adder forms a + w b and a - w b. An
inverse group takes a + b and a - b from the first adder, multiplies the
difference and bypasses the second adder. Both directions therefore take the
same 20 cycles from the buffer read of a group to its write, and a group is
issued every cycle. The controller carries each group through a line of 29
records (stage, group, flags) and drives every lane from registers at fixed
taps:

.. list-table::
   :header-rows: 1

   * - Cycle after issue
     - Step
   * - 1, 2
     - exponents, then table addresses
   * - 2, 3
     - table read, then twiddle multiplier input
   * - 4
     - ``tw_freed`` after the command's last table read
   * - 9, 12
     - buffer read request, then data at the lanes
   * - 13, 15
     - first adder, then butterfly multiplier input
   * - 27, 29
     - second adder, then buffer write request
   * - 30
     - end of the transform, the half may be unloaded

The constants of a transform (q, -q^-1, SCALE, direction, half and the
last-stage twiddle) are held in two register sets chosen by a bit of the group
record, so the next transform starts while the previous one still drains. Each
constant leaves the transform control from one register, which drives all
NUM_BF lanes. The nets marked keep in the lane only keep a name and add no
register. In the synthesized netlist of the default build every bit of a
constant is one flip-flop, followed by one inverter that drives the logic of
all eight lanes.

The scale is folded into the last stage of an inverse, where all butterflies
share the twiddle psi^(3N/2). That stage reads no table. Its difference is
multiplied by the constant c = psi^(3N/2) s R, and its sum by SCALE in the
twiddle multiplier, which has no twiddle to form there. An unscaled inverse
uses c = psi^(3N/2) R and leaves the sum alone, so its result is N times the
input of the forward transform. ``SCALE_EN`` has no effect on a forward
command. Because the twiddle multiplier takes the sum 12 cycles later than it
takes a twiddle, the lanes wait 13 cycles after a scaled inverse before the
next transform, instead of one.

Buffer and bank addressing
^^^^^^^^^^^^^^^^^^^^^^^^^^

Each half has 4 NUM_BF banks of 2^LOG_N_MAX / (4 NUM_BF) words, every bank a
one-read, one-write RAM behind ``frs_ram_1r1w``. Word a is placed in bank
a[B-1:0] XOR (parity(a >> B) << log2 NUM_BF) with B = log2 NUM_BF + 2, at row
a >> B, as in the Forsterite-CRT polynomial buffer. In a group, butterfly
b = g NUM_BF + j of lane j pairs words u and u + 2^s, where u is b with a 0
inserted at bit s. For s < B the 2 NUM_BF words differ in their low bits and
share the row. For s >= B they share their low bits except for lane, and the
two words of a butterfly differ in row parity, so the flipped bit separates
them. A load or unload beat covers four words of one row that differ in their
two low bits. Every access pattern therefore reaches distinct banks. The
transform read and write each carry their own half select, and the transform
and the load or unload never share a half.

Stages follow each other without a drain. Every word that a stage reads was
written by the stage before, by a group issued at least N/(4 NUM_BF) cycles
earlier. That is 32 cycles or more in every build, against the 20 cycles from
a read request to its write request, and the controller's checker refuses a
build where it would not hold.

Twiddle path
^^^^^^^^^^^^

The twiddle of butterfly b in stage s is psi^e with e = brv(b >> s) + 2^s for
a forward transform and e = 2N - brv(b >> s) - 2^s for an inverse, where brv
reverses log N bits. Each lane reads T_lo[e mod 512] and T_hi[e >> 9] from its
copy of the current buffer and multiplies them. Table writes from setup are
registered once and written into every copy. While a hi entry of index
3N/1024 is written, the unit keeps it per buffer, because it is psi^(3N/2) R.
A separate multiplier forms c from it and SCALE once the command's table is
built, while the transform before it runs. The ``tw_built`` pulses are counted
after the same one-cycle delay as the entries, and a transform starts only
when a built table is waiting for it.

Load, unload and overlap
^^^^^^^^^^^^^^^^^^^^^^^^

The load engine takes a command from the queue, reads its limb record in the
next cycle and then issues the read command at once, so the read latency
passes while the half is still busy. It writes a beat only when the half holds
no loaded or running command and, if the half still holds a result, only after
the unload has requested that beat at least one cycle before. The unload
engine starts as soon as a transform has written its last group. For memory
it issues the write command first and then reads four words a cycle into an
eight-entry queue, with a read credit so that the queue never overflows. For
the accumulator unit it is paced by ``ul_ready`` alone. A slow unload
therefore delays the next load of its half, then the transform after it, and
nothing else. An accumulator load takes exactly N/4 quads from ``acc_data``
and waits on ``acc_valid``.

Stop
^^^^

Stop clears the queue, the load, the halves, the group line, the twiddle
multiplier enables, the constant multiplier and the unload queue in its first
cycle, so no write of the stopped job reaches the buffer afterwards, and
``xform_idle`` is high from the second cycle. While stop is high the unit
raises no valid and no ready toward another unit. The table count and turn
are also cleared on ``job_start``, which the checker expects only while the
unit is idle. The unit samples ``job_log_n`` when it takes each command into
the load engine.

Lane-busy fraction
^^^^^^^^^^^^^^^^^^

``lane_busy`` is high in every cycle in which a group is issued, so a command
adds exactly N log N / (2 NUM_BF) busy cycles, which the testbench checks for
every job. Over long streams with nothing stalled, 200 cycles of read latency,
and unloads to both destinations (the accumulator unit at two coefficients a
cycle), ``xf_measure`` (``make test``) and ``xf_n16_measure`` (``make
test-extra``) give:

.. list-table::
   :header-rows: 1

   * - Build, log N, commands
     - Whole stream
     - First to last busy cycle
   * - LOG_N_MAX 13, NUM_BF 8, log N 13, 32 commands
     - 0.980
     - 0.9995
   * - LOG_N_MAX 16, NUM_BF 8, log N 16, 8 commands
     - 0.914
     - 0.9999

The lanes idle only for the first load, the last unload, one cycle between
transforms, and 12 more after each scaled inverse. The whole-stream figure of
the second row is lower only because the first load and the last unload of
N = 2^16 are long against eight transforms.

In the block's budget job (N = 2^16, L = 24, K = 8, α = 8, 200 cycles of
read latency, write responses 1 to 40 cycles after the last W beat, every
memory ready and valid low on a quarter of the cycles) the
top-level testbench counted 10,485,760 lane-busy cycles, exactly 160
transforms, in 11,886,063 cycles from SUBMIT to the completion entry, which is
88.2% against the target of 80% (``ks_utilization``, ``make test-long``).
At log N 12 and 13 a transform is shorter than the three limbs of reads that
each Q-target transform of step 4 needs, so the read channel sets the pace
there.

Accumulator unit
~~~~~~~~~~~~~~~~

The accumulator unit is built from a command front (``frs_ks_mac_front``),
four coefficient lanes (``frs_ks_mac_lane``), three accumulator RAMs, the
accumulator load path to the transform unit (``frs_ks_mac_load``) and an
output buffer for the write engine. Its only parameter is LOG_N_MAX. Each
accumulator is one ``frs_ram_1r1w`` of 2^LOG_N_MAX / 4 words of 144 bits,
one quad a word, addressed by the quad index in word order.

The front takes one command at a time. One cycle after it holds a command
it reads the limb record of LID, and it then issues the read commands of a
RAISED (KEY0 and KEY1, and the direct read for SRC = direct) or the write
command of a COMBINE, each as soon as its client accepts it. The command
then enters a two-entry execution queue with Q, QINV, C1 and C2 of its
limb. Reads are therefore issued up to three commands ahead of execution,
which hides the read latency behind the command being executed.

Client ports follow the pattern of the bus engine clients:

.. list-table::
   :header-rows: 1

   * - Client
     - Signals
     - Engine port
   * - key part 0
     - ``key0_rd_*``, ``key0_rdata_*``
     - read client 2
   * - key part 1
     - ``key1_rd_*``, ``key1_rdata_*``
     - read client 3
   * - direct input
     - ``direct_rd_*``, ``direct_rdata_*``
     - read client 4
   * - output
     - ``out_wr_*``, ``out_wdata_*``
     - write client 2

Accumulators
^^^^^^^^^^^^

The free list is a 3-bit mask. A RAISED with FIRST waits at the head of
execution until two bits are set and takes the two lowest, part 0 in the
lower one. They stay with the target until the last product of its LAST
RAISED is written. The pair is then pushed into the load queue (kind P) or
the combine queue (kind Q), both two pairs deep. The load path reads part 0
and then part 1 of the oldest pair into an eight-entry buffer and frees each
accumulator when the transform unit takes its last quad. A COMBINE reads the
accumulator of its PART from the oldest pair of the combine queue and frees
it two cycles after the read of its last word is issued, and COMBINE 1 pops
the pair.
Because the lower accumulator of a pair is always freed first, three
accumulators cover the hand-over of both steps. The next target's first
raised quad is taken two cycles after the transform unit takes the last
quad of part 0 of the previous P pair.

Pipeline
^^^^^^^^

A RAISED fires in a cycle in which the raised quad (``ul_*`` or the low 36
bits of each direct word), a key0 beat and a key1 beat are all valid. A
COMBINE fires on an NTT(z) quad when the output buffer has room for every
quad in flight. Each lane holds two ``frs_mont_mul``. A RAISED multiplies the
raised residue by both key residues, and a COMBINE multiplies the
accumulator word by C1 and NTT(z) by C2. Cycles are counted from the
multiplier input, which a RAISED reaches one cycle after it fires and a
COMBINE three cycles after it fires, once its accumulator word is read.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - multiplier input
   * - 10
     - accumulator read of a RAISED that is not FIRST (both parts)
   * - 12
     - products, read word captured
   * - 13
     - candidates acc + p and acc + p - q, or d = p0 - p1 and d + q
   * - 14
     - selection by sign, accumulator write or output buffer push, and the
       pair of a completed target enters its queue

Every RAM read is captured in a register before use, so that no logic
follows the macro read multiplexer. Consecutive RAISED of a target touch a
word at least N/4 >= 256 cycles apart, far beyond the 4 cycles from read to
write. A RAISED may not fire in the two cycles after a COMBINE fires, so
that the two kinds never reach the multipliers in the same cycle. A key
residue at or above q, which only a job that the read engine is stopping
can deliver, is replaced by zero to keep the multiplier contract.

The control line (valid, kind, FIRST, completion flag, accumulator ids, word
index and q) runs beside the lanes, and the valid and tag of the
multipliers are not used. A COMBINE quad reaches the output buffer 17
cycles after it fires. The buffer holds 32 quads in two ``frs_fifo`` banks
of 16, written and read in turn, because one array of that size would pass
the 4,096-bit limit of a flop array. COMBINE therefore runs at one quad a
cycle while the write engine keeps up. Without stalls the unit sustains 0.98
lane quads a cycle over two Q targets with three contributions each
(``ks_mac_perf_default``, ``make test``).

Stop and idle
^^^^^^^^^^^^^

``stop`` and ``job_start`` clear every valid bit, the queues and the
buffers, and return the three accumulators to the free list on the next
cycle. During stop ``cmd_ready``, ``ul_ready`` and the ``rdata_ready``
outputs are high, so anything offered is taken and dropped, and no bus
command, write beat or accumulator quad is offered. ``mac_idle`` is high
when no command, quad or product is held and all three accumulators are
free, so a stream that ends inside a target keeps the unit busy.

Checks
^^^^^^

The bound checker ``frs_ks_mac_chk`` keeps its own state for each
accumulator (free, open for one target, complete). It asserts that every
product is written into the open pair of the target it was fired for, that
loads and combines read only complete accumulators and each word once, that
an accumulator is freed only when complete and not free, that the free mask
agrees with this state, that two users never read one accumulator in a
cycle, that no read-modify-write read meets a pending write of the same
word, that COMBINE parts alternate, and that every output channel holds its
data until taken.

Conversion unit
~~~~~~~~~~~~~~~

The conversion unit is split into a tile loader, a target planner, an issue
stage and four output lanes. A command is taken when the loader and the
planner both have room for it, and each keeps its own copy in a two-entry
queue, so that the next command can start loading while the current one
computes.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - frs_ks_bconv
     - command intake, tile buffer, issue stage, constant banks, output
       queue and write command queue
   * - frs_ks_bconv_fetch
     - read commands (one for each tile and source row) and tile loads
   * - frs_ks_bconv_plan
     - one record for each tile and target: matrix row, target limb record
       and write command
   * - frs_ks_bconv_lane
     - K_MAX raw 36 by 36 products (``frs_mul36``) and their carry-save sum
   * - frs_ks_bconv_reduce
     - reduction of the 75-bit sum with R' = 2^40 and the conditional
       subtraction

Tile buffer
^^^^^^^^^^^

The buffer has one ``frs_ram_1r1w`` of 128 quads for each of the K_MAX source
rows. Addresses 0 to 63 are half 0 and 64 to 127 are half 1. The loader
writes the S rows of a tile into one half, row by row in beat order, and
marks the half full one cycle after its last write. The issue stage reads
only a full half and releases it in the cycle in which it reads the last
word of the last target of the tile. The loader accepts read data only for a
half that is not full, so its next tile loads into the other half while the
current one computes. Both sides start at half 0 after reset, job_start and
stop, and both alternate once per tile, so they agree on the half of every
tile without passing its index.

Read commands are issued from a three-state machine (idle, limb record look-up,
send) that runs ahead of the loads by as far as the read engine takes
commands. Each carries 64 beats, the source limb's Q, area SCRATCH, limb
SRC_LIMB + s, the step and the command's watermark fields. Bits 63:36 of each
word read are dropped.

Targets and constants
^^^^^^^^^^^^^^^^^^^^^

For each tile and target in turn, the planner registers the target's limb id
(TGT_LID + t, plus SKIP_LEN from t = SKIP_AT on, modulo 32), reads the S matrix
entries from MAT_BASE + tS onward at one a cycle, latches Q and QINV40 of the
target, and computes the write address TGT_ADDR + 8Nt + 2048τ. A record takes
S + 3 cycles and is prepared while the previous target issues its 64 beats.
Entries of rows at or above S are zero, and a row mask in the record forces
the source words of those rows to zero as well, because an unused RAM row may
hold anything.

The issue stage takes a record (a swap) when the current target issues its
last beat, or when it is idle. The record's constants go into one of two
banks, selected by a parity bit that toggles on every swap and travels with
each beat. The bank is written one cycle after the swap and is read by the
new target's first beat one cycle later still. A bank is never rewritten
while a beat of its parity is in flight, because each target issues 64 beats
and the pipeline is 23 cycles long. The write command of the target is queued
at the same time (four entries), well ahead of its first output beat.

Datapath
^^^^^^^^

An output beat starts in the cycle its words are read (conv_busy) and is
pushed into the output queue 23 cycles later. Every datapath add that
carries across more than about 20 bits is either kept in carry-save form or
split in two halves over two stages, because synthesis of the whole block
maps long adds as ripple chains.

.. list-table::
   :header-rows: 1

   * - Cycle after the read
     - Stage
   * - 1, 2
     - RAM output, then source words and matrix entries registered at the
       lane inputs
   * - 3 to 5
     - S raw products (``frs_mul36``)
   * - 6, 7
     - carry-save tree, 8 to 4 and 4 to 2 vectors
   * - 8, 9
     - bits 19:0 and then 39:20 of the sum resolved, with bits 74:40 kept in
       carry-save form
   * - 10
     - sum and QINV40 registered, after which the upper sum bits are resolved
       in two halves and wait for the product m t
   * - 11 to 15
     - m = (sum mod 2^40) QINV40 mod 2^40, from one 36 by 36 product with
       split partial products (``PP_SPLIT``) and two 4-bit cross products
   * - 16 to 19
     - m t, from one 36 by 36 product (split likewise) and a 4 by 36 product
   * - 20
     - sum / 2^40, the top bits of both products and the carry of the bits
       below them compressed to two vectors
   * - 21, 22
     - u and d = u - t, low halves and then high halves (u is below 1.5 t)
   * - 23
     - u when d is negative, d otherwise, pushed into the output queue

Flow control and stop
^^^^^^^^^^^^^^^^^^^^^

The pipeline has no stall. A beat is issued only while the count of beats
issued and not yet taken by the write engine is below the depth of the
output queue (28 quads of flops), which covers the 23-cycle pipeline at one
beat a cycle. Output words are written with bits 63:36 zero. With nothing
stalled the unit sends one beat a cycle when T is at least S, and T/S beats
a cycle otherwise, where the loads set the pace.

On stop or job_start every control register, queue and pipeline valid is
cleared in the next cycle, all requests and ready outputs are held low while
stop is high, and bconv_idle is high from the second cycle of stop.
bconv_idle is the AND of the idle states of the loader, the planner and the
issue stage, with no half full, no write command queued and no beat issued
and not yet taken.
