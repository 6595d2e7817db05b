Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason. A test registered as a known failure is still run by
``make test`` and reported as ``XFAIL``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Reason
   * - Cell search (snp_pss, snp_sss), SEARCH and SSB jobs, PBCH buffer
     - Not built yet. ``PUSH`` refuses both job types as malformed. The grid
       has a third read port for snp_sss, tied off in snp_top.
   * - Tracking loops (snp_trk), drift accumulator, loop measurements
     - Not built yet. ``D`` and the NCO increment come only from software,
       and ``STATUS.MEAS_MISSING`` is never set. The CP correlation sums, the
       inverse FFT and the snp_chest tracking records have no consumer yet.
   * - DRX sleep and wake timer
     - Not built yet. Unit clock gating and bank sleep work, but the
       always-clocked group never sleeps, and ``apb_psel`` has no wake path
       to test.
   * - Measurement FIFO and its status bits
     - Not built yet, because it carries search and tracking records.
   * - snp_trk at the top level
     - The unit and its testbench exist, but snp_top does not instantiate
       it, so it is linted and elaborated on its own. snp_seq must also open
       the snp_trk gate on ``seq_smp_boundary`` and on every snp_trk input,
       and apply the reports two slots later, as the tracking page states.
   * - snp_pss in the top level
     - Built and tested alone (``pss_*`` tests), but not yet instantiated in
       snp_top, so ``make elab`` reads it as a top of its own.
     - Not built yet, because it carries search and tracking records. The
       reference model holds the FIFO and the search registers.
   * - Cell search units (snp_pss, snp_sss), PBCH buffer
     - Not in snp_top yet. snp_seq and snp_csr accept, sequence and finish
       SEARCH and SSB jobs against the nets of the microarchitecture page,
       tested with stand-ins for both units in ``dv/tb/seq`` only.
   * - Tracking loops (snp_trk)
     - Not in snp_top yet. snp_seq applies the loop outputs, runs the drift
       accumulator and sets ``STATUS.MEAS_MISSING``, tested with a stand-in
       for snp_trk in ``dv/tb/seq`` only. snp_fe still takes
       ``cfg_nco_inc`` until snp_top connects it to ``seq_nco_inc``.
   * - Wiener coefficient sets by delay-spread and SNR class
     - Not built yet. Every class of the coefficient ROM holds the
       interpolating set.
   * - DRX sleep, the wake timer and the DRX registers
     - Not built yet. ``DRX_CFG`` to ``DRX_SLEPT`` (0x0B8 to 0x0CC) are not
       mapped and return ``PSLVERR``. Unit clock gating and bank sleep work,
       but the always-clocked group never sleeps, and ``apb_psel`` has no
       wake path to test.
   * - CORESET 0 reference point, ``dmrs-Downlink-r16`` scrambling
     - Not supported. PDCCH and PDSCH DMRS are always counted from common
       resource block 0.

