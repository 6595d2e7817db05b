Design review
=============

The architecture was reviewed three times before and during the RTL work, from the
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
       ``top_track_drift_gap`` (drift accumulator alone, block awake)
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

Review of the second design
---------------------------

The power, cell-search and timing-reference parts of the plan were designed
a second time after the first build measured 257 mW against 20 mW and 74 %
against the 90 % search target. One reviewer worked cases through the
revised plan. The rows after P8 are faults that the tests of the second
build found. Case P2, an NCO reload inside a candidate's SSB span, has left
the table, because a search of the third design never loads the NCO (case
Q7).

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 27 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - A sample-clock offset of 15 ppm moves an SSB by 0.58 decimated
       samples per 20 ms period. Power summed at a fixed listed timing falls
       by about 5 dB in the second period and to the noise by the third, and
       the SSB comes back as a new single-period peak that never qualifies.
     - high
     - Each entry of the 32-entry track list takes the largest power of its
       root within two samples of its timing and moves there, and a new peak
       within two samples merges into the entry.
     - ``pss_drift``, ``top_search_sco_15``, ``top_search_sco_50``
   * - P3
     - A soft reset while snp_chest waits for a symbol never reaches its
       copy, so buffer ownership survives while snp_eq clears, and the next
       job hangs. A loop update due at a boundary in DRX sleep is lost.
     - high
     - Every gate is open from one to four cycles after the request, and
       each unit's copy is high two and three cycles after it. A boundary
       commit opens the register file and loop gates in its cycle, also in
       sleep.
     - Proofs ``a_srst_delivered``, ``a_srst_only_in_window``,
       ``a_srst_gates_around`` (three cycles) and ``a_gate_commit_loops``,
       ``top_soft_reset_gated_*``, ``top_soft_reset_gated_dmrs3``,
       ``top_drx_soft_reset_dmrs3``, ``top_drx_ssb_loop``,
       ``a_gate_report_loops``, ``seq_drx_loop_held``,
       ``top_drx_loop_step_sleep``, ``top_drx_trk_sleep``
   * - P4
     - Loop state without reset (DC estimate, IQ and AGC estimators,
       integrators, running maxima) starts from X, so every LLR is X and the
       gain word is unknown after reset.
     - medium
     - Feedback-path registers are reset, and only feed-forward pipeline and
       storage registers go without reset (:doc:`microarch`, Resets).
     - Every RTL test starts from random register values, ``make gl-reset``
   * - P5
     - The grid ramp from the wrapped accumulator fraction: 0.80 at the
       boundary plus 0.22 samples of drift to symbol 8 wraps to 0.02 and
       leaves 105 degrees at the band edge. The DMRS slope measured after
       the ramp is a residual, so reporting it as the rate makes the applied
       rate alternate.
     - medium
     - The ramp is the accumulator after the window's first sample plus the
       move at the slot's own boundary, unwrapped in 22 bits of 2^-16
       samples, and snp_trk adds back the ramp at the middle of the DMRS
       symbols, so the rate integrates the residual.
     - ``grid_ramp``, ``trk_sco_ramp``, ``top_track_drift_gap``
   * - P6
     - One 2048 x 64 input buffer costs about 2.1 mW per slot, over its row
       of 2.0 mW.
     - low
     - Two 1024 x 64 macros, only the addressed one enabled.
     - ``fft_macro``, ``make power`` row of the input buffer
   * - P7
     - The SDF feedback lines as shift registers clock about 38,800 flops on
       every cycle of a transform.
     - low
     - Every line is an array of gated words with pointers.
     - ``fft_*``, ``make power`` row of snp_fft
   * - P8
     - Read literally, the gating invariant fails on a stalled stage or a
       FIFO word behind a closed gate, so a proof written from it fails on
       correct RTL.
     - low
     - Valid data means items in flight and pending requests, not contents
       held in a buffer.
     - The seq harness gate proofs ``a_gate_fe`` to ``a_gate_trk`` and
       ``a_gate_core``, the ``grid_read``, ``rs_gold`` and ``trk``
       harnesses
   * - T1
     - The DC offset of the transceiver enters ahead of its gain. A gain
       step of ``d`` steps left (2^(d/4) - 1) times the offset on subcarrier
       0 for about 2^DC_SHIFT samples, which gave 7 wrong signs of 23,328
       with QPSK and 41 of 44,928 with 16QAM in the front-end DRX scene.
     - medium
     - snp_fe scales its DC estimates by the gain step at its landing.
     - ``fe_dc_gain_step``, ``top_drx_fe_loops_16qam``,
       ``top_drx_fe_loops_64qam``
   * - T2
     - An AGC step in mid-slot with 64QAM at 30 dB.
     - none found
     - None needed. The step gives no wrong sign and -32.66 dB EVM, against
       none and -32.67 dB for the same slot without it.
     - ``top_agc_step_64qam``, ``top_agc_step_64qam_flat`` and their
       ``_evm`` forms
   * - T3
     - Sample-clock drift inside a slot: at 50 ppm symbols 8 to 10 were 0.22
       samples off the estimate of symbol 2, and 1,213 of 259,200 LLR signs
       were wrong.
     - high
     - The per-symbol delay ramp of P5.
     - ``top_track_drift_gap`` (212 wrong signs, limit 1e-3), ``grid_ramp``,
       ``top_drx_drift``
   * - T4
     - No must-pass test ran the frequency loop.
     - medium
     - Pull-in and mid-run step scenes with the LLR error rate checked after
       pull-in.
     - ``top_track_freq_pull``, ``top_track_freq_step``
   * - T5
     - The hardware reset from the synchronizer reached the enables of the
       snp_fe gates that open in reset, one unbuffered net with about a
       thousand loads (-298 ns at full-size synthesis).
     - medium
     - Each part of snp_fe opens its reset-time gates from a registered
       flag of its own and resets its loop state from a registered copy of
       the reset.
     - ``fe_reset``, ``top_hardware_reset_gating``, ``a_reset_open_once``,
       ``a_copy_follows_reset``, ``make synth``
   * - T6
     - snp_trk was clocked for the whole job slot, 14.5 mW of the full
       slot, and a boundary in DRX sleep did not clock it, so its boundary
       samples of the frequency estimates stood still while the model
       advanced them.
     - medium
     - The snp_trk gate opens per measurement, at its slot close and at
       every boundary, also in sleep. The close engine has its own gate.
     - ``trk`` harness (``a_trk_idle_work``, ``a_trk_gate_unit``,
       ``a_trk_gate_close``), ``top_drx_trk_sleep``, ``top_power_full``
   * - T7
     - snp_pss was clocked on every sample by the front end's PSS stream,
       also outside a search, 6.3 mW of the full slot.
     - medium
     - Its filter line, correlation window and working registers load
       through gates of their own, which stay closed outside a search.
     - ``pss_*``, ``top_search_*``, ``top_power_full``
   * - T8
     - An SSB-only schedule stayed awake until the boundary of slot n + 2
       to apply the loop update of slot n, 2.18 ms per 20 ms against 1 ms.
     - medium
     - The drain starts once the last job has left and the units are
       idle, and the loop update waits in snp_seq for its boundary, which
       runs in sleep.
     - ``top_ssb_awake_time``, ``seq_drx_loop_held``
   * - T9
     - Under DRX the snp_fe DC loop ran only for the 1,100-sample wake leads
       between jobs, against its time constant of 8,192 samples, which gave
       23 and 51 wrong signs in the 16QAM and 64QAM front-end DRX scenes.
     - medium
     - The DC loop starts with a shift of 6 that grows by one each time the
       count of samples taken doubles, up to ``DC_SHIFT``, and the count is
       kept across sleeps (:doc:`fe`).
     - ``fe_dc_acquire``, ``top_drx_fe_loops_16qam``,
       ``top_drx_fe_loops_64qam``

