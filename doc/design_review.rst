Design review
=============

The architecture was reviewed twice before and during the RTL work, from the
requirements and the plan alone. Each reviewer worked concrete cases through
the plan and reported only faults that could be shown with a failing case.
Every case below held against the plan it was found in, and the plan or this
specification was changed. The last column names the test or run that covers
the case, or says that it is not built yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 27 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A PDSCH with DMRS in symbols 2, 7 and 11 and class AVERAGE needed all
       three estimates at once in two buffers and hung. A PDCCH job queued
       behind a PDSCH job of the same slot held a buffer the same way.
     - high
     - Causal time rule with a running mean, three data estimate buffers and
       a PBCH buffer, buffers allocated in read-out order.
     - ``chest_dead_avg``, ``chest_dead_int``, ``top_latency_dmrs3_average``, ``top_pdcch_pdsch_hold``,
       and ``chest_pbch_pdsch`` and ``top_ssb_pdsch`` for an SSB job, whose
       PBCH estimates take only the PBCH buffer
   * - R2
     - A PDSCH with K0 = 0 is pushed after its PDCCH is decoded, which is
       after ``T``. It was rejected as late and its symbols were never
       captured.
     - high
     - A capture mask on PDCCH descriptors holds the bank to a deadline, and
       a PDSCH with the same ``T`` joins until then.
     - ``seq_late_pdsch``, ``top_late_pdsch``
   * - R3
     - ``D`` froze during DRX sleep and dispatch ignored it. A 5 ppm clock
       error moved the timing by 98 samples over a 2.56 s sleep and later
       slots lost their bank.
     - high
     - Every job time uses ``T + D``. An always-clocked drift accumulator
       applies the SCO estimate every sample, also in sleep.
     - ``top_drx_drift`` (``D`` moved across a DRX sleep at a large
       offset, bit-exact), ``seq_drx_drift`` (unit level), and
       ``top_track_drift_gap`` (drift accumulator alone, block awake), a
       known failure on its BER from the drift inside a slot (see
       :doc:`known_issues`)
   * - R4
     - Loop updates landed at times set by decoder back-pressure, so later
       front-end and FFT output depended on ``axis_tready``.
     - medium
     - Measurements of slot ``n`` take effect at the start of slot
       ``n + 2``. The old value is held when one is missing. The estimation
       measurement stage never waits on equalization.
     - ``top_track_sco_only``, ``top_track_timing_dmrs`` and
       ``top_track_cfo_ramp``, each with its ``_random`` run
       (``top_track_cfo_ramp`` is a known failure on its BER, with every
       beat bit-exact)
   * - R5
     - A window advance of 18 puts a 0.44 rad step between type 1 DMRS REs,
       and real filter coefficients average rotated values.
     - medium
     - LS values are rotated by the known delay before the filter and the
       rotation is restored after it. The delay is ``A``, because the timing
       loop aims the first path at the start of the useful part. Every
       Wiener set allows 8 samples of timing offset on either side.
     - ``chest_leak18``, ``chest_leak36``, ``top_pdsch_carrier_window``,
       ``top_accuracy_window``, ``top_timing_dmrs`` (``TIMING`` -6), and
       ``top_wiener_*`` against the linear set
   * - R6
     - In an SSB-only schedule the front end went idle and the input buffer
       slept while a symbol was still to be read.
     - high
     - The input buffer stays awake while the front end runs or any FFT
       request needs it.
     - gating rule in ``make formal`` (``a_gate_buf``), RAM sleep rules
       (``a_gate_ram_sleep``, ``a_gate_ctx_ram_sleep``), ``seq_drx_ram_sleep``,
       ``top_ssb_pbch_gating`` (an SSB-only schedule with ``GATE_CFG.GATING``
       set, bit-exact, which found that snp_sss grid reads did not open the
       grid gate) and ``top_drx_ssb_only`` (the same with DRX sleep)
   * - R7
     - A soft reset while the decoder held ``axis_tready`` low dropped or
       changed the presented beat.
     - high
     - The output register and packet state are outside the soft reset. The
       held beat completes, then closing beats follow.
     - ``eq_srst``, ``top_soft_reset``
   * - R8
     - An APB access during DRX sleep met an unclocked register file.
     - high
     - The APB front end is always clocked. ``apb_psel`` opens the register
       file and sequencer gates, and ``apb_pready`` waits for their clocks.
     - ``seq_drx_apb`` (accesses in sleep, around the entry cycle and
       while waking), ``a_ready_clocked``, ``a_ready_clocks_run``,
       ``a_gate_core``, and at the top
       level ``top_drx_apb`` (accesses across the fall and the wake) and
       ``top_drx_soft_reset`` and ``top_drx_hardware_reset`` (an access in
       the first cycle after each reset in sleep)
   * - R9
     - Two cells on one PSS root 300 samples apart: a candidate was replaced
       while its grid slots were still being written.
     - medium
     - Generation numbers on candidates, requests and SSS work. A
       replacement waits until the old candidate's burst is read.
     - ``pss_two_cells``, ``pss_lock``, ``sss_stale``, ``seq_search_held``
       (no request of a candidate while snp_sss reads it), and at the top
       level ``top_search_two_cells``, which finds both cells bit-exact
   * - R10
     - A six-word push broken by ``PSLVERR`` or a soft reset had no framing.
     - medium
     - Staging registers and an atomic ``PUSH``, cleared by the soft reset.
     - ``seq_push_checks``, ``seq_soft_reset``, ``top_push_errors``
   * - R11
     - Reading out one whole job at a time delayed PDSCH symbol 2 by about
       19,000 cycles behind an SSB job.
     - high
     - Slots are read out symbol by symbol and job by job, with the job tag
       in ``axis_tid`` and ``axis_tlast`` per job.
     - ``eq_pdcch``, ``top_pdcch_pdsch_hold`` for PDCCH and PDSCH jobs,
       ``eq_pbch`` and ``top_ssb_pdsch`` (latency checked with the decoder
       stalling one cycle in four) for an SSB job ahead of a PDSCH job
   * - R12
     - DMRS in symbols 2, 7 and 11 with INTERPOLATE: symbol 3 waited for the
       later DMRS and finished about 26,000 cycles after its last sample.
     - high
     - Causal time rule. Symbols before the first DMRS symbol wait, and the
       known-issues list names that case.
     - ``top_latency_dmrs3_average``, ``top_latency_dmrs3_interpolate``
   * - R13
     - The PSS correlator was sized without the five frequency hypotheses and
       was clocked only on sample cycles.
     - high
     - Segment sums shared across hypotheses, then one rotation per
       hypothesis, clocked every cycle from a decimated-sample FIFO.
     - ``pss_full_load``, bit-exact against the model at strobes every
       8 cycles, FIFO high-water mark 1 of 4
   * - R14
     - The SSS metrics of four candidates had no storage.
     - medium
     - One 4096 x 16 metric RAM, asleep outside search.
     - ``sss_accum``, ``sss_accum_seed2``, ``sss_accum_model`` (four
       candidates over four bursts)
   * - R15
     - With one antenna at a time in the FFT, each input word was read twice
       and each RE written twice.
     - low
     - Antennas interleaved sample by sample in the pipeline, bins leave in
       pairs.
     - ``fft_antennas``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 27 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - Two ports of one CDM group were despread before the window delay was
       removed. With ``A = 18`` the OCC pair two subcarriers apart differs by
       0.44 rad, so each port's estimate took in the other at about -13 dB.
       The accuracy target compares against the same algorithm in double
       precision and would not show it.
     - high
     - Rotate the raw LS values by the known delay before despreading and
       restore the rotation after the filter.
     - ``chest_leak18``, ``chest_leak36``, ``chest_model_leak18``
   * - S2
     - The NR transmitter restarts the carrier phase at every symbol, so at
       2,140 MHz each symbol arrives 30 degrees on from the last. Estimates
       did not fit the data symbols, and the PSS-to-SSS phase read as a CFO
       error of 7.8 % of a subcarrier.
     - high
     - ``CARRIER_INC`` gives the carrier frequency, and snp_grid rotates
       every symbol by its known phase together with the gain compensation.
       Search uses the same phase. The stimulus includes the upconversion
       phase.
     - ``grid_rotation``, ``top_pdsch_carrier_window``
   * - S3
     - The capture deadline released a bank that an accepted late PDSCH was
       still reading.
     - high
     - The deadline ends only the acceptance of new jobs. The bank is
       released when the deadline has passed, every accepted job has
       finished and no FFT write to it is outstanding.
     - ``top_late_pdsch``, whose PDSCH runs past the deadline
   * - S4
     - A soft reset closed one packet although jobs of two tags had open
       packets, so a later job with the other tag was appended to the
       abandoned packet.
     - high
     - Open-packet state per tag outside the soft reset, one closing beat for
       every open tag in ascending order, busy until the last is accepted.
     - ``eq_srst``, ``top_soft_reset``
   * - S5
     - With slot boundaries defined as times congruent to the origin plus
       ``D``, a ``D`` step of +1 at a boundary made a second boundary one
       sample later.
     - medium
     - Boundaries step from nominal slot starts, one per nominal slot, and
       a committed ``D`` first places the next boundary.
     - ``seq_boundaries``
   * - S6
     - The K0 = 0 PDSCH has a lower ``T`` than the next slot's PDCCH job
       already queued, and its dispatch time has passed, so the order and
       lateness checks rejected it.
     - high
     - A PDSCH that matches an open capture bypasses the queue, the order
       check and the lateness check, and joins that slot directly.
     - ``seq_late_pdsch``, ``top_late_pdsch``
