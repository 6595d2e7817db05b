Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason. A test registered as a known failure is still run by
``make test``, or by ``make test-long`` in the long tier, and reported as
``XFAIL``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Reason
   * - CORESET 0 reference point, ``dmrs-Downlink-r16`` scrambling
     - Not supported. PDCCH and PDSCH DMRS are always counted from common
       resource block 0.

Design faults
-------------

These are faults of the block against its specification, not of the model,
that no registered test catches yet. None is known at present.

Design limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Reason
   * - Samples dropped around a DRX sleep
     - snp_fe misses up to two samples while the block drains for sleep,
       and after a push into sleep it takes samples again only once the new
       head has been compared, up to eight cycles later. A drain that ends
       without a sleep (a push, a clear of ``DRX_CFG.ENABLE``) has dropped
       those samples too. A drain starts only with the head more than
       ``DRX_SLEEP.LEAD`` samples away, so no queued job reads its samples.
       The sample missed after a push can lie closer to the new head, and no
       test places a push that near. The DC and IQ loops and the symbol
       measurement of snp_fe skip every dropped sample, while the NCO phase,
       the symbol timing and a gain change in flight count it (see the
       front end across a sleep in :doc:`interface`).
   * - Subcarrier 0 after DC removal
     - DC removal also averages the signal's own subcarrier 0, which
       leaves that subcarrier a signal-to-interference ratio of about
       2^(DC_SHIFT+1)/552 (14.7 dB at a ``DC_SHIFT`` of 13, 20.7 dB at
       15). 64QAM jobs therefore lose a few bits there, about 15 of
       66,528 by that ratio in ``drx_fe_loops.json`` at 30 dB, and
       ``top_drx_fe_loops_64qam`` sees 17. The error budget of the 16QAM
       and 64QAM variants of that scene counts these bits (see
       :doc:`fe`).
   * - DC estimate after reset
     - A job within about three times 2^DC_SHIFT samples of reset sees
       the DC not yet removed on subcarrier 0. The PBCH of slot 0 in
       ``drx_fe_loops.json`` loses 2 bits this way. Start with a small
       ``DC_SHIFT`` and commit the larger value at a later boundary to
       avoid it.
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
   * - Search period against the snp_sss time
     - A request of a candidate waits while snp_sss reads its last burst. With
       ``SEARCH_PERIOD`` below about 56,000 samples and four candidates, or a
       held take whose first window begins soon after the 2,048-sample gap
       behind the candidate's last burst, it can wait longer than the input
       buffer holds the window. The FFT then flags an overrun and the burst
       differs from the model, which reads its samples from an unbounded
       history. Not covered by a top-level test.
   * - Dropped take of a moved candidate
     - A take whose first window would begin less than 2,048 samples after
       the end of the same candidate's last burst is dropped (model and RTL),
       so a candidate replaced by an entry at the start of the next period
       misses that period's burst.
   * - NCO hold around the search bursts
     - The increment is held from 64 samples before each period that takes
       bursts to the end of that period's last burst, for all candidates
       together, so a commit between two candidates' bursts of one period
       waits too. With a ``SEARCH_PERIOD`` that is not a multiple of the slot
       and an empty table at a marker, a boundary within the few cycles
       between the marker and the take is held in the RTL and not in the
       model. No test places a boundary there.
   * - Early end against the model
     - With ``MARGIN`` non-zero the block tests the lead when snp_sss has read
       the last candidate, the model when its last window is in. A read that
       ends after the next burst start lets the block take that burst, so its
       search ends one burst after the model's. No test sets ``MARGIN``.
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
   * - Delay range of the timing loop
     - The profile of an LS comb repeats every 128 samples for type 1 and
       85.3 samples for type 2, so snp_trk searches the first path from -64
       to 63 and from -42 to 42 samples. A path outside that range, or a
       channel longer than one period, is taken at its copy.
   * - Timing margin of the Wiener sets
     - Every set is designed for its delay spread plus 8 samples on either
       side of the rotation point. On a channel exactly at the rotation
       point this costs up to 1.9 dB of estimation error at 24 dB SNR
       against the sets without the margin, by the mean squared error of the
       design model over 25 RB in double precision. ``top_accuracy`` now
       gives an EVM of -28.94 dB and ``top_accuracy_window`` -28.90 dB
       (``make test``), against the -29.22 dB and -29.19 dB measured before
       the margin.
   * - Ramp at the middle of the DMRS symbols
     - snp_trk adds back the mean of the ramps of the first and last
       DMRS record of a slot, which equals the mean ramp for evenly
       spaced DMRS symbols. With DMRS in symbols 2, 7 and 11 it is 86
       samples of position off that mean, a small bias while the applied
       rate is still moving.
   * - Ramp range
     - The grid ramp saturates at 32 samples either way, which a sample-
       clock offset of about 2,000 ppm reaches within a slot.
   * - Wake lead of an SSB occasion
     - An SSB-only DRX schedule is awake for 5,117 samples (0.67 ms) per
       occasion in ``top_ssb_awake_time``, within the 1 ms of the plan. The
       wake lead counts from the slot start, not from the first SSB
       symbol, so an SSB in symbols 8 to 11, which ends 6,584 samples after
       the slot start, does not fit in 1 ms with a wake lead above about
       1,100 samples. In ``top_drx_schedule``, with a wake lead of 1,356
       samples, such an occasion is awake for 8,409 samples (1.10 ms). A
       wake counted from the first symbol of the job is not built.
   * - Event FIFO of snp_csr
     - Its nine words are clocked through one gate, because its storage
       sits in the common snp_fifo and its gate also opens while gating
       is off, which covers the hardware reset.
   * - Strobe into the counter gate
     - The gate enable of the sample counter starts at the
       ``trx_strobe`` port, so the port's input delay must leave the
       gate latch its setup time (see :doc:`seq`).
   * - Idle of snp_eq into its gate
     - ``eq_idle`` is decoded without a register from ``grid_written``
       and ``chest_est_ready`` through the scanner's pick logic into the
       top-level gate enable. The unit synthesis does not time that
       path, and no top-level timing of it exists.
   * - snp_chest clocked while its pages are full
     - While all eight LS pages are taken and a written DMRS symbol
       waits, snp_chest stays clocked until a page frees.
   * - Output timing under clock gating
     - With ``GATE_CFG.GATING`` set, beats can leave up to 6 cycles later
       than with gating off, with the same contents and order, because a
       unit that sleeps between symbols takes a cycle or more to wake. In
       ``top_gate_equiv_soft_reset`` the first beat comes 6 cycles later and
       900 of 9,002 beats move, and in ``top_gate_equiv_drx`` the first beat
       comes 5 cycles later and 1,584 of 1,728 beats move. Both are
       registered as known failures, and their ``_order`` variants, which
       compare contents and order only, pass. With random backpressure
       the beat times of the DMRS scene differed between the two runs from
       the second beat on, with equal contents. The cause was not found,
       and the equivalence tests use ``+ready=quarter``.
       :doc:`interface` does not promise output timing that is independent
       of ``GATING``.
   * - DRX fall in the model
     - The model has no cycle timing, so the top-level testbench passes it
       the idle state of the job units, snp_trk and the sequencer core with
       every sample, and the model starts its drain from that state. The
       time of a fall is therefore not checked independently of the
       design's idle flags. The model still checks its own queue, slot,
       job and wake-lead rules, and ``top_ssb_awake_time`` bounds the
       awake time from the ports.
   * - Delay built up before the first drift rate
     - The drift loop matches the rate, but the delay that built up
       before its first report is corrected only by steps of the timing
       loop. ``top_track_drift_gap`` passes with 212 wrong signs of
       259,200 (limit 1e-3), which are thought to fall in the first job
       slots. They were not counted per slot.

