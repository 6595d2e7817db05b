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
   * - Top-level DRX tests
     - DRX sleep is tested in ``dv/tb/seq`` with stand-ins for the units.
       No top-level test enables ``DRX_CFG.ENABLE`` yet, so the return of
       the real units to work after a sleep, the RAM group bits in sleep,
       R3 across a sleep and the SSB-only schedule with DRX are not run at
       the top level. The DRX checkers are bound in the top-level bench,
       so far only on awake runs.
   * - PBCH LLRs of SSB jobs
     - An SSB job writes its measurement record but sends no PBCH LLRs.
       snp_rs, snp_chest and snp_eq ignore SSB and SEARCH dispatches, and
       the PBCH estimate buffer is not built.
   * - CORESET 0 reference point, ``dmrs-Downlink-r16`` scrambling
     - Not supported. PDCCH and PDSCH DMRS are always counted from common
       resource block 0.

Design faults found by the top-level tests
------------------------------------------

Each of these makes a registered test fail (see `Failing tests`_). They are
faults of the block against its specification, not of the model.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Fault
     - Case
   * - CFO sent with a search candidate
     - snp_seq sends each candidate's own PSS CFO on ``seq_sss_cfo``, while
       the microarchitecture page defines it as the loaded NCO CFO plus
       4096 ``seq_sss_shift``. In ``top_search_clean_cfo`` (cell 17, 1,229
       units sent) candidate 3 reports 1,431 against 1,229.
   * - Candidates taken in the bursts of a search
     - The search sequencer takes only candidates that are not busy, so a
       candidate that snp_sss still works on is skipped for a burst, and
       with ``BURSTS`` of 1 it takes the candidates again at a second
       burst. The interface page transforms every candidate in every
       burst and ends after ``BURSTS`` periods with transforms. In
       ``top_search_pdsch`` the extra burst ends the search at sample
       182,089, after the PDSCH job's ``T`` of 154,624, so the job is
       rejected late and the test stops on its watchdog.
   * - Search under clock gating
     - With ``GATE_CFG.GATING`` toggled five times in mid-search
       (``top_search_gating``) the search never ends: no record, no event,
       ``CTRL`` reads busy and ``SEARCH_STATUS`` reads ``0x0F41``.
   * - Tracked NCO offset one sample late
     - snp_seq applies a tracked ``F`` one sample after the boundary, so the
       NCO step from ``b`` to ``b + 1`` still uses the old increment, while
       the front-end page makes the increment committed at ``b`` take that
       step. Beats differ by one LSB from slot 2 of ``top_track_cfo_ramp``
       and ``TRK_FREQ`` from slot 4.
   * - Delay profile alias of the comb DMRS
     - snp_chest streams the LS values of one port, four or six
       subcarriers apart, so the profile repeats every 128 samples, while
       snp_trk folds only bins 256 apart. The first-path search from -128
       then takes the alias, and the timing loop steps ``D`` by -128 every
       other slot (``top_track_sco``, ``top_track_timing_dmrs``). Block and
       model agree.
   * - Wiener sets against a timing offset
     - snp_chest rotates the LS values by ``A`` alone, so a timing offset
       puts the channel off center, and the narrow class 0 set, which is
       also the reset class of ``CHEST_CFG``, then loses the edge
       subcarriers. With ``TIMING`` at -6, ``top_timing_dmrs`` matches the
       model beat for beat but has a BER of 4.4e-3 against its limit of
       1e-3.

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
   * - FFT output level of wideband symbols
     - The output shift bounds every bin by the sum of the input magnitudes,
       which only a tone reaches. A full-allocation symbol therefore leaves
       the FFT about two bits below the 16-bit range (largest output near
       3,000 in ``fft_sqnr``). Its SQNR stays at or above that of the
       earlier peak rule only because the input was widened to 16 bits.
   * - Pauses of the inverse FFT stream
     - snp_fft keeps forward requests clear of overrun only while snp_chest
       pauses an inverse stream for at most 4,096 cycles in total. The
       hardware does not enforce it. The bound checker of snp_fft asserts
       it.
   * - Late PDSCH in the tracking loops
     - A DMRS symbol or inverse transform that reaches snp_trk after its slot
       has closed (4,096 samples into the next slot) is dropped, so a late
       PDSCH measured as a backlog can leave its slot without a sample-clock
       or timing measurement.
   * - Back-to-back inverse transforms
     - An inverse transform whose first output comes during the profile read
       pass of the previous one (about 600 cycles) cancels that pass, and the
       earlier slot loses its profile.
   * - Sample-clock estimate noise
     - The delay comes from the phase slope over a few subcarriers, so its
       noise per slot is large against a drift of a few hundredths of a
       sample per slot. The unit tests reach 0.5 ppm with low phase noise
       only, and the smoothing ``SCO_K`` needed at a realistic SNR has not
       been measured.
   * - Exponent of the DMRS records
     - ``chest_trk_exp`` is ignored by snp_trk. Every record of one job
       shares its reference exponent, and the job rules allow one PDSCH per
       slot, so records of one slot are always aligned.
   * - Noise of the first symbol of a double-symbol pair
     - The noise field of its tracking record is zero.
   * - PSS near the end of a burst period
     - A PSS that starts in the last 536 samples of a period is not found in
       that period.
   * - PSS timing resolution
     - The correlator runs at 1.92 Msps, so a candidate's timing is a
       multiple of 4 samples less 1, up to 2 samples from the true start.
   * - First burst of a search
     - ``seq_search_run`` must rise at least two samples before the first
       burst, which holds with ``WAKE_LEAD`` of 2 or more.
   * - Search tap latency
     - snp_pss takes the tap 10 cycles after the burst's ``seq_smp_valid``,
       the tap latency of snp_fe. A change of that latency must change
       ``TAP_LATENCY`` in snp_pss, and the bound checker of snp_pss fails
       until it does.
   * - PBCH DMRS in search records
     - The SSB index and half-frame of a search record come from the last
       burst alone.
   * - Early end of a search with several cells
     - ``m2`` of the margin test is usually the best metric of another real
       cell, so with two cells of similar strength the search runs all its
       bursts.
   * - Gain step inside a search window
     - A search request takes the smaller shift of the symbol records its
       window overlaps and the later record's gain tag, so the part of the
       window before an AGC step is scaled by the wrong gain.
   * - First search table in the second burst's start cycle
     - If ``pss_period_done`` comes in the cycle that marks the second burst,
       the candidates are taken only at the third burst. Not covered by a
       test.
   * - Measurement FIFO in flops
     - The 32 x 128 FIFO costs 4,096 flops, because a macro needs a record
       split over four writes and an input buffer whose depth the record
       rate does not bound yet.
   * - Tracking measurement hold
     - snp_seq holds one measurement. One that arrives after the boundary of
       slot ``n + 2``, or is replaced by a newer one, is dropped and counts
       as missing.
   * - ``TRK_TIMING`` bits 31:16
     - The last timing error is taken from the tracking records, so it
       changes only while ``TRK_CFG.RECORD`` is set.
   * - Limits of a ``D`` change between slots
     - The change must stay within -547 to +475 samples per boundary. The
       hardware does not check it.

