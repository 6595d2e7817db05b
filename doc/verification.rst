Verification
============

The block is verified against one transaction-level C reference model,
written from this specification and called from the SystemVerilog testbenches
over DPI. The model is bit-exact per job for the front end, the FFT with its
exponents, the grid, the estimates and noise variances, the equalized symbols
and the LLRs, in beat order. It also has a double-precision mode, which the
accuracy test and the theory checks use. Its API and its reading of points
where the specification leaves a choice are in ``dv/model/README.rst``.

Stimulus comes from the Python package ``dv/stim``. py3gpp generates the
PSS, SSS, PBCH and PDSCH DMRS sequences and the resource grids, so the
sequence generators of the block and of the model are checked against an
independent implementation. NumPy builds the channels. The OFDM modulator
applies the per-symbol upconversion phase of TS 38.211, 5.4, so the carrier
phase compensation is exercised. The stimulus runs at test time into
``build/``, and only small scene descriptions are kept in
``dv/tests/cases``.

Every test runs under Verilator with assertions on, with randomized initial
state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``), on a fixed seed, and with a cycle watchdog that
fails the test. ``make test`` runs every registered test outside the long
tier (see `Test tiers`_) and closes with ``N passed, N failed``. A test
registered as a known failure is still run and is listed as ``XFAIL``.
``make test COVERAGE=1`` runs the same tests with coverage collection on
(see `Coverage`_).

Channel profiles
----------------

The project's own tapped-delay profiles, with Jakes fading per tap:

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

SNR is the mean received energy per occupied RE of the serving cell,
averaged over the antennas, over the noise energy per RE.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Tests
     - What they check
   * - ``common_*``
     - Multiplier against ``*`` at the extremes, FIFO against a queue model,
       RAM wrappers with masks, sleep losing contents and macro tiling, clock
       gate without glitches, reset synchronizer.
   * - ``fe_*``
     - Every front-end output bit-exact against the model: buffer words,
       search tap, symbol records, gain word. NCO phase continuity across an
       increment change, AGC landing exactly on a CP start at latencies 0, 1,
       37 and 255 with steps in mid-slot, manual gain, IQ convergence, DC
       removal, soft and hardware reset.
   * - ``fft_*``
     - Both antennas against a double-precision DFT with a derived error
       bound and bit-exact against the model, forward and inverse, a tone on
       one antenna and noise on the other, back-to-back requests, random
       buffer stalls, overrun, CP correlation, resets.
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
       use, soft reset, late PDSCH, PBCH estimates of SSB jobs with ``K_SSB``
       beside a PDSCH job. ``chest_model_*`` compare every estimate
       word and noise value with the model.
   * - ``eq_*``
     - Reciprocal against exact division, post-SINR against the closed-form
       MMSE value on flat channels, every beat of PDSCH, PDCCH and SSB jobs
       bit-exact against the model, the LLR tables of all four modulations,
       back-pressure with long holds and one stall in four, closing beats on
       a soft reset with two tags open.
   * - ``seq_*``
     - PUSH checks one by one, queue order, dispatch times, lateness, the late
       PDSCH, boundaries with ``D`` stepping up and down, shadow commit with a
       write in the commit cycle, soft reset, status and events, strobe gaps.
   * - ``tables_pss_ref``
     - Every word of the snp_pss reference sign table against the signs of
       the 128-point PSS computed from py3gpp's ``nrPSS``.
   * - ``model_selftest``, ``stim_selftest``
     - The reference model against hand-worked values and a double-precision
       DFT, and the stimulus against py3gpp and its own demodulator.
   * - ``model_search_sequences``, ``model_search_detect``
     - The model's PSS, SSS and PBCH DMRS against py3gpp vectors written at
       test time, the PSS sign reference against the snp_pss page, ``L(x)``
       and the record layout, snp_sss on a hand-built grid against double
       precision, and a search and an SSB job on a clean SSB through the
       job-level model.

Top-level tests
---------------

The top-level testbench drives ``snp_top`` through a transceiver model
(strobe every tenth cycle, jitter down to one in eight, a mode that breaks
the eight-cycle rule, and the gain word applied after its latency), an APB4
driver and an AXI4-Stream sink with random back-pressure, long holds and the
exact one-stall-in-four pattern. Bound checkers watch APB4 and AXI4-Stream.
The scoreboard compares every beat with the model's next beat for the same
tag and reports the first mismatch with job, symbol and subcarrier. The
tests are listed in ``dv/tb/top/tests.tsv``. The corner-case tests below
also compare every beat with the model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_gating_full``
     - A full-allocation two-layer slot with ``GATE_CFG.GATING`` set, every
       unit closed and woken, the latency target at one stall in four.
   * - ``top_gating_gaps``
     - Six slots with jobs in four of them, so the units are closed and the
       input buffer sleeps in the idle slots and the sequencer wakes them.
   * - ``top_gating_switch``
     - ``GATING`` set at the edge a window completes and 40 and 100 cycles
       later, with a request inside the FFT.
   * - ``top_gating_late_pdsch``
     - A PDCCH capture with gating on, so the FFT is the only busy unit until
       the late PDSCH reads the captured symbols.
   * - ``top_gating_clear``
     - ``GATING`` set as the base and cleared at the edge a window
       completes and 40, 100, 200 and 400 cycles later, set again 60 samples
       after each. At least four clears must meet a request inside the FFT.
   * - ``top_soft_reset_gated_dmrs``, ``_symbols``, ``_tail``, ``_first``,
       ``_gap``, ``_last``
     - A soft reset with ``GATING`` set, from a chosen sample of a job with
       DMRS in symbols 2, 7 and 11, with ``axis_tready`` held for 4,000 or
       30 cycles. The open packets must close as specified, the first access
       after the soft reset must behave normally, and a second job with the
       same DMRS must then be bit-exact. The log gives the unit gates that
       the soft reset met.
   * - ``top_hardware_reset_gating``
     - ``top_hardware_reset`` with ``GATING`` set.
   * - ``top_power_full``, ``top_power_ssb``
     - The two schedules of ``make power`` (a full-allocation slot, and SSB
       jobs with DRX sleep) without the trace, bit-exact.
   * - ``top_gate_equiv_dmrs3``, ``_search``, ``_soft_reset``, ``_drx``
     - Gating equivalence on a PDSCH with DMRS in symbols 2, 7 and 11, a
       cell search cut to 17 slots, a soft reset in mid-job and DRX sleep.
       Each scene also runs with ``GATE_CFG`` 0 as a reference, and the
       gated run must match it cycle for cycle (see below).
   * - ``top_gate_equiv_soft_reset_order``, ``top_gate_equiv_drx_order``
     - The two scenes above with every kind of item compared in order only,
       so a change of contents still fails.
   * - ``top_timing_dmrs``
     - ``TIMING`` and ``WINDOW`` moves committed at boundaries followed by a
       DMRS symbol, one write in the cycle before a commit and one in the
       commit cycle, with the boundaries and window advances of the model
       checked against the shadow rule.
   * - ``top_agc_step_data``, ``top_agc_step_interpolate``
     - An automatic AGC step landing on symbol 2 of a job whose DMRS is in
       symbol 0 (and 9), so that the grid compensates the gain inside a job.
   * - ``top_agc_step_64qam``, ``top_agc_step_64qam_flat``, and their
       ``_evm`` forms
     - The AGC step of ``top_agc_step_data`` with 64QAM at 30 dB, against
       the same slot without the step. Both give no wrong sign, and the EVM
       is -32.66 dB with the step and -32.67 dB without it.
   * - ``top_nco_step``
     - ``NCO_INC`` changed in four slots of traffic, with writes one cycle
       before and in the commit cycle.
   * - ``top_random_127``
     - A random-slot seed in which a job context is reused by the next slot
       while the previous slot still holds its bank.