Search algorithm
----------------

These follow from the snp_pss and snp_sss pages and were measured on the
bit-exact model (``make targets``).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Weakness
     - Case and measurement
   * - Wrap decision of the fine CFO
     - The phase between the PBCH DMRS of consecutive PBCH symbols picks
       the turn of the PSS-to-SSS phase. In 3 of the 200 trials of
       ``make targets`` it picked the wrong turn, and the CFO field was
       off by about 1,914 units (0.47 spacings).
   * - PSS CFO near half a spacing
     - The PSS CFO estimate is biased at a fraction of half a spacing.
       With the hypothesis chosen on the power with the half-spacing
       term, the ``pss_boundary`` cell at -1.5 spacings took hypothesis
       -2 and read -6,558 against -6,144, outside the test's 410 units.
       The hypothesis is therefore chosen on the plain power, which
       reads -6,186, and the bias itself is not removed. In ``make
       targets`` the 42 trials within 0.1 spacings of a half spacing
       reach 28 correct identities and 25 CFOs within the bound, against
       117 and 109 of the other 158, so the bias is not shown to be
       harmless.
   * - Found-bit factors
     - The factors ``K(B)`` of the found bit come from the statistics of
       1,008 noise metrics per candidate, not from trials. A true cell whose
       summed metric is the largest but below the factor is reported without
       the found bit.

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
   * - ``top_gate_equiv_soft_reset``, ``top_gate_equiv_drx``
     - Beats leave up to 6 cycles later with gating on than with it off,
       with the same contents and order (see Design limits).
   * - ``top_search_shared_root_ids``
     - Two cells on PSS root 1, cell 301 12 samples (3 decimated samples)
       after cell 100 and 6 dB weaker. A candidate is placed on each cell's
       PSS timing, but the candidates on the timing of cell 301 name cell
       100, because 301 lies inside the cyclic prefix of 100 and its windows
       hold all of 100's SSS with the same delay as 100's PSS, so the
       PSS-compensated correlation ranks 100 about 6 dB above 301. The plan
       has no step that separates them. ``top_search_shared_root`` checks
       the placement and passes.
   * - ``top_track_cfo_ramp``, ``top_track_cfo_ramp_random``,
       ``top_track_cfo_ramp_gating``
     - Every beat matches the model and ``NCO_INC + F`` ends 23.5 Hz from
       the CFO, but 25,279 of 230,400 LLR signs are wrong (11.0 % against
       the test's limit of 10 %). The errors fall in slots 0 to 6 (6,289,
       6,295, 5,941, 4,082, 1,827, 837 and 8), while the loop pulls in the
       1,500 Hz start with ``FREQ_KP`` 1 and its reports take effect two
       slots late, and none fall after slot 6. The run with ``GATE_CFG.GATING`` set gives the same beats and errors. The Wiener sets without the
       timing margin give 25,317 errors on the same scene, so the limit is
       missed by the acquisition of the scene, not by a fault found so far.

