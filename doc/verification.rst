Verification
============

The block is checked against a transaction-level C reference model, written
from this specification and called from the SystemVerilog testbenches over
DPI. The model is bit-exact per job for the front end, the FFT with its
exponents, the grid, the estimates and noise variances, the equalized symbols
and the LLRs, in beat order. Its double-precision mode serves the accuracy
tests and the theory checks. The API, and the model's reading of the points
where the specification leaves a choice, are in ``dv/model/README.rst``.

Stimulus comes from the Python package ``dv/stim``. py3gpp generates the PSS,
SSS, PBCH and PDSCH DMRS sequences and the resource grids, so the sequence
generators of the block and of the model are checked against an independent
implementation. NumPy builds the channels, and the OFDM modulator applies the
per-symbol upconversion phase of TS 38.211, 5.4, which exercises the
carrier-phase compensation. Stimulus is generated into ``build/`` when a test
runs, and only small scene descriptions are kept in ``dv/tests/cases``.

Every test runs under Verilator with assertions on, on a fixed seed, with
randomized initial state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) and with a cycle watchdog that fails the test.
The scenes use three tapped-delay profiles with Jakes fading per tap. SNR is
the mean received energy per occupied RE of the serving cell, averaged over
the antennas, over the noise energy per RE.

.. list-table::
   :header-rows: 1

   * - Profile
     - Taps (ns / dB)
     - RMS delay spread
   * - short
     - 0/0, 30/-2, 70/-5, 120/-9, 200/-14
     - 41 ns
   * - medium
     - 0/-1, 110/0, 260/-2, 450/-4, 700/-7, 1000/-11
     - 232 ns
   * - long
     - 0/-2, 350/0, 900/-1.5, 1600/-3.5, 2400/-6, 3300/-9, 4200/-13
     - 945 ns

Testbenches
-----------

Each unit has a testbench under ``dv/tb/<unit>`` with its tests in the
``tests.tsv`` beside it. The model and the stimulus package have self-tests
in ``dv/model/tests.tsv`` and ``dv/stim/tests.tsv``.

The top-level testbench drives ``snp_top`` through a transceiver model, an
APB4 driver and an AXI4-Stream sink. The transceiver model strobes a sample
every tenth cycle, with jitter down to one in eight and a mode that breaks the
eight-cycle rule, and applies the gain word after its latency. The sink
applies random back-pressure, long holds or exactly one stall in four. Bound
checkers watch APB4 and AXI4-Stream. The scoreboard compares every beat with
the model's next beat for the same tag and reports the first mismatch with
its job, symbol and subcarrier. With ``+latency_check`` it also measures
each symbol from its last sample to its last accepted beat and fails the run
past one symbol period (5,480 cycles). ``+latency_from_dmrs`` exempts the data
symbols of a PDSCH job before its first DMRS symbol, which wait for that
symbol by the causal time rule. The run reports them apart with their worst
figure as the specification's limit, and checks every later symbol. Three
monitors run in every top-level test:

* A gate monitor bound into snp_seq fails the run when the FFT or
  input-buffer gate is closed while the FFT holds a request, and counts how
  often each gate was closed and woken.
* A sample monitor bound into snp_seq records every sample offered with
  ``seq_smp_valid`` while ``seq_gate_fe`` is high, which are the samples
  snp_fe takes. Each sample is passed to the model as taken or untaken
  (``snp_model_top_sample_taken``). With DRX off every sample must be taken.
* A monitor bound into snp_seq_drx records the DRX state of every cycle.

Test tiers
----------

Every registered test is in one of two tiers. The CI tier is what ``make
test`` runs and what ``.ci/run`` runs with coverage. It holds every unit test
and the top-level tests that exercise each unit and feature, with
back-pressure, errors and a reset under traffic. The long tier holds the
scenes that repeat a feature over many slots, the further seeds and variants,
and the characterization runs. ``make test-long`` runs it, and it must pass
before a change of the RTL lands. A test keeps its cycle limit, plusargs and
checks in either tier. Every known failure but
``top_search_late_window_bursts5`` is in the CI tier, where it runs and is
reported as ``XFAIL`` (or ``XPASS``).

You put a row in the long tier by writing ``,long`` after its status in
``tests.tsv`` (``must-pass,long`` or ``known-fail,long``). A row without it
runs in CI. A new top-level test that simulates more than about ten slots
should go to the long tier, unless it is the only test that reaches a
feature, a cover point or a mutant.

Every unit test, and so every test that a mutant row names, is in the CI tier,
with 149 of the 214 top-level tests. The long tier holds the other 65:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Long tier
     - CI tier tests of the same feature
   * - Searches: ``top_search_burst``, ``_two_cells``, ``_trial_1``,
       ``_trial_2``, ``_noise_best``, ``_gating``, ``_nco_commit``,
       ``_sco_15``, ``_sco_50``, ``_pdsch``, ``_soft_reset``,
       ``_soft_reset_burst``, ``_straddle_kept``, ``_cfo_0_5``,
       ``_cfo_2_5``, ``_late_window_period_20000``,
       ``_late_window_bursts4``, the known failure ``_late_window_bursts5``,
       ``top_gate_equiv_search`` and the eight
       ``top_search_target_<seed>``, 17 to 80 slots each
     - ``top_search_clean_cfo`` (a whole search, all four SSBs found),
       ``_first_burst``, ``_straddle_replaced``, ``_cfo_1_5``,
       ``_shared_root``, ``_ssb_bank``, ``_nco_hold``, ``_reset_mid``,
       ``_drx``, ``_window`` (``WINDOW`` 36), ``_late_window`` and the
       known failure ``_shared_root_ids``, the SSB jobs ``top_ssb_job``, ``_pbch``,
       ``_pbch_kssb`` (random back-pressure), ``_pdsch``, ``_pbch_gating``,
       ``_job_gating`` and ``_window`` (``WINDOW`` 0, 18 and 36)
   * - Tracking over 20 to 200 slots: ``top_track_sco``, ``_sco_only``,
       ``_sco_only_random``, ``_drift_gap``, ``_freq_pull``, ``_freq_step``,
       ``_sco_long``, ``_sco_restart`` and ``_timing_type2``
     - ``top_meas_overflow`` (40 slots of SCO tracking, the only test that
       fills the measurement FIFO), ``top_track_timing_dmrs`` and its
       ``_random`` form, ``top_ssb_freq_loop``, ``top_drx_trk_sleep``,
       ``top_drx_loop_drift_sleep``, and the known failures
       ``top_track_cfo_ramp``, ``_random`` and ``_gating``
   * - DRX: ``top_drx_drift``, ``top_ssb_awake_time``, ``top_power_ssb``,
       ``top_drx_ssb_bursts_loop``, ``_sleep_lead``, ``_pdsch_loop``,
       ``_loop_step_sleep``, ``_apb_single_wait``, ``_soft_reset_dmrs3``,
       ``_ssb_loop``, ``top_gate_equiv_drx_order`` and the ``top_drx_fe_*``
       tests except ``top_drx_fe_loops``, ``_loops_64qam`` and
       ``_agc_pending``
     - ``top_drx_schedule``, ``_soft_reset``, ``_hardware_reset``,
       ``_push_wake``, ``_apb``, ``_trk_sleep``, ``_ssb_only``,
       ``_gate_switch``, ``_loop_drift_sleep``, ``top_drx_fe_loops``,
       ``_loops_64qam`` and ``_agc_pending``, and the known failure
       ``top_gate_equiv_drx``
   * - Soft reset with gating: ``top_soft_reset_gating``,
       ``top_soft_reset_gated_dmrs3``, ``_symbols``, ``_tail`` and ``_gap``
     - ``top_soft_reset``, ``top_soft_reset_gated_dmrs``, ``_first`` and
       ``_last``, ``top_gate_equiv_soft_reset_order`` and the known failure
       ``top_gate_equiv_soft_reset``
   * - Random slots with seeds 32, 34, 55 and 62
     - ``top_random_31``, ``top_random_127`` and ``top_random_33``, which
       reaches the two-layer QPSK and full event FIFO cover points

