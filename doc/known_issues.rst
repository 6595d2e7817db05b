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
   * - FFT output saturation for narrow allocations
     - The per-symbol exponent follows the time-domain peak. When the
       symbol's energy sits in one or two resource blocks with nothing else
       on the carrier, the largest bins saturate at 16 bits. The reference
       model saturates the same way and the LLRs keep their signs in the
       tests, but the estimate loses accuracy.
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

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``top_gating_full``
     - With ``GATE_CFG.GATING`` set, symbols 0 and 1 of the job are data
       symbols before its first DMRS symbol and miss the latency check (see
       above). Every beat is bit-exact.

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
       Its internal paths and hold meet. The port needs a register, which
       costs one cycle of estimate-port latency in snp_chest and snp_eq.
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
   * - ``make coverage``
     - Whole-RTL coverage is 93.9 % of lines and 99.0 % of branches, but the
       FFT overrun cover point is never hit at the top level, so the target
       fails. The uncovered lines are listed in ``dv/coverage/README.rst``.
   * - ``make pnr``, gate-level reset check, power
     - Not run to completion, so no routed timing, no netlist simulation from
       X and no power figure is claimed.
   * - Cell-search target
     - Needs the search units.
