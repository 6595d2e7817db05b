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
   * - Estimate port answer
     - The last cycle of the four-cycle estimate port is combinational from
       the multiplier registers of snp_chest into the first register of
       snp_eq, because the macro read time leaves no room for another
       register at four cycles.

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
       (metric 934 in trial 1 after two periods), so true candidates are
       replaced every period. In 64 of the 168 missed trials of ``make
       targets`` no record lies on a transmitted SSB.
   * - PSS CFO bias with sub-sample timing
     - Cell 301, identity channel, 40 dB, CFO 0, IQ correction off: the PSS
       CFO estimates are 409 and 541 at a delay of 0 samples, 835 and -573
       at 1, -263 and -461 at 2 and -39 and 121 at 3 (2^-12 subcarrier
       spacings). The root offsets of the snp_pss page do not remove this
       bias, which reaches 0.2 subcarrier spacings.
   * - SSS metric against residual CFO
     - ``u`` is the rounded real part of ``A``. A residual CFO ``r`` rotates
       the SSS by ``2.14 r`` turns against the PSS, so the metric of the
       true identity falls to zero at ``r = 0.117`` and turns negative
       beyond, while the fine CFO could correct up to 0.23.
   * - Wrong identity on a found SSB
     - In the other 104 missed trials a record lies on a transmitted SSB
       but names a wrong identity, which the two rows above explain at
       high SNR. At -6 dB the noise of the SSS sum adds to it. The
       contribution of each cause has not been separated.
   * - Identity found bit
     - The bit is ``M1 > 0``, and the largest of 1,008 noisy metrics is
       almost always positive, so wrong identities also carry it (every
       record of ``top_search_cfo_bias``).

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
   * - ``top_track_drift_gap``
     - Every beat matches the model, and after the 28 idle slots the drift
       rate reads -214,547 against -214,737 for 50 ppm and ``G`` reads -17
       against the cell's drift of -17 samples, so dispatch and windows
       follow ``T + D``. The BER is 5.2 x 10^-3 against the test's limit of
       10^-3, in class INTERPOLATE (6.3 x 10^-3 in AVERAGE). Which slots
       carry the errors has not been measured. The 20 ppm scene with the
       same loop (``top_track_sco_only``) decodes without error.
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
       not been placed again since.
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
   * - Area
     - After placement snp_chest has 193,000 cells in 5.26 mm2 and snp_eq
       165,000 cells in 2.47 mm2, mostly multipliers, which can be shared
       further.
   * - Area of snp_eq after the shared term stage
     - Only synthesis figures exist for it (see :doc:`microarch`, Equalizer
       area). The placed figure above predates it, because ``make place`` has
       not been run again.
   * - ``make coverage``
     - Whole-RTL coverage is 93.9 % of lines and 99.0 % of branches, but the
       FFT overrun cover point is never hit at the top level, so the target
       fails. The uncovered lines are listed in ``dv/coverage/README.rst``.
   * - ``make pnr``, gate-level reset check, power
     - Not run to completion, so no routed timing, no netlist simulation from
       X and no power figure is claimed.
   * - Cell-search target
     - Needs the search units.
   * - snp_pss against the C model
     - The unit tests compare the candidate table with the stimulus (root,
       timing within 4 samples, integer hypothesis, CFO within 0.1
       subcarrier spacings), not bit for bit, because the C model of
       snp_pss is not in this tree yet.
   * - snp_sss against the reference model
     - The must-pass unit tests check snp_sss records against the truth of
       the stimulus (identity, shift, SSB index, half-frame) only.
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
   * - snp_sss in the top level
     - snp_top ties off the third grid read port and does not instantiate
       snp_sss, so ``make elab`` elaborates snp_sss as a separate top and no
       top-level test runs it.
     - Missed. ``make targets`` on the bit-exact model gives correct identity and SSB index in 16.0 % of the 200 trials and a residual CFO under 2 % of a subcarrier spacing in 10.5 %, against 90 % for both.
       The RTL has not run the trials. As a characterization only,
       ``scripts/targets.py --trials 20 --snr`` on seeds 1 to 20 gives 60 %
       and 50 % at 0 dB and 75 % and 70 % at +6 dB. In trial 6 at +6 dB the
       PSS finds all four SSBs and the identity is lost in snp_sss: the PSS
       CFO estimates are 6,407 to 7,455 against 6,987 sent, and the NCO is
       loaded with 7,455, a residual of 0.11 subcarrier spacings.