Review of the third design
--------------------------

The cell search and the power plan were designed a third time after the
second build measured 72.5 % against the 90 % search target and 66 mW
against 20 mW. One reviewer worked cases through the revised plan.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 27 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - Burst 2 of a candidate ranks a wrong identity first, and the PBCH
       DMRS hypotheses and both CFO phases are formed under it. The true
       identity leads in bursts 3 and 4 with no PBCH sums and no phase kept
       from burst 2.
     - high
     - Complex PSS-compensated SSS sums per identity and shift, summed
       coherently over the candidate's bursts. PBCH hypotheses are tested
       for the four leading identities of each burst and kept by identity.
       The early end needs a PBCH lead too.
     - ``sss_q1``, ``sss_lead_pbch``, ``model_search_sequences``,
       ``top_search_first_burst``
   * - Q2
     - An SSB whose PSS starts 700 samples before a period end takes the
       next period's phase origin for its last windows, or writes slots
       that a new candidate owns.
     - high
     - A candidate's generation, timing, frozen CFO and phase origin are
       latched for all four windows of a burst. Replacement waits for that
       burst, and each reserved slot keeps its generation.
     - ``top_search_straddle_kept``, ``top_search_straddle_replaced``
   * - Q3
     - A CFO of 1.5 spacings is derotated one spacing apart in two bursts
       after a merge, so the true cell falls in different SSS shift rows
       and the sums split.
     - high
     - A candidate's CFO is frozen at selection, and merges never change
       it.
     - ``pss_model_all``, ``pss_shared_root``, ``top_search_cfo_0_5``,
       ``top_search_cfo_1_5``, ``top_search_cfo_2_5``
   * - Q4
     - Two cells on one root 3 decimated samples apart and 6 dB apart. The
       weaker entry's window covers the stronger cell's skirt, and two
       candidates duplicate the stronger cell.
     - medium
     - Entry windows stay three positions clear of same-root neighbours,
       entries within two positions join, and eviction takes single-period
       entries first.
     - ``pss_shared_root``, ``top_search_shared_root``, and
       ``top_search_shared_root_ids`` (known failure, :doc:`known_issues`)
   * - Q5
     - Only the data path had a fixed-point share, so nothing bounded the
       search datapaths, snp_grid or the NCO, and FFT saturation was never
       counted on an SSB-only symbol or across an AGC step.
     - medium
     - Shares for every unit, a search point from a fixed subset of
       trials, and saturation counted on those symbols.
     - Not built. The fixed-point study of the model does not exist yet
       (:doc:`known_issues`).
   * - Q6
     - Search windows served in arrival order ahead of a DMRS symbol delay
       it by up to 4,600 cycles.
     - medium
     - snp_fft keeps data and search requests in separate queues and starts
       data first.
     - ``fft_search8``, ``fft_search10``, ``top_latency_*``
   * - Q7
     - Reserved search slots in both banks reject every slot job, and an
       NCO_INC commit inside a burst leaves a phase step in it.
     - medium
     - The 16 search slots are packed into one bank. An NCO_INC commit
       waits while a search burst is in flight, and a search never loads
       the NCO.
     - ``grid_search``, ``top_search_ssb_bank``, ``top_search_nco_hold``,
       and the NCO check of every ``top_search_*`` test
   * - Q8
     - Rule 11 read literally lets the FFT or snp_chest slow down, and a
       DMRS symbol at half rate takes about 6,300 cycles.
     - medium
     - The FFT stays at one sample per cycle, snp_chest at no less than
       one estimate per 2 cycles and snp_eq at no less than one RE per 4
       cycles on data symbols.
     - ``top_latency_*`` with the decoder stalling one cycle in four

