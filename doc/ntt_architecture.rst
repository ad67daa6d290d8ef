Four-step NTT block microarchitecture
=====================================

The block splits a limb of N = N1 N2 coefficients into a two-dimensional
array and transforms it in two passes over external memory (Four-step NTT
block interface specification, Memory formats). Each pass reads one array a
batch at a time, transforms the batch on NUM_LANES butterfly lanes and writes
it back. Pass 1 writes the scratch area transposed, so that pass 2 reads it
the same way as pass 1 reads its source.

.. code-block:: text

    s_axil --> frs_ntt_regs <--> frs_ntt_queue --> frs_ntt_seq (commands and status)
                  |                                   |
                 irq                            frs_ntt_setup (checks, constants, psi tables)
                                                      | tables, constants
                                                      v
    m_axi R --> frs_ntt_dma_rd --> frs_ntt_core (load, lanes, buffer, unload) --+
                                                                                 |
    m_axi AW/W <-- frs_ntt_dma_wr <----------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - frs_ntt_top
     - integration only
   * - frs_ntt_regs
     - AXI4-Lite slave, register file, job staging, interrupt, performance
       counters
   * - frs_ntt_queue
     - 8-entry job queue and 8-entry completion queue
   * - frs_ntt_seq
     - validation, check phase, limb and pass loops, pass and job barriers,
       stop and drain, completion
   * - frs_ntt_setup
     - parameter checks (frs_ntt_setup_check), limb constants, and the psi
       tables of each limb (frs_ntt_setup_table), on its own multipliers
   * - frs_ntt_dma_rd
     - AXI4 read engine: parameter reads and segment reads, range check of
       every data word
   * - frs_ntt_dma_wr
     - AXI4 write engine: segment writes
   * - frs_ntt_core
     - batch pipeline: load (frs_ntt_load), lane buffer (frs_ntt_buf),
       transform control (frs_ntt_xform), lanes (frs_ntt_lane), twiddle
       tables (frs_ntt_twiddle) and the unload path (frs_ntt_unload)
   * - frs_mont_mul, frs_mul36, frs_ram_1r1w, frs_fifo
     - the building blocks shared with Forsterite-CRT

Every RTL file includes ``frs_ntt_defs.vh``, and the units that use the shared
building blocks also include ``frs_defs.vh`` for their latencies.

Passes and batches
------------------

A pass transforms n-point columns, where n is the transform length of the
pass, and the array it reads has n rows of N/n words. A batch is NUM_LANES
consecutive columns, one per lane, so a pass has N/(n NUM_LANES) batches.

.. list-table::
   :header-rows: 1

   * - Direction
     - Pass
     - n
     - Array read
     - Array written
     - Transform
   * - forward
     - 1
     - N1
     - source limb, rows i1, columns i2
     - scratch, rows i2, columns k1
     - negacyclic, root psi^N2, then factor psi^((2k1+1) i2)
   * - forward
     - 2
     - N2
     - scratch, rows i2, columns k1
     - destination limb, rows k2, columns k1
     - cyclic, root psi^(2 N1)
   * - inverse
     - 1
     - N2
     - source limb, rows k2, columns k1
     - scratch, rows k1, columns i2
     - cyclic inverse, root psi^(-2 N1), then factor N^-1 psi^(-(2k1+1) i2)
   * - inverse
     - 2
     - N1
     - scratch, rows k1, columns i2
     - destination limb, rows i1, columns i2
     - negacyclic inverse, root psi^(-N2)

For batch b of a pass, row r of the array read is the segment at byte
``rd_base + 8 (r N/n + b NUM_LANES)``, which becomes word r of the batch with
lane j holding column b NUM_LANES + j. Pass 2 writes output index r of every
lane as the segment at ``wr_base + 8 (r N/n + b NUM_LANES)``. Pass 1 writes
lane j's n outputs as row b NUM_LANES + j of the scratch area, a segment at a
time: the outputs t NUM_LANES to t NUM_LANES + NUM_LANES - 1 of lane j go to
``wr_base + 8 ((b NUM_LANES + j) n + t NUM_LANES)``. Pass 1 therefore
transposes a tile of NUM_LANES words by NUM_LANES lanes on its way out (the
corner turn).

Every exponent of psi used by the block is reduced modulo 2N before a table
lookup, because psi^(-e) = psi^(2N - e).

Sequencer
---------

The sequencer takes the head of the job queue when no job is running,
validates it (several cycles, no memory access), starts the check phase in
frs_ntt_setup and waits for its result. It then issues the batch commands of
limb 0 pass 1, waits for the pass barrier, issues those of limb 0 pass 2, and
goes on with limb 1 pass 1 without a wait. The pass barrier is
``core_idle`` and ``wr_idle`` together, which means that every pass-1 segment
has been handed to the write engine and every write has its response. After
the last batch of the job it waits for ``core_idle``, ``rd_idle`` and
``wr_idle`` and writes the completion entry.

