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
       and ``STATUS.MEAS_MISSING`` is never set. The CP correlation sums and
       the inverse FFT have no consumer yet, and snp_chest does not stream
       its LS values to the inverse FFT.
   * - Wiener coefficient sets by delay-spread and SNR class
     - Not built yet. Every class of the coefficient ROM holds the
       interpolating set.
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
   * - Area
     - After placement snp_chest has 193,000 cells in 5.26 mm2 and snp_eq
       165,000 cells in 2.47 mm2, mostly multipliers, which can be shared
       further.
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
   * - Cell-search target
     - Needs the search units.
