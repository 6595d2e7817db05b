Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason. A test listed as a known failure is still run by
``make test`` and reported as ``XFAIL``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Reason
   * - Cell search (snp_pss, snp_sss), SEARCH and SSB jobs
     - Not built yet. ``PUSH`` rejects both job types as malformed.
   * - Tracking loops (snp_trk), drift accumulator, loop measurements
     - Not built yet. ``D`` and the NCO increment come only from software.
       The CP correlation sums of snp_fft and the inverse FFT output have no
       consumer yet.
   * - Wiener coefficient sets by delay-spread and SNR class
     - Not built yet. The filter uses its interpolating coefficient set.
   * - DRX sleep and wake timer
     - Not built yet. Clock gating of the units works, the sleep of the
       always-clocked group does not exist.
   * - Measurement FIFO
     - Not built yet, because it carries search and tracking records.
   * - Data symbols before the first DMRS symbol of a job
     - They wait for that DMRS symbol by design (causal time rule), so their
       latency can exceed one symbol period.

Checks not run yet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - ``make coverage``, ``make formal``
     - Join CI once every unit runs at the top level.
   * - ``make synth``, ``make pnr``, power
     - Not run yet, so no timing, area or power figure is claimed.
   * - Cell-search target (``make targets``)
     - Needs the search units.