On an error or an abort the sequencer raises ``stop`` and holds it until
``core_idle``, ``setup_idle``, ``rd_idle`` and ``wr_idle`` are all high. Each
unit drains and clears its control state while ``stop`` is high. The
completion entry is written after that, and ``stop`` falls in the same cycle.

Interfaces
----------

Every valid and ready pair transfers when both are high. A command or beat is
held with its fields while valid is high and ready is low. Widths use
``LOG_N_MAX`` and ``NUM_LANES`` of the block, and ``WORD_W`` =
ceil(LOG_N_MAX/2), the width of a word index within a buffer region.

Sequencer and setup:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (seq)
     - Width
     - Meaning
   * - setup_start
     - out
     - 1
     - one-cycle pulse, starts the check phase of a job
   * - setup_inverse, setup_log_n, setup_l, setup_prm_addr
     - out
     - 1, 5, 7, 40
     - job fields, held from setup_start until the job ends
   * - setup_done
     - in
     - 1
     - one-cycle pulse, the check phase has ended
   * - setup_fail, setup_limb, setup_check
     - in
     - 1, 6, 3
     - with setup_done: a limb failed, the lowest failing limb and its check
   * - setup_idle
     - in
     - 1
     - no parameter read outstanding, no table build running and no
       operation of the job in a multiplier. A job can start in any cycle
       with setup_idle high and stop low (frs_ntt_setup, Stop)
   * - stop
     - out
     - 1
     - to setup, core and both engines: abandon the job and drain

After a successful check phase setup builds the tables of limbs 0 to L - 1
in order by itself, limb l into table buffer l mod 2, and goes idle after the
last one is built.

Sequencer and core (batch commands):

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (seq)
     - Width
     - Meaning
   * - bat_valid, bat_ready
     - out, in
     - 1
     - batch command handshake
   * - bat_inverse, bat_pass
     - out
     - 1, 1
     - direction, and pass (0 for pass 1, 1 for pass 2)
   * - bat_log_n, bat_limb, bat_index
     - out
     - 5, 6, 8
     - logN of the job, limb, batch number within the pass
   * - bat_last
     - out
     - 1
     - last batch of its pass
   * - bat_rd_base, bat_wr_base
     - out
     - 40, 40
     - byte base of the array read (source limb or scratch) and written
       (scratch or destination limb)
   * - core_idle
     - in
     - 1
     - no batch queued or in flight, and every segment handed to the write
       engine
   * - lane_busy
     - in
     - 1
     - the lanes issue a butterfly in this cycle (performance counter)

Core and read engine. Each read command is one segment of NUM_LANES/4
beats. The core issues a command only when the buffer region it names can
take the data, so the engine never holds R beats back.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (core)
     - Width
     - Meaning
   * - rd_cmd_valid, rd_cmd_ready
     - out, in
     - 1
     - segment read handshake
   * - rd_cmd_addr
     - out
     - 40
     - byte address of the segment
   * - rd_cmd_region, rd_cmd_word
     - out
     - 2, WORD_W
     - buffer region and word that receive the segment
   * - rd_cmd_limb, rd_cmd_phase
     - out
     - 6, 2
     - limb and phase (1 or 2) of the segment, for the range check and the
       error report
   * - ld_valid
     - in
     - 1
     - one beat of a segment, no ready
   * - ld_region, ld_word, ld_beat
     - in
     - 2, WORD_W, 2
     - destination of the beat, and its number within the segment (words
       4 ld_beat to 4 ld_beat + 3 of the segment)
   * - ld_data
     - in
     - 256
     - the beat, four 64-bit words, lowest word first

Setup and read engine:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (setup)
     - Width
     - Meaning
   * - prm_cmd_valid, prm_cmd_ready
     - out, in
     - 1
     - parameter array read handshake, one command per job
   * - prm_cmd_addr, prm_cmd_beats
     - out
     - 40, 6
     - byte address (32-byte aligned) and beat count (1 to 32)
   * - prm_valid, prm_data
     - in
     - 1, 256
     - parameter beats in address order, no ready
   * - q_limb
     - in
     - 6
     - limb whose modulus the read engine needs
   * - q_value
     - out
     - 36
     - q of limb q_limb as it was the cycle before (registered lookup)

