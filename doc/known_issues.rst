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
   * - Fixed-point budget (power rule 10)
     - The model has no per-unit split of its floating-point and
       fixed-point modes, so no make target prints each unit's loss
       against its share, and no FFT saturation is counted on an SSB-only
       symbol or across an AGC step. No datapath word of snp_fe, snp_fft,
       snp_grid, snp_chest or snp_eq has been cut to a budget, the search
       datapaths have no fixed subset of trials that bounds them, and the
       256QAM accuracy test at 36 dB is not written.
   * - Arithmetic at its needed rate (power rule 11)
     - snp_chest still forms one estimate per cycle with 66 multipliers,
       and snp_eq one RE per 2 cycles on data symbols. snp_chest, snp_fft
       and snp_eq are above 100,000 cells without synthesis buffers (see
       Area below), and the Budgets table of :doc:`microarch` does not give
       each unit's cycle counts.
   * - Operation count per unit page (power rule 12)
     - Only the snp_fft and snp_sss pages list the multiplies per item with
       their operand widths.
   * - Power items of the second design
     - The snp_pss clock still opens on every PSS sample outside a search
       (``seq_gate_pss`` in snp_seq_gate), and the snp_trk profile is one
       register group. The control logic of snp_seq (5.1 mW against a
       1.3 mW row shared with snp_csr and snp_trk) has not been broken
       down by register group.
   * - House style
     - Most ports outside snp_seq, snp_sss and the snp_pss table still
       declare literal widths. snp_csr, snp_trk, snp_trk_close,
       snp_seq_slot, snp_eq and snp_chest_filt are past about 600 lines.
       Verible formatting has been applied to the files changed with the
       third search design and the snp_fe acquisition only. snp_fe_mul repeats
       the body of snp_mul with a clock per stage instead of giving snp_mul
       stage clocks of its own.
   * - Wake counted from the first symbol of a job
     - The DRX wake lead counts from the slot start (see Wake lead of an
       SSB occasion).

Design faults
-------------