The BER of ``top_track_drift_gap``, the awake time of ``top_ssb_awake_time``
and the DRX front-end BER of ``top_drx_fe_loops_64qam_lead`` are requirement
figures, so they are measured by ``make test-long``.
``top_drx_fe_loops_64qam`` measures the same BER with the scene's own lead in
CI.

Record each run of ``make test-long`` here, with the commit it ran on. The two
rows below are ``.ci/run`` runs in which the tests of today's long tier still
ran in CI. Commit a54514a has the same RTL as the first commit with tiers. No
``make test-long`` has been run yet.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Commit
     - Target
     - Result
   * - e94b143
     - ``.ci/run`` (CI tier of the time)
     - Every test of today's long tier but ``top_track_sco_long`` and the
       eight ``top_search_target_<seed>`` passed.
   * - a54514a
     - ``.ci/run`` (CI tier of the time)
     - The same tests passed.
   * - 9577797
     - ``make test-long`` (in two parts, ``JOBS=2`` then ``JOBS=4``)
     - 61 passed, 0 failed, 1 known failure (``top_search_shared_root_ids``,
       long at that commit). The RTL and the tests are those of 685e34c.
   * - 4494519
     - ``make test-long JOBS=5``
     - 61 passed, 0 failed, in 1,665 s (8,035 s of CPU time). The RTL is
       that of 319b225.
   * - e44eafb
     - ``make test-long JOBS=4``
     - 61 passed, 0 failed, in 1,980 s (7,799 s of CPU time).
   * - c293b13
     - ``make test-long JOBS=7 TESTS="top_search_* top_gate_equiv_search
       top_power_ssb"``
     - 25 passed, 0 failed, in 832 s. The RTL is that of 7957014, whose
       search holds changed after e44eafb. The other 36 long tests were not
       run again.

Running the tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it does
   * - ``make test JOBS=<n>``
     - Runs the CI tier and ends with ``N passed, N failed``. The long tests
       left out are named at the start and above the summary line.
   * - ``make test TESTS='<names or globs>'``
     - Runs the tests named.
   * - ``make test-long JOBS=<n>``
     - Runs the long tier.
   * - ``make test COVERAGE=1``
     - Runs the CI tier with coverage collection (see `Coverage`_).
   * - ``make coverage``
     - Merges and checks the coverage data without running a test.
   * - ``make formal FORMAL_JOBS=<n>``
     - Runs the proofs, on a quarter of the cores by default.
   * - ``make mutants ROWS="M034 M035"``
     - Runs the mutant rows named, or every row without ``ROWS``.
   * - ``make mutants-equiv``
     - Proves the equivalent mutant rows in ``dv/formal/equiv``.
   * - ``make mutants-draw UNIT=<unit> N=<count> TEST=<tests>``
     - Draws new mutant rows.
   * - ``make targets``
     - Measures the cell-search target on the model.
   * - ``make sweep SEEDS=100-199 JOBS=4``
     - Runs the random-slot case over a seed range (the defaults shown),
       prints each seed's result and a summary, and fails if any seed fails.
       The runs are kept in ``build/sweep``.
   * - ``python3 scripts/run_tests.py <test>``
     - Runs one test. ``--all`` runs both tiers, ``--coverage`` collects
       coverage and ``--stop-on-failure`` starts no test after a failure.

``JOBS=<n>`` builds ``n / 2`` testbenches at a time with two compile jobs each
and runs up to ``n`` tests at a time. A long test times out after 3,600 s
(``--long-timeout`` or ``SNP_LONG_TEST_TIMEOUT``), also when you name it on
the command line, and any other test after 900 s (``--timeout`` or
``SNP_TEST_TIMEOUT``).

The runner builds each testbench once and starts each test as soon as its
testbench is built, longest first by the CPU time recorded in
``build/test_times.tsv``. A test with no recorded time is ranked by its cycle
limit. The results of the last run are in ``build/test_results.tsv``. Gold
sequences from py3gpp are kept in ``build/stim_cache``, one file per
``c_init`` under the py3gpp version, which saves each ``rs_*`` test about
24 s of CPU time. The case file of ``rs_type1`` is the same with and without
the store, which does not cover the ``nrPBCHDMRS`` work of ``rs_pbch`` or the
direct ``nrPRBS`` check of ``rs_gold``. ``SNP_STIM_CACHE`` names another
folder, and an empty value turns the store off.

The top-level testbench takes these plusargs beside those of each scene:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+gate_equiv``
     - Runs the scene again with ``GATE_CFG`` 0 and compares the traces
       (see `Gating equivalence`_).
   * - ``+equiv_apb_order``, ``+equiv_untimed``
     - Compare register accesses and IRQ falls, or every kind of item, in
       order only.
   * - ``+drx_off=1``
     - Leaves the DRX registers out of the setup and turns the sleep checks
       off.
   * - ``+drx_loopback=1``
     - Keeps the DRX registers from the block and reads ``DRX_STATUS`` and
       ``DRX_SLEPT`` from the model, so the sleep checks run on the model's
       own sleeps. The gate leads are not checked.
   * - ``+nco_check``
     - Compares the increment into snp_fe with ``NCO_INC`` at every taken
       sample.
   * - ``+trk_every_boundary``
     - Requires snp_trk to be clocked at every slot boundary, in sleep too.
   * - ``+fe_pending_drains=1``, ``+fe_waking_samples=1``
     - Fail the run unless a drain begins with an AGC change pending in the
       model, or unless untaken samples are seen while waking.
   * - ``+ready_percent=N``
     - With ``+ready=random``, holds ``TREADY`` high in ``N`` percent of
       cycles (70 by default). The run fails on any other sink mode or on
       ``N`` outside 1 to 100.
   * - ``+symbol_evm_spread_centi_db=N``
     - Prints the EVM of every OFDM symbol of every job with equalized
       output and fails the run if one lies more than ``N`` / 100 dB above
       the EVM over all symbols.
   * - ``+strobe_range=A,B``
     - With ``+strobe=jitter``, draws every strobe gap from ``A`` to ``B``
       cycles instead of 8 to 12.
   * - ``+all_samples=1``
     - Sends every sample of the scene before the beat check, for scenes
       whose jobs have too few beats to keep the run going.
   * - ``+gain_windows=1``
     - Fails the run when the gain at the ADC changes on a sample inside an
       FFT window other than its first sample. The gain at the ADC is
       ``trx_gain`` delayed by the latency that the transceiver model
       applies. The testbench places every slot boundary and window advance
       from the APB writes seen at the port by the shadow rule of
       :doc:`interface`, and the run fails if they differ from the model's
       boundaries. The windows are those of every job that is not rejected,
       and for a search the four windows of every SSB that the stimulus
       sends in a period that takes a burst. A run with no window, no gain
       change, a write to ``TIMING``, ``WINDOW`` or ``CTRL`` within a cycle
       of a commit, or ``TRK_CFG.SCO`` or ``TIMING`` set also fails, because
       the check cannot be made.
   * - ``+repeat_set=PATH=VALUE;...``
     - With ``+test=search_repeat``, generates the search case a second time
       with these overrides as well and runs it again after a hardware
       reset. The run fails if the second stimulus departs from the first
       before the end of period ``BURSTS`` or the last window of an SSB sent
       in that period, or if the two runs give different records, events,
       ``STATUS``, ``IRQ_STATUS`` or ``SEARCH_STATUS``. With
       ``+expect_overrun=1`` each run must also set ``STATUS.FFT_OVERRUN``
       and ``IRQ_STATUS.OVERRUN``. Every search window that snp_seq hands to
       snp_fft is logged with its 16-bit age, and its completion with the
       overrun flag.
   * - ``+gain_search_tolerance=N``
     - Leaves out the first and last ``N`` samples of every search window
       (8 by default), because a candidate's timing can differ from the
       transmitted PSS by a few samples. Windows of candidates that no
       transmitted SSB explains are not checked.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Tests
     - What they check
   * - ``common_*``
     - Multiplier against ``*`` at the extremes, FIFO against a queue model,
       RAM wrappers with masks, sleep losing contents and macro tiling,
       glitch-free clock gate, reset synchronizer.
   * - ``fe_*``
     - Every front-end output bit-exact (buffer words, search tap, symbol
       records, gain word). NCO phase across an increment change, AGC landing
       exactly on a CP start at latencies 0, 1, 37 and 255 with steps in
       mid-slot, manual gain, IQ convergence, DC removal, resets.
   * - ``fft_*``
     - Both antennas against a double-precision DFT with a derived error
       bound and bit-exact, forward and inverse, a tone on one antenna and
       noise on the other, back-to-back requests, random buffer stalls,
       overrun, late search requests, CP correlation, resets.
   * - ``grid_*``
     - Stored REs and exponents bit-exact, reader priority and the fixed read
       latency under write traffic, carrier-phase rotation, bank sleep losing
       contents, resets.
   * - ``rs_*``
     - Both RE streams against py3gpp for random parameter sets of both
       configuration types, single and double symbol, PDCCH and PBCH, under
       random back-pressure, and the Gold sequence for random ``c_init``.
   * - ``chest_*``
     - Estimates against the true channel, leakage between two ports of one
       CDM group at window advances of 18 and 36, the time rule in both
       classes, noise variance against the AWGN power, deadlock-free buffer
       use, soft reset, late PDSCH, PBCH estimates of SSB jobs with
       ``K_SSB`` beside a PDSCH job. ``chest_model_*`` compare every estimate
       word and noise value with the model.
   * - ``eq_*``
     - Reciprocal against exact division, post-SINR against the closed-form
       MMSE value on flat channels, every beat of PDSCH, PDCCH and SSB jobs
       bit-exact, the LLR tables of all four modulations, long holds and one
       stall in four, closing beats on a soft reset with two tags open.
   * - ``seq_*``
     - PUSH checks one by one, queue order, dispatch times, lateness, the
       late PDSCH, boundaries with ``D`` stepping up and down, shadow commit
       with a write in the commit cycle, soft reset, status and events,
       strobe gaps, the late flag of search windows requested up to 100,000
       samples after their first sample, of windows that passed before their
       held take loaded and of windows that the symbol records skip.
   * - ``pss_*``, ``sss_*``, ``trk_*``
     - Described on :doc:`pss`, :doc:`sss` and :doc:`trk`. The
       ``sss_*_model`` tests are bit-exact against the model, and the other
       ``sss_*`` tests check records against the stimulus.
   * - ``tables_pss_ref``
     - Every word of the snp_pss reference sign table against the signs of
       the 128-point PSS from py3gpp's ``nrPSS``.
   * - ``model_selftest``, ``stim_selftest``
     - The model against hand-worked values and a double-precision DFT, and
       the stimulus against py3gpp and its own demodulator.
   * - ``model_search_sequences``, ``model_search_detect``
     - The model's PSS, SSS and PBCH DMRS against py3gpp, the PSS sign
       reference against the snp_pss page, ``L(x)`` and the record layout,
       snp_sss on a hand-built grid against double precision, and a search
       and an SSB job on a clean SSB through the job-level model.