Core and write engine. Each segment is NUM_LANES/4 beats.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (core)
     - Width
     - Meaning
   * - wr_valid, wr_ready
     - out, in
     - 1
     - beat handshake
   * - wr_data
     - out
     - 256
     - four 64-bit words, lowest address first, bits 63:36 of each zero
   * - wr_last
     - out
     - 1
     - last beat of the segment
   * - wr_addr, wr_limb, wr_phase
     - out
     - 40, 6, 2
     - byte address, limb and phase of the segment, the same on every beat
       of it

Read and write engines and sequencer:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (engine)
     - Width
     - Meaning
   * - rd_err_valid
     - out
     - 1
     - one-cycle pulse, an error was seen on R
   * - rd_err_status, rd_err_resp, rd_err_limb, rd_err_phase
     - out
     - 3, 2, 6, 2
     - INPUT_RANGE or BUS_ERROR, the response of a bus error, the limb and
       phase
   * - wr_err_valid, wr_err_resp, wr_err_limb, wr_err_phase
     - out
     - 1, 2, 6, 2
     - one-cycle pulse, a B response was SLVERR or DECERR, with its limb and
       phase
   * - rd_idle, wr_idle
     - out
     - 1, 1
     - no read burst outstanding and no command held; no beat held and no
       write awaiting its response

Setup and core (tables). Table buffer b holds the tables and constants of one
limb. Setup writes a buffer only while the core has released it, and marks it
ready when it is complete. The core uses buffer ``limb mod 2`` for every batch
of a limb, waits for it to be ready before the first use, and releases it
after the transform of the last pass-2 batch of the limb.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (setup)
     - Width
     - Meaning
   * - tbl_we, tbl_buf, tbl_kind, tbl_index, tbl_data
     - out
     - 1, 1, 2, 9, 36
     - write of one entry: kind LO (T_lo, every copy), HI_TW (T_hi of the
       stage twiddle copy), HI_FAC (T_hi of the four factor copies) or CONST
       (index 0 q, index 1 -q^-1 mod 2^36)
   * - tbl_ready, tbl_ready_buf
     - out
     - 1, 1
     - one-cycle pulse, buffer tbl_ready_buf is complete
   * - tbl_release, tbl_release_buf
     - in
     - 1, 1
     - one-cycle pulse, the core is done with buffer tbl_release_buf

For a job of logN, h = ceil((logN + 1)/2). T_lo holds psi^j R mod q for
0 <= j < 2^h, and T_hi holds psi^(j 2^h) R mod q for 0 <= j < 2^(logN+1-h),
with R = 2^36 (Montgomery form). An exponent e below 2N is looked up as the
Montgomery product of T_hi[e >> h] and T_lo[e mod 2^h]. The four factor
copies of T_hi hold N^-1 psi^(j 2^h) R mod q for an inverse job and the same
values as the stage twiddle copy for a forward job, so the N^-1 of the
inverse is folded into the pass-1 factors.

Inside the core, the twiddle unit frs_ntt_twiddle holds the two table
buffers in five read copies, each with its own product multiplier:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (twiddle)
     - Width
     - Meaning
   * - log_n
     - in
     - 5
     - logN of the running job, stable while a job runs
   * - tbl_*
     - in
     - 
     - table writes from setup, as above
   * - buf_q, buf_qinv
     - out
     - 72, 72
     - q and -q^-1 mod 2^36 of buffers 1 and 0 ({buffer 1, buffer 0})
   * - tw_req_valid, tw_req_buf, tw_req_exp
     - in
     - 1, 1, 18
     - stage twiddle request, exponent below 2^(LOG_N_MAX+1)
   * - tw_out_valid, tw_out
     - out
     - 1, 36
     - psi^e R mod q, exactly FRS_NTT_TW_LAT cycles after the request
   * - fac_req_valid, fac_req_buf, fac_req_exp
     - in
     - 1, 1, 72
     - four factor requests, exponent i in bits 18 i + 17 to 18 i
   * - fac_out_valid, fac_out
     - out
     - 1, 144
     - the four factors from the factor copies, FRS_NTT_TW_LAT cycles after
       the request

The twiddle unit masks every exponent to logN + 1 bits before the lookup. The
unload path frs_ntt_unload takes the words of a transformed batch in output
order from the buffer and writes them to the write engine:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (unload)
     - Width
     - Meaning
   * - ul_valid, ul_ready
     - in, out
     - 1
     - word handshake
   * - ul_word
     - in
     - 36 NUM_LANES
     - output index r of every lane, lane j in bits 36 j + 35 to 36 j
   * - ul_first, ul_last
     - in
     - 1, 1
     - first (r = 0) and last (r = n - 1) word of the batch
   * - ul_inverse, ul_pass, ul_log_n, ul_limb, ul_index, ul_wr_base
     - in
     - 1, 1, 5, 6, 8, 40
     - the batch command, held through the batch
   * - fac_*, buf_q, buf_qinv
     - 
     - 
     - to and from the twiddle unit
   * - wr_*
     - out
     - 
     - to the write engine, as above
   * - ul_idle
     - out
     - 1
     - no word or beat held

