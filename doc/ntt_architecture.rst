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
     - setup holds no state of a job (no read outstanding, no table build)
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
   * - 12
     - operand read
   * - 13
     - operands into the lane
   * - 14, 15
     - sum and difference (inverse)
   * - 16
     - twiddle and operand into frs_mont_mul
   * - 28, 29
     - sum and difference (forward)
   * - 30
     - write of both results

Every modular sum and difference is split at bit 19 over two cycles, because
synthesis builds ripple-carry adders.

A word written in cycle 30 can be read from cycle 31, so a butterfly may
depend on one issued at least 18 cycles earlier. Butterfly c of a stage reads
words that butterfly c + t of the previous forward stage, or c + t/2 of the
previous inverse stage, has written, and it is issued only when that
butterfly is at least 18 cycles old. The stages of a batch of n = 128 or
more therefore follow each other without a gap, a batch of n = 64 waits 3
cycles in all between its stages, and a batch of n = 32 waits 27.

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