Top-level tests
---------------

All top-level tests are listed in ``dv/tb/top/tests.tsv``, and every one
compares every beat with the model. The corner cases are:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_gating_full``
     - A full-allocation two-layer slot with ``GATE_CFG.GATING`` set, every
       unit closed and woken, the latency target at one stall in four from
       the first DMRS symbol on.
   * - ``top_latency_first_dmrs``, ``top_latency_first_dmrs_256qam``
     - 64QAM and 256QAM, two layers, symbols 0 to 13 with DMRS in symbols 2
       and 11 and data beside it (``CDM_NODATA`` 1), one stall in four. Symbol
       2 leaves behind the 1,200 beats of symbols 0 and 1 and must still meet
       the latency target.
   * - ``top_latency_first_dmrs_pos3``
     - The same 64QAM slot with DMRS in symbols 3 and 11, so symbol 3 leaves
       behind three data symbols and must still meet the latency target.
   * - ``top_latency_first_dmrs_one_layer``,
       ``top_latency_first_dmrs_pos3_one_layer``
     - The same slot with one layer (port 0), DMRS in symbol 2 or 3.
   * - ``top_latency_first_dmrs_type2``,
       ``top_latency_first_dmrs_pos3_type2``
     - Configuration type 2 with two layers in CDM group 0 and data in
       groups 1 and 2, DMRS in symbol 2 or 3.
   * - ``top_latency_first_dmrs_pos3_256qam``
     - 256QAM, two layers, DMRS in symbols 3 and 11.
   * - ``top_latency_first_dmrs_pos3_strobe8``
     - The 64QAM slot with DMRS in symbol 3 and strobes every 8 cycles. The
       limit stays at 5,480 cycles.
   * - ``top_latency_first_dmrs_pos3_random_ready``
     - The 64QAM slot with DMRS in symbol 3 and the decoder stalling one
       cycle in four at random (``+ready=random +ready_percent=75``).
   * - ``top_latency_double_dmrs`` (known failure)
     - The 64QAM slot with double-symbol DMRS pairs in symbols 2 and 3 and
       in 11 and 12, with data beside them.
   * - ``top_gating_gaps``
     - Six slots with jobs in four, so the units close and the input buffer
       sleeps in the idle slots.
   * - ``top_gating_switch``
     - ``GATING`` set at the edge a window completes and 40 and 100 cycles
       later, with a request inside the FFT.
   * - ``top_gating_late_pdsch``
     - A PDCCH capture with gating on, the FFT the only busy unit until the
       late PDSCH reads the captured symbols.
   * - ``top_late_pdsch_next_dmrs``,
       ``top_late_pdsch_next_dmrs_two_layers``
     - A late PDSCH pushed 300 samples into the next slot, whose only DMRS
       symbol is symbol 13 (pairs at 0, 3 and 12 beside a two-layer late
       PDSCH), with ``GATING`` set. The late PDSCH must meet the latency
       target from its push (``+latency_tags``), and the job of the slot
       after must get a bank.
   * - ``top_pdsch_one_rb_type2``, ``top_pdsch_one_rb_type2_two_layers``
     - One RB of type 2 at 5 dB SNR on a flat channel in ten slots, with
       ``FORMAT`` 1. The mean SINR field of each layer must lie within 3 dB
       of the closed-form MMSE value (``+sinr_tolerance_centi_db``).
   * - ``top_gating_clear``
     - ``GATING`` cleared at the edge a window completes and 40, 100, 200
       and 400 cycles later, set again 60 samples after each. At least four
       clears must meet a request inside the FFT.
   * - ``top_soft_reset_gated_dmrs``, ``_symbols``, ``_tail``, ``_first``,
       ``_gap``, ``_last``
     - A soft reset with ``GATING`` set at a chosen sample of a job with DMRS
       in symbols 2, 7 and 11, ``axis_tready`` held for 4,000 or 30 cycles.
       Open packets must close as specified, the first access after the
       reset must behave normally, and a second job must be bit-exact.
   * - ``top_soft_reset_grid_bins``, ``top_soft_reset_eq_read``
     - A soft reset at strobes every 8 cycles while the bins of symbol 2 of
       slot 1 pass into the grid (``WINDOW`` 17), and while snp_eq reads
       symbol 1 of slot 1. The job of slot 2 must be bit-exact.
   * - ``top_hardware_reset_gating``
     - ``top_hardware_reset`` with ``GATING`` set.
   * - ``top_power_full``, ``top_power_ssb``
     - The two schedules of ``make power`` without the trace.
   * - ``top_gate_equiv_dmrs3``, ``_search``, ``_soft_reset`` and ``_drx``
       (the last two known failures)
     - Gating equivalence on a PDSCH with DMRS in symbols 2, 7 and 11, a
       search cut to 17 slots, a soft reset in mid-job and DRX sleep.
   * - ``top_gate_equiv_soft_reset_order``, ``top_gate_equiv_drx_order``
     - The same two scenes compared in order only, so a change of contents
       still fails.
   * - ``top_timing_dmrs``
     - ``TIMING`` and ``WINDOW`` moves committed at boundaries followed by a
       DMRS symbol, with writes in the cycle before a commit and in the
       commit cycle, checked against the shadow rule.
   * - ``top_timing_step_early_547``, ``_546``, ``_545``, ``_530``,
       ``_300`` and ``top_timing_step_late_475``
     - ``TIMING`` moved by -547 to +475 samples at the boundary of slot 2,
       the cell moved with it (``slot_moves`` of the scene). Symbol 13 of
       slot 1 is then 1 to 1,023 samples long, and every symbol of the jobs
       of slots 1 and 2 must stay within 3 dB of the EVM over all symbols.
   * - ``top_negative_boundary``, ``top_negative_boundary_origin``
     - ``ORIGIN`` 0 with ``TIMING`` -1,000, and ``ORIGIN`` 266 with
       ``TIMING`` -1,517, so the first boundary lies below zero. The slot 0
       job must be rejected late at once and the slot 1 job dispatched at
       ``T + D - LEAD`` with every beat bit-exact.
   * - ``top_agc_step_data``, ``top_agc_step_interpolate``
     - An AGC step on symbol 2 of a job whose DMRS is in symbol 0 (and 9),
       so the grid compensates the gain inside a job.
   * - ``top_agc_step_64qam``, ``top_agc_step_64qam_flat`` and their
       ``_evm`` forms
     - The same step with 64QAM at 30 dB, against the slot without it. No
       wrong sign in either. EVM -32.66 dB with the step, -32.67 dB without.
   * - ``top_agc_early_boundary_200``, ``_53`` and ``_432``
     - A 16QAM job over RB 0 to 9 in slot 1 and another from symbol 1 of
       slot 2, at 37 dB with the AGC on (``TARGET`` 36, ``HYST`` 2).
       ``TIMING`` written in slot 0 brings the boundary of slot 2 200, 53 or
       432 samples earlier, with ``LATENCY`` 16, 5 or 29, and the cell moves
       with it. A tone on carrier subcarrier 250, 6 dB below the cell, rises
       to 12 dB above it from symbol 12 of slot 1, so the AGC steps down.
       With ``+gain_windows=1`` and no wrong sign allowed, because the
       expected count of wrong 16QAM bits at 37 dB is far below one.
   * - ``top_agc_early_boundary_200_evm``
     - The 200-sample scene with equalized symbols. Every symbol must stay
       within 3 dB of the EVM over both jobs.
   * - ``top_agc_early_boundary_window``
     - The 200-sample scene with ``WINDOW`` 36.
   * - ``top_agc_early_boundary_manual``
     - The 200-sample scene with ``AGC_CFG.ENABLE`` low, ``MANUAL`` 16 from
       the start and ``MANUAL`` 6 written in slot 1, so that it commits at
       the early boundary.
   * - ``top_agc_early_boundary_547``, ``_547_window``
     - The scene with the boundary 547 samples earlier, with ``WINDOW`` 0
       and 36, so that symbol 13 of slot 1 is one sample long.
   * - ``top_nco_step``
     - ``NCO_INC`` changed in four slots of traffic, with writes one cycle
       before and in the commit cycle.
   * - ``top_random_127``
     - A job context reused by the next slot while the previous slot still
       holds its bank.
   * - ``top_chest_no_data``
     - A one-RB PDSCH in each of slots 1 to 3 whose only symbol, symbol 0,
       is its DMRS symbol (type 2, ``PORT`` 2, two layers, 256QAM,
       ``CDM_NODATA`` 3), so no job has a data RE. ``GATING`` set, ``DEADLINE`` 11,062 and strobes
       every 8 to 10 cycles. Every job must finish with its event and no
       bound checker may fire.
   * - ``top_chest_dmrs_many_5``, ``top_chest_dmrs_many_8``
     - Six slots of random PDSCH jobs with single DMRS symbols in 4 to 14
       symbols of each job (``random.dmrs_symbols`` of the scene), so some
       jobs have no data RE at all. ``GATING`` set, strobes every 8 to 10
       cycles and random back-pressure.
   * - ``top_chest_open_read``
     - Two slots, each with a PDCCH over 25 RBs in symbols 0 and 1, a
       two-layer 64QAM PDSCH of type 2 over RBs 0 to 4 in symbols 2 to 13
       with DMRS in symbols 2 and 7, and an SSB job in symbols 8 to 11 from
       RB 5. ``WINDOW`` 2, ``GATING`` set, strobes every 8 to 10 cycles and
       ``axis_tready`` high in one cycle of four at random, so snp_eq reads
       many estimates while they are still open.
   * - ``top_meas_overflow``
     - 39 tracking records with ``TRK_CFG.RECORD`` set fill the 32-record
       measurement FIFO unread. ``MEAS_STATUS`` (32 held, 7 dropped),
       ``STATUS.MEAS_OVERFLOW``, ``IRQ_STATUS.MEAS`` and ``irq`` are checked,
       and the 32 records drain in slot order, each equal to the model's.