In pass 1 each word is multiplied, four coefficients a cycle, by its factors
(forward: lane j is column i2 = b NUM_LANES + j and r is k1, e = (2r + 1) i2;
inverse: lane j is k1 = b NUM_LANES + j and r is i2, e = -(2 k1 + 1) r), and
then goes through the double-buffered corner turn. In pass 2 each word is
split into NUM_LANES/4 beats of one segment.

Bound checkers
--------------

Every unit has a bound checker in ``rtl/sva``. Among their assertions are the
pass barrier (no pass-2 read command while a pass-1 write of the limb awaits
its response), the next-limb rule (no pass-1 write command before every
pass-2 read of the previous limb has returned), the job barrier (no read of a
job before the completion of the previous one), the table index below the
job's table size, the bank-conflict freedom of the lane buffer, the region
ownership (no load into a region that has not been unloaded) and the
corner-turn handshake.

frs_ntt_regs
------------

The register port runs the Forsterite-CRT transaction sequence with four
states: idle, write response, read decode and read response. The port is
closed while ``rst_n`` is low and in the cycle it rises, because a flip-flop
that follows ``rst_n`` gates the ready outputs. A write has its side effect
(job push, completion pop, abort pulse or staging update) in the cycle of
its handshake, and the response is registered in the same cycle. A read
registers its word address and selects the value in the decode cycle, the
cycle after ``arready``, and presents it in the cycle after that.

SUBMIT is refused whenever the job queue holds 8 jobs, even in a cycle in
which the sequencer takes the head. The four performance counters are plain
32-bit incrementers enabled by ``run_busy``, the R and W beats at the
``m_axi`` port and ``lane_busy``. ``irq`` is a flip-flop of IRQ_STATUS AND
IRQ_ENABLE.

frs_ntt_queue
-------------

The job queue and the completion queue are two ``frs_fifo`` instances of 8
entries, with the descriptor and completion layouts of ``frs_ntt_defs.vh``.
The head of each queue is read combinationally from the FIFO storage.

frs_ntt_seq
-----------

The sequencer is one state machine:

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - IDLE
     - pops the head job when the queue is not empty and captures its
       descriptor
   * - VAL_SIZE
     - logN, L and alignment checks, area sizes, batch counts of both passes
   * - VAL_END_LO, VAL_END_HI
     - area ends as 41-bit sums, low 20 bits first and the carry into the
       high bits in the next cycle
   * - VAL_CMP
     - every area begin compared with every area end, in 21-bit and 20-bit
       halves, and the ends compared with 2^40
   * - VAL_DECIDE
     - overlap of each pair, BAD_JOB or the check phase
   * - SETUP, CHECK
     - ``setup_start`` pulse, then wait for ``setup_done``
   * - BATCH
     - one batch command a handshake, limb, pass and index counters
   * - BARRIER
     - after the last pass-1 batch of a limb, waits for the pass barrier
   * - FINISH
     - after the last batch of the job, waits for every unit to be idle
   * - STOP
     - ``stop`` high until every unit is idle, then the completion
   * - DONE
     - the entry of an ended job waits for room in the completion queue

A BAD_JOB completion is therefore written in the sixth cycle after the pop,
with a cycle count of 7. The batch counters step through the indices of a pass
and flip the pass on the last one. The limb bases of the source and
destination are advanced by 8N on the last pass-2 batch, so the next limb's
pass-1 commands follow without a wait. Only the page number (bits 39:12) is
added, because a valid job has page-aligned bases and 8N is a whole number of
pages. The barrier and drain conditions must hold in two consecutive cycles of
the waiting state, which tolerates a unit whose idle output lags its last
handshake by a cycle.

The first error of a job is captured with its detail in the order R error
(INPUT_RANGE or BUS_ERROR, reported by the read engine), B error, ABORT and a
failed check phase. A failed check phase raises ``stop`` like any other error.
An ABORT is matched against the queue head in the cycle of the pop and against
the captured tag afterwards. Like any later error, an ABORT after the first
error of the job has no effect, and so has one that arrives once the job has
ended and its entry only waits for a completion slot (DONE).

The cycle count is loaded with 2 at the pop and incremented, saturating,
every cycle of the job, so the entry holds the number of cycles from the
pop to the completion write with both counted. This is the same number that
PERF_CYCLES gains for the job.

frs_ntt_top
-----------