Tracking, estimator classes and FFT scaling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracking scenes are written by ``python3 -m dv.stim.track_cases`` into
``dv/tests/cases``. In the middle of every slot the testbench reads
``TRK_FREQ``, ``TRK_SCO`` and ``TRK_TIMING`` and compares them with the
model, which runs the loops from the same samples (see the model's README),
and every beat is compared with the model as in the other tests. At the end
the loop outputs are checked against the injected offsets. Jobs after the
fourth slot are pushed 11,520 samples ahead of their slot to stay within
the queue depth, and the event FIFO is read once per slot. The first delay
measurement of a scene has no reference, so every scene with ``SCO`` on
ends with ``STATUS.MEAS_MISSING`` set, in the block and in the model. The
drift scenes use a window advance of 8 samples, because an early path
with no advance puts the next cyclic prefix into the window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``top_track_cfo_ramp``, ``top_track_cfo_ramp_random``
     - A CFO from 1,500 Hz rising by 10 Hz per ms over 16 slots with DMRS
       in symbols 2 and 11, ``FREQ`` on with ``FREQ_KP`` 1, without and with
       random backpressure. ``NCO_INC + F`` must be within 60 Hz of the CFO
       at the end.
   * - ``top_track_sco``, ``top_track_sco_long``
     - 20 ppm sample-clock offset over 40 and 200 slots with ``SCO`` and
       ``TIMING`` on, no symbol lost (every beat bit-exact, BER below
       10^-3). The drift rate must come within 0.5 ppm of the offset. Both
       are in the long tier, and the 200-slot run takes about 30 minutes.
   * - ``top_track_sco_only``, ``top_track_sco_only_random``
     - The same offset over 40 slots with ``SCO`` alone, without and with
       random backpressure. Both runs must give the model's per-slot ``F``,
       drift rate, ``G`` and gain word, so their histories are identical
       (``track.log`` in each run folder).
   * - ``top_track_timing_dmrs``, ``top_track_timing_dmrs_random``
     - A first path 7 samples late with ``WINDOW`` 18 and ``TIMING`` on
       (``TIME_K`` 0, no hysteresis), DMRS in symbols 0 and 7, so the window
       move lands on a DMRS symbol. ``G`` must end at 7. The second run
       under random backpressure must give the same per-slot ``F``, drift
       rate, ``G`` and gain word, because both are compared with the same
       model history.
   * - ``top_track_drift_gap``
     - 50 ppm offset, ``SCO`` alone (``SCO_K`` 1), jobs in slots 0 to 11
       and 40 to 45 in class INTERPOLATE and idle slots between. ``G`` must
       end within 3 samples of the drift of the cell (-17 samples). The
       block stays awake through the gap. After the gap every job must
       dispatch and decode on the model's ``T + D`` with BER below 10^-3.
       With the grid's delay ramp 212 of 259,200 signs are wrong.
   * - ``top_track_freq_pull``
     - A 300 Hz residual after search (``NCO_INC`` at 1,200 Hz against a
       1,500 Hz CFO) with ``FREQ`` on and ``FREQ_KP`` 1. Slots 0 to 7 send
       equalized symbols, and the LLR signs of slots 8 to 19 are counted.
       ``NCO_INC + F`` must come within 5 Hz of the CFO eight slots after
       the error appears and stay there.
   * - ``top_track_freq_step``
     - The loop locked, then software moves ``NCO_INC`` by 300 Hz at slot 8.
       Slots 8 to 13 send equalized symbols, and the same checks apply.
   * - ``top_track_cfo_ramp_gating``
     - ``top_track_cfo_ramp`` with ``GATE_CFG.GATING`` set. Every beat and
       the per-slot ``TRK_FREQ`` must match the model.
   * - ``top_wiener_ds<d>_snr<s>``
     - One QPSK layer, equalized symbols, classes forced by the descriptor:
       class 0 on the short profile at 24 dB, 1 and 2 on the medium profile
       stretched to 150 and 400 ns RMS at 15 and 8 dB, 3 on the long profile
       at 2 dB. The EVM of the block with the class set must not exceed the
       double-precision EVM of the linear set on the same samples.
   * - ``top_wiener_ds<d>_snr<s>_accuracy``
     - The same scenes against the double-precision run of the class set,
       within 0.5 dB.
   * - ``top_accuracy_window``
     - The 64QAM two-layer accuracy scene with ``WINDOW`` 18 and the
       measured SNR class, within 0.5 dB of double precision. The absolute
       EVM is printed beside the difference.
   * - ``top_fft_one_rb_full``
     - One RB on an empty carrier at 6 dB below full scale, no stored grid
       RE at a 16-bit limit, EVM within 0.5 dB of double precision.
   * - ``top_fft_overrun_forced``
     - A forced fault, because no schedule that snp_seq admits overruns the
       input buffer. The testbench holds the FFT request handshake idle from
       both sides for 1,800 samples while symbol 3 waits, so the request
       reaches snp_fft about 2,000 samples old. The symbol's REs must be
       zero and its beats flagged as the model computes them (300 flagged
       beats, and at least one is required), ``STATUS.FFT_OVERRUN`` and
       ``IRQ_STATUS.OVERRUN`` set, the interrupt pin high and the job's event
       code 1. The force is applied and released on the falling clock edge,
       because a change at the rising edge gave the request FIFO of snp_seq
       another pop than its bound checker sampled (``a_count_step``).

Search and SSB tests
~~~~~~~~~~~~~~~~~~~~

The search scenes carry an SSB burst set of TS 38.213, 4.1 case A (L = 4,
SSBs in symbols 2 and 8 of two consecutive slots) with py3gpp PSS, SSS and
PBCH DMRS and random QPSK PBCH data, through the team's channel profiles,
with AWGN per antenna, CFO, IQ imbalance and the upconversion phase at
2,140 MHz. Software reads every record over ``MEAS0`` to ``MEAS3``, and the
testbench compares it bit for bit with the model's next record. Each found
record is also checked against the transmitted SSBs: identity, SSB index and
half-frame of an SSB within 16 samples of word 1, and CFO within 5 % of a
subcarrier spacing (2 % for SSB jobs). A failure message gives the scene,
the expected record and the record seen. The hardware reset is followed by
a ``SEARCH_CFG`` read in its first cycle.

The tests use a ``SEARCH_PERIOD`` of 8 ms (61,440 samples) with the cell's
burst period set to match, to keep simulated time short. The candidates are
taken at the start of period 2, so a search with ``BURSTS`` of ``n`` reads
SSS bursts in periods 2 to ``n``. The SSS work of four candidates (about
6.8 ms) fits inside one period. The model serves every candidate at once
and holds a take behind windows that are still open, as the block does, so
both transform every candidate in every taken burst.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_search_burst``
     - One cell (301) with the short profile at 10 dB, CFO of 1.5 subcarrier
       spacings (exactly between two hypotheses), IQ imbalance with blind
       correction on, two SSS bursts, all four SSBs found.
   * - ``top_search_two_cells``
     - Cells 100 and 301 on PSS root 1, 300 samples apart and 3 dB apart,
       each sending SSBs 0 and 1, both cells found. A record that names the
       other cell at a shared timing is reported, not failed.
   * - ``top_ssb_job``, ``top_ssb_pbch``
     - Two SSB jobs on the serving cell (SSB 0 and 3 of the second
       half-frame, ``K_SSB`` 6), with a residual CFO of 150 Hz. The records
       and the PBCH beats are bit-exact against the model, and
       ``top_ssb_pbch`` also requires every LLR sign to equal the PBCH bit
       that the stimulus sent.
   * - ``top_ssb_pbch_kssb``
     - The same with the SSB at carrier subcarrier 59 (``RB_START`` 4,
       ``K_SSB`` 11), under random back-pressure.
   * - ``top_ssb_pdsch``
     - An SSB job queued ahead of a 2-RB PDSCH job of the same slot, whose
       beats interleave symbol by symbol, with the decoder stalling one
       cycle in four and the latency of every symbol of both jobs checked.
       The PDSCH has data REs in its DMRS symbol, which is the PSS symbol,
       so it must not wait for the first PBCH estimate.
   * - ``top_ssb_pbch_gating``
     - The SSB-only schedule of ``top_ssb_job`` with ``GATE_CFG.GATING``
       set, bit-exact.
   * - ``top_search_pdsch``
     - A search and a PDSCH job in one schedule (cell 17 at 25 dB, CFO of
       0.3 subcarrier spacings). The PDSCH slot comes after the search ends.
       Every beat is bit-exact against the model. The BER is not limited,
       because the NCO keeps the PSS estimate of the search, about 0.03
       subcarrier spacings off.
   * - ``top_search_soft_reset``
     - A soft reset in the period in which the NCO load commits, with the
       PDSCH in slot 20 (``search_soft_reset.json``). The block must be idle
       (``CTRL`` 1, no search running, queue empty, no record), an access in
       the first cycle after the soft reset behaves normally, and the PDSCH
       pushed again is bit-exact.
   * - ``top_search_soft_reset_burst``
     - The same checks with the soft reset at sample 71,000, during the
       first transformed burst of the ``top_search_pdsch`` schedule, in the
       period in which the NCO load commits.
   * - ``top_search_gating``
     - ``GATE_CFG.GATING`` set and cleared nine times during a search, once
       while SSB symbols are transformed, with records bit-exact and all
       four SSBs found.
   * - ``top_search_trial_1``, ``top_search_trial_2``
     - The first two trials of the cell-search target at -6 dB, shortened
       to 8 ms periods and two SSS bursts, bit-exact against the model.
   * - ``top_search_clean_cfo``
     - The same cell without the PDSCH, all four SSBs found with the CFO
       within 2 % of a subcarrier spacing.
   * - ``top_search_nco_commit``
     - The same cell with its bursts in the slot that starts each period,
       where the SSBs of the second period's first slot come before the NCO
       load commits. Those are transformed in the next burst (``BURSTS`` of
       2), and all four SSBs are found with the CFO within 5 % of a
       subcarrier spacing.
   * - ``top_search_sco_15``, ``top_search_sco_50``
     - Searches with a sample-clock offset of 15 and 50 ppm over four
       bursts, so every SSB moves between periods, bit-exact against the
       model.
   * - ``top_search_noise_best``
     - A trial whose best first-period entry is a noise peak, bit-exact
       against the model. It still names the wrong cell, because the NCO is
       not reloaded.
   * - ``top_search_target_<seed>`` (long tier)
     - Eight trials of the cell-search target spread over the CFO range,
       bit-exact against the model, so that the model figure of ``make
       targets`` stands for the RTL.

Every search and SSB test is must-pass. The search tests end normally,
their records are bit-exact against the model, and those with a truth check
find every SSB.

Cell-search target
~~~~~~~~~~~~~~~~~~

``make targets`` measures the cell-search requirement on the bit-exact
reference model, not on the RTL. 200 trials of four 20 ms bursts are about
1.2 x 10^9 clock cycles, far beyond the speed of an RTL simulation, so the
RTL runs only the two short trials above, bit-exact against the model. Each
trial draws from its seed (1 to 200) a cell identity, a CFO uniform in
±2.5 subcarrier spacings, a start of the burst set within the first period
and one of the three profiles (static, no Doppler), at -6 dB SNR per
antenna, with the upconversion phase at 2,140 MHz. The search runs with the
reset values of ``THRESHOLD`` and ``MARGIN`` and with ``BURSTS`` of 3. The
four bursts are the detection period, the period in which the NCO load
commits, whose candidates after the commit are transformed, and two SSS
periods. A search that takes no candidate in the commit period needs a
fifth burst, and its trial counts as a miss on both shares. The record with
the largest accumulated SSS metric is the search's answer. A trial is correct when that
record has its found bit set and names the identity, SSB index and
half-frame of an SSB transmitted within 16 samples of its word 1, and its
CFO is within the bound when it differs from the transmitted CFO by less
than 2 % of a subcarrier spacing. The target fails if either share is below
90 %. ``make targets TRIALS=20 JOBS=2`` runs fewer trials, and such a run,
or one with other seeds, is a characterization that never passes. The
outcome of every trial is kept in ``build/targets/search.json``, and the run
ends with a count of the ways the trials missed (a fifth burst, no record on
a transmitted SSB, the right cell without the found bit, the fine CFO wrap).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure (``make targets``, 200 trials)
     - Target
     - Measured
     - First attempt
   * - Correct identity and SSB index
     - at least 90 %
     - 74.0 %
     - 47.5 %
   * - Residual CFO under 2 % of a subcarrier spacing
     - at least 90 %
     - 66.5 %
     - 45.0 %

The measured column is the second attempt's final figure, the run at
commit 765302a, in which the period of the NCO commit takes the candidates
whose windows start after the commit. It took 1,539 s with three jobs on a
loaded machine. The first attempt's column is the run before the
replacement margin, the half-spacing power, the magnitude SSS metric and
the found-bit factors. The target is still missed, and the model follows
the snp_pss and snp_sss pages, so the misses are the algorithm's. No search
needed a fifth burst. Of the 52 trials with a wrong answer, 43 have no
record on a transmitted SSB (within 16 samples), because no SSB of the cell
reached the candidate table in time. Seven name the right cell, four of
them without the found bit, and two have a record on a transmitted SSB that
names a wrong identity. Of the 16 trials with the right identity and a CFO
outside the bound, 6 are off by about 1,914 units, the wrap of the fine
CFO, 3 by 82 to 105 units and 7 by 308 to 1,371 units. On seeds 1 to 50,
``make targets TRIALS=50 JOBS=3`` with the sequencing before this change
(commit f4454ab, two SSS periods after the commit period) gave the same
verdict in every trial, so the third SSS burst changed no verdict there.
The weaknesses are listed in :doc:`known_issues`. The replacement margin was
chosen on trials with seeds 1,001 to 1,020 and 2,001 to 2,030, and the
half-spacing power was compared on seeds 3,001 to 3,040, none of them seeds
of the 200 trials.
``scripts/targets.py --snr`` repeats the trials at another SNR to
characterize the search. Such a run never passes, because it is not the
target.

In every test a monitor bound into snp_seq fails the run when the FFT or
input buffer gate is closed while the FFT holds a request, and reports how
often each gate was closed and woken. ``make sweep`` runs the random-slot
case over a seed range outside CI (``make sweep SEEDS=100-199 JOBS=4``, the
default), prints the result of each seed and a summary line, and fails if
any seed fails. The runs are kept in ``build/sweep``.

Test tiers
----------

Every registered test is in one of two tiers. The CI tier is what ``make
test`` runs and what ``.ci/run`` runs with coverage. It holds every unit test
and the top-level tests that exercise each unit and feature of the block,
with backpressure, errors and a reset under traffic. The long tier holds the
scenes that repeat a feature over many slots, the further seeds and
variants, and the characterization runs. ``make test-long`` runs it, and
it must pass before a change of the RTL lands. A test keeps its cycle limit,
plusargs and checks in either tier. Every known failure is in the CI tier,
where it runs and is reported as ``XFAIL`` (or ``XPASS``).

A row is put in the long tier by ``,long`` after its status in
``tests.tsv`` (``must-pass,long`` or ``known-fail,long``). A row without it
is in the CI tier, so a new test runs in CI until it is moved. A new
top-level test that simulates more than about ten slots should go to the
long tier, unless it is the only test that reaches a feature, a cover point
or a mutant.

``make test`` prints how many long tests it left out, with their names, at
the start and again above the summary line. A long test has a time-out of
3,600 s (``--long-timeout`` or ``SNP_LONG_TEST_TIMEOUT``), where the others
have 900 s (``--timeout`` or ``SNP_TEST_TIMEOUT``). A long test named exactly
on the command line, as in ``python3 scripts/run_tests.py
top_track_sco_long``, runs with the long time-out too, and ``--all`` runs
both tiers. ``make test-long JOBS=<n>`` takes the same ``JOBS`` as ``make
test``.

Every unit test, and so every test that a row of the mutant table names, is
in the CI tier, with 99 of the 160 top-level tests. The long tier holds the
other 61:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Long tier
     - CI tier tests of the same feature
   * - Searches: ``top_search_burst``, ``_two_cells``, ``_trial_1``,
       ``_trial_2``, ``_noise_best``, ``_gating``, ``_nco_commit``,
       ``_sco_15``, ``_sco_50``, ``_pdsch``, ``_soft_reset``,
       ``_soft_reset_burst``, ``_straddle_kept``, ``_cfo_0_5``,
       ``_cfo_2_5``, ``top_gate_equiv_search`` and the eight
       ``top_search_target_<seed>``, 17 to 80 slots each
     - ``top_search_clean_cfo`` (a whole search, all four SSBs found),
       ``_first_burst``, ``_straddle_replaced``, ``_cfo_1_5``,
       ``_shared_root``, ``_ssb_bank``, ``_nco_hold``, ``_reset_mid``,
       ``_drx`` and the known failure ``_shared_root_ids``, the SSB jobs ``top_ssb_job``, ``_pbch``, ``_pbch_kssb`` (random
       backpressure), ``_pdsch``, ``_pbch_gating`` and ``_job_gating``
   * - Tracking over 20 to 200 slots: ``top_track_sco``, ``_sco_only``,
       ``_sco_only_random``, ``_drift_gap``, ``_freq_pull``, ``_freq_step``,
       ``_sco_long`` and ``_timing_type2``
     - ``top_meas_overflow`` (40 slots of SCO tracking, the only test that
       fills the measurement FIFO), ``top_track_timing_dmrs`` and its
       ``_random`` form, ``top_ssb_freq_loop``, ``top_drx_trk_sleep``,
       ``top_drx_loop_drift_sleep``, and the known failures
       ``top_track_cfo_ramp``, ``_random`` and ``_gating``
   * - DRX: ``top_drx_drift``, ``top_ssb_awake_time``, ``top_power_ssb``,
       ``top_drx_ssb_bursts_loop``, ``_sleep_lead``, ``_pdsch_loop``,
       ``_loop_step_sleep``, ``_apb_single_wait``, ``_soft_reset_dmrs3``,
       ``_ssb_loop``, ``top_gate_equiv_drx_order`` and the ``top_drx_fe_*``
       tests but ``top_drx_fe_loops``, ``_loops_64qam`` and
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

The requirement figures that these tests measure (the BER of
``top_track_drift_gap``, the awake time of ``top_ssb_awake_time`` and the
DRX front-end BER of ``top_drx_fe_loops_64qam_lead``) are therefore measured
by ``make test-long``. ``top_drx_fe_loops_64qam`` measures the same BER with
the scene's own lead in CI.

Record each run of ``make test-long`` here, with the commit it ran on. Every
test that is now in the long tier and was in the CI tier before passed in
the CI runs at commits e94b143 (see `CI time`_) and a54514a. The latter is
the last commit before the tiers and has the same RTL.
``top_track_sco_long`` and the ``top_search_target_<seed>`` tests were
already long and were not run there. No ``make test-long`` has been run
since.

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

The other targets that are run by hand and not by CI are ``make sweep``,
``make targets``, ``make mutants-equiv`` and the synthesis and power
targets.

With ``+gate_equiv`` the testbench first runs the same scene with
``GATE_CFG`` 0 as a second process with the same arguments, in a folder of
its own. Both runs write a trace of every accepted beat, every edge of
``irq`` and of the gain word, and every completed APB access, each with its
cycle, and ``dv/tb/top/gate_equiv.py`` compares them. In DRX scenes the
sleep polls are left out, and register accesses and IRQ falls are compared
in order only (``+equiv_apb_order``). ``+equiv_untimed`` compares each kind
of item in order only. Random backpressure is not used, because with it the
two runs of an otherwise equal scene differed in beat times.

DRX sleep tests
~~~~~~~~~~~~~~~

The DRX tests run ``+test=drx`` on scenes in ``dv/tests/cases/drx_*.json``.
The job-level model follows the sleep and wake rules of the interface page
sample by sample (see ``dv/model/README.rst``), and the testbench follows
every sleep of the model on the block through the registers alone. From the
model's fall it reads ``DRX_STATUS`` back to back until the block reads
asleep, and ``DRX_SLEPT`` then gives the sample at which the block fell
asleep. That sample must lie from one sample before to 4 samples after the
model's, because the block decides per cycle once its units are idle. The
wake must come within one sample of the model's, which is the head job's
``T + D - LEAD`` less the largest of the four unit leads, or the sample of a
push. ``DRX_SLEPT`` read after the wake must equal the samples from the
block's fall to the model's wake within one sample, plus one for each wake
that fell asleep again at the same count (a push of a distant job, a soft
reset). Every 2,048 samples inside a sleep both registers are read again,
and ``G`` of ``TRK_TIMING`` is compared with the model at each fall and
wake. After a wake by the head job, the snp_fe and snp_fft gates, seen by
the gate monitor bound into snp_seq, must have stayed closed from the fall
and first opened within a sample of their own lead (``DRX_LEAD0``) before
the dispatch. The snp_pss and snp_trk leads are not checked, because the gate
monitor sees only the eight gates it already watched. Beats, records
and events are compared with the model as in the other tests, and a test
fails if fewer sleeps than it names were checked.

Every scene sets ``GATE_CFG.GATING``, ``DRX_SLEEP.LEAD`` 2,048, unit leads
of 1,100 (snp_fe), 600 (snp_fft), 0 (snp_pss) and 300 (snp_trk) samples and
``WAKE_LEAD`` 256, and sets ``DRX_CFG.ENABLE`` 900 samples before the origin,
after the setup pushes. Only the two short-lead tests below change the leads.

Which samples snp_fe takes around a sleep is left to the design within the
bounds of the interface page, so the testbench reads it from the block. A
monitor bound into snp_seq records the index of every sample offered with
``seq_smp_valid`` while ``seq_gate_fe`` is high, which are the samples
snp_fe takes, and a second one, bound into snp_seq_drx, the DRX state of
every cycle. Each sample is then fed to the
model as taken or untaken (``snp_model_top_sample_taken``), and the model
applies the rules for untaken samples: the NCO phase steps by the increment
in force, the sample counts in the symbol timing and the gain change times,
and the loops and the measurement stand still. The testbench fails a run on
an untaken sample while the block is awake, on more than two untaken samples
in a row in a drain, on an untaken sample in the waking state at or after the
snp_fe lead, and on an untaken boundary sample in a drain or while awake. The
model counts every read of an untaken sample by an FFT window (from the
symbol start, so the cyclic prefix counts), a search window or the search
taps, and the run fails if there is one. With DRX off every sample must be
taken, so these checks run in every top-level test. The counts of untaken
samples are reported at the end of each run, together with the number that
came with ``seq_smp_valid`` high and the snp_fe gate closed. The interface
page has ``seq_smp_valid`` high only for taken samples, but snp_seq keeps it
high in sleep and in a wake before the snp_fe lead (see :doc:`known_issues`),
so those samples are reported rather than failed.

The model has no cycle timing, so it cannot tell when the block's last
record is written. The testbench therefore passes it the idle state of the
job units, snp_trk and the sequencer core with every sample
(``seq_job_units_idle`` and ``seq_core_idle`` in the cycle the sample is
offered), and the model starts its drain from it. The testbench prints the
samples spent awake before every sleep.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``top_ssb_awake_time``
     - Three SSB occasions 20 ms apart. Each must be awake for at most
       7,680 samples (1 ms) from the wake by the head job to the next fall.
   * - ``top_drx_loop_step_sleep``
     - ``drx_pdsch_loop`` with the cell 5 samples late and the frequency
       and timing loops on. ``F`` and ``D`` step at the boundary before the
       first sleep, and ``TRK_FREQ``, ``G`` and every beat match the model
       after each wake.
   * - ``top_drx_loop_drift_sleep``
     - The same with the drift loop at -810 ppm and a snp_trk lead of 0.
   * - ``top_drx_trk_sleep``
     - A PDSCH scene whose slot-0 report changes ``F`` just before a sleep,
       with a zero snp_trk lead. The loop outputs are compared with the
       model in every slot, and ``+trk_every_boundary`` requires that
       snp_trk is clocked at every slot boundary, also in sleep.
   * - ``top_drx_apb_single_wait``
     - The access trains of ``top_drx_apb`` with every access and sleep
       poll held to the single wait state, across falls and wakes.

The other DRX scenes keep the front end without state (DC removal, IQ
correction, AGC, the frequency loop and ``NCO_INC`` at zero), so a sleep
leaves no trace in their samples. The ``top_drx_fe_*`` tests run every
front-end loop through the sleeps on the scene ``drx_fe_loops.json``. Its
cell 737 sends SSBs every 5 slots and has a CFO of 1,200 Hz, matched by
``NCO_INC`` 671,089. SSB jobs are placed in slots 0 and 11 and QPSK PDSCH
jobs over the full band in slots 3, 7 and 14, which gives four sleeps. Every
other slot carries PDSCH without a job (around the SSBs in the SSB slots),
so the AGC never sees a slot of noise alone. The receiver adds a DC offset
of 12 and -9 LSB, an IQ imbalance of 0.5 dB and 2 degrees, and level steps
of -6 dB at sample 31,920 and +4.5 dB at sample 62,640 from the origin, in
the awake slots 4 and 8 after a job. ``FE_CFG`` sets ``DC_SHIFT`` 13,
``IQ_STEP`` 12 and ``IQ_ENABLE``, and the AGC runs with target 32 (the level
of a full-band symbol at the 24 dB backoff of the scene), hysteresis 1,
``MAX`` 20 and ``LATENCY`` 12. The 4-RB symbols of the SSB slots lie 5 levels
below the target, so the AGC also changes the gain in every SSB slot, the
slot before a drain included. The SSB records are checked bit-exact and
against the stimulus with the CFO that ``NCO_INC`` leaves, which is what the
interface page gives for an SSB record. With ``+drx_off=1`` the scene runs
bit-exact on this branch with 7 bit errors in 23,328 LLR signs, which is
not explained yet. 16QAM jobs gave 30 to 48 wrong signs of 44,928 (670 to
1,070 ppm) with DRX off, at 25 and 30 dB SNR and with or without the IQ
imbalance, which is why the jobs are QPSK.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``top_drx_schedule``
     - SSB jobs of cell 737 in slots 0, 5 and 10, with the SSB period
       shortened from 20 to 5 slots, and a sleep between the bursts. Every
       SSB record bit-exact. The model and the block send no PBCH beats yet,
       so none are compared.
   * - ``top_drx_ssb_only``
     - R6. SSB jobs in slots 0, 1, 5 and 6. The block stays awake from slot
       0 to 1, where the next job is within ``DRX_SLEEP.LEAD``, and sleeps
       from 1 to 5. The gate monitor fails the run if the input buffer
       sleeps while a request is inside the FFT, and the buffer must have
       slept once.
   * - ``top_drx_sleep_lead``
     - PDSCH jobs in slots 0, 4 and 8 with ``DRX_SLEEP.LEAD`` 24,000, more
       than either gap, so the block must never sleep and ``DRX_SLEPT``
       stays zero.
   * - ``top_drx_apb``
     - The same jobs with ``LEAD`` 2,048, and accesses back to back for 40
       samples across the first fall and the first wake: a write of
       ``IRQ_MASK``, its read back and a read of ``DRX_STATUS``. Because
       they leave no idle cycle, one of them is in its access phase in the
       cycle the block falls asleep, in the first cycle of sleep and while
       it wakes. Each must complete with the data written and no
       ``PSLVERR``, and the train must see the fall and the wake. Cycles
       beyond one wait state are reported.
   * - ``top_drx_soft_reset``
     - A soft reset in the first sleep, accesses in the first cycle after
       it, ``DRX_CFG`` kept and the queue empty. The later jobs are pushed
       again, each push wakes the block, which falls asleep again, and they
       run bit-exact.
   * - ``top_drx_hardware_reset``
     - A hardware reset in the first sleep, a write and read of
       ``DRX_SLEEP`` in the first cycle after it, the DRX registers at
       their reset values, then the whole scene again from the new counter
       origin.
   * - ``top_drx_drift``
     - R3. A sample-clock offset of -810 ppm, PDSCH jobs in slots 0 to 5
       (``SCO`` loop, ``SCO_K`` 1) and 23 and 24 in class INTERPOLATE, and a
       sleep of about 121,500 samples between. The drift of 98 samples that
       5 ppm gives over 2.56 s is reached here by a larger offset over a
       shorter sleep, because no register presets the drift accumulator.
       ``G`` must equal the model's at the fall and the wake and move
       across the sleep within 5 samples of the offset's drift over the
       boundaries it spans (the loop learns 783 of the 810 ppm).
       ``TRK_FREQ``, ``TRK_SCO`` and ``TRK_TIMING`` must equal the model's
       in every slot, and the first job after the wake must dispatch on
       time and match the model beat for beat. At this offset subcarrier
       150 is shifted by 0.12 subcarrier spacings and the windows trail the
       cell by the loop's learning lag, so most LLRs are wrong and the BER
       is not checked.
   * - ``top_drx_gate_switch``
     - ``GATING`` cleared and set again with a request inside the FFT (set
       at the edge a window completes and 40 and 100 cycles later) in slot
       0, and again in slot 4 after a sleep, with every beat bit-exact.
   * - ``top_drx_push_wake``
     - A PDSCH job pushed 700 samples before its ``T`` into a sleep with an
       empty queue, so the push wakes the block and the job dispatches at
       ``T - 256`` and runs bit-exact. A second job pushed 10,000 samples
       before its ``T`` wakes the next sleep briefly, and the block sleeps
       on to that job's wake.
   * - ``top_drx_fe_loops``
     - The front-end scene above. Four sleeps followed as in the tests
       above, every beat and SSB record bit-exact and the BER within 1,000
       ppm, so the loop state and the NCO phase after each wake must equal
       the model's.
   * - ``top_drx_fe_push_wake``
     - The same scene with the slot 14 job pushed 1,500 samples before its
       ``T`` into the last sleep, with the queue empty. The push wakes the
       block, which stays awake for the job, and snp_fe takes samples again
       after the push drain.
   * - ``top_drx_fe_soft_reset``
     - The same scene with a soft reset at sample 45,000, inside the
       second sleep, and the later jobs pushed again. The soft reset keeps
       the NCO phase and the loops.
   * - ``top_drx_fe_agc_pending``
     - The same scene with the first level step moved to 30,180 samples
       after the first slot start, eight samples into symbol 13 of slot 3,
       the last symbol of the job and of the samples taken before the
       drain. The AGC decides at the end of that symbol, and the change it
       decides targets symbol 1 of slot 4, while the drain begins in
       symbol 0 once the job has left. The change is therefore pending
       through the drain and the sleep, and the model applies the rule for
       an untaken drive sample. The run fails unless at least one drain
       begins with a change pending in the model
       (``+fe_pending_drains=1``).
   * - ``top_drx_fe_loops_nco_off``, ``top_drx_fe_agc_pending_nco_off``
     - ``top_drx_fe_loops`` and ``top_drx_fe_agc_pending`` with the CFO and
       ``NCO_INC`` at zero, so they check the DC, IQ and AGC state through
       the sleeps without the NCO phase.
   * - ``top_drx_fe_short_lead_nco_off``
     - ``top_drx_fe_loops_nco_off`` with a snp_fe lead of 300 samples and a
       snp_trk lead of 1,100, so each head wake comes 800 samples before
       snp_fe takes a sample. Those samples must be untaken and every later
       one taken, and the run fails unless some were seen
       (``+fe_waking_samples=1``).
   * - ``top_drx_fe_short_lead``
     - The same leads with the CFO and ``NCO_INC`` of ``top_drx_fe_loops``,
       so the NCO phase must also count the samples of the wake before the
       snp_fe lead.
   * - ``top_ssb_job_gating``
     - ``top_ssb_job`` with ``GATING`` set and DRX off.
   * - ``top_soft_reset_gating``
     - The soft reset of ``top_drx_soft_reset`` with ``GATING`` set and DRX
       off.
   * - ``top_soft_reset_gated_dmrs3``
     - A soft reset between bursts with every unit gated and random
       backpressure, then a PDSCH with DMRS in symbols 2, 7 and 11.
   * - ``top_drx_fe_loops_16qam``, ``top_drx_fe_loops_64qam``
     - ``top_drx_fe_loops`` with 16QAM jobs at 25 dB and 64QAM jobs at
       30 dB. The limit of wrong signs is the 99.9 % Poisson bound of the
       count expected from the SNR, the residual of DC removal on
       subcarrier 0 and the two PBCH bits of slot 0 (see :doc:`fe`).
   * - ``top_drx_fe_loops_16qam_lead``, ``top_drx_fe_loops_64qam_lead``
     - The same scenes with a snp_fe lead of 5,200 and 14,000 samples, so
       the DC loop has more samples between jobs that the block sleeps
       around.
   * - ``top_drx_soft_reset_dmrs3``
     - A soft reset in DRX sleep under long holds, then two jobs with DMRS
       in symbols 2, 7 and 11, bit-exact.
   * - ``top_drx_ssb_loop``, ``top_drx_pdsch_loop``, ``top_ssb_freq_loop``,
       ``top_drx_ssb_bursts_loop``
     - DRX scenes with the frequency loop on, its update due at the
       boundary before a sleep and an ``NCO_INC`` commit inside the sleep.
       ``TRK_FREQ`` is compared with the model in every slot.

``+drx_off=1`` runs a DRX test with the DRX registers left out of the setup
and the sleep checks off, which checks the rest of the scene on a block
without DRX sleep. ``+drx_loopback=1`` also keeps the DRX registers away
from the block, but the testbench then reads ``DRX_STATUS`` and
``DRX_SLEPT`` from the model, so the sleep checks run against the model's
own sleeps and show that the checks hold for a block that follows the rules
exactly (the gate leads are not checked then). The table gives the results
on the RTL before DRX sleep was built, where every DRX register answers
``PSLVERR``. The ``+drx_off=1`` and ``+drx_loopback=1`` runs were made by
hand and are not registered. With ``+drx_loopback=1``, ``top_drx_sleep_lead``,
``top_drx_apb``, ``top_drx_hardware_reset``, ``top_drx_gate_switch``,
``top_drx_drift`` and ``top_drx_push_wake`` pass, and the others fail as in
the last column.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Test
     - As registered
     - With ``+drx_off=1``
   * - ``top_drx_schedule``
     - Fails at the first DRX write
     - Fails, SSB jobs under clock gating. With ``GATE_CFG`` 0 as well,
       passes with all three records bit-exact.
   * - ``top_drx_ssb_only``
     - Fails at the first DRX write
     - Fails, SSB jobs under clock gating. With ``GATE_CFG`` 0 as well,
       passes with all four records bit-exact.
   * - ``top_drx_sleep_lead``, ``top_drx_apb``, ``top_drx_hardware_reset``,
       ``top_drx_gate_switch``, ``top_drx_push_wake``
     - Fail at the first DRX write
     - Pass, every beat bit-exact.
   * - ``top_drx_drift``
     - Fails at the first DRX write
     - Passes, 28,800 beats bit-exact and the loop registers equal to the
       model's in all 25 slots. No sleep, so the drift across it is not
       measured.
   * - ``top_drx_soft_reset``
     - Fails at the first DRX write
     - Stops on ``a_srst_gates``, soft reset under clock gating.

Formal checks and mutants
-------------------------

``make formal`` runs the SymbiYosys properties of ``dv/formal``, listed with
their results in ``dv/formal/README.rst``, on a quarter of the cores by
default (``FORMAL_JOBS=<n>`` to change it). It ends with one line that
counts the properties proved without a bound, proved to a depth (with the
depths), failed and undecided, and it fails on any failed or undecided
property, a time-out included. Every property of the gate control (the
snp_pss, snp_sss and snp_trk gates included), the job queue, the output
packets and the common FIFO is proved without a depth bound.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the tests named in that row. ``make mutants ROWS="M034
M035"`` runs only the rows named, and the other rows keep the result
recorded in the table. Rows that are equivalent to the design are proved so
in ``dv/formal/equiv`` (``make mutants-equiv``). The rows are drawn with
``make mutants-draw UNIT=<unit> N=<count> TEST=<tests>``, which takes the
lines with ``shuf`` from a fixed random source, half of them in control
logic, and picks each fault from the fixed operator list of
``scripts/mutants.py``.

The table holds 32 rows: 22 on the first eight units, six on the common
modules and four on the search and tracking units. M010, M020 and M021 left
it when the clock gating removed their lines, and M018 when the Gold
descriptor fields of snp_rs lost their reset. M036 moved with its fault to
the enable of the new gate of the snp_sss product window, which carries the
load condition that the row mutated. Two rows carry a waiver with
its reason in the table, which is the most allowed. The results of the rows
are listed in the table itself: 26 killed, 4 proved equivalent and 2
survived, both waived.
The new rows and the four rows that had no result yet were run with ``make
mutants ROWS=...`` on two cores, and the others keep the result of their
earlier run. M035, a changed word of the PSS reference table, survived the
``pss_*`` tests and is killed by ``tables_pss_ref``, which compares the
table with signs computed from the py3gpp PSS. M036 in snp_sss survived
the ``sss_*`` tests that check records against the stimulus and is killed
by the bit-exact ``sss_*_model`` tests.

Coverage
--------

``make test COVERAGE=1`` builds and runs the suite once with line, branch
and cover-point coverage, and ``make coverage`` then merges the data of the
passing must-pass runs and checks it against 90 % of the RTL's lines and
branches, the exclusions and the cover points, without running any test.
Known failures run and report ``XFAIL`` as usual, and their data is not
merged. The rules of the check, the exclusions with their reasons, the cost
of collecting coverage and the full figures are in
``dv/coverage/README.rst``.

With the tiers (see `Test tiers`_), ``make coverage`` at commit 0ba7fca on
the data of the CI tier merged 322 passing must-pass runs of 332 and gave
98.4 % of the line points (2,760 of 2,804) and 96.2 % of the branches
(2,302 of 2,392) with the exclusions, with every cover point reached but the
known miss ``c_pss_replace`` (see `CI time`_). The figures before follow.

``make coverage`` on the data of the CI test stage of 2026-12-20 merged 284
passing must-pass runs. With the exclusions applied, the
RTL reaches 98.5 % of its line points (2,502 of 2,541) and 98.6 % of its
branches (2,140 of 2,170). Without any exclusion the line figure is 79.2 %
(2,985 of 3,770), because 1,207 line points are entries of the generated
tables ``snp_chest_coef.v``, ``snp_chest_interp.v`` and
``snp_chest_mean.v``. The check failed only because the eight ``top_drx_*``
must-pass tests failed. 40 of the 42 cover points were reached.

Two cover points that no passing test reached are now reached.
``c_sss_stale_dropped`` moved into ``snp_cover_sss.sv``, which is bound to
snp_sss_ctl, so the unit tests count: ``sss_stale`` reaches it once and
``sss_pbch`` four times. ``top_meas_overflow`` (new) lets 39 tracking
records of ``track_sco_only.json`` with ``TRK_CFG.RECORD`` set fill the
32-record measurement FIFO unread. It then checks ``MEAS_STATUS`` (32 held, 7
dropped) against the model, ``STATUS.MEAS_OVERFLOW``, ``IRQ_STATUS.MEAS``
and the ``irq`` pin, and drains the 32 kept records in slot order, each equal
to the model's. It passed with coverage on, reaching ``c_meas_overflow``
7 times. ``c_trk_report_timing`` was reached 60 times by four must-pass
tests, ``top_track_sco`` and ``top_track_timing_dmrs`` among them. ``c_pss_replace`` and ``c_trk_report_freq`` are
reached only by the known failures ``top_search_trial_1`` and
``top_track_cfo_ramp`` and are listed in ``dv/coverage/known_misses``.

CI time
-------

``.ci/run`` installs the packages, checks the tools and starts ``make
formal`` in the background, in a session of its own. It then runs the test
command of the README, ``make lint test elab``, with ``COVERAGE=1`` so that
the test stage also collects the coverage data, then ``make coverage`` on
that data and ``make mutants``, and it collects the proofs last. It stops at
the first stage that fails, ends the proofs if they still run, and prints
the wall time and the CPU time of every stage, of ``make lint``, ``make
test`` and ``make elab`` within the first stage, of the proofs and of the
whole run. The CPU time counts the processes of a stage and every process
they waited for, so it does not depend on what else runs on the host.

The run reads the cores it may use with ``nproc``, which follows the CPU
affinity (``taskset``), and shares them as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Cores
     - ``FORMAL_JOBS``
     - ``JOBS`` of the tests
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

``JOBS=<n>`` builds ``n / 2`` testbenches at a time with two compile jobs
each and runs up to ``n`` tests at a time. The aim is a whole run of about
half an hour on eight cores and within 90 minutes on two, below the
two-hour limit of a CI run.

The tiers were measured in a fresh clone of the branch at commit 3ade14b,
with an empty ``HOME``, run as ``CI=true taskset -c 0,1 bash .ci/run`` from
17:39 UTC on 2026-12-21. Two cores were used, on an eight-core host shared
with other builds and two layout runs at a load average of 15 to 25, so the
wall times are longer than on a CI machine of two cores. The stage times
added up to about 5,400 s of wall time. The CPU times depend far less on
the load. The coverage check of that run failed, because no
test of the CI tier then reached ``c_beat_qpsk_2`` and
``c_event_fifo_full``. ``top_random_33`` reaches both and was kept in the
CI tier (commit 1586564), and the eight known failures were moved back to
the CI tier (commit 0ba7fca). These tests were then run with ``python3
scripts/run_tests.py --coverage`` in the same clone, beside the data of that
run and on two cores, and ``make coverage`` and ``make mutants
MUTANT_CORES=2`` were run there at commit 0ba7fca under ``taskset -c 0,1``.
With them the CI tier gives 329 passed, 0 failed and 10 known failures.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Stage
     - Wall time
     - CPU time
     - Result
   * - Packages and tools
     - 8 s
     - 6 s
     - pass
   * - ``make lint``
     - 35 s
     - 24 s
     - pass, 21 tops
   * - ``make test COVERAGE=1 JOBS=2``
     - 3,600 s
     - 4,724 s
     - 328 passed, 0 failed, 2 known failures, 65 long tests left out.
       16 builds took 1,407 s of CPU time (``tb_top`` 336 s), and the runs
       3,316 s, 2,574 s of it in 83 top-level tests.
   * - ``top_random_33`` and the eight known failures, added
     - 666 s
     - 922 s
     - ``top_random_33`` passed, the known failures ``XFAIL``
   * - ``make elab``
     - 40 s
     - 30 s
     - pass
   * - ``make coverage``
     - 29 s
     - 28 s
     - pass at 0ba7fca, 322 of 332 runs merged, 98.4 % of lines and
       96.2 % of branches with the exclusions (73.6 % of lines without
       them), every cover point reached but the known miss
       ``c_pss_replace``
   * - ``make mutants MUTANT_CORES=2``
     - 1,027 s
     - 1,103 s
     - 26 killed, 4 equivalent, 2 survived (M002 and M013, both waived).
       The builds of the rows took 5 to 79 s of CPU time each, with the
       objects of the test stage in ccache.
   * - ``make formal FORMAL_JOBS=1``, beside the others
     - 2,386 s
     - 1,245 s
     - 85 proved without a bound, 0 bounded, 0 failed, 0 undecided

The whole run of the CI tier therefore takes about 8,100 s of CPU time.
On two cores of its own, the stages keep both cores busy, apart from the
Verilator step of each build, so the run is projected at about 70 to 75
minutes, within the 90-minute aim. This is a projection from the CPU
times, not a measured run. On eight cores the test stage is bound by the
build of ``tb_top`` (336 s of CPU time on two compile jobs) followed by
``top_meas_overflow``, the longest test of the CI tier (377 s), and by its
own CPU time over six cores (about 940 s), so the run is projected at about
21 minutes. The most CPU time in the test stage went to
``top_meas_overflow`` (377 s), ``top_search_clean_cfo`` (228 s),
``top_track_cfo_ramp`` (179 s), ``top_track_cfo_ramp_random`` (161 s) and
``top_gate_equiv_drx`` (108 s).

``.ci/run`` at commit a54514a, before the tiers, took 3,078 s on eight
cores, 2,661 s of it in the test stage, and about 19,000 s of CPU time,
which projects to about 9,600 s on two cores.

Before the tiers, one ``.ci/run`` was started at 14:16 UTC on
2026-12-21 in a fresh clone of the main line at commit e94b143, with an
empty ``HOME``, on an eight-core host that also ran the last part of a
full-size synthesis, two power runs and, for its first half hour, a
placement of snp_fft, at a load average of up to 18.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Stage
     - Wall time
     - Result
   * - ``make lint``
     - 25 s
     - pass, 21 tops
   * - ``make elab``
     - 24 s
     - pass, 1,062 latch cells, all inside ``snp_clk_gate``
   * - ``make test COVERAGE=1 JOBS=6``
     - 2,498 s
     - 376 passed, 0 failed, 10 known failures (``XFAIL``), the long tier
       left out. Builds took 848 s wall and 2,516 s summed, the longest
       ``tb_chest`` at 494 s, and the runs 13,594 s summed.
   * - ``make coverage``
     - 38 s
     - pass, 98.6 % of lines and 96.2 % of branches with the exclusions
       (74.6 % of lines without them), every cover point reached except
       the known miss ``c_pss_replace``
   * - ``make mutants``
     - 276 s
     - 26 killed, 4 equivalent, 2 survived (M002 and M013, both waived)
   * - ``make formal FORMAL_JOBS=2``, beside the test stage
     - 2,812 s wall, 753 s of proofs
     - 85 proved without a bound, 0 bounded, 0 failed, 0 undecided

The run took 2,866 s (48 minutes) and misses the half-hour aim. The test
runs took 13,594 s summed with 14 more tests than the run before at commit
1cddfcf (14,547 s on a host at a load average of 7 to 16), and 7,565 s
before the clock gating, because Verilator evaluates every gated clock of
the block on every clock edge whether or not it fires. ``make elab`` counts
1,055 clock gates under ``snp_top``, against 975 before snp_trk, the grid
readers, the Gold generators and the snp_pss and snp_sss groups were gated.
A test of 1,024 gated words ran about ten times slower than the same words
as enable flops. Writing the FFT delay lines in rows cut the gates from
1,495 to 918 in the top-level testbench, and reading the rows in place took
off five more. The split of long evaluation functions below cut the
coverage build of ``tb_chest`` from about 1,391 s to 528 s on a loaded
host.

Simulation cost
~~~~~~~~~~~~~~~

The top-level tests take most of the CPU time, and their cost grows with the
slots they simulate, at about 76,800 cycles a slot. With coverage on, on a
host at a load average of about 17, ``top_search_burst`` (33 slots, 2.5
million cycles) took 338 s of CPU time, about 7,500 cycles per CPU second,
and ``top_track_sco`` had simulated 1.4 million cycles in 329 s of CPU time,
about 4,300 cycles per CPU second, when it was stopped. These two were run
with ``python3 scripts/run_tests.py --coverage --jobs 2 --cores 2`` on the
RTL and testbench of commit a54514a.

Most of that time goes to the 1,055 clock gates. A bench of 1,024 words of
16 bits, each behind its own ``snp_clk_gate``, with one word written every
other cycle, ran 400,000 cycles in 10.8 s of CPU time, and in 0.87 s with
the same words as enable flops on the ungated clock (Verilator 5.052,
``--timing -O2``, compiled at ``-O2``). Verilator evaluates the latch and
the gated clock of every gate in its active region on every clock edge, and
tests the trigger of every gated clock in each pass, whether or not it
fires. A gate model with a flop on the falling edge in place of the latch
took 12.0 s and is no cheaper. The saving
would need the gated word arrays of the RAM wrappers simulated as enable
flops, which changes the RTL under test, so it is not done. The same bench
built with ``--threads 2`` took 68 s of CPU time, so the models stay single
threaded. ``--x-assign unique`` acts only on the explicit X of the RAM
wrappers' sleep entry. Compiling the models at ``-O2`` is described below.

The test stage builds each testbench once, with coverage, for the tests and
for ``make coverage``, which runs no simulation. The mutant copies build
with coverage too, so they take their objects from the test stage (see
`Mutant rows`_).

The generated model is compiled at ``-O2`` instead of the ``-Os`` that
Verilator picks (``OPT_FAST`` and ``OPT_GLOBAL`` in ``scripts/run_tests.py``).
With both builds run side by side on a loaded host, ``top_drx_drift`` took
104 s against 135 s and ``top_pdsch_qpsk`` 10.4 s against 13.8 s, while the
plain build of ``tb_top`` took 729 s against 694 s. The coverage build of
``tb_top`` took 365 s against 241 s, and with coverage the two tests took
152 s against 193 s of runs.

Testbench builds
~~~~~~~~~~~~~~~~

Verilator inlines every task into the initial block that calls it, and
with ``--timing`` each initial block becomes one C++ coroutine. The initial
block of ``tb_eq`` becomes a coroutine of 146,790 lines (167,789 with
coverage, of which about 17,000 count coverage points of the testbench),
and that of ``tb_seq`` one of 178,127 lines. The next largest, in
``tb_grid`` and ``tb_top``, have about 23,000 lines. gcc spends nearly the
whole build of these two benches optimizing that one function, at ``-O2``
in ``tb_eq``, whose ``build.args`` pass ``-CFLAGS -O2``, and at Verilator's
``-Os`` in ``tb_seq``. Alone, the ``tb_eq`` coverage file that holds it
compiled in 38 s of CPU time at ``-O0``, while at ``-O1`` it had not
finished after 6.4 minutes of CPU time, when it was stopped.
``--output-split-cfuncs 2000`` leaves a coroutine whole. Verilator refuses
``no_inline`` for tasks in a control file, and a task that uses module
variables cannot be kept out of line (``IMPURE``), so the coroutine cannot
be broken up without changing the testbench.

``scripts/run_tests.py`` therefore verilates and compiles in two steps. A
generated fast-path file that holds a coroutine of more than 50,000 lines
is compiled at ``-O0``, and from the plain header, because the precompiled
header is built at the level of the other files. The build log names these
files (``compiled at -O0``). Only the ``tb_eq`` and ``tb_seq`` builds have
one. The RTL, the checkers and the model keep their level. Toggle coverage
was never collected (``--coverage-line --coverage-user``), so there was no
unreported coverage type to drop.

Every build also passes ``--output-split-cfuncs 2000``, which cuts the
ordinary evaluation functions (not the coroutines) into pieces of about
2,000 lines. Without it the sequential block of ``tb_chest`` was one
function of 23,584 lines, and its coverage build took 472 s on two compile
jobs, against 192 s with the split (``chest_flat``, ccache off, at commit
27cb84c on a host at a load average of 10 to 18).

The builds were timed with ``CCACHE_DISABLE=1 /usr/bin/time -v python3
scripts/run_tests.py --coverage --jobs 1 --cores <n> --build-jobs <n>
<test>`` on the shared host at a load average of 8 to 11. The two
``tb_seq`` builds ran side by side, and the two ``tb_eq`` builds one after
the other. The runs were timed by starting each test's binary with the
runner's arguments under ``/usr/bin/time``, the old and the new binary side
by side.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure
     - Before
     - After
   * - Coverage build of ``tb_eq`` on 2 compile jobs, wall
     - 890 s
     - 185 s
   * - Coverage build of ``tb_eq`` on 2 compile jobs, CPU
     - 917 s
     - 214 s
   * - Coverage build of ``tb_seq`` on 1 compile job, wall
     - 729 s
     - 185 s
   * - Coverage build of ``tb_seq`` on 1 compile job, CPU
     - 625 s
     - 128 s
   * - 13 ``tb_eq`` tests, CPU summed
     - 5.0 s
     - 11.1 s
   * - 35 ``tb_seq`` tests, CPU summed
     - 214.9 s
     - 224.1 s

Every test passed on both binaries, and the coverage file of every test
came out byte for byte the same from the old and the new build (for
``tb_seq`` once the folder of the copy that held the old build was
replaced in the file names). Line, branch and cover-point figures therefore
do not change.

The generated code of every build names its Verilog sources relative to
the tree, so it is the same in every copy of the tree. ccache is run with
the sloppiness ``pch_defines,time_macros`` (and the two include-file time
checks), without which it refuses every compile that uses Verilator's
precompiled header and caches only the model and the Verilator library. The
coverage files therefore name the sources from the tree too, and ``make
coverage`` reads them from the root of the tree.

Building ``tb_top`` at ``-O2`` was first tried before the long evaluation
functions were split, with ``-CFLAGS -O2`` in its ``build.args``. On one
compile job ``top_search_burst`` took 131 s instead of 178 s, but the plain
build took 395 s instead of 231 s, and the coverage build had not finished
after 1,300 s, against 485 s at ``-Os``. With the split the longer build is
the smaller cost (see CI time), so every model is now compiled at ``-O2``.

Mutant rows
~~~~~~~~~~~

``make mutants`` starts one row per testbench before the second row of any
testbench, longest first by the recorded run times of the row's tests, so
the later rows of a testbench find all but the generated files that hold
the fault in ccache. A row recorded as a survivor leads the rows of its
testbench, because it runs every test. A row runs its tests two at a time on the two cores of
its build, and it starts no further test once one has failed
(``run_tests.py --stop-on-failure``), since that test kills it. A row that
survives still runs every test. ``MUTANT_CORES`` limits the cores that the
rows share.

The rows build with coverage on, as the CI test stage does, so that ccache
serves a copy with the objects of the test stage and compiles only the
generated files that the fault changes. M006 (``common_mul``), run with
``python3 scripts/mutants.py run --cores 2 M006`` after ``make test
COVERAGE=1 TESTS='common_*'`` at commit 587b8c9, found 17 of its 18
compiles in ccache and built ``tb_common`` in 31 s of CPU time. The test
stage had built ``tb_common`` and ``tb_common_macro`` with coverage in 172 s
of CPU time together, on a host at a load average of about 20.
Before this change the first row of each testbench compiled a plain build
with no object in ccache, because the test stage builds only with
coverage.

M030 and M032 (snp_eq) were run with ``CCACHE_DIR`` set to an empty folder
and ``/usr/bin/time -v python3 scripts/mutants.py run --cores 2 M030
M032``. M030 built ``tb_eq`` in 83 s, and M032 in 35 s with 28 of its 29
compiles served by ccache. M030 stopped after 6 of its 10 tests and M032
after 2, and both were killed, as recorded in the table. The two rows took
207 s wall and 317 s of CPU time together. Before these changes, M030 alone
took 736 s wall and 660 s of CPU time, 732 s of it in the build of
``tb_eq``, and ran all ten tests. That figure was taken the same way on the
same host, with the scripts of the earlier commit in a copy of the tree
(``python3 scripts/mutants.py run M030``) and a baseline file that listed
the ten tests as passed, as they had in the run above.

Test runs
~~~~~~~~~

Two costs stand out among the tests. The ``rs_*`` tests spend most of their
time in the case generator, in the Gold generator of py3gpp
(``nrPRBS``), about 24 s of CPU time per test. The ``top_search_*`` tests
simulate for 100 to 180 s of CPU time each (``top_search_burst`` and
``top_search_pdsch``), and the stimulus of ``top_search_burst`` takes about
27 s, two thirds of it in writing the hex files. To shorten the stage
without changing a test:

* The stimulus package keeps every Gold sequence that py3gpp generates in
  ``build/stim_cache``, one file per ``c_init``, under the py3gpp version.
  A stored sequence serves every shorter request, so each sequence is
  generated once per run and shared by every test process, by the coverage
  builds and by the mutant copies. ``SNP_STIM_CACHE`` names another folder,
  and an empty value turns the store off. The case file of ``rs_type1``
  came out identical with and without the store, and its generation went
  from 23.7 s to 0.6 s of CPU time when the sequences were stored.
  ``stim_selftest``, which compares the sequences with its own Gold
  generator, passed with the store. ``python3 scripts/run_tests.py 'rs_*'
  --jobs 2`` on two cores took 164 s (256 s of runs summed) with an empty
  store, apart from the sequences of ``rs_type1``, and 43 s (82 s summed)
  when run again. The rest of ``rs_pbch`` and ``rs_gold`` is py3gpp work
  that the store does not cover (``nrPBCHDMRS`` and the direct ``nrPRBS``
  check of ``rs_gold``).
* ``scripts/run_tests.py`` builds each testbench once for all of its
  tests, builds the testbenches side by side and starts each test as soon
  as its testbench is built, printing each result as it finishes, so the
  long top-level tests start while the short benches still build.
* The runner orders the builds and the runs longest first. Every run's wall
  time and CPU time are kept in ``build/test_times.tsv``, and those of the
  last run are also in ``build/test_results.tsv``. The order follows the CPU
  time, which depends less on the load of the host. The runner takes it
  from ``wait4`` for the test process and every process it waited for, and
  prints it with each result and in the closing ``test: time`` line. Whenever a run slot is free,
  the longest test whose testbench is built is started, and the testbench
  of the longest test is built first. The stage then ends close to the
  build of that testbench plus its longest test, as long as the other runs
  fit beside it. A test with no recorded time is ranked by its cycle limit,
  at the seconds per cycle of the timed tests of its testbench. In a fresh
  clone no time is recorded, so the cycle limits alone give the order, and
  a CI that keeps ``build/test_times.tsv`` between runs gets the measured
  order.

A CI that keeps ``build/stim_cache`` between runs skips the Gold generator
entirely.