Design limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Reason
   * - Data symbols before a job's first DMRS symbol
     - They wait for that symbol by the causal time rule, so their latency
       exceeds one symbol period (about 15,000 cycles for symbols 0 and 1 of
       a job with DMRS in symbol 2).
   * - LS stream above 15 bits
     - The LS stream carries 16-bit LS values in ``E_ref``, and snp_fft
       saturates every input to 15 bits, so a value beyond 16,383 in
       magnitude is clipped in the delay profile. This takes a channel
       within 6 dB of the grid's full scale.
   * - FFT output saturation for narrow allocations
     - The per-symbol exponent follows the time-domain peak. When the
       symbol's energy sits in one or two resource blocks with nothing else
       on the carrier, the largest bins saturate at 16 bits. The reference
       model saturates the same way and the LLRs keep their signs in the
       tests, but the estimate loses accuracy.
   * - FFT output level of wideband symbols
     - The output shift bounds every bin by the sum of the input magnitudes,
       which only a tone reaches. A full-allocation symbol therefore leaves
       the FFT about two bits below the 16-bit range (largest output near
       3,000 in ``fft_sqnr``). Its SQNR stays at that of the earlier peak
       rule only because the input was widened to 16 bits.
   * - Pauses of the inverse FFT stream
     - snp_fft keeps forward requests clear of overrun only while snp_chest
       pauses an inverse stream for at most 4,096 cycles in total. The
       hardware does not enforce it, and snp_chest does not stream yet. The
       bound checker of snp_fft asserts it.
   * - Late PDSCH in the tracking loops
     - A DMRS symbol or inverse transform that reaches snp_trk after its slot
       has closed (4,096 samples into the next slot) is dropped. A late PDSCH
       measured as a backlog can miss the close, and its slot then has no
       sample-clock or timing measurement.
   * - Back-to-back inverse transforms
     - An inverse transform whose first output comes during the profile read
       pass of the previous one (about 600 cycles) cancels that pass, and the
       earlier slot loses its profile. The unit testbench never sends two
       inverse transforms that close together.
   * - Sample-clock estimate noise
     - The delay comes from the phase slope over ``delta`` subcarriers (1 to
       4), so its noise per slot is large against a drift of a few
       hundredths of a sample per slot. The unit tests reach 0.5 ppm with
       phase noise of 10^-5 rad only. The smoothing ``SCO_K`` needed at a
       realistic SNR has not been measured.
   * - Exponent of the DMRS records
     - ``chest_trk_exp`` is ignored, so records of one slot with different
       exponents would be summed unaligned. Every record of one job shares
       its reference exponent, so this matters only with two PDSCH jobs in
       one slot, which the job rules forbid.
   * - PSS near the end of a burst period
     - snp_pss tests only positions whose window and the two positions
       after it lie in the period, so a PSS that starts in the last 536
       samples of a period is not found in that period.
   * - PSS timing resolution
     - The correlator runs at 1.92 Msps, so a candidate's timing is a
       multiple of 4 samples less 1, up to 2 samples from the true start.
   * - First burst of a search
     - snp_pss places the burst marker by counting samples inside snp_fe,
       which needs ``seq_search_run`` to rise at least two samples before
       the first burst (``WAKE_LEAD`` of 2 or more).
   * - SSS metric and residual CFO
     - The SSS metric is the real part of the coherent sum, so the phase
       that a residual CFO turns between the PSS and the SSS costs gain:
       about 1 dB at 0.05 subcarrier spacings and 6.6 dB at 0.1. The
       search relies on the NCO being set from the best candidate's PSS
       CFO.
   * - PBCH DMRS in search records
     - The SSB index and half-frame of a search record come from the last
       burst alone, and are not accumulated over bursts.
   * - Early end of a search with several cells
     - ``m2`` of the margin test is the second largest metric over all
       candidates, which is usually the best metric of another real cell,
       so with two cells of similar strength the search runs all its bursts.
   * - Search tap latency
     - snp_pss places the burst on the tap that comes 10 cycles after the
       burst's ``seq_smp_valid``, the tap latency of snp_fe. A change of that
       latency must change ``TAP_LATENCY`` in snp_pss, and the bound checker
       of snp_pss fails until it does.
   * - Estimate port answer
     - The last cycle of the four-cycle estimate port is combinational from
       the multiplier registers of snp_chest into the first register of
       snp_eq, because the macro read time leaves no room for another
       register at four cycles.
   * - Measurement FIFO in flops
     - The 32 x 128 FIFO goes through ``snp_ram_2p``, which keeps arrays of
       up to 4,096 bits in flops, so it costs 4,096 flops. A macro needs a
       record split over four writes and an input buffer whose depth the
       snp_sss record rate does not bound yet.
   * - Gain step inside a search window
     - A search request takes the smaller shift of the symbol records its
       window overlaps and the later record's gain tag, so the part of the
       window before an AGC step is scaled by the wrong gain.
   * - Search end with no candidate
     - snp_seq waits for ``sss_job_done`` after every ``seq_search_end``,
       also when no candidate was found. A snp_sss that does not answer an
       empty search leaves the search, and the queue behind it, waiting.
   * - First search table in the second burst's start cycle
     - snp_seq acts on the first table one cycle after ``pss_period_done``.
       If that cycle is the one that marks the second burst, the candidates
       are taken only at the third burst, so one burst carries no
       transforms. Not covered by a test.
   * - SEARCH and SSB dispatches
     - ``seq_job_valid`` carries SEARCH and SSB jobs too. snp_rs, snp_chest
       and snp_eq must ignore those types, which this branch does not check.
   * - ``TRK_TIMING`` bits 31:16
     - The last timing error is taken from word 3 of the tracking records,
       so it changes only while ``TRK_CFG.RECORD`` is set.
   * - Tracking measurement hold
     - snp_seq holds one measurement. A measurement of slot ``n`` that
       arrives after the boundary of slot ``n + 2``, or is replaced by a
       newer one before it, is dropped and the loops count it as missing.