The top instantiates the units and connects them by the interface tables
above. A flip-flop that follows ``rst_n`` opens the memory port in the first
cycle after reset is sampled high. Until then the valid and ready outputs on
``m_axi`` are forced low, and the ready and valid inputs are hidden from the
engines, so neither side sees a transfer. PERF_RD_BEATS and PERF_WR_BEATS
count the R and W handshakes at the port.

frs_ntt_dma_rd
--------------

The read engine has a single AR register shared by the two command sources.
Segment commands are taken into a two-entry queue whose ready depends on
registers only, and move to the AR register in order. The parameter command
is held in a splitter that cuts it into bursts of at most 16 beats, each
ending at or before the next 4 KiB boundary. It issues once the segment queue
is empty, and ``rd_cmd_ready`` is low while it is held, so bursts leave in
the order their commands were taken. One burst can be issued per cycle.

The window is counted in beats, from the cycle a burst enters the AR register
to the cycle its R beat is accepted. A burst is issued only while the count
stays at or below 256 beats. A tag is kept for each of up to 256/(NUM_LANES/4)
bursts in flight. Its limb and length, which are needed in the cycle of the
beat, go into a frs_fifo. Its parameter flag, region, word and phase go into a
ring in frs_ram_1r1w that is read with the beat, because the whole tag in
flip-flops would exceed the synthesis limit of 4,096 bits for a flop array at
4 lanes. The engine counts the beats of the head burst itself, so RLAST and
RID are not used. ``m_axi_rready`` is high from the second cycle after reset.

An R beat accepted in cycle t is handled as follows:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - ``q_limb`` is the limb of the head tag
   * - t + 1
     - beat captured, 18-bit halves of each word compared with ``q_value``
   * - t + 2
     - ``ld_valid`` or ``prm_valid`` with the beat
   * - t + 3
     - ``rd_err_valid`` if the beat failed

A beat with a SLVERR or DECERR response is reported as BUS_ERROR with that
response and is not range checked. A segment beat with any word that has a
bit of 63:36 set or a value of at least q is reported as INPUT_RANGE. A
parameter burst reports limb 0 and phase 0. Every failing beat gives its own
pulse. A failing beat is still delivered to the core or setup, because the
stop that follows discards whatever it started.

While ``stop`` is high, the parameter splitter and the segment queue are
cleared, both command readies are low, no burst enters the AR register (a
burst already presented stays valid until accepted), and R beats are accepted
and counted but not delivered or checked. ``rd_idle`` is high when no command
is held, the AR register is empty, no beat is in flight and the beat pipeline
is empty. A beat accepted while ``stop`` is high does not enter the beat
pipeline. From the third cycle of a stop on, ``rd_idle`` is therefore high
exactly when no burst is presented on AR and every beat of the issued bursts
has been accepted, so it rises in the cycle after the last R beat.

frs_ntt_dma_wr
--------------

The write engine holds beats in a 64-beat frs_ram_1r1w buffer at every build,
addressed by three pointers with a wrap bit: fill (next beat from the core),
issue (end of the last segment sent on AW) and read (next beat for W).
``wr_ready`` is high while the buffer has room. On ``wr_last`` the segment's
address, limb and phase enter a frs_fifo of complete segments.

A segment at the head of that FIFO enters the AW register while at most
128 - NUM_LANES/4 beats await their B response. The issue pointer moves past
the segment in the cycle ``m_axi_awvalid`` rises, and the W side reads the
buffer from that cycle on, so the first W beat of a burst is presented at
least one cycle after its AW. W beats go out back to back in AW order, and WLAST is
taken from the read pointer, because every burst is exactly one segment. Beats
awaiting B are counted from the AW register load to the B response, and a tag
FIFO of 128/(NUM_LANES/4) entries holds the limb and phase of each burst for
the error report. ``wr_err_valid`` follows a SLVERR or DECERR response by one
cycle and is not gated by ``stop``.

While ``stop`` is high, ``wr_ready`` is high and the beats taken are dropped,
the fill pointer returns to the issue pointer, and the segment FIFO is emptied
one entry a cycle, so segments without an AW, including a partly pushed one,
are discarded. Bursts already on AW send their W beats and collect their
responses. ``wr_idle`` is high when the buffer is empty, the segment FIFO is
empty, no AW or W is presented and no burst awaits its response.

The unit benches in ``dv/ntt/unit/dma`` run both engines against the memory
model of Forsterite-CRT at each NUM_LANES. Their window tests check that the
read engine reaches 256 beats in flight under a 400-cycle read latency and
that the write engine reaches 128 beats awaiting B under a 200-cycle response
latency.

frs_ntt_setup
-------------

frs_ntt_setup contains the check unit frs_ntt_setup_check, a constant RAM of
64 words and the table unit frs_ntt_setup_table. The check unit writes one
constant word per limb during the check phase, and the table unit reads the
word of each limb when it builds that limb's tables.