Gating equivalence
~~~~~~~~~~~~~~~~~~

With ``+gate_equiv`` the testbench first runs the same scene with
``GATE_CFG`` 0 as a second process in a folder of its own. Both runs write a
trace of every accepted beat, every edge of ``irq`` and of the gain word, and
every completed APB access, each with its cycle. ``dv/tb/top/gate_equiv.py``
compares them, and the gated run must match cycle for cycle. In DRX scenes the
sleep polls are left out, and register accesses and IRQ falls are compared in
order only. Random back-pressure is not used, because two runs of an
otherwise equal scene then differ in beat times.

Tracking, estimator classes and FFT scaling
-------------------------------------------

``python3 -m dv.stim.track_cases`` writes the tracking scenes into
``dv/tests/cases``. In the middle of every slot the testbench compares
``TRK_FREQ``, ``TRK_SCO`` and ``TRK_TIMING`` with the model, which runs the
loops from the same samples, and at the end it checks the loop outputs
against the injected offsets. Jobs after the fourth slot are pushed 11,520
samples ahead of their slot to stay within the queue depth, and the event
FIFO is read once per slot. The first delay measurement has no reference, so
every scene with ``SCO`` on ends with ``STATUS.MEAS_MISSING`` set in both the
block and the model. The drift scenes use a window advance of 8 samples,
because an early path with no advance puts the next cyclic prefix into the
window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``top_track_cfo_ramp``, ``top_track_cfo_ramp_random`` and
       ``top_track_cfo_ramp_gating`` (known failures)
     - A CFO from 1,500 Hz rising by 10 Hz per ms over 16 slots, DMRS in
       symbols 2 and 11, ``FREQ`` on with ``FREQ_KP`` 1, with random
       back-pressure or ``GATING`` in the variants. ``NCO_INC + F`` must end
       within 60 Hz of the CFO.
   * - ``top_track_sco``, ``top_track_sco_long``
     - 20 ppm sample-clock offset over 40 and 200 slots (about 30 minutes)
       with ``SCO`` and ``TIMING`` on, BER below 10^-3, drift rate within
       0.5 ppm of the offset.
   * - ``top_track_sco_only``, ``top_track_sco_only_random``
     - The same offset over 40 slots with ``SCO`` alone, with random
       back-pressure in the second. Both must give the model's per-slot
       ``F``, drift rate, ``G`` and gain word (``track.log``).
   * - ``top_track_timing_dmrs``, ``top_track_timing_dmrs_random``
     - A first path 7 samples late, ``WINDOW`` 18, ``TIMING`` on (``TIME_K``
       0, no hysteresis), DMRS in symbols 0 and 7, so the window move lands
       on a DMRS symbol. ``G`` must end at 7.
   * - ``top_track_drift_gap``
     - 50 ppm offset, ``SCO`` alone (``SCO_K`` 1), jobs in slots 0 to 11 and
       40 to 45 in class INTERPOLATE, awake through the gap. ``G`` must end
       within 3 samples of the cell's drift (-17 samples), and every job
       after the gap must dispatch on the model's ``T + D`` with BER below
       10^-3 (212 wrong signs of 259,200).
   * - ``top_track_sco_restart``
     - The scene of ``top_track_sco`` with ``RECORD`` set and jobs in slots
       0 to 7 and 50 to 57. ``CTRL.ENABLE`` is cleared 5,000 samples into
       slot 8 and set again 6,000 samples before slot 50. ``ORIGIN`` stays
       unchanged, as software that keeps its slots on one grid would leave
       it, so the block resumes at slot 50 after 40.6 slots without
       boundaries. The cell timing moves by 6.6 samples between the delay
       measurements of slots 7 and 50, while the drift accumulator holds.
       The tracking records are read in every slot and must equal the
       model's. Every ``TRK_SCO`` read and record from slot 6 on must lie
       within 5 ppm of the offset, at least four records after slot 50 must
       carry the sample-clock bit, and the BER must stay below 10^-3.
   * - ``top_track_freq_pull``
     - A 300 Hz residual after search (``NCO_INC`` at 1,200 Hz, CFO
       1,500 Hz), ``FREQ`` on, ``FREQ_KP`` 1. ``NCO_INC + F`` must come
       within 5 Hz of the CFO eight slots after the error appears and stay
       there. The LLR signs of slots 8 to 19 are counted.
   * - ``top_track_freq_step``
     - The loop locked, then ``NCO_INC`` moved by 300 Hz at slot 8.
   * - ``top_wiener_ds<d>_snr<s>``
     - One QPSK layer, class forced (0 on the short profile at 24 dB, 1 and
       2 on the medium profile stretched to 150 and 400 ns RMS at 15 and
       8 dB, 3 on the long profile at 2 dB). The EVM must not exceed the
       double-precision EVM of the linear set on the same samples.
   * - ``top_wiener_ds<d>_snr<s>_accuracy``
     - The same scenes within 0.5 dB of double precision of the class set.
   * - ``top_accuracy_window``
     - The 64QAM two-layer accuracy scene with ``WINDOW`` 18 and the
       measured SNR class, within 0.5 dB of double precision.
   * - ``top_fft_one_rb_full``
     - One RB on an empty carrier 6 dB below full scale, no stored grid RE at
       a 16-bit limit, EVM within 0.5 dB of double precision.
   * - ``top_fft_overrun_forced``
     - The FFT request handshake held idle from both sides for 1,800 samples
       while symbol 3 waits. Its REs must be zero and its beats flagged as
       the model computes them (300, at least one required), with
       ``STATUS.FFT_OVERRUN``, ``IRQ_STATUS.OVERRUN``, ``irq`` and event
       code 1.