Search algorithm
----------------

These follow from the snp_pss and snp_sss pages and were measured on the
bit-exact model (``make targets``, ``search_trial``). The cases are given so
that they can be rerun.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Weakness
     - Case and measurement
   * - Candidate replacement at low SNR
     - A challenger enters with its single-period metric and replaces the
       weakest entry, whose metric is the ratio of accumulated sums. At -6
       dB the best noise peak of a 20 ms period reaches a ratio of about 15
       (metric near 1,000), above a true SSB's accumulated ratio of about 12
       (metric 933 in trial 1 after two periods), so true candidates are
       replaced every period. In 102 of the 105 missed trials of ``make
       targets`` no record lies on a transmitted SSB.
   * - SSS metric against residual CFO
     - ``u`` is the rounded real part of ``A``. A residual CFO ``r`` rotates
       the SSS by ``2.14 r`` turns against the PSS, so the metric of the
       true identity falls to zero at ``r = 0.117`` and turns negative
       beyond, while the fine CFO could correct up to 0.23.
   * - Wrong identity on a found SSB
     - In the other 3 missed trials a record lies on a transmitted SSB
       but names a wrong identity. The row above explains it for a
       residual CFO above 0.117 subcarrier spacings, and at -6 dB the noise
       of the SSS sum adds to it. The contribution of each cause has not
       been separated.
   * - Identity found bit
     - The bit is ``M1 > 0``, and the largest of 1,008 noisy metrics is
       almost always positive, so wrong identities also carry it (the two
       wrong records of ``top_search_nco_commit``).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``chest_model_delay``, ``chest_model_leak36``, ``chest_model_type2``,
       ``chest_model_double``, ``chest_model_noise_avg``,
       ``chest_model_noise_int``, ``chest_model_align``, ``chest_model_clip``
     - The coefficient ROM holds the Wiener sets, and the reference model
       still filters with the interpolating set, so every case whose channel
       is not flat across the band differs bit for bit. The model must read
       the generated ``dv/model/snp_model_chest_rom.h``. Top-level tests that
       compare estimates or LLRs with the model are affected the same way
       and have not been run.
   * - Every test of the ``fft``, ``fe``, ``grid``, ``eq``, ``chest`` and
       ``top`` testbenches
     - They fail to build, because ``dv/model/snp_model_dpi.svh`` names an
       argument of ``snp_model_trk_dmrs`` ``dist``, a SystemVerilog keyword.
       ``dv/model/snp_model.h`` also declares the tracking functions after
       its ``extern "C"`` block closes, so C++ builds mangle them. The
       ``trk`` testbench declares its own imports and compiles the model
       inside ``extern "C"`` to work around both.
   * - ``trk_freq_integral_bitexact``
     - The C model uses the integral shift ``FREQ_KI + 4`` of an earlier
       version of the tracking page, and the page now gives ``FREQ_KI``.
       Convergence passes in ``trk_freq_integral``.
   * - ``trk_timing_lock_bitexact``, ``trk_timing_alias_bitexact``,
       ``trk_hold_bitexact``, ``trk_hold_dmrs_bitexact``,
       ``trk_record_bitexact``
     - The C model takes the timing error against ``D(n + 1) - D(n)``, as an
       earlier version of the tracking page did, and the page now uses
       ``D(n + 2) - D(n)``. Only the timing steps differ, and only in slots
       after a step. Every other report field matches bit for bit, and the
       same tests without the model comparison pass.
   * - ``top_gating_full``
     - With ``GATE_CFG.GATING`` set, symbols 0 and 1 of the job are data
       symbols before its first DMRS symbol and miss the latency check (see
       above). Every beat is bit-exact.
   * - ``sss_ssb_model``, ``sss_ident_model``, ``sss_accum_model``
     - The model of snp_sss follows the first version of the snp_sss page
       (one PSS subcarrier per channel estimate, normalization ``lp - 16``,
       magnitude constant 39797, phase of the last burst alone). Identity,
       SSB index, RSRP and the DMRS field agree, the CFO, SINR and metrics
       differ.
   * - ``top_search_*``, ``top_ssb_job``
     - Registered as must-pass. They fail until snp_pss and snp_sss are
       integrated at the top level: ``SEARCH_CFG`` and the measurement
       registers answer with ``PSLVERR`` and ``PUSH`` refuses SEARCH and SSB
       jobs.
   * - ``top_search_burst``
     - Registered as must-pass, fails on the integrated tree. All four
       records name the right cell, SSB index and half-frame, but their
       words 2 and 3 differ from the model (record 0: RSRP 580, SINR 62,
       metric 4,847 seen against 360, 24 and 3,371 expected), and record 3
       has sample 86,639 against 148,079. The CFO, SINR and metric fields
       are those in which the snp_sss model is known to differ (see
       ``sss_*_model``), the RSRP is not.
   * - ``top_search_pdsch``
     - Registered as must-pass, fails on the integrated tree. The search
       goes idle at sample 182,089 and no beat of the 3,900 expected from
       the PDSCH job is accepted before the watchdog at 3,500,000 cycles.
   * - Other ``top_search_*`` tests, ``top_ssb_job``
     - Registered as must-pass, not run on the integrated tree when this
       list was written.
   * - ``top_search_cfo_bias``
     - Cell 17 on an identity channel at 25 dB with a CFO of 0.3 subcarrier
       spacings. The PSS CFO estimates of its four SSBs are 680 to 1,002
       (sent 1,229, in 2^-12 subcarrier spacings), so the NCO leaves a
       residual of 0.13. The SSS metric is the real part of ``A``, which
       turns negative once the residual rotates the SSS by more than 90
       degrees against the PSS (0.117 subcarrier spacings over 1,096
       samples), so all four records name a wrong identity with the found
       bit set. The model reproduces this from the snp_pss and snp_sss
       pages.
   * - ``top_search_burst``, ``top_search_two_cells``,
       ``top_search_trial_1``, ``top_search_trial_2``,
       ``top_search_clean_cfo``
     - The block gives snp_sss the candidate's own PSS CFO as
       ``seq_sss_cfo``, where the snp_sss and microarchitecture pages give
       the NCO's CFO plus 4096 ``seq_sss_shift``. Only the best candidate,
       whose CFO loaded the NCO, gets the right CFO field. In
       ``top_search_clean_cfo`` candidate 3 reports 1,431 (its PSS CFO of
       1,297 plus a fine CFO of 134) against the 1,229 that was sent and
       that the model reports.
   * - The same tests
     - A candidate whose SSS work of one burst is still running at the next
       burst is not taken at that burst, and with ``BURSTS`` 1 the block
       takes the idle candidates at a second burst. The interface page has
       every candidate transformed in every burst and the search end after
       ``BURSTS`` periods with transforms, so its rule decides, and the
       sequencer page's "every valid candidate that is not busy is taken"
       disagrees with it. In ``top_search_clean_cfo`` candidates 0 to 2
       report samples 151,371, 143,691 and 140,399 of a second burst beyond
       the stimulus (RSRP -320, SINR 0), and in ``top_search_burst``
       candidate 3 reports burst 1 (sample 86,639 against 148,079). With the
       SSBs in slots 2 and 3 of an 8 ms period the SSS work of four
       candidates ends after the next burst.
   * - ``top_search_pdsch``
     - The same second burst with ``BURSTS`` 1 ends the search at sample
       182,089, after the ``T`` of 154,624 of the PDSCH job queued behind
       it, so the job is rejected as late and the testbench times out
       waiting for its beats. The model ends the search after the first
       burst and dispatches the job.
   * - ``top_search_burst``, ``top_search_trial_1``,
       ``top_search_nco_commit``
     - Some records differ from the model by 1 in the accumulated SSS
       metric (4,847 against 4,848 for candidate 0 of ``top_search_burst``
       in the second burst) or in the SINR (127 against 126 for candidate 3
       of ``top_search_nco_commit``), with cell, timing and RSRP equal. The
       pages have not shown which side is wrong.
   * - ``top_search_gating``
     - With ``GATE_CFG.GATING`` set and cleared five times during the
       search, the search never ends. 78,843 samples after the stimulus
       ``CTRL`` reads 5 and ``SEARCH_STATUS`` 0x0F41, and no record or event
       is written. The model writes four records and the done event.
   * - ``top_search_nco_commit``
     - The NCO load of the first period is written at the burst that ends
       it and commits at the next slot boundary, so SSBs in the first slot
       of the second period are transformed with the old increment. With a
       CFO of 0.3 subcarrier spacings, SSBs 0 and 1 of that slot get a wrong
       identity.
   * - ``top_track_cfo_ramp``, ``top_track_cfo_ramp_random``
     - The block applies a tracked ``F`` one sample after the boundary. The
       NCO step from ``b`` to ``b + 1`` still uses the old increment, while
       the front-end page makes the increment committed at ``b`` take that
       step and the sequencer page says the extra register cycle is never
       seen. Beats differ by one LSB from slot 2 and ``TRK_FREQ`` from slot
       4. A model that delays the ``F`` part by one sample matched every
       beat and register over five slots. The residual CFO at the end is
       24 Hz, within the 60 Hz limit, and both runs give identical loop
       histories and beats, but the uncorrected first slots also put the
       BER at 0.11, above the 0.1 limit of the test.
   * - ``top_track_sco``, ``top_track_sco_long``, ``top_track_timing_dmrs``,
       ``top_track_timing_dmrs_random``
     - The LS stream of a type 1 job has one value every 4 subcarriers, so
       the delay profile repeats every 128 samples. The first-path search
       runs from -128, so it takes the copy of the path 128 samples early
       (the record reads ``d_f = -128`` for a path at 0) and the timing loop
       steps ``D`` by -128. Block and model agree, so the tracking page must
       change (a search window of one comb period, or a fold by 128). Every
       beat matches the model through the window moves onto DMRS symbols.
   * - ``top_timing_dmrs``
     - Every beat matches the model, but the BER is 4.4 x 10^-3 against a
       limit of 10^-3. ``TIMING`` of -6 puts the path 6 samples into the
       window, the rotation uses ``A`` alone and the class 0 Wiener set
       assumes a channel centred on zero delay. Before the model had the
       class sets, the test failed on model mismatches instead.
   * - ``top_fft_overrun_forced``
     - No schedule that snp_seq admits overruns the FFT input buffer, so
       the test forces ``seq_fft_req_valid`` and ``fft_req_ready`` low from
       the testbench. The snp_seq request FIFO and its checker do not see
       the forced nets alike, ``a_count_step`` stops the simulation at the
       release, and ``c_fft_overrun`` is still not reached at the top level.