Faults found in the built design
--------------------------------

The cases below were worked against the interface specification after the
third design was built. Each held against the RTL. The RTL, the model, the
flow or a checker was changed for every case with a fix, and a case marked
None yet is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 27 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T10
     - An SSB job in symbols 2 to 5 beside a PDSCH whose only DMRS symbol
       is 4, 5 or 9. The estimate stage took LS pages in written order, a
       PBCH page waited at the head for the PBCH buffer that only snp_eq
       frees, and snp_eq waited for the PDSCH page behind it. Both jobs
       hung and both banks stayed taken.
     - high
     - The LS pages form a pool, and the estimate stage takes the oldest
       page that can start (complete, no older page of its job queued, a
       free buffer of its kind).
     - ``top_ssb_pdsch_dmrs9``, ``_dmrs9_pdsch_first``, ``_dmrs4``,
       ``_dmrs5``
   * - T11
     - A double-symbol pair whose second symbol is measured after a PBCH
       symbol was estimated before it was complete, with a noise variance of
       zero (SINR field 30.1 dB against 14 dB). Overlapping pairs (DMRS_POS
       bits 2 and 3) were accepted and put the page count out of step, so a
       later slot never sent a beat.
     - high
     - A pair is estimated only after its second symbol. A push with
       overlapping double-symbol pairs is refused with ``PUSH_MALFORMED``.
     - ``top_ssb_pdsch_double_sinr``, ``top_pdsch_double_overlap``,
       ``top_push_errors``
   * - T12
     - A late PDSCH pushed 300 samples into the next slot, whose only DMRS
       symbol is 13. The measurement scanner picked the oldest pending DMRS
       symbol whether or not it was written, and the late join counted as
       newer than the next slot. Its first symbol finished 76,753 cycles
       after the push, and the job of slot 3 was rejected with no bank.
     - high
     - The scanner picks written symbols only. A late join takes the slot
       age its bank last gave.
     - ``top_late_pdsch_next_dmrs``, ``_two_layers``
   * - T13
     - SSB jobs at ``WINDOW`` 18 and 36. The phase slope of the window
       advance reached the SSS correlation and the PBCH DMRS sums, so the
       record named a wrong hypothesis and its SINR fell from 187 to 53 and
       14. A search at ``WINDOW`` 36 named wrong SSB indices.
     - high
     - snp_sss turns every PSS, SSS and PBCH DMRS read back by the advance
       of its job or burst, in the RTL and the model.
     - ``top_ssb_window``, ``top_search_window``
   * - T14
     - Two register reads in DRX sleep, the second ending one cycle before
       the strobe of a boundary. The head compares of snp_seq were
       registered on the core clock, which the access opened across the
       boundary, and the head job was rejected as late 6,900 samples early.
     - high
     - The head decision is taken only between two core clock edges, and a
       pop restarts the core clock tail.
     - ``top_drx_boundary_reads``, ``a_seq_pop_core``,
       ``a_gate_core_after_pop``
   * - T15
     - A one-RB PDSCH with DMRS type 2 has two LS positions and no interior
       residual, so its noise variance was zero and the SINR field
       saturated at 65,535.
     - high
     - With two LS positions the residual is the difference of the two,
       weighted by 3/4, in the RTL and the model.
     - ``top_pdsch_one_rb_type2``, ``_two_layers``, ``chest_noise_one_rb``,
       ``chest_model_noise_one_rb``
   * - T16
     - ``ORIGIN + TIMING`` below zero. The first boundary was compared
       unsigned and read as about 2^64, so no boundary came and the queued
       jobs were neither dispatched nor rejected.
     - high
     - Every sample time is compared signed.
     - ``top_negative_boundary``, ``_origin``
   * - T17
     - ``TIMING`` moved 300 to 547 samples earlier at a boundary. A
       one-sample symbol 13 overwrote the record of symbol 12, so the job
       hung, and a short symbol 13 took its FFT input shift from the samples
       before the boundary (EVM -19.6 dB).
     - high
     - A symbol cut short by the boundary is measured over its own 548
       samples in a second snp_fe measurement, in the RTL and the model.
     - ``top_timing_step_early_547``, ``_546``, ``_545``, ``_530``,
       ``_300``, ``top_timing_step_late_475``, ``fe_short_last``
   * - T18
     - A PDSCH from symbol 0 with DMRS in symbols 2 and 11, 64QAM, two
       layers, the decoder stalling one cycle in four. The 1,500 beats of
       symbols 0 to 2 waited for the whole filtered estimate, and symbol 2
       finished 5,610 cycles after its last sample.
     - high
     - snp_eq reads an estimate below the filter's fill while snp_chest
       writes it (see T25 for the rate of the filter).
     - ``top_latency_first_dmrs``, ``_256qam``, ``eq_open_two``,
       ``eq_open_pdcch``, ``top_gating_full``
   * - T19
     - A soft reset while the bins of a symbol pass into the grid, and one
       while snp_eq reads the grid, fired ``a_ramp_stable`` and
       ``a_grid_latency`` on legal input.
     - low
     - The soft reset closes the ramp window of the checker, and the grid
       latency property is disabled across it.
     - ``top_soft_reset_grid_bins``, ``top_soft_reset_eq_read``
   * - T20
     - ``test_en`` held open the 12 unit gates of snp_top only, so a scan
       shift through 92 % of the register bits depended on their enables.
     - high
     - ``test_en`` reaches every clock gate.
     - ``make elab`` (gate check of every snp_clk_gate)
   * - T21
     - ``make pnr`` passed with negative slack or router DRC violations,
       and the constraints had no clock uncertainty.
     - medium
     - The summary fails by stage on negative slack and routing
       violations, and the SDC holds 0.25 ns of setup and 0.10 ns of hold
       uncertainty.
     - ``make pnr DESIGN=snp_rs``
   * - T22
     - A PDSCH whose only symbol is its DMRS symbol and has no data RE
       (one RB, type 2, ``CDM_NODATA`` 3) under clock gating, and random
       jobs with DMRS in most of their symbols. snp_eq finished the job
       from the open estimate while the estimate stage still worked on it,
       the job's context closed, and the RAMs of snp_chest went to sleep
       under a write or read of that estimate (``a_no_write_asleep``,
       ``a_no_read_asleep``).
     - high
     - The RAMs of snp_chest sleep only once no job context is open and
       no stage that can reach them holds work. An estimate whose job has
       closed is finished and discarded.
     - ``top_chest_no_data``, ``top_chest_dmrs_many_5``, ``_8``,
       ``chest_nodata``
   * - T23
     - Two slots of PDCCH, PDSCH and SSB jobs with the decoder ready one
       cycle in four. The open flags and the fill of an estimate fell one
       cycle before its ready bits rose, and snp_eq, which decides on flags
       it registered a cycle earlier, read a subcarrier in that cycle
       (``a_est_read_open``). The twice-rate estimate stage of T25 made the
       read common.
     - high
     - The open flags and the fill fall in the cycle in which the ready
       bits rise.
     - ``top_chest_open_read``, ``top_gating_gaps``,
       ``chest_lagged_reads``
   * - T24
     - A job that closes in the cycle before snp_chest marks its finished
       estimate valid. The estimate was marked valid for a closed job, so a
       data buffer was later written while valid (``a_write_free_buffer``),
       and a PBCH buffer stayed valid and stopped the next SSB job.
     - high
     - The buffer is marked valid only while its job's context is open and
       not closing in the same cycle.
     - ``chest_close_open``, ``chest_close_pbch``
   * - T25
     - A PDSCH from symbol 0 with DMRS in symbols 3 and 11, 64QAM, two
       layers, 25 RB, the decoder stalling one cycle in four. snp_eq read
       symbol 0 at the pace of the estimate stage, one subcarrier per four
       cycles, and the 2,100 beats of symbols 0 to 3 then left at 0.75 a
       cycle. Symbol 3 finished 5,622 cycles after its last sample.
     - high
     - The estimate stage filters two streams of a subcarrier per cycle,
       in two lanes that share the coefficient ROM and the restore phase.
       Symbol 3 takes 5,213 cycles, and 5,297 with configuration type 2.
     - ``top_latency_first_dmrs_pos3``, ``_type2``, ``_256qam``,
       ``_strobe8``, ``_random_ready``, ``_one_layer``
   * - T26
     - A PDSCH in slots 1 and 2 with the AGC on and ``TIMING`` bringing the
       boundary of slot 2 up to 547 samples early. A tone that rose in
       symbol 12 made the AGC decide there, and the step landed on the
       early boundary, inside the FFT window of the cut symbol 13, which
       is compensated with its own gain tag. Symbol 13 had an EVM of
       -2.4 to -13.4 dB and up to 166 wrong bits. The same held for the
       manual gain and any window advance.
     - high
     - A gain change never lands on the symbol start that follows a symbol
       shorter than 548 samples. It lands on the next start, in the RTL
       and the model.
     - ``top_agc_early_boundary_200``, ``_53``, ``_432``, ``_200_evm``,
       ``_window``, ``_manual``, ``_547``, ``_547_window``, ``fe_agc_cut``
   * - T27
     - A search with a gain change decided while an SSS burst is ahead. A
       search window is scaled with one gain tag, and the step landed 264
       samples into the first window of a burst, so that record's SINR
       field read 52 against 128.
     - medium
     - snp_seq holds gain drives (``seq_gain_hold``) from 320 samples
       before a marker that takes a burst to the end of the latest burst
       taken, the stretch of the NCO increment hold led by the longest
       drive. A held change stays armed, in the RTL and the model.
     - ``top_search_agc_step``, ``fe_gain_hold``, ``seq_search``
   * - T28
     - A search with ``SEARCH_PERIOD`` 3,500 whose takes of marker 2 are all
       dropped, because each would start within 2,048 samples of its
       candidate's burst before. The block extended the NCO and gain holds
       to the end that the dropped bursts would have had, so a gain change
       that the model drives at sample 9,973 landed on sample 12,844.
     - medium
     - A dropped take does not extend either hold, in the RTL and the
       model.
     - ``top_search_gain_dropped_take``
   * - T29
     - A search with ``SEARCH_PERIOD`` 4,500 and four candidates. Takes
       load while snp_sss still reads the candidates' bursts before, their
       windows wait for those reads, two bursts are overrun and the search
       ends far later than the model's, with other records.
     - high
     - None yet. A take gap that covers the snp_sss read time, in the RTL
       and the model, is proposed in the known issues.
     - ``top_search_period_4500`` (known failure)
   * - T30
     - The same search. A window requested 32,768 to 67,072 samples after
       its first sample is aged in 16 bits, so it is transformed from the
       samples 65,536 later without an overrun flag.
     - high
     - snp_seq_window compares each window's start with ``seq_count`` in
       32 bits and sends one older than the buffer limit with
       ``seq_fft_req_late``. snp_fft serves a late request at once as an
       overrun.
     - ``top_search_late_window``, ``top_search_late_window_period_20000``,
       ``seq_search_late``, ``fft_search_late``
   * - T31
     - A search with ``SEARCH_PERIOD`` 4,500, ``BURSTS`` 4, one candidate
       and snp_sss reads of 15,000 samples. The take of marker 3 was held
       and loaded after its windows had passed. They lay wholly before the
       last symbol record, no later record could cover them, and the
       search never ended. The four-cell search of T30 with ``BURSTS`` 4
       hung the same way.
     - high
     - A window that starts before the last record at its load, or that a
       later record skips, is ready at once and late.
     - ``seq_search_held_past``, ``seq_search_record_gap``,
       ``top_search_late_window_bursts4``
   * - T32
     - The take of T31 with reads of 9,000 samples loads while its windows
       go by. A window that began before the last record at its load took
       its shifts from that record only, so an earlier record's smaller
       shift was lost (four of seven seeds).
     - medium
     - Such a window is missed and late too.
     - ``seq_search_held_inside``
   * - T33
     - The late decision formed a 32-bit age after the 16-to-1 request
       select. At synthesis the path from ``seq_req_ready`` into the
       request queue went from +8.13 ns to -1.21 ns of slack.
     - medium
     - Each window compares its own start, and the select takes one bit.
       At dc0ea0e no path into the request queue fails at synthesis.
     - ``make synth DESIGN=snp_seq``
   * - T34
     - The four-cell search of T30 with ``BURSTS`` 5. A candidate that
       falls two bursts behind snp_sss has a burst loaded, a take held and
       a third take due, and one burst is lost.
     - high
     - None yet. The take gap proposed for T29 would drop such takes.
     - ``top_search_late_window_bursts5`` (known failure)
   * - T35
     - A connected receiver with a sample-clock offset of 20 ppm. ``G``
       gains 153.6 samples a second in 16 bits and wraps after 213 s, so
       every later boundary is placed 65,536 samples off.
     - high
     - None yet. The offset has the width that the register map gives it,
       and a wider one changes the map. Listed in the known issues.
     - Not run
   * - T36
     - Sample-clock tracking on, a delay measurement in slot ``n`` and the
       next in slot ``n + 16,385``, or ``CTRL.ENABLE`` low for 40 slots
       between two. The reference age was kept modulo 2^14 slots and did
       not advance while the slot count stopped, so a stale reference was
       taken as one or two slots old and the drift rate jumped (to about
       4,170 ppm at the wrap and -225 ppm after the restart of a 20 ppm
       cell).
     - high
     - The age counts boundaries and saturates, and snp_seq marks the first
       boundary after ``ENABLE`` is set, after which the reference is
       forgotten, in the RTL and the model.
     - ``trk_sco_wrap``, ``trk_sco_restart``, ``top_track_sco_restart``