No schedule that snp_seq admits overruns the input buffer, so
``top_fft_overrun_forced`` forces the fault. The force is applied and released
on the falling edge, because at the rising edge the request FIFO of snp_seq
sees another pop than its checker samples (``a_count_step``).

Search and SSB tests
--------------------

The search scenes carry an SSB burst set of TS 38.213, 4.1 case A (L = 4,
SSBs in symbols 2 and 8 of two consecutive slots) with py3gpp PSS, SSS and
PBCH DMRS and random QPSK PBCH data, through the channel profiles with AWGN
per antenna, CFO, IQ imbalance and the upconversion phase at 2,140 MHz.
Software reads every record over ``MEAS0`` to ``MEAS3``, and the testbench
compares it bit for bit with the model's next record. Each found record must
also name the identity, SSB index and half-frame of a transmitted SSB within
16 samples of word 1, with the CFO within 5 % of a subcarrier spacing (2 %
for SSB jobs). A failure gives the scene, the expected record and the record
seen. Every hardware reset is followed by a ``SEARCH_CFG`` read in its first
cycle.

The tests use a ``SEARCH_PERIOD`` of 8 ms (61,440 samples) with the cell's
burst period to match. Candidates are taken at the start of period 2, so a
search with ``BURSTS`` of ``n`` reads SSS bursts in periods 2 to ``n``. The
SSS work of four candidates (about 6.8 ms) fits in one period. The model, like
the block, holds a take behind windows that are still open, so both transform
every candidate in every taken burst. The rows from ``top_search_first_burst``
to ``top_search_drx`` also set ``+nco_check``, except
``top_search_shared_root_ids``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_search_burst``
     - Cell 301, short profile at 10 dB, CFO of 1.5 spacings, IQ imbalance
       with blind correction, two SSS bursts, all four SSBs found.
   * - ``top_search_two_cells``
     - Cells 100 and 301 on PSS root 1, 300 samples and 3 dB apart, SSBs 0
       and 1 each, both found. A record naming the other cell at a shared
       timing is reported, not failed.
   * - ``top_search_first_burst``
     - A co-timed cell of the same root, 1.5 dB stronger, sends only in the
       first SSS burst, so that burst ranks its identity first. The coherent
       sums over two bursts must name cell 301.
   * - ``top_search_straddle_kept``
     - The PSS of cell 100 lies 700 samples before every period end and is
       kept as a candidate (cell 737 silent).
   * - ``top_search_straddle_replaced``
     - The same PSS replaced by cell 737, which rises by 18 dB after the
       first period.
   * - ``top_search_cfo_0_5``
     - CFOs on a hypothesis boundary, one cell at +0.5 and one at -0.5
       spacings at 0 dB, ``NCO_INC`` at 0.1875 spacings. The record CFO is
       absolute and within 2 % of a spacing.
   * - ``top_search_cfo_1_5``
     - The same at +1.5 and -1.5 spacings.
   * - ``top_search_cfo_2_5``
     - The same at +2.5 and -2.5 spacings.
   * - ``top_search_shared_root``
     - Cells 100 and 301 on root 1, 12 samples (3 decimated samples) and
       6 dB apart. A candidate on each PSS timing and none shared, cell 100
       found on its own timing.
   * - ``top_search_shared_root_ids`` (known failure)
     - Both identities found, each record within 4 samples of its own cell's
       PSS (see :doc:`known_issues`).
   * - ``top_search_ssb_bank``
     - An SSB job on the serving cell in the other bank, in the slot of the
       first SSS burst, PBCH LLR signs against the sent bits.
   * - ``top_search_nco_hold``
     - ``NCO_INC`` written before two boundaries inside bursts of the first
       SSS period. The commit waits for the third boundary, and the records
       stay absolute.
   * - ``top_search_reset_mid``
     - A soft reset in the middle of the first of two SSS periods, while
       snp_sss reads the burst. No record and no event of the search, then a
       PDSCH on the grid the search held, ``NCO_INC`` on the cell's CFO.
   * - ``top_search_drx``
     - DRX sleep before and after the search, then a PDSCH that wakes the
       block, ``NCO_INC`` on the cell's CFO from the start.
   * - ``top_search_agc_step``
     - SSBs 0 and 1 in a ``SEARCH_PERIOD`` and burst period of 5 ms, two
       ``BURSTS``, with the block's slots 300 samples after the cell's.
       ``AGC_CFG.MANUAL`` 4 commits at the boundary of slot 5, so the gain
       step lands on symbol 2 of that slot, inside the first window of the
       SSS burst of SSB 0 (``+gain_windows=1``).
   * - ``top_search_gain_dropped_take``
     - ``SEARCH_PERIOD`` 3,500 and ``BURSTS`` 3 with no cell, the AGC on
       (``LATENCY`` 130) and a 12 dB level step at sample 7,360. Every take
       of marker 2 starts within 2,048 samples of its candidate's burst of
       marker 1 and is dropped, so the gain hold ends with the bursts of
       marker 1 and ``trx_gain`` must follow the model.
   * - ``top_search_period_4500`` (known failure)
     - The same scene with ``SEARCH_PERIOD`` 4,500, so that the takes of
       marker 2 load. The search must end with its records and event, equal
       to the model's.
   * - ``top_search_late_window``
     - Four cells at 30 dB, each with one SSB every 28,000 samples and a
       CFO below half a spacing, their PSS 300, 1,100, 1,900 and 2,700
       samples into each search period. The search (``SEARCH_PERIOD``
       28,000, ``BURSTS`` 3, ``GATING`` 1, strobes every 8 cycles) runs
       twice from a hardware reset, and the second stimulus adds noise at
       20 times the cells' amplitude from sample 95,680, after every sample
       that can reach a record. Both runs must give the same four records,
       events and status, with ``STATUS`` 0x020 and ``IRQ_STATUS.OVERRUN``
       set, and each record must name a transmitted cell. The records are
       not compared with the model, because it serves a candidate as soon
       as its windows are complete and has no snp_sss read time, so at this
       ``SEARCH_PERIOD`` its records differ from the block's (see
       :doc:`known_issues`, Search period against the snp_sss time).
   * - ``top_search_late_window_period_20000``
     - The same cells and search with SSBs and ``SEARCH_PERIOD`` every
       20,000 samples, and the noise from sample 71,680. One window of
       candidate 2 is requested 65,593 samples late, so its 16-bit age has
       bit 15 clear.
   * - ``top_search_late_window_bursts4``
     - The search of ``top_search_late_window`` with ``BURSTS`` 4 and the
       noise from sample 123,680. Held takes of the higher candidates load
       after their windows have begun, and the search must still end with
       the same four records in both runs.
   * - ``top_search_late_window_bursts5`` (known failure)
     - The same with ``BURSTS`` 5 and the noise from sample 151,680. A
       candidate meets a third take with one held, and ``a_one_held_take``
       stops the run.
   * - ``top_ssb_job``, ``top_ssb_pbch``
     - SSB 0 and 3 of the second half-frame (``K_SSB`` 6), residual CFO
       150 Hz, records and PBCH beats bit-exact. ``top_ssb_pbch`` also
       requires every LLR sign to equal the PBCH bit sent.
   * - ``top_ssb_pbch_kssb``
     - The SSB at carrier subcarrier 59 (``RB_START`` 4, ``K_SSB`` 11),
       random back-pressure.
   * - ``top_ssb_pdsch``
     - An SSB job ahead of a 2-RB PDSCH job of the same slot, beats
       interleaved, one stall in four, the latency of every symbol checked.
       The PDSCH has data in its DMRS symbol, the PSS symbol, so it must not
       wait for the first PBCH estimate.
   * - ``top_ssb_pdsch_dmrs9``, ``_dmrs9_pdsch_first``, ``_dmrs4``,
       ``_dmrs5``
     - An SSB job in symbols 2 to 5 beside a 3-RB PDSCH whose only DMRS
       symbol is 9, 4 or 5, strobes every 8 cycles, both push orders for
       symbol 9. snp_eq needs the PDSCH page while later PBCH pages wait for
       the PBCH buffer.
   * - ``top_ssb_pdsch_double_sinr``
     - An SSB job in symbols 8 to 11 pushed ahead of a two-layer PDSCH with
       the double-symbol pair 8 and 9 at 15 dB, ``FORMAT`` 1. The mean SINR
       field of each layer must lie within 3 dB of the closed-form MMSE value
       that the stimulus computes from the sent grid and the noise power.
   * - ``top_pdsch_double_overlap``
     - A PDSCH with the overlapping pairs 2 and 3, and 3 and 4, must be
       refused with ``PUSH_MALFORMED``, and the next slot's PDSCH must run.
   * - ``top_ssb_pbch_gating``, ``top_ssb_job_gating``
     - The schedule of ``top_ssb_job`` with ``GATING`` set and DRX off.
   * - ``top_search_pdsch``
     - A search and a later PDSCH job (cell 17 at 25 dB, CFO 0.3 spacings).
       The BER is not limited, because the scene leaves ``NCO_INC`` at zero
       and a search never loads it, so the PDSCH keeps the cell's CFO.
   * - ``top_search_clean_cfo``
     - Cell 17 without the PDSCH, all four SSBs found with the CFO within
       2 % of a spacing.
   * - ``top_search_nco_commit``
     - Cell 17 with SSBs in the first slot of a period, right after the
       period marker, taken in the burst of that period (``BURSTS`` 3), and
       all four found within 5 % of a spacing.
   * - ``top_search_soft_reset``
     - A soft reset at sample 78,000, in the first SSS period, PDSCH in
       slot 20. The block must be idle (``CTRL`` 1, no search, queue empty, no record),
       the first access after the reset normal, and the PDSCH pushed again
       bit-exact.
   * - ``top_search_soft_reset_burst``
     - The same at sample 71,000, in the first transformed burst of the
       ``top_search_pdsch`` schedule, inside its first SSS burst.
   * - ``top_search_gating``
     - ``GATING`` set and cleared nine times during a search, once while SSB
       symbols are transformed, all four SSBs found.
   * - ``top_search_trial_1``, ``top_search_trial_2``
     - The first two trials of the cell-search target, with 8 ms periods and
       two SSS bursts.
   * - ``top_search_sco_15``, ``top_search_sco_50``
     - 15 and 50 ppm sample-clock offset over four bursts, so every SSB
       moves between periods.
   * - ``top_search_noise_best``
     - The best first-period entry is a noise peak (trial seed 6), with
       the records bit-exact against the model.
   * - ``top_search_target_<seed>``
     - Eight trials of the cell-search target over the CFO range, so that
       the model figure of ``make targets`` stands for the RTL.