Checks not met or not run
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - Timing at 76.8 MHz
     - After placement and timing repair (``make place``), snp_fft meets
       setup with +1.45 ns and snp_eq with +1.10 ns, and both meet hold at
       both corners. snp_chest misses setup at the
       slow corner by -1.31 ns (TNS -12.6 ns), only on the estimate-port
       answer, which is combinational from the multiplier registers to the
       ``chest_est_rdata`` port and is timed against a 3.9 ns output budget.
       Its internal paths and hold meet. The answer is now registered in
       snp_chest, at five cycles of estimate-port latency, and snp_chest has
       not been placed again since. At synthesis it now meets setup with
       +0.55 ns at the slow corner (``make synth``, see the :doc:`chest`
       page).
   * - Full-size synthesis
     - ``make synth`` of the whole ``snp_top`` gives 880,603 cells (453,181
       of them mapping buffers that the flow removes at floorplan), 35
       macros and 16.3 mm2. Setup slack at synthesis is -14.58 ns at the
       slow corner and +0.94 ns at the fast corner, before any fanout
       buffering. The worst paths start at nets with hundreds of loads
       (``meas_scale`` in snp_chest, the queue head in snp_seq) and at the
       IQ-correction error path of snp_fe. The whole block has not been
       placed, because it is far above the size the flow lays out in one
       run.
   * - snp_seq timing and size
     - ``make synth DESIGN=snp_seq NUM_CORES=2`` with the registered queue
       head and the per-unit soft reset copies gives setup slack +0.465 ns
       at the slow corner and +4.670 ns at the fast corner, hold +0.166 ns
       and +0.014 ns, with 102,209 cells (55,286 of them buffers), 7,229
       registers and 1.331 mm2. The first synthesis of this change, with the
       queue head and soft reset copies registered but the search windows
       and record ranges not yet, gave 5,794 registers and -1.994 ns at the
       slow corner on the search window compares. snp_seq has not been placed, and the full-size
       figures above predate this change.
   * - snp_top lint and elaboration
     - snp_top does not yet connect the new snp_seq and snp_csr ports
       (search, tracking, measurement records, the three gates and the soft
       reset copies), so ``scripts/lint.sh`` reports missing pins on
       snp_top until it is wired.
   * - Area
     - After placement snp_chest has 193,000 cells in 5.26 mm2 and snp_eq
       165,000 cells in 2.47 mm2, mostly multipliers, which can be shared
       further.
   * - Area of snp_eq after the shared term stage
     - Only synthesis figures exist for it (see :doc:`microarch`, Equalizer
       area). The placed figure above predates it, because ``make place`` has
       not been run again.
     - After placement snp_eq has 165,000 cells in 2.47 mm2, mostly
       multipliers. snp_chest shares its boost scaling, residual squares and
       running means, but the tracking record adds 17 multipliers and four
       macros, and its synthesis area is 7.56 mm2 with the synthesis
       buffers (see :doc:`microarch`). It has not been placed since. The
       multipliers used once per DMRS symbol or page (noise scaling, the SNR
       class product, the start phase) are not shared yet.
   * - snp_chest ports at the top level
     - ``snp_top`` does not yet connect ``cfg_trk_ds_enable``,
       ``trk_ds_class``, the ``chest_ifft_*`` stream or the ``chest_trk_*``
       record of snp_chest, and snp_eq must take the estimate answer five
       cycles after its request. Until then ``make lint`` fails on
       ``snp_top`` (missing pins), ``make elab`` fails on the undriven
       inputs, and the top-level tests were not run.
   * - ``make coverage``
     - Whole-RTL coverage is 93.9 % of lines and 99.0 % of branches, but the
       FFT overrun cover point is never hit at the top level, so the target
       fails. The uncovered lines are listed in ``dv/coverage/README.rst``.
   * - ``make pnr``, gate-level reset check
     - Not run to completion, so no routed timing and no netlist simulation
       from X is claimed.
   * - Power, full allocation
     - ``make power`` gives 121.4 mW at the typical corner against the
       20 mW target, with 68.0 mW combinational (42.6 mW of it in synthesis
       buffers), 37.9 mW sequential and 14.0 mW in the SRAM macros. snp_seq
       alone spends 11.1 mW in registers on the ungated clock. 1,596
       registers (delay lines in snp_eq and snp_chest) are not matched to
       the simulation by name and take propagated activity.
   * - Power, SSB-measurement-only schedule
     - Not measured. The schedule needs SSB jobs and DRX sleep, which are
       not built, so ``make power SCHEDULE=ssb`` fails. The 10 % target
       has no figure.
   * - Power, clock tree and combinational activity
     - ``make power`` uses the synthesized netlist with an ideal clock, so
       the clock-tree buffers are not counted. Combinational activity is
       propagated by OpenSTA from the registers and ports, which are
       annotated from simulation, and assumes independent inputs.
     - Not measured on the integrated tree. A run held to two cores of the
       shared host was stopped after about 20 minutes with 3 of 15 coverage
       builds done. Before integration it gave 93.9 % of lines and 99.0 % of
       branches, and the FFT overrun cover point was never hit at the top
       level, so the target failed. No top-level test writes ``TRK_CFG`` or
       fills the measurement FIFO, so the cover points of the frequency and
       SCO presence bits and of FIFO overflow will be missed as well.
   * - ``make elab``
     - Fails on the integrated tree. Yosys ``check -assert`` finds 96
       problems, all multiple conflicting drivers of the loop variable
       ``index`` of snp_seq_search (an ``integer`` at module level that
       several ``always`` blocks use as their loop index), so the flattened
       design has a multiply driven net. Expected no multiply driven net.
   * - Mutant M036 (snp_sss_front window shift)
     - Survives the ``sss_*`` tests. With the fault the estimate window
       also shifts in cycles that carry no product read (a refused grid read
       inside the product pass), so the channel estimates can differ. The
       must-pass ``sss_*`` tests check records only against the identity,
       shift, SSB index and half-frame of the stimulus, and the bit-exact
       ``sss_*_model`` tests are known failures. Both waivers are taken, so
       ``make mutants`` fails until a test checks the estimates.
   * - CI time of the test and mutant stages
     - Not measured whole on the shared host, see :doc:`verification`.
   * - ``make pnr``, gate-level reset check, power
     - Not run to completion, so no routed timing, no netlist simulation from
       X and no power figure is claimed.
   * - Cell-search target
     - Missed. ``make targets`` on the bit-exact model gives correct
       identity and SSB index in 47.5 % of the 200 trials and a residual
       CFO under 2 % of a subcarrier spacing in 45.0 %, against 90 % for
       both. The RTL has not run the trials.
   * - snp_pss synthesis
     - ``make synth DESIGN=snp_pss`` gives 212,064 cells (112,646 of them
       mapping buffers), 13,753 registers and 2.37 mm2. Setup slack is
       -11.31 ns at the slow corner and +1.85 ns at the fast corner, and
       hold is met at both. Every failing path at the slow corner starts at
       a net with hundreds of loads before any fanout buffering (the
       position event in snp_pss_peak with about 1,000, the segment count
       and stage valid flags in snp_pss_corr). The unit has not been placed.
   * - snp_sss timing
     - ``make synth DESIGN=snp_sss`` gives 129,847 cells (67,866 of them
       mapping buffers), two macros and 1.85 mm2, with setup slack +0.94 ns
       at the slow corner and +2.60 ns at the fast corner. Hold fails by up
       to -0.59 ns only at the SRAM input pins, before placement and its
       hold repair. ``make place DESIGN=snp_sss`` has not been run.
   * - snp_sss area and read energy
     - The eight 20 x 16 multipliers of snp_sss_front work only during the
       energy and product passes, about 1,000 of the 132,000 cycles of a
       candidate, and could be shared. The correlator reads the product
       buffer once per cycle and shift, so three shifts read each word three
       times per identity.