These are faults of the block against its specification, not of the model,
that no registered test catches yet.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Fault
     - Reason
   * - Samples not taken with DC removal or IQ correction on
     - In a variant of the snp_fe unit test ``fe_short_last`` with both
       loops on, the buffer and tap words of snp_fe differ from the model
       from the sample after one not taken. It is not known whether the
       block or the model departs from the specification. The unit tests
       with samples not taken run with both loops off, and the top-level DRX
       scenes, which drop samples around a sleep, are bit-exact.
   * - Inverse stream of a job closed inside its first pair
     - Found by reading the RTL, not run. snp_chest_ifft stays armed if a
       job closes between the two symbols of its first double-symbol DMRS
       pair, and it would then take the next PDSCH command with the closed
       job's first subcarrier and step. snp_eq closes a job only after it
       has read the estimate that covers the job's last symbol, which needs
       both symbols of the pair, and a soft reset returns the stream to
       idle. No legal run is known to reach this state.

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
       ``top_drx_fe_loops_64qam`` sees 12. The error budget of the 16QAM
       and 64QAM variants of that scene counts these bits (see
       :doc:`fe`).
       Where subcarrier 0 carries DMRS, its error also enters the filtered
       channel estimates of the neighbouring subcarriers, which then lose
       bits too. In ``drx_fe_loops.json`` with 64QAM at 30 dB, a
       ``DC_SHIFT`` of 12 gives 28 wrong signs, all on subcarrier 0, and a
       ``DC_SHIFT`` of 11 gives 44, of which 4 fall on subcarriers -2 to +1.
   * - DC estimate after reset
     - The DC loop starts with a shift of 6 that grows with the samples
       taken (see :doc:`fe`). A job within about 2^DC_SHIFT samples of
       reset sees estimate noise on subcarrier 0 close to that of a mean
       over the samples taken so far, which is a lower
       signal-to-interference ratio than the settled one. The acquisition
       has no register, so you cannot turn it off or tune it.
   * - Data symbols before a job's first DMRS symbol
     - They wait for that symbol by the causal time rule, so their latency
       exceeds one symbol period (14,171 cycles for symbol 0 and 9,491 for
       symbol 1 of a job with DMRS in symbol 2, ``top_latency_first_dmrs``,
       and 19,653 for symbol 0 with DMRS in symbol 3,
       ``top_latency_first_dmrs_pos3``).
       The latency check of ``top_gating_full`` and
       ``top_latency_first_dmrs`` reports them apart and does not fail on
       them.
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
   * - Noise of a one-RB type 2 allocation
     - With two LS positions the noise rests on one residual per stream and
       symbol, the difference of the two, so it varies widely from slot to
       slot, and a channel that changes across the six subcarriers inflates
       it. ``top_pdsch_one_rb_type2`` checks the mean over ten slots.
   * - Cut last symbol during a search
     - The record of a symbol 13 cut short by an early boundary arrives
       about 548 samples after the symbol starts, and ``snp_seq_window``
       maps it to its samples before the boundary. No test combines a
       search with a cut symbol.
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
   * - PBCH sums of an identity that leaves the leaders
     - Each candidate keeps PBCH sums for 8 identities. An identity that
       leaves the four leaders of a burst long enough for its entry to be
       taken starts its PBCH sums again when it returns.
   * - PBCH DMRS at a shift of one spacing
     - A search slot holds SSB subcarriers 0 to 239 only, so at an integer
       shift of -1 or +1 up to one PBCH DMRS RE per hypothesis falls outside
       the slot and is read as zero.
   * - Co-timed cell of the same root
     - When a stronger cell of the same root lies at the same timing in
       one burst, the PSS channel estimate is that of both cells, and the
       true identity's term of that burst biases the summed CFO. The case
       of ``model_search_sequences`` reads 351 against 410 sent, 1.4 % of
       a spacing.
   * - Track windows near a neighbour
     - An entry's window stays three positions clear of the next entry of
       the same root, which is stricter than a cut at the midpoint. An
       entry 3 positions from a neighbour cannot follow drift towards it
       until the neighbour moves, so it lags by a period.
   * - Search window age
     - With strobes every 8 cycles sustained through a burst, four
       candidates at one timing and a full data slot, a search window
       starts at an age of up to 1,440 of the 1,536 samples that the input
       buffer holds (``fft_search8``). An inverse stream paused towards its
       4,096-cycle allowance in the same stretch could push a search window
       past the limit, and it would then be written as zeros with its
       overrun flag. This is reasoned, not run.
   * - Overrun search windows in the records
     - A search window zeroed as an overrun is read by snp_sss like any
       other, and its record carries no mark of it. Only
       ``STATUS.FFT_OVERRUN`` and the ``OVERRUN`` interrupt tell you that
       some burst of the search was lost.
   * - Missing record under the start of a search window
     - A window whose first samples lie in a symbol that snp_fe never
       records, while a later record covers its end, completes with the
       later record's shifts and is not marked late. snp_fe skips no record
       while a search runs, so this is reasoned and not run.
   * - Soft reset after the model's search end
     - The model runs snp_sss at once and can end a search up to about
       50,000 samples before the block. A soft reset between the two ends
       gives different records and events, and no test places one there.
   * - Early end of a search with several cells
     - ``m2`` of the margin test is usually the best metric of another real
       cell, so with two cells of similar strength the search runs all its
       bursts.
   * - Search period against the snp_sss time
     - A request of a candidate waits while snp_sss reads its last burst. With
       ``SEARCH_PERIOD`` below about 56,000 samples and four candidates, or a
       held take whose first window begins soon after the 2,048-sample gap
       behind the candidate's last burst, it can wait longer than the input
       buffer holds the window. The window is then zeroed as an overrun,
       however late it comes, and the burst differs from the model, which
       reads its samples from an unbounded history. Each burst that waits
       adds one read to the end of the search. A candidate that falls two
       bursts behind loses one (``top_search_late_window_bursts5``).
       ``top_search_period_4500`` reaches this case too, and
       ``top_search_late_window`` and its variants check that the records
       of such a search do not depend on samples after its last burst.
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
   * - Gain hold between a marker and its table
     - The model takes the table at the marker, while the RTL holds gain
       drives until the table arrives, up to 1,496 cycles later. When the
       table of a taking marker is empty (at marker 1, a search that finds
       no cell), a gain change whose drive sample falls in that gap is
       driven a symbol later in the RTL than in the model. No test places a
       drive sample there.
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
       hardware does not check it. After a step later, a symbol 13 of up to
       1,023 samples takes its level over the whole span, so the AGC level
       can read up to about 2 units high.
   * - Timing offset of a long drift
     - ``D`` and ``G`` are 16-bit signed (``TIMING``, ``TRK_TIMING``), and
       the drift accumulator adds the sample-clock offset to ``G`` without
       end. ``G`` therefore wraps once the cell timing has drifted 32,768
       samples from ``ORIGIN``, 213 s after enable at 20 ppm and 85 s at
       50 ppm, and every later boundary is placed 65,536 samples off. The
       timing loop cannot recover from it. Software must disable the block
       and write a new ``ORIGIN`` before that. This is reasoned from the
       RTL and the model, which keeps the same width, and not run.
   * - Sample clock after a restart
     - The delay reference is forgotten when ``CTRL.ENABLE`` is set again,
       so the first slot after a restart has no sample-clock measurement,
       even when no slot was missed. With ``SCO`` on and a PDSCH in that
       slot, its sample-clock presence bit is low and ``STATUS.MEAS_MISSING``
       can be set.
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
       design model over 25 RB in double precision. ``top_accuracy``
       gives an EVM of -28.94 dB and ``top_accuracy_window`` -28.90 dB
       (``make test``).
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
bit-exact model with ``make targets``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Weakness
     - Case and measurement
   * - PSS detection at -6 dB
     - 37 of the 40 wrong answers of ``make targets`` have no record on a
       transmitted SSB. In the trials traced, the true cell's PSS peak does
       not get into the eight new peaks of its period, because noise maxima
       reach about 1,000 to 1,040 metric units at -6 dB, or it gets in only
       in period 3, too late for an SSS burst. By delay profile the correct
       identities are 68.6 % of the long, 88.6 % of the medium and 83.3 %
       of the short trials, and 76.2 % of the trials within 0.1 spacings of
       a half spacing.
   * - Found-bit factor
     - The found bit compares the best summed metric with 33/8 of the mean
       metric, for any number of bursts. The factor rests on the spread of
       a coherent sum of noise and was not measured by simulation.
   * - Correlator options
     - Summing power over adjacent decimated samples and combining segment
       groups non-coherently were tried on 30 trials each and lost on the
       long delay profile and near a half spacing (see :doc:`pss`), so
       neither is built.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``top_latency_double_dmrs``
     - Double-symbol DMRS pairs in symbols 2 and 3 and in 11 and 12, with
       data beside them (64QAM, two layers, ``CDM_NODATA`` 1, one stall in
       four). The time rule gives both symbols of a pair one estimate,
       which needs the samples of the second symbol, so the first symbol
       of each pair waits for it as the data symbols before a job's first
       DMRS symbol do. Symbol 2 finishes 9,893 cycles after its last
       sample and symbol 11 8,498. The second symbols meet the target
       (4,813 and 3,426 cycles), and every beat is bit-exact.
   * - ``top_search_period_4500``
     - A search with ``SEARCH_PERIOD`` 4,500, ``BURSTS`` 3 and four
       candidates on noise. The takes of marker 2 of candidates 0 to 2 load
       while snp_sss still reads or queues their bursts of marker 1, and a
       window of a candidate being read is requested only after that read.
       snp_sss reads one candidate in about 13,600 samples, so the seven
       reads end at sample 104,118, after the testbench has stopped waiting
       (about sample 71,400, ``CTRL`` still busy). The bursts that waited
       past the buffer limit are zeroed as overruns with
       ``STATUS.FFT_OVERRUN`` set, among them search slots 8 to 11, which
       are requested at sample 77,003, 62,973 to 64,617 samples late, and
       records 0 to 2 and ``STATUS`` differ from the model, which reads
       every burst at once. A take gap of about 55,000 samples instead of
       2,048, in the RTL and the model, would drop such takes. It is not
       built.
   * - ``top_search_late_window_bursts5``
     - The scene of ``top_search_late_window`` (four cells,
       ``SEARCH_PERIOD`` 28,000) with ``BURSTS`` 5. snp_sss reads the
       lowest ready candidate first, so a higher candidate falls behind,
       and at the marker of period 5 one has a burst loaded, a take held
       and a third take due. The snp_seq checker ``a_one_held_take`` stops
       the first run about 150 samples into period 5 (sample 122,830),
       because snp_seq keeps one held take and that burst would be lost.
       This is a further case of Search period against the snp_sss time.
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
     - Missed. The third design gives 80.0 % of 200 trials with the
       correct identity and SSB index within four bursts and 79.0 % with a
       residual CFO under 2 % of a subcarrier spacing, against 90 % for
       each (``make targets`` at commit 9577797, on the bit-exact model,
       because 200 trials of four 20 ms bursts are far too slow on the RTL).
       Of the 40 wrong answers, 37 have no record on a transmitted SSB and
       2 name the right cell, 1 of them without the found bit. 4 right
       answers have the CFO outside the bound, 1 of them by a wrong turn
       of the fine CFO wrap. The two correlator options of the plan were
       tried and lost (see Search algorithm). Eight of the trials run on
       the RTL in the long tier (``top_search_target_<seed>``).
   * - Power
     - Missed. The full-allocation slot measured 59.1 mW, or 66.1 mW with
       the clock-tree estimate, against 20 mW, with activity that OpenSTA
       propagates from the simulated registers (``make power`` on the
       full-size netlist of 5be8435). That method overstates the
       arithmetic. The snp_eq netlist replayed in the same schedule takes
       8.43 mW against 21.21 mW propagated, with the same 978.6 register
       bits clocked per cycle. The SSB-only schedule measured 3.7 mW, 5.5 %
       of the full slot (under 10 %, met), by propagation only. Replayed
       units at RTL 5be8435 (``make power DESIGN=<unit>`` and
       ``SCHEDULE=ssb``, with the clock-tree estimate): snp_rs 0.079 and
       0.001 mW, snp_csr 0.371 and 0.374 mW, snp_trk 0.218 and 0.008 mW,
       snp_eq 9.873 and 0.051 mW. snp_eq misses its 3.5 mW row. snp_chest
       with both filter lanes, replayed in the full slot at RTL 498b362
       (``make power DESIGN=snp_chest``), takes 2.540 mW, or 3.270 mW with
       the clock-tree estimate, against its 2.5 mW row (missed), and
       3.220 mW propagated. Its SSB-only figure was not measured. No other
       unit of the RTL that landed with the third search design, the snp_fe
       acquisition and the gain hold was measured.
   * - Power method
     - ``make power`` of the whole ``snp_top`` reports the propagated
       figures and then fails, because the top level is not replayed.
       The figures of record come from unit netlists replayed with the
       port values of the same top-level schedule, of which snp_rs,
       snp_csr, snp_trk, snp_eq and snp_chest have run. The replay is a
       zero-delay simulation, so glitch power is left out. Output
       differences before the power window are counted and do not fail
       (snp_eq 426,575 and snp_chest 551,104 in the full slot, from
       registers without reset that start from other values). The top
       glue, clock gates and reset synchronizer are measured by
       propagation only.
   * - Timing at 76.8 MHz
     - snp_rs is routed (``make pnr DESIGN=snp_rs`` at RTL 319b225, with
       0.25 ns setup and 0.10 ns hold clock uncertainty) with no router DRC
       violation and slack of +1.621 ns setup and +0.216 ns hold at the slow
       corner and +2.093 ns and +0.167 ns at the fast corner. The layout of snp_csr
       was stopped in detailed routing after its first pass left 32,047
       violations, on a host loaded with eight other builds, and that of
       snp_eq in detailed placement, to free the cores for the final test
       runs. Placed snp_seq (``make place DESIGN=snp_seq`` at dc0ea0e)
       misses setup by 9.394 ns at the slow corner on the search hold end
       and by about 5.2 ns on the take and load of a burst into the window
       state, paths that start at unit ports (see ``syn/README.rst``). The
       late rule of search windows adds roughly 1.5 ns to the second group.
       Registering the loaded window starts before their compares would
       take the load off those paths, and it is not built. At unit
       synthesis, before fanout buffering, at the slow corner: snp_fe meets
       with +0.651 ns (b6b3b9c), snp_eq met with zero slack (ddc50ea),
       snp_fft misses by 0.671 ns in a rotator multiplier (c54366e),
       snp_chest by 8.823 ns
       (498b362) and snp_sss by 19.184 ns (9ac42bb), the last two on
       unbuffered nets of hundreds of loads. Gate enables that come
       straight from a port or from unregistered decodes (``trx_strobe``,
       ``eq_idle``) are not timed at the top level.
   * - Full-size synthesis
     - Last run on 5be8435: 1,692,419 cells (856,816 of them synthesis
       buffers), 135,012 registers and 28.30 mm2, with -24.94 ns of setup
       slack before fanout buffering on ``pss_event`` of snp_pss. It was
       not run on the landed RTL.
   * - Area
     - Cells without synthesis buffers at unit synthesis: snp_chest
       227,687 (498b362), snp_eq 144,891 (5be8435), snp_fft 159,672
       (c54366e), snp_sss 84,423 (9ac42bb), snp_seq 47,219 (dc0ea0e),
       snp_fe 34,958 (b6b3b9c). The late rule of search windows costs
       snp_seq about 1,700 to 2,600 of its cells over three runs, most of
       them the window age compares. The
       first three are above the 100,000 cells that power rule 11 allows.
       The second filter lane of snp_chest costs about 31,800 of its cells.
       No other unit was synthesized after the open estimate read of
       snp_eq, the second measurement and the gain hold of snp_fe and the
       window-advance rotation of snp_sss (nine more multipliers) were
       built.
   * - ``apb_pready`` in DRX sleep
     - The gated clocks are not visible from the ports. The snp_csr checker
       asserts that the snp_csr and snp_seq gate enables are high in the
       cycle of ``apb_pready`` and in the cycle before. That a clock gate
       turns its enable into a clock edge is not checked there.
   * - ``make coverage``
     - Met. On the CI tier at commit c293b13, 98.5 % of lines and 96.7 %
       of branches with the exclusions, and 75.9 % of lines with the
       generated snp_chest tables counted. 41 of the 42 cover points are
       reached, and ``c_pss_replace`` (below) is a listed known miss. The
       data of the eight known failures is left out. The lowest figures of
       a unit are 93.4 % of the lines of snp_sss and 88.8 % of the branches
       of snp_grid.
   * - Cover point ``c_pss_replace``
     - No top-level search fills the 32-entry track list, so the
       replacement of an entry is reached only in the snp_pss testbench
       (``pss_full``). The point is listed in ``dv/coverage/known_misses``.
   * - Mutants
     - 26 killed, 4 equivalent and 2 survived with the two waivers
       allowed (M002 and M013, which the gating left unobservable, with
       their reasons in the table). M013 would be killed by a grid
       testbench that drives ``fft_out_last`` low between transforms, which
       is not written. Rows M025 and M026 moved with their lines into
       snp_seq_ctx when snp_seq was split, and both are killed there. The
       equivalence proof of M031 keeps the result of its proof on the
       earlier macro FIFO of snp_eq, because it did not finish within 900 s
       on the gated FIFO. The proof of M022 was run again after the one-RB
       noise rule changed snp_chest_meas (passed in 518 s), before its
       ``test_en`` port was added, and not after.
   * - CI time
     - The two-core aim of 90 minutes is not shown to be met. ``.ci/run`` at
       commit c293b13 on eight cores took 1,419 s (23.7 minutes) and
       8,758 s of CPU time, 7,129 s of it in the test stage (410 passed, 0
       failed, 8 known failures), which projects to about 73 minutes on two
       cores of its own. No run was made on two cores (see
       :doc:`verification`, CI time).
   * - Testbench coroutines at ``-O0``
     - The initial blocks of ``tb_eq`` and ``tb_seq`` are compiled without
       optimization to keep their builds short, at a small cost in run
       time. A testbench whose initial block grows past 50,000 generated
       lines is compiled the same way.
   * - Proof time of ``a_queue_order``
     - The k-induction proof takes about 210 s of its 300 s limit on a
       loaded host, so a slower host can time it out.
   * - Grid gate rule of the seq harness
     - snp_seq opens the snp_grid gate for a delay-ramp write
       (``seq_grid_ramp_valid``), but the gate rule of the seq formal
       harness does not include that request, so no proof covers it.
   * - RAM group bit of snp_pss
     - snp_pss has no RAM, so ``seq_ram_sleep`` bit 4 is left open in
       snp_top. Verilator and slang do not report the open bit.
   * - Gate-level runs
     - ``make gl-reset`` passes on the snp_rs netlist (4,010 checks over
       1,000 cycles) and passed on the full netlist of cce6ffa. The replay
       of the snp_eq netlist in the full-slot schedule compared all 7,200
       output beats and every output in every cycle. No test with output
       beats has run on a full-size netlist, and no gate-level run was made
       on the landed RTL.
   * - Slot age of a late join
     - A late PDSCH takes the slot age its bank last gave. Both
       ``top_late_pdsch_next_dmrs`` tests also pass without that rule, which
       matters only when a written DMRS symbol of the next slot is pending
       together with one of the late job. No test reaches that case.
   * - Deadlock argument with a late PDSCH
     - The argument of :doc:`chest` (Buffers and deadlock freedom) covers
       every mix of SSB, PDCCH and PDSCH jobs that the push checks accept
       in their slot. The buffers of a late PDSCH, whose DMRS symbols can be
       measured after those of a newer slot, are outside it.
   * - ``test_en`` at the top level
     - ``make elab`` checks that the pin of every clock gate under
       ``snp_top`` is driven by the port. No top-level test drives
       ``test_en`` high, and the gate itself is tested by
       ``common_clk_gate``.
   * - Slack of ``make synth``
     - ``make synth`` reports the slack of the synthesized netlist and does
       not fail on it, because that netlist has no fanout buffers and no
       wire. ``make place`` fails on negative setup slack and ``make pnr``
       on negative setup or hold slack and on router DRC violations.