Cell-search target
~~~~~~~~~~~~~~~~~~

``make targets`` measures the cell-search requirement on the bit-exact model.
200 trials of four 20 ms bursts are about 1.2 x 10^9 clock cycles, far beyond
RTL simulation. Each trial draws from its seed (1 to 200) a cell identity, a
CFO uniform in ±2.5 spacings, a start of the burst set within the first
period and one of the three profiles (static), at -6 dB SNR per antenna with
the upconversion phase at 2,140 MHz. The search runs with the reset values of
``THRESHOLD`` and ``MARGIN`` and ``BURSTS`` 4. The four bursts are the
detection period and three SSS periods. A search that needs a fifth burst
misses on both shares.

The answer is the record with the largest accumulated SSS metric. It is
correct when its found bit is set and it names the identity, SSB index and
half-frame of an SSB transmitted within 16 samples of its word 1. Its CFO is
within the bound when it is within 2 % of a spacing of the transmitted CFO.
The target fails if either share is below 90 %. A run with fewer trials
(``TRIALS=20``), other seeds or another SNR (``scripts/targets.py --snr``) is
a characterization and never passes. Every trial's outcome is kept in
``build/targets/search.json``, and the run ends with a count of the ways the
trials missed.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - ``make targets``, 200 trials, commit 9577797
     - Target
     - Measured
   * - Correct identity and SSB index
     - at least 90 %
     - 80.0 %
   * - Residual CFO under 2 % of a spacing
     - at least 90 %
     - 79.0 %

The target is missed, and because the model follows the snp_pss and snp_sss
pages the misses are the algorithm's (see :doc:`known_issues`). The run took
459 s with two jobs, and no search needed a fifth burst. Its misses were:

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Miss
     - Trials
   * - No record on a transmitted SSB
     - 37 of 40
   * - The right cell, one of them without the found bit
     - 2 of 40
   * - A transmitted SSB with a wrong identity
     - 1 of 40
   * - Right identity, CFO off by about 1,914 units (the fine CFO wrap)
     - 1 of 4
   * - Right identity, CFO off by less than 1,914 units
     - 3 of 4

The options of the correlator were tried on seeds from 1,001, none of them
trial seeds (see :doc:`pss`).

DRX sleep tests
---------------

The DRX tests run ``+test=drx`` on ``dv/tests/cases/drx_*.json``. The
job-level model follows the sleep and wake rules of :doc:`interface` sample by
sample, and the testbench follows every model sleep on the block through the
registers alone:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Fall
     - ``DRX_STATUS`` is read back to back from the model's fall until the
       block reads asleep. ``DRX_SLEPT`` then gives the fall, which must lie
       from one sample before to 4 after the model's, because the block
       decides per cycle once its units are idle.
   * - Wake
     - Within one sample of the model's, which is the head job's
       ``T + D - LEAD`` less the largest unit lead, or a push.
   * - ``DRX_SLEPT``
     - After a wake, the samples from the block's fall to the model's wake
       within one, plus one per wake that fell asleep again at the same count
       (a distant push, a soft reset).
   * - In sleep
     - Both registers read every 2,048 samples, and ``G`` of ``TRK_TIMING``
       compared with the model at each fall and wake.
   * - Unit gates
     - After a head-job wake the snp_fe and snp_fft gates must have stayed
       closed from the fall and opened within a sample of their own lead
       (``DRX_LEAD0``) before the dispatch.
   * - Sleeps
     - Fewer sleeps checked than the test names fail it.
   * - Untaken samples
     - Fail while awake, more than two in a row in a drain, in the waking
       state at or after the snp_fe lead, and as boundary samples in a drain
       or awake. The model also fails a read of one by an FFT window (from
       the symbol start), a search window or the search taps.