Search algorithm
----------------

These follow from the snp_pss and snp_sss pages and were measured on the
bit-exact model (``make targets``).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Weakness
     - Case and measurement
   * - Candidate replacement at low SNR
     - A challenger enters with its single-period metric and replaces the
       weakest entry, whose metric is a ratio of accumulated sums. At -6
       dB the best noise peak of a 20 ms period reaches a ratio of about 15,
       above a true SSB's accumulated ratio of about 12, so true candidates
       are replaced every period. In 102 of the 105 missed trials of
       ``make targets`` no record lies on a transmitted SSB.
   * - SSS metric against residual CFO
     - The metric is the real part of the coherent sum, so the metric of
       the true identity falls to zero at a residual of 0.117 subcarrier
       spacings and turns negative beyond, while the fine CFO could correct
       up to 0.23.
   * - NCO commit in the first slot of the second period
     - The best CFO of the first period commits at the next slot boundary,
       so SSBs in the first slot of the second period are transformed with
       the old increment (``top_search_nco_commit``).
   * - Identity found bit
     - The bit is ``M1 > 0``, which the largest of 1,008 noisy metrics
       almost always meets, so wrong identities carry it too.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``top_gating_full``
     - Symbols 0 and 1 of the job are data symbols before its first DMRS
       symbol and miss the latency check (see above). Every beat is
       bit-exact.
   * - ``top_timing_dmrs``
     - Wiener sets against a timing offset (above).
   * - ``top_search_burst``, ``top_search_two_cells``,
       ``top_search_trial_1``, ``top_search_trial_2``,
       ``top_search_clean_cfo``
     - CFO sent with a search candidate, and candidates taken in the bursts
       of a search (above). Some records also differ by one in the
       accumulated SSS metric with cell, timing and RSRP equal, which the
       pages do not settle.
   * - ``top_search_pdsch``
     - Candidates taken in the bursts of a search (above).
   * - ``top_search_gating``
     - Search under clock gating (above).
   * - ``top_search_nco_commit``
     - NCO commit in the first slot of the second period, and the CFO sent
       with a search candidate (above).
   * - ``top_track_cfo_ramp``, ``top_track_cfo_ramp_random``
     - Tracked NCO offset one sample late (above).
   * - ``top_track_sco``, ``top_track_sco_long``,
       ``top_track_timing_dmrs``, ``top_track_timing_dmrs_random``
     - Delay profile alias of the comb DMRS (above). ``top_track_sco_long``
       runs 200 slots and needs ``SNP_TEST_TIMEOUT=2400``.
   * - ``top_track_drift_gap``
     - R3 with the drift accumulator alone (the test does not enable DRX
       sleep, so the block stays awake through the gap): 50 ppm over 28 idle slots, every
       beat matches the model and ``G`` reaches -17 as expected, but the BER
       is 5.2e-3 against the test's limit of 1e-3. Where the errors fall
       has not been found.
   * - ``top_fft_overrun_forced``
     - The test forces the FFT request handshake to hold a request past the
       overrun limit, because no legal schedule overruns the input buffer.
       The force is not seen alike by the snp_seq request FIFO and its
       checker, which stops on ``a_count_step`` at the release, so the fault
       never reaches snp_fft.

