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
is empty.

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