For an untaken sample the model steps the NCO phase by the increment in force,
counts the sample in the symbol timing and the gain change times, and holds
the loops and the measurement. The model has no cycle timing, so it gets
``seq_job_units_idle`` and ``seq_core_idle`` with every sample and starts its
drain from them. Each run reports the untaken samples, those that came with
``seq_smp_valid`` high and the snp_fe gate closed, and the samples awake before
every sleep. snp_seq keeps ``seq_smp_valid`` high in sleep and in a wake
before the snp_fe lead (see :doc:`known_issues`), so those are reported, not
failed.

Every scene sets ``GATE_CFG.GATING``, ``DRX_SLEEP.LEAD`` 2,048, unit leads of
1,100 (snp_fe), 600 (snp_fft), 0 (snp_pss) and 300 (snp_trk) samples and
``WAKE_LEAD`` 256, and sets ``DRX_CFG.ENABLE`` 900 samples before the origin,
after the setup pushes. Only the short-lead tests change the leads. Most
scenes keep the front end without state (DC removal, IQ correction, AGC, the
frequency loop and ``NCO_INC`` at zero), so a sleep leaves no trace in their
samples.

The ``top_drx_fe_*`` tests run every front-end loop through the sleeps on
``drx_fe_loops.json``. Cell 737 sends SSBs every 5 slots with a CFO of
1,200 Hz, matched by ``NCO_INC`` 671,089. SSB jobs in slots 0 and 11 and
full-band QPSK PDSCH jobs in slots 3, 7 and 14 give four sleeps, and the
other slots carry PDSCH without a job, so the AGC never sees noise alone.
The receiver adds DC of 12 and -9 LSB, IQ imbalance of 0.5 dB and 2 degrees,
and level steps of -6 dB and +4.5 dB at samples 31,920 and 62,640. ``FE_CFG``
sets ``DC_SHIFT`` 13, ``IQ_STEP`` 12 and ``IQ_ENABLE``, and the AGC runs with
target 32, hysteresis 1, ``MAX`` 20 and ``LATENCY`` 12, so it also steps in
every SSB slot. The SSB records are checked against the stimulus with the CFO
that ``NCO_INC`` leaves. With ``+drx_off=1`` the scene runs bit-exact with 7
wrong signs of 23,328, which is not explained yet. 16QAM jobs gave 670 to
1,070 ppm wrong signs with DRX off, so the jobs are QPSK.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_drx_schedule``
     - SSB jobs of cell 737 in slots 0, 5 and 10 with a sleep between, every
       record bit-exact. No PBCH beats are compared.
   * - ``top_drx_ssb_only``
     - R6. SSB jobs in slots 0, 1, 5 and 6, awake from 0 to 1 (within
       ``DRX_SLEEP.LEAD``), asleep from 1 to 5, the input buffer asleep once.
   * - ``top_drx_sleep_lead``
     - ``DRX_SLEEP.LEAD`` 24,000, longer than every gap, so the block never
       sleeps and ``DRX_SLEPT`` stays zero.
   * - ``top_drx_apb``, ``top_drx_apb_single_wait``
     - Back-to-back accesses for 40 samples across the first fall and wake
       (``IRQ_MASK`` write and read, ``DRX_STATUS`` read), each complete with
       its data and no ``PSLVERR``. The second holds every access to one
       wait state.
   * - ``top_drx_soft_reset``
     - A soft reset in the first sleep, accesses in the first cycle after it,
       ``DRX_CFG`` kept, queue empty, the later jobs pushed again and
       bit-exact.
   * - ``top_drx_hardware_reset``
     - A hardware reset in the first sleep, ``DRX_SLEEP`` written and read in
       the first cycle after it, reset values, then the scene again.
   * - ``top_drx_drift``
     - R3. -810 ppm, jobs in slots 0 to 5 (``SCO_K`` 1) and 23 and 24 in
       class INTERPOLATE, a sleep of about 121,500 samples. This gives the
       98-sample drift of 5 ppm over 2.56 s. ``G`` must match the model at
       the fall and wake and move within 5 samples of the offset's drift
       (the loop learns 783 of the 810 ppm). The first job after the wake
       must dispatch on time. The BER is not checked.
   * - ``top_drx_gate_switch``
     - ``GATING`` cleared and set with a request inside the FFT in slot 0,
       and in slot 4 after a sleep.
   * - ``top_drx_push_wake``
     - A push 700 samples before ``T`` into an empty sleep wakes the block,
       and the job dispatches at ``T - 256``. A push 10,000 samples early
       wakes the next sleep briefly.
   * - ``top_ssb_awake_time``
     - Three SSB occasions 20 ms apart, each awake at most 7,680 samples
       (1 ms) from wake to fall.
   * - ``top_drx_loop_step_sleep``
     - ``drx_pdsch_loop`` with the cell 5 samples late, frequency and timing
       loops on, ``F`` and
       ``D`` stepping before the first sleep, ``TRK_FREQ`` and ``G`` matched
       after each wake.
   * - ``top_drx_loop_drift_sleep``
     - The same with the drift loop at -810 ppm and a snp_trk lead of 0.
   * - ``top_drx_trk_sleep``
     - A slot-0 report changes ``F`` just before a sleep, snp_trk lead 0,
       ``+trk_every_boundary``.
   * - ``top_drx_boundary_reads``
     - Fifteen PDSCH jobs two slots apart, each alone in the queue through a
       sleep. At the boundary before each job's slot a ``DRX_STATUS`` and
       ``DRX_SLEPT`` read pair ends 7 cycles before to 7 cycles after the
       edge that samples the boundary strobe, one offset per boundary. No
       job may be rejected, and every beat is bit-exact.
   * - ``top_drx_ssb_loop``, ``top_drx_pdsch_loop``, ``top_ssb_freq_loop``,
       ``top_drx_ssb_bursts_loop``
     - The frequency loop update due before a sleep and an ``NCO_INC``
       commit inside it, ``TRK_FREQ`` compared in every slot.
   * - ``top_drx_fe_loops``
     - The front-end scene, BER within 1,000 ppm, so the loop state and NCO
       phase after each wake must equal the model's.
   * - ``top_drx_fe_push_wake``
     - The slot 14 job pushed 1,500 samples early into the last sleep.
       snp_fe must take samples again after the push drain.
   * - ``top_drx_fe_soft_reset``
     - A soft reset at sample 45,000 in the second sleep, which keeps the
       NCO phase and the loops.
   * - ``top_drx_fe_agc_pending``
     - The first step moved to symbol 13 of slot 3, so the AGC change it
       causes targets symbol 1 of slot 4 and is pending through the drain
       and sleep (``+fe_pending_drains=1``).
   * - ``top_drx_fe_loops_nco_off``, ``top_drx_fe_agc_pending_nco_off``
     - The two tests above with the CFO and ``NCO_INC`` at zero.
   * - ``top_drx_fe_short_lead_nco_off``, ``top_drx_fe_short_lead``
     - A snp_fe lead of 300 and a snp_trk lead of 1,100, so 800 untaken
       samples follow each head wake (``+fe_waking_samples=1``), without and
       with the CFO.
   * - ``top_drx_fe_loops_16qam``, ``top_drx_fe_loops_64qam``
     - 16QAM at 25 dB and 64QAM at 30 dB. The limit of wrong signs is the
       99.9 % Poisson bound of the count expected from the SNR, the DC
       residual on subcarrier 0 and two PBCH bits (see :doc:`fe`).
   * - ``top_drx_fe_loops_16qam_lead``, ``top_drx_fe_loops_64qam_lead``
     - The same with a snp_fe lead of 5,200 and 14,000 samples.
   * - ``top_drx_soft_reset_dmrs3``
     - A soft reset in sleep under long holds, then two jobs with DMRS in
       symbols 2, 7 and 11.
   * - ``top_soft_reset_gating``
     - The soft reset of ``top_drx_soft_reset`` with DRX off.
   * - ``top_soft_reset_gated_dmrs3``
     - A soft reset between bursts with every unit gated and random
       back-pressure, then a PDSCH with DMRS in symbols 2, 7 and 11.

Coverage
--------