Checks not met or not run
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - Cell-search target
     - Missed after one attempt at the algorithm: 47.5 % of 200 trials with
       the correct identity and SSB index within four bursts and 45.0 %
       with a residual CFO under 2 % of a subcarrier spacing, against 90 %
       for each (``make targets``, on the bit-exact model, because 200
       trials of four 20 ms bursts are far too slow on the RTL).
   * - Power
     - 121.4 mW for the full-allocation slot against 20 mW (``make power``).
       The combinational part includes 42.6 mW in the synthesis buffers
       that the flow removes at floorplan, and no clock tree is counted. The
       SSB-measurement-only schedule is not measured, because no top-level
       schedule with DRX sleep exists yet.
   * - Timing at 76.8 MHz
     - Placed with ``make place``: snp_fe, snp_fft, snp_grid, snp_rs and
       snp_pss meet setup and hold at both corners (see ``syn/README.rst``).
       snp_chest, snp_eq, snp_seq, snp_sss and snp_trk have synthesis
       figures only after their changes, snp_csr has none, and the full top
       level was not synthesized again.
   * - Full-size synthesis
     - The last ``make synth`` of the whole ``snp_top`` predates the search
       and tracking units: 880,603 cells and 16.3 mm2, with -14.58 ns at the
       slow corner before fanout buffering.
   * - Area
     - snp_chest grew to 7.56 mm2 at synthesis with the tracking record and
       its register copies, and snp_eq shrank by 7 of 54 multipliers (see
       :doc:`microarch`). Multipliers used once per DMRS symbol or page in
       snp_chest and the energy and product multipliers of snp_sss are idle
       most of the time and are not shared yet.
   * - ``make coverage``
     - Not run to completion on the integrated block. The cover points of
       the tracking reports with each presence bit, the measurement FIFO
       overflow and the FFT overrun are not reached by a top-level test.
   * - Power of the gated register arrays
     - ``make power`` was not run after the queue entries, the search
       tables and the flop arrays of ``snp_ram_2p`` were put behind their
       own gates, so no saving is claimed for them.
   * - Proof time of ``a_queue_order``
     - The k-induction proof took 205.7 s and 215.6 s of its 300 s limit in
       two runs after the queue entries were gated (``python3
       dv/formal/run_formal.py -j 1 queue``), against 17.4 s in the table
       of ``dv/formal/README.rst``. Whether the pass-through gate or the
       host load causes this was not isolated, and a slower host can time
       the proof out.
   * - RAM group bit of snp_pss
     - snp_pss has no RAM, so ``seq_ram_sleep`` bit 4 is left open in
       snp_top. Verilator and slang do not report the open bit.
   * - ``make pnr``, gate-level reset check
     - Not run to completion, so no routed timing and no netlist simulation
       from X is claimed.