Checks not met or not run
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - Cell-search target
     - Missed after two attempts at the second design, and listed with
       its best figures. The block as built gives 72.5 % of 200 trials
       with the correct identity and SSB index within four bursts and
       67.0 % with a residual CFO under 2 % of a subcarrier spacing,
       against 90 % for each (``make targets`` at commit 616f534, on the
       bit-exact model, because 200 trials of four 20 ms bursts are far
       too slow on the RTL). The first attempt built the track list of
       32 peaks and the wrap decision from the PBCH DMRS phase. The
       second attempt modelled the NCO reload at the first boundary
       outside every candidate's window span, an epoch per commit with
       mixed bursts dropped, and candidates read at their own integer
       shift up to 7, and measured 74.0 % and 67.5 % on the same 200
       trials. That gain is within the spread of the trials, so the
       second attempt was not built in the RTL and its model was not
       kept, and the removal of the PSS CFO bias is not built either.
       The two attempts at the first design measured 47.5 % and 45.0 %,
       and 74.0 % and 66.5 % (commit 765302a). Of the 55 wrong answers
       of the block as built, 41 have no record on a transmitted SSB, 14
       have one but answer with another, and 6 name the right cell, 2 of
       them without the found bit. 13 right answers have the CFO outside
       the bound, 3 of them by a wrong turn. By delay profile the
       correct identities are 46 of 60 short, 58 of 70 medium and 41 of
       70 long, and by CFO 61 of 75 under one spacing, 68 of 96 from one
       to two and 16 of 29 from two spacings up. With the reload the
       misses with no record on a transmitted SSB fell only from 41 to
       39, so the selection of candidates from the track list, not the
       NCO, limits the figure. Eight of the trials run on the RTL in the
       long tier (``top_search_target_*``, ``make test-long``), and
       ``top_search_target_4`` passed bit-exact against the model.
   * - Power
     - Missed for the full-allocation slot after two attempts, with the
       second design built in every unit. The full slot takes 59.1 mW
       after the synthesis buffers are removed and 66.1 mW with the
       clock-tree estimate, against 20 mW. The SSB-only schedule with DRX
       sleep, asleep for 96.4 % of its 20 ms window, takes 3.1 mW and 3.7
       mW with the estimate, which is 5.5 % of the full-slot figure (under
       10 %, met) but above the 2 mW that 10 % of the 20 mW budget gives
       (``make power`` and ``make power SCHEDULE=ssb`` on the full-size
       synthesis of main at 5be8435). The first design measured 268.6 mW
       and 321.6 mW on the same flow, and the first build of the second
       design 95.5 mW. By row, the full slot is over its budget in the
       clock tree (8.9 mW against 2.0), snp_fe (6.1 against 1.5), the
       snp_fft SDF and twiddles (17.9 against 4.0), snp_grid (2.1 against
       1.5), snp_chest (3.2 against 2.5), snp_eq (21.0 against 3.5) and
       snp_seq, snp_csr and snp_trk (5.3 against 1.3, of which snp_seq
       5.1). The input buffer (0.2 against 2.0), snp_rs (0.06 against
       0.2), snp_pss and snp_sss (0.9 against the margin of 1.0) and the
       strobe-clocked group (0.48 against 0.5) are within their rows. Of
       133,949 flip-flops, 5,617 are clocked per cycle on average, against
       46,464 in the first design, so most of what remains is in the
       arithmetic. In snp_eq 12.1 mW of its unit netlist is multiplier and
       term logic, and in snp_fft 10.5 mW is butterfly, rotator and select
       logic, and meeting 20 mW needs fewer or narrower multipliers and
       adders there, which the plan does not give. Parts of the plan still
       not built: the snp_pss correlation window (128 words) and filter
       line (41 words) are shift registers behind one gate each rather than
       arrays with pointers, the unit clock of snp_pss opens on every PSS
       sample also outside a search, the snp_trk profile is one group, the
       multipliers of snp_sss_ctl and snp_sss_wrap have no gate of their
       own, and the multiplier gates of snp_fe cover both stages of
       ``snp_mul``. ``syn/README.rst`` gives the table by unit.
   * - Power method
     - The combinational activity is propagated with independent inputs.
       Slews of unbuffered nets are capped at 0.5 ns, and the clock tree
       is an estimate without placement (see ``syn/README.rst``). The
       SRAM read-data outputs take no activity in OpenSTA although they
       are annotated, so the switching of the read-data nets is left
       out. The netlist with the units kept has a few percent more flip-
       flops than a flat one.
   * - Timing at 76.8 MHz
     - No unit has been placed since the clock gating changed every
       unit, so no placed figure stands for the current RTL. A ``make
       place`` of snp_fft at 5be8435 was stopped after 53 minutes in
       global placement on a loaded host (see ``syn/README.rst``). At unit
       synthesis (``make synth DESIGN=<unit>``, before placement and
       fanout buffering), at the slow corner:

       * snp_eq meets setup with zero worst slack (commit ddc50ea).
       * snp_fe meets with +0.308 ns, from ``cfg_nco_inc`` into the NCO
         phase (commit 00449eb).
       * snp_fft misses by 0.154 ns in the first stage of a multiplier of
         the cyclic-prefix correlator, and every rotator path meets with
         at least +0.13 ns after the rotator products were split over the
         twiddle halves (commit 816824f, against -1.491 ns before).
       * snp_chest misses by 7.642 ns, because bit 0 of ``best_ctx``
         drives 622 command and page-field inputs as one unbuffered net (a
         single stage of 15.9 ns). The launch decode now selects through
         registered one-hot copies and no longer fails. The noise scale
         multiplier (-2.151 ns) and ``seq_srst`` into ``chest_rs_ready``
         (-0.251 ns) also fail (commit bf92608).
       * snp_sss misses by 19.87 ns, from ``sss_m_s2`` into the DMRS pair
         multipliers, as it did before the multipliers were shared
         (commit d013c29, against -19.65 ns at 6db6451).

       The chest and sss figures come from unbuffered nets of hundreds of
       loads, which placement buffers, so they do not show whether the
       units meet timing. The last placed figures (snp_eq and snp_sss at
       537501f, snp_fe at cce6ffa) met setup and hold at both corners, and
       ``syn/README.rst`` lists them with their commits. Gate enables that
       come straight from a port or from unregistered decodes
       (``trx_strobe``, ``eq_idle``) are not timed at the top level.
   * - Full-size synthesis
     - ``make synth`` of the whole ``snp_top`` with the units kept as
       modules, on main at commit 5be8435: 1,692,419 cells (856,816 of
       them synthesis buffers), 135,012 registers and 28.30 mm2. Before
       fanout buffering the worst setup slack is -24.94 ns at the slow
       corner and -4.38 ns at the fast corner, from ``pss_event`` of
       snp_pss (1,647 loads, one unbuffered net with a stage of 31.9 ns)
       into the period and history registers and the new group gate
       enables. The hardware reset no longer reaches any gate enable
       (-298.3 ns on the earlier netlist). Worst hold is -0.717 ns at the
       slow corner, at SRAM data pins. The top level cannot be placed by
       the flow, so no placed figure of the whole block exists.
   * - Area
     - The SDF delay lines moved from two-port macros to row-written
       flop arrays, and snp_fft grew from 2.978 mm2 (commit 9794ca2) to
       5.302 mm2 at synthesis with 50,453 registers (commit 91af7e6).
       One antenna after the other would halve the delay storage, about
       1.1 mm2, but add about 7,700 input-buffer reads per slot (about
       0.7 mW), so the antennas stay interleaved (see :doc:`fft`).
       snp_chest takes 7.592 mm2 with 66 multipliers, after sharing the
       ones used once per DMRS symbol or page. snp_eq takes 3.446 mm2,
       with its output FIFO in flops. snp_sss shares four multipliers
       between its direct and cross products and synthesizes to 2.094 mm2
       with 18 multipliers, against 2.314 mm2 with 22 before.
   * - ``apb_pready`` in DRX sleep
     - The gated clocks are not visible from the ports. The snp_csr checker
       asserts that the snp_csr and snp_seq gate enables are high in the
       cycle of ``apb_pready`` (``a_ready_clocks_run``) and in the cycle
       before (``a_ready_clocked``) in every test that binds it, the
       sequencer and top-level benches among them. That a clock gate turns
       its enable into a clock edge is not checked there.
   * - ``make coverage``
     - On the suite of commit 1cddfcf, 98.5 % of lines and 97.6 % of
       branches with the exclusions, and 74.4 % of lines with the
       generated snp_chest tables counted. 41 of the 42 cover points are
       reached, and ``c_pss_replace`` (below) is listed as a known miss.
       The data of the four known failures is left out. The lowest
       figure of a unit is 94.4 % of the branches of snp_seq.
   * - Cover point ``c_pss_replace``
     - No top-level search fills the 32-entry track list, which takes
       five or more search periods, so the replacement of an entry is
       never reached at the top level. ``pss_full`` covers it in the
       snp_pss testbench, and the point is listed in
       ``dv/coverage/known_misses``.
   * - Mutant rows after the gating
     - Rows M010, M020 and M021 left the table because the gating
       removed their lines, and row M018 left with the reset of the Gold
       descriptor fields of snp_rs. Row M036 moved from the load condition
       of the snp_sss product window to the enable of its new gate, which
       now carries that condition alone, and is killed there. M002 and M013 now survive and carry the two
       waivers allowed, with their reasons in the table. M013 would be
       killed by a grid testbench that drives ``fft_out_last`` low
       between transforms, which is not written. The equivalence proof
       of M031 did not finish within 900 s on the gated ``snp_eq_out``,
       so that row keeps the result of its proof on the earlier macro
       FIFO.
   * - CI time
     - The half-hour aim is missed. The last ``.ci/run`` took 2,866 s
       (48 minutes) in a fresh clone at commit e94b143, on a host shared
       with a full-size synthesis, two power runs and a placement, with
       2,498 s in the test stage. The test runs take about twice their
       time before the clock gating, because Verilator evaluates every one
       of the 1,055 clock gates of the block on every clock edge (see
       :doc:`verification`, CI time). Compiling the models at ``-O2``
       saves about a fifth of each run. No test was dropped, shortened or
       eased.
   * - Testbench coroutines at ``-O0``
     - The initial blocks of ``tb_eq`` and ``tb_seq`` are compiled without
       optimization to keep their builds short. The 13 ``tb_eq`` tests take
       11.1 s of CPU time instead of 5.0 s, and the 35 ``tb_seq`` tests
       224.1 s instead of 214.9 s. A testbench whose initial block grows
       past 50,000 generated lines is compiled the same way.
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
   * - ``make pnr``, gate-level test
     - ``make pnr`` was not run to completion, so no routed timing is
       claimed. The full netlist of RTL commit cce6ffa passes the reset
       check from X (``make gl-reset``, 1,024 cycles, zero delay, see
       ``syn/README.rst``). The replays of ``top_registers``,
       ``top_reset_idle``, ``top_push_errors`` and ``top_late_job`` match
       their RTL runs cycle by cycle on the netlist of 537501f (``make
       gl-replay``), but no test with output beats was run on a netlist,
       because ``top_pdsch_qpsk`` alone would take about 2.4 hours in
       Icarus. The reset check does not reach the slot-boundary and DRX
       timers, and no reset in mid-traffic was run at gate level.