``make test COVERAGE=1`` runs the suite with line, branch and cover-point
coverage, and ``make coverage`` merges the data of the passing must-pass runs
and checks it against 90 % of the RTL's lines and branches, the exclusions and
the cover points. Known failures run, but their data is not merged. Toggle
coverage is not collected. The rules, the exclusions with their reasons and
the full figures are in ``dv/coverage/README.rst``, and the cover points that
no passing test reaches are in ``dv/coverage/known_misses``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``make coverage``, CI tier, commit c293b13
     - Result
   * - Runs merged
     - 403 of 411 runs, the 8 known failures left out
   * - Line points with the exclusions
     - 98.5 % (2,903 of 2,948)
   * - Branches with the exclusions
     - 96.7 % (2,504 of 2,590)
   * - Line points without exclusions
     - 75.9 %, because the entries of the generated tables
       ``snp_chest_coef.v``, ``snp_chest_interp.v`` and ``snp_chest_mean.v``
       count as lines
   * - Cover points
     - all reached except the known miss ``c_pss_replace``

These cover points depend on one or a few tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reached by
   * - ``c_sss_stale_dropped``
     - ``sss_stale`` once and ``sss_pbch`` four times, through
       ``snp_cover_sss.sv`` bound to snp_sss_ctl
   * - ``c_meas_overflow``
     - ``top_meas_overflow``, 7 times
   * - ``c_trk_report_timing``
     - four must-pass tests, ``top_track_sco`` and ``top_track_timing_dmrs``
       among them, 60 times
   * - ``c_trk_report_freq``
     - the known failure ``top_track_cfo_ramp``, and a passing test at
       0ba7fca
   * - ``c_beat_qpsk_2``, ``c_event_fifo_full``
     - ``top_random_33`` alone in the CI tier
   * - ``c_pss_replace``
     - no top-level test, because a replacement needs five or more search
       periods. ``pss_full`` covers it in the snp_pss testbench.

Formal checks
-------------

``make formal`` runs the SymbiYosys properties of ``dv/formal``, listed with
their results in ``dv/formal/README.rst``. It ends with a line counting the
properties proved without a bound, proved to a depth (with the depths), failed
and undecided, and it fails on any failed or undecided property, a time-out
included. Every property of the gate control (the snp_pss, snp_sss and snp_trk
gates included), the job queue, the output packets and the common FIFO is
proved without a bound. In ``.ci/run`` at commit c293b13 ``make formal FORMAL_JOBS=2`` gave
87 proved without a bound, 0 bounded, 0 failed and 0 undecided.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the tests the row names. With ``ROWS`` the other rows keep
their recorded result. Equivalent rows are proved so in ``dv/formal/equiv``
by ``make mutants-equiv``. ``make mutants-draw`` picks lines with ``shuf``
from a fixed random source, half of them in control logic, and a fault from
the fixed operator list of ``scripts/mutants.py``. At most two rows may carry
a waiver, with its reason in the table.

The 34 rows are 24 on the first eight units, six on the common modules and
four on the search and tracking units. M038 and M039 turn the late decision
of search windows in snp_seq and snp_fft into an and, and
``make mutants ROWS="M038 M039"`` kills both. ``make mutants MUTANT_CORES=2``
at commit 0ba7fca gave 26 killed, 4 proved equivalent and 2 survived (M002
and M013, both waived) on the other 32. M035, a changed word of the PSS reference table, is killed
by ``tables_pss_ref`` and not by the ``pss_*`` tests. M036, on the gate enable
of the snp_sss product window, is killed by the bit-exact ``sss_*_model``
tests and not by the other ``sss_*`` tests.

The rows start one per testbench, longest first by the recorded run times of
their tests, and a recorded survivor leads its testbench because it runs every
test. A row runs its tests two at a time and stops at the first failure.
``MUTANT_CORES`` limits the cores that the rows share. The rows build with
coverage on, as the CI test stage does, so ccache serves the objects of that
stage and only the files that hold the fault are compiled.

CI time
-------

``.ci/run`` installs the packages, checks the tools and starts ``make formal``
in the background in a session of its own. It then runs ``make lint test
elab`` with ``COVERAGE=1``, ``make coverage`` and ``make mutants``, and
collects the proofs last. It stops at the first failing stage, ends the proofs
if they still run, and prints the wall and CPU time of every stage and of the
run. The CPU time counts every process a stage waited for, so it does not
depend on other load. The cores come from ``nproc``, which follows
``taskset``:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Cores
     - ``FORMAL_JOBS``
     - ``JOBS``
     - ``MUTANT_CORES``
   * - 2
     - 1
     - 2
     - 2
   * - 4
     - 1
     - 3
     - 3 while the proofs run, else 4
   * - 8
     - 2
     - 6
     - 6 while the proofs run, else 8

The aim is about half an hour on eight cores and at most 90 minutes on two,
below the two-hour limit of a CI run. The stages below ran as ``CI=true bash
.ci/run`` in a fresh clone at commit c293b13 with an empty ``HOME``, on a
host with eight cores and no other build running.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Stage
     - Wall
     - CPU
     - Result
   * - ``make lint``
     - 17 s
     - 16 s
     - pass, 21 tops
   * - ``make test COVERAGE=1 JOBS=6``
     - 1,198 s
     - 7,129 s
     - 410 passed, 0 failed, 8 known failures, 61 long tests left out
   * - ``make elab``
     - 32 s
     - 34 s
     - pass, 1,297 clock gates held open by ``test_en``
   * - ``make coverage``
     - 27 s
     - 27 s
     - pass
   * - ``make formal FORMAL_JOBS=2``
     - 1,416 s beside the others
     - 773 s
     - 87 proved, 0 bounded, 0 failed, 0 undecided
   * - ``make mutants``
     - 142 s
     - 773 s
     - 26 killed, 4 equivalent, 2 survived and waived
   * - Whole run
     - 1,419 s
     - 8,758 s
     -

The test stage takes 7,129 s of CPU time, 8,758 s with the proofs and
mutants, which projects to about 73 minutes on two cores of its own. No run
was made on two cores, so the 90-minute aim is not shown to be met and it is
listed in :doc:`known_issues`.

Simulation cost
~~~~~~~~~~~~~~~

A top-level test costs 76,800 cycles a slot. Most of the time goes to the
1,297 clock gates under ``snp_top``, because Verilator evaluates the latch and
gated clock of every gate on every edge, whether or not it fires. A bench of
1,024 gated words ran about ten times slower than with enable flops, but
simulating the arrays as enable flops would change the RTL under test. With
``--threads 2`` the same bench took six times the CPU time, so the models stay
single-threaded. The builds are set up as follows:

* Every model is compiled at ``-O2`` (``OPT_FAST`` and ``OPT_GLOBAL`` in
  ``scripts/run_tests.py``), which cut ``top_drx_drift`` from 135 s to 104 s
  and ``top_pdsch_qpsk`` from 13.8 s to 10.4 s.
* Every build passes ``--output-split-cfuncs 2000``, which cut the coverage
  build of ``tb_chest`` from 472 s to 192 s (``chest_flat``, commit
  27cb84c).
* A generated file holding a coroutine of more than 50,000 lines is compiled
  at ``-O0`` from the plain header, and the build log says so (``compiled at
  -O0``). Only ``tb_eq`` and ``tb_seq`` have one, because ``--timing`` makes
  each initial block one coroutine with every task inlined.
* Generated code names its sources relative to the tree, so ccache serves
  every copy. ccache needs the sloppiness ``pch_defines,time_macros`` and the
  two include-file time checks to accept the precompiled header.
* The test stage builds each testbench once, with coverage, for the tests and
  for ``make coverage``.

What is not run
---------------

CI does not run ``make test-long``, ``make sweep``, ``make targets``, ``make
mutants-equiv``, the synthesis and power targets, or the ``+drx_off=1`` and
``+drx_loopback=1`` runs, which are made by hand and are not registered. No
test checks:

* the cell-search target on the RTL, beyond the short trials and the eight
  ``top_search_target_<seed>``,
* ``c_pss_replace`` at the top level,
* the snp_pss and snp_trk DRX leads, because the gate monitor sees only eight
  gates,
* the BER of ``top_search_pdsch`` and ``top_drx_drift``,
* ``seq_smp_valid`` high for untaken samples, which is reported only,
* toggle coverage.
