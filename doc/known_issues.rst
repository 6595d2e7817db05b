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
   * - Area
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
   * - ``make pnr``, gate-level reset check, power
     - Not run to completion, so no routed timing, no netlist simulation from
       X and no power figure is claimed.
   * - Cell-search target
     - Needs the search units.