.. list-table::
   :header-rows: 1

   * - Constant word bits
     - Value
   * - 35:0
     - q
   * - 71:36
     - -q^-1 mod 2^36
   * - 107:72
     - R^2 mod q
   * - 143:108
     - psi R mod q
   * - 179:144
     - N^-1 = q - (q - 1)/N

Check phase
~~~~~~~~~~~

The parameter beats are stored as they arrive in a beat RAM of 32 words, and
q of both limbs of a beat is also written into 64 flops that serve the
registered ``q_value`` lookup. When the last beat has arrived, the limbs are
checked in waves of 16, one limb per slot. Checks 1 to 4 are evaluated as a
limb is loaded into its slot. A wave then runs in revolutions of 16 cycles, in
which every slot issues one operation in its own cycle:

.. list-table::
   :header-rows: 1

   * - Revolution
     - Operation of a slot
   * - 0 to 7
     - Newton step z <- z (2 + q z) mod 2^36 from z = -q on frs_mul36, two
       products a step, giving -q^-1 mod 2^36
   * - 8
     - psi R mod q as the Montgomery product of psi and R^2 mod q
   * - 9 to 8 + logN
     - Montgomery squaring, giving psi^N R mod q
   * - 9 + logN
     - order check and write of the constant word

R^2 mod q is computed in the first 72 cycles of a wave by doubling with a
conditional subtraction, one subtractor per slot, and R mod q is kept from
step 36. The order check compares psi^N R mod q with q - (R mod q), the
Montgomery form of -1. A limb that failed one of the first four checks, or a
slot past L, issues no Montgomery operation, because the multiplier requires
an odd q above 2 and operands below q. Its later checks are never reported.
The limbs leave the store pipeline in order, so the first failure seen is the
lowest failing limb with its lowest failing check. A wave takes
16 (10 + logN) + 13 cycles, so the check phase of 64 limbs at logN = 17 ends
about 1,800 cycles after the last parameter beat.

Table builds
~~~~~~~~~~~~

The table unit builds the limbs in order after a successful check phase. Each
build has two Montgomery multipliers. The side multiplier runs a fixed
program, each operation issued in order once both operands are valid:

1. R mod q and N^-1 R mod q.
2. The squarings psi^(2^k) R mod q for k = 1 to h + 4.
3. The seeds b^j R mod q for j < 16 of the LO table (b = psi) and of the HI
   tables (b = psi^(2^h)), interleaved with the squarings that they need.
4. The HI_FAC seeds, the HI seeds times N^-1 R mod q for an inverse job or
   times R mod q for a forward job. They overwrite the LO seeds, so they wait
   until the LO run has read those.

The chain multiplier computes 16 chains, one in each slot of a loop of 16
cycles (the 12 cycles of the multiplier and four registers). A run writes one
table. Its first pass multiplies the seeds by R mod q, and every later pass
multiplies the value of the slot by b^16, so entry 16 i + c leaves slot c in
pass i. The LO, HI_TW and HI_FAC runs follow each other without a gap once
their seeds are valid, and each entry is written as it leaves the multiplier.
The two CONST entries are written first. ``tbl_ready`` follows the last write
by one cycle.

The side program of a limb runs while its buffer is still held by the core,
so a build ends 16 cycles plus one cycle a table entry after the release of
its buffer (146 cycles at logN = 10 and 1,554 at logN = 17). When the buffer
is already free, the program adds about 70 cycles.

Stop
~~~~

While ``stop`` is high both units return to idle, the parameter command is
withdrawn, beats are ignored, and no table write or ``tbl_ready`` is made.

Each of the four multipliers of the unit has a live line beside it, a shift
register as long as the multiplier's latency that marks the operations of the
running job: the Newton multiplier (3 cycles) and the Montgomery multiplier
(12 cycles, ``FRS_MONT_LAT``) of the check unit, and the side and chain
multipliers of the table unit. An operation enters the line when it is
issued, and ``stop`` clears every line. A result is written into a slot, the
value file or a table only when its bit leaves the line set, so the results
of a stopped job are dropped even though they still leave the multipliers
for up to 12 cycles. ``setup_idle`` requires every line to be empty as well
as both state machines to be idle. It rises in the cycle after the first
stop cycle, and from then on nothing of the stopped job can reach the next
one.

A new job may therefore start in any cycle in which ``setup_idle`` is high
and ``stop`` is low. The setup checker asserts this rule
(``a_start_idle``), and the checkers of the check and table units assert
that a live result is always a result of its multiplier and that a result
is dropped only within the multiplier's latency after a stop cycle. The
sequencer still passes through six states after ``stop`` falls before it
raises ``setup_start``, but the unit does not depend on that spacing. The
unit bench tests the shortest spacing with a restart after a stop in every
phase of both units (Verification, Restart of the setup unit).

frs_ntt_core
------------

The core holds a 4-entry batch queue and a lane buffer of three regions. A
batch command takes the next region in turn when that region is free, and the
region then passes through the load, the transform and the unload in that
order. The load of one batch, the transform of the batch before it and the
unload of the one before that run at the same time, on different regions, so
batches of both passes and of successive limbs follow each other without a
drain. A region becomes free in the cycle after the unload has read its last
word.

A region holds 2^WORD_W words of NUM_LANES residues, lane j in bits 36 j + 35
to 36 j, and is split into two banks of frs_ram_1r1w. Word w is placed in
bank parity(w) at address w >> 1. The two operands of a butterfly differ in
exactly one address bit, so they always lie in different banks, and every
bank sees at most one read and one write a cycle. The load writes and the
unload reads one whole word a cycle.

Load
~~~~

frs_ntt_load issues the n segment reads of a batch in row order and assembles
the NUM_LANES/4 beats of each segment (bits 35:0 of every 64-bit word) into
one word. The beats of one segment must arrive in order and must not be
interleaved with another segment. An inverse batch is written to word
bitrev(r) for row r, because the inverse transform takes its input in
bit-reversed order. A forward batch is written to word r.

Transform
~~~~~~~~~

frs_ntt_xform runs the log2(n) stages of a batch, n/2 butterflies a stage,
one butterfly a cycle on all lanes. Stages are indexed s = 0 to log2(n) - 1
with half-span t = n 2^-(s+1). Butterfly c of stage s uses the words c with a
0 and with a 1 inserted at bit log2(t), and block i = c >> log2(t).

.. list-table::
   :header-rows: 1

   * - Direction
     - Butterfly
     - Stage order
     - Exponent of psi
   * - forward
     - Cooley-Tukey, (u + w v, u - w v)
     - s = 0 first
     - 2^(logN-1-s) (2 bitrev_s(i) + g)
   * - inverse
     - Gentleman-Sande, (u + v, (u - v) w)
     - s = log2(n) - 1 first
     - -2^(logN-1-s) (2 bitrev_s(i) + g) mod 2N

g is 1 for the negacyclic passes (forward pass 1 and inverse pass 2) and 0
for the cyclic ones. The forward transform leaves output index k in word
bitrev(k), and the inverse transform leaves output index r in word r.

The butterfly pipeline is counted in cycles after the issue of a butterfly:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - issue, operand addresses, block index
   * - 2
     - stage twiddle request
   * - 13
     - operand read
   * - 14
     - operands into the lane
   * - 15, 16
     - sum and difference (inverse)
   * - 17
     - twiddle and operand into frs_mont_mul
   * - 29, 30
     - sum and difference (forward)
   * - 31
     - write of both results

Every modular sum and difference (frs_ntt_addsub) is split at bit 19 over
two cycles, because synthesis builds ripple-carry adders. The stage twiddle,
q and -q^-1 reach the multipliers through nets marked keep, so that synthesis
keeps one input register a lane instead of one register driving all lanes.

A word written in cycle 31 can be read from cycle 32, so a butterfly may
depend on one issued at least 19 cycles earlier. Butterfly c of a stage reads
words that butterfly c + t of the previous forward stage, or c + t/2 of the
previous inverse stage, has written, and it is issued only when that
butterfly is at least 19 cycles old. The stages of a batch of n = 128 or
more therefore follow each other without a gap, and only batches of n = 64
and n = 32 wait between their stages.

A batch starts once its region is loaded and table buffer limb mod 2 is
ready, and it may start while the previous batch is still in the pipeline.

Unload
~~~~~~

The unload reads the words of a batch in output order r = 0 to n - 1 (word
bitrev(r) for a forward batch) into a 4-entry queue and presents them on
ul_*. The batch fields stay fixed from the first word to the acceptance of
the last one, and the next batch is read only after that.

Table buffers and stop
~~~~~~~~~~~~~~~~~~~~~~

A table buffer is valid from its tbl_ready to the core's release, which is
pulsed one cycle after the last butterfly of the last pass-2 batch of the
limb is written. While stop is high the core empties both queues, clears
every region, the transform pipeline and both buffer valid bits, drops ld_*
beats and issues no request. No release is pulsed for an abandoned limb, so
setup treats both buffers as released when the next job starts.

core_idle is high when the batch queue is empty, no region is in use, the
transform pipeline is empty, no word is queued for the unload path and
frs_ntt_unload is idle.

frs_ntt_twiddle
---------------

Each of the five read copies holds T_lo and T_hi of both table buffers in
two frs_ram_1r1w arrays, with the buffer in the top address bit. T_lo has
2^LO_W entries a buffer and T_hi 2^HI_W, where LO_W = ceil((LOG_N_MAX + 1)/2)
and HI_W = LOG_N_MAX + 1 - LO_W, which is 512 and 512 at the default build. A
table write is registered once and then written to every T_lo for kind LO, to
the T_hi of the stage twiddle copy for HI_TW and to the T_hi of the four
factor copies for HI_FAC. The constants of kind CONST are kept in registers,
which drive ``buf_q`` and ``buf_qinv`` directly.

A lookup takes exactly ``FRS_NTT_TW_LAT`` cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - the exponent is masked to logN + 1 bits and split at h =
       ceil((logN + 1)/2) into the T_hi and T_lo indices, which are registered
   * - 1
     - both arrays are read
   * - 2
     - the frs_mont_mul of the copy takes T_hi as a, T_lo as b and the q of
       the requested buffer. It forms m q over one more stage than the
       butterflies' multipliers (``MQ_SPLIT``), because the q of a buffer
       comes through a multiplexer and that path was the latest of the
       default build
   * - 15
     - the Montgomery product is on ``tw_out`` or ``fac_out``

The mask and the split are taken from ``log_n`` in the request cycle, so
``log_n`` must hold the running job's logN while requests are made. Table
writes reach the arrays one cycle after ``tbl_we``, and a request must
therefore come at least one cycle after the write of the entry it reads,
which the ready handshake of setup gives. ``tbl_ready``, ``tbl_ready_buf``,
``tbl_release`` and ``tbl_release_buf`` are inputs of the unit only for its
bound checker, which tracks the readiness of each buffer and requires every
request to name a ready one. The checker also requires every T_lo and T_hi
index to be below the job's table size and each output to follow its
request by exactly ``FRS_NTT_TW_LAT`` cycles.

frs_ntt_unload
--------------

Pass 2 splits each word into NUM_LANES/4 beats of one segment, lowest lanes
first, at one beat a cycle. The segment address is ``wr_base + 8 (r N/n + b
NUM_LANES)``, formed as the bitwise OR of the shifted row and the batch
column, because the column is below N/n. A pass-2 word is held off until no
pass-1 tile remains in the unit.

Pass 1 takes a word in NUM_LANES/4 cycles and issues one group of four lanes
a cycle. A group sends its four exponents to the factor port and enters a
wait line of ``FRS_NTT_TW_LAT`` stages, so its coefficients reach the four
frs_mont_mul multipliers together with their factors. Each lane keeps its
exponent in an 18-bit accumulator. The forward exponent (2r + 1) i2 starts at
i2 and grows by 2 i2 a word, and the inverse exponent -(2 k1 + 1) r starts at
0 and grows by the bitwise complement of 2 k1, which equals -(2 k1 + 1)
modulo 2^18. The twiddle unit reduces the sum modulo 2N.

The corner turn stores element (row r, lane j) of a tile in bank (r + j)
mod 4 of four frs_ram_1r1w banks, so the four products of a group and the
four rows of a pass-1 beat each touch every bank once. The tile slot of a
product is part of the address. A slot is taken by the first group of a tile
and freed by the read of its last beat, and a slot is read only after the
last product of its tile has been written. Segments leave in lane order, each
at ``wr_base + 8 ((b NUM_LANES + j) n + t NUM_LANES)``.

The last product of a tile is written 27 cycles after its last factor
request, so two slots would leave the fill waiting for most of a tile at 4
and 8 lanes. The corner turn therefore has 2 + ceil(29/T) slots, where T =
NUM_LANES^2/4 is the fill and drain time of a tile in cycles, which keeps
the unload at one beat a cycle while the write engine takes one:

.. list-table::
   :header-rows: 1

   * - NUM_LANES
     - T (cycles)
     - Slots
     - Corner turn (bits)
   * - 4
     - 4
     - 10
     - 5,760
   * - 8
     - 16
     - 4
     - 9,216
   * - 16
     - 64
     - 3
     - 27,648

Both passes end in one beat stage, where a tile read returns and the address
is added to ``wr_base``, and a 4-entry frs_fifo. A beat enters the stage only
when the FIFO has room for it and for the beat already in the stage, so the
FIFO never refuses a beat and ``wr_*`` are held while ``wr_ready`` is low.

While ``stop`` is high, ``ul_ready`` is high and every word offered is
dropped. The cycle after ``stop`` is first sampled the unit holds no word,
product or beat, and ``ul_idle`` is high. A segment can therefore end without
its last beat, and the write engine discards such a segment.
